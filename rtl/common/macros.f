rtl/common/cro_ram_1rw_macro.sv
rtl/common/cro_ram_1r1w_macro.sv
