// Delivery checker binding for the proof

bind jpm_ftx jpm_ftx_check #(
    .REPLAY_FLITS(REPLAY_FLITS),
    .SEQ_W       (SEQ_W),
    .COMPARE_MASK(jpm_ftx_formal_pkg::PAYLOAD),
    .FORMAL      (1)
) u_check (
    .*,
    // Enumerated stage kinds go to plain ports, which implicit connections refuse
    .build_kind_r(build_kind_r),
    .b_kind_r    (b_kind_r),
    .c_kind_r    (c_kind_r),
    .d_kind_r    (d_kind_r),
    .out_kind_r  (out_kind_r),
    .crc_index   (u_crc.index_r)
);
