[tasks]
counts cut
decide cut
stack_blocks stack
stack_nodes stack
stack_arrays stack
ownership_blocks ownership cut
ownership_nodes ownership cut
ownership_arrays ownership cut
reach_blocks reach

[options]
counts: mode prove
decide: mode prove
decide: depth 2
stack: mode bmc
stack: depth 13
ownership: mode prove
ownership: depth 2
reach: mode cover
reach: depth 18

[engines]
counts: abc pdr
decide: smtbmc yices
stack: abc bmc3
ownership: smtbmc yices
reach: smtbmc yices

[script]
counts: read_slang -D CRO_PROOF_CUT -D CRO_PROOF_COUNTS --top tb_cro_buf --allow-toplevel-iface-ports -G BLOCK_W=4 -G NODE_W=4 -G ARRAY_W=4 -G BLOCK_CACHE=64 -G BLOCK_REFILL=16 -G BLOCK_SPILL=48 -G SMALL_CACHE=64 -G SMALL_REFILL=16 -G SMALL_SPILL=48 -G STAGE_BLOCKS=8 -G STAGE_NODES=4 -G STAGE_ARRAYS=2 cro_pkg.sv cro_if.sv cro_ram_1r1w.sv cro_fifo.sv cro_skid.sv cro_arb_rr.sv cro_free_stack.sv cro_buf_pkg.sv cro_buf_stage.sv cro_buf_reserve.sv cro_buf_free.sv cro_buf_share.sv cro_buf.sv tb_cro_buf.sv cro_buf_proof_kind.sv cro_buf_proof_dram.sv cro_buf_proof.sv
decide: read_slang -D CRO_PROOF_CUT -D CRO_PROOF_DECIDE --top tb_cro_buf --allow-toplevel-iface-ports -G BLOCK_W=4 -G NODE_W=4 -G ARRAY_W=4 -G BLOCK_CACHE=64 -G BLOCK_REFILL=16 -G BLOCK_SPILL=48 -G SMALL_CACHE=64 -G SMALL_REFILL=16 -G SMALL_SPILL=48 -G STAGE_BLOCKS=8 -G STAGE_NODES=4 -G STAGE_ARRAYS=2 cro_pkg.sv cro_if.sv cro_ram_1r1w.sv cro_fifo.sv cro_skid.sv cro_arb_rr.sv cro_free_stack.sv cro_buf_pkg.sv cro_buf_stage.sv cro_buf_reserve.sv cro_buf_free.sv cro_buf_share.sv cro_buf.sv tb_cro_buf.sv cro_buf_proof_kind.sv cro_buf_proof_dram.sv cro_buf_proof.sv
stack_blocks: read_slang -D CRO_PROOF_KIND=0 -D CRO_PROOF_OWNERSHIP -D CRO_PROOF_STAGING -D CRO_PROOF_COUNTS --top tb_cro_buf --allow-toplevel-iface-ports -G BLOCK_W=4 -G NODE_W=4 -G ARRAY_W=4 -G BLOCK_CACHE=64 -G BLOCK_REFILL=16 -G BLOCK_SPILL=48 -G SMALL_CACHE=64 -G SMALL_REFILL=16 -G SMALL_SPILL=48 -G STAGE_BLOCKS=8 -G STAGE_NODES=4 -G STAGE_ARRAYS=2 cro_pkg.sv cro_if.sv cro_ram_1r1w.sv cro_fifo.sv cro_skid.sv cro_arb_rr.sv cro_free_stack.sv cro_buf_pkg.sv cro_buf_stage.sv cro_buf_reserve.sv cro_buf_free.sv cro_buf_share.sv cro_buf.sv tb_cro_buf.sv cro_buf_proof_kind.sv cro_buf_proof_dram.sv cro_buf_proof.sv
stack_nodes: read_slang -D CRO_PROOF_KIND=1 -D CRO_PROOF_OWNERSHIP -D CRO_PROOF_STAGING -D CRO_PROOF_COUNTS --top tb_cro_buf --allow-toplevel-iface-ports -G BLOCK_W=4 -G NODE_W=4 -G ARRAY_W=4 -G BLOCK_CACHE=64 -G BLOCK_REFILL=16 -G BLOCK_SPILL=48 -G SMALL_CACHE=64 -G SMALL_REFILL=16 -G SMALL_SPILL=48 -G STAGE_BLOCKS=8 -G STAGE_NODES=4 -G STAGE_ARRAYS=2 cro_pkg.sv cro_if.sv cro_ram_1r1w.sv cro_fifo.sv cro_skid.sv cro_arb_rr.sv cro_free_stack.sv cro_buf_pkg.sv cro_buf_stage.sv cro_buf_reserve.sv cro_buf_free.sv cro_buf_share.sv cro_buf.sv tb_cro_buf.sv cro_buf_proof_kind.sv cro_buf_proof_dram.sv cro_buf_proof.sv
stack_arrays: read_slang -D CRO_PROOF_KIND=2 -D CRO_PROOF_OWNERSHIP -D CRO_PROOF_STAGING -D CRO_PROOF_COUNTS --top tb_cro_buf --allow-toplevel-iface-ports -G BLOCK_W=4 -G NODE_W=4 -G ARRAY_W=4 -G BLOCK_CACHE=64 -G BLOCK_REFILL=16 -G BLOCK_SPILL=48 -G SMALL_CACHE=64 -G SMALL_REFILL=16 -G SMALL_SPILL=48 -G STAGE_BLOCKS=8 -G STAGE_NODES=4 -G STAGE_ARRAYS=2 cro_pkg.sv cro_if.sv cro_ram_1r1w.sv cro_fifo.sv cro_skid.sv cro_arb_rr.sv cro_free_stack.sv cro_buf_pkg.sv cro_buf_stage.sv cro_buf_reserve.sv cro_buf_free.sv cro_buf_share.sv cro_buf.sv tb_cro_buf.sv cro_buf_proof_kind.sv cro_buf_proof_dram.sv cro_buf_proof.sv
ownership_blocks: read_slang -D CRO_PROOF_KIND=0 -D CRO_PROOF_CUT -D CRO_PROOF_OWNERSHIP --top tb_cro_buf --allow-toplevel-iface-ports -G BLOCK_W=4 -G NODE_W=4 -G ARRAY_W=4 -G BLOCK_CACHE=64 -G BLOCK_REFILL=16 -G BLOCK_SPILL=48 -G SMALL_CACHE=64 -G SMALL_REFILL=16 -G SMALL_SPILL=48 -G STAGE_BLOCKS=8 -G STAGE_NODES=4 -G STAGE_ARRAYS=2 cro_pkg.sv cro_if.sv cro_ram_1r1w.sv cro_fifo.sv cro_skid.sv cro_arb_rr.sv cro_free_stack.sv cro_buf_pkg.sv cro_buf_stage.sv cro_buf_reserve.sv cro_buf_free.sv cro_buf_share.sv cro_buf.sv tb_cro_buf.sv cro_buf_proof_kind.sv cro_buf_proof_dram.sv cro_buf_proof.sv
ownership_nodes: read_slang -D CRO_PROOF_KIND=1 -D CRO_PROOF_CUT -D CRO_PROOF_OWNERSHIP --top tb_cro_buf --allow-toplevel-iface-ports -G BLOCK_W=4 -G NODE_W=4 -G ARRAY_W=4 -G BLOCK_CACHE=64 -G BLOCK_REFILL=16 -G BLOCK_SPILL=48 -G SMALL_CACHE=64 -G SMALL_REFILL=16 -G SMALL_SPILL=48 -G STAGE_BLOCKS=8 -G STAGE_NODES=4 -G STAGE_ARRAYS=2 cro_pkg.sv cro_if.sv cro_ram_1r1w.sv cro_fifo.sv cro_skid.sv cro_arb_rr.sv cro_free_stack.sv cro_buf_pkg.sv cro_buf_stage.sv cro_buf_reserve.sv cro_buf_free.sv cro_buf_share.sv cro_buf.sv tb_cro_buf.sv cro_buf_proof_kind.sv cro_buf_proof_dram.sv cro_buf_proof.sv
ownership_arrays: read_slang -D CRO_PROOF_KIND=2 -D CRO_PROOF_CUT -D CRO_PROOF_OWNERSHIP --top tb_cro_buf --allow-toplevel-iface-ports -G BLOCK_W=4 -G NODE_W=4 -G ARRAY_W=4 -G BLOCK_CACHE=64 -G BLOCK_REFILL=16 -G BLOCK_SPILL=48 -G SMALL_CACHE=64 -G SMALL_REFILL=16 -G SMALL_SPILL=48 -G STAGE_BLOCKS=8 -G STAGE_NODES=4 -G STAGE_ARRAYS=2 cro_pkg.sv cro_if.sv cro_ram_1r1w.sv cro_fifo.sv cro_skid.sv cro_arb_rr.sv cro_free_stack.sv cro_buf_pkg.sv cro_buf_stage.sv cro_buf_reserve.sv cro_buf_free.sv cro_buf_share.sv cro_buf.sv tb_cro_buf.sv cro_buf_proof_kind.sv cro_buf_proof_dram.sv cro_buf_proof.sv
reach_blocks: read_slang -D CRO_PROOF_KIND=0 -D CRO_PROOF_OWNERSHIP --top tb_cro_buf --allow-toplevel-iface-ports -G BLOCK_W=4 -G NODE_W=4 -G ARRAY_W=4 -G BLOCK_CACHE=64 -G BLOCK_REFILL=16 -G BLOCK_SPILL=48 -G SMALL_CACHE=64 -G SMALL_REFILL=16 -G SMALL_SPILL=48 -G STAGE_BLOCKS=8 -G STAGE_NODES=4 -G STAGE_ARRAYS=2 cro_pkg.sv cro_if.sv cro_ram_1r1w.sv cro_fifo.sv cro_skid.sv cro_arb_rr.sv cro_free_stack.sv cro_buf_pkg.sv cro_buf_stage.sv cro_buf_reserve.sv cro_buf_free.sv cro_buf_share.sv cro_buf.sv tb_cro_buf.sv cro_buf_proof_kind.sv cro_buf_proof_dram.sv cro_buf_proof.sv
cut: cutpoint w:u_dut.u_blocks.alloc_valid w:u_dut.u_blocks.alloc_ptr w:u_dut.u_blocks.free_ready w:u_dut.u_blocks.free_count w:u_dut.u_blocks.empty w:u_dut.u_blocks.rd_req_valid w:u_dut.u_blocks.rd_req_addr w:u_dut.u_blocks.wr_req_valid w:u_dut.u_blocks.wr_req_addr w:u_dut.u_blocks.p_row w:u_dut.u_nodes.alloc_valid w:u_dut.u_nodes.alloc_ptr w:u_dut.u_nodes.free_ready w:u_dut.u_nodes.free_count w:u_dut.u_nodes.empty w:u_dut.u_nodes.rd_req_valid w:u_dut.u_nodes.rd_req_addr w:u_dut.u_nodes.wr_req_valid w:u_dut.u_nodes.wr_req_addr w:u_dut.u_nodes.p_row w:u_dut.u_arrays.alloc_valid w:u_dut.u_arrays.alloc_ptr w:u_dut.u_arrays.free_ready w:u_dut.u_arrays.free_count w:u_dut.u_arrays.empty w:u_dut.u_arrays.rd_req_valid w:u_dut.u_arrays.rd_req_addr w:u_dut.u_arrays.wr_req_valid w:u_dut.u_arrays.wr_req_addr w:u_dut.u_arrays.p_row
prep -top tb_cro_buf

[files]
../../rtl/pkg/cro_pkg.sv
../../rtl/pkg/cro_if.sv
../../rtl/common/cro_ram_1r1w.sv
../../rtl/common/cro_fifo.sv
../../rtl/common/cro_skid.sv
../../rtl/common/cro_arb_rr.sv
../../rtl/common/cro_free_stack.sv
../../rtl/buf/cro_buf_pkg.sv
../../rtl/buf/cro_buf_stage.sv
../../rtl/buf/cro_buf_reserve.sv
../../rtl/buf/cro_buf_free.sv
../../rtl/buf/cro_buf_share.sv
../../rtl/buf/cro_buf.sv
../../dv/tb/tb_cro_buf.sv
cro_buf_proof_kind.sv
cro_buf_proof_dram.sv
cro_buf_proof.sv
