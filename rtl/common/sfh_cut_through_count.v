module sfh_cut_through_count (
    clk,
    rst_n,
    count_valid,
    count_held,
    count_line,
    verdict_valid,
    verdict_good,
    verdict_line,
    line_pulse
);

  `include "sfh_params.vh"

  localparam [SFH_COUNT_W-1:0] COUNT_ZERO = {SFH_COUNT_W{1'b0}};
  localparam [SFH_COUNT_W-1:0] COUNT_ONE = {{(SFH_COUNT_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire count_valid;
  input wire count_held;
  input wire [SFH_LINE_W-1:0] count_line;
  input wire verdict_valid;
  input wire verdict_good;
  input wire [SFH_LINE_W-1:0] verdict_line;
  output wire [SFH_NUM_LINES-1:0] line_pulse;

  // A cut-through frame's items are counted only after a good verdict. Its count is held until
  // then and paid out one per cycle in which the line has nothing of its own to count.
  reg [SFH_COUNT_W-1:0] held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= COUNT_ZERO;
    end else if (verdict_valid) begin
      held_q <= COUNT_ZERO;
    end else if (count_valid && count_held) begin
      held_q <= held_q + COUNT_ONE;
    end
  end

  // owed counts per line
  genvar gl;

  generate
    for (gl = 0; gl < SFH_NUM_LINES; gl = gl + 1) begin : g_line
      reg [SFH_COUNT_W-1:0] owed_q;
      wire direct = count_valid && !count_held && (count_line == gl[SFH_LINE_W-1:0]);
      wire paid_in = verdict_valid && verdict_good && (verdict_line == gl[SFH_LINE_W-1:0]);
      wire pay = !direct && owed_q != COUNT_ZERO;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_q <= COUNT_ZERO;
        end else begin
          owed_q <= owed_q + (paid_in ? held_q : COUNT_ZERO) - (pay ? COUNT_ONE : COUNT_ZERO);
        end
      end

      assign line_pulse[gl] = direct || pay;
    end
  endgenerate

endmodule
