rtl/seg/cro_seg_pkg.sv
rtl/seg/cro_seg_decide.sv
rtl/seg/cro_seg_settle.sv
rtl/seg/cro_seg_apply.sv
rtl/seg/cro_seg_front.sv
rtl/seg/cro_seg_miss.sv
rtl/seg/cro_seg_reserve.sv
rtl/seg/cro_seg_back.sv
rtl/seg/cro_seg_plan.sv
rtl/seg/cro_seg_spill.sv
rtl/seg/cro_seg_ready.sv
rtl/seg/cro_seg_dying.sv
rtl/seg/cro_seg_ctrl.sv
