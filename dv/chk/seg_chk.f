dv/chk/cro_seg_order_pkg.sv
dv/chk/cro_seg_front_chk.sv
dv/chk/cro_seg_ctrl_chk.sv
dv/chk/cro_seg_miss_chk.sv
dv/chk/cro_seg_back_chk.sv
dv/chk/cro_seg_plan_chk.sv
dv/chk/cro_seg_cover_chk.sv
dv/chk/cro_seg_order_chk.sv
