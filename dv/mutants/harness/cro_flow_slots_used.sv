module cro_flow_slots_used
  import cro_pkg::*;
  import cro_flow_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  mem_addr_t                      base,
    // misses from the cache
    input  logic                           intake,
    output logic                           intake_found,
    input  logic         [     MISS_W-1:0] miss_entry,
    input  flow_key_t                      miss_key,
    input  bucket_t                        miss_bucket1,
    input  bucket_t                        miss_bucket2,
    input  logic                           miss_may_create,
    // bucket reservations
    input  logic         [      LOCKS-1:0] lock_valid,
    input  bucket_t      [      LOCKS-1:0] lock_bucket,
    input  logic         [     PROBES-1:0] take_valid,
    input  bucket_t      [     PROBES-1:0] take_bucket,
    input  logic                           claim_valid,
    input  bucket_t                        claim_bucket,
    input  logic                           claim_take,
    input  bucket_t                        claim_target,
    // bucket reads
    input  logic                           rd_take,
    output logic                           rd_found,
    output mem_addr_t                      rd_addr,
    output mem_tag_t                       rd_tag,
    input  logic                           rsp_valid,
    input  logic                           rsp_disp,
    input  logic         [   LOOKUP_W-1:0] rsp_slot,
    input  logic                           rsp_second,
    input  logic         [      WAY_W-1:0] rsp_way,
    input  logic                           rsp_last,
    input  flow_record_t                   rsp_record,
    // resolver
    output logic                           pick_found,
    output logic         [   LOOKUP_W-1:0] pick_slot,
    input  logic         [   LOOKUP_W-1:0] resolve_slot,
    input  logic                           resolve_read,
    input  logic                           resolve_restart,
    input  logic                           resolve_done,
    output logic                           held,
    output logic         [     MISS_W-1:0] slot_entry,
    output flow_key_t                      slot_key,
    output bucket_t                        slot_bucket1,
    output bucket_t                        slot_bucket2,
    output logic                           slot_create,
    output logic                           slot_stale,
    output logic                           slot_found,
    output flow_record_t                   slot_record,
    output home_t                          slot_home,
    output logic         [BUCKET_WAYS-1:0] slot_free1,
    output logic         [BUCKET_WAYS-1:0] slot_free2
);

  logic      slots_rd_found;
  mem_addr_t slots_rd_addr;
  mem_tag_t  slots_rd_tag;

  // as in cro_flow_table, a read is taken and its address and tag are registered only while
  // rd_found is set. The proof leaves the read slot and the nets formed from it unmatched, so
  // that every register is proved through the found flag.
  cro_flow_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .base(base),
      .intake(intake),
      .intake_found(intake_found),
      .miss_entry(miss_entry),
      .miss_key(miss_key),
      .miss_bucket1(miss_bucket1),
      .miss_bucket2(miss_bucket2),
      .miss_may_create(miss_may_create),
      .lock_valid(lock_valid),
      .lock_bucket(lock_bucket),
      .take_valid(take_valid),
      .take_bucket(take_bucket),
      .claim_valid(claim_valid),
      .claim_bucket(claim_bucket),
      .claim_take(claim_take),
      .claim_target(claim_target),
      .rd_take(rd_take && slots_rd_found),
      .rd_found(slots_rd_found),
      .rd_addr(slots_rd_addr),
      .rd_tag(slots_rd_tag),
      .rsp_valid(rsp_valid),
      .rsp_disp(rsp_disp),
      .rsp_slot(rsp_slot),
      .rsp_second(rsp_second),
      .rsp_way(rsp_way),
      .rsp_last(rsp_last),
      .rsp_record(rsp_record),
      .pick_found(pick_found),
      .pick_slot(pick_slot),
      .resolve_slot(resolve_slot),
      .resolve_read(resolve_read),
      .resolve_restart(resolve_restart),
      .resolve_done(resolve_done),
      .held(held),
      .slot_entry(slot_entry),
      .slot_key(slot_key),
      .slot_bucket1(slot_bucket1),
      .slot_bucket2(slot_bucket2),
      .slot_create(slot_create),
      .slot_stale(slot_stale),
      .slot_found(slot_found),
      .slot_record(slot_record),
      .slot_home(slot_home),
      .slot_free1(slot_free1),
      .slot_free2(slot_free2)
  );

  always_ff @(posedge clk) begin
    rd_found <= slots_rd_found;
    if (slots_rd_found) begin
      rd_addr <= slots_rd_addr;
      rd_tag  <= slots_rd_tag;
    end
  end

endmodule
