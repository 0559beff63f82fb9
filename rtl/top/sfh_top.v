module sfh_top (
    clk,
    rst_n,
    s_a_tdata,
    s_a_tkeep,
    s_a_tvalid,
    s_a_tlast,
    s_a_tuser,
`ifndef SFH_NO_LINEB
    s_b_tdata,
    s_b_tkeep,
    s_b_tvalid,
    s_b_tlast,
    s_b_tuser,
`endif
    s_r_tdata,
    s_r_tkeep,
    s_r_tvalid,
    s_r_tready,
    s_r_tlast,
    s_r_tuser,
    m_gap_tdata,
    m_gap_tvalid,
    m_gap_tready,
    m_rec_tdata,
    m_rec_tvalid,
    m_rec_tready,
    m_hdg_tdata,
    m_hdg_tvalid,
    irq,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;

  input wire [SFH_AXIS_W-1:0] s_a_tdata;
  input wire [SFH_AXIS_KEEP_W-1:0] s_a_tkeep;
  input wire s_a_tvalid;
  input wire s_a_tlast;
  input wire s_a_tuser;
`ifndef SFH_NO_LINEB
  input wire [SFH_AXIS_W-1:0] s_b_tdata;
  input wire [SFH_AXIS_KEEP_W-1:0] s_b_tkeep;
  input wire s_b_tvalid;
  input wire s_b_tlast;
  input wire s_b_tuser;
`endif
  input wire [SFH_AXIS_W-1:0] s_r_tdata;
  input wire [SFH_AXIS_KEEP_W-1:0] s_r_tkeep;
  input wire s_r_tvalid;
  output wire s_r_tready;
  input wire s_r_tlast;
  input wire [SFH_R_TUSER_W-1:0] s_r_tuser;

  output wire [SFH_GAPREQ_W-1:0] m_gap_tdata;
  output wire m_gap_tvalid;
  input wire m_gap_tready;

  output wire [SFH_REC_W-1:0] m_rec_tdata;
  output wire m_rec_tvalid;
  input wire m_rec_tready;

  output wire [SFH_HEDGE_W-1:0] m_hdg_tdata;
  output wire m_hdg_tvalid;

  output wire irq;

  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [SFH_APB_ADDR_W-1:0] paddr;
  input wire [SFH_APB_DATA_W-1:0] pwdata;
  input wire [SFH_APB_DATA_W/8-1:0] pstrb;
  input wire [SFH_APB_PROT_W-1:0] pprot;
  output wire [SFH_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  wire                                                     rst_n_sync;

  // configuration
  wire                                                     cfg_enable;
  wire                                                     cfg_init_stale;
  wire [                                SFH_HDR_LEN_W-1:0] cfg_hdr_len;
  wire [                                SFH_HDR_OFF_W-1:0] cfg_session_off;
  wire [                                SFH_HDR_OFF_W-1:0] cfg_seq_off;
  wire [                                SFH_HDR_OFF_W-1:0] cfg_count_off;
  wire [                               SFH_TS_SHIFT_W-1:0] cfg_ts_shift;
  wire [                               SFH_TYPE_OFF_W-1:0] cfg_type_off;
  wire [                                  SFH_BWAIT_W-1:0] cfg_bwait;
  wire [                                SFH_TIMEOUT_W-1:0] cfg_req_timeout;
  wire [                                  SFH_RETRY_W-1:0] cfg_retry_limit;
  wire [                SFH_NUM_GROUPS*SFH_GROUP_IP_W-1:0] cfg_group_ip;
  wire [              SFH_NUM_GROUPS*SFH_GROUP_PORT_W-1:0] cfg_group_port;
  wire [                               SFH_NUM_GROUPS-1:0] cfg_group_valid;
  wire [                SFH_NUM_TYPES*SFH_TYPE_CTRL_W-1:0] cfg_type_ctrl;
  wire [                SFH_NUM_TYPES*SFH_TYPE_COND_W-1:0] cfg_type_cond;
  wire [SFH_NUM_TYPES*SFH_NUM_FIELDS*SFH_FIELD_DESC_W-1:0] cfg_type_field;

  // reset sweep
  wire                                                     sweep_active;
  wire [                                    SFH_SYM_W-1:0] sweep_addr;
  wire                                                     sweep_done;

  // table writes
  wire                                                     loc_wr_valid;
  wire [                                    SFH_LOC_W-1:0] loc_wr_key;
  wire [                               SFH_APB_DATA_W-1:0] loc_wr_data;
  wire [                               SFH_APB_DATA_W-1:0] loc_wr_index;
  wire                                                     loc_wr_done;
  wire                                                     exp_wr_valid;
  wire [                              SFH_EXP_TABLE_W-1:0] exp_wr_table;
  wire [                               SFH_EXP_ADDR_W-1:0] exp_wr_addr;
  wire [                                  SFH_ALPHA_W-1:0] exp_wr_data;
  wire                                                     exp_wr_done;
  wire                                                     fv_host_slot_req;
  wire                                                     out_host_slot_req;

  // ingress to arbiter, one group per line
  wire                                                     a_hd_valid;
  wire                                                     a_hd_snapshot;
  wire [                                SFH_SESSION_W-1:0] a_hd_session;
  wire [                                    SFH_SEQ_W-1:0] a_hd_first;
  wire [                                  SFH_COUNT_W-1:0] a_hd_count;
  wire [                            SFH_PAYLOAD_LEN_W-1:0] a_hd_bytes;
  wire [                              SFH_FIFO_ADDR_W-1:0] a_hd_start;
  wire [                            SFH_FRAME_WORDS_W-1:0] a_hd_avail;
  wire                                                     a_hd_done;
  wire                                                     a_hd_good;
  wire                                                     a_hd_pop;
  wire                                                     a_rd_en;
  wire [                              SFH_FIFO_ADDR_W-1:0] a_rd_addr;
  wire [                                   SFH_WORD_W-1:0] a_rd_data;
  wire [                                 SFH_LINE_CNT-1:0] a_line_evt;

  wire                                                     b_hd_valid;
  wire                                                     b_hd_snapshot;
  wire [                                SFH_SESSION_W-1:0] b_hd_session;
  wire [                                    SFH_SEQ_W-1:0] b_hd_first;
  wire [                                  SFH_COUNT_W-1:0] b_hd_count;
  wire [                            SFH_PAYLOAD_LEN_W-1:0] b_hd_bytes;
  wire [                              SFH_FIFO_ADDR_W-1:0] b_hd_start;
  wire [                            SFH_FRAME_WORDS_W-1:0] b_hd_avail;
  wire                                                     b_hd_done;
  wire                                                     b_hd_good;
  wire                                                     b_hd_pop;
  wire                                                     b_rd_en;
  wire [                              SFH_FIFO_ADDR_W-1:0] b_rd_addr;
  wire [                                   SFH_WORD_W-1:0] b_rd_data;
  wire [                                 SFH_LINE_CNT-1:0] b_line_evt;

  wire                                                     r_hd_valid;
  wire                                                     r_hd_snapshot;
  wire [                                SFH_SESSION_W-1:0] r_hd_session;
  wire [                                    SFH_SEQ_W-1:0] r_hd_first;
  wire [                                  SFH_COUNT_W-1:0] r_hd_count;
  wire [                            SFH_PAYLOAD_LEN_W-1:0] r_hd_bytes;
  wire [                              SFH_FIFO_ADDR_W-1:0] r_hd_start;
  wire [                            SFH_FRAME_WORDS_W-1:0] r_hd_avail;
  wire                                                     r_hd_done;
  wire                                                     r_hd_good;
  wire                                                     r_hd_pop;
  wire                                                     r_rd_en;
  wire [                              SFH_FIFO_ADDR_W-1:0] r_rd_addr;
  wire [                                   SFH_WORD_W-1:0] r_rd_data;
  wire [                                 SFH_LINE_CNT-1:0] r_line_evt;

  // arbiter to splitter
  wire                                                     frm_valid;
  wire                                                     frm_ready;
  wire                                                     frm_marker;
  wire                                                     frm_first;
  wire                                                     frm_last;
  wire [                                   SFH_WORD_W-1:0] frm_data;
  wire [                             SFH_WORD_BYTES_W-1:0] frm_bytes;
  wire [                                   SFH_LINE_W-1:0] frm_line;
  wire [                                    SFH_SEQ_W-1:0] frm_first_seq;
  wire [                                  SFH_COUNT_W-1:0] frm_count;
  wire [                                   SFH_KEEP_W-1:0] frm_keep;

  // item streams
  wire                                                     msx_valid;
  wire                                                     msx_ready;
  wire [                                   SFH_ITEM_W-1:0] msx_data;
  wire                                                     sym_valid;
  wire                                                     sym_ready;
  wire [                                   SFH_ITEM_W-1:0] sym_data;

  // speculation controller to fair value
  wire                                                     fvi_valid;
  wire [                                   SFH_FVOP_W-1:0] fvi_op;
  wire [                                    SFH_SYM_W-1:0] fvi_sym;
  wire                                                     fvi_rd_bank;
  wire                                                     fvi_wr_bank;
  wire [                                    SFH_SEQ_W-1:0] fvi_seq;
  wire [                                 SFH_ACTION_W-1:0] fvi_action;
  wire [                                  SFH_PRICE_W-1:0] fvi_price;
  wire [                                    SFH_QTY_W-1:0] fvi_size;
  wire [                                   SFH_TICK_W-1:0] fvi_tick;
  wire                                                     fvi_tick_low;
  wire [                                  SFH_PRICE_W-1:0] fvi_ask_price;
  wire [                                    SFH_QTY_W-1:0] fvi_ask_size;
  wire [                                     SFH_RK_W-1:0] fvi_kind;
  wire [                             SFH_HEDGE_CODE_W-1:0] fvi_hedge;
  wire                                                     out_accept;

  // fair value to output
  wire                                                     rec_valid;
  wire [                                     SFH_RK_W-1:0] rec_kind;
  wire [                                    SFH_SYM_W-1:0] rec_sym;
  wire [                                    SFH_SEQ_W-1:0] rec_seq;
  wire [                                     SFH_FV_W-1:0] rec_value;
  wire [                             SFH_HEDGE_CODE_W-1:0] rec_hedge;

  // status and direct signals
  wire                                                     gap_active;
  wire [                                    SFH_SEQ_W-1:0] arb_expected;
  wire [                                SFH_SESSION_W-1:0] arb_session;
  wire                                                     arb_session_valid;
  wire [                              SFH_OPEN_GAPS_W-1:0] arb_open_gaps;
  wire [                  SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] arb_lost_first;
  wire [                  SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] arb_lost_last;
  wire [                                    SFH_SEQ_W-1:0] spc_commit;
  wire                                                     spc_walks_pending;
  wire [                                    SFH_SEQ_W-1:0] spc_walk_low;
  wire [                                  SFH_TAKEN_W-1:0] spc_taken;
  wire [                                    SFH_SYM_W-1:0] clean_query_sym;
  wire                                                     clean_query_clean;

  // counter events
  wire [                   SFH_NUM_LINES*SFH_LINE_CNT-1:0] arb_line_evt;
  wire [                   SFH_NUM_LINES*SFH_LINE_CNT-1:0] msx_line_evt;
  wire [                   SFH_NUM_LINES*SFH_LINE_CNT-1:0] sym_line_evt;
  wire [                                SFH_BLOCK_CNT-1:0] arb_block_evt;
  wire [                                SFH_BLOCK_CNT-1:0] spc_block_evt;

  sfh_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // ingress
  sfh_ing #(
      .LINE(0)
  ) u_ing_a (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .s_tdata        (s_a_tdata),
      .s_tkeep        (s_a_tkeep),
      .s_tvalid       (s_a_tvalid),
      .s_tready       (),
      .s_tlast        (s_a_tlast),
      .s_tuser        ({1'b0, s_a_tuser}),
      .cfg_enable     (cfg_enable),
      .sweep_done     (sweep_done),
      .cfg_hdr_len    (cfg_hdr_len),
      .cfg_session_off(cfg_session_off),
      .cfg_seq_off    (cfg_seq_off),
      .cfg_count_off  (cfg_count_off),
      .cfg_group_ip   (cfg_group_ip),
      .cfg_group_port (cfg_group_port),
      .cfg_group_valid(cfg_group_valid),
      .hd_valid       (a_hd_valid),
      .hd_snapshot    (a_hd_snapshot),
      .hd_session     (a_hd_session),
      .hd_first       (a_hd_first),
      .hd_count       (a_hd_count),
      .hd_bytes       (a_hd_bytes),
      .hd_start       (a_hd_start),
      .hd_avail       (a_hd_avail),
      .hd_done        (a_hd_done),
      .hd_good        (a_hd_good),
      .hd_pop         (a_hd_pop),
      .rd_en          (a_rd_en),
      .rd_addr        (a_rd_addr),
      .rd_data        (a_rd_data),
      .line_evt       (a_line_evt)
  );

`ifndef SFH_NO_LINEB
  sfh_ing #(
      .LINE(1)
  ) u_ing_b (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .s_tdata        (s_b_tdata),
      .s_tkeep        (s_b_tkeep),
      .s_tvalid       (s_b_tvalid),
      .s_tready       (),
      .s_tlast        (s_b_tlast),
      .s_tuser        ({1'b0, s_b_tuser}),
      .cfg_enable     (cfg_enable),
      .sweep_done     (sweep_done),
      .cfg_hdr_len    (cfg_hdr_len),
      .cfg_session_off(cfg_session_off),
      .cfg_seq_off    (cfg_seq_off),
      .cfg_count_off  (cfg_count_off),
      .cfg_group_ip   (cfg_group_ip),
      .cfg_group_port (cfg_group_port),
      .cfg_group_valid(cfg_group_valid),
      .hd_valid       (b_hd_valid),
      .hd_snapshot    (b_hd_snapshot),
      .hd_session     (b_hd_session),
      .hd_first       (b_hd_first),
      .hd_count       (b_hd_count),
      .hd_bytes       (b_hd_bytes),
      .hd_start       (b_hd_start),
      .hd_avail       (b_hd_avail),
      .hd_done        (b_hd_done),
      .hd_good        (b_hd_good),
      .hd_pop         (b_hd_pop),
      .rd_en          (b_rd_en),
      .rd_addr        (b_rd_addr),
      .rd_data        (b_rd_data),
      .line_evt       (b_line_evt)
  );
`else
  // single-line build: line B never presents a frame
  assign b_hd_valid    = 1'b0;
  assign b_hd_snapshot = 1'b0;
  assign b_hd_session  = {SFH_SESSION_W{1'b0}};
  assign b_hd_first    = {SFH_SEQ_W{1'b0}};
  assign b_hd_count    = {SFH_COUNT_W{1'b0}};
  assign b_hd_bytes    = {SFH_PAYLOAD_LEN_W{1'b0}};
  assign b_hd_start    = {SFH_FIFO_ADDR_W{1'b0}};
  assign b_hd_avail    = {SFH_FRAME_WORDS_W{1'b0}};
  assign b_hd_done     = 1'b0;
  assign b_hd_good     = 1'b0;
  assign b_rd_data     = {SFH_WORD_W{1'b0}};
  assign b_line_evt    = {SFH_LINE_CNT{1'b0}};
`endif

  sfh_ing #(
      .LINE(2)
  ) u_ing_r (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .s_tdata        (s_r_tdata),
      .s_tkeep        (s_r_tkeep),
      .s_tvalid       (s_r_tvalid),
      .s_tready       (s_r_tready),
      .s_tlast        (s_r_tlast),
      .s_tuser        (s_r_tuser),
      .cfg_enable     (cfg_enable),
      .sweep_done     (sweep_done),
      .cfg_hdr_len    (cfg_hdr_len),
      .cfg_session_off(cfg_session_off),
      .cfg_seq_off    (cfg_seq_off),
      .cfg_count_off  (cfg_count_off),
      .cfg_group_ip   (cfg_group_ip),
      .cfg_group_port (cfg_group_port),
      .cfg_group_valid(cfg_group_valid),
      .hd_valid       (r_hd_valid),
      .hd_snapshot    (r_hd_snapshot),
      .hd_session     (r_hd_session),
      .hd_first       (r_hd_first),
      .hd_count       (r_hd_count),
      .hd_bytes       (r_hd_bytes),
      .hd_start       (r_hd_start),
      .hd_avail       (r_hd_avail),
      .hd_done        (r_hd_done),
      .hd_good        (r_hd_good),
      .hd_pop         (r_hd_pop),
      .rd_en          (r_rd_en),
      .rd_addr        (r_rd_addr),
      .rd_data        (r_rd_data),
      .line_evt       (r_line_evt)
  );

  // arbiter
  sfh_arb u_arb (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .a_hd_valid       (a_hd_valid),
      .a_hd_snapshot    (a_hd_snapshot),
      .a_hd_session     (a_hd_session),
      .a_hd_first       (a_hd_first),
      .a_hd_count       (a_hd_count),
      .a_hd_bytes       (a_hd_bytes),
      .a_hd_start       (a_hd_start),
      .a_hd_avail       (a_hd_avail),
      .a_hd_done        (a_hd_done),
      .a_hd_good        (a_hd_good),
      .a_hd_pop         (a_hd_pop),
      .a_rd_en          (a_rd_en),
      .a_rd_addr        (a_rd_addr),
      .a_rd_data        (a_rd_data),
      .b_hd_valid       (b_hd_valid),
      .b_hd_snapshot    (b_hd_snapshot),
      .b_hd_session     (b_hd_session),
      .b_hd_first       (b_hd_first),
      .b_hd_count       (b_hd_count),
      .b_hd_bytes       (b_hd_bytes),
      .b_hd_start       (b_hd_start),
      .b_hd_avail       (b_hd_avail),
      .b_hd_done        (b_hd_done),
      .b_hd_good        (b_hd_good),
      .b_hd_pop         (b_hd_pop),
      .b_rd_en          (b_rd_en),
      .b_rd_addr        (b_rd_addr),
      .b_rd_data        (b_rd_data),
      .r_hd_valid       (r_hd_valid),
      .r_hd_snapshot    (r_hd_snapshot),
      .r_hd_session     (r_hd_session),
      .r_hd_first       (r_hd_first),
      .r_hd_count       (r_hd_count),
      .r_hd_bytes       (r_hd_bytes),
      .r_hd_start       (r_hd_start),
      .r_hd_avail       (r_hd_avail),
      .r_hd_done        (r_hd_done),
      .r_hd_good        (r_hd_good),
      .r_hd_pop         (r_hd_pop),
      .r_rd_en          (r_rd_en),
      .r_rd_addr        (r_rd_addr),
      .r_rd_data        (r_rd_data),
      .frm_valid        (frm_valid),
      .frm_ready        (frm_ready),
      .frm_marker       (frm_marker),
      .frm_first        (frm_first),
      .frm_last         (frm_last),
      .frm_data         (frm_data),
      .frm_bytes        (frm_bytes),
      .frm_line         (frm_line),
      .frm_first_seq    (frm_first_seq),
      .frm_count        (frm_count),
      .frm_keep         (frm_keep),
      .m_gap_tdata      (m_gap_tdata),
      .m_gap_tvalid     (m_gap_tvalid),
      .m_gap_tready     (m_gap_tready),
      .cfg_enable       (cfg_enable),
      .cfg_bwait        (cfg_bwait),
      .cfg_req_timeout  (cfg_req_timeout),
      .cfg_retry_limit  (cfg_retry_limit),
      .sweep_done       (sweep_done),
      .spc_commit       (spc_commit),
      .spc_walks_pending(spc_walks_pending),
      .spc_walk_low     (spc_walk_low),
      .spc_taken        (spc_taken),
      .gap_active       (gap_active),
      .arb_expected     (arb_expected),
      .arb_session      (arb_session),
      .arb_session_valid(arb_session_valid),
      .arb_open_gaps    (arb_open_gaps),
      .arb_lost_first   (arb_lost_first),
      .arb_lost_last    (arb_lost_last),
      .line_evt         (arb_line_evt),
      .block_evt        (arb_block_evt)
  );

  // splitter
  sfh_msx u_msx (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .frm_valid     (frm_valid),
      .frm_ready     (frm_ready),
      .frm_marker    (frm_marker),
      .frm_first     (frm_first),
      .frm_last      (frm_last),
      .frm_data      (frm_data),
      .frm_bytes     (frm_bytes),
      .frm_line      (frm_line),
      .frm_first_seq (frm_first_seq),
      .frm_count     (frm_count),
      .frm_keep      (frm_keep),
      .cfg_type_ctrl (cfg_type_ctrl),
      .cfg_type_cond (cfg_type_cond),
      .cfg_type_field(cfg_type_field),
      .cfg_type_off  (cfg_type_off),
      .cfg_ts_shift  (cfg_ts_shift),
      .out_valid     (msx_valid),
      .out_ready     (msx_ready),
      .out_data      (msx_data),
      .line_evt      (msx_line_evt)
  );

  // locator lookup
  sfh_sym u_sym (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .in_valid    (msx_valid),
      .in_ready    (msx_ready),
      .in_data     (msx_data),
      .out_valid   (sym_valid),
      .out_ready   (sym_ready),
      .out_data    (sym_data),
      .loc_wr_valid(loc_wr_valid),
      .loc_wr_key  (loc_wr_key),
      .loc_wr_data (loc_wr_data),
      .loc_wr_index(loc_wr_index),
      .loc_wr_done (loc_wr_done),
      .sweep_active(sweep_active),
      .sweep_addr  (sweep_addr),
      .line_evt    (sym_line_evt)
  );

  // speculation controller
  sfh_spc u_spc (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .in_valid         (sym_valid),
      .in_ready         (sym_ready),
      .in_data          (sym_data),
      .fvi_valid        (fvi_valid),
      .fvi_op           (fvi_op),
      .fvi_sym          (fvi_sym),
      .fvi_rd_bank      (fvi_rd_bank),
      .fvi_wr_bank      (fvi_wr_bank),
      .fvi_seq          (fvi_seq),
      .fvi_action       (fvi_action),
      .fvi_price        (fvi_price),
      .fvi_size         (fvi_size),
      .fvi_tick         (fvi_tick),
      .fvi_tick_low     (fvi_tick_low),
      .fvi_ask_price    (fvi_ask_price),
      .fvi_ask_size     (fvi_ask_size),
      .fvi_kind         (fvi_kind),
      .fvi_hedge        (fvi_hedge),
      .out_accept       (out_accept),
      .fv_host_slot_req (fv_host_slot_req),
      .out_host_slot_req(out_host_slot_req),
      .cfg_init_stale   (cfg_init_stale),
      .sweep_active     (sweep_active),
      .sweep_addr       (sweep_addr),
      .sweep_done       (sweep_done),
      .spc_commit       (spc_commit),
      .spc_walks_pending(spc_walks_pending),
      .spc_walk_low     (spc_walk_low),
      .spc_taken        (spc_taken),
      .clean_query_sym  (clean_query_sym),
      .clean_query_clean(clean_query_clean),
      .block_evt        (spc_block_evt)
  );

  // fair value
  sfh_fv u_fv (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .fvi_valid    (fvi_valid),
      .fvi_op       (fvi_op),
      .fvi_sym      (fvi_sym),
      .fvi_rd_bank  (fvi_rd_bank),
      .fvi_wr_bank  (fvi_wr_bank),
      .fvi_seq      (fvi_seq),
      .fvi_action   (fvi_action),
      .fvi_price    (fvi_price),
      .fvi_size     (fvi_size),
      .fvi_tick     (fvi_tick),
      .fvi_tick_low (fvi_tick_low),
      .fvi_ask_price(fvi_ask_price),
      .fvi_ask_size (fvi_ask_size),
      .fvi_kind     (fvi_kind),
      .fvi_hedge    (fvi_hedge),
      .rec_valid    (rec_valid),
      .rec_kind     (rec_kind),
      .rec_sym      (rec_sym),
      .rec_seq      (rec_seq),
      .rec_value    (rec_value),
      .rec_hedge    (rec_hedge),
      .exp_wr_valid (exp_wr_valid),
      .exp_wr_table (exp_wr_table),
      .exp_wr_addr  (exp_wr_addr),
      .exp_wr_data  (exp_wr_data),
      .exp_wr_done  (exp_wr_done),
      .host_slot_req(fv_host_slot_req),
      .sweep_active (sweep_active),
      .sweep_addr   (sweep_addr)
  );

  // hedge gate, records and registers
  sfh_out u_out (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .rec_valid        (rec_valid),
      .rec_kind         (rec_kind),
      .rec_sym          (rec_sym),
      .rec_seq          (rec_seq),
      .rec_value        (rec_value),
      .rec_hedge        (rec_hedge),
      .out_accept       (out_accept),
      .m_rec_tdata      (m_rec_tdata),
      .m_rec_tvalid     (m_rec_tvalid),
      .m_rec_tready     (m_rec_tready),
      .m_hdg_tdata      (m_hdg_tdata),
      .m_hdg_tvalid     (m_hdg_tvalid),
      .irq              (irq),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .gap_active       (gap_active),
      .arb_expected     (arb_expected),
      .arb_session      (arb_session),
      .arb_session_valid(arb_session_valid),
      .arb_open_gaps    (arb_open_gaps),
      .arb_lost_first   (arb_lost_first),
      .arb_lost_last    (arb_lost_last),
      .spc_commit       (spc_commit),
      .spc_walks_pending(spc_walks_pending),
      .clean_query_sym  (clean_query_sym),
      .clean_query_clean(clean_query_clean),
      .fvi_valid        (fvi_valid),
      .fvi_kind         (fvi_kind),
      .fvi_sym          (fvi_sym),
      .ing_a_evt        (a_line_evt),
      .ing_b_evt        (b_line_evt),
      .ing_r_evt        (r_line_evt),
      .arb_line_evt     (arb_line_evt),
      .msx_line_evt     (msx_line_evt),
      .sym_line_evt     (sym_line_evt),
      .arb_block_evt    (arb_block_evt),
      .spc_block_evt    (spc_block_evt),
      .cfg_enable       (cfg_enable),
      .cfg_init_stale   (cfg_init_stale),
      .cfg_hdr_len      (cfg_hdr_len),
      .cfg_session_off  (cfg_session_off),
      .cfg_seq_off      (cfg_seq_off),
      .cfg_count_off    (cfg_count_off),
      .cfg_ts_shift     (cfg_ts_shift),
      .cfg_type_off     (cfg_type_off),
      .cfg_bwait        (cfg_bwait),
      .cfg_req_timeout  (cfg_req_timeout),
      .cfg_retry_limit  (cfg_retry_limit),
      .cfg_group_ip     (cfg_group_ip),
      .cfg_group_port   (cfg_group_port),
      .cfg_group_valid  (cfg_group_valid),
      .cfg_type_ctrl    (cfg_type_ctrl),
      .cfg_type_cond    (cfg_type_cond),
      .cfg_type_field   (cfg_type_field),
      .loc_wr_valid     (loc_wr_valid),
      .loc_wr_key       (loc_wr_key),
      .loc_wr_data      (loc_wr_data),
      .loc_wr_index     (loc_wr_index),
      .loc_wr_done      (loc_wr_done),
      .exp_wr_valid     (exp_wr_valid),
      .exp_wr_table     (exp_wr_table),
      .exp_wr_addr      (exp_wr_addr),
      .exp_wr_data      (exp_wr_data),
      .exp_wr_done      (exp_wr_done),
      .host_slot_req    (out_host_slot_req),
      .sweep_active     (sweep_active),
      .sweep_addr       (sweep_addr),
      .sweep_done       (sweep_done)
  );

endmodule
