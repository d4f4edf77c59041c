// Reference checkers in simulation

bind jpm_mem_idlist jpm_mem_idlist_check #(
    .ENTRIES(ENTRIES),
    .ID_W   (ID_W)
) u_idlist_check (.*);

bind jpm_scrub_wbq jpm_scrub_wbq_check #(
    .SOURCES(SOURCES),
    .DEPTH  (DEPTH)
) u_wbq_check (.*);

bind jpm_fifo jpm_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_check (.*);
