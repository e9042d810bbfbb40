[tasks]
build_order build order
build_owned build owned owned_one
build_owned_two build owned owned_two
build_reach build build_cover
update_order update

[options]
order: mode bmc
order: depth 30
owned: mode bmc
owned_one: depth 30
owned_two: depth 20
build_cover: mode cover
build_cover: depth 40
update: mode bmc
update: depth 1

[engines]
order: smtbmc bitwuzla
owned: smtbmc yices
build_cover: smtbmc yices
update: smtbmc bitwuzla

[script]
order: read_slang -D CRO_PROOF_ORDER --top cro_seg_build_proof -G SEGMENTS=4 -G SEQ_BITS=8 -G HELD=1 -G BUILD_CYCLES=27 cro_pkg.sv cro_ram_1r1w.sv cro_fifo.sv cro_seg_pkg.sv cro_seg_order_pkg.sv cro_seg_decide.sv cro_seg_reserve.sv cro_seg_back.sv cro_seg_build_proof.sv
build_cover: read_slang -D CRO_PROOF_ORDER --top cro_seg_build_proof -G SEGMENTS=4 -G SEQ_BITS=8 cro_pkg.sv cro_ram_1r1w.sv cro_fifo.sv cro_seg_pkg.sv cro_seg_order_pkg.sv cro_seg_decide.sv cro_seg_reserve.sv cro_seg_back.sv cro_seg_build_proof.sv
owned_two: read_slang -D CRO_PROOF_OWNERSHIP --top cro_seg_build_proof -G SEGMENTS=4 -G SEQ_BITS=8 -G HELD=2 cro_pkg.sv cro_ram_1r1w.sv cro_fifo.sv cro_seg_pkg.sv cro_seg_order_pkg.sv cro_seg_decide.sv cro_seg_reserve.sv cro_seg_back.sv cro_seg_build_proof.sv
owned_one: read_slang -D CRO_PROOF_OWNERSHIP --top cro_seg_build_proof -G SEGMENTS=4 -G SEQ_BITS=8 -G HELD=1 -G BUILD_CYCLES=27 cro_pkg.sv cro_ram_1r1w.sv cro_fifo.sv cro_seg_pkg.sv cro_seg_order_pkg.sv cro_seg_decide.sv cro_seg_reserve.sv cro_seg_back.sv cro_seg_build_proof.sv
build: cutpoint w:u_back.fifo_head w:u_back.r_done w:u_back.r_outcome
update: read_slang --top cro_seg_update_proof -G SEGMENTS=4 -G SEQ_BITS=8 cro_pkg.sv cro_seg_pkg.sv cro_seg_order_pkg.sv cro_seg_apply.sv cro_seg_settle.sv cro_seg_update_proof.sv
build: prep -top cro_seg_build_proof
update: prep -top cro_seg_update_proof

[files]
../../rtl/pkg/cro_pkg.sv
../../rtl/common/cro_ram_1r1w.sv
../../rtl/common/cro_fifo.sv
../../rtl/seg/cro_seg_pkg.sv
../../dv/chk/cro_seg_order_pkg.sv
../../rtl/seg/cro_seg_decide.sv
../../rtl/seg/cro_seg_reserve.sv
../../rtl/seg/cro_seg_back.sv
../../rtl/seg/cro_seg_apply.sv
../../rtl/seg/cro_seg_settle.sv
cro_seg_build_proof.sv
cro_seg_update_proof.sv
