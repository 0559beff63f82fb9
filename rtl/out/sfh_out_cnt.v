module sfh_out_cnt (
    clk,
    rst_n,
    line_evt,
    block_evt,
    rd_index,
    rd_value
);

  `include "sfh_params.vh"

  localparam integer NUM_LINE_CNT = SFH_NUM_LINES * SFH_LINE_CNT;
  localparam integer NUM_CNT = NUM_LINE_CNT + SFH_BLOCK_CNT;
  localparam integer INDEX_W = 6;

  input wire clk;
  input wire rst_n;
  input wire [NUM_LINE_CNT-1:0] line_evt;
  input wire [SFH_BLOCK_CNT-1:0] block_evt;
  input wire [INDEX_W-1:0] rd_index;
  output wire [SFH_CNT_W-1:0] rd_value;

  reg  [          NUM_CNT-1:0] evt_s1;
  wire [NUM_CNT*SFH_CNT_W-1:0] value;

  // event pulses are registered once before the increment
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_s1 <= {NUM_CNT{1'b0}};
    end else begin
      evt_s1 <= {block_evt, line_evt};
    end
  end

  genvar c;
  generate
    for (c = 0; c < NUM_CNT; c = c + 1) begin : gen_cnt
      reg [SFH_CNT_W-1:0] count_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {SFH_CNT_W{1'b0}};
        end else if (evt_s1[c]) begin
          count_q <= count_q + 1'b1;
        end
      end
      assign value[c*SFH_CNT_W+:SFH_CNT_W] = count_q;
    end
  endgenerate

  assign rd_value = value[rd_index*SFH_CNT_W+:SFH_CNT_W];

endmodule
