module sfh_arb_fml_ledger #(
    parameter int SLOTS = 8,
    parameter int SEQ_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic         frame_new,
    input logic         frame_session,
    input logic [ 63:0] frm_first_seq,
    input logic [184:0] frm_keep,
    input logic         rollback,
    input logic         lost_take,
    input logic [ 63:0] lost_first,
    input logic [ 47:0] lost_count,

    output logic [SEQ_W-1:0] origin,
    output logic origin_valid,
    output logic [SLOTS-1:0][SEQ_W-1:0] slot_seq,
    output logic [SLOTS-1:0][1:0] slot_count,
    output logic [SLOTS-1:0] slot_lost,
    output logic frame_inside
);

  `include "sfh_params.vh"

  localparam int IV_W = SFH_KEEP_IV_W;
  localparam int LAST_IV = SFH_KEEP_INTERVALS - 1;

  // numbers are handled in SEQ_W bits, and every number read must fit in one bit less so that
  // a sum of two never wraps
  localparam int NARROW = SEQ_W - 1;

  logic [SEQ_W-1:0] origin_q;
  logic origin_valid_q;
  logic [SLOTS-1:0][1:0] count_q;
  logic [SLOTS-1:0] lost_q;

  wire [SEQ_W-1:0] first = frm_first_seq[SEQ_W-1:0];

  // the session frame restarts the ledger at its first sequence number
  wire restart = frame_new && frame_session;

  assign origin = restart ? first : origin_q;
  assign origin_valid = restart || origin_valid_q;

  // sequence numbers kept by the frame on the message path
  logic [SLOTS-1:0] frame_bits;
  logic [SLOTS-1:0] lost_bits;
  logic [SFH_MSG_INDEX_W-1:0] index_lo;
  logic [SFH_MSG_INDEX_W-1:0] index_hi;
  logic [SEQ_W-1:0] iv_lo;
  logic [SEQ_W-1:0] iv_hi;
  logic [SEQ_W-1:0] lost_end;
  logic keep_narrow;

  always_comb begin
    frame_bits   = '0;
    frame_inside = 1'b1;
    keep_narrow  = 1'b1;
    for (int j = 0; j <= LAST_IV; j++) begin
      index_lo = frm_keep[j*IV_W+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W];
      index_hi = frm_keep[j*IV_W+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W];
      iv_lo = first + index_lo[SEQ_W-1:0];
      iv_hi = first + index_hi[SEQ_W-1:0];
      if (index_lo < index_hi && frm_keep[j*IV_W+SFH_KIV_CLASS_LSB+:SFH_CLASS_W] != SFH_CLASS_SNAP) begin
        if (index_hi[SFH_MSG_INDEX_W-1:NARROW] != '0) keep_narrow = 1'b0;
        if (iv_lo < origin || iv_hi > origin + SLOTS) frame_inside = 1'b0;
        for (int i = 0; i < SLOTS; i++) begin
          if (slot_seq[i] >= iv_lo && slot_seq[i] < iv_hi) frame_bits[i] = 1'b1;
        end
      end
    end
    lost_end = lost_first[SEQ_W-1:0] + lost_count[SEQ_W-1:0];
    for (int i = 0; i < SLOTS; i++) begin
      slot_seq[i]  = origin + i;
      lost_bits[i] = slot_seq[i] >= lost_first[SEQ_W-1:0] && slot_seq[i] < lost_end;
    end
  end

  // every number the ledger uses fits its width
  wire frame_used = frame_new || rollback;
  wire narrow = (!frame_used || (frm_first_seq[63:NARROW] == '0 && keep_narrow)) &&
      (!lost_take || (lost_first[63:NARROW] == '0 && lost_count[SFH_MK_SPAN_W-1:NARROW] == '0));

`ifdef FORMAL
  f_ledger_narrow :
  assert property (@(posedge clk) !rst_n || narrow);
`else
  a_ledger_narrow :
  assert property (@(posedge clk) disable iff (!rst_n) narrow);
`endif

  // forward counts, saturating at three
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_count[i] = restart ? 2'd0 : count_q[i];
      if (frame_new && frame_bits[i] && slot_count[i] != 2'd3) slot_count[i] = slot_count[i] + 2'd1;
      slot_lost[i] = !restart && lost_q[i];
    end
  end

  // a bad verdict voids every message of the cut-through frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      origin_q <= '0;
      origin_valid_q <= 1'b0;
      count_q <= '0;
      lost_q <= '0;
    end else begin
      origin_q <= origin;
      origin_valid_q <= origin_valid;
      for (int i = 0; i < SLOTS; i++) begin
        count_q[i] <= (rollback && frame_bits[i] && slot_count[i] != 2'd0) ?
            slot_count[i] - 2'd1 : slot_count[i];
        lost_q[i] <= slot_lost[i] || (lost_take && lost_bits[i]);
      end
    end
  end

endmodule
