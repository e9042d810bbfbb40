rtl/parse/cro_parse_pkg.sv
rtl/parse/cro_parse_delay.sv
rtl/parse/cro_parse_csum.sv
rtl/parse/cro_parse_tcpopt.sv
rtl/parse/cro_parse_key.sv
rtl/parse/cro_parse_policy.sv
rtl/parse/cro_parse_rx.sv
rtl/parse/cro_parse_hdr.sv
rtl/parse/cro_parse_build.sv
rtl/parse/cro_parse_slots.sv
rtl/parse/cro_parse_readout.sv
rtl/parse/cro_parse.sv
