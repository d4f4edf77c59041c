[tasks]
ext4
cover

[options]
ext4: mode prove
ext4: depth 3
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
!python3 sva_single.py jpm_dec.sv jpm_dec_host.sv jpm_fifo.sv jpm_ram_1rw.sv
read_slang --top jpm_dec -G EXTENTS=4 -G SHARED_ENTRIES=4 -G EXTENT_LOG2=8 -G DEVICE_LOG2=10 jpm_pkg.sv jpm_ram_1rw.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_fifo.sv jpm_dec_host.sv jpm_dec.sv jpm_dec_owner_check.sv jpm_dec_host_check.sv bind_formal.sv
prep -top jpm_dec

[files]
../sva_single.py
../../rtl/pkg/jpm_pkg.sv
../../rtl/common/jpm_ram_1rw.sv
../../rtl/common/jpm_secded_enc.sv
../../rtl/common/jpm_secded_dec.sv
../../rtl/common/jpm_fifo.sv
../../rtl/core/jpm_dec_host.sv
../../rtl/core/jpm_dec.sv
../check/jpm_dec_owner_check.sv
../check/jpm_dec_host_check.sv
bind_formal.sv
