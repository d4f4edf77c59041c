// Reed-Solomon case file test

module tb_ecc_cases;
  import jpm_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 8;
  localparam int WATCHDOG_CYCLES = 150_000;
  localparam int REPORT_EVERY = 20_000;
  localparam int PRINT_LIMIT = 20;
  localparam int DEVICES = 10;
  localparam int DATA_DEVICES = 8;
  localparam int DEVICE_W = 64;
  localparam int CODEWORDS = 8;
  localparam int FLAGGED_MIN_PPM = 999_000;

  localparam int FAULT_NONE = 0;
  localparam int FAULT_FORCE = 1;
  localparam int FAULT_FLIP = 2;

  typedef logic [DEVICE_W-1:0] device_t;

  typedef struct {
    int    number;
    bit    capture;
    line_t data;
    ecc_t  check;
  } enc_expect_t;

  typedef struct {
    int         number;
    bit         trial;
    logic [1:0] result;
    logic [3:0] device;
    line_t      data;
  } dec_expect_t;

  logic clk;
  logic rst_n;

  logic enc_valid;
  line_t enc_new;
  mask_t enc_mask;
  line_t enc_old;
  logic enc_poison;
  logic enc_out_valid;
  line_t enc_out_data;
  ecc_t enc_out_check;

  logic dec_valid;
  line_t dec_data;
  ecc_t dec_check;
  logic dec_out_valid;
  line_t dec_out_data;
  logic [1:0] dec_out_result;
  logic [3:0] dec_out_device;

  jpm_ecc u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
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

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  enc_expect_t enc_queue[$];
  dec_expect_t dec_queue[$];
  line_t captured_data[$];
  ecc_t captured_check[$];
  logic [ECC_ENC_LAT:1] enc_history;
  logic [ECC_DEC_LAT:1] dec_history;
  int errors;
  int trials;
  int flagged;
  int misses;

  function automatic void fail(input string message);
    errors++;
    if (errors <= PRINT_LIMIT) $display("ERROR: %s", message);
  endfunction

  // Check both outputs against the inputs of ECC_ENC_LAT and ECC_DEC_LAT cycles before
  always @(posedge clk) begin
    if (!rst_n) begin
      enc_history <= '0;
      dec_history <= '0;
    end else begin
      enc_history <= {enc_history[ECC_ENC_LAT-1:1], enc_valid};
      dec_history <= {dec_history[ECC_DEC_LAT-1:1], dec_valid};

      if (enc_out_valid !== enc_history[ECC_ENC_LAT]) begin
        fail($sformatf("o_enc_valid %b, expected %b", enc_out_valid, enc_history[ECC_ENC_LAT]));
      end
      if (enc_out_valid === 1'b1 && enc_queue.size() != 0) begin
        check_encode(enc_queue.pop_front());
      end

      if (dec_out_valid !== dec_history[ECC_DEC_LAT]) begin
        fail($sformatf("o_dec_valid %b, expected %b", dec_out_valid, dec_history[ECC_DEC_LAT]));
      end
      if (dec_out_valid === 1'b1 && dec_queue.size() != 0) begin
        check_decode(dec_queue.pop_front());
      end
    end
  end

  task automatic check_encode(input enc_expect_t expected);
    if (expected.capture) begin
      captured_data.push_back(enc_out_data);
      captured_check.push_back(enc_out_check);
    end else if (enc_out_data !== expected.data || enc_out_check !== expected.check) begin
      fail($sformatf(
           "encode case %0d: data %h check %h, expected data %h check %h",
           expected.number,
           enc_out_data,
           enc_out_check,
           expected.data,
           expected.check
           ));
    end
  endtask

  task automatic check_decode(input dec_expect_t expected);
    bit wrong;
    wrong = dec_out_result !== expected.result;
    if (expected.result == EC_CORRECTED) begin
      wrong |= dec_out_device !== expected.device;
    end
    if (expected.result != EC_POISON) begin
      wrong |= dec_out_data !== expected.data;
    end

    if (expected.trial) begin
      trials++;
      if (dec_out_result === EC_POISON) flagged++;
      else begin
        misses++;
        $display(
            "MISS trial %0d: result %0d device %0d, specification rule gives result %0d device %0d",
            expected.number, dec_out_result, dec_out_device, expected.result, expected.device);
      end
      if (trials % REPORT_EVERY == 0) begin
        $display("%0d trials checked, %0d flagged as poison", trials, flagged);
      end
    end

    if (wrong) begin
      fail($sformatf(
           "decode case %0d: result %0d device %0d data %h, expected result %0d device %0d data %h",
           expected.number,
           dec_out_result,
           dec_out_device,
           dec_out_data,
           expected.result,
           expected.device,
           expected.data
           ));
    end
  endtask

  // Device fields of a stored line
  function automatic device_t get_device(input line_t data, input ecc_t check, input int device);
    if (device < DATA_DEVICES) return data[DEVICE_W*device+:DEVICE_W];
    return check[DEVICE_W*(device-DATA_DEVICES)+:DEVICE_W];
  endfunction

  task automatic set_device(inout line_t data, inout ecc_t check, input int device,
                            input device_t value);
    if (device < DATA_DEVICES) data[DEVICE_W*device+:DEVICE_W] = value;
    else check[DEVICE_W*(device-DATA_DEVICES)+:DEVICE_W] = value;
  endtask

  function automatic logic [7:0] times_alpha(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1D : 8'h00);
  endfunction

  // Decide whether codeword k alone shows no error or one correctable error
  function automatic bit codeword_correctable(input line_t data, input ecc_t check, input int k);
    logic [7:0] symbol;
    logic [7:0] first;
    logic [7:0] second;
    logic [7:0] locator;
    first  = '0;
    second = '0;

    // Evaluate at a and a^2 from device 0, the x^9 coefficient
    for (int device = 0; device < DEVICES; device++) begin
      symbol = 8'(get_device(data, check, device) >> (8 * k));
      first  = times_alpha(first) ^ symbol;
      second = times_alpha(times_alpha(second)) ^ symbol;
    end
    if (first == 0 && second == 0) return 1'b1;
    if (first == 0 || second == 0) return 1'b0;

    // One error at x^p when the second syndrome is the first times a^p
    locator = first;
    for (int power = 0; power < DEVICES; power++) begin
      if (locator == second) return 1'b1;
      locator = times_alpha(locator);
    end
    return 1'b0;
  endfunction

  function automatic int open_cases(input string path);
    int file;
    string header;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("case file %s is missing", path));
      return 0;
    end
    void'($fgets(header, file));
    if (header.len() == 0 || header[0] != "#") begin
      fail($sformatf("case file %s has no header line", path));
    end
    $display("reading %s", path);
    return file;
  endfunction

  task automatic read_failed(input int file, input int count, input int fields, input int number);
    if (count > 0 || !$feof(file)) begin
      fail($sformatf("case line %0d: %0d of %0d fields read", number, count, fields));
    end
  endtask

  task automatic idle_inputs();
    enc_valid  <= 1'b0;
    enc_poison <= 1'b0;
    dec_valid  <= 1'b0;
  endtask

  task automatic drain();
    @(posedge clk);
    idle_inputs();
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (enc_queue.size() != 0 || dec_queue.size() != 0) begin
      fail($sformatf(
           "%0d encodes and %0d decodes never came out", enc_queue.size(), dec_queue.size()));
      enc_queue.delete();
      dec_queue.delete();
    end
  endtask

  // Encode every case back to back and decode each result as a clean line
  task automatic run_encode(input string path, output int cases);
    int file;
    int count;
    line_t new_line;
    line_t old_line;
    mask_t mask;
    line_t data;
    ecc_t check;
    cases = 0;
    file  = open_cases(path);
    if (file == 0) return;
    forever begin
      count = $fscanf(file, "%h %h %h %h %h", new_line, old_line, mask, data, check);
      if (count != 5) begin
        read_failed(file, count, 5, cases + 1);
        break;
      end
      cases++;
      @(posedge clk);
      enc_valid  <= 1'b1;
      enc_new    <= new_line;
      enc_old    <= old_line;
      enc_mask   <= mask;
      enc_poison <= 1'b0;
      enc_queue.push_back('{number: cases, capture: 1'b0, data: data, check: check});
      dec_valid <= 1'b1;
      dec_data  <= data;
      dec_check <= check;
      dec_queue.push_back('{number: cases, trial: 1'b0, result: EC_CLEAN, device: '0,
                          data: data});
    end
    $fclose(file);
    drain();
  endtask

  // Decode every case back to back
  task automatic run_decode(input string path, input bit trial, output int cases);
    int file;
    int count;
    line_t data;
    ecc_t check;
    logic [1:0] result;
    logic [3:0] device;
    line_t expected;
    cases = 0;
    file  = open_cases(path);
    if (file == 0) return;
    forever begin
      count = $fscanf(file, "%h %h %h %h %h", data, check, result, device, expected);
      if (count != 5) begin
        read_failed(file, count, 5, cases + 1);
        break;
      end
      cases++;
      @(posedge clk);
      dec_valid <= 1'b1;
      dec_data  <= data;
      dec_check <= check;
      dec_queue.push_back('{number: cases, trial: trial, result: result, device: device,
                          data: expected});
      if (cases % REPORT_EVERY == 0) $display("%0d cases sent", cases);
    end
    $fclose(file);
    drain();
  endtask

  // Write poison from varied inputs, then read the pattern back with one device faulted
  task automatic run_poison(input string path, output int cases);
    int file;
    int count;
    line_t new_line;
    line_t old_line;
    mask_t mask;
    int device[$];
    int mode[$];
    device_t value[$];
    logic [1:0] result[$];
    int fault_device;
    int fault_mode;
    device_t fault_value;
    logic [1:0] fault_result;
    line_t data;
    ecc_t check;
    cases = 0;
    file  = open_cases(path);
    if (file == 0) return;
    forever begin
      count = $fscanf(
          file,
          "%h %h %h %h %h %h %h",
          new_line,
          old_line,
          mask,
          fault_device,
          fault_mode,
          fault_value,
          fault_result
      );
      if (count != 7) begin
        read_failed(file, count, 7, cases + 1);
        break;
      end
      cases++;
      device.push_back(fault_device);
      mode.push_back(fault_mode);
      value.push_back(fault_value);
      result.push_back(fault_result);
      @(posedge clk);
      enc_valid  <= 1'b1;
      enc_new    <= new_line;
      enc_old    <= old_line;
      enc_mask   <= mask;
      enc_poison <= 1'b1;
      enc_queue.push_back('{number: cases, capture: 1'b1, data: '0, check: '0});
    end
    $fclose(file);
    drain();
    $display("%0d poison writes captured", captured_data.size());
    if (cases == 0 || captured_data.size() != cases) return;

    // Compare every poison write with the first
    for (int index = 1; index < cases; index++) begin
      if (captured_data[index] !== captured_data[0] || captured_check[index] !== captured_check[0]) begin
        fail($sformatf(
             "poison write %0d gives data %h check %h, poison write 1 data %h check %h",
             index + 1,
             captured_data[index],
             captured_check[index],
             captured_data[0],
             captured_check[0]
             ));
      end
    end

    // Check each codeword of the pattern
    for (int k = 0; k < CODEWORDS; k++) begin
      if (codeword_correctable(captured_data[0], captured_check[0], k)) begin
        fail($sformatf("poison pattern codeword %0d is correctable", k));
      end
    end

    // Read the pattern back with its fault
    for (int index = 0; index < cases; index++) begin
      data  = captured_data[0];
      check = captured_check[0];
      if (mode[index] == FAULT_FORCE) begin
        set_device(data, check, device[index], value[index]);
      end else if (mode[index] == FAULT_FLIP) begin
        fault_value = get_device(data, check, device[index]) ^ value[index];
        set_device(data, check, device[index], fault_value);
      end else if (mode[index] != FAULT_NONE) begin
        fail($sformatf("poison case %0d has unknown fault mode %0d", index + 1, mode[index]));
      end
      @(posedge clk);
      dec_valid <= 1'b1;
      dec_data  <= data;
      dec_check <= check;
      dec_queue.push_back('{number: index + 1, trial: 1'b0, result: result[index], device: '0,
                          data: '0});
    end
    drain();
  endtask

  initial begin
    string test;
    string path;
    int cases;
    int min_cases;
    real rate;
    errors = 0;
    trials = 0;
    flagged = 0;
    misses = 0;
    cases = 0;
    rst_n = 1'b0;
    enc_new = '0;
    enc_old = '0;
    enc_mask = '0;
    dec_data = '0;
    dec_check = '0;
    idle_inputs();

    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("cases=%s", path)) path = "";
    if (!$value$plusargs("min_cases=%d", min_cases)) min_cases = 1;

    // Reset
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("test %s from %s", test, path);

    case (test)
      "encode": run_encode(path, cases);
      "single": run_decode(path, 1'b0, cases);
      "double": run_decode(path, 1'b1, cases);
      "poison": run_poison(path, cases);
      default:  fail($sformatf("unknown +test=%s", test));
    endcase
    $display("%0d cases run", cases);
    if (cases < min_cases)
      fail($sformatf("%0d cases read, at least %0d expected", cases, min_cases));

    // Poison rate over the two-device trials
    if (test == "double") begin
      rate = trials == 0 ? 0.0 : 100.0 * flagged / trials;
      $display("%0d of %0d two-device trials flagged as poison, %0d missed", flagged, trials,
               misses);
      $display("MEASURE ecc_double_poison_rate %0.3f %% target 99.9", rate);
      if (trials == 0 || longint'(flagged) * 1_000_000 < longint'(trials) * FLAGGED_MIN_PPM) begin
        fail($sformatf("poison rate %0.3f %% is below 99.9 %%", rate));
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("mismatch");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $error("watchdog");
    $finish;
  end

endmodule
