module sfh_fv_mprice (
    clk,
    bid_price_s3,
    bid_size_s3,
    ask_price_s3,
    ask_size_s3,
    trade_price_s3,
    source_s3,
    obs_s14
);

  `include "sfh_params.vh"

  input wire clk;
  input wire [SFH_PRICE_W-1:0] bid_price_s3;
  input wire [SFH_QTY_W-1:0] bid_size_s3;
  input wire [SFH_PRICE_W-1:0] ask_price_s3;
  input wire [SFH_QTY_W-1:0] ask_size_s3;
  input wire [SFH_PRICE_W-1:0] trade_price_s3;
  input wire [1:0] source_s3;
  output reg [SFH_FV_W-1:0] obs_s14;

  localparam [1:0] SOURCE_BOOK = 2'd0;
  localparam [1:0] SOURCE_TRADE = 2'd1;
  localparam [1:0] SOURCE_NONE = 2'd2;

  localparam integer SUM_W = SFH_QTY_W + 1;
  localparam integer SHIFT_W = 6;
  localparam integer MANT_W = 24;
  localparam integer MANT_LSB = SUM_W - MANT_W;
  localparam integer INDEX_LSB = SUM_W - 1 - SFH_EXP_ADDR_W;
  localparam integer PROD_W = MANT_W + SFH_RECIP_W;
  localparam integer ERR_HALF = PROD_W / 2;
  localparam integer NEWTON_W = SFH_RECIP_W + PROD_W;
  localparam integer NEWTON_SHIFT = 25;
  localparam integer RECIP1_W = NEWTON_W - NEWTON_SHIFT;
  localparam integer R1_LOW_W = 16;
  localparam integer R1_HIGH_W = RECIP1_W - R1_LOW_W;
  localparam integer WPROD_W = SUM_W + RECIP1_W;
  localparam integer W_SHIFT = 38;
  localparam integer WRAW_W = WPROD_W - W_SHIFT;
  localparam integer WEIGHT_W = SFH_W_FRAC + 1;
  localparam integer WLOW_W = 13;
  localparam integer WHIGH_W = WEIGHT_W - WLOW_W;
  localparam integer SPREAD_W = SFH_PRICE_W + 1;
  localparam integer DLOW_W = SPREAD_W + WLOW_W + 1;
  localparam integer DHIGH_W = SPREAD_W + WHIGH_W + 1;
  localparam integer OBS_W = SFH_FV_W + 3;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = {1'b1, {SFH_W_FRAC{1'b0}}};

  // size sum and spread, trades and empty observations enter as a zero spread
  wire use_book = (source_s3 == SOURCE_BOOK);
  wire [SFH_PRICE_W-1:0] base_price = (source_s3 == SOURCE_TRADE) ? trade_price_s3 :
      (source_s3 == SOURCE_NONE) ? {SFH_PRICE_W{1'b0}} : bid_price_s3;

  reg [SUM_W-1:0] size_sum_s4;
  reg [SPREAD_W-1:0] spread_s4;
  reg [SFH_QTY_W-1:0] bid_size_s4;
  reg [SFH_PRICE_W-1:0] base_s4;

  always @(posedge clk) begin
    size_sum_s4 <= {1'b0, bid_size_s3} + {1'b0, ask_size_s3};
    spread_s4   <= use_book ? ({1'b0, ask_price_s3} - {1'b0, bid_price_s3}) : {SPREAD_W{1'b0}};
    bid_size_s4 <= bid_size_s3;
    base_s4     <= base_price;
  end

  // normalize
  reg [SHIFT_W-1:0] lead;
  integer bit_index;

  always @(*) begin
    lead = SUM_W[SHIFT_W-1:0];
    for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (size_sum_s4[bit_index]) begin
        lead = SUM_W[SHIFT_W-1:0] - 1'b1 - bit_index[SHIFT_W-1:0];
      end
    end
  end

  reg [   SUM_W-1:0] norm_s5;
  reg [   SUM_W-1:0] bid_norm_s5;
  reg [SPREAD_W-1:0] spread_s5;
  reg [SFH_PRICE_W-1:0] base_s5;

  always @(posedge clk) begin
    norm_s5     <= size_sum_s4 << lead;
    bid_norm_s5 <= {1'b0, bid_size_s4} << lead;
    spread_s5   <= spread_s4;
    base_s5     <= base_s4;
  end

  // reciprocal seed
  wire [SFH_RECIP_W-1:0] seed;

  sfh_fv_recip_rom u_rom (
      .index(norm_s5[INDEX_LSB+:SFH_EXP_ADDR_W]),
      .value(seed)
  );

  reg [SFH_RECIP_W-1:0] seed_s6;
  reg [     MANT_W-1:0] mant_s6;
  reg [      SUM_W-1:0] bid_norm_s6;
  reg [   SPREAD_W-1:0] spread_s6;
  reg [SFH_PRICE_W-1:0] base_s6;

  always @(posedge clk) begin
    seed_s6     <= seed;
    mant_s6     <= norm_s5[SUM_W-1:MANT_LSB];
    bid_norm_s6 <= bid_norm_s5;
    spread_s6   <= spread_s5;
    base_s6     <= base_s5;
  end

  // newton step, m * r
  reg [     PROD_W-1:0] prod_s7;
  reg [SFH_RECIP_W-1:0] seed_s7;
  reg [      SUM_W-1:0] bid_norm_s7;
  reg [   SPREAD_W-1:0] spread_s7;
  reg [SFH_PRICE_W-1:0] base_s7;

  always @(posedge clk) begin
    prod_s7     <= mant_s6 * seed_s6;
    seed_s7     <= seed_s6;
    bid_norm_s7 <= bid_norm_s6;
    spread_s7   <= spread_s6;
    base_s7     <= base_s6;
  end

  // newton step, 2 - m * r
  reg [     PROD_W-1:0] err_s8;
  reg [SFH_RECIP_W-1:0] seed_s8;
  reg [      SUM_W-1:0] bid_norm_s8;
  reg [   SPREAD_W-1:0] spread_s8;
  reg [SFH_PRICE_W-1:0] base_s8;

  always @(posedge clk) begin
    err_s8      <= {PROD_W{1'b0}} - prod_s7;
    seed_s8     <= seed_s7;
    bid_norm_s8 <= bid_norm_s7;
    spread_s8   <= spread_s7;
    base_s8     <= base_s7;
  end

  // newton step, r * e in two halves
  reg [SFH_RECIP_W+ERR_HALF-1:0] newton_low_s9;
  reg [SFH_RECIP_W+ERR_HALF-1:0] newton_high_s9;
  reg [               SUM_W-1:0] bid_norm_s9;
  reg [            SPREAD_W-1:0] spread_s9;
  reg [         SFH_PRICE_W-1:0] base_s9;

  always @(posedge clk) begin
    newton_low_s9  <= seed_s8 * err_s8[ERR_HALF-1:0];
    newton_high_s9 <= seed_s8 * err_s8[PROD_W-1:ERR_HALF];
    bid_norm_s9    <= bid_norm_s8;
    spread_s9      <= spread_s8;
    base_s9        <= base_s8;
  end

  wire [NEWTON_W-1:0] newton = {{ERR_HALF{1'b0}}, newton_low_s9} +
      {newton_high_s9, {ERR_HALF{1'b0}}};

  reg [RECIP1_W-1:0] recip1_s10;
  reg [SUM_W-1:0] bid_norm_s10;
  reg [SPREAD_W-1:0] spread_s10;
  reg [SFH_PRICE_W-1:0] base_s10;

  always @(posedge clk) begin
    recip1_s10   <= newton[NEWTON_W-1:NEWTON_SHIFT];
    bid_norm_s10 <= bid_norm_s9;
    spread_s10   <= spread_s9;
    base_s10     <= base_s9;
  end

  // bid weight, (qb << k) * r1 in two halves
  reg [SUM_W+R1_LOW_W-1:0] wprod_low_s11;
  reg [SUM_W+R1_HIGH_W-1:0] wprod_high_s11;
  reg [SPREAD_W-1:0] spread_s11;
  reg [SFH_PRICE_W-1:0] base_s11;

  always @(posedge clk) begin
    wprod_low_s11  <= bid_norm_s10 * recip1_s10[R1_LOW_W-1:0];
    wprod_high_s11 <= bid_norm_s10 * recip1_s10[RECIP1_W-1:R1_LOW_W];
    spread_s11     <= spread_s10;
    base_s11       <= base_s10;
  end

  wire [WPROD_W-1:0] wprod = {{(WPROD_W - SUM_W - R1_LOW_W) {1'b0}}, wprod_low_s11} +
      {wprod_high_s11, {R1_LOW_W{1'b0}}};
  wire [WRAW_W-1:0] weight_raw = wprod[WPROD_W-1:W_SHIFT];

  reg [WEIGHT_W-1:0] weight_s12;
  reg [SPREAD_W-1:0] spread_s12;
  reg [SFH_PRICE_W-1:0] base_s12;

  always @(posedge clk) begin
    weight_s12 <= (weight_raw[WRAW_W-1:SFH_W_FRAC] != 0) ? WEIGHT_ONE : weight_raw[WEIGHT_W-1:0];
    spread_s12 <= spread_s11;
    base_s12   <= base_s11;
  end

  // spread * w in two halves
  reg signed [DLOW_W-1:0] dprod_low_s13;
  reg signed [DHIGH_W-1:0] dprod_high_s13;
  reg [SFH_PRICE_W-1:0] base_s13;

  always @(posedge clk) begin
    dprod_low_s13  <= $signed(spread_s12) * $signed({1'b0, weight_s12[WLOW_W-1:0]});
    dprod_high_s13 <= $signed(spread_s12) * $signed({1'b0, weight_s12[WEIGHT_W-1:WLOW_W]});
    base_s13       <= base_s12;
  end

  // the floor of the low half alone is exact, the high half is a multiple of 2^8
  wire signed [OBS_W-1:0] dprod_low_ext = {
    {(OBS_W - DLOW_W) {dprod_low_s13[DLOW_W-1]}}, dprod_low_s13
  };
  wire signed [OBS_W-1:0] dprod_high_ext = {
    {(OBS_W - DHIGH_W) {dprod_high_s13[DHIGH_W-1]}}, dprod_high_s13
  };
  wire signed [OBS_W-1:0] obs = $signed(
      {3'b000, base_s13, {SFH_FV_FRAC{1'b0}}}
  ) + (dprod_low_ext >>> 8) + (dprod_high_ext <<< (WLOW_W - 8));

  always @(posedge clk) begin
    obs_s14 <= obs[SFH_FV_W-1:0];
  end

endmodule
