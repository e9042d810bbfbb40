rtl/buf/cro_buf_pkg.sv
rtl/buf/cro_buf_stage.sv
rtl/buf/cro_buf_reserve.sv
rtl/buf/cro_buf_free.sv
rtl/buf/cro_buf_share.sv
rtl/buf/cro_buf.sv
