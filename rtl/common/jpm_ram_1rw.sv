// Single-port RAM wrapper

module jpm_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    parameter  bit HOLD   = 1'b1,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef JPM_MACROS

  // Arrays over 4,096 bits are built from the ASAP7 single-port fakeram7 macros, the
  // shallowest that holds DEPTH words. The read data is held in flops after the read
  // cycle, because the macro output is not specified while no read is made.
  localparam int MACRO_DEPTH = DEPTH <= 64 ? 64 : DEPTH <= 128 ? 128 : DEPTH <= 256 ? 256 : 2048;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACRO_W = MACRO_DEPTH == 128 ? 64 : MACRO_DEPTH == 2048 ? 39 : 256;
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;

  if (DEPTH > 2048) begin : g_too_deep
    $error("jpm_ram_1rw: no macro holds %0d words", DEPTH);
  end

  if (DEPTH * WIDTH > 4096) begin : g_macro
    // The last column is padded past WIDTH and its top bits are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLUMNS*MACRO_W-1:0] read_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [COLUMNS*MACRO_W-1:0] write_data;
    logic [MACRO_ADDR_W-1:0] address;
    logic read_r;
    logic [WIDTH-1:0] hold_r;

    assign write_data = (COLUMNS * MACRO_W)'(i_wdata);
    assign address = MACRO_ADDR_W'(i_addr);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(address),
            .wd_in  (write_data[column*MACRO_W+:MACRO_W]),
            .rd_out (read_data[column*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(address),
            .wd_in  (write_data[column*MACRO_W+:MACRO_W]),
            .rd_out (read_data[column*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_DEPTH == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(address),
            .wd_in  (write_data[column*MACRO_W+:MACRO_W]),
            .rd_out (read_data[column*MACRO_W+:MACRO_W])
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(address),
            .wd_in  (write_data[column*MACRO_W+:MACRO_W]),
            .rd_out (read_data[column*MACRO_W+:MACRO_W])
        );
      end
    end

    // Hold the last word read
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (HOLD) begin
        hold_r <= o_rdata;
      end
    end

    assign o_rdata = read_r || !HOLD ? WIDTH'(read_data) : hold_r;
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= 32'(i_addr) < DEPTH ? mem_r[i_addr] : '0;
        end
      end
    end

    assign o_rdata = rdata_r;
  end

`else

  // Simulation model. Testbenches corrupt words through flip_next_read and flip_word
  // only, which hand their pattern to the write process, so mem_r keeps a single driver.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic read_r;
  logic [WIDTH-1:0] read_mask;

`ifndef SYNTHESIS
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

  assign read_flip = i_en && !i_we && read_flip_asked != read_flip_served_r &&
      (read_flip_address < 0 || read_flip_address == int'(i_addr));
  assign word_flip = word_flip_asked != word_flip_served_r;
  assign read_mask = read_flip ? read_flip_pattern : '0;

  // Apply flips ahead of the port write, so a write in the same cycle replaces the word
  always_ff @(posedge i_clk) begin
    if (word_flip) begin
      mem_r[word_flip_address] <= mem_r[word_flip_address] ^ word_flip_pattern;
      word_flip_served_r <= word_flip_asked;
    end
    if (read_flip) begin
      mem_r[i_addr] <= mem_r[i_addr] ^ read_flip_pattern;
      read_flip_served_r <= read_flip_asked;
    end
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
  end
`else
  assign read_mask = '0;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
  end
`endif

  // Write or read, one per cycle
  always_ff @(posedge i_clk) begin
    read_r <= i_en && !i_we;
    if (i_en && !i_we) begin
      rdata_r <= 32'(i_addr) < DEPTH ? mem_r[i_addr] ^ read_mask : '0;
    end
  end

  // Without HOLD the word is unknown after its read cycle, as from the macro
  assign o_rdata = read_r || HOLD ? rdata_r : 'x;

`endif

  // Assertions
  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH);

endmodule
