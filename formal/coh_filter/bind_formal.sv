// Filter proof binding

`ifndef COVER_NARROW
`define COVER_NARROW 0
`endif

bind jpm_coh_slice jpm_coh_filter_check #(
    .SLICE      (SLICE),
    .FILTER_SETS(FILTER_SETS),
    .FILTER_WAYS(FILTER_WAYS),
    .NARROW     (`COVER_NARROW)
) u_filter_check (
    .*,
    .ram_word(u_ram.mem_r),
    .ram_read(u_ram.rdata_r)
);
