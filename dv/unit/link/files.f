dv/unit/link/tb_link.sv
formal/check/jpm_ftx_check.sv
formal/check/jpm_ftx_bind.sv
dv/unit/link/tb_link_port.sv
