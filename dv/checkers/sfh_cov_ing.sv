module sfh_cov_ing #(
    parameter integer LINE = 0
) (
    clk,
    rst_n,
    s_tvalid,
    s_tready,
    s_tlast,
    s_tuser
);

  `include "sfh_params.vh"

  localparam integer TUSER_SNAPSHOT = 1;

  input logic clk;
  input logic rst_n;
  input logic s_tvalid;
  input logic s_tready;
  input logic s_tlast;
  input logic [1:0] s_tuser;

  logic mid_snapshot_now;

  covergroup cg_retrans_mid_snapshot;
    cp_mid: coverpoint mid_snapshot_now {bins retransmission_mid_snapshot = {1'b1};}
  endgroup

  // only the recovery stream carries snapshots
  cg_retrans_mid_snapshot retrans_mid_snapshot;
  initial if (LINE == SFH_LINE_R) retrans_mid_snapshot = new();

  logic in_frame_q;
  logic after_snapshot_q;
  logic retrans_since_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      after_snapshot_q <= 1'b0;
      retrans_since_q <= 1'b0;
    end else if (s_tvalid && s_tready) begin
      in_frame_q <= !s_tlast;
      if (!in_frame_q) begin
        if (s_tuser[TUSER_SNAPSHOT]) begin
          if (LINE == SFH_LINE_R && after_snapshot_q && retrans_since_q) begin
            mid_snapshot_now = 1'b1;
            retrans_mid_snapshot.sample();
          end
          after_snapshot_q <= 1'b1;
          retrans_since_q  <= 1'b0;
        end else begin
          retrans_since_q <= after_snapshot_q;
        end
      end
    end
  end

endmodule
