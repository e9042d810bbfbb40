dv/chk/cro_mem_chk.sv
