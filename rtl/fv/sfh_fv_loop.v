module sfh_fv_loop (
    clk,
    alpha_s11,
    comp_s11,
    obs_s14,
    fv_prev_s17,
    fv_s18
);

  `include "sfh_params.vh"

  input wire clk;
  input wire [SFH_ALPHA_W-1:0] alpha_s11;
  input wire [SFH_ALPHA_W-1:0] comp_s11;
  input wire [SFH_FV_W-1:0] obs_s14;
  input wire [SFH_FV_W-1:0] fv_prev_s17;
  output reg [SFH_FV_W-1:0] fv_s18;

  localparam integer SUM_W = SFH_FV_W + SFH_ALPHA_W + 1;
  localparam integer PIECE_W = 16;
  localparam integer PIECES = SFH_FV_W / PIECE_W;
  localparam integer PIECE_PROD_W = SFH_ALPHA_W + PIECE_W;
  localparam integer DIGITS = (SFH_ALPHA_W + 2) / 2;
  localparam integer MAG_W = SFH_FV_W + 1;

  // alpha and its complement wait for the observation
  reg [SFH_ALPHA_W-1:0] alpha_s12;
  reg [SFH_ALPHA_W-1:0] alpha_s13;
  reg [SFH_ALPHA_W-1:0] alpha_s14;
  reg [SFH_ALPHA_W-1:0] alpha_s15;
  reg [SFH_ALPHA_W-1:0] alpha_s16;
  reg [SFH_ALPHA_W-1:0] comp_s12;
  reg [SFH_ALPHA_W-1:0] comp_s13;
  reg [SFH_ALPHA_W-1:0] comp_s14;

  always @(posedge clk) begin
    alpha_s12 <= alpha_s11;
    alpha_s13 <= alpha_s12;
    alpha_s14 <= alpha_s13;
    alpha_s15 <= alpha_s14;
    alpha_s16 <= alpha_s15;
    comp_s12  <= comp_s11;
    comp_s13  <= comp_s12;
    comp_s14  <= comp_s13;
  end

  // (1 - alpha) * x in three pieces
  reg [PIECE_PROD_W-1:0] piece_s15[0:PIECES-1];
  integer piece;

  always @(posedge clk) begin
    for (piece = 0; piece < PIECES; piece = piece + 1) begin
      piece_s15[piece] <= comp_s14 * obs_s14[piece*PIECE_W+:PIECE_W];
    end
  end

  // pieces to carry-save form, with the rounding half in the free low bits of the top piece
  wire [SUM_W-1:0] piece_row0 = {{(SUM_W - PIECE_PROD_W) {1'b0}}, piece_s15[0]};
  wire [SUM_W-1:0] piece_row1 = {
    {(SUM_W - PIECE_PROD_W - PIECE_W) {1'b0}}, piece_s15[1], {PIECE_W{1'b0}}
  };
  wire [SUM_W-1:0] piece_row2 = {
    {(SUM_W - PIECE_PROD_W - 2 * PIECE_W) {1'b0}},
    piece_s15[2],
    {(2 * PIECE_W - SFH_ALPHA_FRAC) {1'b0}},
    1'b1,
    {(SFH_ALPHA_FRAC - 1) {1'b0}}
  };
  wire [SUM_W-1:0] offset_sum;
  wire [SUM_W-1:0] offset_carry;

  sfh_fv_csa #(
      .WIDTH(SUM_W)
  ) u_offset_csa (
      .in_a (piece_row0),
      .in_b (piece_row1),
      .in_c (piece_row2),
      .sum  (offset_sum),
      .carry(offset_carry)
  );

  reg [SUM_W-1:0] offset_sum_s16;
  reg [SUM_W-1:0] offset_carry_s16;
  reg [SUM_W-1:0] offset_sum_s17;
  reg [SUM_W-1:0] offset_carry_s17;

  always @(posedge clk) begin
    offset_sum_s16   <= offset_sum;
    offset_carry_s16 <= offset_carry;
    offset_sum_s17   <= offset_sum_s16;
    offset_carry_s17 <= offset_carry_s16;
  end

  // radix-4 booth recoding of alpha
  wire    [SFH_ALPHA_W+1:0] alpha_ext = {1'b0, alpha_s16, 1'b0};
  reg     [     DIGITS-1:0] booth_one_s17;
  reg     [     DIGITS-1:0] booth_two_s17;
  reg     [     DIGITS-1:0] booth_neg_s17;
  integer                   code;

  always @(posedge clk) begin
    for (code = 0; code < DIGITS; code = code + 1) begin
      booth_one_s17[code] <= alpha_ext[2*code+1] ^ alpha_ext[2*code];
      booth_two_s17[code] <= (alpha_ext[2*code+2] & ~alpha_ext[2*code+1] & ~alpha_ext[2*code]) |
          (~alpha_ext[2*code+2] & alpha_ext[2*code+1] & alpha_ext[2*code]);
      booth_neg_s17[code] <= alpha_ext[2*code+2];
    end
  end

  // loop: partial products of alpha * fv_prev
  reg [SUM_W-1:0] row[0:DIGITS+1];
  reg [MAG_W-1:0] magnitude;
  reg [SUM_W-1:0] extended;
  integer digit;

  always @(*) begin
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin
      magnitude = ({MAG_W{booth_one_s17[digit]}} & {1'b0, fv_prev_s17}) |
          ({MAG_W{booth_two_s17[digit]}} & {fv_prev_s17, 1'b0});
      extended = {{(SUM_W - MAG_W) {1'b0}}, magnitude};
      row[digit] = (booth_neg_s17[digit] ? ~extended : extended) << (2 * digit);
      if (digit > 0) begin
        row[digit][2*digit-2] = booth_neg_s17[digit-1];
      end
    end
    row[DIGITS]   = offset_sum_s17;
    row[DIGITS+1] = offset_carry_s17;
  end

  // loop: six levels of 3:2 compression, fifteen rows to two
  wire [SUM_W-1:0] level1[0:9];
  wire [SUM_W-1:0] level2[0:6];
  wire [SUM_W-1:0] level3[0:4];
  wire [SUM_W-1:0] level4[0:3];
  wire [SUM_W-1:0] level5[0:2];
  wire [SUM_W-1:0] level6[0:1];

  genvar group;
  generate
    for (group = 0; group < 5; group = group + 1) begin : g_level1
      sfh_fv_csa #(
          .WIDTH(SUM_W)
      ) u_csa (
          .in_a (row[3*group]),
          .in_b (row[3*group+1]),
          .in_c (row[3*group+2]),
          .sum  (level1[2*group]),
          .carry(level1[2*group+1])
      );
    end
    for (group = 0; group < 3; group = group + 1) begin : g_level2
      sfh_fv_csa #(
          .WIDTH(SUM_W)
      ) u_csa (
          .in_a (level1[3*group]),
          .in_b (level1[3*group+1]),
          .in_c (level1[3*group+2]),
          .sum  (level2[2*group]),
          .carry(level2[2*group+1])
      );
    end
    for (group = 0; group < 2; group = group + 1) begin : g_level3
      sfh_fv_csa #(
          .WIDTH(SUM_W)
      ) u_csa (
          .in_a (level2[3*group]),
          .in_b (level2[3*group+1]),
          .in_c (level2[3*group+2]),
          .sum  (level3[2*group]),
          .carry(level3[2*group+1])
      );
    end
  endgenerate

  assign level2[6] = level1[9];
  assign level3[4] = level2[6];

  sfh_fv_csa #(
      .WIDTH(SUM_W)
  ) u_level4 (
      .in_a (level3[0]),
      .in_b (level3[1]),
      .in_c (level3[2]),
      .sum  (level4[0]),
      .carry(level4[1])
  );

  assign level4[2] = level3[3];
  assign level4[3] = level3[4];

  sfh_fv_csa #(
      .WIDTH(SUM_W)
  ) u_level5 (
      .in_a (level4[0]),
      .in_b (level4[1]),
      .in_c (level4[2]),
      .sum  (level5[0]),
      .carry(level5[1])
  );

  assign level5[2] = level4[3];

  sfh_fv_csa #(
      .WIDTH(SUM_W)
  ) u_level6 (
      .in_a (level5[0]),
      .in_b (level5[1]),
      .in_c (level5[2]),
      .sum  (level6[0]),
      .carry(level6[1])
  );

  // loop: final add and shift
  wire [SUM_W-1:0] total;

  sfh_fv_prefix_add #(
      .WIDTH(SUM_W)
  ) u_add (
      .in_a(level6[0]),
      .in_b(level6[1]),
      .sum (total)
  );

  always @(posedge clk) begin
    fv_s18 <= total[SFH_ALPHA_FRAC+:SFH_FV_W];
  end

endmodule
