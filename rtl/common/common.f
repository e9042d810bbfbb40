rtl/common/cro_ram_1rw.sv
rtl/common/cro_ram_1r1w.sv
rtl/common/cro_fifo.sv
rtl/common/cro_fifo_direct.sv
rtl/common/cro_skid.sv
rtl/common/cro_arb_rr.sv
rtl/common/cro_arb_pri.sv
rtl/common/cro_rst_sync.sv
rtl/common/cro_free_stack.sv
