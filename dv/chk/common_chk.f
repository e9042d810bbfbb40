dv/chk/cro_ram_1rw_chk.sv
dv/chk/cro_ram_1r1w_chk.sv
dv/chk/cro_fifo_chk.sv
dv/chk/cro_skid_chk.sv
dv/chk/cro_arb_rr_chk.sv
dv/chk/cro_arb_pri_chk.sv
dv/chk/cro_rst_sync_chk.sv
dv/chk/cro_free_stack_chk.sv
