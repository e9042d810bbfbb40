-f dv/chk/common_chk.f
-f dv/chk/parse_chk.f
-f dv/chk/flow_chk.f
-f dv/chk/fcache_chk.f
-f dv/chk/tcpst_chk.f
-f dv/chk/emit_chk.f
-f dv/chk/mem_chk.f
-f dv/chk/csr_chk.f
-f dv/chk/buf_chk.f
-f dv/chk/seg_chk.f
-f dv/chk/seg_store_chk.f
-f dv/chk/age_chk.f
-f dv/chk/frag_chk.f
