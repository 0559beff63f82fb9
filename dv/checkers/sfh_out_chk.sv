module sfh_out_chk (
    input logic clk,
    input logic rst_n,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,

    input logic         rec_valid,
    input logic         out_accept,
    input logic [127:0] m_rec_tdata,
    input logic         m_rec_tvalid,
    input logic         m_rec_tready,
    input logic         m_hdg_tvalid,
    input logic         gap_active,
    input logic         cfg_hedge_en,

    input logic        loc_wr_valid,
    input logic [31:0] loc_wr_key,
    input logic [31:0] loc_wr_data,
    input logic [31:0] loc_wr_index,
    input logic        loc_wr_done,
    input logic        exp_wr_valid,
    input logic [ 1:0] exp_wr_table,
    input logic [ 9:0] exp_wr_addr,
    input logic [24:0] exp_wr_data,
    input logic        exp_wr_done,
    input logic        host_slot_req,
    input logic        sweep_active,
    input logic [11:0] sweep_addr,
    input logic        sweep_done,

    // record queue
    input logic rec_queue_push,
    input logic rec_queue_overflow,
    input logic rec_skid_push,
    input logic rec_skid_full,

    // decision queue and verdict outcomes
    input logic dq_push,
    input logic dq_overflow,
    input logic dq_pop,
    input logic dq_head_valid,
    input logic dq_skid_push,
    input logic dq_skid_full,
    input logic outcome_push,
    input logic outcome_full,
    input logic outcome_pop,
    input logic outcome_empty,

    // gate decisions
    input logic       g0_valid,
    input logic       g0_drain,
    input logic [2:0] g0_op,
    input logic       g0_head_held,
    input logic       g0_outcome_good,
    input logic       rec_enqueue,
    input logic [2:0] rec_op,
    input logic [3:0] rec_kind_s1,
    input logic [1:0] rec_hedge_s1,
    input logic       g2_valid,
    input logic [2:0] g2_op,
    input logic       g2_fire,
    input logic        g2_new_last,
    input logic        g2_tag_valid,
    input logic [15:0] g2_tag_ahead,

    // order of pending decisions
    input logic        g0_walk_issue,
    input logic [11:0] g0_walk_sym,
    input logic [15:0] dq_pop_count,
    input logic [15:0] dq_push_count,
    input logic [11:0] dq_count,
    input logic [ 2:0] dq_head_op,
    input logic [11:0] dq_head_sym,
    input logic [11:0] rec_sym_s1,
    input logic [11:0] rec_sym,
    input logic        fvi_valid,
    input logic [11:0] fvi_sym,

    // pending walk
    input logic            walk_enable,
    input logic            walk_pick,
    input logic            walk_word_any,
    input logic            walk_refresh,
    input logic            walk_load,
    input logic [    63:0] walk_load_word,
    input logic [    63:0] walk_group_any,
    input logic [4095:0]   walk_todo,
    input logic [4095:0]   walk_pending,
    input logic            walk_set,
    input logic [    11:0] walk_set_sym,
    input logic            walk_pick_valid,
    input logic [    11:0] walk_pick_sym,

    input logic [64*32-1:0] counters
);

  localparam int unsigned NumCounters = 64;
  localparam logic [2:0] OpEval = 3'd2;
  localparam logic [2:0] OpPending = 3'd6;
  localparam logic [2:0] OpNop = 3'd0;
  localparam logic [2:0] OpLast = 3'd1;
  localparam logic [2:0] OpSupp = 3'd3;
  localparam logic [3:0] KindVerdict = 4'd4;
  localparam logic [3:0] KindProvisional = 4'd1;
  localparam int unsigned WalkShare = 16;
  localparam int unsigned WalkGroups = 64;
  localparam int unsigned WalkBound = WalkShare * (4096 + WalkGroups) + 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // apb4 protocol
  apb_enable_needs_select :
  assert property (penable |-> psel);

  apb_setup_then_access :
  assert property (psel && !penable |=> psel && penable);

  apb_stable_while_waiting :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  apb_error_only_when_ready :
  assert property (psel && penable && pslverr |-> pready);

  // only a table write may wait, so a read completes at once except in the first cycle out of reset
  apb_read_no_wait :
  assert property (psel && penable && !pwrite && $past(rst_n) |-> pready);

  apb_wait_after_reset :
  assert property (!$past(rst_n) |-> !pready);

  // a reset already low at time zero has no falling edge, and the flops are only cleared by the
  // first clock edge that samples it, so the check starts at a falling edge or the clock after
  logic reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n && reset_seen) begin
      apb_wait_in_reset : assert (!pready);
    end
  end

  // record stream
  rec_hold_while_stalled :
  assert property (m_rec_tvalid && !m_rec_tready |=> m_rec_tvalid && $stable(m_rec_tdata));

  rec_queue_never_overflows :
  assert property (!rec_queue_overflow);

  rec_skid_never_overflows :
  assert property (!(rec_skid_push && rec_skid_full));

  rec_after_sweep :
  assert property (rec_valid |-> sweep_done);

  // decision queue
  dq_never_overflows :
  assert property (!dq_overflow);

  dq_skid_never_overflows :
  assert property (!(dq_skid_push && dq_skid_full));

  dq_no_pop_when_empty :
  assert property (dq_pop |-> dq_head_valid);

  outcome_no_push_when_full :
  assert property (!(outcome_push && outcome_full));

  outcome_no_pop_when_empty :
  assert property (!(outcome_pop && outcome_empty));

  // classification of decisions
  eval_only_from_class_one_or_two :
  assert property (rec_enqueue && rec_op == OpEval |->
      rec_kind_s1 != KindVerdict && (rec_hedge_s1 == 2'd1 || rec_hedge_s1 == 2'd2));

  provisional_always_held :
  assert property (rec_enqueue && rec_kind_s1 == KindProvisional |-> rec_hedge_s1 != 2'd1);

  held_waits_for_verdict :
  assert property (g0_drain && g0_head_held |-> !outcome_empty);

  discarded_hold_never_evaluates :
  assert property (g0_drain && g0_head_held && !g0_outcome_good |-> g0_op == OpNop);

  // A record that is evaluated when it arrives is the newest of its symbol, so its own value is
  // the committed one. An older record would leave its value unused in the entry.
  eval_record_is_newest :
  assert property (g2_valid && g2_op == OpEval |-> g2_new_last);

  older_record_only_while_tagged :
  assert property (g2_valid && (g2_op == OpEval || g2_op == OpSupp || g2_op == OpLast) &&
      !g2_new_last |-> g2_tag_valid && g2_tag_ahead[15]);

  // pending decisions and the records of their symbols
  dq_counts_agree :
  assert property (dq_push_count - dq_pop_count == 16'(dq_count));

  // the gate assumes that an item of sfh_spc becomes a record exactly 18 cycles later
  item_to_record_latency :
  assert property (rec_valid |-> $past(fvi_valid, 18) && $past(fvi_sym, 18) == rec_sym);

  // queued value records of every symbol, counted apart from the gate's own stamps
  int unsigned queued[4096];
  logic value_push, value_pop;
  assign value_push = rec_enqueue && rec_op inside {OpLast, OpEval, OpSupp};
  assign value_pop = g0_drain && dq_head_op inside {OpLast, OpEval, OpSupp};

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      foreach (queued[y]) queued[y] <= 0;
    end else begin
      if (value_push && !(value_pop && dq_head_sym == rec_sym_s1)) queued[rec_sym_s1] <= queued[rec_sym_s1] + 1;
      if (value_pop && !(value_push && dq_head_sym == rec_sym_s1)) queued[dq_head_sym] <= queued[dq_head_sym] - 1;
    end

  pending_after_queued_records :
  assert property (g0_walk_issue |-> queued[g0_walk_sym] == 0);

  // hedges
  hedge_from_evaluation :
  assert property (m_hdg_tvalid |-> $past(
      g2_valid && g2_fire && (g2_op == OpEval || g2_op == OpPending)
  ));

  hedge_not_during_gap :
  assert property (m_hdg_tvalid |-> !$past(gap_active));

  hedge_only_when_enabled :
  assert property (m_hdg_tvalid |-> $past(cfg_hedge_en));

  hedge_one_cycle_per_decision :
  assert property (m_hdg_tvalid && $past(
      m_hdg_tvalid
  ) |-> $past(
      g2_valid, 1
  ) && $past(
      g2_valid, 2
  ));

  // pending walk
  logic [WalkGroups-1:0] todo_groups;
  always_comb
    for (int g = 0; g < WalkGroups; g++) todo_groups[g] = |walk_todo[g*64+:64];

  walk_summary_exact :
  assert property (walk_group_any == todo_groups);

  // at least one pick in 16 cycles while the walk may run and has a symbol ready
  int unsigned unpicked_run;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) unpicked_run <= 0;
    else if (walk_pick || !(walk_enable && walk_word_any)) unpicked_run <= 0;
    else unpicked_run <= unpicked_run + 1;

  walk_share_taken :
  assert property (unpicked_run < WalkShare);

  walk_load_not_empty :
  assert property (walk_load |-> walk_load_word != '0);

  // one symbol at a time is followed from a refresh that marks it to its pick, counting only
  // the cycles in which the walk may run
  logic watching;
  logic [11:0] watch_sym;
  logic [11:0] last_set_sym;
  int unsigned watch_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watch_sym <= '0;
      last_set_sym <= '0;
      watch_cycles <= 0;
    end else begin
      if (walk_set) last_set_sym <= walk_set_sym;
      if (watching) begin
        if (walk_pick_valid && walk_pick_sym == watch_sym) watching <= 1'b0;
        else if (walk_enable) watch_cycles <= watch_cycles + 1;
      end else if (walk_refresh && walk_pending[last_set_sym]) begin
        watching <= 1'b1;
        watch_sym <= last_set_sym;
        watch_cycles <= 0;
      end
    end
  end

  walk_reaches_marked_symbol :
  assert property (watching |-> watch_cycles <= WalkBound);

  // table writes and the sweep
  loc_write_held :
  assert property (loc_wr_valid && !loc_wr_done |=> loc_wr_valid && $stable(
      loc_wr_key
  ) && $stable(
      loc_wr_data
  ) && $stable(
      loc_wr_index
  ));

  exp_write_held :
  assert property (exp_wr_valid && !exp_wr_done |=> exp_wr_valid && $stable(
      exp_wr_table
  ) && $stable(
      exp_wr_addr
  ) && $stable(
      exp_wr_data
  ));

  table_writes_after_sweep :
  assert property (loc_wr_valid || exp_wr_valid |-> sweep_done);

  slot_request_is_a_pulse :
  assert property (host_slot_req |=> !host_slot_req);

  sweep_counts_up :
  assert property (sweep_active && sweep_addr != 12'hFFF |=> sweep_active && sweep_addr == $past(
      sweep_addr
  ) + 12'd1);

  sweep_ends_once :
  assert property (sweep_active && sweep_addr == 12'hFFF |=> !sweep_active && sweep_done);

  sweep_done_stays :
  assert property (sweep_done |=> sweep_done && !sweep_active);

  sweep_exclusive :
  assert property (sweep_active != sweep_done);

  no_accept_during_sweep :
  assert property (out_accept |-> sweep_done);

  // counters
  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter
    counter_steps_by_one :
    assert property (counters[c*32+:32] == $past(
        counters[c*32+:32]
    ) || counters[c*32+:32] == $past(
        counters[c*32+:32]
    ) + 32'd1);
  end

endmodule
