dv/chk/cro_parse_chk.sv
dv/chk/cro_parse_rx_chk.sv
dv/chk/cro_parse_build_chk.sv
dv/chk/cro_parse_slots_chk.sv
dv/chk/cro_parse_readout_chk.sv
