dv/tb/tb_cro_parse.sv
