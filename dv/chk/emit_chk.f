dv/chk/cro_emit_chk.sv
dv/chk/cro_emit_cache_chk.sv
