// Extent translation of one host

module jpm_dec_host
  import jpm_pkg::*;
#(
    parameter int EXTENT_LOG2 = 28,
    parameter int DEVICE_LOG2 = 39,
    parameter int EXTENTS = EXT_NUM,
    parameter int HOST = 0,
    // Cycles after a request of the leaving extent enters jpm_trk before its tracker is
    // sure to show in the leave query
    parameter int LEAVE_QUIET = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests from jpm_msg
    input  logic     i_req_valid,
    input  ing_req_t i_req,
    output logic     o_req_ready,

    // Translated requests and drain markers to jpm_trk
    output logic     o_trk_valid,
    output trk_req_t o_trk_req,
    input  logic     i_trk_ready,

    input owner_t [EXTENTS-1:0] i_owner,

    // Shared-extent table, a free entry in it, and lost coherence
    input shx_entry_t [SHX_ENTRIES-1:0] i_shx,
    input logic                         i_shx_free,
    input logic                         i_coh_lost,
    // ENABLE of this host's port
    input logic                         i_port_enable,

    // MAP or UNMAP of this host
    input  logic     i_cmd_req,
    input  ext_cmd_t i_cmd,
    output logic     o_cmd_ack,
    output logic     o_cmd_ok,
    output logic     o_cmd_rw,

    // Leave of this host: its extent entry, and the end that writes its table entry
    // invalid
    input  logic     i_leave_active,
    input  shx_idx_t i_leave_shx,
    input  logic     i_leave_settled,
    output logic     o_leave_quiet,
    input  logic     i_end_req,
    input  ext_idx_t i_end_index,
    output logic     o_end_ack,
    output logic     o_end_ok,
    output logic     o_end_busy,

    output logic     o_init_done,
    output logic     o_err_valid,
    output err_rec_t o_err,
    output logic     o_sram_sec
);

  localparam int LINE_OFF_W = EXTENT_LOG2 - 6;
  localparam int DEV_EXT_W = DEVICE_LOG2 - EXTENT_LOG2;
  localparam int ENTRY_W = EXT_IDX_W + 2;
  localparam int CHECK_W = secded_check_w(ENTRY_W);
  localparam int WORD_W = ENTRY_W + CHECK_W;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int INDEX_W = $clog2(EXTENTS);
  localparam int GROUP_W = ext_group_w(EXTENTS);
  localparam int GROUPS = EXTENTS >> GROUP_W;
  localparam int SWEEP_TIMER_W = 6;
  localparam int SWEEP_WAIT_W = 10;
  localparam ext_idx_t DEV_HIGH = ext_idx_t'(~((32'd1 << DEV_EXT_W) - 1));
  localparam ext_idx_t LAST_INDEX = ext_idx_t'(EXTENTS - 1);

  typedef struct packed {
    logic     valid;
    logic     rw;
    ext_idx_t dev;
  } entry_t;

  // Owner fields that the check compares
  typedef struct packed {
    logic [2:0]        state;
    logic [HOST_W-1:0] host;
    ext_idx_t          index;
  } owner_key_t;

  // The rights bit is left out because the host entry carries the rights
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic owner_key_t owner_key(owner_t owner);
    return '{state: owner.state, host: owner.host, index: owner.index};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef enum logic [2:0] {
    HC_IDLE  = 3'd0,
    HC_DRAIN = 3'd1,
    HC_READ  = 3'd2,
    HC_CHECK = 3'd3,
    HC_APPLY = 3'd4,
    HC_DONE  = 3'd5
  } host_cmd_state_e;

  typedef enum logic [1:0] {
    ES_IDLE  = 2'd0,
    ES_DRAIN = 2'd1,
    ES_APPLY = 2'd2
  } end_state_e;

  // Table port
  logic ram_en;
  logic ram_we;
  ext_idx_t ram_addr;
  entry_t ram_entry;
  logic [CHECK_W-1:0] ram_check;
  logic [WORD_W-1:0] ram_rdata;
  entry_t read_entry;
  logic read_sec;
  logic read_ded;

  // Initial invalidation
  logic init_done_r;
  ext_idx_t init_index_r;

  // Membership of this host at the index read
  ext_idx_t match_index;
  logic [SHX_ENTRIES-1:0] match_hit;
  logic match_any;
  shx_idx_t match_shx;
  ext_idx_t match_dev;
  logic match_rw;
  logic match_leaving;
  entry_t rebuilt_entry;

  // Lookup pipeline
  logic lookup_go;
  ext_idx_t req_index;
  logic req_range;
  logic s1_valid_r;
  logic s1_lookup_r;
  ing_req_t s1_req_r;
  ext_idx_t s1_index_r;
  logic s1_range_r;
  logic s2_valid_r;
  logic s2_lookup_r;
  ing_req_t s2_req_r;
  ext_idx_t s2_index_r;
  logic s2_range_r;
  entry_t s2_entry_r;
  logic s2_ded_r;
  logic s2_hit_r;
  shx_idx_t s2_shx_r;
  ext_idx_t s2_shx_dev_r;
  logic s2_shx_rw_r;
  logic s2_shx_leaving_r;
  logic s2_shx_settled_r;
  logic s2_member;
  logic s2_rebuilt;
  req_op_e s2_private_op;
  owner_key_t [GROUPS-1:0] s2_cand_r;
  owner_key_t s2_owner;
  logic [GROUP_W-1:0] cand_dev;
  dec_err_e s2_err;
  logic s2_is_write;
  trk_req_t s2_trk;

  // Output queue
  logic out_push;
  trk_req_t out_data;
  logic out_full;
  logic out_empty;
  logic [OUT_CNT_W-1:0] out_count;
  logic [OUT_CNT_W:0] in_flight;

  // Entry repair
  logic fix_new;
  logic fix_go;
  logic fix_pending_r;
  ext_idx_t fix_index_r;
  entry_t fix_entry_r;

  // Background sweep
  logic [SWEEP_TIMER_W-1:0] sweep_timer_r;
  logic sweep_due_r;
  logic sweep_force_r;
  logic [SWEEP_WAIT_W-1:0] sweep_wait_r;
  logic sweep_go;
  logic [INDEX_W-1:0] sweep_index_r;

  // Commands
  host_cmd_state_e cmd_state_r;
  host_cmd_state_e cmd_state_nxt;
  logic hold;
  logic cmd_ok_r;
  logic cmd_write_r;
  entry_t cmd_entry_r;
  logic is_map;
  logic is_unmap;
  logic owner_match;
  logic map_ok;
  logic map_entry_free;
  logic map_shared_ok;
  logic unmap_ok;
  logic unmap_member;
  logic member_unmap_ok;
  shx_idx_t cmd_shx;
  owner_key_t cmd_owner;
  logic cmd_rw_r;

  // Leave end
  end_state_e end_state_r;
  logic end_ok_r;
  logic end_write;
  logic leave_push;
  logic leave_pop;
  logic leave_head;
  logic [OUT_CNT_W-1:0] leave_count_r;
  logic [$clog2(LEAVE_QUIET+1)-1:0] leave_recent_r;
  logic leave_s1;
  logic leave_s2;

  logic [3:0] port_users;

  // Records, at most two a request, with two places for those that wait
  logic rec_first_valid;
  err_rec_t rec_first;
  logic rec_second_valid;
  err_rec_t rec_second;
  logic [1:0] spill_count_r;
  err_rec_t [1:0] spill_r;
  logic [1:0] spill_count_nxt;
  err_rec_t [1:0] spill_nxt;
  logic err_valid_nxt;
  err_rec_t err_nxt;
  logic [2:0] rec_total;

  logic err_valid_r;
  err_rec_t err_r;
  logic sram_sec_r;

  // The owner table must hold every device extent
  if ((1 << DEV_EXT_W) > EXTENTS) begin : g_extents_check
    $error("jpm_dec_host: %0d extents cannot hold a device of %0d", EXTENTS, 1 << DEV_EXT_W);
  end

  // Split the host line address
  assign req_index = i_req.addr[LINE_OFF_W+:EXT_IDX_W];
  assign req_range = |i_req.addr[HADDR_W-1:LINE_OFF_W+INDEX_W];

  // Accept a request when its result is sure of a place in the output queue
  assign in_flight = (OUT_CNT_W + 1)'(s1_valid_r) + (OUT_CNT_W + 1)'(s2_valid_r) +
      (OUT_CNT_W + 1)'(out_count);
  assign hold = i_cmd_req || cmd_state_r != HC_IDLE || i_end_req || end_state_r != ES_IDLE;
  assign o_req_ready = i_rst_n && init_done_r && !hold && !fix_pending_r && !sweep_force_r &&
      in_flight < (OUT_CNT_W + 1)'(OUT_DEPTH);
  assign lookup_go = i_req_valid && o_req_ready;

  // Share the table port
  assign fix_go = fix_pending_r && init_done_r && cmd_state_r != HC_READ && cmd_state_r != HC_APPLY;
  assign sweep_go = sweep_due_r && init_done_r && !hold && !fix_pending_r && !lookup_go &&
      in_flight < (OUT_CNT_W + 1)'(OUT_DEPTH);

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_entry = '0;
    if (!init_done_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_index_r;
    end else if (cmd_state_r == HC_APPLY) begin
      ram_en    = cmd_write_r;
      ram_we    = 1'b1;
      ram_addr  = i_cmd.index;
      ram_entry = cmd_entry_r;
    end else if (cmd_state_r == HC_READ) begin
      ram_en   = 1'b1;
      ram_addr = i_cmd.index;
    end else if (end_state_r == ES_APPLY) begin
      ram_en   = end_write;
      ram_we   = 1'b1;
      ram_addr = i_end_index;
    end else if (fix_go) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = fix_index_r;
      ram_entry = fix_entry_r;
    end else if (lookup_go) begin
      ram_en   = 1'b1;
      ram_addr = req_index;
    end else if (sweep_go) begin
      ram_en   = 1'b1;
      ram_addr = ext_idx_t'(sweep_index_r);
    end
  end

  jpm_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_enc (
      .i_data (ram_entry),
      .o_check(ram_check)
  );

  jpm_ram_1rw #(
      .DEPTH(EXTENTS),
      .WIDTH(WORD_W)
  ) u_table (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr[INDEX_W-1:0]),
      .i_wdata({ram_check, ram_entry}),
      .o_rdata(ram_rdata)
  );

  jpm_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_dec (
      .i_data (ram_rdata[ENTRY_W-1:0]),
      .i_check(ram_rdata[WORD_W-1:ENTRY_W]),
      .o_data (read_entry),
      .o_sec  (read_sec),
      .o_ded  (read_ded)
  );

  // Write every entry invalid after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_index_r <= '0;
    end else if (!init_done_r) begin
      init_index_r <= init_index_r + 1'b1;
      if (init_index_r == LAST_INDEX) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // Stage 1, the table read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s1_lookup_r <= 1'b0;
    end else begin
      s1_valid_r  <= lookup_go || sweep_go;
      s1_lookup_r <= lookup_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_go) begin
      s1_req_r   <= i_req;
      s1_index_r <= req_index;
      s1_range_r <= req_range;
    end else if (sweep_go) begin
      s1_req_r   <= '0;
      s1_index_r <= ext_idx_t'(sweep_index_r);
      s1_range_r <= 1'b0;
    end
  end

  // Stage 2, the corrected entry and the first level of the owner read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r  <= 1'b0;
      s2_lookup_r <= 1'b0;
    end else begin
      s2_valid_r  <= s1_valid_r;
      s2_lookup_r <= s1_lookup_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_req_r         <= s1_req_r;
      s2_index_r       <= s1_index_r;
      s2_range_r       <= s1_range_r;
      s2_entry_r       <= read_ded && match_any ? rebuilt_entry : read_entry;
      s2_ded_r         <= read_ded;
      s2_hit_r         <= match_any;
      s2_shx_r         <= match_shx;
      s2_shx_dev_r     <= match_dev;
      s2_shx_rw_r      <= match_rw;
      s2_shx_leaving_r <= match_leaving;
      s2_shx_settled_r <= match_leaving && i_leave_settled && match_shx == i_leave_shx;
    end
  end

  // Find the shared-extent entry where this host is a member at the index read. A
  // command reads its own index while the pipeline is empty.
  assign match_index = s1_valid_r ? s1_index_r : i_cmd.index;

  always_comb begin
    match_shx     = '0;
    match_dev     = '0;
    match_rw      = 1'b0;
    match_leaving = 1'b0;
    for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
      match_hit[entry] = i_shx[entry].valid && i_shx[entry].member[HOST] &&
          i_shx[entry].index[HOST] == match_index;
      if (match_hit[entry]) begin
        match_shx     |= shx_idx_t'(entry);
        match_dev     |= i_shx[entry].dev;
        match_rw      |= i_shx[entry].rw[HOST];
        match_leaving |= i_shx[entry].leaving[HOST];
      end
    end
  end

  assign match_any = |match_hit;
  assign rebuilt_entry = '{valid: 1'b1, rw: match_rw, dev: match_dev};

  // A command borrows the first owner stage while the pipeline is empty, to read
  // the owner of its own extent without a port of its own
  assign cand_dev = s1_valid_r ? read_entry.dev[GROUP_W-1:0] : i_cmd.dev[GROUP_W-1:0];

  always_ff @(posedge i_clk) begin
    if (s1_valid_r || cmd_state_r == HC_READ) begin
      for (int group = 0; group < GROUPS; group++) begin
        s2_cand_r[group] <= owner_key(i_owner[{group[INDEX_W-GROUP_W-1:0], cand_dev}]);
      end
    end
  end

  // Check the entry and its owner
  assign s2_owner = s2_cand_r[s2_entry_r.dev[INDEX_W-1:GROUP_W]];
  assign s2_private_op = s2_req_r.op == REQ_RD_OWN ? REQ_RD :
      (s2_req_r.op == REQ_WB ? REQ_WR_FULL : s2_req_r.op);
  assign s2_is_write = s2_private_op != REQ_RD;

  // A member's entry that read back with a double-bit error was rebuilt from the
  // shared-extent table
  assign s2_rebuilt = s2_ded_r && s2_hit_r;
  assign s2_member = s2_hit_r && (s2_ded_r || s2_entry_r.dev == s2_shx_dev_r);

  always_comb begin
    s2_err = DE_NONE;
    if (s2_range_r) begin
      s2_err = DE_RANGE;
    end else if (s2_ded_r && !s2_hit_r) begin
      s2_err = DE_TABLE_ECC;
    end else if (!s2_entry_r.valid) begin
      s2_err = DE_UNMAPPED;
    end else if (|(s2_entry_r.dev & DEV_HIGH)) begin
      s2_err = DE_RANGE;
    end else if (s2_member) begin
      if (s2_shx_leaving_r && s2_req_r.op != REQ_WB) begin
        s2_err = DE_LEAVING;
      end else if (s2_req_r.op != REQ_RD && !s2_shx_rw_r) begin
        s2_err = DE_READONLY;
      end else if (s2_shx_settled_r) begin
        // No entry of the extent names the host and no snoop of it there is left, so the WB
        // is stale and its data is already in. It fails as for a host that is not a member.
        s2_err = DE_OWNER;
      end
    end else if (s2_is_write && !s2_entry_r.rw) begin
      s2_err = DE_READONLY;
    end else if (s2_owner.state != XS_OWNED || s2_owner.host != HOST_W'(HOST) ||
                 s2_owner.index != s2_index_r) begin
      s2_err = DE_OWNER;
    end
  end

  // Only a request that passes on a shared extent keeps RD_OWN and WB
  always_comb begin
    s2_trk          = '0;
    s2_trk.op       = s2_private_op;
    s2_trk.tag      = s2_req_r.tag;
    s2_trk.wdb_slot = s2_req_r.wdb_slot;
    s2_trk.err      = s2_err;
    if (s2_err == DE_NONE) begin
      s2_trk.dline = (dline_t'(s2_entry_r.dev) << LINE_OFF_W) |
          dline_t'(s2_req_r.addr[LINE_OFF_W-1:0]);
      if (s2_member) begin
        s2_trk.shared = 1'b1;
        s2_trk.shx    = s2_shx_r;
        s2_trk.op     = s2_req_r.op;
      end
    end
  end

  // Queue translated requests and drain markers in stream order
  always_comb begin
    out_push = s2_valid_r && s2_lookup_r;
    out_data = s2_trk;
    if (cmd_state_r == HC_APPLY && cmd_ok_r && is_unmap) begin
      out_push = 1'b1;
      out_data = '0;
      out_data.drain = 1'b1;
      out_data.dline = dline_t'(i_cmd.dev);
    end
  end

  // Each entry carries whether it is a request of the leaving extent
  jpm_fifo #(
      .WIDTH($bits(trk_req_t) + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data ({leave_push, out_data}),
      .o_full (out_full),
      .i_pop  (o_trk_valid && i_trk_ready),
      .o_data ({leave_head, o_trk_req}),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  // Handshakes stay quiet from the first cycle of a reset
  assign o_trk_valid = i_rst_n && !out_empty;

  // Report translation errors and a double-bit error found by the sweep. A rebuilt
  // member entry raises code 5 ahead of the request's own record.
  always_comb begin
    rec_first_valid  = s2_valid_r && (s2_lookup_r ? s2_err != DE_NONE || s2_rebuilt : s2_ded_r);
    rec_first.tag    = s2_req_r.tag;
    rec_first.code   = s2_err == DE_LEAVING ? ER_LEAVING : 5'(s2_err);
    rec_first.addr   = s2_req_r.addr;
    rec_second_valid = s2_valid_r && s2_lookup_r && s2_rebuilt && s2_err != DE_NONE;
    rec_second       = rec_first;
    if (!s2_lookup_r) begin
      rec_first.code = ER_TABLE_ECC;
      rec_first.addr = haddr_t'(s2_index_r) << LINE_OFF_W;
    end else if (s2_rebuilt) begin
      rec_first.code = ER_TABLE_ECC;
    end
  end

  // Send the oldest record and keep the rest in order
  always_comb begin
    err_rec_t [2:0] line_up;
    line_up   = '0;
    rec_total = '0;
    for (int place = 0; place < 2; place++) begin
      if (2'(place) < spill_count_r) begin
        line_up[rec_total[1:0]] = spill_r[place];
        rec_total = rec_total + 1'b1;
      end
    end
    if (rec_first_valid) begin
      line_up[rec_total[1:0]] = rec_first;
      rec_total = rec_total + 1'b1;
    end
    if (rec_second_valid && rec_total < 3'd3) begin
      line_up[rec_total[1:0]] = rec_second;
      rec_total = rec_total + 1'b1;
    end
    err_valid_nxt   = rec_total != '0;
    err_nxt         = line_up[0];
    spill_nxt       = {line_up[2], line_up[1]};
    spill_count_nxt = rec_total == '0 ? 2'd0 : 2'(rec_total - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r   <= 1'b0;
      spill_count_r <= '0;
      sram_sec_r    <= 1'b0;
    end else begin
      err_valid_r   <= err_valid_nxt;
      spill_count_r <= spill_count_nxt;
      sram_sec_r    <= read_sec && (s1_valid_r || cmd_state_r == HC_CHECK);
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_valid_nxt) begin
      err_r <= err_nxt;
    end
    spill_r <= spill_nxt;
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_sram_sec = sram_sec_r;
  assign o_init_done = init_done_r;

  // Rewrite an entry read with a bit error, corrected, rebuilt or invalid
  assign fix_new = s1_valid_r && (read_sec || read_ded);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_pending_r <= 1'b0;
    end else if (fix_new && (!fix_pending_r || fix_go)) begin
      fix_pending_r <= 1'b1;
    end else if (fix_go) begin
      fix_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fix_new && (!fix_pending_r || fix_go)) begin
      fix_index_r <= s1_index_r;
      fix_entry_r <= read_ded ? (match_any ? rebuilt_entry : '0) : read_entry;
    end
  end

  // Sweep one entry per timer period in a free cycle. A sweep that has waited 1,024
  // cycles takes a lookup slot, which costs a busy host one slot in about 1,100.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_timer_r <= '0;
      sweep_wait_r  <= '0;
      sweep_due_r   <= 1'b0;
      sweep_force_r <= 1'b0;
      sweep_index_r <= '0;
    end else begin
      sweep_timer_r <= sweep_timer_r + 1'b1;
      if (sweep_go) begin
        sweep_due_r   <= 1'b0;
        sweep_force_r <= 1'b0;
        sweep_wait_r  <= '0;
        sweep_index_r <= sweep_index_r + 1'b1;
      end else if (sweep_due_r) begin
        sweep_wait_r  <= sweep_wait_r + 1'b1;
        sweep_force_r <= &sweep_wait_r;
      end else if (&sweep_timer_r && init_done_r) begin
        sweep_due_r <= 1'b1;
      end
    end
  end


  // Apply a command once the pipeline is empty
  assign is_map = i_cmd.op == XC_MAP;
  assign is_unmap = i_cmd.op == XC_UNMAP;
  // The states a command accepts are left only by commands, so the owner read in
  // the cycle before cannot have moved under it
  assign cmd_owner = s2_cand_r[i_cmd.dev[INDEX_W-1:GROUP_W]];
  // A member's entry with a double-bit error is not free, because it will be rebuilt
  assign map_entry_free = !read_entry.valid || (read_ded && !match_any);
  assign map_shared_ok = !i_coh_lost && i_port_enable && ((cmd_owner.state == XS_CLEAN && i_shx_free) ||
      (cmd_owner.state == XS_SHARED && !i_shx[cmd_owner.index[SHX_IDX_W-1:0]].member[HOST]));
  assign map_ok = is_map && map_entry_free &&
      (i_cmd.shared ? map_shared_ok : cmd_owner.state == XS_CLEAN);
  assign cmd_shx = cmd_owner.index[SHX_IDX_W-1:0];
  assign unmap_member = cmd_owner.state == XS_SHARED;
  assign member_unmap_ok = unmap_member && i_shx[cmd_shx].member[HOST] &&
      i_shx[cmd_shx].index[HOST] == i_cmd.index && !i_shx[cmd_shx].leaving[HOST];
  assign unmap_ok = is_unmap && (owner_match || member_unmap_ok);
  assign owner_match = cmd_owner.state == XS_OWNED && cmd_owner.host == i_cmd.host &&
      cmd_owner.index == i_cmd.index;

  always_comb begin
    cmd_state_nxt = cmd_state_r;
    case (cmd_state_r)
      HC_IDLE: begin
        if (i_cmd_req) begin
          cmd_state_nxt = HC_DRAIN;
        end
      end
      HC_DRAIN: begin
        if (!s1_valid_r && !s2_valid_r && !fix_pending_r && !out_full) begin
          cmd_state_nxt = HC_READ;
        end
      end
      HC_READ:  cmd_state_nxt = HC_CHECK;
      HC_CHECK: cmd_state_nxt = HC_APPLY;
      HC_APPLY: cmd_state_nxt = HC_DONE;
      HC_DONE: begin
        if (!i_cmd_req) begin
          cmd_state_nxt = HC_IDLE;
        end
      end
      default:  cmd_state_nxt = HC_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_state_r <= HC_IDLE;
    end else begin
      cmd_state_r <= cmd_state_nxt;
    end
  end

  // Decide from the entry read and the owner of the device extent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_ok_r    <= 1'b0;
      cmd_write_r <= 1'b0;
      cmd_entry_r <= '0;
      cmd_rw_r    <= 1'b0;
    end else if (cmd_state_r == HC_CHECK) begin
      cmd_entry_r <= '0;
      cmd_rw_r    <= read_entry.rw;
      if (is_map) begin
        cmd_ok_r          <= map_ok;
        cmd_write_r       <= map_ok;
        cmd_entry_r.valid <= 1'b1;
        cmd_entry_r.rw    <= i_cmd.rw;
        cmd_entry_r.dev   <= i_cmd.dev;
      end else begin
        // Leave an entry that maps another extent, which a table error can leave behind.
        // A member keeps its entry until its leave ends.
        cmd_ok_r    <= unmap_ok;
        cmd_write_r <= unmap_ok && !unmap_member &&
            (read_ded || !read_entry.valid || read_entry.dev == i_cmd.dev);
      end
    end
  end

  assign o_cmd_ack = cmd_state_r == HC_APPLY;
  assign o_cmd_ok  = cmd_ok_r;
  assign o_cmd_rw  = cmd_rw_r;

  // Mark the queued requests of the leaving extent
  assign leave_push = out_push && i_leave_active && !out_data.drain && out_data.shared &&
      out_data.shx == i_leave_shx;
  assign leave_pop = o_trk_valid && i_trk_ready && leave_head;

  // Count them, and time each one from its hand-off to the trackers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leave_count_r  <= '0;
      leave_recent_r <= '0;
    end else begin
      leave_count_r <= leave_count_r + OUT_CNT_W'(leave_push) - OUT_CNT_W'(leave_pop);
      if (leave_pop) begin
        leave_recent_r <= $bits(leave_recent_r)'(LEAVE_QUIET);
      end else if (leave_recent_r != '0) begin
        leave_recent_r <= leave_recent_r - 1'b1;
      end
    end
  end

  // Find the leaving extent in the two stages
  assign leave_s1 = s1_valid_r && s1_lookup_r && match_any && match_shx == i_leave_shx &&
      !i_leave_settled;
  assign leave_s2 = s2_valid_r && s2_lookup_r && s2_hit_r && s2_shx_r == i_leave_shx &&
      !s2_shx_settled_r;
  assign o_leave_quiet = i_leave_active && !leave_s1 && !leave_s2 && leave_count_r == '0 &&
      leave_recent_r == '0;

  // End a leave with the pipeline held and empty. A request of the extent that slipped in
  // before the hold makes the end fail, and the leave asks again later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_state_r <= ES_IDLE;
      end_ok_r    <= 1'b0;
    end else begin
      case (end_state_r)
        ES_IDLE: begin
          if (i_end_req && cmd_state_r == HC_IDLE) begin
            end_state_r <= ES_DRAIN;
          end
        end
        ES_DRAIN: begin
          if (!s1_valid_r && !s2_valid_r && !fix_pending_r) begin
            end_state_r <= ES_APPLY;
            end_ok_r    <= o_leave_quiet;
          end
        end
        default: end_state_r <= ES_IDLE;
      endcase
    end
  end

  assign end_write = end_ok_r;
  assign o_end_ack = end_state_r == ES_APPLY;
  assign o_end_ok  = end_ok_r;
  assign o_end_busy = end_state_r != ES_IDLE;

  // Assertions
  // The proof front end has no $onehot0, so the port check clears the lowest set bit
  assign port_users = {
    lookup_go,
    sweep_go,
    fix_go && cmd_state_r != HC_READ && cmd_state_r != HC_APPLY && end_state_r != ES_APPLY,
    end_state_r == ES_APPLY && end_write
  };

  a_trk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trk_valid && !i_trk_ready |=> o_trk_valid && $stable(
      o_trk_req
  ));
  a_no_lookup_in_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_go |-> !hold);
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight <= (OUT_CNT_W + 1)'(OUT_DEPTH));
  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (port_users & (port_users - 1'b1)) == '0);
  a_command_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_state_r inside {HC_READ, HC_CHECK, HC_APPLY} |-> !lookup_go && !sweep_go);
  a_owner_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_state_r == HC_READ |-> !s1_valid_r);
  a_refused_writes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_state_r == HC_APPLY && !cmd_ok_r |-> !ram_en && !out_push);
  a_record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spill_count_r != 2'd2 || !rec_second_valid);
  a_one_membership :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (match_hit & (match_hit - 1'b1)) == '0);
  a_shared_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_push && out_data.shared |-> !out_data.drain && out_data.err == DE_NONE && s2_member);
  a_settled_wb_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_push && s2_lookup_r && s2_shx_settled_r |-> !out_data.shared);
  a_end_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_state_r != ES_IDLE |-> cmd_state_r == HC_IDLE && !i_cmd_req);
  a_end_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_state_r == ES_APPLY |-> !s1_valid_r && !s2_valid_r && !lookup_go && !sweep_go);
  a_not_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !o_req_ready);

endmodule
