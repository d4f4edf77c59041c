dv/unit/ecc/tb_ecc_cases.sv
