dv/unit/mem/mem_ref_pkg.sv
dv/unit/mem/tb_ecc.sv
