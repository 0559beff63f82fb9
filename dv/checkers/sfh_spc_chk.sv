module sfh_spc_chk (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    fvi_valid,
    fvi_op,
    fvi_sym,
    fvi_seq,
    fvi_kind,
    fvi_price,
    fvi_size,
    out_accept,
    fv_host_slot_req,
    out_host_slot_req,
    run,
    spc_commit,
    expected,
    any_gap,
    prov_any,
    spec_any,
    session,
    stale_all,
    issue_slot,
    takes,
    append,
    append_linked,
    append_slot,
    append_tail,
    walks_restart,
    restore,
    restore_state,
    restore_n,
    scan_pointer,
    state_write,
    state_new,
    state_from_input,
    input_state,
    replay_state,
`ifndef SFH_NO_SPEC
    walk_row,
    walk_row_seq,
    walk_closing,
    frame_end_take,
    frame_count,
    ptr_write,
    ptr_write_sym,
    ptr_write_data,
    ptr_sweep,
    ptr_sweep_sym,
    ahead_l_msg,
    ahead_l_ptr,
    ahead_r_ptr,
`else
    scan_hold,
`endif
    issue_open,
    ahead_l_valid,
    ahead_l_sym,
    ahead_l_bits,
    ahead_r_valid,
    ahead_r_sym,
    ahead_r_bits,
    flop_st,
    flop_ver,
    flop_prov,
    flop_cv,
    offsets_fresh,
    bound_fresh,
    input_valid,
    narrow_input,
    wide_input,
    narrow_replay,
    wide_replay,
    narrow_scan,
    wide_scan,
    gap_open,
    gap_first,
    oldest,
    beyond,
    beyond_load,
    beyond_cand,
    beyond_rp
);

  `include "sfh_params.vh"

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic in_ready;
  input logic [SFH_ITEM_W-1:0] in_data;
  input logic fvi_valid;
  input logic [2:0] fvi_op;
  input logic [SFH_SYM_W-1:0] fvi_sym;
  input logic [SFH_SEQ_W-1:0] fvi_seq;
  input logic [SFH_RK_W-1:0] fvi_kind;
  input logic [SFH_PRICE_W-1:0] fvi_price;
  input logic [SFH_QTY_W-1:0] fvi_size;
  input logic out_accept;
  input logic fv_host_slot_req;
  input logic out_host_slot_req;
  input logic run;
  input logic [SFH_SEQ_W-1:0] spc_commit;
  input logic [SFH_SEQ_W-1:0] expected;
  input logic any_gap;
  input logic prov_any;
  input logic spec_any;
  input logic session;
  input logic stale_all;
  input logic issue_slot;
  input logic [3:0] takes;
  input logic append;
  input logic append_linked;
  input logic [SFH_SLOT_W-1:0] append_slot;
  input logic [SFH_SLOT_W-1:0] append_tail;
  input logic walks_restart;
  input logic restore;
  input logic [SFH_SST_W-1:0] restore_state;
  input logic [SFH_SEQ_W-1:0] restore_n;
  input logic [SFH_SEQ_W-1:0] scan_pointer;
  input logic state_write;
  input logic [SFH_SST_W-1:0] state_new;
  input logic state_from_input;
  input logic [SFH_SST_W-1:0] input_state;
  input logic [SFH_SST_W-1:0] replay_state;
`ifndef SFH_NO_SPEC
  input logic walk_row;
  input logic [SFH_SEQ_W-1:0] walk_row_seq;
  input logic [3:0] walk_closing;
  input logic frame_end_take;
  input logic [SFH_COUNT_W-1:0] frame_count;
  input logic ptr_write;
  input logic [SFH_SYM_W-1:0] ptr_write_sym;
  input logic [2*SFH_SLOT_W-1:0] ptr_write_data;
  input logic ptr_sweep;
  input logic [SFH_SYM_W-1:0] ptr_sweep_sym;
  input logic ahead_l_msg;
  input logic [2*SFH_SLOT_W-1:0] ahead_l_ptr;
  input logic [2*SFH_SLOT_W-1:0] ahead_r_ptr;
`else
  input logic scan_hold;
`endif
  input logic issue_open;
  input logic ahead_l_valid;
  input logic [SFH_SYM_W-1:0] ahead_l_sym;
  input logic [SFH_SST_W+2:0] ahead_l_bits;
  input logic ahead_r_valid;
  input logic [SFH_SYM_W-1:0] ahead_r_sym;
  input logic [SFH_SST_W+1:0] ahead_r_bits;
  input logic [SFH_SST_W*SFH_NUM_SYMBOLS-1:0] flop_st;
  input logic [SFH_NUM_SYMBOLS-1:0] flop_ver;
  input logic [SFH_NUM_SYMBOLS-1:0] flop_prov;
  input logic [SFH_NUM_SYMBOLS-1:0] flop_cv;
  input logic offsets_fresh;
  input logic bound_fresh;
  input logic input_valid;
  input logic [3:0] narrow_input;
  input logic [3:0] wide_input;
  input logic [1:0] narrow_replay;
  input logic [1:0] wide_replay;
  input logic [1:0] narrow_scan;
  input logic [1:0] wide_scan;
  input logic [SFH_NUM_GAPS-1:0] gap_open;
  input logic [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_first;
  input logic [SFH_SEQ_W-1:0] oldest;
  input logic beyond;
  input logic beyond_load;
  input logic [SFH_SEQ_W-1:0] beyond_cand;
  input logic [SFH_SEQ_W-1:0] beyond_rp;

  localparam int HOST_SLOT_LIMIT = 8;

  // input handshake
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !in_ready)
  else $error("sfh_spc: input accepted before the sweep ended");

  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ))
  else $error("sfh_spc: input item changed or withdrawn before it was taken");

  // fair-value items: at most one decision a cycle, none while out_accept is low
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(takes))
  else $error("sfh_spc: two candidates decided in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) fvi_valid |-> $past(out_accept))
  else $error("sfh_spc: item issued while out_accept was low");

  assert property (@(posedge clk) disable iff (!rst_n) fvi_valid |-> $past(issue_slot))
  else $error("sfh_spc: item issued without a decision");

  // every host table write gets an empty issue slot
  assert property (@(posedge clk) disable iff (!rst_n)
    fv_host_slot_req |-> ##[1:HOST_SLOT_LIMIT] !fvi_valid)
  else $error("sfh_spc: no empty slot for a fair-value table write");

  assert property (@(posedge clk) disable iff (!rst_n)
    out_host_slot_req |-> ##[1:HOST_SLOT_LIMIT] !fvi_valid)
  else $error("sfh_spc: no empty slot for a band table write");

  // speculation states against the gap mirror
  assert property (@(posedge clk) disable iff (!rst_n) !(prov_any && any_gap))
  else $error("sfh_spc: provisional bit set while a real gap is open");

  assert property (@(posedge clk) disable iff (!rst_n) !(spec_any && !any_gap))
  else $error("sfh_spc: speculative symbol with no real gap open");

  assert property (@(posedge clk) disable iff (!rst_n)
    fvi_valid && fvi_op == 3'd0 && fvi_kind == SFH_RK_MSG_REPLAY |-> fvi_seq < expected)
  else $error("sfh_spc: walk issued a row at or above expected");

  // replayed rows of one symbol follow its chain, so each is later than the one before
  logic [SFH_SEQ_W-1:0] replay_last[SFH_NUM_SYMBOLS];
  logic [SFH_NUM_SYMBOLS-1:0] replay_seen;
  wire replay_item = fvi_valid && fvi_op == 3'd0 && fvi_kind == SFH_RK_MSG_REPLAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_seen <= '0;
    end else begin
      if (replay_item) begin
        assert (!replay_seen[fvi_sym] || fvi_seq > replay_last[fvi_sym])
        else $error("sfh_spc: REPLAY of symbol %0d out of chain order", fvi_sym);
        replay_seen[fvi_sym] <= 1'b1;
        replay_last[fvi_sym] <= fvi_seq;
      end
      if (stale_all || walks_restart) begin
        replay_seen <= '0;
      end
    end
  end

  // a walk's rows stay open until its SYM_COMMIT, which sits at the last row replayed
  logic [SFH_NUM_SYMBOLS-1:0] replay_open;
  wire sym_commit_item = fvi_valid && fvi_kind == SFH_RK_SYM_COMMIT;
  wire other_message_item = fvi_valid && fvi_op == 3'd0 && fvi_kind != SFH_RK_MSG_REPLAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_open <= '0;
    end else begin
      if (sym_commit_item) begin
        assert (replay_seen[fvi_sym] && fvi_seq == replay_last[fvi_sym])
        else $error("sfh_spc: SYM_COMMIT of symbol %0d not at its last REPLAY", fvi_sym);
      end
      if (other_message_item) begin
        assert (!replay_open[fvi_sym])
        else $error("sfh_spc: message of symbol %0d before the SYM_COMMIT of its walk", fvi_sym);
      end
      if (replay_item) begin
        replay_open[fvi_sym] <= 1'b1;
      end
      if (sym_commit_item) begin
        replay_open[fvi_sym] <= 1'b0;
      end
      if (stale_all) begin
        replay_open <= '0;
      end
    end
  end

  // record kind 9 is reserved, and no kind above SESSION is defined
  localparam logic [SFH_RK_W-1:0] RESERVED_KIND = 4'd9;

  assert property (@(posedge clk) disable iff (!rst_n)
    fvi_valid |-> fvi_kind != RESERVED_KIND && fvi_kind <= SFH_RK_SESSION)
  else $error("sfh_spc: item with reserved or undefined record kind %0d", fvi_kind);

  // commit point
  assert property (@(posedge clk) disable iff (!rst_n) spc_commit <= expected)
  else $error("sfh_spc: commit point %0d above expected %0d", spc_commit, expected);

  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      session
  ) |-> spc_commit >= $past(
      spc_commit
  ))
  else $error("sfh_spc: commit point moved backward");

  // chains grow in sequence order, compared within half the replay window
  wire [SFH_SLOT_W-1:0] append_step = append_slot - append_tail;

  assert property (@(posedge clk) disable iff (!rst_n)
    append && append_linked |-> append_step != '0 && !append_step[SFH_SLOT_W-1])
  else $error("sfh_spc: chain append out of sequence order");

  // snapshot restores
  assert property (@(posedge clk) disable iff (!rst_n) restore |-> restore_state == SFH_SST_STALE)
  else $error("sfh_spc: RESTORE for a symbol that is not stale");

  assert property (@(posedge clk) disable iff (!rst_n)
    restore |=> session || stale_all || {1'b0, scan_pointer} <= {1'b0, $past(
      restore_n
  )} + 65'd1)
  else $error("sfh_spc: scan pointer above N+1 after a restore");

  assert property (@(posedge clk) disable iff (!rst_n) scan_pointer <= spc_commit)
  else $error("sfh_spc: scan pointer above the commit point");

  assert property (@(posedge clk) disable iff (!rst_n)
    state_write && state_new == SFH_SST_SPEC |->
      (state_from_input ? input_state : replay_state) inside {SFH_SST_CLEAN, SFH_SST_SPEC})
  else $error("sfh_spc: symbol made speculative from a state other than clean or speculative");

  // lost intervals seen on the item stream bound every accepted snapshot from below
  logic [SFH_SEQ_W:0] lost_high;
  logic lost_high_known;
  wire lost_item = fvi_valid && fvi_op == 3'd3 && fvi_kind == SFH_RK_LOST;
  wire session_item = fvi_valid && fvi_op == 3'd3 && fvi_kind == SFH_RK_SESSION;
  wire [SFH_SEQ_W:0] lost_item_end = {1'b0, fvi_seq} + {49'd0, fvi_price[SFH_COUNT_W-1:0]};
  wire [SFH_SEQ_W:0] session_first = {17'd0, fvi_size[15:0], fvi_price};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_high <= '0;
      lost_high_known <= 1'b1;
    end else begin
      if (fvi_valid && fvi_op == 3'd2) begin
        assert (fvi_kind == SFH_RK_RESTORE)
        else $error("sfh_spc: snapshot item with record kind %0d", fvi_kind);
        assert (!lost_high_known || {1'b0, fvi_seq} + 65'd1 >= lost_high)
        else
          $error(
              "sfh_spc: RESTORE as of %0d below the lost interval ending at %0d", fvi_seq, lost_high
          );
      end
      if (lost_item && lost_item_end > lost_high) begin
        lost_high <= lost_item_end;
        if (&fvi_price[SFH_COUNT_W-1:0]) lost_high_known <= 1'b0;
      end
      if (session_item) begin
        lost_high <= session_first;
        lost_high_known <= 1'b1;
      end
    end
  end

`ifndef SFH_NO_SPEC
  // walk chase and closing
  localparam int CLOSE_SLACK = 32;

  assert property (@(posedge clk) disable iff (!rst_n) walk_row |-> walk_row_seq < expected)
  else $error("sfh_spc: walk read a row at or above expected");

  logic [SFH_COUNT_W-1:0] close_frame_count;
  logic [SFH_COUNT_W-1:0] close_count[4];
  int unsigned close_age[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_frame_count <= '0;
      for (int c = 0; c < 4; c++) close_age[c] <= 0;
    end else begin
      if (frame_end_take) close_frame_count <= frame_count;
      for (int c = 0; c < 4; c++) begin
        if (!walk_closing[c]) begin
          close_age[c]   <= 0;
          close_count[c] <= frame_end_take ? frame_count : close_frame_count;
        end else if (issue_open) begin
          assert (close_age[c] < 2 * int'(close_count[c]) + CLOSE_SLACK)
          else
            $error(
                "sfh_spc: walk context %0d still closing %0d issue cycles after a frame of %0d",
                c,
                close_age[c],
                close_count[c]
            );
          close_age[c] <= close_age[c] + 1;
        end
      end
    end
  end
  // chain pointers seen by a decision equal the pointer RAM, kept here as a plain array
  logic [2*SFH_SLOT_W-1:0] ptr_shadow[SFH_NUM_SYMBOLS];

  always_ff @(posedge clk) begin
    if (ptr_sweep) ptr_shadow[ptr_sweep_sym] <= '0;
    else if (ptr_write) ptr_shadow[ptr_write_sym] <= ptr_write_data;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    ahead_l_msg && flop_cv[ahead_l_sym] |-> ahead_l_ptr == ptr_shadow[ahead_l_sym])
  else
    $error(
        "sfh_spc: chain pointers %h of symbol %0d for the input differ from the RAM %h",
        ahead_l_ptr,
        ahead_l_sym,
        ptr_shadow[ahead_l_sym]
    );

  assert property (@(posedge clk) disable iff (!rst_n)
    ahead_r_valid && flop_cv[ahead_r_sym] |-> ahead_r_ptr == ptr_shadow[ahead_r_sym])
  else
    $error(
        "sfh_spc: chain pointers %h of symbol %0d for the candidate differ from the RAM %h",
        ahead_r_ptr,
        ahead_r_sym,
        ptr_shadow[ahead_r_sym]
    );
`else
  // without speculation nothing is speculated, linked or walked
  assert property (@(posedge clk) disable iff (!rst_n)
    fvi_valid |-> !(fvi_kind inside {SFH_RK_MSG_SPECULATIVE, SFH_RK_MSG_REPLAY, SFH_RK_SYM_COMMIT}))
  else $error("sfh_spc: record kind %0d issued without speculation", fvi_kind);

  assert property (@(posedge clk) disable iff (!rst_n)
    state_write |-> !(state_new inside {SFH_SST_SPEC, SFH_SST_LAGGING}))
  else $error("sfh_spc: symbol made speculative or lagging without speculation");

  assert property (@(posedge clk) disable iff (!rst_n) !spec_any && !append)
  else $error("sfh_spc: speculative symbol or chain append without speculation");

  // rows due for the scan exactly while a symbol is poisoned or restoring
  logic rows_held;

  always_comb begin
    rows_held = 1'b0;
    for (int sym = 0; sym < SFH_NUM_SYMBOLS; sym++)
      if (flop_st[sym*SFH_SST_W+:SFH_SST_W] inside {SFH_SST_POISONED, SFH_SST_RESTORING})
        rows_held = 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) rows_held |-> sfh_spc.u_mirror.rows_due_q)
  else $error("sfh_spc: a symbol is poisoned or restoring while no rows are due for the scan");

  // the scan holds the window base only for rows a poisoned or restoring symbol still needs
  assert property (@(posedge clk) disable iff (!rst_n) sfh_spc.u_mirror.rows_due_q |-> rows_held)
  else $error("sfh_spc: rows are due for the scan with no symbol poisoned or restoring");

  // an input item held for the end of the scan waits a bounded number of decision cycles
  localparam int SCAN_HOLD_LIMIT = 24;
  int hold_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_cycles <= 0;
    end else if (!scan_hold) begin
      hold_cycles <= 0;
    end else if (issue_open) begin
      hold_cycles <= hold_cycles + 1;
      assert (hold_cycles < SCAN_HOLD_LIMIT)
      else $error("sfh_spc: input held for the scan end longer than %0d cycles", SCAN_HOLD_LIMIT);
    end
  end
`endif

  // state read a stage ahead equals the flops when its candidate is decided
  wire [SFH_SST_W+2:0] flop_l_bits = {
    flop_st[ahead_l_sym*SFH_SST_W+:SFH_SST_W],
    flop_ver[ahead_l_sym],
    flop_prov[ahead_l_sym],
    flop_cv[ahead_l_sym]
  };
  wire [SFH_SST_W+1:0] flop_r_bits = {
    flop_st[ahead_r_sym*SFH_SST_W+:SFH_SST_W], flop_ver[ahead_r_sym], flop_cv[ahead_r_sym]
  };

  assert property (@(posedge clk) disable iff (!rst_n) ahead_l_valid |-> ahead_l_bits == flop_l_bits)
  else $error("sfh_spc: state of symbol %0d read ahead for the input differs from its flops", ahead_l_sym);

  assert property (@(posedge clk) disable iff (!rst_n) ahead_r_valid |-> ahead_r_bits == flop_r_bits)
  else $error("sfh_spc: state of symbol %0d read ahead for the candidate differs from its flops", ahead_r_sym);

  // narrow compares on registered offsets equal the full-width compares
  assert property (@(posedge clk) disable iff (!rst_n)
    input_valid && offsets_fresh |-> narrow_input == wide_input)
  else $error("sfh_spc: input compares %b, full width %b", narrow_input, wide_input);

  assert property (@(posedge clk) disable iff (!rst_n)
    ahead_r_valid && offsets_fresh |-> narrow_replay == wide_replay)
  else $error("sfh_spc: candidate compares %b, full width %b", narrow_replay, wide_replay);

  assert property (@(posedge clk) disable iff (!rst_n)
    offsets_fresh |-> narrow_scan[1] == wide_scan[1])
  else $error("sfh_spc: scan pointer behind C %b, full width %b", narrow_scan[1], wide_scan[1]);

  assert property (@(posedge clk) disable iff (!rst_n) bound_fresh |-> narrow_scan == wide_scan)
  else $error("sfh_spc: scan compares %b, full width %b", narrow_scan, wide_scan);

  // oldest open gap and the beyond bit against a walk through the gaps in turn
  logic [SFH_SEQ_W-1:0] chain_oldest;
  logic [SFH_SEQ_W-1:0] chain_oldest_q;
  logic chain_beyond_q;

  always_comb begin
    chain_oldest = '1;
    for (int g = 0; g < SFH_NUM_GAPS; g++)
      if (gap_open[g] && gap_first[g*SFH_SEQ_W+:SFH_SEQ_W] < chain_oldest)
        chain_oldest = gap_first[g*SFH_SEQ_W+:SFH_SEQ_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_oldest_q <= '1;
      chain_beyond_q <= 1'b0;
    end else begin
      chain_oldest_q <= chain_oldest;
      chain_beyond_q <= (beyond_load ? beyond_cand : beyond_rp) >= chain_oldest;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) oldest == chain_oldest_q)
  else $error("sfh_spc: oldest gap %0d, the gaps in turn give %0d", oldest, chain_oldest_q);

  assert property (@(posedge clk) disable iff (!rst_n) beyond == chain_beyond_q)
  else $error("sfh_spc: beyond bit %b, the gaps in turn give %b", beyond, chain_beyond_q);

  // rows the rescan of a restore has not read yet
  // The row write and its sequence number are taken from the bound instance by name, because the
  // bind has no port for them.
  localparam logic [SFH_SEQ_W:0] RESCAN_ROWS = SFH_REPLAY_DEPTH;

  assert property (@(posedge clk) disable iff (!rst_n)
    sfh_spc.row_we && scan_pointer < spc_commit |->
      {1'b0, sfh_spc.s1_seq} < {1'b0, scan_pointer} + RESCAN_ROWS)
  else $error("sfh_spc: row %0d written over row %0d, which the rescan from %0d has not read",
              sfh_spc.s1_seq, sfh_spc.s1_seq - RESCAN_ROWS[SFH_SEQ_W-1:0], scan_pointer);

  // rows a gap, a scan or a walk still needs
  // While any of them is open, a row written lies below the controller's window base plus the
  // replay depth, whatever the arbiter's view of that base was when it passed the frame on.
  logic [SFH_SEQ_W-1:0] window_base;
  logic window_held;

  always_comb begin
    window_base = sfh_spc.spc_walk_low < spc_commit ? sfh_spc.spc_walk_low : spc_commit;
    window_held = any_gap || sfh_spc.scanning_q || sfh_spc.spc_walks_pending ||
        scan_pointer < spc_commit;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    sfh_spc.row_we && window_held |-> {1'b0, sfh_spc.s1_seq} < {1'b0, window_base} + RESCAN_ROWS)
  else $error("sfh_spc: row %0d written over row %0d, below the window base %0d",
              sfh_spc.s1_seq, sfh_spc.s1_seq - RESCAN_ROWS[SFH_SEQ_W-1:0], window_base);

  // A lost interval that ends above expected is a gap the arbiter declared lost as it left B-wait.
  // Expected takes its end with C, and no walk is pending from that cycle on.
  logic lost_above_q;
  logic [SFH_SEQ_W-1:0] lost_above_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_above_q <= 1'b0;
      lost_above_end_q <= '0;
    end else begin
      lost_above_q <= sfh_spc.lost_mark && sfh_spc.s1_end_q > expected;
      lost_above_end_q <= sfh_spc.s1_end_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) lost_above_q |-> expected == lost_above_end_q)
  else $error("sfh_spc: expected %0d after a lost interval ending at %0d above it", expected,
              lost_above_end_q);

`ifndef SFH_NO_SPEC
  assert property (@(posedge clk) disable iff (!rst_n) lost_above_q |-> !sfh_spc.spc_walks_pending)
  else $error("sfh_spc: walks pending after a lost interval ending at %0d above expected",
              lost_above_end_q);
`endif

  // frame ends and lost reports are told to the arbiter once each
  assert property (@(posedge clk) disable iff (!rst_n)
    sfh_spc.u_mirror.lost_pend_q != '1 || !sfh_spc.u_mirror.lost_mark)
  else $error("sfh_spc: more lost reports waiting to be told than the count holds");

  // sequence number held by every slot of the replay buffer
  logic [SFH_SEQ_W-1:0] row_shadow[SFH_REPLAY_DEPTH];
  logic [SFH_REPLAY_DEPTH-1:0] row_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_known <= '0;
    end else if (sfh_spc.row_we) begin
      row_known[sfh_spc.s1_slot] <= 1'b1;
      row_shadow[sfh_spc.s1_slot] <= sfh_spc.s1_seq;
    end
  end

  // a row applied from the buffer is still the row its sequence number names
  wire row_decided = sfh_spc.u_decide.r_take && sfh_spc.fire && sfh_spc.op == 3'd0;

  assert property (@(posedge clk) disable iff (!rst_n)
    row_decided |-> row_known[sfh_spc.rp_slot] && row_shadow[sfh_spc.rp_slot] == sfh_spc.rp_seq)
  else $error("sfh_spc: row %0d applied from slot %0d, which holds row %0d",
              sfh_spc.rp_seq, sfh_spc.rp_slot, row_shadow[sfh_spc.rp_slot]);

`ifndef SFH_NO_SPEC
  // a walk reads the rows of its own symbol, before they are overwritten
  wire [SFH_SLOT_W-1:0] walk_row_slot = sfh_spc.u_replay.u_walk.row_slot_next;

  assert property (@(posedge clk) disable iff (!rst_n)
    walk_row |-> row_known[walk_row_slot] && row_shadow[walk_row_slot] == walk_row_seq)
  else $error("sfh_spc: walk read row %0d from slot %0d, which holds row %0d",
              walk_row_seq, walk_row_slot, row_shadow[walk_row_slot]);

  assert property (@(posedge clk) disable iff (!rst_n)
    row_decided && sfh_spc.rp_src == SFH_SPC_SRC_ROW |->
      sfh_spc.rp_row[SFH_ROW_SYM_LSB+:SFH_SYM_W] == sfh_spc.rp_sym)
  else $error("sfh_spc: walk of symbol %0d replayed row %0d of symbol %0d",
              sfh_spc.rp_sym, sfh_spc.rp_seq, sfh_spc.rp_row[SFH_ROW_SYM_LSB+:SFH_SYM_W]);

  // no row write reaches the last row decided by a running walk, nor the bound the arbiter gets
  localparam logic [SFH_SEQ_W:0] WALK_ROWS = SFH_REPLAY_DEPTH;

  always_ff @(posedge clk) begin
    if (rst_n && sfh_spc.row_we) begin
      for (int c = 0; c < 4; c++) begin
        if (sfh_spc.u_replay.u_walk.cst_q[c] == 2'd2 && sfh_spc.u_replay.u_walk.cbuilt_q[c])
          assert ({1'b0, sfh_spc.s1_seq} < {1'b0, sfh_spc.u_replay.u_walk.clast_seq_q[c]} + WALK_ROWS)
          else $error("sfh_spc: row %0d written over the last row %0d decided by walk context %0d",
                      sfh_spc.s1_seq, sfh_spc.u_replay.u_walk.clast_seq_q[c], c);
      end
      if (sfh_spc.spc_walks_pending)
        assert ({1'b0, sfh_spc.s1_seq} < {1'b0, sfh_spc.spc_walk_low} + WALK_ROWS)
        else $error("sfh_spc: row %0d written 8,192 or more above the walk bound %0d",
                    sfh_spc.s1_seq, sfh_spc.spc_walk_low);
    end
  end

  // A walk counts its head back from expected, which is exact only within 8,192 of every row
  // still to be walked.
  assert property (@(posedge clk) disable iff (!rst_n)
    sfh_spc.spc_walks_pending |-> {1'b0, expected} <= {1'b0, sfh_spc.spc_walk_low} + WALK_ROWS)
  else $error("sfh_spc: expected %0d more than 8,192 above the walk bound %0d",
              expected, sfh_spc.spc_walk_low);

  // a walk never replays a row at or below the point its symbol was applied to
  logic [SFH_SEQ_W-1:0] applied_point[SFH_NUM_SYMBOLS];
  logic [SFH_NUM_SYMBOLS-1:0] applied_known;
  wire committed_item = fvi_valid && fvi_op == 3'd0 && fvi_kind == SFH_RK_MSG_COMMITTED;
  wire restore_item = fvi_valid && fvi_op == 3'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_known <= '0;
    end else begin
      if (replay_item) begin
        assert (!applied_known[fvi_sym] || fvi_seq > applied_point[fvi_sym])
        else $error("sfh_spc: REPLAY of row %0d of symbol %0d, applied up to %0d",
                    fvi_seq, fvi_sym, applied_point[fvi_sym]);
      end
      if (replay_item || committed_item || restore_item) begin
        applied_known[fvi_sym] <= 1'b1;
        applied_point[fvi_sym] <= fvi_seq;
      end
      if (session) applied_known <= '0;
    end
  end
`endif

endmodule
