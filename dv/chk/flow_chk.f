dv/chk/cro_flow_chk.sv
dv/chk/cro_flow_hazard_chk.sv
dv/chk/cro_flow_table_chk.sv
dv/chk/cro_flow_move_chk.sv
dv/chk/cro_flow_dispatch_chk.sv
