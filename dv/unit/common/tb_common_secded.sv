// SECDED encoder and decoder test

module tb_secded_width #(
    parameter int DATA_W  = 64,
    parameter int DOUBLES = 1000
) (
    output logic o_done,
    output int   o_errors
);

  localparam int CHECK_W = jpm_pkg::secded_check_w(DATA_W);
  localparam int HAM_W = CHECK_W - 1;
  localparam int CODE_W = DATA_W + HAM_W;
  localparam int STORED_W = DATA_W + CHECK_W;

  logic [DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [STORED_W-1:0] flips;
  logic [DATA_W-1:0] dec_data;
  logic dec_sec;
  logic dec_ded;
  logic [DATA_W-1:0] read_data;
  logic [CHECK_W-1:0] read_check;

  assign {read_check, read_data} = {check, data} ^ flips;

  jpm_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (data),
      .o_check(check)
  );

  jpm_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data (read_data),
      .i_check(read_check),
      .o_data (dec_data),
      .o_sec  (dec_sec),
      .o_ded  (dec_ded)
  );

  // Reference check bits from the positional syndrome of the codeword
  function automatic logic [CHECK_W-1:0] reference_check(input logic [DATA_W-1:0] value);
    int   syndrome;
    int   next;
    logic parity;
    syndrome = 0;
    next = 0;
    parity = 0;
    for (int position = 1; position <= CODE_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (value[next]) begin
          syndrome ^= position;
          parity ^= 1'b1;
        end
        next++;
      end
    end
    for (int bit_index = 0; bit_index < HAM_W; bit_index++) begin
      parity ^= syndrome[bit_index];
    end
    return {parity, syndrome[HAM_W-1:0]};
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int word = 0; word < DATA_W; word += 32) begin
      value = {value, $urandom()};
    end
    return value;
  endfunction

  task automatic expect_result(input string what, input logic [DATA_W-1:0] original,
                               input logic want_sec, input logic want_ded, input logic check_data);
    #1;
    if (dec_sec !== want_sec || dec_ded !== want_ded || (check_data && dec_data !== original)) begin
      o_errors++;
      if (o_errors < 10) begin
        $display("DATA_W %0d %s: sec %b ded %b, expected %b %b, data %s", DATA_W, what, dec_sec,
                 dec_ded, want_sec, want_ded, dec_data === original ? "right" : "wrong");
      end
    end
  endtask

  initial begin
    int first;
    int second;
    o_done = 0;
    o_errors = 0;
    flips = '0;

    // Check bits and clean words
    for (int trial = 0; trial < 200; trial++) begin
      data  = trial == 0 ? '0 : trial == 1 ? '1 : random_data();
      flips = '0;
      #1;
      if (check !== reference_check(data)) begin
        o_errors++;
        $display("DATA_W %0d: check %h, reference %h", DATA_W, check, reference_check(data));
      end
      expect_result("clean", data, 0, 0, 1);
    end

    // Every single-bit error
    for (int index = 0; index < STORED_W; index++) begin
      data = random_data();
      flips = '0;
      flips[index] = 1'b1;
      expect_result($sformatf("single %0d", index), data, 1, 0, 1);
    end
    $display("DATA_W %0d: %0d single-bit errors done", DATA_W, STORED_W);

    // Random double-bit errors
    for (int trial = 0; trial < DOUBLES; trial++) begin
      data  = random_data();
      first = $urandom_range(STORED_W - 1);
      do second = $urandom_range(STORED_W - 1); while (second == first);
      flips = '0;
      flips[first] = 1'b1;
      flips[second] = 1'b1;
      expect_result($sformatf("double %0d %0d", first, second), data, 0, 1, 0);
    end
    $display("DATA_W %0d: %0d double-bit errors done, %0d errors", DATA_W, DOUBLES, o_errors);
    o_done = 1;
  end

endmodule

module tb_common_secded;

  logic [3:0] done;
  int errors[4];

  tb_secded_width #(
      .DATA_W(13)
  ) u_extent (
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_secded_width #(
      .DATA_W(64)
  ) u_word (
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_secded_width #(
      .DATA_W(512)
  ) u_line (
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  tb_secded_width #(
      .DATA_W (576),
      .DOUBLES(3000)
  ) u_wdb (
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  // Wait for every width, with a watchdog
  initial begin
    int total;
    fork
      wait (&done);
      #1_000_000;
    join_any
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (!(&done)) begin
      $display("TEST FAILED: watchdog");
      $error("watchdog");
    end else if (total != 0) begin
      $display("TEST FAILED: %0d errors", total);
      $error("mismatch");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
