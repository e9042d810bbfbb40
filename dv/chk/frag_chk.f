dv/chk/cro_frag_chk.sv
dv/chk/cro_frag_tags_chk.sv
