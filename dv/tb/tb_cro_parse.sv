module tb_cro_parse
  import cro_pkg::*;
#(
    parameter int PORT = 0,
    parameter bit FRAG_PAYLOAD = 1'b1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  cfg_t                                            cfg,
    input  logic      [                        511:0]       s_rx_tdata,
    input  logic      [                         63:0]       s_rx_tkeep,
    input  logic                                            s_rx_tlast,
    input  logic      [                          0:0]       s_rx_tuser,
    input  logic                                            s_rx_tvalid,
    output logic                                            s_rx_tready,
    output logic      [                        511:0]       m_pt_tdata,
    output logic      [                         63:0]       m_pt_tkeep,
    output logic                                            m_pt_tlast,
    output logic      [                         39:0]       m_pt_tuser,
    output logic                                            m_pt_tvalid,
    input  logic                                            m_pt_tready,
    output logic                                            desc_valid,
    input  logic                                            desc_ready,
    output desc_t                                           desc,
    input  logic                                            reread_valid,
    output logic                                            reread_ready,
    input  slot_t                                           reread_slot,
    output logic                                            reread_rsp_valid,
    output desc_t                                           reread_rsp_desc,
    output logic                                            frag_valid,
    input  logic                                            frag_ready,
    output desc_t                                           frag_desc,
    output logic                                            frag_pay_valid,
    input  logic                                            frag_pay_ready,
    output logic      [                        511:0]       frag_pay_data,
    output logic      [                         63:0]       frag_pay_keep,
    output logic                                            frag_pay_last,
    output pay_meta_t                                       frag_pay_meta,
    input  logic                                            verdict_valid,
    output logic                                            verdict_ready,
    input  verdict_t                                        verdict,
    output logic                                            cut_valid,
    input  logic                                            cut_ready,
    output logic      [                        511:0]       cut_data,
    output logic      [                         63:0]       cut_keep,
    output logic                                            cut_last,
    output pay_meta_t                                       cut_meta,
    output logic                                            store_valid,
    input  logic                                            store_ready,
    output logic      [                        511:0]       store_data,
    output logic      [                         63:0]       store_keep,
    output logic                                            store_last,
    output pay_meta_t                                       store_meta,
    output logic                                            event_valid,
    output event_t                                          event_data,
    output logic      [cro_parse_pkg::STAT_COUNT-1:0]       stat_inc,
    output logic      [cro_parse_pkg::STAT_COUNT-1:0][15:0] stat_amount
);

  cro_cfg_if cfg_bus ();
  cro_axis_if #(.USER_BITS(1)) rx_bus ();
  cro_axis_if #(.USER_BITS(PT_USER_W)) pt_bus ();
  cro_desc_if desc_bus ();
  cro_desc_if frag_bus ();
  cro_pay_if frag_pay_bus ();
  cro_verdict_if verdict_bus ();
  cro_pay_if cut_bus ();
  cro_pay_if store_bus ();
  cro_event_if event_bus ();
  cro_stat_if #(.COUNT(cro_parse_pkg::STAT_COUNT)) stat_bus ();

  assign cfg_bus.cfg = cfg;
  assign cfg_bus.status = '0;

  // status has no reader in this harness
  // slang lint_off unused-but-set-variable
  logic unused_status;
  // slang lint_on unused-but-set-variable

  assign unused_status = ^cfg_bus.status;

  assign rx_bus.tdata = s_rx_tdata;
  assign rx_bus.tkeep = s_rx_tkeep;
  assign rx_bus.tlast = s_rx_tlast;
  assign rx_bus.tuser = s_rx_tuser;
  assign rx_bus.tvalid = s_rx_tvalid;
  assign s_rx_tready = rx_bus.tready;

  assign m_pt_tdata = pt_bus.tdata;
  assign m_pt_tkeep = pt_bus.tkeep;
  assign m_pt_tlast = pt_bus.tlast;
  assign m_pt_tuser = pt_bus.tuser;
  assign m_pt_tvalid = pt_bus.tvalid;
  assign pt_bus.tready = m_pt_tready;

  assign desc_valid = desc_bus.valid;
  assign desc_bus.ready = desc_ready;
  assign desc = desc_bus.desc;
  assign desc_bus.reread_valid = reread_valid;
  assign reread_ready = desc_bus.reread_ready;
  assign desc_bus.reread_slot = reread_slot;
  assign reread_rsp_valid = desc_bus.reread_rsp_valid;
  assign reread_rsp_desc = desc_bus.reread_rsp_desc;

  assign frag_valid = frag_bus.valid;
  assign frag_bus.ready = frag_ready;
  assign frag_desc = frag_bus.desc;
  assign frag_bus.reread_valid = 1'b0;
  assign frag_bus.reread_slot = '0;
  assign frag_pay_valid = frag_pay_bus.valid;
  assign frag_pay_bus.ready = frag_pay_ready;
  assign frag_pay_data = frag_pay_bus.data;
  assign frag_pay_keep = frag_pay_bus.keep;
  assign frag_pay_last = frag_pay_bus.last;
  assign frag_pay_meta = frag_pay_bus.meta;

  assign verdict_bus.valid = verdict_valid;
  assign verdict_bus.verdict = verdict;
  assign verdict_ready = verdict_bus.ready;

  assign cut_valid = cut_bus.valid;
  assign cut_bus.ready = cut_ready;
  assign cut_data = cut_bus.data;
  assign cut_keep = cut_bus.keep;
  assign cut_last = cut_bus.last;
  assign cut_meta = cut_bus.meta;

  assign store_valid = store_bus.valid;
  assign store_bus.ready = store_ready;
  assign store_data = store_bus.data;
  assign store_keep = store_bus.keep;
  assign store_last = store_bus.last;
  assign store_meta = store_bus.meta;

  assign event_valid = event_bus.valid;
  assign event_data = event_bus.event_data;

  assign stat_inc = stat_bus.inc;
  assign stat_amount = stat_bus.amount;

  cro_parse #(
      .PORT(PORT),
      .FRAG_PAYLOAD(FRAG_PAYLOAD)
  ) u_parse (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_bus),
      .rx       (rx_bus),
      .pt       (pt_bus),
      .desc     (desc_bus),
      .frag     (frag_bus),
      .frag_pay (frag_pay_bus),
      .verdict  (verdict_bus),
      .cut      (cut_bus),
      .store    (store_bus),
      .event_out(event_bus),
      .stat     (stat_bus)
  );

endmodule
