module sfh_ing_walk (
    clk,
    rst_n,
    s0_beat,
    pay_end_m1,
    msg_start,
    s1_valid,
    s1_first,
    s1_beat,
    s1_data,
    overrun,
    msg_count
);

  `include "sfh_params.vh"

  localparam integer BYTE_W = 8;
  localparam integer BEAT_W = 8;
  localparam integer LANE_W = 3;
  localparam integer LANES = SFH_AXIS_KEEP_W;
  localparam integer POS_W = 12;
  localparam integer DIST_W = POS_W + 1;
  localparam integer START_W = 7;
  localparam integer PREFIX_BYTES = 2;
  localparam integer LEN_W = 16;
  localparam integer STEP_W = LEN_W + 1;
  localparam integer CNT_STEP_W = 3;
  // prefixes start at least two bytes apart, so a beat holds at most four
  localparam integer STEPS = LANES / PREFIX_BYTES;
  localparam integer LAST_HDR_BEAT = 5;

  localparam [BEAT_W-1:0] LAST_HDR_BEAT_B = LAST_HDR_BEAT[BEAT_W-1:0];
  localparam [STEP_W-1:0] LANES_S = LANES[STEP_W-1:0];
  localparam [STEP_W-1:0] PREFIX_S = PREFIX_BYTES[STEP_W-1:0];
  localparam [LANE_W-1:0] LAST_LANE = LANES[LANE_W-1:0] - 1'b1;
  localparam signed [DIST_W-1:0] DIST_ONE = 1;

  input wire clk;
  input wire rst_n;

  input wire [BEAT_W-1:0] s0_beat;
  input wire [POS_W-1:0] pay_end_m1;
  input wire [START_W-1:0] msg_start;

  input wire s1_valid;
  input wire s1_first;
  input wire [BEAT_W-1:0] s1_beat;
  input wire [SFH_AXIS_W-1:0] s1_data;

  output wire overrun;
  output wire [SFH_MSG_INDEX_W-1:0] msg_count;

  reg [POS_W-1:0] pos_q;
  reg half_q;
  reg [BYTE_W-1:0] half_byte_q;
  reg overrun_q;
  reg [SFH_MSG_INDEX_W-1:0] count_q;

  // distance to the last payload byte and per-lane limits, one stage ahead
  reg signed [DIST_W-1:0] last_dist_s1;
  reg [LANES-1:0] in_pay_s1;
  reg [LANES-1:0] at_last_s1;
  reg [LANES*DIST_W-1:0] room_s1;

  wire signed [DIST_W-1:0] last_dist = $signed(
      {1'b0, pay_end_m1}
  ) - $signed(
      {{(DIST_W - BEAT_W - LANE_W) {1'b0}}, s0_beat, {LANE_W{1'b0}}}
  );
  integer l;
  reg [LANES-1:0] in_pay;
  reg [LANES-1:0] at_last;
  reg [LANES*DIST_W-1:0] room_all;

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      in_pay[l] = (last_dist >= $signed({1'b0, l[DIST_W-2:0]}));
      at_last[l] = (last_dist == $signed({1'b0, l[DIST_W-2:0]}));
      room_all[l*DIST_W+:DIST_W] = last_dist - $signed({1'b0, l[DIST_W-2:0]}) - DIST_ONE;
    end
  end

  always @(posedge clk) begin
    last_dist_s1 <= last_dist;
    in_pay_s1 <= in_pay;
    at_last_s1 <= at_last;
    room_s1 <= room_all;
  end

  function automatic [BYTE_W-1:0] lane_byte;
    input [SFH_AXIS_W-1:0] data;
    input integer lane;
    begin
      lane_byte = data[lane*BYTE_W+:BYTE_W];
    end
  endfunction

  // next prefix from each lane
  reg [LANES-1:0] len_over;
  reg [LANES-1:0] next_in;
  reg [LANES*LANE_W-1:0] next_lane;
  reg [LANES*POS_W-1:0] next_pos;
  reg [LEN_W-1:0] len;
  reg [STEP_W-1:0] step;
  reg signed [DIST_W-1:0] room;
  wire [POS_W-1:0] beat_pos = {{(POS_W - BEAT_W - LANE_W) {1'b0}}, s1_beat, {LANE_W{1'b0}}};

  always @* begin
    len_over  = {LANES{1'b0}};
    next_in   = {LANES{1'b0}};
    next_lane = {LANES * LANE_W{1'b0}};
    next_pos  = {LANES * POS_W{1'b0}};
    for (l = 0; l < LANES - 1; l = l + 1) begin
      len = {lane_byte(s1_data, l), lane_byte(s1_data, l + 1)};
      room = room_s1[l*DIST_W+:DIST_W];
      len_over[l] = room[DIST_W-1] || ({1'b0, len} > {{(STEP_W - DIST_W) {1'b0}}, room});
      step = {1'b0, len} + {{(STEP_W - LANE_W) {1'b0}}, l[LANE_W-1:0]} + PREFIX_S;
      next_in[l] = (step < LANES_S);
      next_lane[l*LANE_W+:LANE_W] = step[LANE_W-1:0];
      next_pos[l*POS_W+:POS_W] = beat_pos + step[POS_W-1:0];
    end
  end

  // prefix split over two beats
  wire [LEN_W-1:0] carry_len = {half_byte_q, lane_byte(s1_data, 0)};
  wire [STEP_W-1:0] carry_step = {1'b0, carry_len} + 1'b1;
  wire carry_over = last_dist_s1[DIST_W-1] ||
      ({1'b0, carry_len} > {{(STEP_W - DIST_W) {1'b0}}, last_dist_s1});

  reg walking;
  reg stop;
  reg [LANE_W-1:0] lane;
  reg [POS_W-1:0] pos_next;
  reg half_next;
  reg [BYTE_W-1:0] half_byte_next;
  reg overrun_next;
  reg [CNT_STEP_W-1:0] found;
  integer j;

  always @* begin
    pos_next = pos_q;
    half_next = 1'b0;
    half_byte_next = half_byte_q;
    overrun_next = overrun_q;
    found = {CNT_STEP_W{1'b0}};
    walking = 1'b0;
    lane = pos_q[LANE_W-1:0];
    if (!overrun_q) begin
      if (half_q) begin
        if (carry_over) begin
          overrun_next = 1'b1;
        end else begin
          found = {{(CNT_STEP_W - 1) {1'b0}}, 1'b1};
          if (carry_step < LANES_S) begin
            walking = 1'b1;
            lane = carry_step[LANE_W-1:0];
          end else begin
            pos_next = beat_pos + carry_step[POS_W-1:0];
          end
        end
      end else begin
        walking = (pos_q[POS_W-1:LANE_W] == {{(POS_W - LANE_W - BEAT_W) {1'b0}}, s1_beat});
      end
    end
    stop = !walking;
    for (j = 0; j < STEPS; j = j + 1) begin
      if (!stop) begin
        if (!in_pay_s1[lane]) begin
          // exactly at the payload end
          stop = 1'b1;
          pos_next = beat_pos + {{(POS_W - LANE_W) {1'b0}}, lane};
        end else if (at_last_s1[lane]) begin
          stop = 1'b1;
          overrun_next = 1'b1;
        end else if (lane == LAST_LANE) begin
          stop = 1'b1;
          half_next = 1'b1;
          half_byte_next = lane_byte(s1_data, LANES - 1);
        end else if (len_over[lane]) begin
          stop = 1'b1;
          overrun_next = 1'b1;
        end else begin
          found = found + 1'b1;
          if (next_in[lane]) begin
            lane = next_lane[lane*LANE_W+:LANE_W];
          end else begin
            stop = 1'b1;
            pos_next = next_pos[lane*POS_W+:POS_W];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= {POS_W{1'b0}};
      half_q <= 1'b0;
      half_byte_q <= {BYTE_W{1'b0}};
      overrun_q <= 1'b0;
      count_q <= {SFH_MSG_INDEX_W{1'b0}};
    end else if (s1_valid) begin
      if (s1_first) begin
        half_q <= 1'b0;
        overrun_q <= 1'b0;
        count_q <= {SFH_MSG_INDEX_W{1'b0}};
      end else if (s1_beat <= LAST_HDR_BEAT_B) begin
        pos_q <= {{(POS_W - START_W) {1'b0}}, msg_start};
      end else begin
        pos_q <= pos_next;
        half_q <= half_next;
        half_byte_q <= half_byte_next;
        overrun_q <= overrun_next;
        count_q <= count_q + {{(SFH_MSG_INDEX_W - CNT_STEP_W) {1'b0}}, found};
      end
    end
  end

  assign overrun   = overrun_q;
  assign msg_count = count_q;

endmodule
