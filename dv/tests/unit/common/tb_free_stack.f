dv/tb/tb_cro_free_stack.sv
