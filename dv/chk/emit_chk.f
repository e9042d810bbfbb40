dv/chk/cro_emit_chk.sv
dv/chk/cro_emit_cache_chk.sv
dv/chk/cro_emit_drain_chk.sv
dv/chk/cro_emit_ring_chk.sv
dv/chk/cro_emit_fetch_chk.sv
dv/chk/cro_emit_leaf_chk.sv
