[tasks]
depth4
depth16

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!python3 sva_single.py jpm_scrub_wbq.sv
depth4: read_slang --top jpm_scrub_wbq -G SOURCES=5 -G DEPTH=4 jpm_pkg.sv jpm_scrub_wbq.sv jpm_scrub_wbq_check.sv bind_formal.sv
depth16: read_slang --top jpm_scrub_wbq -G SOURCES=5 -G DEPTH=16 jpm_pkg.sv jpm_scrub_wbq.sv jpm_scrub_wbq_check.sv bind_formal.sv
prep -top jpm_scrub_wbq

[files]
../sva_single.py
../../rtl/pkg/jpm_pkg.sv
../../rtl/core/jpm_scrub_wbq.sv
../check/jpm_scrub_wbq_check.sv
bind_formal.sv
