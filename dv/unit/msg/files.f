dv/unit/msg/tb_msg.sv
