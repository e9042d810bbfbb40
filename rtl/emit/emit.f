rtl/emit/cro_emit_pkg.sv
rtl/emit/cro_emit_side.sv
rtl/emit/cro_emit_lane.sv
rtl/emit/cro_emit_cache.sv
rtl/emit/cro_emit_slot.sv
rtl/emit/cro_emit.sv
