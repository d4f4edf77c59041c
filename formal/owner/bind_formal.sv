// Ownership proof binding

bind jpm_dec jpm_dec_owner_check #(
    .EXTENTS(EXTENTS),
    .FORMAL (1)
) u_owner_check (
    .*,
    .cmd_state_r(cmd_state_r)
);

bind jpm_dec_host jpm_dec_host_check #(
    .EXTENT_LOG2(EXTENT_LOG2),
    .EXTENTS    (EXTENTS),
    .HOST       (HOST),
    .FORMAL     (1)
) u_translate_check (
    .*,
    .cmd_state_r(cmd_state_r),
    .s2_cand    (s2_cand_r),
    .table_word (u_table.mem_r),
    .ram_wword  ({ram_check, ram_entry}),
    .s2_entry   (s2_entry_r),
    .cmd_entry  (cmd_entry_r)
);
