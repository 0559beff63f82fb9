// The row changes only sfh_ing_walk.v, so the gold and gate walks run side by side inside one
// copy of the rest of sfh_ing, which takes the gold outputs. Equal walk outputs then give equal
// outputs of sfh_ing. pos_q is compared only where a payload beat reads it.
module sfh_ing_walk (
    input wire clk,
    input wire rst_n,
    input wire [7:0] s0_beat,
    input wire [11:0] pay_end_m1,
    input wire [6:0] msg_start,
    input wire s1_valid,
    input wire s1_first,
    input wire [7:0] s1_beat,
    input wire [63:0] s1_data,
    output wire overrun,
    output wire [15:0] msg_count
);

  localparam [7:0] LAST_HDR_BEAT = 8'd5;

  wire [11:0] gold_pos_q;
  wire gold_half_q;
  wire [7:0] gold_half_byte_q;
  wire gold_overrun_q;
  wire [15:0] gold_count_q;
  wire [12:0] gold_last_dist_s1;
  wire [7:0] gold_in_pay_s1;
  wire [7:0] gold_at_last_s1;
  wire [90:0] gold_room_s1;
  wire [11:0] gate_pos_q;
  wire gate_half_q;
  wire [7:0] gate_half_byte_q;
  wire gate_overrun_q;
  wire [15:0] gate_count_q;
  wire [12:0] gate_last_dist_s1;
  wire [7:0] gate_in_pay_s1;
  wire [7:0] gate_at_last_s1;
  wire [90:0] gate_room_s1;
  wire gate_overrun;
  wire [15:0] gate_msg_count;

  m20_gold_walk u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .s0_beat     (s0_beat),
      .pay_end_m1  (pay_end_m1),
      .msg_start   (msg_start),
      .s1_valid    (s1_valid),
      .s1_first    (s1_first),
      .s1_beat     (s1_beat),
      .s1_data     (s1_data),
      .overrun     (overrun),
      .msg_count   (msg_count),
      .pos_q       (gold_pos_q),
      .half_q      (gold_half_q),
      .half_byte_q (gold_half_byte_q),
      .overrun_q   (gold_overrun_q),
      .count_q     (gold_count_q),
      .last_dist_s1(gold_last_dist_s1),
      .in_pay_s1   (gold_in_pay_s1),
      .at_last_s1  (gold_at_last_s1),
      .room_s1     (gold_room_s1)
  );

  m20_gate_walk u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .s0_beat     (s0_beat),
      .pay_end_m1  (pay_end_m1),
      .msg_start   (msg_start),
      .s1_valid    (s1_valid),
      .s1_first    (s1_first),
      .s1_beat     (s1_beat),
      .s1_data     (s1_data),
      .overrun     (gate_overrun),
      .msg_count   (gate_msg_count),
      .pos_q       (gate_pos_q),
      .half_q      (gate_half_q),
      .half_byte_q (gate_half_byte_q),
      .overrun_q   (gate_overrun_q),
      .count_q     (gate_count_q),
      .last_dist_s1(gate_last_dist_s1),
      .in_pay_s1   (gate_in_pay_s1),
      .at_last_s1  (gate_at_last_s1),
      .room_s1     (gate_room_s1)
  );

  // the stage registers have no reset and agree from the first edge on
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  wire payload_beat = s1_valid && !s1_first && (s1_beat > LAST_HDR_BEAT);

  always @* begin
    if (!init_q) begin
      assert (overrun == gate_overrun);
      assert (msg_count == gate_msg_count);
      assert ({gold_half_q, gold_half_byte_q, gold_overrun_q, gold_count_q} ==
              {gate_half_q, gate_half_byte_q, gate_overrun_q, gate_count_q});
      assert ({gold_last_dist_s1, gold_in_pay_s1, gold_at_last_s1, gold_room_s1} ==
              {gate_last_dist_s1, gate_in_pay_s1, gate_at_last_s1, gate_room_s1});
      assert (!payload_beat || (gold_pos_q == gate_pos_q));
    end
  end

endmodule

// every other input of both lines is left open and so free at every cycle
module m20_top (
    input wire clk,
    input wire rst_n
);

  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  always @* begin
    if (init_q) assume (!rst_n);
  end

  sfh_ing #(
      .LINE(0)
  ) u_line_a (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sfh_ing #(
      .LINE(2)
  ) u_line_r (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
