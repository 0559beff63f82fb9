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
    spc_taken,
    clean_query_sym,
    clean_query_clean,
    block_evt
);

  `include "sfh_params.vh"

  input wire clk, rst_n, in_valid;
  output wire in_ready;
  input wire [SFH_ITEM_W-1:0] in_data;
  output reg fvi_valid;
  output reg [2:0] fvi_op;
  output reg [SFH_SYM_W-1:0] fvi_sym;
  output reg fvi_rd_bank, fvi_wr_bank;
  output reg [SFH_SEQ_W-1:0] fvi_seq;
  output reg [SFH_ACTION_W-1:0] fvi_action;
  output reg [SFH_PRICE_W-1:0] fvi_price, fvi_ask_price;
  output reg [SFH_QTY_W-1:0] fvi_size, fvi_ask_size;
  output reg [SFH_TICK_W-1:0] fvi_tick;
  output reg fvi_tick_low;
  output reg [SFH_RK_W-1:0] fvi_kind;
  output reg [1:0] fvi_hedge;
  input wire out_accept, fv_host_slot_req, out_host_slot_req, cfg_init_stale, sweep_active;
  input wire [SFH_SYM_W-1:0] sweep_addr;
  input wire sweep_done;
  output wire [SFH_SEQ_W-1:0] spc_commit;
  output wire spc_walks_pending;
  output wire [SFH_SEQ_W-1:0] spc_walk_low;
  output wire [SFH_TAKEN_W-1:0] spc_taken;
  input wire [SFH_SYM_W-1:0] clean_query_sym;
  output wire clean_query_clean;
  output reg [SFH_BLOCK_CNT-1:0] block_evt;

  localparam integer HOST_W = 4;

  // sweep end and the initial stale states
  reg  run_q;
  reg  loaded_q;
  wire load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      loaded_q <= 1'b0;
    end else begin
      run_q <= sweep_done && !sweep_active;
      if (load) begin
        loaded_q <= 1'b1;
      end
    end
  end

  // INIT_STALE is sampled when the first item after reset is loaded, not at the sweep end,
  // because software sets it after the sweep. The state read of that item sees it in that cycle.
  // Before that item the read-ahead stage and the frame are empty, so in_ready is run_q and the
  // load is formed here without out_accept, which reaches in_ready through l_take.
  wire init_stale = in_valid && run_q && !loaded_q && cfg_init_stale;

  // read-ahead stage
  wire s1_valid;
  wire [SFH_ITEM_W-1:0] s1_q;
  wire [SFH_SEQ_W-1:0] s1_end_q, s1_next_q, s1_back_q;
  wire frame_busy, l_take;
  assign load = in_valid && in_ready;
  assign in_ready = run_q && !frame_busy && (!s1_valid || l_take);

  wire s1_marker = s1_q[SFH_ITEM_KIND_BIT];
  wire [SFH_CLASS_W-1:0] s1_class = s1_q[SFH_ITEM_CLASS_LSB+:SFH_CLASS_W];
  wire [SFH_ACTION_W-1:0] s1_action = s1_q[SFH_ITEM_ACTION_LSB+:SFH_ACTION_W];
  wire [SFH_ITEM_FLAGS_W-1:0] s1_flags = s1_q[SFH_ITEM_FLAGS_LSB+:SFH_ITEM_FLAGS_W];
  wire [SFH_SYM_W-1:0] s1_sym = s1_q[SFH_ITEM_SYM_LSB+:SFH_SYM_W];
  wire [SFH_SEQ_W-1:0] s1_seq = s1_q[SFH_ITEM_SEQ_LSB+:SFH_SEQ_W];
  wire [SFH_MK_KIND_W-1:0] mk_kind = s1_q[SFH_ITEM_MARKER_LSB+SFH_MK_KIND_LSB+:SFH_MK_KIND_W];
  wire [SFH_SEQ_W-1:0] mk_seq = s1_q[SFH_ITEM_MARKER_LSB+SFH_MK_SEQ_LSB+:SFH_SEQ_W];
  wire s1_noop = (s1_action == SFH_ACT_NOOP) || (s1_action == SFH_ACT_SNAPSHOT) ||
      s1_flags[SFH_IFLAG_UNKNOWN_TYPE] || s1_flags[SFH_IFLAG_UNKNOWN_LOC];
  wire [SFH_SLOT_W-1:0] s1_slot = s1_seq[SFH_SLOT_W-1:0];

  wire [SFH_SYM_W-1:0] l_addr;
  wire l_load;
  wire [SFH_SLOT_W-1:0] l_head, l_tail, r_head, r_tail;
  wire [2:0] c_off_q, s_off_q, r_off_q, t_off_q, lag_q;
  wire late_bound_q, late_back_q, late_first_q, beyond_q;
  wire [SFH_SYM_W-1:0] b_next_sym, r_next_sym;
  wire [SFH_SEQ_W-1:0] cand_seq;
  wire [SFH_SYM_W-1:0] cand_sym;
  wire cand_load;
  wire [SFH_SEQ_W-1:0] rp_seq, expected_q, commit_q, scan_q, scan_to_q, restore_low_q, oldest_q;
  wire [SFH_NUM_GAPS-1:0] gap_open_q;
  wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_first;
  wire ptr_we;
  wire [SFH_SYM_W-1:0] ptr_sym;
  wire [SFH_SLOT_W-1:0] ptr_head, ptr_tail;
  reg burst_tail_q;

  sfh_spc_ahead u_ahead (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_data      (in_data),
      .load         (load),
      .l_take       (l_take),
      .frame_busy   (frame_busy),
      .burst_tail_q (burst_tail_q),
      .b_next_sym   (b_next_sym),
      .ptr_we       (ptr_we),
      .ptr_sym      (ptr_sym),
      .ptr_head     (ptr_head),
      .ptr_tail     (ptr_tail),
      .sweep_active (sweep_active),
      .sweep_addr   (sweep_addr),
      .r_next_sym   (r_next_sym),
      .cand_load    (cand_load),
      .cand_seq     (cand_seq),
      .rp_seq       (rp_seq),
      .commit_q     (commit_q),
      .scan_q       (scan_q),
      .scan_to_q    (scan_to_q),
      .restore_low_q(restore_low_q),
      .gap_open_q   (gap_open_q),
      .gap_first    (gap_first),
      .s1_valid     (s1_valid),
      .s1_q         (s1_q),
      .s1_end_q     (s1_end_q),
      .s1_next_q    (s1_next_q),
      .s1_back_q    (s1_back_q),
      .l_addr       (l_addr),
      .l_load       (l_load),
      .l_head       (l_head),
      .l_tail       (l_tail),
      .r_head       (r_head),
      .r_tail       (r_tail),
      .c_off_q      (c_off_q),
      .s_off_q      (s_off_q),
      .r_off_q      (r_off_q),
      .t_off_q      (t_off_q),
      .lag_q        (lag_q),
      .late_bound_q (late_bound_q),
      .late_back_q  (late_back_q),
      .late_first_q (late_first_q),
      .beyond_q     (beyond_q)
  );

  // state bits
  wire [SFH_SST_W-1:0] l_st, r_st;
  wire l_ver, l_prov, l_cv, r_ver, r_cv;
  wire [SFH_NUM_SYMBOLS-1:0] lag_vec;
  wire spec_any, prov_any, lag_any, b_valid, b_undo, b_cv;
  wire [SFH_SYM_W-1:0] b_sym;
  wire [SFH_SLOT_W-1:0] b_tail;
  wire [SFH_SYM_W-1:0] l_sym = frame_busy ? b_sym : s1_sym;
  wire st_we;
  wire [SFH_SYM_W-1:0] st_sym;
  wire [SFH_SST_W-1:0] st_new;
  wire st_ver, st_prov, st_cv, wk_clr, verdict_good, prov_clear, flip_spec, make_stale, scan_end,
      restore, flush, wk_set;
  wire [SFH_SYM_W-1:0] wk_set_sym, rp_sym;

  sfh_spc_state u_state (
      .clk         (clk),
      .rst_n       (rst_n),
      .l_addr      (l_addr),
      .l_load      (l_load),
      .l_st        (l_st),
      .l_ver       (l_ver),
      .l_prov      (l_prov),
      .l_cv        (l_cv),
      .r_addr      (cand_sym),
      .r_load      (cand_load),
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
      .wk_clear    (flush && !restore),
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

  wire rows_due_set = st_we && (st_new == SFH_SST_POISONED || st_new == SFH_SST_RESTORING);

  wire pick_valid;
  wire [SFH_SYM_W-1:0] pick_sym;

`ifndef SFH_NO_SPEC
  sfh_spc_pick u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .vec       (lag_vec),
      .pick_valid(pick_valid),
      .pick_sym  (pick_sym)
  );
`else
  assign pick_valid = 1'b0;
  assign pick_sym   = {SFH_SYM_W{1'b0}};

  wire unused_pick = &{1'b0, lag_vec};
`endif

  // replay engine
  wire row_we, link_we;
  wire [SFH_SLOT_W-1:0] link_slot, link_next;
  wire r_pop;
  wire [SFH_SPC_CTX_OP_W-1:0] ctx_op;
  wire rollback, rp_valid;
  wire [SFH_SPC_SRC_W-1:0] rp_src;
  wire [SFH_SLOT_W-1:0] rp_slot, rp_link;
  wire [SFH_ROW_W-1:0] rp_row;
  wire rp_built, ctx_busy, scan_busy;
  wire [SFH_SEQ_W-1:0] rp_last_seq, ctx_low;
  wire walk_frame_end = l_take && s1_marker && mk_kind == SFH_MK_FRAME_END;
  wire walk_hold, any_gap, scanning_q, mirror_new_q;

  wire scan_on = (scanning_q || any_gap) && !mirror_new_q;
  wire [SFH_SEQ_W-1:0] scan_limit = any_gap ? oldest_q : scan_to_q;
  wire [SFH_ROW_W-1:0] row_data = {
    s1_seq[SFH_SLOT_W+:SFH_TAG_W],
    s1_class == SFH_CLASS_FILL,
    s1_sym,
    s1_noop ? SFH_ACT_NOOP : s1_action,
    s1_q[SFH_ITEM_PRICE_LSB+:SFH_PRICE_W],
    s1_q[SFH_ITEM_SIZE_LSB+:SFH_QTY_W],
    s1_q[SFH_ITEM_TICK_LSB+:SFH_ROW_TICK_W]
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
      .rewind     (restore),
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
      .cand_seq   (cand_seq),
      .cand_sym   (cand_sym),
      .cand_load  (cand_load),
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
  wire touch_push, undo_push, frame_clear, burst_start, b_pop;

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

  // the pointer read of the cycle after a burst was made for the burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_tail_q <= 1'b0;
    end else begin
      burst_tail_q <= frame_busy;
    end
  end

  // decision stage
  wire d_go = run_q && out_accept && !host_gap;
  wire cut_first, scan_behind, scan_back, issue;
  wire [2:0] op;
  wire [SFH_SYM_W-1:0] i_sym;
  wire i_rd, i_wr;
  wire [SFH_SEQ_W-1:0] i_seq;
  wire [SFH_ACTION_W-1:0] i_action;
  wire [SFH_PRICE_W-1:0] i_price;
  wire [SFH_QTY_W-1:0] i_size;
  wire [SFH_TICK_W-1:0] i_tick;
  wire i_tick_low;
  wire [SFH_PRICE_W-1:0] i_ask_price;
  wire [SFH_QTY_W-1:0] i_ask_size;
  wire [SFH_RK_W-1:0] i_kind;
  wire [1:0] i_hedge;
  wire commit_inc, scan_inc, commit_lost, commit_end, scan_to_fill, frame_end, gap_set,
      last_closed, session, lost_mark, cut_set, evt_replayed, evt_walk, evt_late_snap;
  wire other_gap_open, frame_between, scan_hold;
  wire [  SFH_SEQ_W-1:0] verdict_seq;
  wire [ SFH_SLOT_W-1:0] bad_first_q;
  wire [SFH_COUNT_W-1:0] bad_count_q;
  wire c_step_q, s_step_q, moved_q, t_moved_q, raise_q, first_q;

  sfh_spc_decide u_decide (
      .s1_valid      (s1_valid),
      .s1_q          (s1_q),
      .frame_busy    (frame_busy),
      .burst_tail_q  (burst_tail_q),
      .d_go          (d_go),
      .walk_hold     (walk_hold),
      .scan_hold     (scan_hold),
      .walks_pending (spc_walks_pending),
      .scan_busy     (scan_busy),
      .l_st          (l_st),
      .l_ver         (l_ver),
      .l_prov        (l_prov),
      .l_cv          (l_cv),
      .r_st          (r_st),
      .r_ver         (r_ver),
      .r_cv          (r_cv),
      .l_head        (l_head),
      .l_tail        (l_tail),
      .r_head        (r_head),
      .r_tail        (r_tail),
      .rp_valid      (rp_valid),
      .rp_src        (rp_src),
      .rp_slot       (rp_slot),
      .rp_seq        (rp_seq),
      .rp_sym        (rp_sym),
      .rp_row        (rp_row),
      .rp_built      (rp_built),
      .rp_last_seq   (rp_last_seq),
      .rp_link       (rp_link),
      .b_valid       (b_valid),
      .b_undo        (b_undo),
      .b_sym         (b_sym),
      .b_tail        (b_tail),
      .b_cv          (b_cv),
      .expected_q    (expected_q),
      .gap_open_q    (gap_open_q),
      .any_gap       (any_gap),
      .other_gap_open(other_gap_open),
      .scanning_q    (scanning_q),
      .mirror_new_q  (mirror_new_q),
      .frame_between (frame_between),
      .bad_first_q   (bad_first_q),
      .bad_count_q   (bad_count_q),
      .verdict_seq   (verdict_seq),
      .c_off_q       (c_off_q),
      .s_off_q       (s_off_q),
      .r_off_q       (r_off_q),
      .t_off_q       (t_off_q),
      .lag_q         (lag_q),
      .late_bound_q  (late_bound_q),
      .late_back_q   (late_back_q),
      .late_first_q  (late_first_q),
      .beyond_q      (beyond_q),
      .c_step_q      (c_step_q),
      .s_step_q      (s_step_q),
      .moved_q       (moved_q),
      .t_moved_q     (t_moved_q),
      .raise_q       (raise_q),
      .first_q       (first_q),
      .l_take        (l_take),
      .cut_first     (cut_first),
      .scan_behind   (scan_behind),
      .scan_back     (scan_back),
      .issue         (issue),
      .op            (op),
      .i_sym         (i_sym),
      .i_rd          (i_rd),
      .i_wr          (i_wr),
      .i_seq         (i_seq),
      .i_action      (i_action),
      .i_price       (i_price),
      .i_size        (i_size),
      .i_tick        (i_tick),
      .i_tick_low    (i_tick_low),
      .i_ask_price   (i_ask_price),
      .i_ask_size    (i_ask_size),
      .i_kind        (i_kind),
      .i_hedge       (i_hedge),
      .st_we         (st_we),
      .st_sym        (st_sym),
      .st_new        (st_new),
      .st_ver        (st_ver),
      .st_prov       (st_prov),
      .st_cv         (st_cv),
      .wk_clr        (wk_clr),
      .verdict_good  (verdict_good),
      .prov_clear    (prov_clear),
      .flip_spec     (flip_spec),
      .make_stale    (make_stale),
      .scan_end      (scan_end),
      .restore       (restore),
      .flush         (flush),
      .ptr_we        (ptr_we),
      .ptr_sym       (ptr_sym),
      .ptr_head      (ptr_head),
      .ptr_tail      (ptr_tail),
      .row_we        (row_we),
      .link_we       (link_we),
      .link_slot     (link_slot),
      .link_next     (link_next),
      .r_pop         (r_pop),
      .ctx_op        (ctx_op),
      .rollback      (rollback),
      .touch_push    (touch_push),
      .undo_push     (undo_push),
      .frame_clear   (frame_clear),
      .burst_start   (burst_start),
      .b_pop         (b_pop),
      .commit_inc    (commit_inc),
      .scan_inc      (scan_inc),
      .commit_lost   (commit_lost),
      .commit_end    (commit_end),
      .scan_to_fill  (scan_to_fill),
      .frame_end     (frame_end),
      .gap_set       (gap_set),
      .last_closed   (last_closed),
      .session       (session),
      .lost_mark     (lost_mark),
      .cut_set       (cut_set),
      .evt_replayed  (evt_replayed),
      .evt_walk      (evt_walk),
      .evt_late_snap (evt_late_snap)
  );

  // sequence mirror, commit point and scan pointer
  sfh_spc_mirror u_mirror (
      .clk              (clk),
      .rst_n            (rst_n),
      .s1_seq           (s1_seq),
      .s1_end_q         (s1_end_q),
      .s1_next_q        (s1_next_q),
      .s1_back_q        (s1_back_q),
      .mk_seq           (mk_seq),
      .mk_gap           (s1_q[SFH_ITEM_MARKER_LSB+SFH_MK_GAP_ID_LSB+:SFH_GAP_ID_W]),
      .mk_gap_state     (s1_q[SFH_ITEM_MARKER_LSB+SFH_MK_GAP_STATE_LSB+:SFH_GAP_STATE_W]),
      .mk_count         (s1_q[SFH_ITEM_MARKER_LSB+SFH_MK_COUNT_LSB+:SFH_COUNT_W]),
      .mk_low           (s1_q[SFH_ITEM_MARKER_LSB+SFH_MK_COUNT_LSB+:SFH_FV_W]),
      .cut_set          (cut_set),
      .cut_first        (cut_first),
      .frame_end        (frame_end),
      .gap_set          (gap_set),
      .session          (session),
      .lost_mark        (lost_mark),
      .make_stale       (make_stale),
      .commit_lost      (commit_lost),
      .commit_inc       (commit_inc),
      .commit_end       (commit_end),
      .scan_inc         (scan_inc),
      .scan_to_fill     (scan_to_fill),
      .scan_end         (scan_end),
      .scan_behind      (scan_behind),
      .scan_back        (scan_back),
      .restore          (restore),
      .row_we           (row_we),
      .rows_due_set     (rows_due_set),
      .message_take     (l_take && !s1_marker),
      .message_wait     (s1_valid && !s1_marker),
      .lag_any          (lag_any),
      .ctx_busy         (ctx_busy),
      .ctx_low          (ctx_low),
      .expected_q       (expected_q),
      .gap_open_q       (gap_open_q),
      .any_gap          (any_gap),
      .other_gap_open   (other_gap_open),
      .oldest_q         (oldest_q),
      .gap_first        (gap_first),
      .mirror_new_q     (mirror_new_q),
      .commit_q         (commit_q),
      .scan_q           (scan_q),
      .scan_to_q        (scan_to_q),
      .restore_low_q    (restore_low_q),
      .scanning_q       (scanning_q),
      .frame_between    (frame_between),
      .scan_hold        (scan_hold),
      .verdict_seq      (verdict_seq),
      .bad_first_q      (bad_first_q),
      .bad_count_q      (bad_count_q),
      .c_step_q         (c_step_q),
      .s_step_q         (s_step_q),
      .moved_q          (moved_q),
      .t_moved_q        (t_moved_q),
      .raise_q          (raise_q),
      .first_q          (first_q),
      .spc_walks_pending(spc_walks_pending),
      .spc_walk_low     (spc_walk_low),
      .spc_taken        (spc_taken)
  );

  assign spc_commit = commit_q;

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
