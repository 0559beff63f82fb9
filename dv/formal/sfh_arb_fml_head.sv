module sfh_arb_fml_head #(
    parameter int SEQ_BITS  = 3,
    parameter int SEQ_LIMIT = 8,
    parameter int MSG_MAX   = 2,
    parameter bit SNAP_OK   = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic pop,

    input logic                free_valid,
    input logic                free_snapshot,
    input logic [         1:0] free_session,
    input logic [SEQ_BITS-1:0] free_first,
    input logic [         1:0] free_count,
    input logic [         5:0] free_bytes,
    input logic [         1:0] free_avail,
    input logic                free_done,
    input logic                free_good,

    output logic        hd_valid,
    output logic        hd_snapshot,
    output logic [63:0] hd_session,
    output logic [63:0] hd_first,
    output logic [15:0] hd_count,
    output logic [10:0] hd_bytes,
    output logic [ 8:0] hd_start,
    output logic [ 6:0] hd_avail,
    output logic        hd_done,
    output logic        hd_good
);

  // narrow fields, zero-extended to the port widths
  assign hd_valid = free_valid;
  assign hd_snapshot = free_snapshot;
  assign hd_session = {62'd0, free_session};
  assign hd_first = {{(64 - SEQ_BITS) {1'b0}}, free_first};
  assign hd_count = {14'd0, free_count};
  assign hd_bytes = {5'd0, free_bytes};
  assign hd_start = 9'd0;
  assign hd_avail = {5'd0, free_avail};
  assign hd_done = free_done;
  assign hd_good = free_good;

  wire [1:0] words = free_bytes[5:4] + {1'b0, |free_bytes[3:0]};
  wire [SEQ_BITS:0] frame_end = {1'b0, free_first} + {{(SEQ_BITS - 1) {1'b0}}, free_count};

  // previous cycle
  logic prev_live_q;
  logic prev_snapshot_q;
  logic [1:0] prev_session_q;
  logic [SEQ_BITS-1:0] prev_first_q;
  logic [1:0] prev_count_q;
  logic [5:0] prev_bytes_q;
  logic [1:0] prev_avail_q;
  logic prev_done_q;
  logic prev_good_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_live_q <= 1'b0;
      prev_snapshot_q <= 1'b0;
      prev_session_q <= 2'd0;
      prev_first_q <= '0;
      prev_count_q <= 2'd0;
      prev_bytes_q <= 6'd0;
      prev_avail_q <= 2'd0;
      prev_done_q <= 1'b0;
      prev_good_q <= 1'b0;
    end else begin
      prev_live_q <= free_valid && !pop;
      prev_snapshot_q <= free_snapshot;
      prev_session_q <= free_session;
      prev_first_q <= free_first;
      prev_count_q <= free_count;
      prev_bytes_q <= free_bytes;
      prev_avail_q <= free_avail;
      prev_done_q <= free_done;
      prev_good_q <= free_good;
    end
  end

  // descriptor shape
  always_comb begin
    if (rst_n && free_valid) begin
      assume (frame_end <= SEQ_LIMIT[SEQ_BITS:0]);
      assume (free_count <= MSG_MAX[1:0]);
      assume ((free_count == 2'd0) == (free_bytes == 6'd0));
      assume (free_bytes <= 6'd32);
      assume (SNAP_OK || !free_snapshot);
      assume (free_avail <= words);
      assume (!(free_done && free_good) || free_avail == words);
    end
  end

  // a head stays until popped, and its end status is final once known
  always_comb begin
    if (rst_n && prev_live_q) begin
      assume (free_valid);
      assume (free_snapshot == prev_snapshot_q);
      assume (free_session == prev_session_q);
      assume (free_first == prev_first_q);
      assume (free_count == prev_count_q);
      assume (free_bytes == prev_bytes_q);
      assume (free_avail >= prev_avail_q);
      assume (!prev_done_q || (free_done && free_good == prev_good_q));
      assume (!prev_done_q || free_avail == prev_avail_q);
    end
  end

endmodule
