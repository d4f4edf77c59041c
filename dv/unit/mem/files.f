dv/unit/mem/mem_ref_pkg.sv
dv/unit/mem/mem_tb_pkg.sv
dv/unit/mem/mem_axi_model.sv
dv/unit/mem/tb_ecc.sv
dv/unit/mem/tb_mem.sv
