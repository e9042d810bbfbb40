dv/tb/tb_cro_frag.sv
