module sfh_arb_sel (
    clk,
    rst_n,
    invalidate,
    pop,
    hd_valid,
    hd_snapshot,
    hd_session,
    hd_first,
    hd_count,
    hd_bytes,
    hd_start,
    hd_done,
    hd_good,
    expected,
    session,
    session_valid,
    retired,
    retired_valid,
    real_open,
    held_open,
    free_avail,
    force_verified,
    gap_state,
    gap_rank,
    gap_mixed,
    gap_narrow,
    cursor,
    sent,
    run_ready,
    run_lo,
    run_hi,
    run_again,
    gap_first,
    gap_end,
    gap_lim,
    lost_first,
    lost_last,
    lost_valid,
    spc_lim,
    spc_wait,
    walk_hold,
    dropped_end,
    decide,
    out_clear,
    sel_valid,
    sel_line,
    sel_session,
    sel_first,
    sel_count,
    sel_fend,
    sel_words,
    sel_last_bytes,
    sel_start,
    sel_dropped_gt,
    sel_first_max,
    fill_keep,
    fill_front,
    fill_back,
    has_beyond,
    split_blocked,
    dispatch_keep,
    mix_any,
    mix_lo,
    mix_hi,
    mix_more,
    sub_lo,
    sub_hi,
    d_again,
    d_advance,
    d_pop,
    d_dispatch,
    d_cut,
    d_snap,
    d_session,
    d_open,
    d_no_entry,
    d_kill,
    d_duplicate,
    d_retired,
    d_dropped,
    d_late
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;
  input wire invalidate;
  input wire [SFH_NUM_LINES-1:0] pop;

  input wire [SFH_NUM_LINES-1:0] hd_valid;
  input wire [SFH_NUM_LINES-1:0] hd_snapshot;
  input wire [SFH_NUM_LINES*SFH_SESSION_W-1:0] hd_session;
  input wire [SFH_NUM_LINES*SFH_SEQ_W-1:0] hd_first;
  input wire [SFH_NUM_LINES*SFH_COUNT_W-1:0] hd_count;
  input wire [SFH_NUM_LINES*SFH_PAYLOAD_LEN_W-1:0] hd_bytes;
  input wire [SFH_NUM_LINES*SFH_FIFO_ADDR_W-1:0] hd_start;
  input wire [SFH_NUM_LINES-1:0] hd_done;
  input wire [SFH_NUM_LINES-1:0] hd_good;

  input wire [SFH_SEQ_W-1:0] expected;
  input wire [SFH_SESSION_W-1:0] session;
  input wire session_valid;
  input wire [SFH_NUM_LOST_KEPT*SFH_SESSION_W-1:0] retired;
  input wire [SFH_NUM_LOST_KEPT-1:0] retired_valid;
  input wire real_open;
  input wire held_open;
  input wire free_avail;
  input wire [SFH_NUM_LINES-1:0] force_verified;
  input wire [SFH_NUM_GAPS*SFH_GAP_STATE_W-1:0] gap_state;
  input wire [SFH_NUM_GAPS*SFH_GAP_ID_W-1:0] gap_rank;
  input wire [SFH_NUM_GAPS-1:0] gap_mixed;
  input wire [SFH_NUM_GAPS-1:0] gap_narrow;
  input wire [SFH_MSG_INDEX_W-1:0] cursor;
  input wire sent;
  input wire run_ready;
  input wire [SFH_MSG_INDEX_W-1:0] run_lo;
  input wire [SFH_MSG_INDEX_W-1:0] run_hi;
  input wire run_again;
  input wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_first;
  input wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_end;
  input wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_lim;
  input wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] lost_first;
  input wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] lost_last;
  input wire [SFH_NUM_LOST_KEPT-1:0] lost_valid;
  input wire [SFH_SEQ_W-1:0] spc_lim;
  input wire spc_wait;
  input wire walk_hold;
  input wire [SFH_SEQ_W-1:0] dropped_end;
  input wire decide;
  input wire out_clear;

  output reg sel_valid;
  output reg [SFH_LINE_W-1:0] sel_line;
  output reg [SFH_SESSION_W-1:0] sel_session;
  output reg [SFH_SEQ_W-1:0] sel_first;
  output reg [SFH_COUNT_W-1:0] sel_count;
  output reg [SFH_SEQ_W-1:0] sel_fend;
  output reg [SFH_FRAME_WORDS_W-1:0] sel_words;
  output reg [SFH_WORD_BYTES_W-1:0] sel_last_bytes;
  output reg [SFH_FIFO_ADDR_W-1:0] sel_start;
  output reg sel_dropped_gt;
  output reg sel_first_max;

  output wire [SFH_NUM_GAPS-1:0] fill_keep;
  output wire [SFH_NUM_GAPS-1:0] fill_front;
  output wire [SFH_NUM_GAPS-1:0] fill_back;
  output wire has_beyond;
  output wire split_blocked;
  output wire [SFH_KEEP_W-1:0] dispatch_keep;
  output wire mix_any;
  output wire [SFH_MSG_INDEX_W-1:0] mix_lo;
  output wire [SFH_MSG_INDEX_W-1:0] mix_hi;
  output wire mix_more;
  output wire [SFH_MSG_INDEX_W-1:0] sub_lo;
  output wire [SFH_MSG_INDEX_W-1:0] sub_hi;
  output wire d_again;
  output wire d_advance;
  output wire d_pop;
  output wire d_dispatch;
  output wire d_cut;
  output wire d_snap;
  output wire d_session;
  output wire d_open;
  output wire d_no_entry;
  output wire d_kill;
  output wire d_duplicate;
  output wire d_retired;
  output wire d_dropped;
  output wire d_late;

  // classification of the selected frame, decided on in sfh_arb_keep
  reg sel_snapshot;
  reg sel_done;
  reg sel_good;
  reg sel_sess_cur;
  reg sel_sess_ret;
  reg sel_cont;
  reg sel_f_gt_e;
  reg sel_e_big;
  reg [SFH_MSG_INDEX_W-1:0] sel_e_lo;
  reg [SFH_NUM_GAPS-1:0] sel_gf_neg;
  reg [SFH_NUM_GAPS-1:0] sel_gf_big;
  reg [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] sel_gf_lo;
  reg [SFH_NUM_GAPS-1:0] sel_ge_neg;
  reg [SFH_NUM_GAPS-1:0] sel_ge_big;
  reg [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] sel_ge_lo;
  reg [SFH_NUM_GAPS-1:0] sel_gf_cap;
  reg [SFH_NUM_GAPS-1:0] sel_ge_cap;
  reg [SFH_NUM_GAPS-1:0] sel_overlap;
  reg [SFH_NUM_GAPS-1:0] sel_over_lim;
  reg sel_over_spc;
  reg sel_spc_wait;
  reg sel_walk_hold;
  reg sel_lost_hit;

  localparam integer SEQ_HI_W = SFH_SEQ_W - SFH_MSG_INDEX_W;

  integer l;

  // frame end per line, one cycle behind the descriptor
  reg [SFH_SEQ_W-1:0] fend_q[0:SFH_NUM_LINES-1];
  reg [SFH_NUM_LINES-1:0] fresh_q;

  always @(posedge clk) begin
    for (l = 0; l < SFH_NUM_LINES; l = l + 1) begin
      fend_q[l] <= hd_first[l*SFH_SEQ_W+:SFH_SEQ_W] +
          {{SEQ_HI_W{1'b0}}, hd_count[l*SFH_COUNT_W+:SFH_COUNT_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= {SFH_NUM_LINES{1'b0}};
    end else begin
      fresh_q <= hd_valid & ~pop;
    end
  end

  // stage 1, per line compares against expected and the sessions
  reg s1_valid;
  reg [SFH_NUM_LINES-1:0] s1_cont;
  reg [SFH_NUM_LINES-1:0] s1_act;
  reg [SFH_NUM_LINES-1:0] s1_cur;
  reg [SFH_NUM_LINES-1:0] s1_ret;
  reg [SFH_NUM_LINES-1:0] s1_f_gt_e;
  reg [SFH_NUM_LINES-1:0] s1_e_big;
  reg [SFH_MSG_INDEX_W-1:0] s1_e_lo[0:SFH_NUM_LINES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= !invalidate;
    end
  end

  genvar gl;
  genvar gr;
  generate
    for (gl = 0; gl < SFH_NUM_LINES; gl = gl + 1) begin : g_line
      wire [SFH_SESSION_W-1:0] line_session = hd_session[gl*SFH_SESSION_W+:SFH_SESSION_W];
      wire [SFH_SEQ_W-1:0] line_first = hd_first[gl*SFH_SEQ_W+:SFH_SEQ_W];
      wire line_messages = hd_count[gl*SFH_COUNT_W+:SFH_COUNT_W] != {SFH_COUNT_W{1'b0}};
      wire [SFH_SEQ_W-1:0] e_diff = expected - line_first;
      wire line_cur = session_valid && (line_session == session);
      wire [SFH_NUM_LOST_KEPT-1:0] ret_hit;
      for (gr = 0; gr < SFH_NUM_LOST_KEPT; gr = gr + 1) begin : g_ret
        assign ret_hit[gr] = retired_valid[gr] &&
            (retired[gr*SFH_SESSION_W+:SFH_SESSION_W] == line_session);
      end
      wire line_f_gt_e = line_first > expected;
      wire line_e_lt_fend = expected < fend_q[gl];
      wire line_live = hd_valid[gl] && fresh_q[gl];
      wire line_cont = line_live && (gl != SFH_LINE_R) && line_cur && !hd_snapshot[gl] &&
          line_messages && !line_f_gt_e && line_e_lt_fend && !real_open && !force_verified[gl];
      wire line_held = line_cur && !hd_snapshot[gl] && line_messages && line_f_gt_e &&
          held_open && !(hd_done[gl] && !hd_good[gl]);

      always @(posedge clk) begin
        s1_cont[gl] <= line_cont;
        s1_act[gl] <= line_live && (line_cont || hd_done[gl]) && !line_held;
        s1_cur[gl] <= line_cur;
        s1_ret[gl] <= |ret_hit;
        s1_f_gt_e[gl] <= line_f_gt_e;
        s1_e_big[gl] <= |e_diff[SFH_SEQ_W-1:SFH_MSG_INDEX_W];
        s1_e_lo[gl] <= e_diff[SFH_MSG_INDEX_W-1:0];
      end
    end
  endgenerate

  // stage 2, pick one line and place the gap table around it
  reg [SFH_LINE_W-1:0] pick;
  reg pick_any;
  reg [SFH_SEQ_W-1:0] pick_first;
  reg [SFH_SEQ_W-1:0] pick_fend;
  reg [SFH_COUNT_W-1:0] pick_count;
  reg [SFH_PAYLOAD_LEN_W-1:0] pick_bytes;
  wire [SFH_NUM_LOST_KEPT-1:0] lost_hit;

  always @(*) begin
    pick_any = 1'b1;
    if (s1_cont[SFH_LINE_A]) begin
      pick = SFH_LINE_A;
    end else if (s1_cont[SFH_LINE_B]) begin
      pick = SFH_LINE_B;
    end else if (s1_act[SFH_LINE_R]) begin
      pick = SFH_LINE_R;
    end else if (s1_act[SFH_LINE_A]) begin
      pick = SFH_LINE_A;
    end else if (s1_act[SFH_LINE_B]) begin
      pick = SFH_LINE_B;
    end else begin
      pick = SFH_LINE_A;
      pick_any = 1'b0;
    end
    pick_first = hd_first[pick*SFH_SEQ_W+:SFH_SEQ_W];
    pick_fend  = fend_q[pick];
    pick_count = hd_count[pick*SFH_COUNT_W+:SFH_COUNT_W];
    pick_bytes = hd_bytes[pick*SFH_PAYLOAD_LEN_W+:SFH_PAYLOAD_LEN_W];
  end

  // a gap declared lost and not yet reported will still raise the window base
  reg lost_unreported;
  integer k;

  always @(*) begin
    lost_unreported = 1'b0;
    for (k = 0; k < SFH_NUM_GAPS; k = k + 1) begin
      if (gap_state[k*SFH_GAP_STATE_W+:SFH_GAP_STATE_W] == SFH_GAP_LOST) begin
        lost_unreported = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else begin
      sel_valid <= s1_valid && !invalidate && pick_any;
    end
  end

  always @(posedge clk) begin
    sel_line <= pick;
    sel_snapshot <= hd_snapshot[pick];
    sel_session <= hd_session[pick*SFH_SESSION_W+:SFH_SESSION_W];
    sel_first <= pick_first;
    sel_count <= pick_count;
    sel_fend <= pick_fend;
    sel_words <= pick_bytes[SFH_PAYLOAD_LEN_W-1:4] + {6'd0, |pick_bytes[3:0]};
    sel_last_bytes <= (pick_bytes[3:0] == 4'd0) ? SFH_WORD_BYTES[4:0] : {1'b0, pick_bytes[3:0]};
    sel_start <= hd_start[pick*SFH_FIFO_ADDR_W+:SFH_FIFO_ADDR_W];
    sel_done <= hd_done[pick];
    sel_good <= hd_good[pick];
    sel_sess_cur <= s1_cur[pick];
    sel_sess_ret <= s1_ret[pick];
    sel_cont <= s1_cont[pick];
    sel_f_gt_e <= s1_f_gt_e[pick];
    sel_e_big <= s1_e_big[pick];
    sel_e_lo <= s1_e_lo[pick];
    sel_over_spc <= pick_fend > spc_lim;
    sel_spc_wait <= spc_wait || lost_unreported;
    sel_walk_hold <= walk_hold;
    sel_first_max <= pick_first == {SFH_SEQ_W{1'b1}};
    sel_dropped_gt <= pick_fend > dropped_end;
    sel_lost_hit <= |lost_hit;
  end

  genvar gg;
  generate
    for (gg = 0; gg < SFH_NUM_GAPS; gg = gg + 1) begin : g_gap
      wire [SFH_SEQ_W-1:0] first_of = gap_first[gg*SFH_SEQ_W+:SFH_SEQ_W];
      wire [SFH_SEQ_W-1:0] end_of = gap_end[gg*SFH_SEQ_W+:SFH_SEQ_W];
      wire [SFH_SEQ_W-1:0] first_diff = first_of - pick_first;
      wire [SFH_SEQ_W-1:0] end_diff = end_of - pick_first;

      // The low bits of the offsets are ready early, so their compares with the count run beside
      // the carry of the subtract.
      wire first_cap = (|first_diff[SFH_SEQ_W-1:SFH_MSG_INDEX_W]) ||
          (first_diff[SFH_MSG_INDEX_W-1:0] >= pick_count);
      wire end_cap = (|end_diff[SFH_SEQ_W-1:SFH_MSG_INDEX_W]) ||
          (end_diff[SFH_MSG_INDEX_W-1:0] >= pick_count);
      wire first_inside = (first_of < pick_first) || !first_cap;

      always @(posedge clk) begin
        sel_gf_neg[gg] <= first_of < pick_first;
        sel_gf_big[gg] <= |first_diff[SFH_SEQ_W-1:SFH_MSG_INDEX_W];
        sel_gf_lo[gg*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] <= first_diff[SFH_MSG_INDEX_W-1:0];
        sel_ge_neg[gg] <= end_of < pick_first;
        sel_ge_big[gg] <= |end_diff[SFH_SEQ_W-1:SFH_MSG_INDEX_W];
        sel_ge_lo[gg*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] <= end_diff[SFH_MSG_INDEX_W-1:0];
        sel_gf_cap[gg] <= first_cap;
        sel_ge_cap[gg] <= end_cap;
        sel_overlap[gg] <= (pick_count != {SFH_COUNT_W{1'b0}}) && first_inside &&
            (end_of > pick_first) && (end_of > first_of);
        sel_over_lim[gg] <= pick_fend > gap_lim[gg*SFH_SEQ_W+:SFH_SEQ_W];
      end
    end

    for (gg = 0; gg < SFH_NUM_LOST_KEPT; gg = gg + 1) begin : g_lost
      assign lost_hit[gg] = lost_valid[gg] && (lost_first[gg*SFH_SEQ_W+:SFH_SEQ_W] < pick_fend) &&
          (lost_last[gg*SFH_SEQ_W+:SFH_SEQ_W] >= pick_first);
    end
  endgenerate

  sfh_arb_keep u_keep (
      .decide       (decide),
      .out_clear    (out_clear),
      .real_open    (real_open),
      .held_open    (held_open),
      .free_avail   (free_avail),
      .gap_state    (gap_state),
      .gap_rank     (gap_rank),
      .gap_mixed    (gap_mixed),
      .gap_narrow   (gap_narrow),
      .cursor       (cursor),
      .sent         (sent),
      .run_ready    (run_ready),
      .run_lo       (run_lo),
      .run_hi       (run_hi),
      .run_again    (run_again),
      .sel_line     (sel_line),
      .sel_snapshot (sel_snapshot),
      .sel_count    (sel_count),
      .sel_done     (sel_done),
      .sel_good     (sel_good),
      .sel_sess_cur (sel_sess_cur),
      .sel_sess_ret (sel_sess_ret),
      .sel_cont     (sel_cont),
      .sel_f_gt_e   (sel_f_gt_e),
      .sel_e_big    (sel_e_big),
      .sel_e_lo     (sel_e_lo),
      .sel_gf_neg   (sel_gf_neg),
      .sel_gf_big   (sel_gf_big),
      .sel_gf_lo    (sel_gf_lo),
      .sel_ge_neg   (sel_ge_neg),
      .sel_ge_big   (sel_ge_big),
      .sel_ge_lo    (sel_ge_lo),
      .sel_gf_cap   (sel_gf_cap),
      .sel_ge_cap   (sel_ge_cap),
      .sel_overlap  (sel_overlap),
      .sel_over_lim (sel_over_lim),
      .sel_over_spc (sel_over_spc),
      .sel_spc_wait (sel_spc_wait),
      .sel_walk_hold(sel_walk_hold),
      .sel_lost_hit (sel_lost_hit),
      .fill_keep    (fill_keep),
      .fill_front   (fill_front),
      .fill_back    (fill_back),
      .has_beyond   (has_beyond),
      .split_blocked(split_blocked),
      .dispatch_keep(dispatch_keep),
      .mix_any      (mix_any),
      .mix_lo       (mix_lo),
      .mix_hi       (mix_hi),
      .mix_more     (mix_more),
      .sub_lo       (sub_lo),
      .sub_hi       (sub_hi),
      .d_again      (d_again),
      .d_advance    (d_advance),
      .d_pop        (d_pop),
      .d_dispatch   (d_dispatch),
      .d_cut        (d_cut),
      .d_snap       (d_snap),
      .d_session    (d_session),
      .d_open       (d_open),
      .d_no_entry   (d_no_entry),
      .d_kill       (d_kill),
      .d_duplicate  (d_duplicate),
      .d_retired    (d_retired),
      .d_dropped    (d_dropped),
      .d_late       (d_late)
  );

endmodule
