// dram read channel of one cro_mem client
interface cro_mem_rd_if;
  import cro_pkg::*;

  logic       req_valid;
  logic       req_ready;
  mem_addr_t  req_addr;
  mem_beats_t req_beats;
  mem_tag_t   req_tag;

  // no ready on the return path: a client issues only reads it can sink
  logic       rsp_valid;
  data_t      rsp_data;
  mem_tag_t   rsp_tag;
  logic       rsp_last;

  modport client(
      output req_valid,
      output req_addr,
      output req_beats,
      output req_tag,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_tag,
      input rsp_last
  );

  modport mem(
      input req_valid,
      input req_addr,
      input req_beats,
      input req_tag,
      output req_ready,
      output rsp_valid,
      output rsp_data,
      output rsp_tag,
      output rsp_last
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_addr,
      input req_beats,
      input req_tag,
      input rsp_valid,
      input rsp_data,
      input rsp_tag,
      input rsp_last
  );
endinterface

// dram write channel of one cro_mem client, one 64-byte beat per request
interface cro_mem_wr_if;
  import cro_pkg::*;

  logic      req_valid;
  logic      req_ready;
  mem_addr_t req_addr;
  data_t     req_data;
  keep_t     req_strb;
  logic      req_ack;
  mem_tag_t  req_tag;

  // completion of a beat that asked for one
  logic      rsp_valid;
  mem_tag_t  rsp_tag;

  modport client(
      output req_valid,
      output req_addr,
      output req_data,
      output req_strb,
      output req_ack,
      output req_tag,
      input req_ready,
      input rsp_valid,
      input rsp_tag
  );

  modport mem(
      input req_valid,
      input req_addr,
      input req_data,
      input req_strb,
      input req_ack,
      input req_tag,
      output req_ready,
      output rsp_valid,
      output rsp_tag
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_addr,
      input req_data,
      input req_strb,
      input req_ack,
      input req_tag,
      input rsp_valid,
      input rsp_tag
  );
endinterface

// axi4-stream with tkeep
interface cro_axis_if #(
    parameter int DATA_BITS = cro_pkg::DATA_W,
    parameter int USER_BITS = 1
);
  logic                   tvalid;
  logic                   tready;
  logic [  DATA_BITS-1:0] tdata;
  logic [DATA_BITS/8-1:0] tkeep;
  logic                   tlast;
  logic [  USER_BITS-1:0] tuser;

  modport source(
      output tvalid,
      output tdata,
      output tkeep,
      output tlast,
      output tuser,
      input tready
  );

  modport sink(input tvalid, input tdata, input tkeep, input tlast, input tuser, output tready);

  modport monitor(input tvalid, input tready, input tdata, input tkeep, input tlast, input tuser);
endinterface

// parsed descriptors from a port, with slot re-reads for parked requests
interface cro_desc_if;
  import cro_pkg::*;

  logic  valid;
  logic  ready;
  desc_t desc;

  // re-read of a slot's descriptor, answered after a fixed latency
  logic  reread_valid;
  logic  reread_ready;
  slot_t reread_slot;
  logic  reread_rsp_valid;
  desc_t reread_rsp_desc;

  modport parse(
      output valid,
      output desc,
      input ready,
      input reread_valid,
      input reread_slot,
      output reread_ready,
      output reread_rsp_valid,
      output reread_rsp_desc
  );

  modport pipe(
      input valid,
      input desc,
      output ready,
      output reread_valid,
      output reread_slot,
      input reread_ready,
      input reread_rsp_valid,
      input reread_rsp_desc
  );

  modport frag(
      input valid,
      input desc,
      output ready,
      output reread_valid,
      output reread_slot,
      input reread_ready,
      input reread_rsp_valid,
      input reread_rsp_desc
  );

  modport monitor(
      input valid,
      input ready,
      input desc,
      input reread_valid,
      input reread_ready,
      input reread_slot,
      input reread_rsp_valid,
      input reread_rsp_desc
  );
endinterface

// verdicts into a port's verdict fifo, in pipeline order
interface cro_verdict_if;
  import cro_pkg::*;

  logic     valid;
  logic     ready;
  verdict_t verdict;

  modport pipe(output valid, output verdict, input ready);

  modport parse(input valid, input verdict, output ready);

  modport monitor(input valid, input ready, input verdict);
endinterface

// realigned payload from ring read-out, packed from byte 0
interface cro_pay_if;
  import cro_pkg::*;

  logic      valid;
  logic      ready;
  data_t     data;
  keep_t     keep;
  logic      last;
  pay_meta_t meta;

  modport source(output valid, output data, output keep, output last, output meta, input ready);

  modport sink(input valid, input data, input keep, input last, input meta, output ready);

  modport monitor(input valid, input ready, input data, input keep, input last, input meta);
endinterface

// cut-through verdict notice to a lane, for its count and the context prefetch
interface cro_notice_if;
  import cro_pkg::*;

  logic     valid;
  flow_id_t flow_id;
  logic     dir;
  logic     ctx_valid;
  logic     end_of_stream;
  logic     abort;

  modport pipe(
      output valid,
      output flow_id,
      output dir,
      output ctx_valid,
      output end_of_stream,
      output abort
  );

  modport lane(
      input valid,
      input flow_id,
      input dir,
      input ctx_valid,
      input end_of_stream,
      input abort
  );
endinterface

// bounded request slot into the lookup arbiter
interface cro_req_if;
  import cro_pkg::*;

  logic     valid;
  logic     ready;
  ctl_req_t req;

  modport source(output valid, output req, input ready);

  modport pipe(input valid, input req, output ready);

  modport monitor(input valid, input ready, input req);
endinterface

// cro_flow to cro_fcache lookups; misses leave the hazard table and merged requests come back
interface cro_lookup_if;
  import cro_pkg::*;

  logic      valid;
  logic      ready;
  pipe_req_t req;

  // a request parked in a miss entry gives up its hazard entry
  logic      divert_valid;
  flow_key_t divert_key;

  // merged requests replayed in order after the fill, through the hazard check
  logic      replay_valid;
  logic      replay_ready;
  pipe_req_t replay_req;

  modport flow (
      output valid,
      output req,
      input ready,
      input divert_valid,
      input divert_key,
      input replay_valid,
      input replay_req,
      output replay_ready
  );

  modport fcache(
      input valid,
      input req,
      output ready,
      output divert_valid,
      output divert_key,
      output replay_valid,
      output replay_req,
      input replay_ready
  );

  modport monitor(
      input valid,
      input ready,
      input req,
      input divert_valid,
      input divert_key,
      input replay_valid,
      input replay_ready,
      input replay_req
  );
endinterface

// cro_fcache and the table engine: misses, fills, rehomes, claim release
interface cro_table_if;
  import cro_pkg::*;

  logic                       miss_valid;
  logic                       miss_ready;
  logic         [ MISS_W-1:0] miss_entry;
  flow_key_t                  miss_key;
  bucket_t                    miss_bucket1;
  bucket_t                    miss_bucket2;
  logic                       miss_may_create;

  logic                       fill_valid;
  logic         [ MISS_W-1:0] fill_entry;
  lookup_e                    fill_status;
  flow_record_t               fill_record;
  home_t                      fill_home;

  logic                       rehome_valid;
  logic                       rehome_ready;
  flow_key_t                  rehome_key;
  home_t                      rehome_from;
  home_t                      rehome_to;

  logic                       rehome_ack_valid;
  logic                       rehome_ack_cached;
  flow_record_t               rehome_ack_record;

  logic                       unpin_valid;
  flow_key_t                  unpin_key;

  logic                       claim_release_valid;
  bucket_t                    claim_release_bucket;

  // evicted or deleted lines whose home is a stash slot
  logic                       stash_wb_valid;
  logic                       stash_wb_ready;
  logic         [STASH_W-1:0] stash_wb_slot;
  flow_record_t               stash_wb_record;

  modport fcache(
      output miss_valid,
      output miss_entry,
      output miss_key,
      output miss_bucket1,
      output miss_bucket2,
      output miss_may_create,
      input miss_ready,
      input fill_valid,
      input fill_entry,
      input fill_status,
      input fill_record,
      input fill_home,
      input rehome_valid,
      input rehome_key,
      input rehome_from,
      input rehome_to,
      output rehome_ready,
      output rehome_ack_valid,
      output rehome_ack_cached,
      output rehome_ack_record,
      input unpin_valid,
      input unpin_key,
      output claim_release_valid,
      output claim_release_bucket,
      output stash_wb_valid,
      output stash_wb_slot,
      output stash_wb_record,
      input stash_wb_ready
  );

  modport table_engine(
      input miss_valid,
      input miss_entry,
      input miss_key,
      input miss_bucket1,
      input miss_bucket2,
      input miss_may_create,
      output miss_ready,
      output fill_valid,
      output fill_entry,
      output fill_status,
      output fill_record,
      output fill_home,
      output rehome_valid,
      output rehome_key,
      output rehome_from,
      output rehome_to,
      input rehome_ready,
      input rehome_ack_valid,
      input rehome_ack_cached,
      input rehome_ack_record,
      output unpin_valid,
      output unpin_key,
      input claim_release_valid,
      input claim_release_bucket,
      input stash_wb_valid,
      input stash_wb_slot,
      input stash_wb_record,
      output stash_wb_ready
  );
endinterface

// tcpst: fixed-latency pure function of record, request, time and configuration
interface cro_tcpst_if;
  import cro_pkg::*;

  logic       in_valid;
  tcpst_in_t  in_data;
  logic       out_valid;
  tcpst_out_t out_data;

  modport pipe(output in_valid, output in_data, input out_valid, input out_data);

  modport tcpst(input in_valid, input in_data, output out_valid, output out_data);
endinterface

// record write-back into the fcache line, which ends the flow's hazard
interface cro_wb_if;
  import cro_pkg::*;

  logic               valid;
  fcache_set_t        set;
  logic         [1:0] way;
  flow_record_t       record;
  logic               delete_flow;
  flow_key_t          key;

  modport pipe(output valid, output set, output way, output record, output delete_flow, output key);

  modport fcache(input valid, input set, input way, input record, input delete_flow, input key);
endinterface

// dispatch to cro_seg, completed inside the flow's hazard window
interface cro_seg_if;
  import cro_pkg::*;

  logic             op_valid;
  logic             op_ready;
  seg_op_t          op;
  logic             res_valid;
  seg_res_t         res;

  // a deletion or valid rst offered now is taken without waiting for a drain to end
  logic             delete_room;

  // the same for a data operation
  logic             data_room;

  // cut-through count of a drain created by a cut fill, sent when its verdict leaves
  logic             count_valid;
  seg_ptr_t         count_seg_ptr;
  logic      [31:0] count_cut_count;

  // handle of a deleted flow, returned once its last dying array is freed
  logic             handle_valid;
  logic             handle_ready;
  flow_id_t         handle_id;

  // flow key of an operation still waiting for its result, read by its tag
  seg_tag_t         key_tag;
  flow_key_t        key;

  modport pipe(
      output op_valid,
      output op,
      input op_ready,
      input delete_room,
      input data_room,
      input res_valid,
      input res,
      output count_valid,
      output count_seg_ptr,
      output count_cut_count,
      input handle_valid,
      input handle_id,
      output handle_ready,
      input key_tag,
      output key
  );

  modport seg(
      input op_valid,
      input op,
      output op_ready,
      output delete_room,
      output data_room,
      output res_valid,
      output res,
      input count_valid,
      input count_seg_ptr,
      input count_cut_count,
      output handle_valid,
      output handle_id,
      input handle_ready,
      output key_tag,
      input key
  );
endinterface

// all-or-nothing reservation, then one pointer pop per cycle and resource
interface cro_buf_if;
  import cro_pkg::*;

  logic                              reserve_valid;
  logic                              reserve_ready;
  logic       [RESERVE_BLOCKS_W-1:0] reserve_blocks;
  logic       [ RESERVE_NODES_W-1:0] reserve_nodes;
  logic                              reserve_array;
  logic                              reserve_quota;
  logic       [       BLOCK_PTR_W:0] reserve_dir_blocks;
  flow_id_t                          reserve_flow_id;
  logic                              reserve_dir;
  seq_t                              reserve_seq;
  frame_len_t                        reserve_length;
  logic                              grant_valid;
  reserve_e                          grant;
  logic                              block_pop;
  block_ptr_t                        block_ptr;
  logic                              node_pop;
  node_ptr_t                         node_ptr;
  logic                              array_pop;
  seg_ptr_t                          array_ptr;
  logic                              pressure;

  modport client(
      output reserve_valid,
      input reserve_ready,
      output reserve_blocks,
      output reserve_nodes,
      output reserve_array,
      output reserve_quota,
      output reserve_dir_blocks,
      output reserve_flow_id,
      output reserve_dir,
      output reserve_seq,
      output reserve_length,
      input grant_valid,
      input grant,
      output block_pop,
      input block_ptr,
      output node_pop,
      input node_ptr,
      output array_pop,
      input array_ptr,
      input pressure
  );

  modport pool(
      input reserve_valid,
      output reserve_ready,
      input reserve_blocks,
      input reserve_nodes,
      input reserve_array,
      input reserve_quota,
      input reserve_dir_blocks,
      input reserve_flow_id,
      input reserve_dir,
      input reserve_seq,
      input reserve_length,
      output grant_valid,
      output grant,
      input block_pop,
      output block_ptr,
      input node_pop,
      output node_ptr,
      input array_pop,
      output array_ptr,
      output pressure
  );
endinterface

// blocks, index nodes and segment arrays returned to cro_buf
interface cro_free_if;
  import cro_pkg::*;

  logic       valid;
  logic       ready;
  free_kind_e kind;
  block_ptr_t ptr;

  modport source(output valid, output kind, output ptr, input ready);

  modport pool(input valid, input kind, input ptr, output ready);

  modport monitor(input valid, input ready, input kind, input ptr);
endinterface

// ready-list pops, extensions and finishes between cro_seg and a lane's drain slots
interface cro_drain_if;
  import cro_pkg::*;

  logic     pop_valid;
  logic     pop_ready;
  drain_t   pop;

  logic     extend_valid;
  flow_id_t extend_flow_id;
  logic     extend_dir;
  seq_t     extend_stop;
  logic     extend_end_of_stream;
  logic     extend_abort;

  logic     finish_valid;
  flow_id_t finish_flow_id;
  logic     finish_dir;

  modport seg(
      output pop_valid,
      output pop,
      input pop_ready,
      output extend_valid,
      output extend_flow_id,
      output extend_dir,
      output extend_stop,
      output extend_end_of_stream,
      output extend_abort,
      output finish_valid,
      output finish_flow_id,
      output finish_dir
  );

  modport lane(
      input pop_valid,
      input pop,
      output pop_ready,
      input extend_valid,
      input extend_flow_id,
      input extend_dir,
      input extend_stop,
      input extend_end_of_stream,
      input extend_abort,
      input finish_valid,
      input finish_flow_id,
      input finish_dir
  );
endinterface

// buffered-block count of a direction after each segment operation
interface cro_track_if;
  import cro_pkg::*;

  logic                      valid;
  flow_id_t                  flow_id;
  logic                      dir;
  logic      [BLOCK_PTR_W:0] blocks;
  // a report made by a store carries its flow key
  logic                      keyed;
  flow_key_t                 key;

  modport seg(output valid, output flow_id, output dir, output blocks, output keyed, output key);

  modport age(input valid, input flow_id, input dir, input blocks, input keyed, input key);
endinterface

// configuration down, status up
interface cro_cfg_if;
  import cro_pkg::*;

  cfg_t    cfg;
  status_t status;

  modport csr(output cfg, input status);

  modport unit(input cfg);
endinterface

// rare-condition events into the event queue, never back-pressured
interface cro_event_if;
  import cro_pkg::*;

  logic   valid;
  event_t event_data;

  modport source(output valid, output event_data);

  modport sink(input valid, input event_data);
endinterface

// statistics counter increments
interface cro_stat_if #(
    parameter int COUNT = 1
);
  logic [COUNT-1:0]       inc;
  logic [COUNT-1:0][15:0] amount;

  modport source(output inc, output amount);

  modport sink(input inc, input amount);
endinterface

// axi4 manager port to the dram controller
interface cro_axi_if;
  import cro_pkg::*;

  logic      [MEM_ID_W-1:0] awid;
  mem_addr_t                awaddr;
  logic      [         7:0] awlen;
  logic      [         2:0] awsize;
  logic      [         1:0] awburst;
  logic                     awvalid;
  logic                     awready;
  data_t                    wdata;
  keep_t                    wstrb;
  logic                     wlast;
  logic                     wvalid;
  logic                     wready;
  logic      [MEM_ID_W-1:0] bid;
  logic      [         1:0] bresp;
  logic                     bvalid;
  logic                     bready;
  logic      [MEM_ID_W-1:0] arid;
  mem_addr_t                araddr;
  logic      [         7:0] arlen;
  logic      [         2:0] arsize;
  logic      [         1:0] arburst;
  logic                     arvalid;
  logic                     arready;
  logic      [MEM_ID_W-1:0] rid;
  data_t                    rdata;
  logic      [         1:0] rresp;
  logic                     rlast;
  logic                     rvalid;
  logic                     rready;

  modport manager(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      output rready
  );

  modport subordinate(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      output wready,
      output bid,
      output bresp,
      output bvalid,
      input bready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arvalid,
      output arready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      output rvalid,
      input rready
  );

  modport monitor(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awvalid,
      input awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      input bready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      input rready
  );
endinterface

// side band between cro_flow and cro_fcache that travels beside lookups and replays
interface cro_pipe_if #(
    parameter int CREDIT_BITS = 8,
    parameter int SPACE_BITS  = 5
);
  import cro_pkg::*;

  logic                          lookup_replay;
  lookup_e                       lookup_status;
  lookup_e                       replay_status;
  logic        [CREDIT_BITS-1:0] lookup_credit;
  fcache_set_t                   rehome_set;
  lookup_e                       tcpst_lookup;
  logic        [            1:0] tcpst_way;
  logic                          tcpst_fresh;
  logic                          handle_room;
  logic        [ SPACE_BITS-1:0] dispatch_space;

  modport flow (
      output lookup_replay,
      output lookup_status,
      input replay_status,
      input lookup_credit,
      output rehome_set,
      input tcpst_lookup,
      input tcpst_way,
      input tcpst_fresh,
      output handle_room,
      output dispatch_space
  );

  modport fcache(
      input lookup_replay,
      input lookup_status,
      output replay_status,
      output lookup_credit,
      input rehome_set,
      output tcpst_lookup,
      output tcpst_way,
      output tcpst_fresh,
      input handle_room,
      input dispatch_space
  );
endinterface
