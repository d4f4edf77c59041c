// RAM model fault injection

// Included by the RAM wrapper models outside synthesis. The wrapper declares mem_r,
// read_mask and the model_* port signals, and this file owns every write of mem_r.
logic [WIDTH-1:0] read_flip_pattern;
int read_flip_address;
logic [WIDTH-1:0] word_flip_pattern;
/* verilator lint_off UNUSEDSIGNAL */
int word_flip_address;
/* verilator lint_on UNUSEDSIGNAL */
logic read_flip;
logic word_flip;

// Start the request and service counts equal, so no flip waits at time zero. Only
// the model has them, and a reset would drop a flip asked for during reset.
/* verilator lint_off PROCASSINIT */
int read_flip_asked = 0;
int read_flip_served_r = 0;
int word_flip_asked = 0;
int word_flip_served_r = 0;
/* verilator lint_on PROCASSINIT */

// Invert pattern in the word taken by the next read, of address only if it is 0 or more
task automatic flip_next_read(input logic [WIDTH-1:0] pattern, input int address = -1);
  read_flip_pattern = pattern;
  read_flip_address = address;
  read_flip_asked   = read_flip_asked + 1;
endtask

// Invert pattern in the word at address at the next clock edge
task automatic flip_word(input int address, input logic [WIDTH-1:0] pattern);
  word_flip_pattern = pattern;
  word_flip_address = address;
  word_flip_asked   = word_flip_asked + 1;
endtask

assign read_flip = model_read && read_flip_asked != read_flip_served_r &&
    (read_flip_address < 0 || read_flip_address == int'(model_read_address));
assign word_flip = word_flip_asked != word_flip_served_r;
assign read_mask = read_flip ? read_flip_pattern : '0;

// Apply flips ahead of the port write, so a write in the same cycle replaces the word
always_ff @(posedge i_clk) begin
  if (word_flip) begin
    mem_r[word_flip_address] <= mem_r[word_flip_address] ^ word_flip_pattern;
    word_flip_served_r <= word_flip_asked;
  end
  if (read_flip) begin
    mem_r[model_read_address] <= mem_r[model_read_address] ^ read_flip_pattern;
    read_flip_served_r <= read_flip_asked;
  end
  if (model_write) begin
    mem_r[model_write_address] <= i_wdata;
  end
end
