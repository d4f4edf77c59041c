rtl/pkg/jpm_pkg.sv
rtl/core/jpm_coh_pkg.sv
rtl/common/jpm_ram_1r1w.sv
rtl/common/jpm_secded_enc.sv
rtl/common/jpm_secded_dec.sv
rtl/common/jpm_fifo.sv
rtl/core/jpm_coh_rules.sv
rtl/core/jpm_coh_slice.sv
rtl/core/jpm_coh_snoop.sv
rtl/core/jpm_coh.sv
dv/unit/coh/tb_coh.sv
