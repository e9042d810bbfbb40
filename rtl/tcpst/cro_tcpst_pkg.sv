package cro_tcpst_pkg;
  import cro_pkg::*;

  localparam int SEG_LEN_W = FRAME_LEN_W + 1;
  localparam seq_t MAX_WINDOW = SEQ_W'(17'h0ffff) << WSCALE_MAX;
  localparam logic [WSCALE_W-1:0] WSCALE_TOP = WSCALE_W'(WSCALE_MAX);

  typedef logic [SEG_LEN_W-1:0] seg_len_t;

  // request after the sequence and window comparisons
  typedef struct packed {
    pipe_req_t    req;
    flow_record_t record;
    lookup_e      lookup;
    time_t        now;
    logic         packet;
    logic         d_rec;
    logic         syn_only;
    logic         syn_ack;
    logic         no_data;
    seq_t         data_seq;
    seq_t         seq_before;
    seq_t         end_seq;
    logic         peer_acked;
    logic         retransmit;
    logic         ts_behind;
    logic         closed;
    logic         midstream;
    logic         expired;
    logic         rel_zero;
    logic         rel_behind;
    logic         partly_new;
    logic         fits_window;
    logic         rst_exact;
    logic         rst_in_window;
    logic         beyond_fin;
    frame_len_t   trim;
  } stage2_t;

  function automatic dir_state_t dir_of(dir_state_t dir0, dir_state_t dir1, logic dir);
    return dir ? dir1 : dir0;
  endfunction

endpackage
