// Link error records

module jpm_ltsm_record
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lane map heard from the partner, and the bad lanes it gives
    input logic                 i_map_heard,
    input logic [NUM_LANES-1:0] i_bad_map,
    input logic                 i_session,

    // Retrains, timeouts and their causes
    input logic i_retrain_event,
    input logic i_attempt_fail,
    input logic i_stall_note,
    input logic i_timeout,
    input logic i_err_over_now,
    input logic i_crc1_run,

    // Fail-stop taken in this cycle, and the values it reports
    input logic                         i_fail_new,
    input fail_reason_e                 i_reason,
    input logic         [NUM_LANES-1:0] i_bad_lanes,

    output logic     o_err_valid,
    output err_rec_t o_err
);

  // Retrain causes, reported in the address of an ER_RETRAIN record
  localparam logic [39:0] CAUSE_BUCKET = 40'd1;
  localparam logic [39:0] CAUSE_CRC1 = 40'd2;
  localparam logic [39:0] CAUSE_TIMEOUT = 40'd3;
  localparam logic [39:0] CAUSE_SILENCE = 40'd4;

  logic lane_noted_r;
  logic [NUM_LANES-1:0] lane_noted_bad_r;
  logic pend_lane_r;
  logic pend_retrain_r;
  logic pend_fail_r;
  logic [39:0] retrain_cause_r;
  logic err_valid_r;
  err_rec_t err_r;
  logic lane_note;

  // Send error records, one per cycle
  assign lane_note = i_map_heard && i_bad_map != '0
      && (i_session || !lane_noted_r || i_bad_map != lane_noted_bad_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_lane_r <= 1'b0;
      lane_noted_r <= 1'b0;
      lane_noted_bad_r <= '0;
      pend_retrain_r <= 1'b0;
      pend_fail_r <= 1'b0;
      retrain_cause_r <= '0;
      err_valid_r <= 1'b0;
      err_r <= '0;
    end else begin
      // Record a bad-lane set that changed, or every one while a session is held
      if (lane_note) begin
        pend_lane_r <= 1'b1;
        lane_noted_r <= 1'b1;
        lane_noted_bad_r <= i_bad_map;
      end else if (i_session) begin
        lane_noted_r <= 1'b0;
      end
      if ((i_retrain_event && !i_attempt_fail) || i_stall_note) begin
        pend_retrain_r <= 1'b1;
        if (i_timeout) begin
          retrain_cause_r <= CAUSE_TIMEOUT;
        end else if (i_err_over_now) begin
          retrain_cause_r <= CAUSE_BUCKET;
        end else if (i_crc1_run) begin
          retrain_cause_r <= CAUSE_CRC1;
        end else begin
          retrain_cause_r <= CAUSE_SILENCE;
        end
      end
      if (i_fail_new) begin
        pend_fail_r <= 1'b1;
      end
      err_valid_r <= 1'b0;
      err_r <= '0;
      if (pend_lane_r) begin
        pend_lane_r <= 1'b0;
        err_valid_r <= 1'b1;
        err_r.code  <= ER_LANE;
        err_r.addr  <= 40'(i_bad_lanes);
      end else if (pend_retrain_r) begin
        pend_retrain_r <= 1'b0;
        err_valid_r <= 1'b1;
        err_r.code <= ER_RETRAIN;
        err_r.addr <= retrain_cause_r;
      end else if (pend_fail_r) begin
        pend_fail_r <= 1'b0;
        err_valid_r <= 1'b1;
        err_r.code  <= ER_FAIL_STOP;
        err_r.addr  <= 40'(i_reason);
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Assertions
  a_sessionless_lane_record_changed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_note && !i_session && lane_noted_r |-> i_bad_map != lane_noted_bad_r);

endmodule
