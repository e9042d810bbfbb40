dv/tb/tb_cro_age.sv
