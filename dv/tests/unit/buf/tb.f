dv/tb/tb_cro_buf.sv
