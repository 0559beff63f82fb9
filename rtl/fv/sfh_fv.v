module sfh_fv (
    clk,
    rst_n,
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
    rec_valid,
    rec_kind,
    rec_sym,
    rec_seq,
    rec_value,
    rec_hedge,
    exp_wr_valid,
    exp_wr_table,
    exp_wr_addr,
    exp_wr_data,
    exp_wr_done,
    host_slot_req,
    sweep_active,
    sweep_addr
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;
  input wire fvi_valid;
  input wire [2:0] fvi_op;
  input wire [SFH_SYM_W-1:0] fvi_sym;
  input wire fvi_rd_bank;
  input wire fvi_wr_bank;
  input wire [SFH_SEQ_W-1:0] fvi_seq;
  input wire [SFH_ACTION_W-1:0] fvi_action;
  input wire [SFH_PRICE_W-1:0] fvi_price;
  input wire [SFH_QTY_W-1:0] fvi_size;
  input wire [SFH_TICK_W-1:0] fvi_tick;
  input wire fvi_tick_low;
  input wire [SFH_PRICE_W-1:0] fvi_ask_price;
  input wire [SFH_QTY_W-1:0] fvi_ask_size;
  input wire [SFH_RK_W-1:0] fvi_kind;
  input wire [1:0] fvi_hedge;
  output wire rec_valid;
  output wire [SFH_RK_W-1:0] rec_kind;
  output wire [SFH_SYM_W-1:0] rec_sym;
  output wire [SFH_SEQ_W-1:0] rec_seq;
  output wire [SFH_FV_W-1:0] rec_value;
  output wire [1:0] rec_hedge;
  input wire exp_wr_valid;
  input wire [1:0] exp_wr_table;
  input wire [SFH_EXP_ADDR_W-1:0] exp_wr_addr;
  input wire [SFH_ALPHA_W-1:0] exp_wr_data;
  output wire exp_wr_done;
  output wire host_slot_req;
  input wire sweep_active;
  input wire [SFH_SYM_W-1:0] sweep_addr;

  localparam [2:0] OP_APPLY = 3'd0;
  localparam [2:0] OP_READ = 3'd1;
  localparam [2:0] OP_SNAP = 3'd2;

  localparam [1:0] MODE_KEEP = 2'd0;
  localparam [1:0] MODE_LOAD = 2'd1;
  localparam [1:0] MODE_ZERO = 2'd2;
  localparam [1:0] MODE_EWMA = 2'd3;

  localparam [1:0] SOURCE_BOOK = 2'd0;
  localparam [1:0] SOURCE_TRADE = 2'd1;
  localparam [1:0] SOURCE_NONE = 2'd2;

  localparam integer LOOP_STAGE = 17;
  localparam integer WRITE_STAGE = 18;
  localparam integer RETIRE_STAGE = 19;
  localparam integer DIST_W = 5;
  localparam integer TICK_LOW_W = SFH_ROW_TICK_W;
  localparam integer TICK_HIGH_W = SFH_TICK_W - SFH_ROW_TICK_W;
  localparam integer MARK_W = SFH_FV_W - SFH_PRICE_W;
  localparam integer KNOWN_STAGE = WRITE_STAGE - 1;
  localparam integer GRAB_STAGE_S2 = WRITE_STAGE - 2;
  localparam [DIST_W-1:0] KNOWN_DIST = KNOWN_STAGE[DIST_W-1:0];
  localparam [DIST_W-1:0] GRAB_DIST_S2 = GRAB_STAGE_S2[DIST_W-1:0];

  // pipeline registers, indexed by stage
  reg                    valid_q   [1:RETIRE_STAGE];
  reg                    writer_q  [1:RETIRE_STAGE];
  reg                    emit_q    [ 3:WRITE_STAGE];
  reg  [  SFH_SYM_W-1:0] sym_q     [1:RETIRE_STAGE];
  reg                    wr_bank_q [1:RETIRE_STAGE];
  reg  [   SFH_RK_W-1:0] kind_q    [ 1:WRITE_STAGE];
  reg  [            1:0] hedge_q   [ 1:WRITE_STAGE];
  reg  [SFH_STATE_W-1:0] state_q   [2:RETIRE_STAGE];
  reg  [   SFH_FV_W-1:0] fv_prev_q [  2:LOOP_STAGE];
  reg                    fv_ready_q[  2:LOOP_STAGE];
  reg  [     DIST_W-1:0] dist_q    [  2:LOOP_STAGE];

  wire [   SFH_FV_W-1:0] fv_s18;
  reg  [SFH_STATE_W-1:0] fwd_state [3:RETIRE_STAGE];

  // state of every older item as it will be written
  always @(*) begin : p_fwd_state
    integer stage;
    for (stage = 3; stage <= RETIRE_STAGE; stage = stage + 1) begin
      fwd_state[stage] = state_q[stage];
    end
    fwd_state[WRITE_STAGE][SFH_SST_FV_LSB+:SFH_FV_W] = fv_s18;
  end

  // control pipeline
  always @(posedge clk or negedge rst_n) begin : p_control
    integer stage;
    if (!rst_n) begin
      for (stage = 1; stage <= RETIRE_STAGE; stage = stage + 1) begin
        valid_q[stage]  <= 1'b0;
        writer_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1]  <= fvi_valid;
      writer_q[1] <= fvi_valid && ((fvi_op == OP_APPLY) || (fvi_op == OP_SNAP));
      for (stage = 2; stage <= RETIRE_STAGE; stage = stage + 1) begin
        valid_q[stage]  <= valid_q[stage-1];
        writer_q[stage] <= writer_q[stage-1];
      end
    end
  end

  // newest whole tick issued, the reference for replayed rows
  reg [SFH_TICK_W-1:0] ref_tick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_tick_q <= {SFH_TICK_W{1'b0}};
    end else if (fvi_valid && ((fvi_op == OP_APPLY) || (fvi_op == OP_SNAP)) && !fvi_tick_low) begin
      ref_tick_q <= fvi_tick;
    end
  end

  always @(posedge clk) begin : p_tags
    integer stage;
    sym_q[1]     <= fvi_sym;
    wr_bank_q[1] <= fvi_wr_bank;
    kind_q[1]    <= fvi_kind;
    hedge_q[1]   <= fvi_hedge;
    for (stage = 2; stage <= RETIRE_STAGE; stage = stage + 1) begin
      sym_q[stage]     <= sym_q[stage-1];
      wr_bank_q[stage] <= wr_bank_q[stage-1];
    end
    for (stage = 2; stage <= WRITE_STAGE; stage = stage + 1) begin
      kind_q[stage]  <= kind_q[stage-1];
      hedge_q[stage] <= hedge_q[stage-1];
    end
  end

  // stage 0: match older writers on symbol and physical bank
  reg [WRITE_STAGE:1] hit;
  reg [WRITE_STAGE:2] far_sel;
  reg [   DIST_W-1:0] far_dist;
  reg                 far_seen;

  always @(*) begin : p_match
    integer stage;
    far_sel  = {(WRITE_STAGE - 1) {1'b0}};
    far_dist = {DIST_W{1'b0}};
    far_seen = 1'b0;
    for (stage = 1; stage <= WRITE_STAGE; stage = stage + 1) begin
      hit[stage] = writer_q[stage] && (sym_q[stage] == fvi_sym) &&
          (wr_bank_q[stage] == fvi_rd_bank);
    end
    for (stage = 2; stage <= WRITE_STAGE; stage = stage + 1) begin
      if (hit[stage] && !far_seen) begin
        far_sel[stage] = 1'b1;
        far_dist       = stage[DIST_W-1:0];
        far_seen       = 1'b1;
      end
    end
  end

  // state banks
  wire reads_state = fvi_valid && ((fvi_op == OP_APPLY) || (fvi_op == OP_READ));
  wire [SFH_STATE_W-1:0] bank_rdata[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_we = sweep_active || (writer_q[WRITE_STAGE] && (wr_bank_q[WRITE_STAGE] == bank));

      sfh_ram_1r1w #(
          .DEPTH (SFH_NUM_SYMBOLS),
          .WIDTH (SFH_STATE_W),
          .ADDR_W(SFH_SYM_W)
      ) u_state (
          .clk  (clk),
          .re   (reads_state && (fvi_rd_bank == bank)),
          .raddr(fvi_sym),
          .rdata(bank_rdata[bank]),
          .we   (bank_we),
          .waddr(sweep_active ? sweep_addr : sym_q[WRITE_STAGE]),
          .wdata(sweep_active ? {SFH_STATE_W{1'b0}} : fwd_state[WRITE_STAGE])
      );
    end
  endgenerate

  reg [             2:0] op_s1;
  reg                    rd_bank_s1;
  reg [   SFH_SEQ_W-1:0] seq_s1;
  reg [SFH_ACTION_W-1:0] action_s1;
  reg [ SFH_PRICE_W-1:0] price_s1;
  reg [   SFH_QTY_W-1:0] size_s1;
  reg [  SFH_TICK_W-1:0] tick_s1;
  reg                    tick_low_s1;
  reg [  SFH_TICK_W-1:0] ref_tick_s1;
  reg [ SFH_PRICE_W-1:0] ask_price_s1;
  reg [   SFH_QTY_W-1:0] ask_size_s1;
  reg                    near_s1;
  reg                    far_hit_s1;
  reg [   WRITE_STAGE:2] far_sel_s1;
  reg [      DIST_W-1:0] far_dist_s1;

  always @(posedge clk) begin
    op_s1        <= fvi_op;
    rd_bank_s1   <= fvi_rd_bank;
    seq_s1       <= fvi_seq;
    action_s1    <= fvi_action;
    price_s1     <= fvi_price;
    size_s1      <= fvi_size;
    tick_s1      <= fvi_tick;
    tick_low_s1  <= fvi_tick_low;
    ref_tick_s1  <= ref_tick_q;
    ask_price_s1 <= fvi_ask_price;
    ask_size_s1  <= fvi_ask_size;
    near_s1      <= hit[1];
    far_hit_s1   <= far_seen;
    far_sel_s1   <= far_sel;
    far_dist_s1  <= far_dist;
  end

  // stage 1: newest older write of the bank, or the bank itself
  reg [SFH_STATE_W-1:0] far_state;

  always @(*) begin : p_far
    integer stage;
    far_state = {SFH_STATE_W{1'b0}};
    for (stage = 2; stage <= WRITE_STAGE; stage = stage + 1) begin
      far_state = far_state | ({SFH_STATE_W{far_sel_s1[stage]}} & fwd_state[stage+1]);
    end
  end

  wire [SFH_STATE_W-1:0] merged = far_hit_s1 ? far_state : bank_rdata[rd_bank_s1];

  // high tick half nearest the reference, within 2^31 either side
  wire [TICK_LOW_W-1:0] ref_low_s1 = ref_tick_s1[TICK_LOW_W-1:0];
  wire [TICK_HIGH_W-1:0] ref_high_s1 = ref_tick_s1[SFH_TICK_W-1:TICK_LOW_W];
  wire [TICK_LOW_W-1:0] row_low_s1 = tick_s1[TICK_LOW_W-1:0];
  wire [TICK_LOW_W-1:0] ref_diff_s1 = row_low_s1 - ref_low_s1;
  wire [TICK_HIGH_W-1:0] ref_near_high_s1 = ref_diff_s1[TICK_LOW_W-1] ?
      ref_high_s1 - {{(TICK_HIGH_W - 1) {1'b0}}, (row_low_s1 > ref_low_s1)} :
      ref_high_s1 + {{(TICK_HIGH_W - 1) {1'b0}}, (row_low_s1 < ref_low_s1)};

  // a fair value still being computed is picked up when its writer reaches the write stage
  wire far_fv_known = !far_hit_s1 || (far_dist_s1 >= KNOWN_DIST);

  reg [2:0] op_s2;
  reg [SFH_SEQ_W-1:0] seq_s2;
  reg [SFH_ACTION_W-1:0] action_s2;
  reg [SFH_PRICE_W-1:0] price_s2;
  reg [SFH_QTY_W-1:0] size_s2;
  reg [SFH_TICK_W-1:0] tick_s2;
  reg tick_low_s2;
  reg [TICK_HIGH_W-1:0] ref_high_s2;
  reg [SFH_PRICE_W-1:0] ask_price_s2;
  reg [SFH_QTY_W-1:0] ask_size_s2;
  reg near_s2;

  always @(posedge clk) begin
    op_s2         <= op_s1;
    seq_s2        <= seq_s1;
    action_s2     <= action_s1;
    price_s2      <= price_s1;
    size_s2       <= size_s1;
    tick_s2       <= tick_s1;
    tick_low_s2   <= tick_low_s1;
    ref_high_s2   <= ref_near_high_s1;
    ask_price_s2  <= ask_price_s1;
    ask_size_s2   <= ask_size_s1;
    near_s2       <= near_s1;
    state_q[2]    <= merged;
    fv_prev_q[2]  <= merged[SFH_SST_FV_LSB+:SFH_FV_W];
    fv_ready_q[2] <= !near_s1 && far_fv_known;
    dist_q[2]     <= near_s1 ? {{(DIST_W - 1) {1'b0}}, 1'b1} : far_dist_s1;
  end

  // stage 2: book, applied point and valid bits, with the previous item forwarded
  wire [SFH_STATE_W-1:0] old_state = near_s2 ? state_q[3] : state_q[2];
  wire [SFH_PRICE_W-1:0] old_bid_price = old_state[SFH_SST_BID_PX_LSB+:SFH_PRICE_W];
  wire [SFH_QTY_W-1:0] old_bid_size = old_state[SFH_SST_BID_SZ_LSB+:SFH_QTY_W];
  wire [SFH_PRICE_W-1:0] old_ask_price = old_state[SFH_SST_ASK_PX_LSB+:SFH_PRICE_W];
  wire [SFH_QTY_W-1:0] old_ask_size = old_state[SFH_SST_ASK_SZ_LSB+:SFH_QTY_W];
  wire [TICK_LOW_W-1:0] old_tick_low = old_state[SFH_SST_TICK_LSB+:TICK_LOW_W];
  wire [TICK_HIGH_W-1:0] old_tick_high = old_state[SFH_SST_TICK_HIGH_LSB+:TICK_HIGH_W];
  wire [SFH_TICK_W-1:0] old_tick = {old_tick_high, old_tick_low};
  wire [SFH_SEQ_W-1:0] old_applied = old_state[SFH_SST_APPLIED_LSB+:SFH_SEQ_W];
  wire old_fv_valid = old_state[SFH_SST_FV_VALID_BIT];
  wire old_tick_valid = old_state[SFH_SST_TICK_VALID_BIT];

  wire is_apply = (op_s2 == OP_APPLY);
  wire is_read = (op_s2 == OP_READ);
  wire is_snap = (op_s2 == OP_SNAP);
  wire is_mark = !is_apply && !is_read && !is_snap;

  wire suppress = is_apply && (seq_s2 <= old_applied);
  wire applies = is_apply && !suppress;
  wire set_bid = applies && (action_s2 == SFH_ACT_BID);
  wire set_ask = applies && (action_s2 == SFH_ACT_ASK);
  wire trade = applies && (action_s2 == SFH_ACT_TRADE);

  wire [SFH_PRICE_W-1:0] new_bid_price = is_snap ? price_s2 : (set_bid ? price_s2 : old_bid_price);
  wire [SFH_QTY_W-1:0] new_bid_size = is_snap ? size_s2 : (set_bid ? size_s2 : old_bid_size);
  wire [SFH_PRICE_W-1:0] new_ask_price = is_snap ? ask_price_s2 :
      (set_ask ? price_s2 : old_ask_price);
  wire [SFH_QTY_W-1:0] new_ask_size = is_snap ? ask_size_s2 : (set_ask ? size_s2 : old_ask_size);

  wire two_sided = (new_bid_size != 0) && (new_ask_size != 0);
  wire book_obs = (set_bid || set_ask) && two_sided;
  wire observes = book_obs || trade;
  wire snap_mp = is_snap && two_sided;

  // a replayed row keeps only the low tick bits, so its high half comes from the reference
  wire [SFH_TICK_W-1:0] item_tick = tick_low_s2 ? {ref_high_s2, tick_s2[TICK_LOW_W-1:0]} : tick_s2;
  wire [SFH_TICK_W-1:0] new_tick = (is_snap || observes) ? item_tick : old_tick;

  wire [SFH_STATE_W-1:0] new_state;

  assign new_state[SFH_SST_BID_PX_LSB+:SFH_PRICE_W] = new_bid_price;
  assign new_state[SFH_SST_BID_SZ_LSB+:SFH_QTY_W] = new_bid_size;
  assign new_state[SFH_SST_ASK_PX_LSB+:SFH_PRICE_W] = new_ask_price;
  assign new_state[SFH_SST_ASK_SZ_LSB+:SFH_QTY_W] = new_ask_size;
  assign new_state[SFH_SST_FV_LSB+:SFH_FV_W] = {SFH_FV_W{1'b0}};
  assign new_state[SFH_SST_TICK_LSB+:TICK_LOW_W] = new_tick[TICK_LOW_W-1:0];
  assign new_state[SFH_SST_TICK_HIGH_LSB+:TICK_HIGH_W] = new_tick[SFH_TICK_W-1:TICK_LOW_W];
  assign new_state[SFH_SST_APPLIED_LSB+:SFH_SEQ_W] = (is_read || suppress) ? old_applied : seq_s2;
  assign new_state[SFH_SST_FV_VALID_BIT] = is_snap ? snap_mp : (observes || old_fv_valid);
  assign new_state[SFH_SST_TICK_VALID_BIT] = is_snap || observes || old_tick_valid;

  reg [1:0] mode;
  reg [1:0] source;

  always @(*) begin
    if (observes) begin
      mode = old_fv_valid ? MODE_EWMA : MODE_LOAD;
    end else if (is_snap) begin
      mode = snap_mp ? MODE_LOAD : MODE_ZERO;
    end else begin
      mode = MODE_KEEP;
    end
    if (trade) begin
      source = SOURCE_TRADE;
    end else if (book_obs || snap_mp) begin
      source = SOURCE_BOOK;
    end else begin
      source = SOURCE_NONE;
    end
  end

  reg [1:0] mode_s3;
  reg [1:0] source_s3;
  reg [SFH_TICK_W-1:0] tick_s3;
  reg [SFH_TICK_W-1:0] last_tick_s3;
  reg last_tick_valid_s3;
  reg [SFH_PRICE_W-1:0] price_s3;

  always @(posedge clk) begin : p_state
    integer stage;
    mode_s3            <= mode;
    source_s3          <= source;
    tick_s3            <= item_tick;
    last_tick_s3       <= old_tick;
    last_tick_valid_s3 <= old_tick_valid;
    price_s3           <= price_s2;
    state_q[3]         <= new_state;
    for (stage = 4; stage <= WRITE_STAGE; stage = stage + 1) begin
      state_q[stage] <= state_q[stage-1];
    end
    state_q[RETIRE_STAGE] <= fwd_state[WRITE_STAGE];
  end

  always @(posedge clk or negedge rst_n) begin : p_emit
    integer stage;
    if (!rst_n) begin
      for (stage = 3; stage <= WRITE_STAGE; stage = stage + 1) begin
        emit_q[stage] <= 1'b0;
      end
    end else begin
      emit_q[3] <= valid_q[2] && !suppress;
      for (stage = 4; stage <= WRITE_STAGE; stage = stage + 1) begin
        emit_q[stage] <= emit_q[stage-1];
      end
    end
  end

  // previous fair value, a marker's value rides through the loop unchanged
  always @(posedge clk) begin
    if (is_mark) begin
      fv_prev_q[3] <= {size_s2[MARK_W-1:0], price_s2};
    end else if (!fv_ready_q[2] && (dist_q[2] == GRAB_DIST_S2)) begin
      fv_prev_q[3] <= fv_s18;
    end else begin
      fv_prev_q[3] <= fv_prev_q[2];
    end
    fv_ready_q[3] <= is_mark || fv_ready_q[2] || (dist_q[2] == GRAB_DIST_S2);
    dist_q[3]     <= dist_q[2];
  end

  genvar chain;
  generate
    for (chain = 4; chain <= LOOP_STAGE; chain = chain + 1) begin : g_fv_chain
      localparam integer GRAB_STAGE = WRITE_STAGE - chain + 1;
      localparam [DIST_W-1:0] GRAB_DIST = GRAB_STAGE[DIST_W-1:0];

      always @(posedge clk) begin
        if (!fv_ready_q[chain-1] && (dist_q[chain-1] == GRAB_DIST)) begin
          fv_prev_q[chain]  <= fv_s18;
          fv_ready_q[chain] <= 1'b1;
        end else begin
          fv_prev_q[chain]  <= fv_prev_q[chain-1];
          fv_ready_q[chain] <= fv_ready_q[chain-1];
        end
        dist_q[chain] <= dist_q[chain-1];
      end
    end
  endgenerate

  // microprice
  wire [SFH_FV_W-1:0] obs_s14;

  sfh_fv_mprice u_mprice (
      .clk           (clk),
      .bid_price_s3  (state_q[3][SFH_SST_BID_PX_LSB+:SFH_PRICE_W]),
      .bid_size_s3   (state_q[3][SFH_SST_BID_SZ_LSB+:SFH_QTY_W]),
      .ask_price_s3  (state_q[3][SFH_SST_ASK_PX_LSB+:SFH_PRICE_W]),
      .ask_size_s3   (state_q[3][SFH_SST_ASK_SZ_LSB+:SFH_QTY_W]),
      .trade_price_s3(price_s3),
      .source_s3     (source_s3),
      .obs_s14       (obs_s14)
  );

  // decay factor and host table writes
  wire [SFH_ALPHA_W-1:0] alpha_s11;
  wire [SFH_ALPHA_W-1:0] comp_s11;

  sfh_fv_decay u_decay (
      .clk               (clk),
      .rst_n             (rst_n),
      .tick_s3           (tick_s3),
      .last_tick_s3      (last_tick_s3),
      .last_tick_valid_s3(last_tick_valid_s3),
      .mode_s3           (mode_s3),
      .valid_s4          (valid_q[4]),
      .alpha_s11         (alpha_s11),
      .comp_s11          (comp_s11),
      .exp_wr_valid      (exp_wr_valid),
      .exp_wr_table      (exp_wr_table),
      .exp_wr_addr       (exp_wr_addr),
      .exp_wr_data       (exp_wr_data),
      .exp_wr_done       (exp_wr_done),
      .host_slot_req     (host_slot_req),
      .sweep_active      (sweep_active),
      .sweep_addr        (sweep_addr[SFH_EXP_ADDR_W-1:0])
  );

  // stage 17: the previous item's result is taken from the loop register
  wire [SFH_FV_W-1:0] fv_prev_s17 = fv_ready_q[LOOP_STAGE] ? fv_prev_q[LOOP_STAGE] : fv_s18;

  sfh_fv_loop u_loop (
      .clk        (clk),
      .alpha_s11  (alpha_s11),
      .comp_s11   (comp_s11),
      .obs_s14    (obs_s14),
      .fv_prev_s17(fv_prev_s17),
      .fv_s18     (fv_s18)
  );

  // records
  assign rec_valid = emit_q[WRITE_STAGE];
  assign rec_kind  = kind_q[WRITE_STAGE];
  assign rec_sym   = sym_q[WRITE_STAGE];
  assign rec_seq   = state_q[WRITE_STAGE][SFH_SST_APPLIED_LSB+:SFH_SEQ_W];
  assign rec_value = fv_s18;
  assign rec_hedge = hedge_q[WRITE_STAGE];

endmodule
