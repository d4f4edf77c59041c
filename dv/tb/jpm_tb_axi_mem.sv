// AXI4 memory model

module jpm_tb_axi_mem
  import jpm_tb_ecc_pkg::*;
#(
    parameter int PORT = 0,
    parameter int DEVICE_LOG2 = 23
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_awvalid,
    output logic         o_awready,
    input  logic [  5:0] i_awid,
    input  logic [ 39:0] i_awaddr,
    input  logic [  7:0] i_awlen,
    input  logic [  2:0] i_awsize,
    input  logic [  1:0] i_awburst,
    input  logic         i_wvalid,
    output logic         o_wready,
    input  logic [511:0] i_wdata,
    input  logic [ 63:0] i_wstrb,
    input  logic         i_wlast,
    input  logic [127:0] i_wuser,
    output logic         o_bvalid,
    input  logic         i_bready,
    output logic [  5:0] o_bid,
    output logic [  1:0] o_bresp,
    input  logic         i_arvalid,
    output logic         o_arready,
    input  logic [  5:0] i_arid,
    input  logic [ 39:0] i_araddr,
    input  logic [  7:0] i_arlen,
    input  logic [  2:0] i_arsize,
    input  logic [  1:0] i_arburst,
    output logic         o_rvalid,
    input  logic         i_rready,
    output logic [  5:0] o_rid,
    output logic [511:0] o_rdata,
    output logic [  1:0] o_rresp,
    output logic         o_rlast,
    output logic [127:0] o_ruser
);

  localparam int NUM_IDS = 64;
  localparam int MAX_OUTSTANDING = 256;
  localparam int TOKEN_LINE = 6;
  localparam int TOKEN_RATE = 5;
  localparam int TOKEN_CAP = 24;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    bit [5:0] id;
    longint   line;
    longint   start_cycle;
    longint   ready_cycle;
  } request_t;

  typedef struct {
    line_data_t data;
    line_user_t user;
  } beat_t;

  // Knobs
  int          min_latency = 60;
  int          max_latency = 150;
  int          ready_pct = 100;
  int          resp_gap_pct = 0;
  bit          bandwidth_limit = 1;
  int          exokay_pct = 0;
  int          error_pct = 0;
  int          device_fault_pct = 0;
  int          device_fault_dev = 0;
  int          device_fault_dev2 = -1;
  fault_kind_e device_fault_kind = FAULT_RANDOM;
  bit          hold_responses = 0;

  // Response of a read that a line fault marks as an AXI error, SLVERR or DECERR
  logic [1:0]  line_error_resp = RESP_SLVERR;

  // Device lines whose reads stay unanswered while listed
  bit          hold_read_line[longint];

  // Statistics
  longint      cycle = 0;
  longint      reads = 0;
  longint      writes = 0;
  longint      corrected_reads = 0;
  longint      uncorrectable_reads = 0;
  longint      error_responses = 0;
  longint      poison_writes = 0;
  longint      writebacks = 0;
  longint      last_read_latency = 0;
  longint      corrected_lines[longint];

  line_data_t  store_data[longint];
  line_user_t  store_user[longint];
  bit          store_poison[longint];

  // Device lines that a test expects to be written poisoned once, after an internal memory error
  bit          expect_poison[longint];

  request_t    read_q[NUM_IDS][$];
  request_t    write_q[NUM_IDS][$];
  request_t    aw_q[$];
  beat_t       w_q[$];
  int          reads_open = 0;
  int          writes_open = 0;
  int          tokens = TOKEN_CAP;
  request_t    r_current;
  request_t    b_current;
  bit          rst_q = 1;

  // Previous-cycle view of the manager channels
  bit          ar_held = 0;
  bit          aw_held = 0;
  bit          w_held = 0;
  bit [5:0]    ar_id_q;
  bit [39:0]   ar_addr_q;
  bit [5:0]    aw_id_q;
  bit [39:0]   aw_addr_q;
  line_data_t  w_data_q;
  line_user_t  w_user_q;

  function automatic void report(string message);
    tb_top.fail($sformatf("axi%0d: %s", PORT, message));
  endfunction

  function automatic longint device_line(longint line);
    return ((line >> 2) << 4) | (longint'(PORT) << 2) | (line & 3);
  endfunction

  // Lines never written hold stale data with a good code
  function automatic line_data_t stale_data(longint line);
    line_data_t data;
    bit [31:0] state = 32'h9E37_79B9 ^ 32'(device_line(line) * 32'h85EB_CA6B);
    for (int w = 0; w < 16; w++) begin
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      data[32*w+:32] = state;
    end
    for (int w = 0; w < 8; w++) data[64*w+56+:8] = 8'h5A;
    return data;
  endfunction

  function automatic int latency(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Check the fixed transaction shape
  function automatic void check_request(string channel, bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                                        bit [1:0] burst);
    if (len != 0) report($sformatf("%s length %0d, expected 0", channel, len));
    if (size != 3'd6) report($sformatf("%s size %0d, expected 6", channel, size));
    if (burst != 2'b01) report($sformatf("%s burst %0d, expected INCR", channel, burst));
    if (addr[5:0] != 0) report($sformatf("%s address %h not line aligned", channel, addr));
    if ((addr >> (DEVICE_LOG2 - 2)) != 0) report($sformatf("%s address %h beyond the port", channel, addr));
  endfunction

  function automatic void accept_read();
    request_t request;
    check_request("AR", i_araddr, i_arlen, i_arsize, i_arburst);
    request.id = i_arid;
    request.line = longint'(i_araddr >> 6);
    request.start_cycle = cycle;
    request.ready_cycle = cycle + latency(min_latency, max_latency);
    read_q[i_arid].push_back(request);
    reads_open++;
    reads++;
    tokens -= TOKEN_LINE;
  endfunction

  function automatic void accept_address_write();
    request_t request;
    check_request("AW", i_awaddr, i_awlen, i_awsize, i_awburst);
    request.id = i_awid;
    request.line = longint'(i_awaddr >> 6);
    request.start_cycle = cycle;
    aw_q.push_back(request);
  endfunction

  function automatic void accept_write_data();
    beat_t beat;
    if (i_wstrb != '1) report($sformatf("WSTRB %h, expected all ones", i_wstrb));
    if (!i_wlast) report("WLAST low on a single-beat write");
    beat.data = i_wdata;
    beat.user = i_wuser;
    w_q.push_back(beat);
    tokens -= TOKEN_LINE;
  endfunction

  // Store a write and check its code
  function automatic void perform_write(request_t request, beat_t beat);
    longint line = request.line;
    longint dline = device_line(line);
    bit poison = 0;
    if (beat.user != encode_line(beat.data)) begin
      bit allowed = store_poison.exists(line) && store_poison[line];
      if (line_faults.exists(dline) && line_faults[dline].devices >= 2) allowed = 1;
      if (device_fault_pct > 0 && device_fault_dev2 >= 0) allowed = 1;
      if (expect_poison.exists(dline)) begin
        allowed = 1;
        expect_poison.delete(dline);
      end
      if (!poison_is_robust(beat.data, beat.user)) begin
        report($sformatf("write of line %h: WUSER does not match the data and is not a robust poison", dline));
      end else if (!allowed) begin
        report($sformatf("poison written to device line %h, which never read uncorrectable", dline));
      end
      poison = 1;
      poison_writes++;
    end
    store_data[line] = beat.data;
    store_user[line] = beat.user;
    store_poison[line] = poison;
    if (corrected_lines.exists(line)) begin
      corrected_lines.delete(line);
      writebacks++;
    end
    writes++;
    request.ready_cycle = cycle + latency(min_latency / 2, max_latency / 2);
    write_q[request.id].push_back(request);
    writes_open++;
  endfunction

  // Build read data with faults applied
  function automatic void read_line(input longint line, output line_data_t data, output line_user_t user,
                                    output logic [1:0] resp);
    longint dline = device_line(line);
    bit faulted = 0;
    if (store_data.exists(line)) begin
      data = store_data[line];
      user = store_user[line];
      faulted = store_poison[line];
    end else begin
      data = stale_data(line);
      user = encode_line(data);
    end
    resp = ($urandom_range(99) < exokay_pct) ? RESP_EXOKAY : RESP_OKAY;
    if ($urandom_range(99) < error_pct) resp = RESP_SLVERR;
    if (line_faults.exists(dline)) begin
      line_fault_t fault = line_faults[dline];
      if (fault.axi_error) resp = line_error_resp;
      if (fault.devices > 0) begin
        apply_line_fault(data, user, fault);
        faulted = 1;
      end
    end else if (device_fault_pct > 0 && $urandom_range(99) < device_fault_pct) begin
      apply_device_fault(data, user, device_fault_dev, device_fault_kind, random_flip());
      if (device_fault_dev2 >= 0) begin
        apply_device_fault(data, user, device_fault_dev2, device_fault_kind, random_flip());
      end
      faulted = 1;
    end
    if (faulted) begin
      line_data_t corrected;
      int device;
      case (decode_line(data, user, corrected, device))
        DEC_CORRECTED: begin
          corrected_reads++;
          if (!corrected_lines.exists(line)) corrected_lines[line] = cycle;
        end
        DEC_UNCORRECTABLE: uncorrectable_reads++;
        default: ;
      endcase
    end
    if (resp == RESP_SLVERR || resp == RESP_DECERR) error_responses++;
  endfunction

  // Pick a ready response in any ID, the oldest first within an ID
  function automatic int pick_ready(ref request_t queues[NUM_IDS][$]);
    int candidates[$];
    for (int id = 0; id < NUM_IDS; id++) begin
      if (queues[id].size() != 0 && queues[id][0].ready_cycle <= cycle) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // The same for reads, passing over an ID whose oldest read is of a held line
  function automatic int pick_ready_read();
    int candidates[$];
    for (int id = 0; id < NUM_IDS; id++) begin
      if (read_q[id].size() != 0 && read_q[id][0].ready_cycle <= cycle &&
          !hold_read_line.exists(device_line(read_q[id][0].line)))
        candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic void clear_state();
    for (int id = 0; id < NUM_IDS; id++) begin
      read_q[id].delete();
      write_q[id].delete();
    end
    aw_q.delete();
    w_q.delete();
    reads_open = 0;
    writes_open = 0;
    tokens = TOKEN_CAP;
    ar_held = 0;
    aw_held = 0;
    w_held = 0;
  endfunction

  // Check that held requests stay valid and stable
  function automatic void check_stability();
    if (ar_held && !(i_arvalid && i_arid == ar_id_q && i_araddr == ar_addr_q)) begin
      report("AR changed or dropped before ARREADY");
    end
    if (aw_held && !(i_awvalid && i_awid == aw_id_q && i_awaddr == aw_addr_q)) begin
      report("AW changed or dropped before AWREADY");
    end
    if (w_held && !(i_wvalid && i_wdata == w_data_q && i_wuser == w_user_q)) begin
      report("W changed or dropped before WREADY");
    end
  endfunction

  always @(posedge i_clk) begin
    cycle++;

    // Nothing may move in reset or in the cycle it is released
    if (!rst_q && (i_awvalid || i_wvalid || i_arvalid || i_rready || i_bready)) begin
      report("manager valid or ready high in reset or in the cycle after it");
    end
    if (rst_q && i_rst_n && !(i_rready && i_bready)) report("RREADY or BREADY low outside reset");

    if (!i_rst_n) begin
      clear_state();
      o_awready <= 0;
      o_wready  <= 0;
      o_arready <= 0;
      o_rvalid  <= 0;
      o_bvalid  <= 0;
      o_rid     <= 0;
      o_rdata   <= 0;
      o_ruser   <= 0;
      o_rresp   <= 0;
      o_rlast   <= 0;
      o_bid     <= 0;
      o_bresp   <= 0;
    end else begin
      bit offer_read;
      bit offer_write;
      bit r_free;
      bit b_free;
      int id;

      check_stability();

      // Accept requests
      if (i_arvalid && o_arready) accept_read();
      if (i_awvalid && o_awready) accept_address_write();
      if (i_wvalid && o_wready) accept_write_data();
      while (aw_q.size() != 0 && w_q.size() != 0) perform_write(aw_q.pop_front(), w_q.pop_front());

      ar_held = i_arvalid && !o_arready;
      aw_held = i_awvalid && !o_awready;
      w_held = i_wvalid && !o_wready;
      ar_id_q = i_arid;
      ar_addr_q = i_araddr;
      aw_id_q = i_awid;
      aw_addr_q = i_awaddr;
      w_data_q = i_wdata;
      w_user_q = i_wuser;

      // Retire delivered responses
      r_free = !o_rvalid;
      if (o_rvalid && i_rready) begin
        last_read_latency = cycle - r_current.start_cycle;
        reads_open--;
        r_free = 1;
      end
      b_free = !o_bvalid;
      if (o_bvalid && i_bready) begin
        writes_open--;
        b_free = 1;
      end

      // Present the next read response
      if (r_free) begin
        id = hold_responses ? -1 : pick_ready_read();
        if (id >= 0 && $urandom_range(99) >= resp_gap_pct) begin
          line_data_t data;
          line_user_t user;
          logic [1:0] resp;
          r_current = read_q[id].pop_front();
          read_line(r_current.line, data, user, resp);
          o_rvalid <= 1;
          o_rid    <= r_current.id;
          o_rdata  <= data;
          o_ruser  <= user;
          o_rresp  <= resp;
          o_rlast  <= 1;
        end else begin
          o_rvalid <= 0;
        end
      end

      // Present the next write response
      if (b_free) begin
        id = hold_responses ? -1 : pick_ready(write_q);
        if (id >= 0 && $urandom_range(99) >= resp_gap_pct) begin
          b_current = write_q[id].pop_front();
          o_bvalid <= 1;
          o_bid    <= b_current.id;
          o_bresp  <= ($urandom_range(99) < exokay_pct) ? RESP_EXOKAY : RESP_OKAY;
        end else begin
          o_bvalid <= 0;
        end
      end

      // Offer bandwidth for the next cycle
      if (bandwidth_limit) tokens = (tokens + TOKEN_RATE > TOKEN_CAP) ? TOKEN_CAP : tokens + TOKEN_RATE;
      else tokens = TOKEN_CAP;
      if ($urandom_range(1)) begin
        offer_read  = tokens >= TOKEN_LINE && reads_open < MAX_OUTSTANDING;
        offer_write = tokens >= (offer_read ? 2 : 1) * TOKEN_LINE && writes_open < MAX_OUTSTANDING;
      end else begin
        offer_write = tokens >= TOKEN_LINE && writes_open < MAX_OUTSTANDING;
        offer_read  = tokens >= (offer_write ? 2 : 1) * TOKEN_LINE && reads_open < MAX_OUTSTANDING;
      end
      o_arready <= offer_read && $urandom_range(99) < ready_pct;
      o_wready  <= offer_write && $urandom_range(99) < ready_pct;
      o_awready <= aw_q.size() < MAX_OUTSTANDING && $urandom_range(99) < ready_pct;
    end

    rst_q = i_rst_n;
  end

endmodule
