module sfh_arb_keep (
    decide,
    out_clear,
    real_open,
    held_open,
    free_avail,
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
    sel_line,
    sel_snapshot,
    sel_count,
    sel_done,
    sel_good,
    sel_sess_cur,
    sel_sess_ret,
    sel_cont,
    sel_f_gt_e,
    sel_e_big,
    sel_e_lo,
    sel_gf_neg,
    sel_gf_big,
    sel_gf_lo,
    sel_ge_neg,
    sel_ge_big,
    sel_ge_lo,
    sel_over_lim,
    sel_over_spc,
    sel_spc_wait,
    sel_walk_hold,
    sel_lost_hit,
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

  input wire decide;
  input wire out_clear;
  input wire real_open;
  input wire held_open;
  input wire free_avail;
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

  input wire [SFH_LINE_W-1:0] sel_line;
  input wire sel_snapshot;
  input wire [SFH_COUNT_W-1:0] sel_count;
  input wire sel_done;
  input wire sel_good;
  input wire sel_sess_cur;
  input wire sel_sess_ret;
  input wire sel_cont;
  input wire sel_f_gt_e;
  input wire sel_e_big;
  input wire [SFH_MSG_INDEX_W-1:0] sel_e_lo;
  input wire [SFH_NUM_GAPS-1:0] sel_gf_neg;
  input wire [SFH_NUM_GAPS-1:0] sel_gf_big;
  input wire [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] sel_gf_lo;
  input wire [SFH_NUM_GAPS-1:0] sel_ge_neg;
  input wire [SFH_NUM_GAPS-1:0] sel_ge_big;
  input wire [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] sel_ge_lo;
  input wire [SFH_NUM_GAPS-1:0] sel_over_lim;
  input wire sel_over_spc;
  input wire sel_spc_wait;
  input wire sel_walk_hold;
  input wire sel_lost_hit;

  output reg [SFH_NUM_GAPS-1:0] fill_keep;
  output reg [SFH_NUM_GAPS-1:0] fill_front;
  output reg [SFH_NUM_GAPS-1:0] fill_back;
  output reg has_beyond;
  output reg split_blocked;
  output wire [SFH_KEEP_W-1:0] dispatch_keep;
  output reg mix_any;
  output reg [SFH_MSG_INDEX_W-1:0] mix_lo;
  output reg [SFH_MSG_INDEX_W-1:0] mix_hi;
  output reg mix_more;
  output wire [SFH_MSG_INDEX_W-1:0] sub_lo;
  output wire [SFH_MSG_INDEX_W-1:0] sub_hi;
  output reg d_again;
  output reg d_advance;

  output reg d_pop;
  output reg d_dispatch;
  output reg d_cut;
  output reg d_snap;
  output reg d_session;
  output reg d_open;
  output reg d_no_entry;
  output reg d_kill;
  output reg d_duplicate;
  output reg d_retired;
  output reg d_dropped;
  output reg d_late;

  integer g;
  integer s;

  // kept range of every gap in the whole frame
  reg [SFH_MSG_INDEX_W-1:0] base_lo[0:SFH_NUM_GAPS-1];
  reg [SFH_MSG_INDEX_W-1:0] base_hi[0:SFH_NUM_GAPS-1];
  reg [SFH_NUM_GAPS-1:0] is_real;
  reg [SFH_NUM_GAPS-1:0] mix_hit;

  always @(*) begin
    for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
      is_real[g] = gap_state[g*SFH_GAP_STATE_W+:SFH_GAP_STATE_W] == SFH_GAP_REAL;
      base_lo[g] = sel_gf_neg[g] ? {SFH_MSG_INDEX_W{1'b0}} :
          (sel_gf_big[g] || sel_gf_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] >= sel_count) ?
          sel_count : sel_gf_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W];
      base_hi[g] = sel_ge_neg[g] ? {SFH_MSG_INDEX_W{1'b0}} :
          (sel_ge_big[g] || sel_ge_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] >= sel_count) ?
          sel_count : sel_ge_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W];
      mix_hit[g] = sel_sess_cur && !sel_snapshot && is_real[g] && gap_mixed[g] &&
          (base_lo[g] < base_hi[g]) && (base_hi[g] > cursor);
    end
  end

  // the lowest gap holding delivered messages that the rest of the frame reaches
  reg mix_found;

  always @(*) begin
    mix_any = |mix_hit;
    mix_found = 1'b0;
    mix_more = 1'b0;
    mix_lo = {SFH_MSG_INDEX_W{1'b0}};
    mix_hi = {SFH_MSG_INDEX_W{1'b0}};
    for (s = 0; s < SFH_NUM_GAPS; s = s + 1) begin
      for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
        if (mix_hit[g] && gap_rank[g*SFH_GAP_ID_W+:SFH_GAP_ID_W] == s[SFH_GAP_ID_W-1:0]) begin
          if (mix_found) begin
            mix_more = 1'b1;
          end else begin
            mix_lo = base_lo[g];
            mix_hi = base_hi[g];
          end
          mix_found = 1'b1;
        end
      end
    end
  end

  // Such a frame is taken in parts, each free of delivered messages, so every part is a clean
  // fill. Otherwise the part is the frame from the cursor, which is zero for a fresh frame.
  assign sub_lo = mix_any ? run_lo : cursor;
  assign sub_hi = mix_any ? run_hi : sel_count;

  // keep intervals of the part
  reg [SFH_MSG_INDEX_W-1:0] fill_lo[0:SFH_NUM_GAPS-1];
  reg [SFH_MSG_INDEX_W-1:0] fill_hi[0:SFH_NUM_GAPS-1];
  reg [SFH_NUM_GAPS-1:0] fill_hit;
  reg [SFH_NUM_GAPS-1:0] fill_middle;
  reg [SFH_KEEP_W-1:0] keep_frame;
  reg [SFH_CLASS_W-1:0] beyond_class;
  reg [SFH_MSG_INDEX_W-1:0] beyond_lo;
  reg over_arch;

  always @(*) begin
    has_beyond = !sel_f_gt_e && !sel_e_big && (sel_e_lo < sub_hi);
    beyond_lo = (sel_e_lo < sub_lo) ? sub_lo : sel_e_lo;
    beyond_class = sel_cont ? SFH_CLASS_PROV : (real_open ? SFH_CLASS_POST : SFH_CLASS_LIVE);
    split_blocked = 1'b0;
    over_arch = 1'b0;
    for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
      fill_lo[g] = (base_lo[g] < sub_lo) ? sub_lo : base_lo[g];
      fill_hi[g] = (base_hi[g] > sub_hi) ? sub_hi : base_hi[g];
      fill_hit[g] = is_real[g] && (fill_lo[g] < fill_hi[g]);
      fill_front[g] = !sel_gf_neg[g] && (sel_gf_big[g] ||
          sel_gf_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] >= sub_lo);
      fill_back[g] = sel_ge_neg[g] || (!sel_ge_big[g] &&
          sel_ge_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] <= sub_hi);
      fill_middle[g] = fill_hit[g] && !fill_front[g] && !fill_back[g];
      if (fill_middle[g]) begin
        fill_keep[g] = (free_avail && !gap_mixed[g]) || gap_narrow[g];
      end else begin
        fill_keep[g] = fill_hit[g];
      end
      if (fill_hit[g] && !fill_keep[g]) begin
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
      keep_frame[SFH_NUM_GAPS*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W] = beyond_lo;
      keep_frame[SFH_NUM_GAPS*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W] = sub_hi;
      keep_frame[SFH_NUM_GAPS*SFH_KEEP_IV_W+SFH_KIV_CLASS_LSB+:SFH_CLASS_W]  = beyond_class;
    end
  end

  wire [SFH_KEEP_W-1:0] keep_whole_snap = {
    {(SFH_KEEP_W - SFH_KEEP_IV_W) {1'b0}}, {SFH_GAP_ID_W{1'b0}}, SFH_CLASS_SNAP, sel_count, 16'd0
  };
  wire [SFH_KEEP_W-1:0] keep_whole_live = {
    {SFH_GAP_ID_W{1'b0}}, SFH_CLASS_LIVE, sel_count, 16'd0, {(SFH_KEEP_W - SFH_KEEP_IV_W) {1'b0}}
  };

  assign dispatch_keep = d_snap ? keep_whole_snap : (d_session ? keep_whole_live : keep_frame);

  // frame decision
  wire is_recovery = sel_line == SFH_LINE_R;
  wire kept_any = (|fill_keep) || has_beyond;
  wire cut_ok = sel_cont && !sel_over_spc;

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
    d_again = mix_any && run_again;
    d_advance = 1'b0;
    // a frame in a gap holding delivered messages waits for the search of its next part
    if (decide && (!mix_any || run_ready)) begin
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
            // The gaps that the frame passes by more than the window are declared lost before it
            // opens its own. A frame still over the limit waits while the base can rise, and is
            // dropped while a scan or a walk holds the base below C, so that its range is opened
            // later by a frame that fits. Otherwise its own gap is opened and declared lost by the
            // limit once it leaves B-wait.
            if (over_arch) begin
              d_kill = 1'b1;
            end else if (sel_over_spc && (sel_spc_wait || sel_walk_hold)) begin
              d_pop = !sel_spc_wait;
              d_dropped = !sel_spc_wait;
            end else if (free_avail) begin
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
          if (!kept_any && d_again) begin
            d_advance = 1'b1;
          end else if (!kept_any) begin
            d_pop = 1'b1;
            if (split_blocked) begin
              d_no_entry = 1'b1;
              d_dropped  = 1'b1;
            end else if (is_recovery && sel_lost_hit) begin
              d_late = 1'b1;
              d_dropped = 1'b1;
            end else begin
              d_duplicate = !sent;
            end
          end else if (has_beyond && over_arch) begin
            d_kill = 1'b1;
          end else if (sel_over_spc) begin
            // Fills are checked as well, because expected can pass the limit when a gap leaves
            // B-wait. The frame waits while the base can still rise for what was sent ahead of it.
            d_pop = !sel_spc_wait;
            d_dropped = !sel_spc_wait;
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

endmodule
