// Ownership proof binding

bind jpm_dec jpm_dec_owner_check #(
    .EXTENTS(EXTENTS),
    .FORMAL (1)
) u_owner_check (.*);

bind jpm_dec_host jpm_dec_host_check #(
    .EXTENT_LOG2(EXTENT_LOG2),
    .EXTENTS    (EXTENTS),
    .HOST       (HOST)
) u_translate_check (.*);
