// ID list proof binding

// The bounded run at the built ID count leaves the lemmas out, because they serve only
// the induction and slow each step there
`ifdef IDLIST_NO_LEMMAS
bind jpm_mem_idlist jpm_mem_idlist_check #(
    .ENTRIES(ENTRIES),
    .ID_W   (ID_W),
    .FORMAL (1),
    .LEMMAS (0)
) u_check (.*);
`else
bind jpm_mem_idlist jpm_mem_idlist_check #(
    .ENTRIES(ENTRIES),
    .ID_W   (ID_W),
    .FORMAL (1)
) u_check (.*);
`endif
