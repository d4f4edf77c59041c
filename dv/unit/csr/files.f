rtl/pkg/jpm_pkg.sv
rtl/core/jpm_csr_pkg.sv
rtl/core/jpm_csr_errq.sv
rtl/core/jpm_csr_regs.sv
rtl/core/jpm_csr_ext.sv
rtl/core/jpm_csr_count.sv
rtl/core/jpm_csr.sv
dv/unit/csr/tb_csr.sv
