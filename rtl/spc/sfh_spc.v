module sfh_spc (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    fvi_valid,
    fvi_op,
    fvi_sym,
    fvi_rd_bank,
    fvi_wr_bank,
    fvi_seq,
    fvi_action,
    fvi_price,
    fvi_size,
    fvi_tick,
    fvi_tick_low,
    fvi_ask_price,
    fvi_ask_size,
    fvi_kind,
    fvi_hedge,
    out_accept,
    fv_host_slot_req,
    out_host_slot_req,
    cfg_init_stale,
    sweep_active,
    sweep_addr,
    sweep_done,
    spc_commit,
    spc_walks_pending,
    spc_walk_low,
    clean_query_sym,
    clean_query_clean,
    block_evt
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [SFH_ITEM_W-1:0] in_data;
  output reg fvi_valid;
  output reg [2:0] fvi_op;
  output reg [SFH_SYM_W-1:0] fvi_sym;
  output reg fvi_rd_bank;
  output reg fvi_wr_bank;
  output reg [SFH_SEQ_W-1:0] fvi_seq;
  output reg [SFH_ACTION_W-1:0] fvi_action;
  output reg [SFH_PRICE_W-1:0] fvi_price;
  output reg [SFH_QTY_W-1:0] fvi_size;
  output reg [SFH_TICK_W-1:0] fvi_tick;
  output reg fvi_tick_low;
  output reg [SFH_PRICE_W-1:0] fvi_ask_price;
  output reg [SFH_QTY_W-1:0] fvi_ask_size;
  output reg [SFH_RK_W-1:0] fvi_kind;
  output reg [1:0] fvi_hedge;
  input wire out_accept;
  input wire fv_host_slot_req;
  input wire out_host_slot_req;
  input wire cfg_init_stale;
  input wire sweep_active;
  input wire [SFH_SYM_W-1:0] sweep_addr;
  input wire sweep_done;
  output wire [SFH_SEQ_W-1:0] spc_commit;
  output wire spc_walks_pending;
  output wire [SFH_SEQ_W-1:0] spc_walk_low;
  input wire [SFH_SYM_W-1:0] clean_query_sym;
  output wire clean_query_clean;
  output reg [SFH_BLOCK_CNT-1:0] block_evt;

  // fair-value ops and hedge classes
  localparam [2:0] OP_APPLY = 3'd0;
  localparam [2:0] OP_READ = 3'd1;
  localparam [2:0] OP_SNAP = 3'd2;
  localparam [2:0] OP_MARK = 3'd3;
  localparam [1:0] HDG_NONE = 2'd0;
  localparam [1:0] HDG_NOW = 2'd1;
  localparam [1:0] HDG_HOLD = 2'd2;
  localparam [1:0] HDG_SUPPRESS = 2'd3;

  // walk contexts and candidate sources, shared with sfh_spc_replay
  localparam integer SRC_W = 2;
  localparam [1:0] SRC_SCAN = 2'd0;
  localparam integer CTX_OP_W = 2;
  localparam [1:0] CTX_KEEP = 2'd0;
`ifndef SFH_NO_SPEC
  localparam [1:0] SRC_ROW = 2'd1;
  localparam [1:0] SRC_START = 2'd2;
  localparam [1:0] SRC_FIN = 2'd3;
  localparam [1:0] CTX_FREE = 2'd1;
  localparam [1:0] CTX_ROW = 2'd2;
  localparam [1:0] CTX_HEAD = 2'd3;
  localparam integer PTR_W = 2 * SFH_SLOT_W;
`endif

  localparam integer HOST_W = 4;
  localparam [SFH_SEQ_W-1:0] ONE = 1;
  localparam [SFH_SEQ_W:0] HELD_BACK = {{(SFH_SEQ_W + 1 - 32) {1'b0}}, SFH_REPLAY_DEPTH - 1};

  integer g;

  // sweep end and the initial stale states
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= sweep_done && !sweep_active;
    end
  end

  wire init_stale = sweep_done && !sweep_active && !run_q && cfg_init_stale;

  // input register
  reg s1_valid;
  reg [SFH_ITEM_W-1:0] s1_q;
  reg [SFH_SEQ_W-1:0] s1_end_q;
  reg [SFH_SEQ_W-1:0] s1_next_q;
  reg [SFH_SEQ_W-1:0] s1_back_q;

  wire frame_busy;
  wire l_take;
  wire load = in_valid && in_ready;
  assign in_ready = run_q && !frame_busy && (!s1_valid || l_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (load) begin
      s1_valid <= 1'b1;
    end else if (l_take) begin
      s1_valid <= 1'b0;
    end
  end

  // end of a marker interval and the sequence after a message, one add each
  wire [  SFH_SEQ_W-1:0] in_mk_seq = in_data[SFH_ITEM_MARKER_LSB+SFH_MK_SEQ_LSB+:SFH_SEQ_W];
  wire [SFH_COUNT_W-1:0] in_mk_count = in_data[SFH_ITEM_MARKER_LSB+SFH_MK_COUNT_LSB+:SFH_COUNT_W];
  wire [  SFH_SEQ_W-1:0] in_seq = in_data[SFH_ITEM_SEQ_LSB+:SFH_SEQ_W];
  wire [    SFH_SEQ_W:0] in_back = {1'b0, in_seq} - HELD_BACK;

  always @(posedge clk) begin
    if (load) begin
      s1_q <= in_data;
      s1_end_q <= in_mk_seq + {{(SFH_SEQ_W - SFH_COUNT_W) {1'b0}}, in_mk_count};
      s1_next_q <= in_seq + ONE;
      s1_back_q <= in_back[SFH_SEQ_W] ? {SFH_SEQ_W{1'b0}} : in_back[SFH_SEQ_W-1:0];
    end
  end

  // item fields
  wire s1_marker = s1_q[SFH_ITEM_KIND_BIT];
  wire [SFH_CLASS_W-1:0] s1_class = s1_q[SFH_ITEM_CLASS_LSB+:SFH_CLASS_W];
  wire [SFH_ACTION_W-1:0] s1_action = s1_q[SFH_ITEM_ACTION_LSB+:SFH_ACTION_W];
  wire [SFH_ITEM_FLAGS_W-1:0] s1_flags = s1_q[SFH_ITEM_FLAGS_LSB+:SFH_ITEM_FLAGS_W];
  wire [SFH_SYM_W-1:0] s1_sym = s1_q[SFH_ITEM_SYM_LSB+:SFH_SYM_W];
  wire [SFH_SEQ_W-1:0] s1_seq = s1_q[SFH_ITEM_SEQ_LSB+:SFH_SEQ_W];
  wire [SFH_PRICE_W-1:0] s1_price = s1_q[SFH_ITEM_PRICE_LSB+:SFH_PRICE_W];
  wire [SFH_QTY_W-1:0] s1_size = s1_q[SFH_ITEM_SIZE_LSB+:SFH_QTY_W];
  wire [SFH_TICK_W-1:0] s1_tick = {
    s1_q[SFH_ITEM_TICK_HIGH_LSB+:SFH_TICK_W-SFH_ROW_TICK_W], s1_q[SFH_ITEM_TICK_LSB+:SFH_ROW_TICK_W]
  };
  wire [SFH_MARKER_W-1:0] s1_mk = s1_q[SFH_ITEM_MARKER_LSB+:SFH_MARKER_W];
  wire [SFH_MK_KIND_W-1:0] mk_kind = s1_mk[SFH_MK_KIND_LSB+:SFH_MK_KIND_W];
  wire mk_good = s1_mk[SFH_MK_GOOD_BIT];
  wire mk_cut = s1_mk[SFH_MK_CUT_BIT];
  wire [SFH_GAP_ID_W-1:0] mk_gap = s1_mk[SFH_MK_GAP_ID_LSB+:SFH_GAP_ID_W];
  wire [SFH_GAP_STATE_W-1:0] mk_gap_state = s1_mk[SFH_MK_GAP_STATE_LSB+:SFH_GAP_STATE_W];
  wire [SFH_COUNT_W-1:0] mk_count = s1_mk[SFH_MK_COUNT_LSB+:SFH_COUNT_W];
  wire [SFH_FV_W-1:0] mk_low = s1_mk[SFH_MK_COUNT_LSB+:SFH_FV_W];
  wire [SFH_SEQ_W-1:0] mk_seq = s1_mk[SFH_MK_SEQ_LSB+:SFH_SEQ_W];
  wire s1_noop = (s1_action == SFH_ACT_NOOP) || (s1_action == SFH_ACT_SNAPSHOT) ||
      s1_flags[SFH_IFLAG_UNKNOWN_TYPE] || s1_flags[SFH_IFLAG_UNKNOWN_LOC];
  wire [SFH_SLOT_W-1:0] s1_slot = s1_seq[SFH_SLOT_W-1:0];
  wire s1_snap_rec = (s1_action == SFH_ACT_SNAPSHOT) && !s1_flags[SFH_IFLAG_UNKNOWN_TYPE] &&
      !s1_flags[SFH_IFLAG_UNKNOWN_LOC];

  // sequence mirror
  reg [SFH_SEQ_W-1:0] expected_q;
  reg [SFH_NUM_GAPS-1:0] gap_open_q;
  reg [SFH_SEQ_W-1:0] gap_first_q[0:SFH_NUM_GAPS-1];
  reg [SFH_SEQ_W-1:0] oldest_q;
  reg mirror_new_q;
  reg [SFH_SEQ_W-1:0] commit_q;
  reg [SFH_SEQ_W-1:0] scan_q;
  reg [SFH_SEQ_W-1:0] restore_low_q;
  reg session_based_q;
  reg scanning_q;
  reg [SFH_SEQ_W-1:0] cut_first_q;
  reg cut_first_seen_q;
`ifndef SFH_NO_SPEC
  reg [SFH_SEQ_W-1:0] scan_to_q;
  reg cut_active_q;
  reg [SFH_SLOT_W-1:0] bad_first_q;
  reg [SFH_COUNT_W-1:0] bad_count_q;
`endif
  wire any_gap = |gap_open_q;

  reg [SFH_SEQ_W-1:0] oldest_c;

  always @(*) begin
    oldest_c = {SFH_SEQ_W{1'b1}};
    for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
      if (gap_open_q[g] && gap_first_q[g] < oldest_c) begin
        oldest_c = gap_first_q[g];
      end
    end
  end

  // state bits
  wire [SFH_SST_W-1:0] l_st;
  wire l_ver;
  wire l_prov;
  wire l_cv;
  wire [SFH_SST_W-1:0] r_st;
  wire r_ver;
  wire r_cv;
  wire [SFH_NUM_SYMBOLS-1:0] lag_vec;
  wire spec_any;
  wire prov_any;
  wire lag_any;
  wire b_valid;
  wire b_undo;
  wire [SFH_SYM_W-1:0] b_sym;
  wire [SFH_SLOT_W-1:0] b_tail;
  wire b_cv;
  wire [SFH_SYM_W-1:0] b_next_sym;
  wire [SFH_SYM_W-1:0] l_sym = frame_busy ? b_sym : s1_sym;

  reg st_we;
  reg [SFH_SYM_W-1:0] st_sym;
  reg [SFH_SST_W-1:0] st_new;
  reg st_ver;
  reg st_prov;
  reg st_cv;
  reg wk_clr;
  reg verdict_good;
  reg prov_clear;
  reg flip_spec;
  reg make_stale;
  reg scan_end;
  reg restore;
  reg flush;
  wire wk_set;
  wire [SFH_SYM_W-1:0] wk_set_sym;
  wire [SFH_SYM_W-1:0] rp_sym;

  sfh_spc_state u_state (
      .clk         (clk),
      .rst_n       (rst_n),
      .l_sym       (l_sym),
      .l_st        (l_st),
      .l_ver       (l_ver),
      .l_prov      (l_prov),
      .l_cv        (l_cv),
      .r_sym       (rp_sym),
      .r_st        (r_st),
      .r_ver       (r_ver),
      .r_cv        (r_cv),
      .query_sym   (clean_query_sym),
      .query_clean (clean_query_clean),
      .wr_en       (st_we),
      .wr_sym      (st_sym),
      .wr_st       (st_new),
      .wr_ver      (st_ver),
      .wr_prov     (st_prov),
      .wr_cv       (st_cv),
      .wk_set      (wk_set),
      .wk_set_sym  (wk_set_sym),
      .wk_clr      (wk_clr),
      .wk_clr_sym  (rp_sym),
      .wk_clear    (flush),
      .verdict_good(verdict_good),
      .prov_clear  (prov_clear),
      .flip_spec   (flip_spec),
      .make_stale  (make_stale || init_stale),
      .scan_end    (scan_end),
      .lag_vec     (lag_vec),
      .spec_any    (spec_any),
      .prov_any    (prov_any),
      .lag_any     (lag_any)
  );

  wire pick_valid;
  wire [SFH_SYM_W-1:0] pick_sym;
  reg ptr_we;
  reg [SFH_SYM_W-1:0] ptr_sym;
  reg [SFH_SLOT_W-1:0] ptr_tail;
  wire [SFH_SYM_W-1:0] r_next_sym;
  wire [SFH_SLOT_W-1:0] l_tail;
  wire [SFH_SLOT_W-1:0] r_head;
  wire [SFH_SLOT_W-1:0] r_tail;

`ifndef SFH_NO_SPEC
  sfh_spc_pick u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .vec       (lag_vec),
      .pick_valid(pick_valid),
      .pick_sym  (pick_sym)
  );

  // chain pointers, one copy read for the input item and one for the replay candidate
  reg [SFH_SLOT_W-1:0] ptr_head;
  wire [PTR_W-1:0] ptr_l_rdata;
  wire [PTR_W-1:0] ptr_r_rdata;
  wire [SFH_SYM_W-1:0] ptr_l_raddr = frame_busy ? b_next_sym : (load ?
      in_data[SFH_ITEM_SYM_LSB+:SFH_SYM_W] : s1_sym);
  wire ptr_wen = ptr_we || sweep_active;
  wire [SFH_SYM_W-1:0] ptr_waddr = sweep_active ? sweep_addr : ptr_sym;
  wire [PTR_W-1:0] ptr_wdata = sweep_active ? {PTR_W{1'b0}} : {ptr_head, ptr_tail};

  sfh_ram_1r1w #(
      .DEPTH (SFH_NUM_SYMBOLS),
      .WIDTH (PTR_W),
      .ADDR_W(SFH_SYM_W)
  ) u_ptr_l (
      .clk  (clk),
      .re   (1'b1),
      .raddr(ptr_l_raddr),
      .rdata(ptr_l_rdata),
      .we   (ptr_wen),
      .waddr(ptr_waddr),
      .wdata(ptr_wdata)
  );

  sfh_ram_1r1w #(
      .DEPTH (SFH_NUM_SYMBOLS),
      .WIDTH (PTR_W),
      .ADDR_W(SFH_SYM_W)
  ) u_ptr_r (
      .clk  (clk),
      .re   (1'b1),
      .raddr(r_next_sym),
      .rdata(ptr_r_rdata),
      .we   (ptr_wen),
      .waddr(ptr_waddr),
      .wdata(ptr_wdata)
  );

  reg ptr_fwd_q;
  reg [SFH_SYM_W-1:0] ptr_fwd_sym_q;
  reg [PTR_W-1:0] ptr_fwd_q_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_fwd_q <= 1'b0;
      ptr_fwd_sym_q <= {SFH_SYM_W{1'b0}};
      ptr_fwd_q_data <= {PTR_W{1'b0}};
    end else begin
      ptr_fwd_q <= ptr_wen;
      ptr_fwd_sym_q <= ptr_waddr;
      ptr_fwd_q_data <= ptr_wdata;
    end
  end

  wire [PTR_W-1:0] ptr_l = (ptr_fwd_q && ptr_fwd_sym_q == l_sym) ? ptr_fwd_q_data : ptr_l_rdata;
  wire [PTR_W-1:0] ptr_r = (ptr_fwd_q && ptr_fwd_sym_q == rp_sym) ? ptr_fwd_q_data : ptr_r_rdata;
  wire [SFH_SLOT_W-1:0] l_head = ptr_l[SFH_SLOT_W+:SFH_SLOT_W];
  assign l_tail = ptr_l[0+:SFH_SLOT_W];
  assign r_head = ptr_r[SFH_SLOT_W+:SFH_SLOT_W];
  assign r_tail = ptr_r[0+:SFH_SLOT_W];
`else
  // no chains and no walks
  assign pick_valid = 1'b0;
  assign pick_sym = {SFH_SYM_W{1'b0}};
  assign l_tail = {SFH_SLOT_W{1'b0}};
  assign r_head = {SFH_SLOT_W{1'b0}};
  assign r_tail = {SFH_SLOT_W{1'b0}};
`endif

  // replay engine
  reg row_we;
  reg link_we;
  reg [SFH_SLOT_W-1:0] link_slot;
  reg [SFH_SLOT_W-1:0] link_next;
  reg r_pop;
  reg [CTX_OP_W-1:0] ctx_op;
  reg rollback;
  wire rp_valid;
  wire [SRC_W-1:0] rp_src;
  wire [SFH_SLOT_W-1:0] rp_slot;
  wire [SFH_SEQ_W-1:0] rp_seq;
  wire [SFH_ROW_W-1:0] rp_row;
  wire unused_row = |rp_row[SFH_ROW_W-1:SFH_ROW_ACTION_LSB+SFH_ACTION_W];
  wire rp_built;
  wire [SFH_SEQ_W-1:0] rp_last_seq;
  wire [SFH_SLOT_W-1:0] rp_link;
  wire ctx_busy;
  wire scan_busy;
  wire [SFH_SEQ_W-1:0] ctx_low;
  wire walk_frame_end = l_take && s1_marker && mk_kind == SFH_MK_FRAME_END;
  wire walk_hold;

  wire scan_on = (scanning_q || any_gap) && !mirror_new_q;
`ifndef SFH_NO_SPEC
  wire [SFH_SEQ_W-1:0] scan_stop = scan_to_q;
`else
  wire [SFH_SEQ_W-1:0] scan_stop = expected_q;
`endif
  wire [SFH_SEQ_W-1:0] scan_limit = any_gap ? oldest_q : scan_stop;
  wire [SFH_ROW_W-1:0] row_data = {
    s1_seq[SFH_SLOT_W+:SFH_TAG_W],
    s1_class == SFH_CLASS_FILL,
    s1_sym,
    s1_noop ? SFH_ACT_NOOP : s1_action,
    s1_price,
    s1_size,
    s1_tick[SFH_ROW_TICK_W-1:0]
  };

  sfh_spc_replay u_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .row_we     (row_we),
      .row_slot   (s1_slot),
      .row_data   (row_data),
      .link_we    (link_we),
      .link_slot  (link_slot),
      .link_next  (link_next),
      .tail_we    (ptr_we),
      .tail_sym   (ptr_sym),
      .tail_slot  (ptr_tail),
      .scan_on    (scan_on),
      .scan_limit (scan_limit),
      .commit     (scan_q),
      .expected   (expected_q),
      .pick_valid (pick_valid),
      .pick_sym   (pick_sym),
      .wk_set     (wk_set),
      .wk_set_sym (wk_set_sym),
      .d_pop      (r_pop),
      .d_op       (ctx_op),
      .d_head     (r_head),
      .d_tail     (r_tail),
      .flush      (flush),
      .kill       (make_stale || init_stale),
      .rollback   (rollback),
      .hold       (frame_busy),
      .rp_valid   (rp_valid),
      .rp_src     (rp_src),
      .rp_slot    (rp_slot),
      .rp_seq     (rp_seq),
      .rp_sym     (rp_sym),
      .rp_row     (rp_row),
      .rp_built   (rp_built),
      .rp_last_seq(rp_last_seq),
      .rp_link    (rp_link),
      .next_sym   (r_next_sym),
      .ctx_busy   (ctx_busy),
      .scan_busy  (scan_busy),
      .ctx_low    (ctx_low),
      .frame_end  (walk_frame_end),
      .live_take  (l_take),
      .live_marker(s1_marker),
      .live_sym   (s1_sym),
      .walk_hold  (walk_hold)
  );

  // touched list and undo log of the cut-through frame
  reg touch_push;
  reg undo_push;
  reg frame_clear;
  reg burst_start;
  reg b_pop;

  sfh_spc_frame u_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .touch_push(touch_push),
      .touch_sym (s1_sym),
      .undo_push (undo_push),
      .undo_sym  (s1_sym),
      .undo_tail (l_tail),
      .undo_cv   (l_cv),
      .clear     (frame_clear),
      .start     (burst_start),
      .b_pop     (b_pop),
      .busy      (frame_busy),
      .b_valid   (b_valid),
      .b_undo    (b_undo),
      .b_sym     (b_sym),
      .b_tail    (b_tail),
      .b_cv      (b_cv),
      .next_sym  (b_next_sym)
  );

  // host table writes each get one empty slot
  reg [HOST_W-1:0] host_cnt_q;
  wire host_gap = host_cnt_q != {HOST_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cnt_q <= {HOST_W{1'b0}};
    end else begin
      host_cnt_q <= host_cnt_q + {{(HOST_W - 1) {1'b0}}, fv_host_slot_req} +
          {{(HOST_W - 1) {1'b0}}, out_host_slot_req} - {{(HOST_W - 1) {1'b0}}, host_gap};
    end
  end

`ifndef SFH_NO_SPEC
  // the pointer read of the cycle after a burst was made for the burst
  reg burst_tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_tail_q <= 1'b0;
    end else begin
      burst_tail_q <= frame_busy;
    end
  end
`endif

  // decision stage
  wire d_go = run_q && out_accept && !host_gap;
`ifndef SFH_NO_SPEC
  wire l_hold = (!s1_marker && s1_class == SFH_CLASS_FILL && l_st == SFH_SST_LAGGING) || walk_hold;
  assign l_take = s1_valid && d_go && !frame_busy && !burst_tail_q && !l_hold;
`else
  wire scan_hold;
  assign l_take = s1_valid && d_go && !frame_busy && !scan_hold;
`endif
  wire r_take = rp_valid && d_go && !frame_busy && !l_take;
  wire b_take = b_valid && d_go;
  wire scan_behind = scan_q != commit_q;
  wire scan_left = scan_behind || scan_q < scan_stop;
  wire frame_between;
  wire end_take = d_go && !frame_busy && !l_take && !r_take && scanning_q && !any_gap &&
      !mirror_new_q && !scan_left && frame_between && !scan_busy;

  wire l_clean = l_st == SFH_SST_CLEAN;
  wire l_spec = l_st == SFH_SST_SPEC;
  wire l_stale = l_st == SFH_SST_STALE;
  wire r_replayable = r_st == SFH_SST_SPEC || r_st == SFH_SST_POISONED || r_st == SFH_SST_RESTORING;
`ifndef SFH_NO_SPEC
  wire r_lagging = r_st == SFH_SST_LAGGING;
`endif
  wire r_restoring = r_st == SFH_SST_RESTORING;
  wire at_commit = s1_seq == commit_q;
  wire rp_at_scan = rp_seq == scan_q;
  wire snap_late = s1_next_q < restore_low_q;
  wire scan_back = s1_next_q < scan_q;
`ifndef SFH_NO_SPEC
  wire rp_beyond_gap = any_gap && rp_seq >= oldest_q;
`endif
  wire rp_noop = rp_row[SFH_ROW_ACTION_LSB+:SFH_ACTION_W] == SFH_ACT_NOOP;
`ifndef SFH_NO_SPEC
  wire [SFH_SLOT_W-1:0] head_off = l_head - bad_first_q;
  wire head_in_bad = {3'd0, head_off} < bad_count_q;
`endif
  wire other_gap_open = |(gap_open_q & ~(4'b0001 << mk_gap));
  wire lost_at_commit = mk_seq <= commit_q;

  // a saturated count understates a long interval, which lies below expected
  wire [SFH_SEQ_W-1:0] lost_end = (&mk_count && expected_q > s1_end_q) ? expected_q : s1_end_q;
  wire cut_first = l_take && !s1_marker && s1_class == SFH_CLASS_PROV && s1_flags[SFH_IFLAG_FIRST];

  // the mirror of expected is zero until the first frame ends, so the verdict takes the frame's
  // first message. A bad frame that failed before its first message was read sends none, and then
  // the mirror is used, which an earlier frame has set.
  wire [SFH_SEQ_W-1:0] verdict_seq = cut_first_seen_q ? cut_first_q : expected_q;

  reg issue;
  reg [2:0] op;
  reg [SFH_SYM_W-1:0] i_sym;
  reg i_rd;
  reg i_wr;
  reg [SFH_SEQ_W-1:0] i_seq;
  reg [SFH_ACTION_W-1:0] i_action;
  reg [SFH_PRICE_W-1:0] i_price;
  reg [SFH_QTY_W-1:0] i_size;
  reg [SFH_TICK_W-1:0] i_tick;
  reg i_tick_low;
  reg [SFH_PRICE_W-1:0] i_ask_price;
  reg [SFH_QTY_W-1:0] i_ask_size;
  reg [SFH_RK_W-1:0] i_kind;
  reg [1:0] i_hedge;
  reg do_append;
  reg commit_inc;
  reg scan_inc;
  reg commit_lost;
  reg commit_end;
  reg frame_end;
  reg gap_set;
  reg last_closed;
  reg session;
  reg lost_mark;
`ifndef SFH_NO_SPEC
  reg scan_to_fill;
  reg cut_set;
`endif
  reg evt_replayed;
  reg evt_walk;
  reg evt_late_snap;

  always @(*) begin
    issue = 1'b0;
    op = OP_APPLY;
    i_sym = s1_sym;
    i_rd = l_ver;
    i_wr = l_ver;
    i_seq = s1_seq;
    i_action = s1_action;
    i_price = s1_price;
    i_size = s1_size;
    i_tick = s1_tick;
    i_tick_low = 1'b0;
    i_ask_price = s1_q[SFH_ITEM_ASK_PRICE_LSB+:SFH_PRICE_W];
    i_ask_size = s1_q[SFH_ITEM_ASK_SIZE_LSB+:SFH_QTY_W];
    i_kind = SFH_RK_MSG_COMMITTED;
    i_hedge = HDG_NONE;
    st_we = 1'b0;
    st_sym = s1_sym;
    st_new = l_st;
    st_ver = l_ver;
    st_prov = l_prov;
    st_cv = l_cv;
    wk_clr = 1'b0;
    verdict_good = 1'b0;
    prov_clear = 1'b0;
    flip_spec = 1'b0;
    make_stale = 1'b0;
    scan_end = 1'b0;
    restore = 1'b0;
    ptr_we = 1'b0;
    ptr_sym = s1_sym;
`ifndef SFH_NO_SPEC
    ptr_head = l_head;
`endif
    ptr_tail = l_tail;
    row_we = 1'b0;
    link_we = 1'b0;
    link_slot = l_tail;
    link_next = s1_slot;
    r_pop = 1'b0;
    ctx_op = CTX_KEEP;
    flush = 1'b0;
    rollback = 1'b0;
    touch_push = 1'b0;
    undo_push = 1'b0;
    frame_clear = 1'b0;
    burst_start = 1'b0;
    b_pop = 1'b0;
    do_append = 1'b0;
    commit_inc = 1'b0;
    scan_inc = 1'b0;
    commit_lost = 1'b0;
    commit_end = 1'b0;
`ifndef SFH_NO_SPEC
    scan_to_fill = 1'b0;
    cut_set = 1'b0;
`endif
    frame_end = 1'b0;
    gap_set = 1'b0;
    last_closed = 1'b0;
    session = 1'b0;
    lost_mark = 1'b0;
    evt_replayed = 1'b0;
    evt_walk = 1'b0;
    evt_late_snap = 1'b0;

    if (frame_busy) begin
      // corrections, then the undo log
      if (b_take) begin
        b_pop   = 1'b1;
        st_sym  = b_sym;
        ptr_sym = b_sym;
        if (!b_undo) begin
          issue = 1'b1;
          op = OP_READ;
          i_sym = b_sym;
          i_rd = l_ver;
          i_wr = l_ver;
          i_seq = {SFH_SEQ_W{1'b0}};
          i_kind = SFH_RK_CORRECTION;
        end
`ifndef SFH_NO_SPEC
        if (b_undo) begin
          // a chain the scan emptied up to the rejected rows stays empty
          st_we = 1'b1;
          st_cv = l_cv && b_cv && !head_in_bad;
          ptr_we = 1'b1;
          ptr_tail = b_tail;
        end
`endif
      end
    end else if (l_take && s1_marker) begin
      case (mk_kind)
        SFH_MK_FRAME_END: begin
          frame_end   = 1'b1;
          frame_clear = !(mk_cut && !mk_good);
          if (mk_cut) begin
            issue = 1'b1;
            op = OP_MARK;
            i_sym = {SFH_SYM_W{1'b0}};
            i_seq = verdict_seq;
            i_price = {{(SFH_PRICE_W - SFH_COUNT_W) {1'b0}}, mk_count};
            i_size = {{(SFH_QTY_W - SFH_COUNT_W) {1'b0}}, mk_good, {(SFH_COUNT_W - 1) {1'b0}}};
            i_kind = SFH_RK_VERDICT;
            if (mk_good) begin
              verdict_good = 1'b1;
            end else begin
              prov_clear = 1'b1;
              burst_start = 1'b1;
              rollback = 1'b1;
            end
          end
        end
        SFH_MK_GAP_SET: begin
          gap_set = 1'b1;
          if (mk_gap_state == SFH_GAP_FREE && !other_gap_open && gap_open_q[mk_gap]) begin
            last_closed = 1'b1;
            flip_spec = 1'b1;
            issue = 1'b1;
            op = OP_MARK;
            i_sym = {SFH_SYM_W{1'b0}};
            i_seq = expected_q;
            i_price = {SFH_PRICE_W{1'b0}};
            i_size = {SFH_QTY_W{1'b0}};
            i_kind = SFH_RK_COMMIT;
          end
          if (mk_gap_state == SFH_GAP_LOST) begin
            lost_mark = 1'b1;
            make_stale = 1'b1;
            flush = 1'b1;
            commit_lost = lost_at_commit;
            issue = 1'b1;
            op = OP_MARK;
            i_sym = {SFH_SYM_W{1'b0}};
            i_seq = mk_seq;
            i_price = {{(SFH_PRICE_W - SFH_COUNT_W) {1'b0}}, mk_count};
            i_size = {SFH_QTY_W{1'b0}};
            i_kind = SFH_RK_LOST;
          end
        end
        SFH_MK_SESSION: begin
          session = 1'b1;
          make_stale = 1'b1;
          flush = 1'b1;
          issue = 1'b1;
          op = OP_MARK;
          i_sym = {SFH_SYM_W{1'b0}};
          i_seq = mk_seq;
          i_price = mk_low[SFH_PRICE_W-1:0];
          i_size = {{(SFH_QTY_W + SFH_PRICE_W - SFH_FV_W) {1'b0}}, mk_low[SFH_FV_W-1:SFH_PRICE_W]};
          i_kind = SFH_RK_SESSION;
        end
        default: ;
      endcase
    end else if (l_take) begin
      row_we = s1_class != SFH_CLASS_SNAP;
      if (s1_class == SFH_CLASS_SNAP) begin
        if (s1_snap_rec && (!l_stale || snap_late)) begin
          evt_late_snap = 1'b1;
        end else if (s1_snap_rec) begin
          // a restore below the scan pointer rereads from N+1, and the flush also restarts walks
          restore = 1'b1;
          flush = scan_back;
          issue = 1'b1;
          op = OP_SNAP;
          i_kind = SFH_RK_RESTORE;
          st_we = 1'b1;
          st_new = SFH_SST_RESTORING;
          st_prov = 1'b0;
        end
      end else if (s1_noop) begin
        commit_inc = s1_class == SFH_CLASS_FILL && at_commit;
`ifndef SFH_NO_SPEC
        scan_to_fill = s1_class == SFH_CLASS_FILL && !at_commit;
`endif
      end else begin
        case (s1_class)
          SFH_CLASS_PROV: begin
`ifndef SFH_NO_SPEC
            cut_set = 1'b1;
`endif
            if (l_clean) begin
              issue = 1'b1;
              i_rd = l_prov ? !l_ver : l_ver;
              i_wr = !l_ver;
              i_kind = SFH_RK_MSG_PROVISIONAL;
              i_hedge = HDG_HOLD;
              st_we = 1'b1;
              st_prov = 1'b1;
              touch_push = !l_prov;
            end
`ifndef SFH_NO_SPEC
            if (!l_clean && !l_stale) begin
              do_append = 1'b1;
              undo_push = 1'b1;
            end
`endif
          end
          SFH_CLASS_LIVE: begin
            if (l_clean) begin
              issue   = 1'b1;
              i_hedge = HDG_NOW;
            end
`ifndef SFH_NO_SPEC
            if (!l_clean && !l_stale) begin
              do_append = 1'b1;
            end
`endif
          end
          SFH_CLASS_POST: begin
`ifndef SFH_NO_SPEC
            if (l_clean || l_spec) begin
              issue = 1'b1;
              i_rd = l_spec ? !l_ver : l_ver;
              i_wr = !l_ver;
              i_kind = SFH_RK_MSG_SPECULATIVE;
              i_hedge = HDG_SUPPRESS;
              st_new = SFH_SST_SPEC;
            end
            do_append = !l_stale;
`else
            // logged only, and the scan applies it after the fill
            st_we  = l_clean;
            st_new = SFH_SST_POISONED;
`endif
          end
          default: begin
            if (at_commit && (l_clean || l_spec || l_st == SFH_SST_POISONED)) begin
              issue = 1'b1;
              i_hedge = HDG_SUPPRESS;
              commit_inc = 1'b1;
              st_we = l_spec;
              st_new = SFH_SST_POISONED;
            end else begin
`ifndef SFH_NO_SPEC
              scan_to_fill = 1'b1;
`endif
              st_we  = !l_stale && l_st != SFH_SST_RESTORING;
              st_new = SFH_SST_POISONED;
            end
          end
        endcase
      end

`ifndef SFH_NO_SPEC
      // chain append, ordered by sequence number
      if (do_append) begin
        st_we = 1'b1;
        st_cv = 1'b1;
        ptr_we = 1'b1;
        ptr_tail = s1_slot;
        if (l_cv) begin
          link_we = 1'b1;
        end else begin
          ptr_head = s1_slot;
        end
      end
`endif
    end else if (r_take) begin
      r_pop   = 1'b1;
      st_sym  = rp_sym;
      st_new  = r_st;
      st_ver  = r_ver;
      st_prov = 1'b0;
      st_cv   = r_cv;
      ptr_sym = rp_sym;
`ifndef SFH_NO_SPEC
      ptr_head = r_head;
`endif
      ptr_tail = r_tail;
      i_sym = rp_sym;
      i_seq = rp_seq;
      i_action = rp_row[SFH_ROW_ACTION_LSB+:SFH_ACTION_W];
      i_price = rp_row[SFH_ROW_PRICE_LSB+:SFH_PRICE_W];
      i_size = rp_row[SFH_ROW_SIZE_LSB+:SFH_QTY_W];
      i_tick = {{(SFH_TICK_W - SFH_ROW_TICK_W) {1'b0}}, rp_row[SFH_ROW_TICK_LSB+:SFH_ROW_TICK_W]};
      i_tick_low = 1'b1;
      i_ask_price = {SFH_PRICE_W{1'b0}};
      i_ask_size = {SFH_QTY_W{1'b0}};
      i_rd = r_ver;
      i_wr = r_ver;
      i_hedge = HDG_SUPPRESS;
      case (rp_src)
        SRC_SCAN: begin
          // a read ahead of a scan pointer that moved is dropped, and below C only restoring
          // symbols are applied
          if (rp_at_scan) begin
            scan_inc   = scan_behind;
            commit_inc = !scan_behind;
            if ((scan_behind ? r_restoring : r_replayable) && !rp_noop) begin
              issue = 1'b1;
              evt_replayed = 1'b1;
`ifndef SFH_NO_SPEC
              if (r_cv && r_head == rp_slot) begin
                if (r_tail == rp_slot) begin
                  st_we = 1'b1;
                  st_cv = 1'b0;
                end else begin
                  ptr_we   = 1'b1;
                  ptr_head = rp_link;
                end
              end
`endif
            end
          end
        end
`ifndef SFH_NO_SPEC
        SRC_START: begin
          if (r_lagging && r_cv) begin
            ctx_op = CTX_HEAD;
          end else begin
            ctx_op = CTX_FREE;
            wk_clr = 1'b1;
          end
        end
        SRC_ROW: begin
          if (!r_lagging) begin
            ctx_op = CTX_FREE;
            wk_clr = 1'b1;
          end else if (rp_beyond_gap) begin
            // rows below the gap become committed, the rest waits for the scan and a new walk
            ctx_op = CTX_FREE;
            wk_clr = 1'b1;
            st_we = 1'b1;
            st_new = SFH_SST_POISONED;
            st_ver = rp_built ? !r_ver : r_ver;
            ptr_we = 1'b1;
            ptr_head = rp_slot;
            if (rp_built) begin
              evt_walk = 1'b1;
              issue = 1'b1;
              op = OP_READ;
              i_rd = !r_ver;
              i_wr = !r_ver;
              i_seq = rp_last_seq;
              i_kind = SFH_RK_SYM_COMMIT;
              i_hedge = HDG_NOW;
            end
          end else begin
            issue = 1'b1;
            evt_replayed = 1'b1;
            i_rd = rp_built ? !r_ver : r_ver;
            i_wr = !r_ver;
            i_kind = SFH_RK_MSG_REPLAY;
            ctx_op = CTX_ROW;
          end
        end
        SRC_FIN: begin
          if (!r_lagging) begin
            ctx_op = CTX_FREE;
            wk_clr = 1'b1;
          end else if (r_tail == rp_slot) begin
            ctx_op = CTX_FREE;
            wk_clr = 1'b1;
            evt_walk = 1'b1;
            st_we = 1'b1;
            st_new = SFH_SST_CLEAN;
            st_ver = !r_ver;
            st_cv = 1'b0;
            issue = 1'b1;
            op = OP_READ;
            i_rd = !r_ver;
            i_wr = !r_ver;
            i_kind = SFH_RK_SYM_COMMIT;
            i_hedge = HDG_NOW;
          end
        end
`endif
        default: ;
      endcase
    end else if (end_take) begin
      scan_end   = 1'b1;
      commit_end = 1'b1;
    end
  end

  // commit point and sequence mirror
`ifndef SFH_NO_SPEC
  reg [1:0] walk_new_q;
  reg [SFH_SEQ_W-1:0] walk_low_q;
  wire walks_pending = lag_any || ctx_busy || (|walk_new_q);
`else
  wire walks_pending = scanning_q;
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= {SFH_SEQ_W{1'b0}};
      gap_open_q <= {SFH_NUM_GAPS{1'b0}};
      for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
        gap_first_q[g] <= {SFH_SEQ_W{1'b0}};
      end
      oldest_q <= {SFH_SEQ_W{1'b1}};
      mirror_new_q <= 1'b0;
      commit_q <= {SFH_SEQ_W{1'b0}};
      scanning_q <= 1'b0;
      cut_first_q <= {SFH_SEQ_W{1'b0}};
      cut_first_seen_q <= 1'b0;
      scan_q <= {SFH_SEQ_W{1'b0}};
      restore_low_q <= {SFH_SEQ_W{1'b0}};
      session_based_q <= 1'b0;
    end else begin
      oldest_q <= oldest_c;
      mirror_new_q <= gap_set || session;

      // first message of the cut-through frame
      if (cut_first) begin
        cut_first_q <= s1_seq;
        cut_first_seen_q <= 1'b1;
      end
      if (frame_end) begin
        expected_q <= mk_seq;
        cut_first_seen_q <= 1'b0;
      end

      if (gap_set) begin
        for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
          if (mk_gap == g[SFH_GAP_ID_W-1:0]) begin
            gap_open_q[g]  <= mk_gap_state == SFH_GAP_REAL;
            gap_first_q[g] <= mk_seq;
          end
        end
        if (mk_gap_state != SFH_GAP_REAL && !other_gap_open) begin
          scanning_q <= 1'b1;
        end
      end

      if (restore) begin
        scanning_q <= 1'b1;
      end

      if (session) begin
        expected_q <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
        gap_open_q <= {SFH_NUM_GAPS{1'b0}};
        commit_q   <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
        scanning_q <= 1'b0;
      end else if (commit_lost) begin
        if (s1_end_q > commit_q) begin
          commit_q <= s1_end_q;
        end
      end else if (commit_inc) begin
        commit_q <= commit_q + ONE;
      end else if (commit_end) begin
        commit_q   <= expected_q;
        scanning_q <= 1'b0;
      end else if (!any_gap && !scanning_q) begin
        commit_q <= expected_q;
      end

      // scan pointer, equal to C unless a restore moved it back
      if (session) begin
        scan_q <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
      end else if (make_stale) begin
        scan_q <= (commit_lost && s1_end_q > commit_q) ? s1_end_q : commit_q;
      end else if (restore && scan_back) begin
        scan_q <= s1_next_q;
      end else if (scan_inc) begin
        scan_q <= scan_q + ONE;
      end else if (commit_inc && !scan_behind) begin
        scan_q <= commit_q + ONE;
      end else if (commit_end || (!any_gap && !scanning_q)) begin
        scan_q <= expected_q;
      end

      // lowest N+1 a snapshot may have: past every lost interval and every overwritten row
      if (session) begin
        restore_low_q   <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
        session_based_q <= 1'b1;
      end else if (lost_mark) begin
        if (lost_end > restore_low_q) begin
          restore_low_q <= lost_end;
        end
      end else if (row_we && !session_based_q) begin
        restore_low_q   <= s1_seq;
        session_based_q <= 1'b1;
      end else if (row_we && s1_back_q > restore_low_q) begin
        restore_low_q <= s1_back_q;
      end
    end
  end

`ifndef SFH_NO_SPEC
  // scan end, span of the cut-through frame and the walk bound
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_to_q <= {SFH_SEQ_W{1'b0}};
      cut_active_q <= 1'b0;
      bad_first_q <= {SFH_SLOT_W{1'b0}};
      bad_count_q <= {SFH_COUNT_W{1'b0}};
      walk_new_q <= 2'd0;
      walk_low_q <= {SFH_SEQ_W{1'b0}};
    end else begin
      walk_new_q <= {walk_new_q[0], scan_end};

      if (cut_set) begin
        cut_active_q <= 1'b1;
      end
      if (frame_end) begin
        cut_active_q <= 1'b0;
        bad_first_q  <= verdict_seq[SFH_SLOT_W-1:0];
        bad_count_q  <= mk_count;
      end

      if (scan_to_fill && s1_next_q > scan_to_q) begin
        scan_to_q <= s1_next_q;
      end
      if (restore && expected_q > scan_to_q) begin
        scan_to_q <= expected_q;
      end
      if (session) begin
        scan_to_q <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
        cut_active_q <= 1'b0;
      end

      if (scan_end && !walks_pending) begin
        walk_low_q <= commit_q;
      end
    end
  end
`endif

  assign spc_commit = commit_q;
  assign spc_walks_pending = walks_pending;
`ifndef SFH_NO_SPEC
  wire [SFH_SEQ_W-1:0] walk_low = !walks_pending ? commit_q : (ctx_busy && ctx_low < walk_low_q) ?
      ctx_low : walk_low_q;
  assign spc_walk_low  = (scan_q < walk_low) ? scan_q : walk_low;

  assign frame_between = !cut_active_q;
`else
  assign spc_walk_low = scan_q;

  // A scan that has to end between frames could chase expected for ever under a busy symbol, so
  // the next frame's first item is held once the scan is near expected. The distance is taken one
  // cycle late and counts as near in the cycle after expected or the scan pointer jumped.
  localparam [SFH_SEQ_W-1:0] SCAN_HOLD = {{(SFH_SEQ_W - 32) {1'b0}}, SFH_SCAN_HOLD[31:0]};

  reg frame_open_q;
  reg near_q;
  reg near_fresh_q;
  wire [SFH_SEQ_W-1:0] scan_distance = expected_q - scan_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      near_q <= 1'b0;
      near_fresh_q <= 1'b0;
    end else begin
      if (frame_end) begin
        frame_open_q <= 1'b0;
      end else if (l_take && !s1_marker) begin
        frame_open_q <= 1'b1;
      end
      near_q <= scan_distance <= SCAN_HOLD;
      near_fresh_q <= !(frame_end || session || make_stale || restore || commit_end);
    end
  end

  assign frame_between = !frame_open_q;
  assign scan_hold = s1_valid && !s1_marker && scanning_q && !any_gap && !frame_open_q &&
      (near_q || !near_fresh_q);

  // walk and chain outputs of the replay engine stay idle in this build
  wire unused_walk = &{
    1'b0,
    ctx_busy,
    ctx_low,
    rp_built,
    rp_last_seq,
    rp_link,
    r_next_sym,
    b_next_sym,
    sweep_addr,
    lag_any,
    lag_vec,
    rp_slot,
    b_tail,
    b_cv,
    do_append,
    walk_hold
  };
`endif

  // fair-value item
  wire fire = issue && d_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fvi_valid <= 1'b0;
      block_evt <= {SFH_BLOCK_CNT{1'b0}};
    end else begin
      fvi_valid <= fire;
      block_evt <= {SFH_BLOCK_CNT{1'b0}};
      block_evt[SFH_BC_REPLAYED] <= evt_replayed;
      block_evt[SFH_BC_FLIPS] <= last_closed;
      block_evt[SFH_BC_WALKS] <= evt_walk;
      block_evt[SFH_BC_LATE_SNAPS] <= evt_late_snap;
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      fvi_op <= op;
      fvi_sym <= i_sym;
      fvi_rd_bank <= i_rd;
      fvi_wr_bank <= i_wr;
      fvi_seq <= i_seq;
      fvi_action <= i_action;
      fvi_price <= i_price;
      fvi_size <= i_size;
      fvi_tick <= i_tick;
      fvi_tick_low <= i_tick_low;
      fvi_ask_price <= i_ask_price;
      fvi_ask_size <= i_ask_size;
      fvi_kind <= i_kind;
      fvi_hedge <= i_hedge;
    end
  end

endmodule
