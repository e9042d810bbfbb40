dv/chk/cro_buf_chk.sv
dv/chk/cro_buf_reserve_chk.sv
dv/chk/cro_buf_stage_chk.sv
dv/chk/cro_buf_free_chk.sv
