[tasks]
depth4
cover

[options]
depth4: mode prove
depth4: depth 2
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
!python3 sva_single.py jpm_scrub_wbq.sv
read_slang --top jpm_scrub_wbq -G SOURCES=5 -G DEPTH=4 jpm_pkg.sv jpm_scrub_wbq.sv jpm_scrub_wbq_check.sv bind_formal.sv
prep -top jpm_scrub_wbq

[files]
../sva_single.py
../../rtl/pkg/jpm_pkg.sv
../../rtl/core/jpm_scrub_wbq.sv
../check/jpm_scrub_wbq_check.sv
bind_formal.sv
