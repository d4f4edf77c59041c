dv/unit/common/tb_common_secded.sv
dv/unit/common/tb_common_fifo.sv
dv/unit/common/tb_common_ram.sv
