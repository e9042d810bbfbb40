-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/parse/parse.f
-f rtl/flow/flow.f
-f rtl/fcache/fcache.f
-f rtl/tcpst/tcpst.f
-f rtl/emit/emit.f
-f rtl/mem/mem.f
-f rtl/buf/buf.f
-f rtl/seg/seg.f
-f rtl/frag/frag.f
-f rtl/csr/csr.f
-f rtl/age/age.f
-f rtl/top/top.f
