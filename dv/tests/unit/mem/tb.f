dv/tb/tb_cro_mem.sv
