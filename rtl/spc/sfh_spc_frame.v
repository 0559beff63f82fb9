module sfh_spc_frame (
    clk,
    rst_n,
    touch_push,
    touch_sym,
    undo_push,
    undo_sym,
    undo_tail,
    undo_cv,
    clear,
    start,
    b_pop,
    busy,
    b_valid,
    b_undo,
    b_sym,
    b_tail,
    b_cv,
    next_sym
);

  `include "sfh_params.vh"

  localparam integer IDX_W = 9;
  localparam integer CNT_W = IDX_W + 1;
  localparam integer UNDO_W = SFH_SYM_W + SFH_SLOT_W + 1;
  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_CORR = 2'd1;
  localparam [1:0] PH_UNDO = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire touch_push;
  input wire [SFH_SYM_W-1:0] touch_sym;
  input wire undo_push;
  input wire [SFH_SYM_W-1:0] undo_sym;
  input wire [SFH_SLOT_W-1:0] undo_tail;
  input wire undo_cv;
  input wire clear;
  input wire start;
  input wire b_pop;
  output wire busy;
  output reg b_valid;
  output reg b_undo;
  output reg [SFH_SYM_W-1:0] b_sym;
  output reg [SFH_SLOT_W-1:0] b_tail;
  output reg b_cv;
  output wire [SFH_SYM_W-1:0] next_sym;

  reg [CNT_W-1:0] touch_cnt_q;
  reg [CNT_W-1:0] undo_cnt_q;
  reg [1:0] phase_q;
  reg [CNT_W-1:0] left_q;
  reg [IDX_W-1:0] idx_q;
  reg pend_q;
  reg pend_undo_q;

  wire [SFH_SYM_W-1:0] touch_rdata;
  wire [UNDO_W-1:0] undo_rdata;

  wire capture = pend_q && (!b_valid || b_pop);
  wire rd_issue = (phase_q != PH_IDLE) && (left_q != {CNT_W{1'b0}}) && (!pend_q || capture);
  wire rd_touch = rd_issue && phase_q == PH_CORR;
  wire rd_undo = rd_issue && phase_q == PH_UNDO;

  sfh_ram_1r1w #(
      .DEPTH (SFH_MSG_MAX_PER_FRAME),
      .WIDTH (SFH_SYM_W),
      .ADDR_W(IDX_W)
  ) u_touched (
      .clk  (clk),
      .re   (rd_touch),
      .raddr(idx_q),
      .rdata(touch_rdata),
      .we   (touch_push),
      .waddr(touch_cnt_q[IDX_W-1:0]),
      .wdata(touch_sym)
  );

`ifndef SFH_NO_SPEC
  sfh_ram_1r1w #(
      .DEPTH (SFH_MSG_MAX_PER_FRAME),
      .WIDTH (UNDO_W),
      .ADDR_W(IDX_W)
  ) u_undo (
      .clk  (clk),
      .re   (rd_undo),
      .raddr(idx_q),
      .rdata(undo_rdata),
      .we   (undo_push),
      .waddr(undo_cnt_q[IDX_W-1:0]),
      .wdata({undo_sym, undo_tail, undo_cv})
  );
`else
  // nothing is linked without speculation, so a bad verdict has no undo log to unwind
  assign undo_rdata = {UNDO_W{1'b0}};

  wire unused_undo = &{1'b0, rd_undo, undo_push, undo_sym, undo_tail, undo_cv, undo_cnt_q};
`endif

  wire [SFH_SYM_W-1:0] pend_sym = pend_undo_q ? undo_rdata[UNDO_W-1-:SFH_SYM_W] : touch_rdata;
  assign next_sym = capture ? pend_sym : b_sym;
  assign busy = (phase_q != PH_IDLE) || pend_q || b_valid;

  // corrections in first-touch order, then the undo log newest first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_cnt_q <= {CNT_W{1'b0}};
      undo_cnt_q <= {CNT_W{1'b0}};
      phase_q <= PH_IDLE;
      left_q <= {CNT_W{1'b0}};
      idx_q <= {IDX_W{1'b0}};
      pend_q <= 1'b0;
      pend_undo_q <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      if (clear) begin
        touch_cnt_q <= {CNT_W{1'b0}};
        undo_cnt_q  <= {CNT_W{1'b0}};
      end else begin
        if (touch_push) begin
          touch_cnt_q <= touch_cnt_q + 1'b1;
        end
        if (undo_push) begin
          undo_cnt_q <= undo_cnt_q + 1'b1;
        end
      end

      if (b_pop) begin
        b_valid <= 1'b0;
      end
      if (capture) begin
        b_valid <= 1'b1;
      end
      if (capture && !rd_issue) begin
        pend_q <= 1'b0;
      end
      if (rd_issue) begin
        pend_q <= 1'b1;
        pend_undo_q <= phase_q == PH_UNDO;
        left_q <= left_q - 1'b1;
        idx_q <= (phase_q == PH_UNDO) ? idx_q - 1'b1 : idx_q + 1'b1;
      end

      case (phase_q)
        PH_IDLE:
        if (start) begin
          phase_q <= PH_CORR;
          left_q  <= touch_cnt_q;
          idx_q   <= {IDX_W{1'b0}};
        end
        PH_CORR:
        if (left_q == {CNT_W{1'b0}}) begin
`ifndef SFH_NO_SPEC
          phase_q <= PH_UNDO;
          left_q  <= undo_cnt_q;
          idx_q   <= undo_cnt_q[IDX_W-1:0] - 1'b1;
`else
          phase_q <= PH_IDLE;
          touch_cnt_q <= {CNT_W{1'b0}};
`endif
        end
        default:
        if (left_q == {CNT_W{1'b0}}) begin
          phase_q <= PH_IDLE;
          touch_cnt_q <= {CNT_W{1'b0}};
          undo_cnt_q <= {CNT_W{1'b0}};
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      b_undo <= pend_undo_q;
      b_sym  <= pend_sym;
      b_tail <= undo_rdata[1+:SFH_SLOT_W];
      b_cv   <= undo_rdata[0];
    end
  end

endmodule
