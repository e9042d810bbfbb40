rtl/fcache/cro_fcache_pkg.sv
rtl/fcache/cro_fcache_tags.sv
rtl/fcache/cro_fcache_data.sv
rtl/fcache/cro_fcache_wb.sv
rtl/fcache/cro_fcache_miss.sv
rtl/fcache/cro_fcache_inflight.sv
rtl/fcache/cro_fcache_pins.sv
rtl/fcache/cro_fcache_decide.sv
rtl/fcache/cro_fcache_admit.sv
rtl/fcache/cro_fcache.sv
