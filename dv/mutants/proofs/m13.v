module m13_miter (
    clk,
    rst_n,
    expected,
    hold,
    clear,
    rewind,
    rollback,
    room,
    scan_ready,
    scan_want,
    row_we,
    row_bank,
    link_we,
    link_slot,
    link_next,
    tail_we,
    tail_sym,
    tail_slot,
    pick_valid,
    pick_sym,
    d_pop,
    d_op,
    d_head,
    d_tail,
    rp_valid_q,
    rp_src,
    rp_ctx,
    rp_seq,
    rp_slot,
    p1_ctx,
    frame_end,
    live_take,
    live_marker,
    live_sym,
    u_chase_rdata,
    s1_valid,
    s1_q,
    frame_busy,
    burst_tail_q,
    d_go,
    walk_hold,
    scan_hold,
    scan_busy,
    walks_pending,
    l_st,
    l_ver,
    l_prov,
    l_cv,
    r_st,
    r_ver,
    r_cv,
    l_head,
    l_tail,
    r_head,
    r_tail,
    rp_valid,
    dc_rp_src,
    dc_rp_slot,
    dc_rp_seq,
    rp_sym,
    rp_row,
    rp_link,
    b_valid,
    b_undo,
    b_sym,
    b_tail,
    b_cv,
    expected_q,
    gap_open_q,
    any_gap,
    other_gap_open,
    scanning_q,
    mirror_new_q,
    frame_between,
    bad_first_q,
    bad_count_q,
    verdict_seq,
    c_off_q,
    s_off_q,
    r_off_q,
    t_off_q,
    lag_q,
    late_bound_q,
    late_back_q,
    late_first_q,
    beyond_q,
    c_step_q,
    s_step_q,
    moved_q,
    t_moved_q,
    raise_q,
    first_q
);

  `include "sfh_params.vh"

  // walk inputs, one set for both copies
  input wire clk, rst_n;
  input wire [SFH_SEQ_W-1:0] expected;
  input wire hold, clear, rewind, rollback, room, scan_ready, scan_want, row_we, row_bank, link_we;
  input wire [SFH_SLOT_W-1:0] link_slot, link_next;
  input wire tail_we;
  input wire [SFH_SYM_W-1:0] tail_sym;
  input wire [SFH_SLOT_W-1:0] tail_slot;
  input wire pick_valid;
  input wire [SFH_SYM_W-1:0] pick_sym;
  input wire d_pop;
  input wire [SFH_SPC_CTX_OP_W-1:0] d_op;
  input wire [SFH_SLOT_W-1:0] d_head, d_tail;
  input wire rp_valid_q;
  input wire [SFH_SPC_SRC_W-1:0] rp_src;
  input wire [1:0] rp_ctx;
  input wire [SFH_SEQ_W-1:0] rp_seq;
  input wire [SFH_SLOT_W-1:0] rp_slot;
  input wire [1:0] p1_ctx;
  input wire frame_end, live_take, live_marker;
  input wire [SFH_SYM_W-1:0] live_sym;
  input wire [SFH_SLOT_W:0] u_chase_rdata;

  // decision stage inputs, apart from those of the walk
  input wire s1_valid;
  input wire [SFH_ITEM_W-1:0] s1_q;
  input wire frame_busy, burst_tail_q, d_go, walk_hold, scan_hold, scan_busy, walks_pending;
  input wire [SFH_SST_W-1:0] l_st;
  input wire l_ver, l_prov, l_cv;
  input wire [SFH_SST_W-1:0] r_st;
  input wire r_ver, r_cv;
  input wire [SFH_SLOT_W-1:0] l_head, l_tail, r_head, r_tail;
  input wire rp_valid;
  input wire [SFH_SPC_SRC_W-1:0] dc_rp_src;
  input wire [SFH_SLOT_W-1:0] dc_rp_slot;
  input wire [SFH_SEQ_W-1:0] dc_rp_seq;
  input wire [SFH_SYM_W-1:0] rp_sym;
  input wire [SFH_ROW_W-1:0] rp_row;
  input wire [SFH_SLOT_W-1:0] rp_link;
  input wire b_valid, b_undo;
  input wire [SFH_SYM_W-1:0] b_sym;
  input wire [SFH_SLOT_W-1:0] b_tail;
  input wire b_cv;
  input wire [SFH_SEQ_W-1:0] expected_q;
  input wire [SFH_NUM_GAPS-1:0] gap_open_q;
  input wire any_gap, other_gap_open, scanning_q, mirror_new_q, frame_between;
  input wire [SFH_SLOT_W-1:0] bad_first_q;
  input wire [SFH_COUNT_W-1:0] bad_count_q;
  input wire [SFH_SEQ_W-1:0] verdict_seq;
  input wire [2:0] c_off_q, s_off_q, r_off_q, t_off_q, lag_q;
  input wire late_bound_q, late_back_q, late_first_q, beyond_q, c_step_q, s_step_q, moved_q,
      t_moved_q, raise_q, first_q;

  // walk copies
  wire gold_wk_set, gold_rp_dead, gold_rp_built, gold_scan_req, gold_scan_read, gold_walk_req;
  wire gold_walk_read, gold_ctx_busy, gold_walk_hold;
  wire [SFH_SYM_W-1:0] gold_wk_set_sym, gold_p1_ctx_sym;
  wire [SFH_SEQ_W-1:0] gold_rp_last_seq, gold_walk_seq, gold_ctx_low;
  wire [SFH_SPC_SRC_W-1:0] gold_walk_src;
  wire [SFH_SLOT_W-1:0] gold_walk_slot;
  wire [1:0] gold_pick_ctx;
  wire gold_chase_clk, gold_chase_re, gold_chase_we;
  wire [SFH_SLOT_W-1:0] gold_chase_raddr, gold_chase_waddr;
  wire [SFH_SLOT_W:0] gold_chase_wdata;

  gold_walk u_gold_walk (
      .wk_set       (gold_wk_set),
      .wk_set_sym   (gold_wk_set_sym),
      .rp_dead      (gold_rp_dead),
      .rp_built     (gold_rp_built),
      .rp_last_seq  (gold_rp_last_seq),
      .p1_ctx_sym   (gold_p1_ctx_sym),
      .scan_req     (gold_scan_req),
      .scan_read    (gold_scan_read),
      .walk_req     (gold_walk_req),
      .walk_read    (gold_walk_read),
      .walk_src     (gold_walk_src),
      .walk_slot    (gold_walk_slot),
      .walk_seq     (gold_walk_seq),
      .pick_ctx     (gold_pick_ctx),
      .ctx_busy     (gold_ctx_busy),
      .ctx_low      (gold_ctx_low),
      .walk_hold    (gold_walk_hold),
      .u_chase_clk  (gold_chase_clk),
      .u_chase_re   (gold_chase_re),
      .u_chase_raddr(gold_chase_raddr),
      .u_chase_we   (gold_chase_we),
      .u_chase_waddr(gold_chase_waddr),
      .u_chase_wdata(gold_chase_wdata),
      .*
  );

  wire gate_wk_set, gate_rp_dead, gate_rp_built, gate_scan_req, gate_scan_read, gate_walk_req;
  wire gate_walk_read, gate_ctx_busy, gate_walk_hold;
  wire [SFH_SYM_W-1:0] gate_wk_set_sym, gate_p1_ctx_sym;
  wire [SFH_SEQ_W-1:0] gate_rp_last_seq, gate_walk_seq, gate_ctx_low;
  wire [SFH_SPC_SRC_W-1:0] gate_walk_src;
  wire [SFH_SLOT_W-1:0] gate_walk_slot;
  wire [1:0] gate_pick_ctx;
  wire gate_chase_clk, gate_chase_re, gate_chase_we;
  wire [SFH_SLOT_W-1:0] gate_chase_raddr, gate_chase_waddr;
  wire [SFH_SLOT_W:0] gate_chase_wdata;

  gate_walk u_gate_walk (
      .wk_set       (gate_wk_set),
      .wk_set_sym   (gate_wk_set_sym),
      .rp_dead      (gate_rp_dead),
      .rp_built     (gate_rp_built),
      .rp_last_seq  (gate_rp_last_seq),
      .p1_ctx_sym   (gate_p1_ctx_sym),
      .scan_req     (gate_scan_req),
      .scan_read    (gate_scan_read),
      .walk_req     (gate_walk_req),
      .walk_read    (gate_walk_read),
      .walk_src     (gate_walk_src),
      .walk_slot    (gate_walk_slot),
      .walk_seq     (gate_walk_seq),
      .pick_ctx     (gate_pick_ctx),
      .ctx_busy     (gate_ctx_busy),
      .ctx_low      (gate_ctx_low),
      .walk_hold    (gate_walk_hold),
      .u_chase_clk  (gate_chase_clk),
      .u_chase_re   (gate_chase_re),
      .u_chase_raddr(gate_chase_raddr),
      .u_chase_we   (gate_chase_we),
      .u_chase_waddr(gate_chase_waddr),
      .u_chase_wdata(gate_chase_wdata),
      .*
  );

  // decision stage copies, each reading the row state of its own walk
  wire gold_l_take, gold_cut_first, gold_scan_behind, gold_scan_back, gold_issue;
  wire [2:0] gold_op;
  wire [SFH_SYM_W-1:0] gold_i_sym, gold_st_sym, gold_ptr_sym;
  wire gold_i_rd, gold_i_wr, gold_i_tick_low;
  wire [SFH_SEQ_W-1:0] gold_i_seq;
  wire [SFH_ACTION_W-1:0] gold_i_action;
  wire [SFH_PRICE_W-1:0] gold_i_price, gold_i_ask_price;
  wire [SFH_QTY_W-1:0] gold_i_size, gold_i_ask_size;
  wire [SFH_TICK_W-1:0] gold_i_tick;
  wire [SFH_RK_W-1:0] gold_i_kind;
  wire [1:0] gold_i_hedge;
  wire [SFH_SST_W-1:0] gold_st_new;
  wire [SFH_SLOT_W-1:0] gold_ptr_head, gold_ptr_tail, gold_link_slot, gold_link_next;
  wire [SFH_SPC_CTX_OP_W-1:0] gold_ctx_op;
  wire gold_st_we, gold_st_ver, gold_st_prov, gold_st_cv, gold_wk_clr, gold_verdict_good;
  wire gold_prov_clear, gold_flip_spec, gold_make_stale, gold_scan_end, gold_restore, gold_flush;
  wire gold_ptr_we, gold_row_we, gold_link_we, gold_r_pop, gold_rollback, gold_touch_push;
  wire gold_undo_push, gold_frame_clear, gold_burst_start, gold_b_pop, gold_commit_inc;
  wire gold_scan_inc, gold_commit_lost, gold_commit_end, gold_scan_to_fill, gold_frame_end;
  wire gold_gap_set, gold_last_closed, gold_session, gold_lost_mark, gold_cut_set;
  wire gold_evt_replayed, gold_evt_walk, gold_evt_late_snap;

  gold_decide u_gold_decide (
      .rp_src       (dc_rp_src),
      .rp_slot      (dc_rp_slot),
      .rp_seq       (dc_rp_seq),
      .rp_built     (gold_rp_built),
      .rp_last_seq  (gold_rp_last_seq),
      .l_take       (gold_l_take),
      .cut_first    (gold_cut_first),
      .scan_behind  (gold_scan_behind),
      .scan_back    (gold_scan_back),
      .issue        (gold_issue),
      .op           (gold_op),
      .i_sym        (gold_i_sym),
      .i_rd         (gold_i_rd),
      .i_wr         (gold_i_wr),
      .i_seq        (gold_i_seq),
      .i_action     (gold_i_action),
      .i_price      (gold_i_price),
      .i_size       (gold_i_size),
      .i_tick       (gold_i_tick),
      .i_tick_low   (gold_i_tick_low),
      .i_ask_price  (gold_i_ask_price),
      .i_ask_size   (gold_i_ask_size),
      .i_kind       (gold_i_kind),
      .i_hedge      (gold_i_hedge),
      .st_we        (gold_st_we),
      .st_sym       (gold_st_sym),
      .st_new       (gold_st_new),
      .st_ver       (gold_st_ver),
      .st_prov      (gold_st_prov),
      .st_cv        (gold_st_cv),
      .wk_clr       (gold_wk_clr),
      .verdict_good (gold_verdict_good),
      .prov_clear   (gold_prov_clear),
      .flip_spec    (gold_flip_spec),
      .make_stale   (gold_make_stale),
      .scan_end     (gold_scan_end),
      .restore      (gold_restore),
      .flush        (gold_flush),
      .ptr_we       (gold_ptr_we),
      .ptr_sym      (gold_ptr_sym),
      .ptr_head     (gold_ptr_head),
      .ptr_tail     (gold_ptr_tail),
      .row_we       (gold_row_we),
      .link_we      (gold_link_we),
      .link_slot    (gold_link_slot),
      .link_next    (gold_link_next),
      .r_pop        (gold_r_pop),
      .ctx_op       (gold_ctx_op),
      .rollback     (gold_rollback),
      .touch_push   (gold_touch_push),
      .undo_push    (gold_undo_push),
      .frame_clear  (gold_frame_clear),
      .burst_start  (gold_burst_start),
      .b_pop        (gold_b_pop),
      .commit_inc   (gold_commit_inc),
      .scan_inc     (gold_scan_inc),
      .commit_lost  (gold_commit_lost),
      .commit_end   (gold_commit_end),
      .scan_to_fill (gold_scan_to_fill),
      .frame_end    (gold_frame_end),
      .gap_set      (gold_gap_set),
      .last_closed  (gold_last_closed),
      .session      (gold_session),
      .lost_mark    (gold_lost_mark),
      .cut_set      (gold_cut_set),
      .evt_replayed (gold_evt_replayed),
      .evt_walk     (gold_evt_walk),
      .evt_late_snap(gold_evt_late_snap),
      .*
  );

  wire gate_l_take, gate_cut_first, gate_scan_behind, gate_scan_back, gate_issue;
  wire [2:0] gate_op;
  wire [SFH_SYM_W-1:0] gate_i_sym, gate_st_sym, gate_ptr_sym;
  wire gate_i_rd, gate_i_wr, gate_i_tick_low;
  wire [SFH_SEQ_W-1:0] gate_i_seq;
  wire [SFH_ACTION_W-1:0] gate_i_action;
  wire [SFH_PRICE_W-1:0] gate_i_price, gate_i_ask_price;
  wire [SFH_QTY_W-1:0] gate_i_size, gate_i_ask_size;
  wire [SFH_TICK_W-1:0] gate_i_tick;
  wire [SFH_RK_W-1:0] gate_i_kind;
  wire [1:0] gate_i_hedge;
  wire [SFH_SST_W-1:0] gate_st_new;
  wire [SFH_SLOT_W-1:0] gate_ptr_head, gate_ptr_tail, gate_link_slot, gate_link_next;
  wire [SFH_SPC_CTX_OP_W-1:0] gate_ctx_op;
  wire gate_st_we, gate_st_ver, gate_st_prov, gate_st_cv, gate_wk_clr, gate_verdict_good;
  wire gate_prov_clear, gate_flip_spec, gate_make_stale, gate_scan_end, gate_restore, gate_flush;
  wire gate_ptr_we, gate_row_we, gate_link_we, gate_r_pop, gate_rollback, gate_touch_push;
  wire gate_undo_push, gate_frame_clear, gate_burst_start, gate_b_pop, gate_commit_inc;
  wire gate_scan_inc, gate_commit_lost, gate_commit_end, gate_scan_to_fill, gate_frame_end;
  wire gate_gap_set, gate_last_closed, gate_session, gate_lost_mark, gate_cut_set;
  wire gate_evt_replayed, gate_evt_walk, gate_evt_late_snap;

  gate_decide u_gate_decide (
      .rp_src       (dc_rp_src),
      .rp_slot      (dc_rp_slot),
      .rp_seq       (dc_rp_seq),
      .rp_built     (gate_rp_built),
      .rp_last_seq  (gate_rp_last_seq),
      .l_take       (gate_l_take),
      .cut_first    (gate_cut_first),
      .scan_behind  (gate_scan_behind),
      .scan_back    (gate_scan_back),
      .issue        (gate_issue),
      .op           (gate_op),
      .i_sym        (gate_i_sym),
      .i_rd         (gate_i_rd),
      .i_wr         (gate_i_wr),
      .i_seq        (gate_i_seq),
      .i_action     (gate_i_action),
      .i_price      (gate_i_price),
      .i_size       (gate_i_size),
      .i_tick       (gate_i_tick),
      .i_tick_low   (gate_i_tick_low),
      .i_ask_price  (gate_i_ask_price),
      .i_ask_size   (gate_i_ask_size),
      .i_kind       (gate_i_kind),
      .i_hedge      (gate_i_hedge),
      .st_we        (gate_st_we),
      .st_sym       (gate_st_sym),
      .st_new       (gate_st_new),
      .st_ver       (gate_st_ver),
      .st_prov      (gate_st_prov),
      .st_cv        (gate_st_cv),
      .wk_clr       (gate_wk_clr),
      .verdict_good (gate_verdict_good),
      .prov_clear   (gate_prov_clear),
      .flip_spec    (gate_flip_spec),
      .make_stale   (gate_make_stale),
      .scan_end     (gate_scan_end),
      .restore      (gate_restore),
      .flush        (gate_flush),
      .ptr_we       (gate_ptr_we),
      .ptr_sym      (gate_ptr_sym),
      .ptr_head     (gate_ptr_head),
      .ptr_tail     (gate_ptr_tail),
      .row_we       (gate_row_we),
      .link_we      (gate_link_we),
      .link_slot    (gate_link_slot),
      .link_next    (gate_link_next),
      .r_pop        (gate_r_pop),
      .ctx_op       (gate_ctx_op),
      .rollback     (gate_rollback),
      .touch_push   (gate_touch_push),
      .undo_push    (gate_undo_push),
      .frame_clear  (gate_frame_clear),
      .burst_start  (gate_burst_start),
      .b_pop        (gate_b_pop),
      .commit_inc   (gate_commit_inc),
      .scan_inc     (gate_scan_inc),
      .commit_lost  (gate_commit_lost),
      .commit_end   (gate_commit_end),
      .scan_to_fill (gate_scan_to_fill),
      .frame_end    (gate_frame_end),
      .gap_set      (gate_gap_set),
      .last_closed  (gate_last_closed),
      .session      (gate_session),
      .lost_mark    (gate_lost_mark),
      .cut_set      (gate_cut_set),
      .evt_replayed (gate_evt_replayed),
      .evt_walk     (gate_evt_walk),
      .evt_late_snap(gate_evt_late_snap),
      .*
  );

  // The last row of a walk is compared only while the walk has built one, and the decision
  // stage is compared whole, so its use of that row is covered.
  always @(*) begin
    assert ({
      gold_wk_set, gold_wk_set_sym, gold_rp_dead, gold_rp_built, gold_p1_ctx_sym, gold_scan_req,
      gold_scan_read, gold_walk_req, gold_walk_read, gold_walk_src, gold_walk_slot, gold_walk_seq,
      gold_pick_ctx, gold_ctx_busy, gold_ctx_low, gold_walk_hold,
      gold_rp_built ? gold_rp_last_seq : {SFH_SEQ_W{1'b0}}
    } == {
      gate_wk_set, gate_wk_set_sym, gate_rp_dead, gate_rp_built, gate_p1_ctx_sym, gate_scan_req,
      gate_scan_read, gate_walk_req, gate_walk_read, gate_walk_src, gate_walk_slot, gate_walk_seq,
      gate_pick_ctx, gate_ctx_busy, gate_ctx_low, gate_walk_hold,
      gate_rp_built ? gate_rp_last_seq : {SFH_SEQ_W{1'b0}}
    });
    assert ({
      gold_chase_clk, gold_chase_re, gold_chase_raddr, gold_chase_we, gold_chase_waddr,
      gold_chase_wdata
    } == {
      gate_chase_clk, gate_chase_re, gate_chase_raddr, gate_chase_we, gate_chase_waddr,
      gate_chase_wdata
    });
    assert ({
      gold_l_take, gold_cut_first, gold_scan_behind, gold_scan_back, gold_issue, gold_op,
      gold_i_sym, gold_i_rd, gold_i_wr, gold_i_seq, gold_i_action, gold_i_price, gold_i_size,
      gold_i_tick, gold_i_tick_low, gold_i_ask_price, gold_i_ask_size, gold_i_kind, gold_i_hedge,
      gold_st_we, gold_st_sym, gold_st_new, gold_st_ver, gold_st_prov, gold_st_cv, gold_wk_clr,
      gold_verdict_good, gold_prov_clear, gold_flip_spec, gold_make_stale, gold_scan_end,
      gold_restore, gold_flush, gold_ptr_we, gold_ptr_sym, gold_ptr_head, gold_ptr_tail,
      gold_row_we, gold_link_we, gold_link_slot, gold_link_next, gold_r_pop, gold_ctx_op,
      gold_rollback, gold_touch_push, gold_undo_push, gold_frame_clear, gold_burst_start,
      gold_b_pop, gold_commit_inc, gold_scan_inc, gold_commit_lost, gold_commit_end,
      gold_scan_to_fill, gold_frame_end, gold_gap_set, gold_last_closed, gold_session,
      gold_lost_mark, gold_cut_set, gold_evt_replayed, gold_evt_walk, gold_evt_late_snap
    } == {
      gate_l_take, gate_cut_first, gate_scan_behind, gate_scan_back, gate_issue, gate_op,
      gate_i_sym, gate_i_rd, gate_i_wr, gate_i_seq, gate_i_action, gate_i_price, gate_i_size,
      gate_i_tick, gate_i_tick_low, gate_i_ask_price, gate_i_ask_size, gate_i_kind, gate_i_hedge,
      gate_st_we, gate_st_sym, gate_st_new, gate_st_ver, gate_st_prov, gate_st_cv, gate_wk_clr,
      gate_verdict_good, gate_prov_clear, gate_flip_spec, gate_make_stale, gate_scan_end,
      gate_restore, gate_flush, gate_ptr_we, gate_ptr_sym, gate_ptr_head, gate_ptr_tail,
      gate_row_we, gate_link_we, gate_link_slot, gate_link_next, gate_r_pop, gate_ctx_op,
      gate_rollback, gate_touch_push, gate_undo_push, gate_frame_clear, gate_burst_start,
      gate_b_pop, gate_commit_inc, gate_scan_inc, gate_commit_lost, gate_commit_end,
      gate_scan_to_fill, gate_frame_end, gate_gap_set, gate_last_closed, gate_session,
      gate_lost_mark, gate_cut_set, gate_evt_replayed, gate_evt_walk, gate_evt_late_snap
    });
  end

endmodule
