[tasks]
ids4
full
cover

[options]
ids4: mode prove
ids4: depth 2
full: mode bmc
full: depth 6
cover: mode cover
cover: depth 6

[engines]
ids4: smtbmc bitwuzla
full: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
!python3 sva_single.py jpm_mem_idlist.sv
ids4: read_slang --top jpm_mem_idlist -G ENTRIES=4 -G ID_W=2 jpm_pkg.sv jpm_mem_pkg.sv jpm_mem_idlist.sv jpm_mem_idlist_check.sv bind_formal.sv
full: read_slang --top jpm_mem_idlist -D IDLIST_NO_LEMMAS -G ENTRIES=4 jpm_pkg.sv jpm_mem_pkg.sv jpm_mem_idlist.sv jpm_mem_idlist_check.sv bind_formal.sv
cover: read_slang --top jpm_mem_idlist -G ENTRIES=4 -G ID_W=2 jpm_pkg.sv jpm_mem_pkg.sv jpm_mem_idlist.sv jpm_mem_idlist_check.sv bind_formal.sv
prep -top jpm_mem_idlist

[files]
../sva_single.py
../../rtl/pkg/jpm_pkg.sv
../../rtl/core/jpm_mem_pkg.sv
../../rtl/core/jpm_mem_idlist.sv
../check/jpm_mem_idlist_check.sv
bind_formal.sv
