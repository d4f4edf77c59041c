// Tracker share checker in simulation

bind jpm_trk_share jpm_trk_share_check #(
    .HOST_TRACKERS(HOST_TRACKERS),
    .HOST_RESERVED(HOST_RESERVED),
    .HOST_CAP     (HOST_CAP),
    .HOST_HEADROOM(HOST_HEADROOM),
    .HOLD_CYCLES  (HOLD_CYCLES)
) u_check (.*);
