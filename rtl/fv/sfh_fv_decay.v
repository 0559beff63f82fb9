module sfh_fv_decay (
    clk,
    rst_n,
    tick_s3,
    last_tick_s3,
    last_tick_valid_s3,
    mode_s3,
    valid_s4,
    alpha_s11,
    comp_s11,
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
  input wire [SFH_TICK_W-1:0] tick_s3;
  input wire [SFH_TICK_W-1:0] last_tick_s3;
  input wire last_tick_valid_s3;
  input wire [1:0] mode_s3;
  input wire valid_s4;
  output reg [SFH_ALPHA_W-1:0] alpha_s11;
  output reg [SFH_ALPHA_W-1:0] comp_s11;
  input wire exp_wr_valid;
  input wire [1:0] exp_wr_table;
  input wire [SFH_EXP_ADDR_W-1:0] exp_wr_addr;
  input wire [SFH_ALPHA_W-1:0] exp_wr_data;
  output wire exp_wr_done;
  output reg host_slot_req;
  input wire sweep_active;
  input wire [SFH_EXP_ADDR_W-1:0] sweep_addr;

  localparam [1:0] MODE_KEEP = 2'd0;
  localparam [1:0] MODE_LOAD = 2'd1;
  localparam [1:0] MODE_ZERO = 2'd2;
  localparam [1:0] MODE_EWMA = 2'd3;

  localparam integer SPLIT = 13;
  localparam integer DT_HALF_W = SFH_TICK_W / 2;
  localparam integer HIGH_W = SFH_ALPHA_W - SPLIT;
  localparam integer A01_W = SFH_ALPHA_W + 1;
  localparam integer RAW_W = SFH_ALPHA_W + 2;
  localparam integer E01_W = 2 * SFH_ALPHA_W + 1;
  localparam integer E2_W = A01_W + SFH_ALPHA_W + 1;
  localparam [SFH_ALPHA_W-1:0] ONE = {1'b1, {SFH_ALPHA_FRAC{1'b0}}};
  localparam [E2_W-1:0] HALF = {
    {(E2_W - SFH_ALPHA_FRAC) {1'b0}}, 1'b1, {(SFH_ALPHA_FRAC - 1) {1'b0}}
  };

  // tick delta in two halves, so no carry crosses 64 bits
  wire [DT_HALF_W:0] dt_low = {1'b0, tick_s3[DT_HALF_W-1:0]} - {1'b0, last_tick_s3[DT_HALF_W-1:0]};
  wire [DT_HALF_W-1:0] dt_high = tick_s3[SFH_TICK_W-1:DT_HALF_W] -
      last_tick_s3[SFH_TICK_W-1:DT_HALF_W];
  wire dt_borrow = dt_low[DT_HALF_W];
  wire dt_near = (dt_high == {{(DT_HALF_W - 1) {1'b0}}, dt_borrow}) &&
      (dt_low[DT_HALF_W-1:SFH_DT_W] == 0);

  reg [SFH_DT_W-1:0] dt_s4;
  reg dt_zero_s4;
  reg [1:0] mode_s4;

  always @(posedge clk) begin
    dt_s4      <= dt_low[SFH_DT_W-1:0];
    dt_zero_s4 <= !last_tick_valid_s3 || !dt_near;
    mode_s4    <= mode_s3;
  end

  // host write slot
  reg                       pending_q;
  reg  [               1:0] pend_table_q;
  reg  [SFH_EXP_ADDR_W-1:0] pend_addr_q;
  reg  [   SFH_ALPHA_W-1:0] pend_data_q;

  wire                      take = exp_wr_valid && !pending_q && !sweep_active;
  wire                      fire = pending_q && !valid_s4 && !sweep_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= 1'b0;
      host_slot_req <= 1'b0;
    end else begin
      host_slot_req <= take;
      if (take) begin
        pending_q <= 1'b1;
      end else if (fire) begin
        pending_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      pend_table_q <= exp_wr_table;
      pend_addr_q  <= exp_wr_addr;
      pend_data_q  <= exp_wr_data;
    end
  end

  assign exp_wr_done = fire;

  // exp tables
  wire [SFH_ALPHA_W-1:0] table_rdata[0:SFH_EXP_TABLES-1];
  wire read_s4 = valid_s4 && (mode_s4 == MODE_EWMA) && !sweep_active;

  genvar t;
  generate
    for (t = 0; t < SFH_EXP_TABLES; t = t + 1) begin : g_table
      wire                      table_we = sweep_active || (fire && (pend_table_q == t));
      wire [SFH_EXP_ADDR_W-1:0] table_addr;
      wire [   SFH_ALPHA_W-1:0] table_wdata;

      assign table_addr = sweep_active ? sweep_addr :
          (fire ? pend_addr_q : dt_s4[t*SFH_EXP_ADDR_W+:SFH_EXP_ADDR_W]);
      assign table_wdata = sweep_active ? {SFH_ALPHA_W{1'b0}} : pend_data_q;

      sfh_ram_sp #(
          .DEPTH (SFH_EXP_ENTRIES),
          .WIDTH (SFH_ALPHA_W),
          .ADDR_W(SFH_EXP_ADDR_W)
      ) u_table (
          .clk  (clk),
          .en   (table_we || read_s4),
          .we   (table_we),
          .addr (table_addr),
          .wdata(table_wdata),
          .rdata(table_rdata[t])
      );
    end
  endgenerate

  reg dt_zero_s5;
  reg [1:0] mode_s5;

  always @(posedge clk) begin
    dt_zero_s5 <= dt_zero_s4;
    mode_s5    <= mode_s4;
  end

  // e0 * e1 in two halves
  reg [SFH_ALPHA_W+SPLIT-1:0] e01_low_s6;
  reg [SFH_ALPHA_W+HIGH_W-1:0] e01_high_s6;
  reg [SFH_ALPHA_W-1:0] e2_s6;
  reg dt_zero_s6;
  reg [1:0] mode_s6;

  always @(posedge clk) begin
    e01_low_s6  <= table_rdata[0] * table_rdata[1][SPLIT-1:0];
    e01_high_s6 <= table_rdata[0] * table_rdata[1][SFH_ALPHA_W-1:SPLIT];
    e2_s6       <= table_rdata[2];
    dt_zero_s6  <= dt_zero_s5;
    mode_s6     <= mode_s5;
  end

  // a01 rounding
  wire [E01_W-1:0] e01_sum = {{(E01_W - SFH_ALPHA_W - SPLIT) {1'b0}}, e01_low_s6} +
      {{(E01_W - SFH_ALPHA_W - HIGH_W - SPLIT) {1'b0}}, e01_high_s6, {SPLIT{1'b0}}} +
      HALF[E01_W-1:0];

  reg [A01_W-1:0] a01_s7;
  reg [SFH_ALPHA_W-1:0] e2_s7;
  reg dt_zero_s7;
  reg [1:0] mode_s7;

  always @(posedge clk) begin
    a01_s7     <= e01_sum[SFH_ALPHA_FRAC+:A01_W];
    e2_s7      <= e2_s6;
    dt_zero_s7 <= dt_zero_s6;
    mode_s7    <= mode_s6;
  end

  // a01 * e2 in two halves
  reg [A01_W+SPLIT-1:0] e2_low_s8;
  reg [A01_W+HIGH_W-1:0] e2_high_s8;
  reg dt_zero_s8;
  reg [1:0] mode_s8;

  always @(posedge clk) begin
    e2_low_s8  <= a01_s7 * e2_s7[SPLIT-1:0];
    e2_high_s8 <= a01_s7 * e2_s7[SFH_ALPHA_W-1:SPLIT];
    dt_zero_s8 <= dt_zero_s7;
    mode_s8    <= mode_s7;
  end

  // alpha rounding
  wire [E2_W-1:0] e2_sum = {{(E2_W - A01_W - SPLIT) {1'b0}}, e2_low_s8} +
      {{(E2_W - A01_W - HIGH_W - SPLIT) {1'b0}}, e2_high_s8, {SPLIT{1'b0}}} + HALF;

  reg [RAW_W-1:0] alpha_raw_s9;
  reg dt_zero_s9;
  reg [1:0] mode_s9;

  always @(posedge clk) begin
    alpha_raw_s9 <= e2_sum[SFH_ALPHA_FRAC+:RAW_W];
    dt_zero_s9   <= dt_zero_s8;
    mode_s9      <= mode_s8;
  end

  // alpha above one is held at one, which only out-of-range table entries can reach
  wire [SFH_ALPHA_W-1:0] alpha_limited = (alpha_raw_s9[RAW_W-1:SFH_ALPHA_FRAC] != 0) ?
      ONE : alpha_raw_s9[SFH_ALPHA_W-1:0];

  reg [SFH_ALPHA_W-1:0] alpha_s10;

  always @(posedge clk) begin
    case (mode_s9)
      MODE_KEEP: alpha_s10 <= ONE;
      MODE_LOAD, MODE_ZERO: alpha_s10 <= {SFH_ALPHA_W{1'b0}};
      MODE_EWMA: alpha_s10 <= dt_zero_s9 ? {SFH_ALPHA_W{1'b0}} : alpha_limited;
    endcase
  end

  // weight of the observation
  always @(posedge clk) begin
    alpha_s11 <= alpha_s10;
    comp_s11  <= ONE - alpha_s10;
  end

endmodule
