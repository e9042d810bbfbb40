rtl/emit/cro_emit_pkg.sv
rtl/emit/cro_emit_side.sv
rtl/emit/cro_emit_return.sv
rtl/emit/cro_emit_lane.sv
rtl/emit/cro_emit_cache.sv
rtl/emit/cro_emit_slot.sv
rtl/emit/cro_emit_ring.sv
rtl/emit/cro_emit_leaf.sv
rtl/emit/cro_emit_fetch.sv
rtl/emit/cro_emit_drain.sv
rtl/emit/cro_emit.sv
