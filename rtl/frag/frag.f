rtl/frag/cro_frag_pkg.sv
rtl/frag/cro_frag_hash.sv
rtl/frag/cro_frag_tags.sv
rtl/frag/cro_frag_write.sv
rtl/frag/cro_frag_leaf.sv
rtl/frag/cro_frag_check.sv
rtl/frag/cro_frag_report.sv
rtl/frag/cro_frag_requests.sv
rtl/frag/cro_frag.sv
