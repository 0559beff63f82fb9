module sfh_msx_chk (
    clk,
    rst_n,
    frm_valid,
    frm_ready,
    frm_marker,
    frm_first,
    frm_last,
    frm_data,
    frm_bytes,
    frm_line,
    out_valid,
    out_ready,
    out_data,
    stall,
    mk_issue,
    msg_issue,
    mk_tag,
    msg_end,
    long_q,
    long_end_q,
    ctx_push,
    ctx_pop,
    ctx_full,
    ctx_empty,
    end_push,
    end_full,
    end_empty,
    mk_push,
    mk_full,
    mk_empty,
    ctx_valid,
    end_known,
    end_pos,
    ctx_count,
    end_count,
    mk_data
);

  `include "sfh_params.vh"

  localparam integer WORD_IDX_W = 9;
  localparam integer LANE_W = 4;
  localparam integer POS_W = WORD_IDX_W + LANE_W;

  input logic clk;
  input logic rst_n;
  input logic frm_valid;
  input logic frm_ready;
  input logic frm_marker;
  input logic frm_first;
  input logic frm_last;
  input logic [SFH_WORD_W-1:0] frm_data;
  input logic [SFH_WORD_BYTES_W-1:0] frm_bytes;
  input logic [SFH_LINE_W-1:0] frm_line;
  input logic out_valid;
  input logic out_ready;
  input logic [SFH_ITEM_W-1:0] out_data;
  input logic stall;
  input logic mk_issue;
  input logic msg_issue;
  input logic [WORD_IDX_W-1:0] mk_tag;
  input logic [POS_W-1:0] msg_end;
  input logic long_q;
  input logic [POS_W-1:0] long_end_q;
  input logic ctx_push;
  input logic ctx_pop;
  input logic ctx_full;
  input logic ctx_empty;
  input logic end_push;
  input logic end_full;
  input logic end_empty;
  input logic mk_push;
  input logic mk_full;
  input logic mk_empty;
  input logic ctx_valid;
  input logic end_known;
  input logic [POS_W-1:0] end_pos;
  input logic [2:0] ctx_count;
  input logic [2:0] end_count;
  input logic [SFH_MARKER_W-1:0] mk_data;

  // handshakes
  // frm_line is defined with words only. The arbiter dispatches the next frame once no word of the
  // previous one is queued, so frm_line can move on under a held marker.
  a_frm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_valid && !frm_ready |=> frm_valid && $stable(
      frm_data
  ) && $stable(
      frm_marker
  ) && $stable(
      frm_first
  ) && $stable(
      frm_last
  ) && $stable(
      frm_bytes
  ) && (frm_marker || $stable(
      frm_line
  )));

  a_frm_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_valid && !frm_marker |-> (frm_bytes >= 1) && (frm_bytes <= SFH_WORD_BYTES));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall == (out_valid && !out_ready));

  // one item per cycle into the pipeline, none while it holds
  a_one_token :
  assert property (@(posedge clk) disable iff (!rst_n) !(mk_issue && msg_issue));

  a_no_token_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) stall |-> !mk_issue && !msg_issue);

  // side fifos
  a_ctx_push :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_push |-> !ctx_full);
  a_ctx_pop :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_pop |-> !ctx_empty && !end_empty);
  a_end_push :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> !end_full);
  a_mk_push :
  assert property (@(posedge clk) disable iff (!rst_n) mk_push |-> !mk_full);
  a_mk_pop :
  assert property (@(posedge clk) disable iff (!rst_n) mk_issue |-> !mk_empty);

  // a message never runs past the end of its frame
  logic [POS_W-1:0] issue_to_end;

  assign issue_to_end = end_pos - (long_q ? long_end_q : msg_end);

  a_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_issue && ctx_valid && end_known |-> !issue_to_end[POS_W-1]);

  // markers keep their place among messages, by the word each message ends in
  logic [POS_W-1:0] issue_end;
  logic [WORD_IDX_W-1:0] issue_word;
  logic [WORD_IDX_W-1:0] last_msg_word_q;
  logic last_msg_valid_q;
  logic [WORD_IDX_W-1:0] last_mk_tag_q;
  logic last_mk_valid_q;

  assign issue_end  = (long_q ? long_end_q : msg_end) - 1'b1;
  assign issue_word = issue_end[POS_W-1:LANE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_msg_valid_q <= 1'b0;
      last_mk_valid_q  <= 1'b0;
    end else begin
      if (msg_issue) begin
        last_msg_valid_q <= 1'b1;
        last_msg_word_q  <= issue_word;
      end
      if (mk_issue) begin
        last_mk_valid_q <= 1'b1;
        last_mk_tag_q   <= mk_tag;
      end
    end
  end

  a_marker_after_messages :
  assert property (@(posedge clk) disable iff (!rst_n) mk_issue && last_msg_valid_q |-> $signed(
      mk_tag - last_msg_word_q - 1'b1
  ) >= 0);

  a_message_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n) msg_issue && last_mk_valid_q |-> $signed(
      issue_word - last_mk_tag_q
  ) >= 0);

  // every frame started before a FRAME_END has its end once the marker is taken
  logic frame_end_in;

  assign frame_end_in = frm_valid && frm_ready && frm_marker &&
      (frm_data[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] == SFH_MK_FRAME_END);

  a_frame_end_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end_in |-> ctx_count == end_count + {2'd0, end_push});

  // no message of a frame is issued after the frame's FRAME_END
  logic [15:0] frames_in_q;
  logic [15:0] frames_out_q;
  logic [15:0] frames_closed_q;
  logic [15:0] closed_at[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_in_q <= '0;
      frames_out_q <= '0;
      frames_closed_q <= '0;
      closed_at.delete();
    end else begin
      if (ctx_push) frames_in_q <= frames_in_q + 1'b1;
      if (ctx_pop) frames_out_q <= frames_out_q + 1'b1;
      if (frame_end_in) closed_at.push_back(frames_in_q);
      if (mk_issue && mk_data[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] == SFH_MK_FRAME_END &&
          closed_at.size() != 0) begin
        frames_closed_q <= closed_at.pop_front();
      end
    end
  end

  a_message_before_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n) msg_issue |-> $signed(
      frames_out_q - frames_closed_q
  ) >= 0);

  // sequence numbers rise within a frame
  logic out_fire;
  logic out_message;
  logic [SFH_SEQ_W-1:0] out_seq;
  logic [SFH_SEQ_W-1:0] last_seq_q;
  logic last_seq_valid_q;

  assign out_fire = out_valid && out_ready;
  assign out_message = !out_data[SFH_ITEM_KIND_BIT] &&
      (out_data[SFH_ITEM_CLASS_LSB+:SFH_CLASS_W] != SFH_CLASS_SNAP);
  assign out_seq = out_data[SFH_ITEM_SEQ_LSB+:SFH_SEQ_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq_valid_q <= 1'b0;
    end else if (out_fire) begin
      if (out_message) begin
        last_seq_valid_q <= !out_data[SFH_ITEM_FLAGS_LSB+SFH_IFLAG_LAST];
        last_seq_q       <= out_seq;
      end else if (out_data[SFH_ITEM_KIND_BIT] &&
                   (out_data[SFH_ITEM_MARKER_LSB+SFH_MK_KIND_LSB+:SFH_MK_KIND_W] == SFH_MK_FRAME_END)) begin
        last_seq_valid_q <= 1'b0;
      end
    end
  end

  a_seq_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && out_message && last_seq_valid_q &&
      !out_data[SFH_ITEM_FLAGS_LSB+SFH_IFLAG_FIRST] |-> out_seq > last_seq_q);

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && out_message && last_seq_valid_q |-> !out_data[SFH_ITEM_FLAGS_LSB+SFH_IFLAG_FIRST]);

endmodule
