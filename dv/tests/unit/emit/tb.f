dv/tb/tb_cro_emit.sv
