// Write-back queue proof binding

bind jpm_scrub_wbq jpm_scrub_wbq_check #(
    .SOURCES(SOURCES),
    .DEPTH  (DEPTH),
    .FORMAL (1)
) u_check (.*);
