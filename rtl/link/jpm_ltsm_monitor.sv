// Link error and retrain monitors

module jpm_ltsm_monitor #(
    localparam int BUCKET_W       = 8,
    localparam int ERR_LEAK_W     = 16,
    localparam int RETRAIN_LEAK_W = 24,
    localparam int SILENCE_W      = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic [    ERR_LEAK_W-1:0] i_bucket_leak,
    input logic [      BUCKET_W-1:0] i_bucket_thresh,
    input logic [RETRAIN_LEAK_W-1:0] i_retrain_leak,
    input logic [      BUCKET_W-1:0] i_retrain_thresh,
    input logic [     SILENCE_W-1:0] i_silence_timeout,

    // Link state
    input logic i_active,
    input logic i_session,
    input logic i_timeout,

    // Flit layer
    input logic i_flit_error,
    input logic i_crc1_run,
    input logic i_rx_flit_start,

    // Verdicts of this cycle
    output logic o_retrain_go,
    output logic o_retrain_event,
    output logic o_attempt_fail,
    output logic o_err_over_now
);

  logic [BUCKET_W-1:0] err_bucket_r;
  logic [ERR_LEAK_W-1:0] err_leak_r;
  logic [BUCKET_W-1:0] retrain_bucket_r;
  logic [RETRAIN_LEAK_W-1:0] retrain_leak_r;
  logic [SILENCE_W-1:0] silence_r;
  logic err_leak;
  logic retrain_leak;
  logic err_over;
  logic err_over_now;
  logic silence;
  logic timeout_counted;
  logic retrain_counted;
  logic retrain_go;
  logic retrain_event;
  logic retrain_over;
  logic attempt_fail;

  // Count flit errors with a leak
  assign err_leak = i_bucket_leak != '0 && err_leak_r >= i_bucket_leak - 1'b1;
  assign err_over = err_bucket_r > i_bucket_thresh;

  // Name the bucket when the flit error that fills it also ends a CRC1 run. The run is seen
  // in the cycle of that error and the bucket only a cycle later, so its cause looks ahead.
  assign err_over_now = err_over || (i_flit_error && err_bucket_r == i_bucket_thresh
      && !(err_leak && err_bucket_r != '0) && err_bucket_r != '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      err_bucket_r <= '0;
      err_leak_r   <= '0;
    end else begin
      err_leak_r <= err_leak ? '0 : err_leak_r + 1'b1;
      if (i_flit_error && !(err_leak && err_bucket_r != '0) && err_bucket_r != '1) begin
        err_bucket_r <= err_bucket_r + 1'b1;
      end else if (!i_flit_error && err_leak && err_bucket_r != '0) begin
        err_bucket_r <= err_bucket_r - 1'b1;
      end
    end
  end

  // Time the silence of an active receiver
  assign silence = i_silence_timeout != '0 && silence_r >= i_silence_timeout;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active || i_rx_flit_start) begin
      silence_r <= '0;
    end else if (silence_r != '1) begin
      silence_r <= silence_r + 1'b1;
    end
  end

  // Count retrains with a leak. Only a port with a session counts its events.
  assign timeout_counted = i_timeout && i_session;
  assign retrain_counted = retrain_go && i_session;
  assign retrain_go = i_active && (err_over || i_crc1_run || silence);
  assign retrain_event = retrain_counted || timeout_counted;
  assign retrain_leak = i_retrain_leak != '0 && retrain_leak_r >= i_retrain_leak - 1'b1;
  assign retrain_over = retrain_bucket_r >= i_retrain_thresh;
  assign attempt_fail = retrain_event && retrain_over;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retrain_bucket_r <= '0;
      retrain_leak_r   <= '0;
    end else begin
      retrain_leak_r <= retrain_leak ? '0 : retrain_leak_r + 1'b1;
      if (retrain_event && !(retrain_leak && retrain_bucket_r != '0)) begin
        retrain_bucket_r <= retrain_bucket_r + 1'b1;
      end else if (!retrain_event && retrain_leak && retrain_bucket_r != '0) begin
        retrain_bucket_r <= retrain_bucket_r - 1'b1;
      end
    end
  end

  assign o_retrain_go    = retrain_go;
  assign o_retrain_event = retrain_event;
  assign o_attempt_fail  = attempt_fail;
  assign o_err_over_now  = err_over_now;

  // Assertions
  a_bucket_needs_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_session |-> retrain_bucket_r == '0);
  a_silence_only_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_active |=> silence_r == '0);

endmodule
