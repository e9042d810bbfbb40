dv/tb/tb_cro_seg.sv
