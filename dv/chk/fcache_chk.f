dv/chk/cro_fcache_chk.sv
dv/chk/cro_fcache_inflight_chk.sv
dv/chk/cro_fcache_data_chk.sv
