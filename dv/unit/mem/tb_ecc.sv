// Line code testbench

module tb_ecc;
  import jpm_pkg::*;
  import mem_ref_pkg::rs_ref;
  import mem_ref_pkg::random_line;
  import mem_ref_pkg::REF_CLEAN;
  import mem_ref_pkg::REF_CORRECTED;
  import mem_ref_pkg::REF_POISON;

  localparam int WATCHDOG_CYCLES = 200000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  logic enc_valid = 1'b0;
  line_t enc_new = '0;
  mask_t enc_mask = '0;
  line_t enc_old = '0;
  logic enc_poison = 1'b0;
  logic enc_out_valid;
  line_t enc_out_data;
  ecc_t enc_out_check;

  logic dec_valid = 1'b0;
  line_t dec_data = '0;
  ecc_t dec_check = '0;
  logic dec_out_valid;
  line_t dec_out_data;
  logic [1:0] dec_out_result;
  logic [3:0] dec_out_device;

  jpm_ecc u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enc_valid (enc_valid),
      .i_enc_new   (enc_new),
      .i_enc_mask  (enc_mask),
      .i_enc_old   (enc_old),
      .i_enc_poison(enc_poison),
      .o_enc_valid (enc_out_valid),
      .o_enc_data  (enc_out_data),
      .o_enc_check (enc_out_check),
      .i_dec_valid (dec_valid),
      .i_dec_data  (dec_data),
      .i_dec_check (dec_check),
      .o_dec_valid (dec_out_valid),
      .o_dec_data  (dec_out_data),
      .o_dec_result(dec_out_result),
      .o_dec_device(dec_out_device)
  );

  always #5 i_clk = ~i_clk;

  rs_ref ref_code = new();
  int errors = 0;
  int checked = 0;
  int cycles = 0;

  // Expected results in issue order
  line_t enc_expect_data[$];
  logic enc_expect_poison[$];
  line_t dec_expect_data[$];
  int dec_expect_result[$];
  int dec_expect_device[$];
  line_t poison_data;
  ecc_t poison_check;
  logic poison_seen = 1'b0;

  task automatic fail(string text);
    errors++;
    $display("MISMATCH %s", text);
  endtask

  // Compare encoder output
  always @(posedge i_clk) begin
    if (i_rst_n && enc_out_valid) begin
      if (enc_expect_data.size() == 0) begin
        fail("encoder output with nothing expected");
      end else begin
        automatic line_t data = enc_expect_data.pop_front();
        automatic logic  poison = enc_expect_poison.pop_front();
        checked++;
        if (poison) begin
          poison_data  = enc_out_data;
          poison_check = enc_out_check;
          poison_seen  = 1'b1;
        end else begin
          if (enc_out_data !== data) fail("encoder merged data");
          if (enc_out_check !== ref_code.encode(data)) fail("encoder check bytes");
        end
      end
    end
  end

  // Compare decoder output
  always @(posedge i_clk) begin
    if (i_rst_n && dec_out_valid) begin
      if (dec_expect_data.size() == 0) begin
        fail("decoder output with nothing expected");
      end else begin
        automatic line_t data = dec_expect_data.pop_front();
        automatic int result = dec_expect_result.pop_front();
        automatic int device = dec_expect_device.pop_front();
        checked++;
        if (int'(dec_out_result) != result) begin
          fail($sformatf("decoder result %0d, expected %0d", dec_out_result, result));
        end else if (result != REF_POISON && dec_out_data !== data) begin
          fail("decoder data");
        end else if (result == REF_CORRECTED && int'(dec_out_device) != device) begin
          fail($sformatf("decoder device %0d, expected %0d", dec_out_device, device));
        end
      end
    end
  end

  always @(posedge i_clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED watchdog");
      $error("watchdog");
      $finish;
    end
  end

  task automatic encode(line_t new_data, mask_t mask, line_t old_data, logic poison);
    line_t merged;
    for (int index = 0; index < MASK_W; index++) begin
      merged[index*8+:8] = mask[index] ? new_data[index*8+:8] : old_data[index*8+:8];
    end
    enc_expect_data.push_back(merged);
    enc_expect_poison.push_back(poison);
    @(negedge i_clk);
    enc_valid  = 1'b1;
    enc_new    = new_data;
    enc_mask   = mask;
    enc_old    = old_data;
    enc_poison = poison;
    @(negedge i_clk);
    enc_valid = 1'b0;
  endtask

  task automatic decode(line_t data, ecc_t check);
    line_t fixed;
    int device;
    automatic int result = ref_code.decode(data, check, fixed, device);
    dec_expect_data.push_back(fixed);
    dec_expect_result.push_back(result);
    dec_expect_device.push_back(device);
    @(negedge i_clk);
    dec_valid = 1'b1;
    dec_data  = data;
    dec_check = check;
  endtask

  task automatic decode_idle();
    @(negedge i_clk);
    dec_valid = 1'b0;
  endtask

  // Replace device bytes in a line
  function automatic void corrupt(inout line_t data, inout ecc_t check, input int device,
                                  input logic [63:0] value);
    if (device < 8) data[device*64+:64] = value;
    else check[(device-8)*64+:64] = value;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  task automatic run_encode(int count);
    $display("encode: %0d merges and full lines", count);
    for (int index = 0; index < count; index++) begin
      mask_t mask = {$urandom, $urandom};
      if (index % 4 == 0) mask = '1;
      if (index % 4 == 1) mask = '0;
      encode(random_line(), mask, random_line(), 1'b0);
    end
    encode('0, '1, random_line(), 1'b0);
  endtask

  task automatic run_correct(int count);
    $display("correct: %0d lines, clean, one device and two devices", count);
    for (int index = 0; index < count; index++) begin
      automatic line_t data = random_line();
      ecc_t check = ref_code.encode(data);
      automatic int kind = index % 6;
      automatic int first = $urandom_range(9, 0);
      automatic int second = (first + $urandom_range(9, 1)) % 10;
      if (kind == 1) corrupt(data, check, first, random_word());
      if (kind == 2) corrupt(data, check, first, ($urandom & 1) != 0 ? '1 : '0);
      if (kind == 3) begin
        corrupt(data, check, first, random_word());
        corrupt(data, check, second, random_word());
      end
      // Errors in different codewords of two devices, or in a few codewords of one
      if (kind >= 4) begin
        for (int codeword = 0; codeword < 8; codeword++) begin
          automatic int device = (kind == 5 || codeword % 2 == 0) ? first : second;
          if (device < 8) data[device*64+codeword*8+:8] ^= 8'($urandom_range(255, 1));
          else check[(device-8)*64+codeword*8+:8] ^= 8'($urandom_range(255, 1));
        end
      end
      decode(data, check);
    end
    decode_idle();
  endtask

  task automatic run_poison();
    line_t fixed;
    int device;
    int verdict;
    $display("poison: write the pattern over a zero line");
    encode('0, '0, '0, 1'b1);
    repeat (ECC_ENC_LAT + 2) @(negedge i_clk);
    if (!poison_seen) begin
      fail("no poison line came out");
      return;
    end

    // Check the pattern itself with the reference
    for (int first = 0; first < 8; first++) begin
      for (int second = first + 1; second < 8; second++) begin
        if (poison_data[first*8+:8] == poison_data[second*8+:8] &&
            poison_data[64+first*8+:8] == poison_data[64+second*8+:8]) begin
          fail($sformatf("poison codewords %0d and %0d look alike", first, second));
        end
      end
    end
    verdict = ref_code.decode(poison_data, poison_check, fixed, device);
    if (verdict != REF_POISON) fail("reference decodes the poison line");

    // Decode it as written and with each device stuck
    decode(poison_data, poison_check);
    for (int stuck = 0; stuck < 10; stuck++) begin
      for (int ones = 0; ones < 2; ones++) begin
        automatic line_t data = poison_data;
        ecc_t check = poison_check;
        corrupt(data, check, stuck, ones != 0 ? '1 : '0);
        if (ref_code.decode(data, check, fixed, device) != REF_POISON) begin
          fail($sformatf("reference corrects poison with device %0d stuck", stuck));
        end
        decode(data, check);
      end
    end
    decode_idle();
    $display("poison: device 8 reads zeros on a poisoned zero line");
    begin
      automatic line_t data = poison_data;
      ecc_t check = poison_check;
      corrupt(data, check, 8, '0);
      decode(data, check);
      decode_idle();
    end
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_ecc: test %s", test);
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    @(negedge i_clk);

    if (test == "encode" || test == "all") run_encode(400);
    if (test == "correct" || test == "all") run_correct(240);
    if (test == "poison" || test == "all") run_poison();

    repeat (10) @(negedge i_clk);
    if (enc_expect_data.size() != 0 || dec_expect_data.size() != 0) fail("results missing");
    if (checked == 0) fail("nothing checked");
    $display("checked %0d results", checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d mismatches", errors);
      $error("mismatches");
    end
    $finish;
  end

endmodule
