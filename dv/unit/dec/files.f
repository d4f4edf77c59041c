rtl/pkg/jpm_pkg.sv
rtl/common/jpm_ram_1rw.sv
rtl/common/jpm_secded_enc.sv
rtl/common/jpm_secded_dec.sv
rtl/common/jpm_fifo.sv
rtl/core/jpm_dec_host.sv
rtl/core/jpm_dec.sv
dv/unit/dec/tb_dec.sv
formal/check/jpm_dec_owner_check.sv
formal/check/jpm_dec_host_check.sv
formal/check/jpm_dec_bind.sv
