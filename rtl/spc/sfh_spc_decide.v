module sfh_spc_decide (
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
    rp_src,
    rp_slot,
    rp_seq,
    rp_sym,
    rp_row,
    rp_built,
    rp_last_seq,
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
    first_q,
    l_take,
    cut_first,
    scan_behind,
    scan_back,
    issue,
    op,
    i_sym,
    i_rd,
    i_wr,
    i_seq,
    i_action,
    i_price,
    i_size,
    i_tick,
    i_tick_low,
    i_ask_price,
    i_ask_size,
    i_kind,
    i_hedge,
    st_we,
    st_sym,
    st_new,
    st_ver,
    st_prov,
    st_cv,
    wk_clr,
    verdict_good,
    prov_clear,
    flip_spec,
    make_stale,
    scan_end,
    restore,
    flush,
    ptr_we,
    ptr_sym,
    ptr_head,
    ptr_tail,
    row_we,
    link_we,
    link_slot,
    link_next,
    r_pop,
    ctx_op,
    rollback,
    touch_push,
    undo_push,
    frame_clear,
    burst_start,
    b_pop,
    commit_inc,
    scan_inc,
    commit_lost,
    commit_end,
    scan_to_fill,
    frame_end,
    gap_set,
    last_closed,
    session,
    lost_mark,
    cut_set,
    evt_replayed,
    evt_walk,
    evt_late_snap
);

  `include "sfh_params.vh"

  input wire s1_valid;
  input wire [SFH_ITEM_W-1:0] s1_q;
  input wire frame_busy, burst_tail_q, d_go, walk_hold, scan_hold, scan_busy, walks_pending;
  input wire [SFH_SST_W-1:0] l_st;
  input wire l_ver, l_prov, l_cv;
  input wire [SFH_SST_W-1:0] r_st;
  input wire r_ver, r_cv;
  input wire [SFH_SLOT_W-1:0] l_head, l_tail, r_head, r_tail;
  input wire rp_valid;
  input wire [SFH_SPC_SRC_W-1:0] rp_src;
  input wire [SFH_SLOT_W-1:0] rp_slot;
  input wire [SFH_SEQ_W-1:0] rp_seq;
  input wire [SFH_SYM_W-1:0] rp_sym;
  input wire [SFH_ROW_W-1:0] rp_row;
  input wire rp_built;
  input wire [SFH_SEQ_W-1:0] rp_last_seq;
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
  output wire l_take, cut_first, scan_behind, scan_back;
  output reg issue;
  output reg [2:0] op;
  output reg [SFH_SYM_W-1:0] i_sym;
  output reg i_rd, i_wr;
  output reg [SFH_SEQ_W-1:0] i_seq;
  output reg [SFH_ACTION_W-1:0] i_action;
  output reg [SFH_PRICE_W-1:0] i_price;
  output reg [SFH_QTY_W-1:0] i_size;
  output reg [SFH_TICK_W-1:0] i_tick;
  output reg i_tick_low;
  output reg [SFH_PRICE_W-1:0] i_ask_price;
  output reg [SFH_QTY_W-1:0] i_ask_size;
  output reg [SFH_RK_W-1:0] i_kind;
  output reg [1:0] i_hedge;
  output reg st_we;
  output reg [SFH_SYM_W-1:0] st_sym;
  output reg [SFH_SST_W-1:0] st_new;
  output reg st_ver, st_prov, st_cv, wk_clr, verdict_good, prov_clear, flip_spec, make_stale,
      scan_end, restore, flush, ptr_we;
  output reg [SFH_SYM_W-1:0] ptr_sym;
  output reg [SFH_SLOT_W-1:0] ptr_head, ptr_tail;
  output reg row_we, link_we;
  output reg [SFH_SLOT_W-1:0] link_slot, link_next;
  output reg r_pop;
  output reg [SFH_SPC_CTX_OP_W-1:0] ctx_op;
  output reg rollback, touch_push, undo_push, frame_clear, burst_start, b_pop, commit_inc, scan_inc,
      commit_lost, commit_end, scan_to_fill, frame_end, gap_set, last_closed, session, lost_mark,
      cut_set, evt_replayed, evt_walk, evt_late_snap;
  reg do_append;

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

  // decision stage
  wire l_uses_offset = s1_marker ? (mk_kind == SFH_MK_GAP_SET && mk_gap_state == SFH_GAP_LOST) :
      (s1_class == SFH_CLASS_FILL || s1_class == SFH_CLASS_SNAP);
  // A gap lost as it left B-wait was never real here and lies above every row still to be
  // applied, so its marker waits until the walks and the scan below it have ended.
`ifndef SFH_NO_SPEC
  wire walk_due = walks_pending;
`else
  wire walk_due = 1'b0;
  wire unused_walks = walks_pending;
`endif
  wire lost_unseen = s1_marker && mk_kind == SFH_MK_GAP_SET && mk_gap_state == SFH_GAP_LOST &&
      !gap_open_q[mk_gap];
  wire lost_wait = lost_unseen && (walk_due || scan_behind || (scanning_q && !any_gap));
  wire l_hold = (!s1_marker && s1_class == SFH_CLASS_FILL && l_st == SFH_SST_LAGGING) || walk_hold ||
      scan_hold || (moved_q && l_uses_offset) || lost_wait;
  assign l_take = s1_valid && d_go && !frame_busy && !burst_tail_q && !l_hold;
  wire r_hold = moved_q && rp_src == SFH_SPC_SRC_SCAN;
  wire r_take = rp_valid && d_go && !frame_busy && !l_take && !r_hold;
  wire b_take = b_valid && d_go;
  assign scan_behind = !((lag_q == 3'd0 && c_step_q == s_step_q) ||
      (lag_q == 3'd1 && !c_step_q && s_step_q));
  wire scan_left = scan_behind || t_off_q[2] && !(t_off_q == 3'b111 && s_step_q);
  wire end_take = d_go && !frame_busy && !l_take && !r_take && scanning_q && !any_gap &&
      !mirror_new_q && !scan_left && !moved_q && !t_moved_q && frame_between && !scan_busy;

  wire l_clean = l_st == SFH_SST_CLEAN;
  wire l_spec = l_st == SFH_SST_SPEC;
  wire l_stale = l_st == SFH_SST_STALE;
  wire r_replayable = r_st == SFH_SST_SPEC || r_st == SFH_SST_POISONED || r_st == SFH_SST_RESTORING;
  wire r_lagging = r_st == SFH_SST_LAGGING;
  wire r_restoring = r_st == SFH_SST_RESTORING;
  wire at_commit = c_off_q == {2'd0, c_step_q};
  wire rp_at_scan = r_off_q == {2'd0, s_step_q};
  wire snap_late = first_q ? late_first_q : (late_bound_q || (raise_q && late_back_q));
  assign scan_back = $signed(s_off_q) <= $signed({2'b11, s_step_q});
  wire rp_beyond_gap = any_gap && beyond_q;
  wire unused_row = |rp_row[SFH_ROW_W-1:SFH_ROW_ACTION_LSB+SFH_ACTION_W];
  wire rp_noop = rp_row[SFH_ROW_ACTION_LSB+:SFH_ACTION_W] == SFH_ACT_NOOP;
  wire [SFH_SLOT_W-1:0] head_off = l_head - bad_first_q;
  wire head_in_bad = {3'd0, head_off} < bad_count_q;
  wire lost_at_commit = $signed(c_off_q) <= $signed({2'd0, c_step_q});

  assign cut_first = l_take && !s1_marker && s1_class == SFH_CLASS_PROV && s1_flags[SFH_IFLAG_FIRST];

  always @(*) begin
    issue = 1'b0;
    op = SFH_FVOP_APPLY;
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
    i_hedge = SFH_HEDGE_NONE;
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
    ptr_head = l_head;
    ptr_tail = l_tail;
    row_we = 1'b0;
    link_we = 1'b0;
    link_slot = l_tail;
    link_next = s1_slot;
    r_pop = 1'b0;
    ctx_op = SFH_SPC_CTX_KEEP;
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
    scan_to_fill = 1'b0;
    frame_end = 1'b0;
    gap_set = 1'b0;
    last_closed = 1'b0;
    session = 1'b0;
    lost_mark = 1'b0;
    cut_set = 1'b0;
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
          op = SFH_FVOP_READ;
          i_sym = b_sym;
          i_rd = l_ver;
          i_wr = l_ver;
          i_seq = {SFH_SEQ_W{1'b0}};
          i_kind = SFH_RK_CORRECTION;
        end else begin
          // a chain the scan emptied up to the rejected rows stays empty
          st_we = 1'b1;
          st_cv = l_cv && b_cv && !head_in_bad;
          ptr_we = 1'b1;
          ptr_tail = b_tail;
        end
      end
    end else if (l_take && s1_marker) begin
      case (mk_kind)
        SFH_MK_FRAME_END: begin
          frame_end   = 1'b1;
          frame_clear = !(mk_cut && !mk_good);
          if (mk_cut) begin
            issue = 1'b1;
            op = SFH_FVOP_MARK;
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
            op = SFH_FVOP_MARK;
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
            op = SFH_FVOP_MARK;
            i_sym = {SFH_SYM_W{1'b0}};
            i_seq = mk_seq;
            i_price = mk_low[SFH_PRICE_W-1:0];
            i_size = {
              {(SFH_QTY_W + SFH_PRICE_W - SFH_MK_SPAN_W) {1'b0}},
              mk_low[SFH_MK_SPAN_W-1:SFH_PRICE_W]
            };
            i_kind = SFH_RK_LOST;
          end
        end
        SFH_MK_SESSION: begin
          session = 1'b1;
          make_stale = 1'b1;
          flush = 1'b1;
          issue = 1'b1;
          op = SFH_FVOP_MARK;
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
          op = SFH_FVOP_SNAP;
          i_kind = SFH_RK_RESTORE;
          st_we = 1'b1;
          st_new = SFH_SST_RESTORING;
          st_prov = 1'b0;
        end
      end else if (s1_noop) begin
        commit_inc   = s1_class == SFH_CLASS_FILL && at_commit;
        scan_to_fill = s1_class == SFH_CLASS_FILL && !at_commit;
      end else begin
        case (s1_class)
          SFH_CLASS_PROV: begin
            cut_set = 1'b1;
            if (l_clean) begin
              issue = 1'b1;
              i_rd = l_prov ? !l_ver : l_ver;
              i_wr = !l_ver;
              i_kind = SFH_RK_MSG_PROVISIONAL;
              i_hedge = SFH_HEDGE_HOLD;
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
              i_hedge = SFH_HEDGE_NOW;
            end
`ifndef SFH_NO_SPEC
            if (!l_clean && !l_stale) begin
              do_append = 1'b1;
            end
`endif
          end
          SFH_CLASS_POST: begin
`ifdef SFH_NO_SPEC
            // logged only, and the scan applies it after the fill
            st_we  = l_clean;
            st_new = SFH_SST_POISONED;
`else
            if (l_clean || l_spec) begin
              issue = 1'b1;
              i_rd = l_spec ? !l_ver : l_ver;
              i_wr = !l_ver;
              i_kind = SFH_RK_MSG_SPECULATIVE;
              i_hedge = SFH_HEDGE_SUPPRESS;
              st_new = SFH_SST_SPEC;
            end
            do_append = !l_stale;
`endif
          end
          default: begin
            if (at_commit && (l_clean || l_spec || l_st == SFH_SST_POISONED)) begin
              issue = 1'b1;
              i_hedge = SFH_HEDGE_SUPPRESS;
              commit_inc = 1'b1;
              st_we = l_spec;
              st_new = SFH_SST_POISONED;
            end else begin
              scan_to_fill = 1'b1;
              st_we = !l_stale && l_st != SFH_SST_RESTORING;
              st_new = SFH_SST_POISONED;
            end
          end
        endcase
      end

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
    end else if (r_take) begin
      r_pop = 1'b1;
      st_sym = rp_sym;
      st_new = r_st;
      st_ver = r_ver;
      st_prov = 1'b0;
      st_cv = r_cv;
      ptr_sym = rp_sym;
      ptr_head = r_head;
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
      i_hedge = SFH_HEDGE_SUPPRESS;
      case (rp_src)
        SFH_SPC_SRC_SCAN: begin
          // a read ahead of a scan pointer that moved is dropped, and below C only restoring
          // symbols are applied
          if (rp_at_scan) begin
            scan_inc   = scan_behind;
            commit_inc = !scan_behind;
            if ((scan_behind ? r_restoring : r_replayable) && !rp_noop) begin
              issue = 1'b1;
              evt_replayed = 1'b1;
              if (r_cv && r_head == rp_slot) begin
                if (r_tail == rp_slot) begin
                  st_we = 1'b1;
                  st_cv = 1'b0;
                end else begin
                  ptr_we   = 1'b1;
                  ptr_head = rp_link;
                end
              end
            end
          end
        end
        SFH_SPC_SRC_START: begin
          if (r_lagging && r_cv) begin
            ctx_op = SFH_SPC_CTX_HEAD;
          end else begin
            ctx_op = SFH_SPC_CTX_FREE;
            wk_clr = 1'b1;
          end
        end
        SFH_SPC_SRC_ROW: begin
          if (!r_lagging) begin
            ctx_op = SFH_SPC_CTX_FREE;
            wk_clr = 1'b1;
          end else if (rp_beyond_gap) begin
            // rows below the gap become committed, the rest waits for the scan and a new walk
            ctx_op = SFH_SPC_CTX_FREE;
            wk_clr = 1'b1;
            st_we = 1'b1;
            st_new = SFH_SST_POISONED;
            st_ver = rp_built ? !r_ver : r_ver;
            ptr_we = 1'b1;
            ptr_head = rp_slot;
            if (rp_built) begin
              evt_walk = 1'b1;
              issue = 1'b1;
              op = SFH_FVOP_READ;
              i_rd = !r_ver;
              i_wr = !r_ver;
              i_seq = rp_last_seq;
              i_kind = SFH_RK_SYM_COMMIT;
              i_hedge = SFH_HEDGE_NOW;
            end
          end else begin
            issue = 1'b1;
            evt_replayed = 1'b1;
            i_rd = rp_built ? !r_ver : r_ver;
            i_wr = !r_ver;
            i_kind = SFH_RK_MSG_REPLAY;
            ctx_op = SFH_SPC_CTX_ROW;
          end
        end
        SFH_SPC_SRC_FIN: begin
          if (!r_lagging) begin
            ctx_op = SFH_SPC_CTX_FREE;
            wk_clr = 1'b1;
          end else if (r_tail == rp_slot) begin
            ctx_op = SFH_SPC_CTX_FREE;
            wk_clr = 1'b1;
            evt_walk = 1'b1;
            st_we = 1'b1;
            st_new = SFH_SST_CLEAN;
            st_ver = !r_ver;
            st_cv = 1'b0;
            issue = 1'b1;
            op = SFH_FVOP_READ;
            i_rd = !r_ver;
            i_wr = !r_ver;
            i_kind = SFH_RK_SYM_COMMIT;
            i_hedge = SFH_HEDGE_NOW;
          end
        end
        default: ;
      endcase
    end else if (end_take) begin
      scan_end   = 1'b1;
      commit_end = 1'b1;
    end
  end

endmodule
