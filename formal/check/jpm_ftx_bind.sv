// Replay delivery checker in simulation

bind jpm_ftx jpm_ftx_check #(
    .REPLAY_FLITS(REPLAY_FLITS),
    .SEQ_W       (SEQ_W)
) u_ftx_check (.*);
