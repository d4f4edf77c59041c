rtl/pkg/jpm_pkg.sv
rtl/core/jpm_mem_pkg.sv
rtl/core/jpm_scrub_wbq.sv
rtl/core/jpm_scrub.sv
dv/unit/scrub/tb_scrub.sv
