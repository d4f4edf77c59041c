// ID list proof binding

bind jpm_mem_idlist jpm_mem_idlist_check #(
    .ENTRIES(ENTRIES),
    .ID_W   (ID_W),
    .FORMAL (1)
) u_check (.*);
