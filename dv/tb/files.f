+incdir+dv/tests
dv/tb/jpm_tb_pkg.sv
dv/tb/jpm_tb_ecc.sv
dv/tb/jpm_tb_regs.sv
dv/tb/jpm_tb_model.sv
dv/tb/jpm_tb_coh_check.sv
dv/tb/jpm_tb_phy.sv

dv/tb/jpm_tb_cache.sv

dv/tb/jpm_tb_host.sv
dv/tb/jpm_tb_axi_mem.sv
dv/tb/jpm_tb_apb.sv
dv/tb/jpm_tb_probe.sv
dv/tb/jpm_tb_cover.sv
dv/tb/tb_top.sv
