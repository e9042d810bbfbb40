dv/chk/cro_mem_chk.sv
dv/chk/cro_mem_coalesce_chk.sv
