module sfh_out (
    clk,
    rst_n,
    rec_valid,
    rec_kind,
    rec_sym,
    rec_seq,
    rec_value,
    rec_hedge,
    out_accept,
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
    pslverr,
    gap_active,
    arb_expected,
    arb_session,
    arb_session_valid,
    arb_open_gaps,
    arb_lost_first,
    arb_lost_last,
    spc_commit,
    spc_walks_pending,
    clean_query_sym,
    clean_query_clean,
    fvi_valid,
    fvi_kind,
    fvi_sym,
    ing_a_evt,
    ing_b_evt,
    ing_r_evt,
    arb_line_evt,
    msx_line_evt,
    sym_line_evt,
    arb_block_evt,
    spc_block_evt,
    cfg_enable,
    cfg_init_stale,
    cfg_hdr_len,
    cfg_session_off,
    cfg_seq_off,
    cfg_count_off,
    cfg_ts_shift,
    cfg_type_off,
    cfg_bwait,
    cfg_req_timeout,
    cfg_retry_limit,
    cfg_group_ip,
    cfg_group_port,
    cfg_group_valid,
    cfg_type_ctrl,
    cfg_type_cond,
    cfg_type_field,
    loc_wr_valid,
    loc_wr_key,
    loc_wr_data,
    loc_wr_index,
    loc_wr_done,
    exp_wr_valid,
    exp_wr_table,
    exp_wr_addr,
    exp_wr_data,
    exp_wr_done,
    host_slot_req,
    sweep_active,
    sweep_addr,
    sweep_done
);

  `include "sfh_params.vh"
  `include "sfh_regs.vh"

  localparam integer NUM_LINE_EVT = SFH_NUM_LINES * SFH_LINE_CNT;
  localparam integer FIELD_REGS = SFH_NUM_TYPES * SFH_NUM_FIELDS;

  // record queue and the out_accept threshold
  localparam integer REC_DEPTH = 64;
  localparam integer REC_ADDR_W = 6;
  localparam integer ACCEPT_SLACK = 32;
  localparam integer REC_ACCEPT_INT = REC_DEPTH - ACCEPT_SLACK;
  localparam [REC_ADDR_W+1:0] REC_ACCEPT_LIMIT = REC_ACCEPT_INT[REC_ADDR_W+1:0];
  localparam integer BAND_W = 32;
  localparam integer CNT_INDEX_W = 6;

  input wire clk;
  input wire rst_n;

  input wire rec_valid;
  input wire [SFH_RK_W-1:0] rec_kind;
  input wire [SFH_SYM_W-1:0] rec_sym;
  input wire [SFH_SEQ_W-1:0] rec_seq;
  input wire [SFH_FV_W-1:0] rec_value;
  input wire [SFH_HEDGE_CODE_W-1:0] rec_hedge;
  output reg out_accept;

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

  input wire gap_active;
  input wire [SFH_SEQ_W-1:0] arb_expected;
  input wire [SFH_SESSION_W-1:0] arb_session;
  input wire arb_session_valid;
  input wire [SFH_OPEN_GAPS_W-1:0] arb_open_gaps;
  input wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] arb_lost_first;
  input wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] arb_lost_last;
  input wire [SFH_SEQ_W-1:0] spc_commit;
  input wire spc_walks_pending;
  output wire [SFH_SYM_W-1:0] clean_query_sym;
  input wire clean_query_clean;
  input wire fvi_valid;
  input wire [SFH_RK_W-1:0] fvi_kind;
  input wire [SFH_SYM_W-1:0] fvi_sym;

  input wire [SFH_LINE_CNT-1:0] ing_a_evt;
  input wire [SFH_LINE_CNT-1:0] ing_b_evt;
  input wire [SFH_LINE_CNT-1:0] ing_r_evt;
  input wire [NUM_LINE_EVT-1:0] arb_line_evt;
  input wire [NUM_LINE_EVT-1:0] msx_line_evt;
  input wire [NUM_LINE_EVT-1:0] sym_line_evt;
  input wire [SFH_BLOCK_CNT-1:0] arb_block_evt;
  input wire [SFH_BLOCK_CNT-1:0] spc_block_evt;

  output wire cfg_enable;
  wire cfg_hedge_en;
  output wire cfg_init_stale;
  output wire [SFH_HDR_LEN_W-1:0] cfg_hdr_len;
  output wire [SFH_HDR_OFF_W-1:0] cfg_session_off;
  output wire [SFH_HDR_OFF_W-1:0] cfg_seq_off;
  output wire [SFH_HDR_OFF_W-1:0] cfg_count_off;
  output wire [SFH_TS_SHIFT_W-1:0] cfg_ts_shift;
  output wire [SFH_TYPE_OFF_W-1:0] cfg_type_off;
  output wire [SFH_BWAIT_W-1:0] cfg_bwait;
  output wire [SFH_TIMEOUT_W-1:0] cfg_req_timeout;
  output wire [SFH_RETRY_W-1:0] cfg_retry_limit;
  output wire [SFH_NUM_GROUPS*SFH_GROUP_IP_W-1:0] cfg_group_ip;
  output wire [SFH_NUM_GROUPS*SFH_GROUP_PORT_W-1:0] cfg_group_port;
  output wire [SFH_NUM_GROUPS-1:0] cfg_group_valid;
  output wire [SFH_NUM_TYPES*SFH_TYPE_CTRL_W-1:0] cfg_type_ctrl;
  output wire [SFH_NUM_TYPES*SFH_TYPE_COND_W-1:0] cfg_type_cond;
  output wire [FIELD_REGS*SFH_FIELD_DESC_W-1:0] cfg_type_field;

  output wire loc_wr_valid;
  output wire [SFH_LOC_W-1:0] loc_wr_key;
  output wire [SFH_APB_DATA_W-1:0] loc_wr_data;
  output wire [SFH_APB_DATA_W-1:0] loc_wr_index;
  input wire loc_wr_done;
  output wire exp_wr_valid;
  output wire [SFH_EXP_TABLE_W-1:0] exp_wr_table;
  output wire [SFH_EXP_ADDR_W-1:0] exp_wr_addr;
  output wire [SFH_ALPHA_W-1:0] exp_wr_data;
  input wire exp_wr_done;
  output wire host_slot_req;

  output reg sweep_active;
  output reg [SFH_SYM_W-1:0] sweep_addr;
  output reg sweep_done;

  // protection attributes carry no meaning here
  wire unused_pprot = &{1'b0, pprot};

  // reset sweep
  localparam [SFH_SYM_W-1:0] SWEEP_LAST = {SFH_SYM_W{1'b1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_addr   <= {SFH_SYM_W{1'b0}};
      sweep_done   <= 1'b0;
    end else if (sweep_active) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == SWEEP_LAST) begin
        sweep_active <= 1'b0;
        sweep_done   <= 1'b1;
      end
    end
  end

  // record stage
  reg rec_valid_s1;
  reg [SFH_RK_W-1:0] rec_kind_s1;
  reg [SFH_SYM_W-1:0] rec_sym_s1;
  reg [SFH_SEQ_W-1:0] rec_seq_s1;
  reg [SFH_FV_W-1:0] rec_value_s1;
  reg [SFH_HEDGE_CODE_W-1:0] rec_hedge_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_s1 <= 1'b0;
    end else begin
      rec_valid_s1 <= rec_valid;
    end
  end

  always @(posedge clk) begin
    rec_kind_s1  <= rec_kind;
    rec_sym_s1   <= rec_sym;
    rec_seq_s1   <= rec_seq;
    rec_value_s1 <= rec_value;
    rec_hedge_s1 <= rec_hedge;
  end

  wire [SFH_REC_W-1:0] rec_word = {rec_kind_s1, rec_sym_s1, rec_value_s1, rec_seq_s1};

  // record queue
  wire rec_sent = m_rec_tvalid && m_rec_tready;
  wire [REC_ADDR_W+1:0] rec_count;

  sfh_out_queue #(
      .WIDTH (SFH_REC_W),
      .DEPTH (REC_DEPTH),
      .ADDR_W(REC_ADDR_W)
  ) u_rec_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rec_valid_s1),
      .push_data (rec_word),
      .pop       (rec_sent),
      .head      (m_rec_tdata),
      .head_valid(m_rec_tvalid),
      .count     (rec_count)
  );

  // hedge gate
  wire gate_room;
  wire suppressed_evt;
  wire band_wr_valid;
  wire [SFH_SYM_W-1:0] band_wr_sym;
  wire [BAND_W-1:0] band_wr_data;
  wire band_wr_done;

  sfh_out_gate #(
      .ACCEPT_SLACK(ACCEPT_SLACK)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_valid_s1     (rec_valid_s1),
      .rec_kind_s1      (rec_kind_s1),
      .rec_sym_s1       (rec_sym_s1),
      .rec_seq_s1       (rec_seq_s1),
      .rec_value_s1     (rec_value_s1),
      .rec_hedge_s1     (rec_hedge_s1),
      .gap_active       (gap_active),
      .walks_pending    (spc_walks_pending),
      .cfg_hedge_en     (cfg_hedge_en),
      .sweep_active     (sweep_active),
      .sweep_addr       (sweep_addr),
      .band_wr_valid    (band_wr_valid),
      .band_wr_sym      (band_wr_sym),
      .band_wr_data     (band_wr_data),
      .band_wr_done     (band_wr_done),
      .host_slot_req    (host_slot_req),
      .clean_query_sym  (clean_query_sym),
      .clean_query_clean(clean_query_clean),
      .fvi_valid        (fvi_valid),
      .fvi_kind         (fvi_kind),
      .fvi_sym          (fvi_sym),
      .m_hdg_tdata      (m_hdg_tdata),
      .m_hdg_tvalid     (m_hdg_tvalid),
      .suppressed_evt   (suppressed_evt),
      .gate_room        (gate_room)
  );

  // the s1 word counts because it was issued under the old out_accept
  wire [REC_ADDR_W+1:0] rec_held = rec_count + {{(REC_ADDR_W + 1) {1'b0}}, rec_valid_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_accept <= 1'b0;
    end else begin
      out_accept <= sweep_done && gate_room && (rec_held < REC_ACCEPT_LIMIT);
    end
  end

  // counter and interrupt events
  wire [SFH_RK_W-1:0] sent_kind = m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W];
  wire [NUM_LINE_EVT-1:0] line_evt = {ing_r_evt, ing_b_evt, ing_a_evt} | arb_line_evt |
      msx_line_evt | sym_line_evt;

  reg [SFH_BLOCK_CNT-1:0] own_evt;
  always @(*) begin
    own_evt                     = {SFH_BLOCK_CNT{1'b0}};
    own_evt[SFH_BC_RECORDS]     = rec_sent;
    own_evt[SFH_BC_HEDGES]      = m_hdg_tvalid;
    own_evt[SFH_BC_SUPPRESSED]  = suppressed_evt;
    own_evt[SFH_BC_CORRECTIONS] = rec_sent && (sent_kind == SFH_RK_CORRECTION);
  end

  wire [SFH_BLOCK_CNT-1:0] block_evt = arb_block_evt | spc_block_evt | own_evt;

  reg fifo_overflow_evt;
  integer line;
  always @(*) begin
    fifo_overflow_evt = 1'b0;
    for (line = 0; line < SFH_NUM_LINES; line = line + 1) begin
      fifo_overflow_evt = fifo_overflow_evt || line_evt[line*SFH_LINE_CNT+SFH_LC_FIFO_OVF];
    end
  end

  reg [SFH_IRQ_W-1:0] irq_evt;
  always @(*) begin
    irq_evt                        = {SFH_IRQ_W{1'b0}};
    irq_evt[SFH_IRQ_GAP_OPENED]    = arb_block_evt[SFH_BC_GAPS];
    irq_evt[SFH_IRQ_GAP_LOST]      = arb_block_evt[SFH_BC_LOST];
    irq_evt[SFH_IRQ_SESSION]       = arb_block_evt[SFH_BC_SESSIONS];
    irq_evt[SFH_IRQ_LATE_FILL]     = arb_block_evt[SFH_BC_LATE_FILLS];
    irq_evt[SFH_IRQ_LATE_SNAPSHOT] = spc_block_evt[SFH_BC_LATE_SNAPS];
    irq_evt[SFH_IRQ_FIFO_OVERFLOW] = fifo_overflow_evt;
    irq_evt[SFH_IRQ_RESERVED]      = 1'b0;
  end

  // counters and registers
  wire [CNT_INDEX_W-1:0] cnt_index;
  wire [  SFH_CNT_W-1:0] cnt_value;

  sfh_out_cnt u_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .line_evt (line_evt),
      .block_evt(block_evt),
      .rd_index (cnt_index),
      .rd_value (cnt_value)
  );

  sfh_out_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .sweep_done       (sweep_done),
      .gap_active       (gap_active),
      .arb_open_gaps    (arb_open_gaps),
      .spc_walks_pending(spc_walks_pending),
      .arb_session_valid(arb_session_valid),
      .arb_session      (arb_session),
      .arb_expected     (arb_expected),
      .spc_commit       (spc_commit),
      .arb_lost_first   (arb_lost_first),
      .arb_lost_last    (arb_lost_last),
      .irq_evt          (irq_evt),
      .irq              (irq),
      .cnt_index        (cnt_index),
      .cnt_value        (cnt_value),
      .cfg_enable       (cfg_enable),
      .cfg_hedge_en     (cfg_hedge_en),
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
      .band_wr_valid    (band_wr_valid),
      .band_wr_sym      (band_wr_sym),
      .band_wr_data     (band_wr_data),
      .band_wr_done     (band_wr_done)
  );

endmodule
