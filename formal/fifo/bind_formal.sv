// FIFO proof binding

bind jpm_fifo jpm_fifo_check #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .FORMAL(1)
) u_check (.*);
