// RAM wrapper models against an array

module tb_common_ram #(
    parameter int DEPTH = 96,
    parameter int WIDTH = 40,
    parameter bit HOLD  = 1'b1
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CYCLES = 20000;

  logic clk = 0;
  logic sp_en;
  logic sp_we;
  logic [ADDR_W-1:0] sp_addr;
  logic [WIDTH-1:0] sp_wdata;
  logic [WIDTH-1:0] sp_rdata;
  logic tp_we;
  logic [ADDR_W-1:0] tp_waddr;
  logic [WIDTH-1:0] tp_wdata;
  logic tp_re;
  logic [ADDR_W-1:0] tp_raddr;
  logic [WIDTH-1:0] tp_rdata;
  logic [WIDTH-1:0] sp_model[DEPTH];
  logic [WIDTH-1:0] tp_model[DEPTH];
  logic [WIDTH-1:0] sp_expect;
  logic [WIDTH-1:0] tp_expect;
  logic sp_expect_valid;
  logic tp_expect_valid;
  int errors = 0;
  int same_address = 0;

  always #5 clk = !clk;

  jpm_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (HOLD)
  ) u_single (
      .i_clk  (clk),
      .i_en   (sp_en),
      .i_we   (sp_we),
      .i_addr (sp_addr),
      .i_wdata(sp_wdata),
      .o_rdata(sp_rdata)
  );

  jpm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (HOLD)
  ) u_dual (
      .i_clk  (clk),
      .i_we   (tp_we),
      .i_waddr(tp_waddr),
      .i_wdata(tp_wdata),
      .i_re   (tp_re),
      .i_raddr(tp_raddr),
      .o_rdata(tp_rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int word = 0; word < WIDTH; word += 32) begin
      value = {value, $urandom()};
    end
    return value;
  endfunction

`ifndef JPM_MACROS
  // One read of each model at the next edge, data checked at the negedge after it
  task automatic read_both(input int sp_address, input int tp_address,
                           input logic [WIDTH-1:0] sp_want, input logic [WIDTH-1:0] tp_want,
                           input string what);
    sp_en = 1;
    sp_we = 0;
    sp_addr = ADDR_W'(sp_address);
    tp_re = 1;
    tp_we = 0;
    tp_raddr = ADDR_W'(tp_address);
    @(negedge clk);
    sp_en = 0;
    tp_re = 0;
    if (sp_rdata !== sp_want) begin
      errors++;
      $display("%0t: %s, 1RW read %h, expected %h", $time, what, sp_rdata, sp_want);
    end
    if (tp_rdata !== tp_want) begin
      errors++;
      $display("%0t: %s, 1R1W read %h, expected %h", $time, what, tp_rdata, tp_want);
    end
  endtask

  function automatic logic [WIDTH-1:0] two_bits();
    int first;
    logic [WIDTH-1:0] pattern;
    first = $urandom_range(WIDTH - 1);
    pattern = '0;
    pattern[first] = 1'b1;
    pattern[(first+1+$urandom_range(WIDTH - 2))%WIDTH] = 1'b1;
    return pattern;
  endfunction

  // Flips go through the model tasks only, and follow the read-first rule
  task automatic flip_checks();
    int address;
    int other;
    logic [WIDTH-1:0] pattern;
    logic [WIDTH-1:0] old_word;
    $display("flip_word and flip_next_read, with and without an address");
    @(negedge clk);
    sp_en = 0;
    tp_re = 0;
    tp_we = 0;
    address = $urandom_range(DEPTH - 1);
    other = (address + 1 + $urandom_range(DEPTH - 2)) % DEPTH;

    // A word flip lands at the next edge and stays
    pattern = two_bits();
    u_single.flip_word(address, pattern);
    u_dual.flip_word(address, pattern);
    sp_model[address] ^= pattern;
    tp_model[address] ^= pattern;
    @(negedge clk);
    read_both(address, address, sp_model[address], tp_model[address], "flip_word");
    read_both(address, address, sp_model[address], tp_model[address], "flip_word again");

    // A filtered read flip lets reads of other words pass
    pattern = two_bits();
    u_single.flip_next_read(pattern, address);
    u_dual.flip_next_read(pattern, address);
    read_both(other, other, sp_model[other], tp_model[other], "other word before the filter");
    sp_model[address] ^= pattern;
    tp_model[address] ^= pattern;
    read_both(address, address, sp_model[address], tp_model[address], "filtered read flip");
    read_both(address, address, sp_model[address], tp_model[address], "word stays flipped");

    // An unfiltered read flip takes the next read of any word
    pattern = two_bits();
    u_single.flip_next_read(pattern);
    u_dual.flip_next_read(pattern);
    sp_model[other] ^= pattern;
    tp_model[other] ^= pattern;
    read_both(other, other, sp_model[other], tp_model[other], "unfiltered read flip");
    read_both(other, other, sp_model[other], tp_model[other], "one flip per call");

    // A read flip meeting a write of the same word: the read sees the flipped old word,
    // and the write then replaces it
    pattern = two_bits();
    u_dual.flip_next_read(pattern, address);
    old_word = tp_model[address];
    tp_re = 1;
    tp_raddr = ADDR_W'(address);
    tp_we = 1;
    tp_waddr = ADDR_W'(address);
    tp_wdata = random_word();
    tp_model[address] = tp_wdata;
    @(negedge clk);
    tp_re = 0;
    tp_we = 0;
    if (tp_rdata !== (old_word ^ pattern)) begin
      errors++;
      $display("%0t: read flip with a write, read %h", $time, tp_rdata);
    end
    read_both(other, address, sp_model[other], tp_model[address], "write after a read flip");

    // A word flip meeting a write of the same word is lost
    pattern = two_bits();
    u_single.flip_word(address, pattern);
    u_dual.flip_word(address, pattern);
    sp_en = 1;
    sp_we = 1;
    sp_addr = ADDR_W'(address);
    sp_wdata = random_word();
    sp_model[address] = sp_wdata;
    tp_we = 1;
    tp_waddr = ADDR_W'(address);
    tp_wdata = random_word();
    tp_model[address] = tp_wdata;
    @(negedge clk);
    sp_en = 0;
    tp_we = 0;
    read_both(address, address, sp_model[address], tp_model[address], "word flip under a write");
  endtask
`endif

  initial begin
    $display("RAM models of %0d words of %0d bits, hold %b", DEPTH, WIDTH, HOLD);
    sp_en = 0;
    sp_we = 0;
    tp_we = 0;
    tp_re = 0;
    sp_expect_valid = 0;
    tp_expect_valid = 0;

    // Fill both so every read is defined
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      sp_en = 1;
      sp_we = 1;
      sp_addr = ADDR_W'(address);
      sp_wdata = random_word();
      tp_we = 1;
      tp_waddr = ADDR_W'(address);
      tp_wdata = random_word();
      sp_model[address] = sp_wdata;
      tp_model[address] = tp_wdata;
    end

    // Random reads and writes, read data one cycle later
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (sp_expect_valid && sp_rdata !== sp_expect) begin
        errors++;
        $display("%0t: 1RW read %h, expected %h", $time, sp_rdata, sp_expect);
      end
      if (tp_expect_valid && tp_rdata !== tp_expect) begin
        errors++;
        $display("%0t: 1R1W read %h, expected %h", $time, tp_rdata, tp_expect);
      end

      sp_en = $urandom_range(3) != 0;
      sp_we = $urandom_range(1);
      sp_addr = ADDR_W'($urandom_range(DEPTH - 1));
      sp_wdata = random_word();
      // Read data holds until the next read, or only for one cycle without HOLD
      sp_expect_valid = sp_expect_valid && HOLD;
      if (sp_en && !sp_we) begin
        sp_expect = sp_model[sp_addr];
        sp_expect_valid = 1;
      end
      if (sp_en && sp_we) sp_model[sp_addr] = sp_wdata;

      // Read and write often meet on one address, which must give the old word
      tp_we = $urandom_range(3) != 0;
      tp_re = $urandom_range(3) != 0;
      tp_waddr = ADDR_W'($urandom_range(DEPTH - 1));
      tp_raddr = $urandom_range(2) == 0 ? tp_waddr : ADDR_W'($urandom_range(DEPTH - 1));
      tp_wdata = random_word();
      tp_expect_valid = tp_expect_valid && HOLD;
      if (tp_re) begin
        tp_expect = tp_model[tp_raddr];
        tp_expect_valid = 1;
      end
      if (tp_we && tp_re && tp_waddr == tp_raddr) same_address++;
      if (tp_we) tp_model[tp_waddr] = tp_wdata;
      if (cycle % 5000 == 0) $display("cycle %0d, %0d errors", cycle, errors);
    end

    // Output holds while no read is made
    @(negedge clk);
    sp_en = 0;
    tp_re = 0;
    tp_we = 0;
    repeat (4) @(negedge clk);
    if (HOLD && (sp_rdata !== sp_expect || tp_rdata !== tp_expect)) begin
      errors++;
      $display("read data changed without a read");
    end

`ifndef JPM_MACROS
    flip_checks();
`endif

    $display("%0d same-address read and write cycles", same_address);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("mismatch");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * (CYCLES + DEPTH) + 1000);
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
