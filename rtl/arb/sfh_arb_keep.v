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
    sel_gf_cap,
    sel_ge_cap,
    sel_overlap,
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
  input wire [SFH_NUM_GAPS-1:0] sel_gf_cap;
  input wire [SFH_NUM_GAPS-1:0] sel_ge_cap;
  input wire [SFH_NUM_GAPS-1:0] sel_overlap;
  input wire [SFH_NUM_GAPS-1:0] sel_over_lim;
  input wire sel_over_spc;
  input wire sel_spc_wait;
  input wire sel_walk_hold;
  input wire sel_lost_hit;

  output wire [SFH_NUM_GAPS-1:0] fill_keep;
  output wire [SFH_NUM_GAPS-1:0] fill_front;
  output wire [SFH_NUM_GAPS-1:0] fill_back;
  output wire has_beyond;
  output wire split_blocked;
  output wire [SFH_KEEP_W-1:0] dispatch_keep;
  output reg mix_any;
  output reg [SFH_MSG_INDEX_W-1:0] mix_lo;
  output reg [SFH_MSG_INDEX_W-1:0] mix_hi;
  output reg mix_more;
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

  integer g;
  integer s;

  // kept range of every gap in the whole frame
  reg [SFH_MSG_INDEX_W-1:0] base_lo[0:SFH_NUM_GAPS-1];
  reg [SFH_MSG_INDEX_W-1:0] base_hi[0:SFH_NUM_GAPS-1];
  reg [SFH_NUM_GAPS-1:0] is_real;
  reg [SFH_NUM_GAPS-1:0] hi_above_cursor;
  reg [SFH_NUM_GAPS-1:0] mix_hit;

  always @(*) begin
    for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
      is_real[g] = gap_state[g*SFH_GAP_STATE_W+:SFH_GAP_STATE_W] == SFH_GAP_REAL;
      base_lo[g] = sel_gf_neg[g] ? {SFH_MSG_INDEX_W{1'b0}} :
          sel_gf_cap[g] ? sel_count : sel_gf_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W];
      base_hi[g] = sel_ge_neg[g] ? {SFH_MSG_INDEX_W{1'b0}} :
          sel_ge_cap[g] ? sel_count : sel_ge_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W];
      hi_above_cursor[g] = !sel_ge_neg[g] && (sel_ge_cap[g] ? (sel_count > cursor) :
          (sel_ge_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] > cursor));
      mix_hit[g] = sel_sess_cur && !sel_snapshot && is_real[g] && gap_mixed[g] &&
          sel_overlap[g] && hi_above_cursor[g];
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
  // fill. Otherwise the part is the frame from the cursor, which is zero for a fresh frame. Both
  // are worked out at once and mix_any picks one late, because it settles only after the cursor
  // compares.
  assign sub_lo = mix_any ? run_lo : cursor;
  assign sub_hi = mix_any ? run_hi : sel_count;

  // gaps over their window limit
  reg over_arch;

  always @(*) begin
    over_arch = 1'b0;
    for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
      if (is_real[g] && sel_over_lim[g]) begin
        over_arch = 1'b1;
      end
    end
  end

  localparam integer NUM_PARTS = 2;
  localparam integer DEC_W = 14;

  wire is_recovery = sel_line == SFH_LINE_R;
  wire cut_ok = sel_cont && !sel_over_spc;

  wire [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] part_fill_lo[0:NUM_PARTS-1];
  wire [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] part_fill_hi[0:NUM_PARTS-1];
  wire [SFH_NUM_GAPS-1:0] part_keep[0:NUM_PARTS-1];
  wire [SFH_NUM_GAPS-1:0] part_front[0:NUM_PARTS-1];
  wire [SFH_NUM_GAPS-1:0] part_back[0:NUM_PARTS-1];
  wire [NUM_PARTS-1:0] part_beyond;
  wire [NUM_PARTS-1:0] part_blocked;
  wire [DEC_W-1:0] part_decision[0:NUM_PARTS-1];

  genvar gp;
  generate
    for (gp = 0; gp < NUM_PARTS; gp = gp + 1) begin : g_part
      wire mixed_part = gp != 0;
      wire [SFH_MSG_INDEX_W-1:0] lo = mixed_part ? run_lo : cursor;
      wire [SFH_MSG_INDEX_W-1:0] hi = mixed_part ? run_hi : sel_count;

      // keep intervals of the part
      reg [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] fill_lo;
      reg [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] fill_hi;
      reg [SFH_NUM_GAPS-1:0] lo_below_hi;
      reg [SFH_NUM_GAPS-1:0] base_lo_below;
      reg [SFH_NUM_GAPS-1:0] base_hi_above;
      reg [SFH_NUM_GAPS-1:0] hit;
      reg [SFH_NUM_GAPS-1:0] front;
      reg [SFH_NUM_GAPS-1:0] back;
      reg [SFH_NUM_GAPS-1:0] middle;
      reg [SFH_NUM_GAPS-1:0] keep;
      reg blocked;
      integer pg;

      always @(*) begin
        blocked = 1'b0;
        for (pg = 0; pg < SFH_NUM_GAPS; pg = pg + 1) begin
          fill_lo[pg*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] = (base_lo[pg] < lo) ? lo : base_lo[pg];
          fill_hi[pg*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] = (base_hi[pg] > hi) ? hi : base_hi[pg];

          // fill_lo < fill_hi, split into compares of the registered offsets
          lo_below_hi[pg] = lo < hi;
          base_lo_below[pg] = sel_gf_neg[pg] ? (hi != {SFH_MSG_INDEX_W{1'b0}}) :
              sel_gf_cap[pg] ? (sel_count < hi) :
              (sel_gf_lo[pg*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] < hi);
          base_hi_above[pg] = !sel_ge_neg[pg] && (sel_ge_cap[pg] ? (sel_count > lo) :
              (sel_ge_lo[pg*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] > lo));
          hit[pg] = is_real[pg] && sel_overlap[pg] && lo_below_hi[pg] && base_lo_below[pg] &&
              base_hi_above[pg];

          front[pg] = !sel_gf_neg[pg] && (sel_gf_big[pg] ||
              sel_gf_lo[pg*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] >= lo);
          back[pg] = sel_ge_neg[pg] || (!sel_ge_big[pg] &&
              sel_ge_lo[pg*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W] <= hi);
          middle[pg] = hit[pg] && !front[pg] && !back[pg];
          if (middle[pg]) begin
            keep[pg] = (free_avail && !gap_mixed[pg]) || gap_narrow[pg];
          end else begin
            keep[pg] = hit[pg];
          end
          if (hit[pg] && !keep[pg]) begin
            blocked = 1'b1;
          end
        end
      end

      wire beyond = !sel_f_gt_e && !sel_e_big && (sel_e_lo < hi);
      wire kept_any = (|keep) || beyond;
      wire again = mixed_part && run_again;

      // frame decision
      reg  d_pop_p;
      reg  d_dispatch_p;
      reg  d_cut_p;
      reg  d_snap_p;
      reg  d_session_p;
      reg  d_open_p;
      reg  d_no_entry_p;
      reg  d_kill_p;
      reg  d_duplicate_p;
      reg  d_retired_p;
      reg  d_dropped_p;
      reg  d_late_p;
      reg  d_advance_p;

      always @(*) begin
        d_pop_p = 1'b0;
        d_dispatch_p = 1'b0;
        d_cut_p = 1'b0;
        d_snap_p = 1'b0;
        d_session_p = 1'b0;
        d_open_p = 1'b0;
        d_no_entry_p = 1'b0;
        d_kill_p = 1'b0;
        d_duplicate_p = 1'b0;
        d_retired_p = 1'b0;
        d_dropped_p = 1'b0;
        d_late_p = 1'b0;
        d_advance_p = 1'b0;
        // a frame in a gap holding delivered messages waits for the search of its next part
        if (decide && (!mixed_part || run_ready)) begin
          if (sel_done && !sel_good) begin
            d_pop_p = 1'b1;
          end else if (sel_count == {SFH_COUNT_W{1'b0}}) begin
            d_pop_p = sel_done;
          end else if (sel_sess_cur) begin
            if (sel_snapshot) begin
              d_dispatch_p = sel_done && out_clear;
              d_snap_p = 1'b1;
            end else if (sel_f_gt_e) begin
              if (sel_done && !held_open) begin
                // The gaps that the frame passes by more than the window are declared lost before
                // it opens its own. A frame still over the limit waits while the base can rise,
                // and is dropped while a scan or a walk holds the base below C, so that its range
                // is opened later by a frame that fits. Otherwise its own gap is opened and
                // declared lost by the limit once it leaves B-wait.
                if (over_arch) begin
                  d_kill_p = 1'b1;
                end else if (sel_over_spc && (sel_spc_wait || sel_walk_hold)) begin
                  d_pop_p = !sel_spc_wait;
                  d_dropped_p = !sel_spc_wait;
                end else if (free_avail) begin
                  d_open_p = 1'b1;
                end else begin
                  d_pop_p = 1'b1;
                  d_no_entry_p = 1'b1;
                  d_dropped_p = 1'b1;
                end
              end
            end else if (cut_ok) begin
              d_dispatch_p = out_clear;
              d_cut_p = 1'b1;
            end else if (sel_done) begin
              if (!kept_any && again) begin
                d_advance_p = 1'b1;
              end else if (!kept_any) begin
                d_pop_p = 1'b1;
                if (blocked) begin
                  d_no_entry_p = 1'b1;
                  d_dropped_p  = 1'b1;
                end else if (is_recovery && sel_lost_hit) begin
                  d_late_p = 1'b1;
                  d_dropped_p = 1'b1;
                end else begin
                  d_duplicate_p = !sent;
                end
              end else if (beyond && over_arch) begin
                d_kill_p = 1'b1;
              end else if (sel_over_spc) begin
                // Fills are checked as well, because expected can pass the limit when a gap
                // leaves B-wait. The frame waits while the base can still rise for what was sent
                // ahead of it.
                d_pop_p = !sel_spc_wait;
                d_dropped_p = !sel_spc_wait;
              end else begin
                d_dispatch_p = out_clear;
              end
            end
          end else if (sel_sess_ret) begin
            if (sel_done) begin
              d_pop_p = 1'b1;
              d_retired_p = 1'b1;
              d_late_p = is_recovery;
            end
          end else if (sel_done) begin
            if (!is_recovery && !sel_snapshot) begin
              d_dispatch_p = out_clear;
              d_session_p  = 1'b1;
            end else begin
              d_pop_p = 1'b1;
              d_dropped_p = 1'b1;
              d_late_p = is_recovery && !sel_snapshot;
            end
          end
        end
      end

      assign part_fill_lo[gp] = fill_lo;
      assign part_fill_hi[gp] = fill_hi;
      assign part_keep[gp] = keep;
      assign part_front[gp] = front;
      assign part_back[gp] = back;
      assign part_beyond[gp] = beyond;
      assign part_blocked[gp] = blocked;
      assign part_decision[gp] = {
        again,
        d_advance_p,
        d_pop_p,
        d_dispatch_p,
        d_cut_p,
        d_snap_p,
        d_session_p,
        d_open_p,
        d_no_entry_p,
        d_kill_p,
        d_duplicate_p,
        d_retired_p,
        d_dropped_p,
        d_late_p
      };
    end
  endgenerate

  // the part taken
  wire part = mix_any;

  assign fill_keep = part_keep[part];
  assign fill_front = part_front[part];
  assign fill_back = part_back[part];
  assign has_beyond = part_beyond[part];
  assign split_blocked = part_blocked[part];
  assign {d_again, d_advance, d_pop, d_dispatch, d_cut, d_snap, d_session, d_open, d_no_entry,
          d_kill, d_duplicate, d_retired, d_dropped, d_late} = part_decision[part];

  // fills in sequence order, then the part at and beyond expected
  wire [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] fill_lo = part_fill_lo[part];
  wire [SFH_NUM_GAPS*SFH_MSG_INDEX_W-1:0] fill_hi = part_fill_hi[part];
  wire [SFH_CLASS_W-1:0] beyond_class =
      sel_cont ? SFH_CLASS_PROV : (real_open ? SFH_CLASS_POST : SFH_CLASS_LIVE);
  wire [SFH_MSG_INDEX_W-1:0] beyond_lo = (sel_e_lo < sub_lo) ? sub_lo : sel_e_lo;
  reg [SFH_KEEP_W-1:0] keep_frame;

  always @(*) begin
    keep_frame = {SFH_KEEP_W{1'b0}};
    for (s = 0; s < SFH_NUM_GAPS; s = s + 1) begin
      for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
        if (fill_keep[g] && gap_rank[g*SFH_GAP_ID_W+:SFH_GAP_ID_W] == s[SFH_GAP_ID_W-1:0]) begin
          keep_frame[s*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W] =
              fill_lo[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W];
          keep_frame[s*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W] =
              fill_hi[g*SFH_MSG_INDEX_W+:SFH_MSG_INDEX_W];
          keep_frame[s*SFH_KEEP_IV_W+SFH_KIV_CLASS_LSB+:SFH_CLASS_W] = SFH_CLASS_FILL;
          keep_frame[s*SFH_KEEP_IV_W+SFH_KIV_GAP_LSB+:SFH_GAP_ID_W] = g[SFH_GAP_ID_W-1:0];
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

endmodule
