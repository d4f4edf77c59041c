[tasks]
depth1
depth3
depth4
depth6
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
!python3 sva_single.py jpm_fifo.sv
depth1: read_slang --top jpm_fifo -G WIDTH=4 -G DEPTH=1 jpm_pkg.sv jpm_fifo.sv jpm_fifo_check.sv bind_formal.sv
depth3: read_slang --top jpm_fifo -G WIDTH=4 -G DEPTH=3 jpm_pkg.sv jpm_fifo.sv jpm_fifo_check.sv bind_formal.sv
cover: read_slang --top jpm_fifo -G WIDTH=4 -G DEPTH=3 jpm_pkg.sv jpm_fifo.sv jpm_fifo_check.sv bind_formal.sv
depth4: read_slang --top jpm_fifo -G WIDTH=4 -G DEPTH=4 jpm_pkg.sv jpm_fifo.sv jpm_fifo_check.sv bind_formal.sv
depth6: read_slang --top jpm_fifo -G WIDTH=4 -G DEPTH=6 jpm_pkg.sv jpm_fifo.sv jpm_fifo_check.sv bind_formal.sv
prep -top jpm_fifo

[files]
../sva_single.py
../../rtl/pkg/jpm_pkg.sv
../../rtl/common/jpm_fifo.sv
../check/jpm_fifo_check.sv
bind_formal.sv
