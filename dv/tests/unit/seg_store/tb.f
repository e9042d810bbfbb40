dv/tb/tb_cro_seg_store.sv
