dv/chk/cro_seg_store_chk.sv
