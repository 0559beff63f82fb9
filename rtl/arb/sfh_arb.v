module sfh_arb (
    input wire clk,
    input wire rst_n,

    input  wire         a_hd_valid,
    input  wire         a_hd_snapshot,
    input  wire [ 63:0] a_hd_session,
    input  wire [ 63:0] a_hd_first,
    input  wire [ 15:0] a_hd_count,
    input  wire [ 10:0] a_hd_bytes,
    input  wire [  8:0] a_hd_start,
    input  wire [  6:0] a_hd_avail,
    input  wire         a_hd_done,
    input  wire         a_hd_good,
    output wire         a_hd_pop,
    output wire         a_rd_en,
    output wire [  8:0] a_rd_addr,
    input  wire [127:0] a_rd_data,

    input  wire         b_hd_valid,
    input  wire         b_hd_snapshot,
    input  wire [ 63:0] b_hd_session,
    input  wire [ 63:0] b_hd_first,
    input  wire [ 15:0] b_hd_count,
    input  wire [ 10:0] b_hd_bytes,
    input  wire [  8:0] b_hd_start,
    input  wire [  6:0] b_hd_avail,
    input  wire         b_hd_done,
    input  wire         b_hd_good,
    output wire         b_hd_pop,
    output wire         b_rd_en,
    output wire [  8:0] b_rd_addr,
    input  wire [127:0] b_rd_data,

    input  wire         r_hd_valid,
    input  wire         r_hd_snapshot,
    input  wire [ 63:0] r_hd_session,
    input  wire [ 63:0] r_hd_first,
    input  wire [ 15:0] r_hd_count,
    input  wire [ 10:0] r_hd_bytes,
    input  wire [  8:0] r_hd_start,
    input  wire [  6:0] r_hd_avail,
    input  wire         r_hd_done,
    input  wire         r_hd_good,
    output wire         r_hd_pop,
    output wire         r_rd_en,
    output wire [  8:0] r_rd_addr,
    input  wire [127:0] r_rd_data,

    output wire         frm_valid,
    input  wire         frm_ready,
    output wire         frm_marker,
    output wire         frm_first,
    output wire         frm_last,
    output wire [127:0] frm_data,
    output wire [  4:0] frm_bytes,
    output wire [  1:0] frm_line,
    output wire [ 63:0] frm_first_seq,
    output wire [ 15:0] frm_count,
    output wire [184:0] frm_keep,

    output wire [159:0] m_gap_tdata,
    output wire         m_gap_tvalid,
    input  wire         m_gap_tready,

    input wire        cfg_enable,
    input wire [15:0] cfg_bwait,
    input wire [23:0] cfg_req_timeout,
    input wire [ 3:0] cfg_retry_limit,
    input wire        sweep_done,

    input wire [63:0] spc_commit,
    input wire        spc_walks_pending,
    input wire [63:0] spc_walk_low,

    output wire         gap_active,
    output wire [ 63:0] arb_expected,
    output wire [ 63:0] arb_session,
    output wire         arb_session_valid,
    output wire [  2:0] arb_open_gaps,
    output wire [255:0] arb_lost_first,
    output wire [255:0] arb_lost_last,
    output wire [ 47:0] line_evt,
    output wire [ 15:0] block_evt
);

  `include "sfh_params.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_XFER = 2'd1;
  localparam [1:0] ST_END = 2'd2;

  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;
  localparam integer OUT_W = 3 + SFH_WORD_BYTES_W + SFH_WORD_W;
  localparam integer OUT_DATA_LSB = 0;
  localparam integer OUT_BYTES_LSB = SFH_WORD_W;
  localparam integer OUT_LAST_BIT = SFH_WORD_W + SFH_WORD_BYTES_W;
  localparam integer OUT_FIRST_BIT = OUT_LAST_BIT + 1;
  localparam integer OUT_MARKER_BIT = OUT_LAST_BIT + 2;

  localparam [SFH_SEQ_W-1:0] WINDOW = {{(SFH_SEQ_W - 32) {1'b0}}, SFH_REPLAY_DEPTH};
  localparam [SFH_SEQ_W-1:0] ONE = 1;

  integer g;
  integer s;

  // line bundles
  wire [SFH_NUM_LINES-1:0] hd_valid = {r_hd_valid, b_hd_valid, a_hd_valid};
  wire [SFH_NUM_LINES-1:0] hd_snapshot = {r_hd_snapshot, b_hd_snapshot, a_hd_snapshot};
  wire [SFH_NUM_LINES-1:0] hd_done = {r_hd_done, b_hd_done, a_hd_done};
  wire [SFH_NUM_LINES-1:0] hd_good = {r_hd_good, b_hd_good, a_hd_good};
  wire [SFH_NUM_LINES*SFH_FRAME_WORDS_W-1:0] hd_avail = {r_hd_avail, b_hd_avail, a_hd_avail};
  wire [SFH_NUM_LINES*SFH_WORD_W-1:0] rd_data = {r_rd_data, b_rd_data, a_rd_data};

  // sequence state
  reg [SFH_SEQ_W-1:0] expected_q;
  reg [SFH_SESSION_W-1:0] session_q;
  reg session_valid_q;
  reg [SFH_NUM_LOST_KEPT*SFH_SESSION_W-1:0] retired_q;
  reg [SFH_NUM_LOST_KEPT-1:0] retired_valid_q;
  reg dropped_valid_q;
  reg [SFH_SEQ_W-1:0] dropped_end_q;
  reg [SFH_NUM_LINES-1:0] force_q;
  reg session_mark_q;
  reg [SFH_SEQ_W-1:0] session_first_q;
  reg [SFH_SEQ_W-1:0] spc_base_q;
  reg [SFH_SEQ_W-1:0] spc_lim_q;

  // frame in flight
  reg [1:0] state_q;
  reg ctx_cut_q;
  reg [SFH_LINE_W-1:0] ctx_line_q;
  reg [SFH_SEQ_W-1:0] ctx_first_q;
  reg [SFH_COUNT_W-1:0] ctx_count_q;
  reg [SFH_KEEP_W-1:0] ctx_keep_q;
  reg [SFH_FIFO_ADDR_W-1:0] ctx_start_q;
  reg [SFH_FRAME_WORDS_W-1:0] ctx_words_q;
  reg [SFH_WORD_BYTES_W-1:0] ctx_last_bytes_q;
  reg [SFH_SEQ_W-1:0] ctx_rollback_q;
  reg [SFH_SEQ_W-1:0] ctx_fend_q;
  reg [SFH_NUM_GAPS-1:0] ctx_fill_q;
  reg [SFH_NUM_GAPS-1:0] ctx_front_q;
  reg [SFH_NUM_GAPS-1:0] ctx_back_q;
  reg [SFH_FRAME_WORDS_W-1:0] idx_q;
  reg [SFH_COUNT_W-1:0] kept_q;

  // issue stage and output queue
  reg issue_valid_q;
  reg issue_marker_q;
  reg [SFH_LINE_W-1:0] issue_line_q;
  reg issue_first_q;
  reg issue_last_q;
  reg [SFH_WORD_BYTES_W-1:0] issue_bytes_q;
  reg [SFH_MARKER_W-1:0] issue_mark_q;
  reg [2:0] words_out_q;

  // select and classify
  wire invalidate;
  wire [SFH_NUM_LINES-1:0] pop;

  wire sel_valid;
  wire [1:0] sel_line;
  wire sel_snapshot;
  wire [SFH_SESSION_W-1:0] sel_session;
  wire [SFH_SEQ_W-1:0] sel_first;
  wire [SFH_COUNT_W-1:0] sel_count;
  wire [SFH_SEQ_W-1:0] sel_fend;
  wire [SFH_FRAME_WORDS_W-1:0] sel_words;
  wire [SFH_WORD_BYTES_W-1:0] sel_last_bytes;
  wire [SFH_FIFO_ADDR_W-1:0] sel_start;
  wire sel_done;
  wire sel_good;
  wire sel_sess_cur;
  wire sel_sess_ret;
  wire sel_cont;
  wire sel_f_gt_e;
  wire sel_e_big;
  wire [SFH_MSG_INDEX_W-1:0] sel_e_lo;
  wire [SFH_NUM_GAPS-1:0] sel_gf_neg;
  wire [SFH_NUM_GAPS-1:0] sel_gf_big;
  wire [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] sel_gf_lo;
  wire [SFH_NUM_GAPS-1:0] sel_ge_neg;
  wire [SFH_NUM_GAPS-1:0] sel_ge_big;
  wire [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] sel_ge_lo;
  wire [SFH_NUM_GAPS-1:0] sel_over_lim;
  wire sel_over_spc;
  wire sel_dropped_gt;
  wire sel_lost_hit;

  // gap table
  wire gap_open_held;
  wire [SFH_SEQ_W-1:0] open_end;
  wire gap_held_close;
  wire gap_expire;
  wire gap_fill_apply;
  wire gap_kill_oldest;
  wire gap_kill_all;
  wire [SFH_NUM_GAPS-1:0] gap_freeze;
  wire report_take;
  wire report_valid;
  wire [SFH_GAP_ID_W-1:0] report_id;
  wire [SFH_GAP_STATE_W-1:0] report_state;
  wire [SFH_SEQ_W-1:0] report_first;
  wire [SFH_COUNT_W-1:0] report_count;
  wire [SFH_NUM_GAPS*SFH_GAP_STATE_W-1:0] gap_state;
  wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_first;
  wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_end;
  wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_lim;
  wire [SFH_NUM_GAPS*SFH_GAP_ID_W-1:0] gap_rank;
  wire real_open;
  wire held_open;
  wire [SFH_SEQ_W-1:0] held_end;
  wire held_expired;
  wire free_avail;
  wire [2:0] open_count;
  wire lost_push_ext;
  wire [SFH_SEQ_W-1:0] lost_ext_last;
  wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] lost_first;
  wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] lost_last;
  wire [SFH_NUM_LOST_KEPT-1:0] lost_valid;
  wire gap_changed;
  wire evt_requests;
  wire evt_retries;
  wire evt_lost;

  sfh_arb_sel u_sel (
      .clk           (clk),
      .rst_n         (rst_n),
      .invalidate    (invalidate),
      .pop           (pop),
      .hd_valid      (hd_valid),
      .hd_snapshot   (hd_snapshot),
      .hd_session    ({r_hd_session, b_hd_session, a_hd_session}),
      .hd_first      ({r_hd_first, b_hd_first, a_hd_first}),
      .hd_count      ({r_hd_count, b_hd_count, a_hd_count}),
      .hd_bytes      ({r_hd_bytes, b_hd_bytes, a_hd_bytes}),
      .hd_start      ({r_hd_start, b_hd_start, a_hd_start}),
      .hd_done       (hd_done),
      .hd_good       (hd_good),
      .expected      (expected_q),
      .session       (session_q),
      .session_valid (session_valid_q),
      .retired       (retired_q),
      .retired_valid (retired_valid_q),
      .real_open     (real_open),
      .held_open     (held_open),
      .force_verified(force_q),
      .gap_first     (gap_first),
      .gap_end       (gap_end),
      .gap_lim       (gap_lim),
      .lost_first    (lost_first),
      .lost_last     (lost_last),
      .lost_valid    (lost_valid),
      .spc_lim       (spc_lim_q),
      .dropped_end   (dropped_end_q),
      .sel_valid     (sel_valid),
      .sel_line      (sel_line),
      .sel_snapshot  (sel_snapshot),
      .sel_session   (sel_session),
      .sel_first     (sel_first),
      .sel_count     (sel_count),
      .sel_fend      (sel_fend),
      .sel_words     (sel_words),
      .sel_last_bytes(sel_last_bytes),
      .sel_start     (sel_start),
      .sel_done      (sel_done),
      .sel_good      (sel_good),
      .sel_sess_cur  (sel_sess_cur),
      .sel_sess_ret  (sel_sess_ret),
      .sel_cont      (sel_cont),
      .sel_f_gt_e    (sel_f_gt_e),
      .sel_e_big     (sel_e_big),
      .sel_e_lo      (sel_e_lo),
      .sel_gf_neg    (sel_gf_neg),
      .sel_gf_big    (sel_gf_big),
      .sel_gf_lo     (sel_gf_lo),
      .sel_ge_neg    (sel_ge_neg),
      .sel_ge_big    (sel_ge_big),
      .sel_ge_lo     (sel_ge_lo),
      .sel_over_lim  (sel_over_lim),
      .sel_over_spc  (sel_over_spc),
      .sel_dropped_gt(sel_dropped_gt),
      .sel_lost_hit  (sel_lost_hit)
  );

  sfh_arb_gaps u_gaps (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_bwait      (cfg_bwait),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_retry_limit(cfg_retry_limit),
      .session        (session_q),
      .expected       (expected_q),
      .open_held      (gap_open_held),
      .open_end       (open_end),
      .held_close     (gap_held_close),
      .expire         (gap_expire),
      .fill_apply     (gap_fill_apply),
      .fill_mask      (ctx_fill_q),
      .fill_front     (ctx_front_q),
      .fill_back      (ctx_back_q),
      .fill_first     (ctx_first_q),
      .fill_fend      (ctx_fend_q),
      .kill_oldest    (gap_kill_oldest),
      .kill_all       (gap_kill_all),
      .freeze         (gap_freeze),
      .report_take    (report_take),
      .report_valid   (report_valid),
      .report_id      (report_id),
      .report_state   (report_state),
      .report_first   (report_first),
      .report_count   (report_count),
      .gap_state      (gap_state),
      .gap_first      (gap_first),
      .gap_end        (gap_end),
      .gap_lim        (gap_lim),
      .gap_rank       (gap_rank),
      .real_open      (real_open),
      .held_open      (held_open),
      .held_end       (held_end),
      .held_expired   (held_expired),
      .free_avail     (free_avail),
      .open_count     (open_count),
      .m_gap_tdata    (m_gap_tdata),
      .m_gap_tvalid   (m_gap_tvalid),
      .m_gap_tready   (m_gap_tready),
      .lost_push_ext  (lost_push_ext),
      .lost_ext_first ({SFH_SEQ_W{1'b0}}),
      .lost_ext_last  (lost_ext_last),
      .lost_first     (lost_first),
      .lost_last      (lost_last),
      .lost_valid     (lost_valid),
      .changed        (gap_changed),
      .evt_requests   (evt_requests),
      .evt_retries    (evt_retries),
      .evt_lost       (evt_lost)
  );

  // keep intervals of the selected frame
  reg [SFH_MSG_INDEX_W-1:0] fill_lo[0:SFH_NUM_GAPS-1];
  reg [SFH_MSG_INDEX_W-1:0] fill_hi[0:SFH_NUM_GAPS-1];
  reg [SFH_NUM_GAPS-1:0] is_real;
  reg [SFH_NUM_GAPS-1:0] fill_hit;
  reg [SFH_NUM_GAPS-1:0] fill_front;
  reg [SFH_NUM_GAPS-1:0] fill_back;
  reg [SFH_NUM_GAPS-1:0] fill_split;
  reg [SFH_NUM_GAPS-1:0] fill_keep;
  reg [SFH_KEEP_W-1:0] keep_frame;
  reg [SFH_CLASS_W-1:0] beyond_class;
  reg has_beyond;
  reg split_blocked;
  reg over_arch;

  always @(*) begin
    has_beyond = !sel_f_gt_e && !sel_e_big && (sel_e_lo < sel_count);
    beyond_class = sel_cont ? SFH_CLASS_PROV : (real_open ? SFH_CLASS_POST : SFH_CLASS_LIVE);
    split_blocked = 1'b0;
    over_arch = 1'b0;
    for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
      is_real[g] = gap_state[g*SFH_GAP_STATE_W+:SFH_GAP_STATE_W] == SFH_GAP_REAL;
      fill_lo[g] = sel_gf_neg[g] ? {SFH_MSG_INDEX_W{1'b0}} :
          (sel_gf_big[g] || sel_gf_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] >= sel_count) ?
          sel_count : sel_gf_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W];
      fill_hi[g] = sel_ge_neg[g] ? {SFH_MSG_INDEX_W{1'b0}} :
          (sel_ge_big[g] || sel_ge_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] >= sel_count) ?
          sel_count : sel_ge_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W];
      fill_hit[g] = is_real[g] && (fill_lo[g] < fill_hi[g]);
      fill_front[g] = !sel_gf_neg[g];
      fill_back[g] = sel_ge_neg[g] || (!sel_ge_big[g] &&
          sel_ge_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] <= sel_count);
      fill_split[g] = fill_hit[g] && !fill_front[g] && !fill_back[g];
      fill_keep[g] = fill_hit[g] && (!fill_split[g] || free_avail);
      if (fill_hit[g] && fill_split[g] && !free_avail) begin
        split_blocked = 1'b1;
      end
      if (is_real[g] && sel_over_lim[g]) begin
        over_arch = 1'b1;
      end
    end

    // fills in sequence order, then the part at and beyond expected
    keep_frame = {SFH_KEEP_W{1'b0}};
    for (s = 0; s < SFH_NUM_GAPS; s = s + 1) begin
      for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
        if (fill_keep[g] && gap_rank[g*SFH_GAP_ID_W+:SFH_GAP_ID_W] == s[SFH_GAP_ID_W-1:0]) begin
          keep_frame[s*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W] = fill_lo[g];
          keep_frame[s*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W] = fill_hi[g];
          keep_frame[s*SFH_KEEP_IV_W+SFH_KIV_CLASS_LSB+:SFH_CLASS_W]  = SFH_CLASS_FILL;
          keep_frame[s*SFH_KEEP_IV_W+SFH_KIV_GAP_LSB+:SFH_GAP_ID_W]   = g[SFH_GAP_ID_W-1:0];
        end
      end
    end
    if (has_beyond) begin
      keep_frame[SFH_NUM_GAPS*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W] = sel_e_lo;
      keep_frame[SFH_NUM_GAPS*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W] = sel_count;
      keep_frame[SFH_NUM_GAPS*SFH_KEEP_IV_W+SFH_KIV_CLASS_LSB+:SFH_CLASS_W]  = beyond_class;
    end
  end

  wire [SFH_KEEP_W-1:0] keep_whole_snap = {
    {(SFH_KEEP_W - SFH_KEEP_IV_W) {1'b0}}, {SFH_GAP_ID_W{1'b0}}, SFH_CLASS_SNAP, sel_count, 16'd0
  };
  wire [SFH_KEEP_W-1:0] keep_whole_live = {
    {SFH_GAP_ID_W{1'b0}}, SFH_CLASS_LIVE, sel_count, 16'd0, {(SFH_KEEP_W - SFH_KEEP_IV_W) {1'b0}}
  };

  // idle actions ahead of any frame decision
  wire idle = state_q == ST_IDLE;
  wire held_close_now = idle && held_open && (expected_q >= held_end);
  wire expire_now = idle && held_open && !held_close_now && held_expired;
  wire dropped_passed = dropped_valid_q && (expected_q >= dropped_end_q);
  wire dropped_open_now = idle && dropped_valid_q && !dropped_passed && !held_open && free_avail;
  wire decide = idle && sel_valid && sweep_done && !held_close_now && !expire_now &&
      !dropped_open_now;
  wire out_clear = words_out_q == 3'd0;
  wire is_recovery = sel_line == SFH_LINE_R;
  wire kept_any = (|fill_keep) || has_beyond;
  wire cut_ok = sel_cont && !sel_over_spc;

  // frame decision
  reg d_pop;
  reg d_dispatch;
  reg d_cut;
  reg d_snap;
  reg d_session;
  reg d_open;
  reg d_no_entry;
  reg d_kill;
  reg d_duplicate;
  reg d_retired;
  reg d_dropped;
  reg d_late;

  always @(*) begin
    d_pop = 1'b0;
    d_dispatch = 1'b0;
    d_cut = 1'b0;
    d_snap = 1'b0;
    d_session = 1'b0;
    d_open = 1'b0;
    d_no_entry = 1'b0;
    d_kill = 1'b0;
    d_duplicate = 1'b0;
    d_retired = 1'b0;
    d_dropped = 1'b0;
    d_late = 1'b0;
    if (decide) begin
      if (sel_done && !sel_good) begin
        d_pop = 1'b1;
      end else if (sel_count == {SFH_COUNT_W{1'b0}}) begin
        d_pop = sel_done;
      end else if (sel_sess_cur) begin
        if (sel_snapshot) begin
          d_dispatch = sel_done && out_clear;
          d_snap = 1'b1;
        end else if (sel_f_gt_e) begin
          if (sel_done && !held_open) begin
            if (free_avail) begin
              d_open = 1'b1;
            end else begin
              d_pop = 1'b1;
              d_no_entry = 1'b1;
              d_dropped = 1'b1;
            end
          end
        end else if (cut_ok) begin
          d_dispatch = out_clear;
          d_cut = 1'b1;
        end else if (sel_done) begin
          if (!kept_any) begin
            d_pop = 1'b1;
            if (split_blocked) begin
              d_no_entry = 1'b1;
              d_dropped  = 1'b1;
            end else if (is_recovery && sel_lost_hit) begin
              d_late = 1'b1;
              d_dropped = 1'b1;
            end else begin
              d_duplicate = 1'b1;
            end
          end else if (has_beyond && over_arch) begin
            d_kill = 1'b1;
          end else if (has_beyond && sel_over_spc) begin
            d_pop = 1'b1;
            d_dropped = 1'b1;
          end else begin
            d_dispatch = out_clear;
          end
        end
      end else if (sel_sess_ret) begin
        if (sel_done) begin
          d_pop = 1'b1;
          d_retired = 1'b1;
          d_late = is_recovery;
        end
      end else if (sel_done) begin
        if (!is_recovery && !sel_snapshot) begin
          d_dispatch = out_clear;
          d_session  = 1'b1;
        end else begin
          d_pop = 1'b1;
          d_dropped = 1'b1;
          d_late = is_recovery && !sel_snapshot;
        end
      end
    end
  end

  wire session_change = d_dispatch && d_session && session_valid_q;

  // live status of the line in flight
  wire [SFH_FRAME_WORDS_W-1:0] ctx_avail = hd_avail[ctx_line_q*SFH_FRAME_WORDS_W+:SFH_FRAME_WORDS_W];
  wire ctx_done = hd_done[ctx_line_q];
  wire ctx_good = hd_good[ctx_line_q];
  wire cut_bad_now = ctx_cut_q && ctx_done && !ctx_good;

  // issue slot, markers first
  wire [OUT_ADDR_W:0] out_count;
  wire out_empty;
  wire [OUT_ADDR_W:0] out_slots = OUT_DEPTH[OUT_ADDR_W:0] - out_count;
  wire credit = out_slots > {{OUT_ADDR_W{1'b0}}, issue_valid_q};
  wire mark_block = report_valid || session_mark_q;
  assign report_take = credit && report_valid;
  wire issue_session = credit && !report_valid && session_mark_q;
  wire word_avail = !ctx_cut_q || (idx_q < ctx_avail);
  wire issue_word = credit && !mark_block && (state_q == ST_XFER) &&
      (ctx_words_q != {SFH_FRAME_WORDS_W{1'b0}}) && word_avail;
  wire issue_end = credit && !mark_block && (state_q == ST_END) && (!ctx_cut_q || ctx_done);
  wire issue_any = report_take || issue_session || issue_word || issue_end;
  wire last_word = idx_q == ctx_words_q - {{(SFH_FRAME_WORDS_W - 1) {1'b0}}, 1'b1};
  wire end_good = !ctx_cut_q || ctx_good;

  // a bad cut-through frame still sends the words already written, so that each message it
  // holds is applied and then corrected, and it stops at the first word never written
  wire cut_stop = cut_bad_now && !word_avail;

  assign gap_open_held = d_open || dropped_open_now;
  assign open_end = dropped_open_now ? dropped_end_q : sel_first;
  assign gap_held_close = held_close_now;
  assign gap_expire = expire_now;
  assign gap_fill_apply = issue_end && !ctx_cut_q && (|ctx_fill_q);
  assign gap_kill_oldest = d_kill;
  assign gap_kill_all = session_change;
  assign gap_freeze = (idle ? {SFH_NUM_GAPS{1'b0}} : ctx_fill_q) |
      (d_dispatch ? fill_keep : {SFH_NUM_GAPS{1'b0}});

  wire [SFH_NUM_LINES-1:0] pop_decide = d_pop ? (3'b001 << sel_line) : 3'b000;
  wire [SFH_NUM_LINES-1:0] pop_end = issue_end ? (3'b001 << ctx_line_q) : 3'b000;
  assign pop = pop_decide | pop_end;
  assign a_hd_pop = pop[SFH_LINE_A];
  assign b_hd_pop = pop[SFH_LINE_B];
  assign r_hd_pop = pop[SFH_LINE_R];

  assign invalidate = (|pop) || d_dispatch || d_open || d_kill || dropped_open_now ||
      held_close_now || expire_now || dropped_passed || gap_changed || issue_end;

  // frame reads
  wire [SFH_FIFO_ADDR_W-1:0] word_addr = ctx_start_q + {{(SFH_FIFO_ADDR_W - SFH_FRAME_WORDS_W) {1'b0}}, idx_q};
  assign a_rd_en   = issue_word && (ctx_line_q == SFH_LINE_A);
  assign b_rd_en   = issue_word && (ctx_line_q == SFH_LINE_B);
  assign r_rd_en   = issue_word && (ctx_line_q == SFH_LINE_R);
  assign a_rd_addr = word_addr;
  assign b_rd_addr = word_addr;
  assign r_rd_addr = word_addr;

  // markers
  reg [SFH_MARKER_W-1:0] mark;

  always @(*) begin
    mark = {SFH_MARKER_W{1'b0}};
    if (report_take) begin
      mark[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] = SFH_MK_GAP_SET;
      mark[SFH_MK_GAP_ID_LSB+:SFH_GAP_ID_W] = report_id;
      mark[SFH_MK_GAP_STATE_LSB+:SFH_GAP_STATE_W] = report_state;
      mark[SFH_MK_COUNT_LSB+:SFH_COUNT_W] = report_count;
      mark[SFH_MK_SEQ_LSB+:SFH_SEQ_W] = report_first;
    end else if (issue_session) begin
      mark[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] = SFH_MK_SESSION;
      mark[SFH_MK_COUNT_LSB+:SFH_FV_W] = session_first_q[SFH_FV_W-1:0];
      mark[SFH_MK_SEQ_LSB+:SFH_SESSION_W] = session_q;
    end else begin
      mark[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] = SFH_MK_FRAME_END;
      mark[SFH_MK_GOOD_BIT] = end_good;
      mark[SFH_MK_CUT_BIT] = ctx_cut_q;
      mark[SFH_MK_LINE_LSB+:SFH_LINE_W] = ctx_line_q;
      mark[SFH_MK_COUNT_LSB+:SFH_COUNT_W] = kept_q;
      mark[SFH_MK_SEQ_LSB+:SFH_SEQ_W] = end_good ? expected_q : ctx_rollback_q;
    end
  end

  // everything before the first message of a new session is one lost interval
  assign lost_push_ext = issue_session && (session_first_q != {SFH_SEQ_W{1'b0}});
  assign lost_ext_last = session_first_q - ONE;

  // sequence state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= {SFH_SEQ_W{1'b0}};
      session_q <= {SFH_SESSION_W{1'b0}};
      session_valid_q <= 1'b0;
      retired_q <= {(SFH_NUM_LOST_KEPT * SFH_SESSION_W) {1'b0}};
      retired_valid_q <= {SFH_NUM_LOST_KEPT{1'b0}};
      dropped_valid_q <= 1'b0;
      dropped_end_q <= {SFH_SEQ_W{1'b0}};
      force_q <= {SFH_NUM_LINES{1'b0}};
      session_mark_q <= 1'b0;
      session_first_q <= {SFH_SEQ_W{1'b0}};
    end else begin
      if (expire_now) begin
        expected_q <= held_end;
      end
      if (issue_end && !end_good) begin
        expected_q <= ctx_rollback_q;
      end
      if (d_dispatch && (d_session || (!d_snap && has_beyond))) begin
        expected_q <= sel_fend;
      end

      if (dropped_passed) begin
        dropped_valid_q <= 1'b0;
      end
      if (d_no_entry && !split_blocked) begin
        dropped_valid_q <= 1'b1;
        if (!dropped_valid_q || dropped_passed || sel_dropped_gt) begin
          dropped_end_q <= sel_fend;
        end
      end

      force_q <= force_q & ~pop;
      if (d_kill) begin
        force_q[sel_line] <= 1'b1;
      end

      if (issue_session) begin
        session_mark_q <= 1'b0;
      end

      if (d_dispatch && d_session) begin
        session_q <= sel_session;
        session_valid_q <= 1'b1;
        session_first_q <= sel_first;
        if (session_valid_q) begin
          retired_q <= {retired_q[(SFH_NUM_LOST_KEPT-1)*SFH_SESSION_W-1:0], session_q};
          retired_valid_q <= {retired_valid_q[SFH_NUM_LOST_KEPT-2:0], 1'b1};
          session_mark_q <= 1'b1;
          dropped_valid_q <= 1'b0;
        end
      end
    end
  end

  // window base, two cycles behind the speculation controller
  always @(posedge clk) begin
    spc_base_q <= (spc_walk_low < spc_commit) ? spc_walk_low : spc_commit;
    spc_lim_q  <= spc_base_q + WINDOW;
  end

  // frame in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ctx_cut_q <= 1'b0;
      ctx_line_q <= SFH_LINE_A;
      ctx_fill_q <= {SFH_NUM_GAPS{1'b0}};
      idx_q <= {SFH_FRAME_WORDS_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (d_dispatch) begin
            state_q <= ST_XFER;
            ctx_cut_q <= d_cut;
            ctx_line_q <= sel_line;
            ctx_fill_q <= (d_snap || d_session) ? {SFH_NUM_GAPS{1'b0}} : fill_keep;
            idx_q <= {SFH_FRAME_WORDS_W{1'b0}};
          end
        end
        ST_XFER: begin
          if (cut_stop || ctx_words_q == {SFH_FRAME_WORDS_W{1'b0}}) begin
            state_q <= ST_END;
          end else if (issue_word) begin
            idx_q <= idx_q + {{(SFH_FRAME_WORDS_W - 1) {1'b0}}, 1'b1};
            if (last_word) begin
              state_q <= ST_END;
            end
          end
        end
        default: begin
          if (issue_end) begin
            state_q <= ST_IDLE;
            ctx_fill_q <= {SFH_NUM_GAPS{1'b0}};
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (d_dispatch) begin
      ctx_first_q <= sel_first;
      ctx_count_q <= sel_count;
      ctx_keep_q <= d_snap ? keep_whole_snap : (d_session ? keep_whole_live : keep_frame);
      ctx_start_q <= sel_start;
      ctx_words_q <= sel_words;
      ctx_last_bytes_q <= sel_last_bytes;
      ctx_rollback_q <= expected_q;
      ctx_fend_q <= sel_fend;
      ctx_front_q <= fill_front;
      ctx_back_q <= fill_back;
    end
  end

  // kept messages of the frame in flight
  reg [SFH_COUNT_W-1:0] kept_sum;

  always @(*) begin
    kept_sum = {SFH_COUNT_W{1'b0}};
    for (s = 0; s < SFH_KEEP_INTERVALS; s = s + 1) begin
      kept_sum = kept_sum + ctx_keep_q[s*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W] -
          ctx_keep_q[s*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W];
    end
  end

  always @(posedge clk) begin
    kept_q <= kept_sum;
  end

  // issue stage, one cycle to meet the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      words_out_q   <= 3'd0;
    end else begin
      issue_valid_q <= issue_any;
      words_out_q <= words_out_q + {2'd0, issue_word} -
          {2'd0, frm_valid && frm_ready && !frm_marker};
    end
  end

  always @(posedge clk) begin
    issue_marker_q <= !issue_word;
    issue_line_q <= ctx_line_q;
    issue_first_q <= issue_word && (idx_q == {SFH_FRAME_WORDS_W{1'b0}});
    issue_last_q <= issue_word && last_word;
    issue_bytes_q <= (issue_word && last_word) ? ctx_last_bytes_q :
        (issue_word ? SFH_WORD_BYTES[SFH_WORD_BYTES_W-1:0] : {SFH_WORD_BYTES_W{1'b0}});
    issue_mark_q <= mark;
  end

  wire [SFH_WORD_W-1:0] read_word = rd_data[issue_line_q*SFH_WORD_W+:SFH_WORD_W];
  wire [OUT_W-1:0] out_push_data = {
    issue_marker_q,
    issue_first_q,
    issue_last_q,
    issue_bytes_q,
    issue_marker_q ? issue_mark_q : read_word
  };
  wire [OUT_W-1:0] out_head;

  sfh_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue_valid_q),
      .push_data(out_push_data),
      .pop      (frm_valid && frm_ready),
      .head     (out_head),
      .empty    (out_empty),
      .full     (),
      .count    (out_count)
  );

  assign frm_valid = !out_empty;
  assign frm_marker = out_head[OUT_MARKER_BIT];
  assign frm_first = out_head[OUT_FIRST_BIT];
  assign frm_last = out_head[OUT_LAST_BIT];
  assign frm_bytes = out_head[OUT_BYTES_LSB+:SFH_WORD_BYTES_W];
  assign frm_data = out_head[OUT_DATA_LSB+:SFH_WORD_W];
  assign frm_line = ctx_line_q;
  assign frm_first_seq = ctx_first_q;
  assign frm_count = ctx_count_q;
  assign frm_keep = ctx_keep_q;

  // counter events
  reg [SFH_NUM_LINES*SFH_LINE_CNT-1:0] line_evt_q;
  reg [SFH_BLOCK_CNT-1:0] block_evt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_evt_q  <= {(SFH_NUM_LINES * SFH_LINE_CNT) {1'b0}};
      block_evt_q <= {SFH_BLOCK_CNT{1'b0}};
    end else begin
      line_evt_q <= {(SFH_NUM_LINES * SFH_LINE_CNT) {1'b0}};
      line_evt_q[sel_line*SFH_LINE_CNT+SFH_LC_DUPLICATE] <= d_duplicate;
      line_evt_q[sel_line*SFH_LINE_CNT+SFH_LC_RETIRED] <= d_retired;
      line_evt_q[sel_line*SFH_LINE_CNT+SFH_LC_DROPPED] <= d_dropped;
      block_evt_q <= {SFH_BLOCK_CNT{1'b0}};
      block_evt_q[SFH_BC_GAPS] <= d_open || dropped_open_now;
      block_evt_q[SFH_BC_REQUESTS] <= evt_requests;
      block_evt_q[SFH_BC_RETRIES] <= evt_retries;
      block_evt_q[SFH_BC_LOST] <= evt_lost || lost_push_ext;
      block_evt_q[SFH_BC_LATE_FILLS] <= d_late;
      block_evt_q[SFH_BC_WINDOW] <= d_kill;
      block_evt_q[SFH_BC_NO_ENTRY] <= d_no_entry;
      block_evt_q[SFH_BC_SESSIONS] <= session_change;
    end
  end

  assign line_evt  = line_evt_q;
  assign block_evt = block_evt_q;

  // status
  reg gap_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_active_q <= 1'b0;
    end else begin
      gap_active_q <= held_open || real_open || d_open || dropped_open_now ||
          (dropped_valid_q && !dropped_passed) || (d_no_entry && !split_blocked);
    end
  end

  assign gap_active = gap_active_q;
  assign arb_expected = expected_q;
  assign arb_session = session_q;
  assign arb_session_valid = session_valid_q;
  assign arb_open_gaps = open_count;
  assign arb_lost_first = lost_first;
  assign arb_lost_last = lost_last;

endmodule
