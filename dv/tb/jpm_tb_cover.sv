// Test plan cover points

// Link events seen by one host link partner
module jpm_tb_cover_link
  import jpm_tb_pkg::*;
#(
    parameter int HOST = 0
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_link_up,
    input int           i_width,
    input int           i_skip_lane,
    input int           i_half,
    input logic [  8:0] i_bad_lanes,
    input logic         i_discard,
    input logic [  7:0] i_tail_seq,
    input logic [  7:0] i_ack_ptr,
    input logic [  7:0] i_tx_ptr,
    input logic [  7:0] i_expected_seq,
    input int           i_crc1_errors,
    input int           i_crc2_errors,
    input int           i_idle_crc_errors,
    input int           i_naks_sent,
    input int           i_naks_received,
    input int           i_replay_timeouts,
    input longint       i_lost_nak_cycle,
    input longint       i_credits_owed,
    input int           i_malformed_kind,
    input int           i_malformed_sent,
    input logic         i_overrun_active,
    input logic         i_mark_next_flit,
    input logic         i_tag_reused,
    input longint       i_bursts,
    input int           i_stuck          [TB_LANES]
);

  // Event kinds
  typedef enum int {
    EV_NAK_FROM_HOST = 0,
    EV_NAK_FROM_BLOCK = 1,
    EV_HOST_REPLAY_TIMEOUT = 2,
    EV_CRC1_FAIL = 3,
    EV_CRC2_FAIL = 4,
    EV_IDLE_CRC_FAIL = 5,
    EV_BIT_ERROR_BURST = 6
  } link_event_e;

  typedef enum int {
    CC_SECOND_ERROR_IN_BLOCK_REPLAY = 0,
    CC_SECOND_NAK_IN_HOST_REPLAY = 1,
    CC_ACK_LOST_ACROSS_WRAP = 2,
    CC_NAK_LOST_ACROSS_WRAP = 3,
    CC_HEADER_CRC_WITH_CREDITS = 4,
    CC_LANE_DIES_IN_REPLAY = 5
  } link_corner_e;

  typedef enum int {
    DOWN_IDLE = 0,
    DOWN_UNACKED = 1,
    DOWN_HOST_REPLAYING = 2,
    DOWN_BLOCK_REPLAY_AWAITED = 3
  } link_down_e;

  typedef enum int {
    BAD_CREDIT_OVERRUN = 100,
    BAD_CREDIT_RETURN = 101,
    BAD_LIVE_TAG = 102
  } bad_host_e;

  int width_seen;
  int half_seen;
  int spare_used;
  int bad_count;
  int after_retrain;
  int width_bad;
  int event_seen;
  int corner_seen;
  int down_seen;
  int bad_seen;

  covergroup cg_link_up;
    cp_width: coverpoint width_seen {bins x8 = {8}; bins x4 = {4};}
    cp_half: coverpoint half_seen {bins lower = {0}; bins upper = {1};}
    cp_spare: coverpoint spare_used {bins spare_idle = {0}; bins spare_steered_in = {1};}
    cp_bad_lanes: coverpoint bad_count {bins none = {0}; bins one = {1}; bins two = {2};}
    cp_after_retrain: coverpoint after_retrain {bins first = {0}; bins retrained = {1};}
    cp_width_bad: coverpoint width_bad {bins x8_none = {80}; bins x8_one = {81}; bins x4_two = {42};}
  endgroup

  covergroup cg_link_event;
    cp_event: coverpoint event_seen {
      bins nak_from_host = {EV_NAK_FROM_HOST};
      bins nak_from_block = {EV_NAK_FROM_BLOCK};
      bins host_replay_timeout = {EV_HOST_REPLAY_TIMEOUT};
      bins crc1_fail = {EV_CRC1_FAIL};
      bins crc2_fail = {EV_CRC2_FAIL};
      bins idle_crc_fail = {EV_IDLE_CRC_FAIL};
      bins bit_error_burst = {EV_BIT_ERROR_BURST};
    }
  endgroup

  covergroup cg_link_corner;
    cp_corner: coverpoint corner_seen {
      bins second_error_in_block_replay = {CC_SECOND_ERROR_IN_BLOCK_REPLAY};
      bins second_nak_in_host_replay = {CC_SECOND_NAK_IN_HOST_REPLAY};
      bins ack_lost_across_wrap = {CC_ACK_LOST_ACROSS_WRAP};
      bins nak_lost_across_wrap = {CC_NAK_LOST_ACROSS_WRAP};
      bins header_crc_with_credits = {CC_HEADER_CRC_WITH_CREDITS};
      bins lane_dies_in_replay = {CC_LANE_DIES_IN_REPLAY};
    }
  endgroup

  covergroup cg_link_down;
    cp_down: coverpoint down_seen {
      bins idle = {DOWN_IDLE};
      bins unacked_flits = {DOWN_UNACKED};
      bins host_replaying = {DOWN_HOST_REPLAYING};
      bins block_replay_awaited = {DOWN_BLOCK_REPLAY_AWAITED};
    }
  endgroup

  covergroup cg_bad_host;
    cp_bad: coverpoint bad_seen {
      bins bad_opcode = {0};
      bins slot_reserved = {1};
      bins slot_after_empty = {2};
      bins part_in_last_slot = {3};
      bins four_lines = {4};
      bins flit_type = {5};
      bins ack_status = {6};
      bins header_reserved = {7};
      bins empty_slot_bits = {8};
      bins credit_overrun = {BAD_CREDIT_OVERRUN};
      bins credit_return = {BAD_CREDIT_RETURN};
      bins live_tag = {BAD_LIVE_TAG};
    }
  endgroup

  cg_link_up     cov_link_up = new;
  cg_link_event  cov_link_event = new;
  cg_link_corner cov_link_corner = new;
  cg_link_down   cov_link_down = new;
  cg_bad_host    cov_bad_host = new;

  // Values of the previous cycle
  bit     link_up_q;
  bit     discard_q;
  bit     host_replaying_q;
  bit     retrained;
  int     crc1_q;
  int     crc2_q;
  int     idle_crc_q;
  int     naks_sent_q;
  int     naks_received_q;
  int     timeouts_q;
  longint lost_nak_q;
  longint bursts_q;
  int     malformed_sent_q;
  bit     overrun_q;
  bit     mark_q;
  bit     tag_reused_q;
  int     stuck_q          [TB_LANES];

  function automatic void take_event(link_event_e kind);
    event_seen = kind;
    cov_link_event.sample();
  endfunction

  function automatic void take_corner(link_corner_e kind);
    corner_seen = kind;
    cov_link_corner.sample();
  endfunction

  function automatic void take_bad(int kind);
    bad_seen = kind;
    cov_bad_host.sample();
  endfunction

  // Unacked window of the host that holds sequence number zero
  function automatic bit window_wraps(logic [7:0] first, logic [7:0] last);
    return first != last && last < first;
  endfunction

  // Sequence number within one replay window of zero
  function automatic bit near_wrap(logic [7:0] sequence_number);
    return sequence_number >= 8'(256 - TB_REPLAY_WINDOW) || sequence_number < 8'(TB_REPLAY_WINDOW);
  endfunction

  function automatic void remember();
    link_up_q = i_link_up;
    discard_q = i_discard;
    host_replaying_q = i_tx_ptr != i_tail_seq;
    crc1_q = i_crc1_errors;
    crc2_q = i_crc2_errors;
    idle_crc_q = i_idle_crc_errors;
    naks_sent_q = i_naks_sent;
    naks_received_q = i_naks_received;
    timeouts_q = i_replay_timeouts;
    lost_nak_q = i_lost_nak_cycle;
    bursts_q = i_bursts;
    malformed_sent_q = i_malformed_sent;
    overrun_q = i_overrun_active;
    mark_q = i_mark_next_flit;
    tag_reused_q = i_tag_reused;
    foreach (stuck_q[lane]) stuck_q[lane] = i_stuck[lane];
  endfunction

  initial begin
    retrained = 0;
    remember();
  end

  // Sample at the falling edge, after the partner has moved
  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      retrained = 0;
    end else begin
      // Link up and down
      if (i_link_up && !link_up_q) begin
        width_seen = i_width;
        half_seen = i_width == 4 ? i_half : -1;
        spare_used = i_skip_lane != TB_SPARE_LANE;
        bad_count = $countones(i_bad_lanes) > 2 ? 3 : $countones(i_bad_lanes);
        after_retrain = retrained;
        width_bad = i_width * 10 + bad_count;
        cov_link_up.sample();
      end
      if (!i_link_up && link_up_q) begin
        retrained = 1;
        if (host_replaying_q) down_seen = DOWN_HOST_REPLAYING;
        else if (discard_q) down_seen = DOWN_BLOCK_REPLAY_AWAITED;
        else if (i_tail_seq != i_ack_ptr) down_seen = DOWN_UNACKED;
        else down_seen = DOWN_IDLE;
        cov_link_down.sample();
      end

      // Link events
      if (i_naks_sent != naks_sent_q) take_event(EV_NAK_FROM_HOST);
      if (i_naks_received != naks_received_q) take_event(EV_NAK_FROM_BLOCK);
      if (i_replay_timeouts != timeouts_q) take_event(EV_HOST_REPLAY_TIMEOUT);
      if (i_crc1_errors != crc1_q) take_event(EV_CRC1_FAIL);
      if (i_crc2_errors != crc2_q) take_event(EV_CRC2_FAIL);
      if (i_idle_crc_errors != idle_crc_q) take_event(EV_IDLE_CRC_FAIL);
      if (i_bursts != bursts_q) take_event(EV_BIT_ERROR_BURST);

      // Corner cases
      if ((i_crc1_errors != crc1_q || i_crc2_errors != crc2_q) && discard_q) begin
        take_corner(CC_SECOND_ERROR_IN_BLOCK_REPLAY);
      end
      if (i_naks_received != naks_received_q && host_replaying_q) take_corner(CC_SECOND_NAK_IN_HOST_REPLAY);
      if (i_crc1_errors != crc1_q && window_wraps(i_ack_ptr, i_tail_seq)) take_corner(CC_ACK_LOST_ACROSS_WRAP);
      if (i_lost_nak_cycle != lost_nak_q && near_wrap(i_expected_seq)) begin
        take_corner(CC_NAK_LOST_ACROSS_WRAP);
      end
      if (i_crc1_errors != crc1_q && i_credits_owed > 0) take_corner(CC_HEADER_CRC_WITH_CREDITS);
      foreach (stuck_q[lane]) begin
        if (i_stuck[lane] != 0 && stuck_q[lane] == 0 && i_link_up && (host_replaying_q || discard_q)) begin
          take_corner(CC_LANE_DIES_IN_REPLAY);
        end
      end

      // Misbehaviour of a bad host
      if (i_malformed_sent != malformed_sent_q) take_bad(i_malformed_kind);
      if (i_overrun_active && !overrun_q) take_bad(BAD_CREDIT_OVERRUN);
      if (i_mark_next_flit && !mark_q) take_bad(BAD_CREDIT_RETURN);
      if (i_tag_reused && !tag_reused_q) take_bad(BAD_LIVE_TAG);
    end
    remember();
  end

endmodule

// Memory traffic and ECC outcomes seen by one AXI memory model

// Each instance takes its own PORT value. Verilator builds one covergroup class
// per module specialization, and that class samples the variables of one of
// its instances, so instances that share parameters would sample the same one.
module jpm_tb_cover_mem #(
    parameter int PORT = 0
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_arvalid,
    input logic       i_arready,
    input logic       i_awvalid,
    input logic       i_awready,
    input logic       i_wvalid,
    input logic       i_wready,
    input logic       i_rvalid,
    input logic       i_rready,
    input logic [1:0] i_rresp,
    input longint     i_corrected_reads,
    input longint     i_uncorrectable_reads,
    input longint     i_writebacks,
    input longint     i_poison_writes
);

  typedef enum int {
    ECC_CLEAN = 0,
    ECC_CORRECTED = 1,
    ECC_POISON = 2
  } ecc_outcome_e;

  typedef enum int {
    MEM_AR_STALL = 0,
    MEM_AW_STALL = 1,
    MEM_W_STALL = 2,
    MEM_SCRUB_WRITEBACK = 3,
    MEM_POISON_WRITE = 4,
    MEM_SLVERR = 5
  } mem_event_e;

  int outcome_seen;
  int event_seen;

  covergroup cg_ecc;
    cp_outcome: coverpoint outcome_seen {
      bins clean = {ECC_CLEAN};
      bins corrected = {ECC_CORRECTED};
      bins poison = {ECC_POISON};
    }
  endgroup

  covergroup cg_memory;
    cp_event: coverpoint event_seen {
      bins ar_stall = {MEM_AR_STALL};
      bins aw_stall = {MEM_AW_STALL};
      bins w_stall = {MEM_W_STALL};
      bins scrub_writeback = {MEM_SCRUB_WRITEBACK};
      bins poison_write = {MEM_POISON_WRITE};
      bins slverr = {MEM_SLVERR};
    }
  endgroup

  cg_ecc    cov_ecc = new;
  cg_memory cov_memory = new;

  longint corrected_q;
  longint uncorrectable_q;
  longint writebacks_q;
  longint poison_writes_q;
  longint corrected_open;
  longint uncorrectable_open;

  function automatic void take_event(mem_event_e kind);
    event_seen = kind;
    cov_memory.sample();
  endfunction

  initial begin
    corrected_q = 0;
    uncorrectable_q = 0;
    writebacks_q = 0;
    poison_writes_q = 0;
    corrected_open = 0;
    uncorrectable_open = 0;
  end

  // Classify each read handshake by the decode the model made when it presented the line
  always @(negedge i_clk) begin
    corrected_open += i_corrected_reads - corrected_q;
    uncorrectable_open += i_uncorrectable_reads - uncorrectable_q;
    if (!i_rst_n) begin
      corrected_open = 0;
      uncorrectable_open = 0;
    end else begin
      if (i_rvalid && i_rready) begin
        if (uncorrectable_open > 0) begin
          outcome_seen = ECC_POISON;
          uncorrectable_open--;
        end else if (corrected_open > 0) begin
          outcome_seen = ECC_CORRECTED;
          corrected_open--;
        end else begin
          outcome_seen = ECC_CLEAN;
        end
        cov_ecc.sample();
        if (i_rresp == 2'b10) take_event(MEM_SLVERR);
      end
      if (i_arvalid && !i_arready) take_event(MEM_AR_STALL);
      if (i_awvalid && !i_awready) take_event(MEM_AW_STALL);
      if (i_wvalid && !i_wready) take_event(MEM_W_STALL);
      if (i_writebacks != writebacks_q) take_event(MEM_SCRUB_WRITEBACK);
      if (i_poison_writes != poison_writes_q) take_event(MEM_POISON_WRITE);
    end
    corrected_q = i_corrected_reads;
    uncorrectable_q = i_uncorrectable_reads;
    writebacks_q = i_writebacks;
    poison_writes_q = i_poison_writes;
  end

endmodule

// Registers, extents, responses and resets seen by the testbench top
module jpm_tb_cover
  import jpm_tb_pkg::*;
  import jpm_tb_regs_pkg::*;
  import jpm_tb_model_pkg::*;
  import jpm_tb_coh_pkg::*;
  import jpm_tb_cache_pkg::*;
#(
    parameter int HOSTS = 4
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [31:0] i_prdata,
    input logic        i_pready
);

  localparam int STATE_DIRTY = 0;
  localparam int STATE_ZEROING = 1;
  localparam int STATE_CLEAN = 2;
  localparam int STATE_OWNED = 3;
  localparam int STATE_DRAINING = 4;
  localparam int PORT_REGS = 12'h100;
  localparam int PORT_STRIDE = 12'h040;
  localparam int ERRQ_REGS = 12'h200;
  localparam int ERRQ_STRIDE = 12'h020;

  int command_op;
  int command_result;
  int transition;
  int record_code;
  int record_queue;
  int fail_reason;
  int port_event;
  int response_kind;
  int hosts_busy;
  int unmap_traffic;
  int reset_traffic;
  int coh_error_row;
  int coh_race;
  longint error_rows_seen[16];
  longint races_seen[8];

  typedef enum int {
    CE_ROW_MALFORMED,
    CE_ROW_CREDITS,
    CE_ROW_SNOOP_ID,
    CE_ROW_SNOOP_DATA,
    CE_ROW_SNOOP_TIMEOUT,
    CE_ROW_STARVED,
    CE_ROW_POISON,
    CE_ROW_MEMBER_FAILED,
    CE_ROW_REQUESTER_FAILED,
    CE_ROW_STALE_WB,
    CE_ROW_READ_ONLY,
    CE_ROW_LEAVING,
    CE_ROW_FILTER_DBE
  } coh_error_row_e;

  typedef enum int {
    RACE_HOSTS_ONE_LINE,
    RACE_RESPONSE_THEN_SNOOP,
    RACE_SNOOP_MEETS_READ,
    RACE_WB_MEETS_SNOOP,
    RACE_WRITE_BY_HOLDER,
    RACE_ANSWERS_REORDERED,
    RACE_SEVERAL_SHARERS,
    RACE_LEAVING_SNOOPED
  } coh_race_e;

  // Malformed kinds of the host link partner that break the shared-extent message rules
  localparam int BAD_FIRST_COH_KIND = 9;
  localparam int BAD_LAST_COH_KIND = 13;

  // A snoop answered this soon after the host's own response on that line counts as following it
  localparam longint RESPONSE_SNOOP_WINDOW = 16;

  covergroup cg_extent_command;
    cp_op: coverpoint command_op {bins zero = {1}; bins map = {2}; bins unmap = {3};}
    cp_result: coverpoint command_result {bins ok = {0}; bins refused = {1};}
    x_op_result: cross cp_op, cp_result;
  endgroup

  covergroup cg_extent_state;
    cp_transition: coverpoint transition {
      bins dirty_to_zeroing = {STATE_DIRTY * 8 + STATE_ZEROING};
      bins zeroing_to_clean = {STATE_ZEROING * 8 + STATE_CLEAN};
      bins clean_to_owned = {STATE_CLEAN * 8 + STATE_OWNED};
      bins owned_to_draining = {STATE_OWNED * 8 + STATE_DRAINING};
      bins draining_to_zeroing = {STATE_DRAINING * 8 + STATE_ZEROING};
    }
  endgroup

  covergroup cg_error_record;
    cp_code: coverpoint record_code {
      bins range = {1};
      bins unmapped = {2};
      bins read_only = {3};
      // Left out, because the extent commands never leave a valid entry whose
      // extent is not owned at that index (doc/coverage.rst, Exclusions)
      ignore_bins not_owner = {4};
      bins table_double_bit = {5};
      bins memory_timeout = {6};
      bins axi_error = {7};
      bins corrected = {8};
      bins poison = {9};
      bins write_buffer_double_bit = {10};
      bins fail_stop = {11};
      bins lane_bad = {12};
      bins retrain = {13};
      bins scrub_drop = {14};
      bins sram_single_bit = {15};
      bins leaving_member = {18};
      bins holder_poison = {19};
      bins filter_double_bit = {20};
    }
    cp_queue: coverpoint record_queue {bins host_queue = {[0 : 3]}; bins global_queue = {4};}
  endgroup

  covergroup cg_port;
    cp_fail_reason: coverpoint fail_reason {
      bins bad_lanes = {1};
      bins retrain_bucket = {2};
      bins training_timeout = {3};
      bins malformed = {4};
      bins credits = {5};
      bins live_tag = {6};
      bins starved = {7};
      bins replay_ecc = {8};
      bins sequence_number = {9};
      bins session = {10};
      bins snoop_id = {12};
      bins snoop_data = {13};
      bins snoop_timeout = {14};
    }
  endgroup

  covergroup cg_port_event;
    cp_event: coverpoint port_event {
      bins active_x8 = {0};
      bins active_x4 = {1};
      bins restarted_to_active = {2};
      bins queue_overflow = {3};
    }
  endgroup

  // Request kind and response status, as op * 4 + status
  covergroup cg_response;
    cp_kind_status: coverpoint response_kind {
      bins read_ok = {TB_RD * 4 + TB_ST_OK};
      bins read_error = {TB_RD * 4 + TB_ST_ERROR};
      bins read_poison = {TB_RD * 4 + TB_ST_POISON};
      bins full_write_ok = {TB_WR_FULL * 4 + TB_ST_OK};
      bins full_write_error = {TB_WR_FULL * 4 + TB_ST_ERROR};
      bins masked_write_ok = {TB_WR_PART * 4 + TB_ST_OK};
      bins masked_write_error = {TB_WR_PART * 4 + TB_ST_ERROR};
    }
  endgroup

  covergroup cg_traffic;
    cp_hosts_busy: coverpoint hosts_busy {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
  endgroup

  covergroup cg_unmap;
    cp_in_flight: coverpoint unmap_traffic {
      bins quiet = {0};
      bins reads_or_full_writes = {1};
      bins masked_write = {2};
    }
  endgroup

  covergroup cg_reset;
    cp_in_flight: coverpoint reset_traffic {bins idle = {0}; bins mid_traffic = {1};}
  endgroup

  // Rows of the coherence error table, each with its cause
  covergroup cg_coh_error;
    cp_row: coverpoint coh_error_row {
      bins malformed_message = {CE_ROW_MALFORMED};
      bins class_c_credits = {CE_ROW_CREDITS};
      bins snoop_id = {CE_ROW_SNOOP_ID};
      bins snoop_data_from_sharer = {CE_ROW_SNOOP_DATA};
      bins snoop_timeout = {CE_ROW_SNOOP_TIMEOUT};
      bins snoop_starved = {CE_ROW_STARVED};
      bins poison_of_failed_holder = {CE_ROW_POISON};
      bins member_fail_stop = {CE_ROW_MEMBER_FAILED};
      bins requester_fail_stop = {CE_ROW_REQUESTER_FAILED};
      bins stale_wb = {CE_ROW_STALE_WB};
      bins read_only_member = {CE_ROW_READ_ONLY};
      bins leaving_member = {CE_ROW_LEAVING};
      bins filter_double_bit = {CE_ROW_FILTER_DBE};
    }
  endgroup

  // Races of the order rules, as the hosts see them
  covergroup cg_coh_order;
    cp_race: coverpoint coh_race {
      bins hosts_on_one_line = {RACE_HOSTS_ONE_LINE};
      bins response_then_snoop = {RACE_RESPONSE_THEN_SNOOP};
      bins snoop_meets_own_read = {RACE_SNOOP_MEETS_READ};
      bins wb_meets_snoop = {RACE_WB_MEETS_SNOOP};
      bins uncached_write_by_holder = {RACE_WRITE_BY_HOLDER};
      bins answers_out_of_order = {RACE_ANSWERS_REORDERED};
      bins several_sharers = {RACE_SEVERAL_SHARERS};
      bins leaving_member_snooped = {RACE_LEAVING_SNOOPED};
    }
  endgroup

  cg_extent_command cov_extent_command = new;
  cg_extent_state   cov_extent_state = new;
  cg_error_record   cov_error_record = new;
  cg_port           cov_port = new;
  cg_port_event     cov_port_event = new;
  cg_response       cov_response = new;
  cg_traffic        cov_traffic = new;
  cg_unmap          cov_unmap = new;
  cg_reset          cov_reset = new;
  cg_coh_error      cov_coh_error = new;
  cg_coh_order      cov_coh_order = new;

  // Register shadows
  int     ext_host;
  int     ext_index;
  int     ext_dev;
  int     ext_query;
  int     pending_op;
  int     extent_known   [int];
  int     port_state     [HOSTS];
  bit     port_x4        [HOSTS];
  int     port_reason    [HOSTS];
  bit     rst_q;
  longint received_q     [HOSTS];
  jpm_tb_model model;
  tb_rsp_t response;
  tb_req_t request;
  int busy;
  int     busy_q;
  bit     [31:0] record_low[ERRQ_GLOBAL+1];
  bit     [31:0] stale_wbs_read[HOSTS];

  initial begin
    pending_op = 0;
    rst_q = 1;
    foreach (received_q[h]) received_q[h] = 0;
    busy_q = 0;
    foreach (port_state[h]) port_state[h] = -1;
    foreach (record_low[q]) record_low[q] = '0;
    foreach (stale_wbs_read[h]) stale_wbs_read[h] = '0;
  end

  function automatic void extent_seen(int extent, int state);
    if (extent_known.exists(extent) && extent_known[extent] != state) begin
      transition = extent_known[extent] * 8 + state;
      cov_extent_state.sample();
    end
    extent_known[extent] = state;
  endfunction

  function automatic void take_port_event(int kind);
    port_event = kind;
    cov_port_event.sample();
  endfunction

  // Requests of the host in flight to one index at an UNMAP
  function automatic int unmap_load(int host, int index);
    int load;
    jpm_tb_model scoreboard;
    load = 0;
    scoreboard = tb_top.model;
    if (scoreboard == null || host < 0 || host >= HOSTS) return 0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (scoreboard.live[host][tag] && scoreboard.inflight[host][tag].index == index) begin
        if (scoreboard.inflight[host][tag].request.op == TB_WR_PART) load = 2;
        else if (load == 0) load = 1;
      end
    end
    return load;
  endfunction

  // Per-host objects of the testbench
  function automatic jpm_tb_cache cache_of(int host);
    case (host)
      0: return tb_top.g_host[0].u_host.cache;
      1: return tb_top.g_host[1].u_host.cache;
      2: return tb_top.g_host[2].u_host.cache;
      default: return tb_top.g_host[3].u_host.cache;
    endcase
  endfunction

  function automatic bit snoop_credits_held(int host);
    case (host)
      0: return tb_top.g_host[0].u_host.hold_c;
      1: return tb_top.g_host[1].u_host.hold_c;
      2: return tb_top.g_host[2].u_host.hold_c;
      default: return tb_top.g_host[3].u_host.hold_c;
    endcase
  endfunction

  function automatic int malformed_kind_of(int host);
    case (host)
      0: return tb_top.g_host[0].u_host.malformed_kind;
      1: return tb_top.g_host[1].u_host.malformed_kind;
      2: return tb_top.g_host[2].u_host.malformed_kind;
      default: return tb_top.g_host[3].u_host.malformed_kind;
    endcase
  endfunction

  function automatic void take_coh_error(coh_error_row_e row);
    coh_error_row = row;
    cov_coh_error.sample();
    error_rows_seen[row]++;
  endfunction

  function automatic void take_race(coh_race_e race);
    coh_race = race;
    cov_coh_order.sample();
    races_seen[race]++;
  endfunction

  // Print the shared-extent rows and races this test reached
  function automatic string reached();
    string text = "";
    for (int n = 0; n <= CE_ROW_FILTER_DBE; n++) begin
      coh_error_row_e row = coh_error_row_e'(n);
      if (error_rows_seen[n] != 0) text = {text, $sformatf(" %s %0d", row.name(), error_rows_seen[n])};
    end
    for (int n = 0; n <= RACE_LEAVING_SNOOPED; n++) begin
      coh_race_e race = coh_race_e'(n);
      if (races_seen[n] != 0) text = {text, $sformatf(" %s %0d", race.name(), races_seen[n])};
    end
    return text;
  endfunction

  final begin
    if (reached() != "") $display("cover: shared-extent rows and races reached:%s", reached());
  end

  // Host is a member of some shared extent, or a LEAVING one
  function automatic bit is_member(int host, bit leaving_only = 0);
    if (model == null) return 0;
    foreach (model.share[x]) begin
      if (model.owner[x].state != XS_SHARED || !model.share[x].members[host]) continue;
      if (!leaving_only || model.share[x].leaving[host]) return 1;
    end
    return 0;
  endfunction

  // Fail-stop of a port, by its reason and what the host was doing
  function automatic void coh_fail_stop(int host, int reason);
    jpm_tb_cache cache = cache_of(host);
    bit member = is_member(host);
    case (reason)
      4: if (malformed_kind_of(host) inside {[BAD_FIRST_COH_KIND : BAD_LAST_COH_KIND]}) take_coh_error(CE_ROW_MALFORMED);
      5: if (member) take_coh_error(CE_ROW_CREDITS);
      7: if (member && snoop_credits_held(host)) take_coh_error(CE_ROW_STARVED);
      12: take_coh_error(CE_ROW_SNOOP_ID);
      13: take_coh_error(CE_ROW_SNOOP_DATA);
      14: take_coh_error(CE_ROW_SNOOP_TIMEOUT);
      default: ;
    endcase
    if (member) take_coh_error(CE_ROW_MEMBER_FAILED);
    if (member && cache.outstanding() > 0) take_coh_error(CE_ROW_REQUESTER_FAILED);
  endfunction

  // Records of the shared-extent rows, with the address of the record
  function automatic void coh_record(int queue, int code, bit [39:0] addr);
    case (code)
      3: if (queue < HOSTS && model != null && model.shared_line(queue, addr) >= 0) take_coh_error(CE_ROW_READ_ONLY);
      18: take_coh_error(CE_ROW_LEAVING);
      19: take_coh_error(CE_ROW_POISON);
      20: take_coh_error(CE_ROW_FILTER_DBE);
      default: ;
    endcase
  endfunction

  // Watch the APB transfers as they complete
  function automatic void take_write(bit [11:0] addr, bit [31:0] data);
    case (addr)
      REG_EXT_HOST: ext_host = int'(data);
      REG_EXT_INDEX: ext_index = int'(data);
      REG_EXT_DEV: ext_dev = int'(data);
      REG_EXT_QUERY: ext_query = int'(data);
      REG_EXT_CMD: begin
        if (data[1:0] != 0 && pending_op == 0) begin
          pending_op = int'(data[1:0]);
          if (pending_op == 3) begin
            unmap_traffic = unmap_load(ext_host, ext_index);
            cov_unmap.sample();
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void take_read(bit [11:0] addr, bit [31:0] data);
    if (addr == REG_EXT_STATUS && pending_op != 0 && !data[0]) begin
      command_op = pending_op;
      command_result = int'(data[2:1]);
      cov_extent_command.sample();
      if (command_result == EXT_RESULT_OK) begin
        case (pending_op)
          1: extent_seen(ext_dev, STATE_ZEROING);
          2: extent_seen(ext_dev, STATE_OWNED);
          default: extent_seen(ext_dev, STATE_DRAINING);
        endcase
      end
      pending_op = 0;
    end
    if (addr == REG_EXT_STATE) extent_seen(ext_query, int'(data[2:0]));
    for (int h = 0; h < HOSTS; h++) begin
      if (addr != reg_coh_stale_wbs(h)) continue;
      if (data > stale_wbs_read[h]) take_coh_error(CE_ROW_STALE_WB);
      stale_wbs_read[h] = data;
    end
    if (addr >= PORT_REGS && addr < PORT_REGS + HOSTS * PORT_STRIDE && (addr - PORT_REGS) % PORT_STRIDE == 0) begin
      int host = (addr - PORT_REGS) / PORT_STRIDE;
      int state = int'(data[3:0]);
      // Count a new reason too, because a restarted port may fail again before a read shows it ACTIVE
      if (state == PORT_STATE_FAILED && (port_state[host] != PORT_STATE_FAILED || port_reason[host] != int'(data[7:4]))) begin
        fail_reason = int'(data[7:4]);
        port_reason[host] = fail_reason;
        cov_port.sample();
        coh_fail_stop(host, fail_reason);
      end
      if (state == PORT_STATE_ACTIVE && (port_state[host] != PORT_STATE_ACTIVE || port_x4[host] != data[8])) begin
        take_port_event(data[8] ? 1 : 0);
        if (port_state[host] == PORT_STATE_FAILED) take_port_event(2);
      end
      if (state == PORT_STATE_ACTIVE || state == PORT_STATE_FAILED) port_state[host] = state;
      if (state == PORT_STATE_ACTIVE) port_x4[host] = data[8];
    end
    if (addr >= ERRQ_REGS && addr <= ERRQ_REGS + ERRQ_GLOBAL * ERRQ_STRIDE + 12'h0C) begin
      int queue = (addr - ERRQ_REGS) / ERRQ_STRIDE;
      int offset = (addr - ERRQ_REGS) % ERRQ_STRIDE;
      if (offset == 12'h08) record_low[queue] = data;
      if (offset == 12'h0C && data[REC1_VALID_BIT]) begin
        record_code = int'(data[REC1_CODE_SHIFT+:5]);
        record_queue = queue;
        cov_error_record.sample();
        coh_record(queue, record_code, {data[7:0], record_low[queue]});
      end
      if (offset == 0 && data[ERRQ_OVERFLOW_BIT]) take_port_event(3);
    end
  endfunction

  // Sample the bus where the driver does, away from the rising edge
  always @(negedge i_clk) begin
    if (i_rst_n && i_psel && i_penable && i_pready) begin
      if (i_pwrite) take_write(i_paddr, i_pwdata);
      else take_read(i_paddr, i_prdata);
    end
  end

  // Responses, busy hosts and resets from the reference model
  always @(negedge i_clk) begin
    model = tb_top.model;
    if (model != null) begin
      busy = 0;
      for (int h = 0; h < HOSTS; h++) busy += model.outstanding[h] > 0;
      if (busy != busy_q && busy != 0) begin
        hosts_busy = busy;
        cov_traffic.sample();
      end
      busy_q = busy;
      for (int h = 0; h < HOSTS; h++) begin
        // Skip a tag that was taken again in this cycle, whose entry now holds the next request
        if (model.received[h] != received_q[h]) begin
          response = model.last_response[h];
          request = model.inflight[h][response.tag].request;
          if (request.t_issue < tb_top.cycle - 1 && (request.op == TB_RD) == (response.op == TB_RD_DATA)) begin
            response_kind = int'(request.op) * 4 + int'(response.status);
            cov_response.sample();
          end
        end
        received_q[h] = model.received[h];
      end
      if (!i_rst_n && rst_q) begin
        reset_traffic = model.total_outstanding() != 0;
        cov_reset.sample();
      end
    end
    if (!i_rst_n) begin
      extent_known.delete();
      pending_op = 0;
      foreach (port_state[h]) port_state[h] = -1;
      foreach (stale_wbs_read[h]) stale_wbs_read[h] = '0;
    end
    rst_q = i_rst_n;
  end

  // Requests of each host's cache at the last falling edge, by tag
  bit        tag_out_q  [HOSTS][256];
  longint    tag_line_q [HOSTS][256];
  bit [3:0]  tag_op_q   [HOSTS][256];
  longint    tag_order_q[HOSTS][256];
  longint    done_line  [HOSTS][$];
  longint    done_cycle [HOSTS][$];
  longint    answer_mark[HOSTS];
  int        answer_id  [HOSTS];
  bit        cache_used;

  initial begin
    foreach (tag_out_q[h, t]) tag_out_q[h][t] = 0;
    foreach (answer_mark[h]) answer_mark[h] = -1;
    cache_used = 0;
  end

  // Tag of a host's request on a line that was at the pins before a cycle, or -1
  function automatic int request_before(int host, longint line, bit reads, longint limit);
    for (int t = 0; t < 256; t++) begin
      if (!tag_out_q[host][t] || tag_line_q[host][t] != line) continue;
      if (reads != (tag_op_q[host][t] inside {TB_OP_RD_REQ, TB_OP_RD_OWN})) continue;
      if (reads && tb_top.coh_read_cycle[host][t] >= limit) continue;
      if (!reads && !sent_before(host, line, t, limit)) continue;
      return t;
    end
    return -1;
  endfunction

  // An uncached write is pending in the coh_checker from the cycle it was sent
  function automatic bit sent_before(int host, longint line, int tag, longint limit);
    jpm_tb_coh_check coh_checker = tb_top.coh;
    if (!coh_checker.pending.exists(line)) return 0;
    foreach (coh_checker.pending[line][k]) begin
      if (coh_checker.pending[line][k].host == host && coh_checker.pending[line][k].tag == tag &&
          coh_checker.pending[line][k].kind inside {HW_FULL, HW_PART} && coh_checker.pending[line][k].cycle < limit)
        return 1;
    end
    return 0;
  endfunction

  // One snoop answer of a host, classified by what the host had outstanding then
  function automatic void take_answer(int host, answer_t answer);
    jpm_tb_coh_check coh_checker = tb_top.coh;
    if (answer.line < 0) return;
    if (answer.with_data && answer.prior == HOLD_I) take_race(RACE_WB_MEETS_SNOOP);
    if (coh_checker.view.exists(answer.line) && coh_checker.view[answer.line].read_out[host] &&
        request_before(host, answer.line, 1, answer.cycle) >= 0)
      take_race(RACE_SNOOP_MEETS_READ);
    if (request_before(host, answer.line, 0, answer.cycle) >= 0) take_race(RACE_WRITE_BY_HOLDER);
    foreach (done_line[host][k]) begin
      if (done_line[host][k] == answer.line && answer.cycle - done_cycle[host][k] <= RESPONSE_SNOOP_WINDOW)
        take_race(RACE_RESPONSE_THEN_SNOOP);
    end
    if (model.share[answer.line >> (model.extent_log2 - 6)].leaving[host]) take_race(RACE_LEAVING_SNOOPED);
  endfunction

  // Follow the caches and the coh_checker, once a cycle
  function automatic void follow_caches();
    jpm_tb_coh_check coh_checker = tb_top.coh;
    int line_hosts[longint];
    if (!i_rst_n) begin
      foreach (tag_out_q[h, t]) tag_out_q[h][t] = 0;
      foreach (done_line[h]) begin
        done_line[h].delete();
        done_cycle[h].delete();
      end
      return;
    end
    if (model != null && coh_checker != null && !cache_used) begin
      for (int h = 0; h < HOSTS; h++) begin
        jpm_tb_cache cache = cache_of(h);
        cache_used |= cache.grants + cache.wbs + cache.writes + cache.snoops != 0;
      end
    end
    if (cache_used) begin
      for (int h = 0; h < HOSTS; h++) begin
        jpm_tb_cache cache = cache_of(h);
        bit queued[256];
        int fresh;
        longint now = cache.now;

        // Requests still queued in the cache have not reached the pins
        foreach (cache.out_q[n]) queued[cache.out_q[n].tag] = 1;

        // Responses taken since the last edge, and requests at the pins now
        for (int t = 0; t < 256; t++) begin
          bit out = cache.tag_busy[t] && !queued[t];
          bit reused = out && tag_out_q[h][t] && cache.tag_use[t].order != tag_order_q[h][t];
          if (tag_out_q[h][t] && (!cache.tag_busy[t] || reused)) begin
            done_line[h].push_back(tag_line_q[h][t]);
            done_cycle[h].push_back(now);
          end
          if (out && (!tag_out_q[h][t] || reused)) begin
            tag_line_q[h][t] = model.shared_line(h, cache.tag_use[t].addr);
            tag_op_q[h][t] = cache.tag_use[t].opcode;
            tag_order_q[h][t] = cache.tag_use[t].order;
          end
          tag_out_q[h][t] = out;
          if (out && tag_line_q[h][t] >= 0) begin
            if (line_hosts.exists(tag_line_q[h][t]) && line_hosts[tag_line_q[h][t]] != h)
              take_race(RACE_HOSTS_ONE_LINE);
            line_hosts[tag_line_q[h][t]] = h;
          end
        end
        while (done_cycle[h].size() > 0 && now - done_cycle[h][0] > RESPONSE_SNOOP_WINDOW) begin
          void'(done_cycle[h].pop_front());
          void'(done_line[h].pop_front());
        end

        // Answers the coh_checker took since the last edge, oldest first
        fresh = 0;
        for (int k = coh_checker.answers[h].size() - 1; k >= 0; k--) begin
          if (coh_checker.answers[h][k].cycle == answer_mark[h] && coh_checker.answers[h][k].id == answer_id[h]) break;
          fresh++;
        end
        for (int k = coh_checker.answers[h].size() - fresh; k < coh_checker.answers[h].size(); k++)
          take_answer(h, coh_checker.answers[h][k]);
        if (coh_checker.answers[h].size() > 0) begin
          answer_mark[h] = coh_checker.answers[h][$].cycle;
          answer_id[h] = coh_checker.answers[h][$].id;
        end

        // An answer behind another that becomes ready first leaves before it
        for (int i = 0; i + 1 < cache.ans_q.size(); i++) begin
          if (cache.ans_q[i + 1].ready < cache.ans_q[i].ready) take_race(RACE_ANSWERS_REORDERED);
        end
      end

      // Several sharers of one line, as the coh_checker sees the hosts
      for (int h = 0; h < HOSTS; h++) begin
        foreach (done_line[h][k]) begin
          if (done_cycle[h][k] == cache_of(h).now && coh_checker.view.exists(done_line[h][k])) begin
            view_t view = coh_checker.view[done_line[h][k]];
            int sharers = 0;
            foreach (view.state[g]) sharers += view.state[g] == HOLD_S;
            if (sharers > 1) take_race(RACE_SEVERAL_SHARERS);
          end
        end
      end
    end
  endfunction

  // Sample after the agents have moved
  always @(negedge i_clk) follow_caches();

endmodule

bind jpm_tb_host jpm_tb_cover_link #(
    .HOST(HOST)
) u_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_link_up          (link_up),
    .i_width            (width),
    .i_skip_lane        (skip_lane),
    .i_half             (half),
    .i_bad_lanes        (bad_lanes),
    .i_discard          (discard),
    .i_tail_seq         (tail_seq),
    .i_ack_ptr          (ack_ptr),
    .i_tx_ptr           (tx_ptr),
    .i_expected_seq     (expected_seq),
    .i_crc1_errors      (crc1_errors),
    .i_crc2_errors      (crc2_errors),
    .i_idle_crc_errors  (idle_crc_errors),
    .i_naks_sent        (naks_sent),
    .i_naks_received    (naks_received),
    .i_replay_timeouts  (replay_timeouts),
    .i_lost_nak_cycle   (lost_nak_cycle),
    .i_credits_owed     ((sent_a - peer_ret_a) + (sent_b - peer_ret_b)),
    .i_malformed_kind   (malformed_kind),
    .i_malformed_sent   (malformed_sent),
    .i_overrun_active   (overrun_active),
    .i_mark_next_flit   (mark_next_flit),
    .i_tag_reused       (tag_reused),
    .i_bursts           (u_phy_to_dut.bursts + u_phy_from_dut.bursts),
    .i_stuck            (u_phy_to_dut.stuck)
);

bind jpm_tb_axi_mem jpm_tb_cover_mem #(
    .PORT(PORT)
) u_cover (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_arvalid            (i_arvalid),
    .i_arready            (o_arready),
    .i_awvalid            (i_awvalid),
    .i_awready            (o_awready),
    .i_wvalid             (i_wvalid),
    .i_wready             (o_wready),
    .i_rvalid             (o_rvalid),
    .i_rready             (i_rready),
    .i_rresp              (o_rresp),
    .i_corrected_reads    (corrected_reads),
    .i_uncorrectable_reads(uncorrectable_reads),
    .i_writebacks         (writebacks),
    .i_poison_writes      (poison_writes)
);
