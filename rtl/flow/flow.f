rtl/flow/cro_flow_pkg.sv
rtl/flow/cro_flow_hash.sv
rtl/flow/cro_flow_arb.sv
rtl/flow/cro_flow_hazard.sv
rtl/flow/cro_flow_represent.sv
rtl/flow/cro_flow_stash.sv
rtl/flow/cro_flow_slots.sv
rtl/flow/cro_flow_move.sv
rtl/flow/cro_flow_disp.sv
rtl/flow/cro_flow_table.sv
rtl/flow/cro_flow_dispatch.sv
rtl/flow/cro_flow.sv
