// Flop FIFO test against a queue

module tb_common_fifo;

  localparam int WIDTH = 16;
  localparam int DEPTH = 6;
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int CYCLES = 20000;

  logic clk = 0;
  logic rst_n;
  logic push;
  logic [WIDTH-1:0] push_data;
  logic full;
  logic pop;
  logic [WIDTH-1:0] pop_data;
  logic empty;
  logic [CNT_W-1:0] count;
  logic [WIDTH-1:0] model[$];
  int errors = 0;
  int pushes = 0;
  int pops = 0;
  int full_cycles = 0;

  always #5 clk = !clk;

  jpm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (push_data),
      .o_full (full),
      .i_pop  (pop),
      .o_data (pop_data),
      .o_empty(empty),
      .o_count(count)
  );

  // Compare flags and head with the model
  task automatic check_state();
    if (count !== CNT_W'(model.size()) || empty !== (model.size() == 0) ||
        full !== (model.size() == DEPTH)) begin
      errors++;
      $display("cycle %0t: count %0d empty %b full %b, model holds %0d", $time, count, empty, full,
               model.size());
    end
    if (model.size() != 0 && pop_data !== model[0]) begin
      errors++;
      $display("cycle %0t: head %h, expected %h", $time, pop_data, model[0]);
    end
  endtask

  initial begin
    int phase_bias;
    rst_n = 0;
    push = 0;
    pop = 0;
    push_data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    // Random traffic, biased in phases to fill and drain
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_state();
      phase_bias = (cycle / 500) % 3;
      push = !full || ($urandom_range(1) == 0 && !empty);
      push = push && $urandom_range(3) < (phase_bias == 0 ? 3 : phase_bias == 1 ? 1 : 2);
      pop = !empty && $urandom_range(3) < (phase_bias == 0 ? 1 : phase_bias == 1 ? 3 : 2);
      if (full && push) pop = 1;
      push_data = WIDTH'($urandom());
      full_cycles += full;
      @(posedge clk);
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(push_data);
        pushes++;
      end
      if (cycle % 5000 == 0) $display("cycle %0d: %0d pushes, %0d pops", cycle, pushes, pops);
    end

    // Reset in mid-traffic empties it
    @(negedge clk);
    push  = 0;
    pop   = 0;
    rst_n = 0;
    @(negedge clk);
    rst_n = 1;
    model.delete();
    check_state();
    push = 1;
    push_data = 16'h1234;
    @(negedge clk);
    push = 0;
    model.push_back(16'h1234);
    check_state();

    $display("%0d pushes, %0d pops, %0d cycles full", pushes, pops, full_cycles);
    if (full_cycles == 0) begin
      errors++;
      $display("the FIFO never filled");
    end
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("mismatch");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(20 * CYCLES + 1000);
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
