dv/tb/tb_cro_lookup.sv
