rtl/pkg/jpm_pkg.sv
rtl/core/jpm_csr_errq.sv
rtl/core/jpm_csr.sv
dv/unit/csr/tb_csr.sv
