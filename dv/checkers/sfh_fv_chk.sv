module sfh_fv_chk (
    clk,
    rst_n,
    fvi_valid,
    fvi_op,
    fvi_sym,
    fvi_rd_bank,
    fvi_wr_bank,
    fvi_seq,
    fvi_price,
    fvi_size_low,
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
    sweep_addr,
    old_state_s2,
    new_state_s2,
    fv_prev_s17
);

  `include "sfh_params.vh"

  input logic clk;
  input logic rst_n;
  input logic fvi_valid;
  input logic [2:0] fvi_op;
  input logic [SFH_SYM_W-1:0] fvi_sym;
  input logic fvi_rd_bank;
  input logic fvi_wr_bank;
  input logic [SFH_SEQ_W-1:0] fvi_seq;
  input logic [SFH_PRICE_W-1:0] fvi_price;
  input logic [SFH_FV_W-SFH_PRICE_W-1:0] fvi_size_low;
  input logic [SFH_RK_W-1:0] fvi_kind;
  input logic [1:0] fvi_hedge;
  input logic rec_valid;
  input logic [SFH_RK_W-1:0] rec_kind;
  input logic [SFH_SYM_W-1:0] rec_sym;
  input logic [SFH_SEQ_W-1:0] rec_seq;
  input logic [SFH_FV_W-1:0] rec_value;
  input logic [1:0] rec_hedge;
  input logic exp_wr_valid;
  input logic [1:0] exp_wr_table;
  input logic [SFH_EXP_ADDR_W-1:0] exp_wr_addr;
  input logic [SFH_ALPHA_W-1:0] exp_wr_data;
  input logic exp_wr_done;
  input logic host_slot_req;
  input logic sweep_active;
  input logic [SFH_SYM_W-1:0] sweep_addr;
  input logic [SFH_STATE_W-1:0] old_state_s2;
  input logic [SFH_STATE_W-1:0] new_state_s2;
  input logic [SFH_FV_W-1:0] fv_prev_s17;

  localparam logic [2:0] OP_APPLY = 3'd0;
  localparam logic [2:0] OP_READ = 3'd1;
  localparam logic [2:0] OP_SNAP = 3'd2;
  localparam logic [2:0] OP_MARK = 3'd3;
  localparam int FWD_STAGE = 2;
  localparam int LOOP_STAGE = 17;
  localparam int REC_STAGE = 18;
  localparam int TABLE_STAGE = 4;
  localparam int SLOT_LIMIT = 8;
  localparam logic [SFH_STATE_W-1:0] FV_MASK = {
    {(SFH_STATE_W - SFH_SST_FV_LSB - SFH_FV_W) {1'b1}}, {SFH_FV_W{1'b0}}, {SFH_SST_FV_LSB{1'b1}}
  };

  // own copy of every item, indexed by stage
  logic                 valid_d   [1:REC_STAGE];
  logic [          2:0] op_d      [1:REC_STAGE];
  logic [SFH_SYM_W-1:0] sym_d     [1:REC_STAGE];
  logic                 rd_bank_d [1:REC_STAGE];
  logic                 wr_bank_d [1:REC_STAGE];
  logic [SFH_SEQ_W-1:0] seq_d     [1:REC_STAGE];
  logic [ SFH_FV_W-1:0] mark_d    [1:REC_STAGE];
  logic [ SFH_RK_W-1:0] kind_d    [1:REC_STAGE];
  logic [          1:0] hedge_d   [1:REC_STAGE];
  logic                 quiet_d   [3:REC_STAGE];
  logic [SFH_SEQ_W-1:0] point_d   [3:REC_STAGE];
  logic [ SFH_FV_W-1:0] read_fv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= REC_STAGE; stage++) valid_d[stage] <= 1'b0;
    end else begin
      valid_d[1] <= fvi_valid;
      for (int stage = 2; stage <= REC_STAGE; stage++) valid_d[stage] <= valid_d[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    op_d[1]      <= fvi_op;
    sym_d[1]     <= fvi_sym;
    rd_bank_d[1] <= fvi_rd_bank;
    wr_bank_d[1] <= fvi_wr_bank;
    seq_d[1]     <= fvi_seq;
    mark_d[1]    <= {fvi_size_low, fvi_price};
    kind_d[1]    <= fvi_kind;
    hedge_d[1]   <= fvi_hedge;
    for (int stage = 2; stage <= REC_STAGE; stage++) begin
      op_d[stage]      <= op_d[stage-1];
      sym_d[stage]     <= sym_d[stage-1];
      rd_bank_d[stage] <= rd_bank_d[stage-1];
      wr_bank_d[stage] <= wr_bank_d[stage-1];
      seq_d[stage]     <= seq_d[stage-1];
      mark_d[stage]    <= mark_d[stage-1];
      kind_d[stage]    <= kind_d[stage-1];
      hedge_d[stage]   <= hedge_d[stage-1];
    end
    for (int stage = 4; stage <= REC_STAGE; stage++) begin
      quiet_d[stage] <= quiet_d[stage-1];
      point_d[stage] <= point_d[stage-1];
    end
  end

  // shadow of every bank as last written in item order
  logic [SFH_STATE_W-1:0] shadow_state[0:1][0:SFH_NUM_SYMBOLS-1];
  logic [SFH_FV_W-1:0] shadow_fv[0:1][0:SFH_NUM_SYMBOLS-1];
  logic shadow_known[0:1][0:SFH_NUM_SYMBOLS-1];

  wire reads_s2 = valid_d[FWD_STAGE] && (op_d[FWD_STAGE] == OP_APPLY || op_d[FWD_STAGE] == OP_READ);
  wire                    writes_s2 = valid_d[FWD_STAGE] &&
      (op_d[FWD_STAGE] == OP_APPLY || op_d[FWD_STAGE] == OP_SNAP);
  wire                    writes_s18 = valid_d[REC_STAGE] &&
      (op_d[REC_STAGE] == OP_APPLY || op_d[REC_STAGE] == OP_SNAP);
  wire                    reads_s17 = valid_d[LOOP_STAGE] &&
      (op_d[LOOP_STAGE] == OP_APPLY || op_d[LOOP_STAGE] == OP_READ);

  wire [SFH_STATE_W-1:0] expect_s2 = shadow_state[rd_bank_d[FWD_STAGE]][sym_d[FWD_STAGE]];
  wire known_s2 = shadow_known[rd_bank_d[FWD_STAGE]][sym_d[FWD_STAGE]];
  wire [SFH_SEQ_W-1:0] applied_s2 = expect_s2[SFH_SST_APPLIED_LSB+:SFH_SEQ_W];
  wire suppressed_s2 = (op_d[FWD_STAGE] == OP_APPLY) && (seq_d[FWD_STAGE] <= applied_s2);
  // the previous item's fair value reaches the shadow one cycle after the loop needs it
  wire same_as_s18 = writes_s18 && (wr_bank_d[REC_STAGE] == rd_bank_d[LOOP_STAGE]) &&
      (sym_d[REC_STAGE] == sym_d[LOOP_STAGE]);
  wire [SFH_FV_W-1:0] expect_s17 = same_as_s18 ? rec_value :
      shadow_fv[rd_bank_d[LOOP_STAGE]][sym_d[LOOP_STAGE]];
  wire known_s17 = shadow_known[rd_bank_d[LOOP_STAGE]][sym_d[LOOP_STAGE]];

  always_ff @(posedge clk) begin
    if (sweep_active) begin
      for (int bank = 0; bank < 2; bank++) begin
        shadow_state[bank][sweep_addr] <= '0;
        shadow_fv[bank][sweep_addr]    <= '0;
        shadow_known[bank][sweep_addr] <= 1'b1;
      end
    end else begin
      if (writes_s2) begin
        shadow_state[wr_bank_d[FWD_STAGE]][sym_d[FWD_STAGE]] <= new_state_s2 & FV_MASK;
      end
      if (writes_s18) begin
        shadow_fv[wr_bank_d[REC_STAGE]][sym_d[REC_STAGE]] <= rec_value;
      end
    end
    quiet_d[3] <= suppressed_s2;
    point_d[3] <= (op_d[FWD_STAGE] == OP_READ) ? applied_s2 : seq_d[FWD_STAGE];
    read_fv_q  <= expect_s17;
  end

  // forwarding: every read sees the last write to its symbol and bank
  a_fwd_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_s2 && known_s2 |-> ((old_state_s2 & FV_MASK) == expect_s2));

  a_fwd_fv :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_s17 && known_s17 |-> (fv_prev_s17 == expect_s17));

  a_suppressed_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      writes_s2 && suppressed_s2 |-> ((new_state_s2 & FV_MASK) == (old_state_s2 & FV_MASK)));

  logic [SFH_FV_W-1:0] fv_prev_q;

  always_ff @(posedge clk) fv_prev_q <= fv_prev_s17;

  wire keeps_s18 = valid_d[REC_STAGE] &&
      (op_d[REC_STAGE] == OP_READ || (op_d[REC_STAGE] == OP_APPLY && quiet_d[REC_STAGE]));

  a_keep_fv :
  assert property (@(posedge clk) disable iff (!rst_n) keeps_s18 |-> (rec_value == fv_prev_q));

  // records: one per item that is not suppressed, in order, at a fixed latency
  a_rec_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid == (valid_d[REC_STAGE] && !quiet_d[REC_STAGE]));

  a_rec_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> (rec_kind == kind_d[REC_STAGE]) && (rec_sym == sym_d[REC_STAGE]) &&
      (rec_hedge == hedge_d[REC_STAGE]) && (rec_seq == point_d[REC_STAGE]));

  a_rec_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && (op_d[REC_STAGE] == OP_MARK) |-> (rec_value == mark_d[REC_STAGE]));

  a_rec_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && (op_d[REC_STAGE] == OP_READ) |-> (rec_value == read_fv_q));

  // host table writes
  a_done_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) exp_wr_done |-> exp_wr_valid);

  a_write_in_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n) exp_wr_done |-> !valid_d[TABLE_STAGE]);

  a_write_not_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) exp_wr_done |-> !sweep_active);

  a_slot_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) host_slot_req |=> !host_slot_req);

  a_slot_req_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_slot_req |-> ##[0:SLOT_LIMIT+TABLE_STAGE] exp_wr_done);

  logic outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding_q <= 1'b0;
    else if (host_slot_req && !exp_wr_done) outstanding_q <= 1'b1;
    else if (exp_wr_done && !host_slot_req) outstanding_q <= 1'b0;
  end

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) host_slot_req |-> !outstanding_q);

  a_done_after_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_wr_done |-> outstanding_q || host_slot_req);

  // interface rules kept by the neighbours
  a_host_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_wr_valid && !exp_wr_done |=> exp_wr_valid && $stable(
      exp_wr_table
  ) && $stable(
      exp_wr_addr
  ) && $stable(
      exp_wr_data
  ));

  a_host_table :
  assert property (@(posedge clk) disable iff (!rst_n) exp_wr_valid |-> exp_wr_table < 2'd3);

  a_slot_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_slot_req |-> ##[1:SLOT_LIMIT] !fvi_valid);

  a_no_item_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active |-> !fvi_valid);

  a_op_known :
  assert property (@(posedge clk) disable iff (!rst_n) fvi_valid |-> fvi_op <= OP_MARK);

endmodule
