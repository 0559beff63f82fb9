module sfh_ing_store #(
    parameter integer WORDS  = 512,
    parameter integer ADDR_W = 9
) (
    clk,
    rst_n,
    s1_valid,
    s1_first,
    s1_data,
    s1_regular,
    s1_trailing,
    s1_end_beat,
    start_lane,
    wr_ok,
    wr_base,
    emit,
    words_done,
    rd_en,
    rd_addr,
    rd_data
);

  `include "sfh_params.vh"

  localparam integer BYTE_W = 8;
  localparam integer LANE_W = 3;
  localparam integer LANES = SFH_AXIS_KEEP_W;
  localparam integer GROUP_W = SFH_FRAME_WORDS_W + 1;
  localparam integer PAIR_W = 3 * SFH_AXIS_W;

  input wire clk;
  input wire rst_n;

  input wire s1_valid;
  input wire s1_first;
  input wire [SFH_AXIS_W-1:0] s1_data;
  input wire s1_regular;
  input wire s1_trailing;
  input wire s1_end_beat;
  input wire [LANE_W-1:0] start_lane;
  input wire wr_ok;
  input wire [ADDR_W-1:0] wr_base;

  output wire emit;
  output wire [SFH_FRAME_WORDS_W-1:0] words_done;

  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [SFH_WORD_W-1:0] rd_data;

  reg [SFH_AXIS_W-1:0] prev_q;
  reg [GROUP_W-1:0] group_q;

  always @(posedge clk) begin
    if (s1_valid) begin
      prev_q <= s1_data;
    end
  end

  // group g holds message bytes 8g to 8g+7, taken from the previous and the current beat
  wire [PAIR_W-1:0] pair = {{SFH_AXIS_W{1'b0}}, s1_data, prev_q};
  wire [LANE_W:0] shift = (start_lane == {LANE_W{1'b0}}) ? LANES[LANE_W:0] : {1'b0, start_lane};
  reg [SFH_AXIS_W-1:0] regular_data;
  reg [SFH_AXIS_W-1:0] trailing_data;
  reg [LANE_W+1:0] regular_src;
  reg [LANE_W+1:0] trailing_src;
  integer m;

  always @* begin
    for (m = 0; m < LANES; m = m + 1) begin
      regular_src = {1'b0, shift} + m[LANE_W+1:0];
      trailing_src = {2'b01, start_lane} + m[LANE_W+1:0];
      regular_data[m*BYTE_W+:BYTE_W] = pair[{regular_src, 3'b000}+:BYTE_W];
      trailing_data[m*BYTE_W+:BYTE_W] = pair[{trailing_src, 3'b000}+:BYTE_W];
    end
  end

  // even groups go to the low half, odd groups to the high half
  wire regular = s1_valid && s1_regular;
  wire trailing = s1_valid && s1_trailing;
  wire odd = group_q[0];
  wire both = regular && trailing;
  wire any = regular || trailing;
  wire lo_we = wr_ok && (odd ? both : any);
  wire hi_we = wr_ok && (odd ? any : both);
  wire [SFH_AXIS_W-1:0] first_data = regular ? regular_data : trailing_data;
  wire [SFH_AXIS_W-1:0] lo_data = odd ? trailing_data : first_data;
  wire [SFH_AXIS_W-1:0] hi_data = odd ? first_data : trailing_data;
  wire [GROUP_W-1:0] group_odd_up = group_q + 1'b1;
  wire [ADDR_W-1:0] lo_addr = wr_base +
      {{(ADDR_W - GROUP_W + 1) {1'b0}}, group_odd_up[GROUP_W-1:1]};
  wire [ADDR_W-1:0] hi_addr = wr_base + {{(ADDR_W - GROUP_W + 1) {1'b0}}, group_q[GROUP_W-1:1]};

  wire [GROUP_W-1:0] group_next = group_q + {{(GROUP_W - 1) {1'b0}}, regular} +
      {{(GROUP_W - 1) {1'b0}}, trailing};
  wire [GROUP_W-1:0] group_round = group_next + 1'b1;
  wire unused_low = ^{group_odd_up[0], group_round[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= {GROUP_W{1'b0}};
    end else if (s1_valid) begin
      group_q <= s1_first ? {GROUP_W{1'b0}} : group_next;
    end
  end

  assign emit = any;
  assign words_done = s1_end_beat ? group_round[GROUP_W-1:1] : group_next[GROUP_W-1:1];

  sfh_ram_1r1w #(
      .DEPTH (WORDS),
      .WIDTH (SFH_AXIS_W),
      .ADDR_W(ADDR_W)
  ) u_ram_lo (
      .clk  (clk),
      .re   (rd_en),
      .raddr(rd_addr),
      .rdata(rd_data[SFH_AXIS_W-1:0]),
      .we   (lo_we),
      .waddr(lo_addr),
      .wdata(lo_data)
  );

  sfh_ram_1r1w #(
      .DEPTH (WORDS),
      .WIDTH (SFH_AXIS_W),
      .ADDR_W(ADDR_W)
  ) u_ram_hi (
      .clk  (clk),
      .re   (rd_en),
      .raddr(rd_addr),
      .rdata(rd_data[SFH_WORD_W-1:SFH_AXIS_W]),
      .we   (hi_we),
      .waddr(hi_addr),
      .wdata(hi_data)
  );

endmodule
