// Delivery checker binding for the proof

bind jpm_ftx jpm_ftx_check #(
    .REPLAY_FLITS(REPLAY_FLITS),
    .SEQ_W       (SEQ_W),
    .COMPARE_MASK(jpm_ftx_formal_pkg::PAYLOAD),
    .FORMAL      (1)
) u_check (.*);
