[tasks]
sets2_ways2
cover

[options]
sets2_ways2: mode prove
sets2_ways2: depth 3
cover: mode cover
cover: depth 20
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
!python3 sva_single.py jpm_coh_slice.sv jpm_fifo.sv
sets2_ways2: read_slang --top jpm_coh_slice -G FILTER_SETS=2 -G FILTER_WAYS=2 jpm_pkg.sv jpm_coh_pkg.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_fifo.sv ram_model.sv jpm_coh_rules.sv jpm_coh_slice.sv jpm_coh_filter_check.sv bind_formal.sv
cover: read_slang -D COVER_NARROW=1 --top jpm_coh_slice -G FILTER_SETS=2 -G FILTER_WAYS=2 jpm_pkg.sv jpm_coh_pkg.sv jpm_secded_enc.sv jpm_secded_dec.sv jpm_fifo.sv ram_model.sv jpm_coh_rules.sv jpm_coh_slice.sv jpm_coh_filter_check.sv bind_formal.sv
prep -top jpm_coh_slice

[files]
../sva_single.py
../../rtl/pkg/jpm_pkg.sv
../../rtl/core/jpm_coh_pkg.sv
../../rtl/common/jpm_secded_enc.sv
../../rtl/common/jpm_secded_dec.sv
../../rtl/common/jpm_fifo.sv
../../rtl/core/jpm_coh_rules.sv
../../rtl/core/jpm_coh_slice.sv
ram_model.sv
jpm_coh_filter_check.sv
bind_formal.sv
