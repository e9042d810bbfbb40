dv/chk/cro_seg_store_chk.sv
dv/chk/cro_seg_store_gram_chk.sv
