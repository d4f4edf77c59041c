[tasks]
full
cover

[options]
full: mode bmc
cover: mode cover
depth 6

[engines]
smtbmc bitwuzla

[script]
!python3 sva_single.py jpm_mem_idlist.sv
read_slang --top jpm_mem_idlist -G ENTRIES=4 jpm_pkg.sv jpm_mem_pkg.sv jpm_mem_idlist.sv jpm_mem_idlist_check.sv bind_formal.sv
prep -top jpm_mem_idlist

[files]
../sva_single.py
../../rtl/pkg/jpm_pkg.sv
../../rtl/core/jpm_mem_pkg.sv
../../rtl/core/jpm_mem_idlist.sv
../check/jpm_mem_idlist_check.sv
bind_formal.sv
