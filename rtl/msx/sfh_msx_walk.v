module sfh_msx_walk (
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
    frm_first_seq,
    frm_count,
    frm_keep,
    stall,
    tok_valid_s1,
    tok_marker_s1,
    tok_line_s1,
    tok_class_s1,
    tok_gap_s1,
    tok_first_s1,
    tok_last_s1,
    tok_seq_s1,
    tok_index_s1,
    tok_mark_s1,
    tok_raw_s1,
    tok_offset_s1,
    tok_length_s1
);

  `include "sfh_params.vh"

  // ring of the most recent frame words
  localparam integer RING_WORDS = 8;
  localparam integer RING_ADDR_W = 3;
  localparam integer LANE_W = 4;
  localparam integer RING_POS_W = RING_ADDR_W + LANE_W;
  localparam integer WORD_IDX_W = 9;
  localparam integer POS_W = WORD_IDX_W + LANE_W;

  // message window, wide enough for a field at offset 63 of length 8
  localparam integer WINDOW_BYTES = SFH_MSG_WINDOW_BYTES + 8;
  localparam [15:0] WINDOW_LEN = WINDOW_BYTES[15:0];
  localparam integer RAW_WORDS = 6;
  localparam integer RAW_W = RAW_WORDS * SFH_WORD_W;
  localparam integer LEN_FIELD_W = 16;
  localparam integer LEN_SAT_W = 7;
  localparam integer LEN_BIG_LSB = 11;
  localparam [POS_W-1:0] LEN_PREFIX_BYTES = 2;
  localparam [POS_W-1:0] WINDOW_POS = WINDOW_BYTES[POS_W-1:0];
  localparam [WORD_IDX_W-1:0] RING_FILL_MAX = RING_WORDS[WORD_IDX_W-1:0];

  // side fifos
  localparam integer SIDE_DEPTH = 4;
  localparam integer SIDE_ADDR_W = 2;
  localparam integer CTX_W = SFH_LINE_W + SFH_SEQ_W + SFH_COUNT_W + SFH_KEEP_W;
  localparam integer END_W = POS_W + WORD_IDX_W;
  localparam integer MK_W = SFH_MARKER_W + WORD_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire frm_valid;
  output wire frm_ready;
  input wire frm_marker;
  input wire frm_first;
  input wire frm_last;
  input wire [SFH_WORD_W-1:0] frm_data;
  input wire [SFH_WORD_BYTES_W-1:0] frm_bytes;
  input wire [SFH_LINE_W-1:0] frm_line;
  input wire [SFH_SEQ_W-1:0] frm_first_seq;
  input wire [SFH_COUNT_W-1:0] frm_count;
  input wire [SFH_KEEP_W-1:0] frm_keep;
  input wire stall;
  output reg tok_valid_s1;
  output reg tok_marker_s1;
  output reg [SFH_LINE_W-1:0] tok_line_s1;
  output reg [SFH_CLASS_W-1:0] tok_class_s1;
  output reg [SFH_GAP_ID_W-1:0] tok_gap_s1;
  output reg tok_first_s1;
  output reg tok_last_s1;
  output reg [SFH_SEQ_W-1:0] tok_seq_s1;
  output reg [SFH_MSG_INDEX_W-1:0] tok_index_s1;
  output reg [SFH_MARKER_W-1:0] tok_mark_s1;
  output reg [RAW_W-1:0] tok_raw_s1;
  output reg [LANE_W-1:0] tok_offset_s1;
  output reg [LEN_SAT_W-1:0] tok_length_s1;

  reg [SFH_WORD_W-1:0] ring_q[0:RING_WORDS-1];
  reg [WORD_IDX_W-1:0] wr_count_q;

  reg [POS_W-1:0] pos_q;
  reg [SFH_MSG_INDEX_W-1:0] index_q;
  reg kept_seen_q;
  reg long_q;
  reg long_big_q;
  reg [POS_W-1:0] long_end_q;
  reg [RAW_W-1:0] long_raw_q;
  reg [LANE_W-1:0] long_offset_q;
  reg [LEN_SAT_W-1:0] long_length_q;

  wire frm_accept = frm_valid && frm_ready;
  wire word_accept = frm_accept && !frm_marker;

  // frame context, pushed with the first word
  wire ctx_empty;
  wire ctx_full;
  wire ctx_pop;
  wire [CTX_W-1:0] ctx_head;
  wire [SIDE_ADDR_W:0] ctx_count;

  sfh_fifo #(
      .WIDTH (CTX_W),
      .DEPTH (SIDE_DEPTH),
      .ADDR_W(SIDE_ADDR_W)
  ) u_ctx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (word_accept && frm_first),
      .push_data({frm_line, frm_first_seq, frm_count, frm_keep}),
      .pop      (ctx_pop),
      .head     (ctx_head),
      .empty    (ctx_empty),
      .full     (ctx_full),
      .count    (ctx_count)
  );

  // frame end, pushed with the last word
  wire end_empty;
  wire end_full;
  wire [END_W-1:0] end_head;
  wire [SIDE_ADDR_W:0] end_count;
  wire [POS_W-1:0] push_end_pos = {wr_count_q, {LANE_W{1'b0}}} + {{(POS_W - SFH_WORD_BYTES_W) {1'b0}}, frm_bytes};
  wire [WORD_IDX_W-1:0] push_next_word = wr_count_q + 1'b1;

  // A bad cut-through frame that was cut short has no last word, so its FRAME_END closes it at
  // the last byte received and the walker drops the message left incomplete. The bytes past the
  // count of that word are stale and must not be read as messages.
  reg frame_open_q;
  reg [POS_W-1:0] open_end_q;
  wire frame_end_in = frm_accept && frm_marker &&
      (frm_data[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] == SFH_MK_FRAME_END);
  wire cut_close = frame_end_in && frame_open_q;
  wire end_push = (word_accept && frm_last) || cut_close;
  wire [END_W-1:0] end_push_data = cut_close ? {open_end_q, wr_count_q} :
      {push_end_pos, push_next_word};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      open_end_q   <= {POS_W{1'b0}};
    end else if (word_accept) begin
      frame_open_q <= !frm_last;
      open_end_q   <= push_end_pos;
    end else if (frame_end_in) begin
      frame_open_q <= 1'b0;
    end
  end

  sfh_fifo #(
      .WIDTH (END_W),
      .DEPTH (SIDE_DEPTH),
      .ADDR_W(SIDE_ADDR_W)
  ) u_end_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (end_push),
      .push_data(end_push_data),
      .pop      (ctx_pop),
      .head     (end_head),
      .empty    (end_empty),
      .full     (end_full),
      .count    (end_count)
  );

  // markers, tagged with the number of words before them
  wire mk_empty;
  wire mk_full;
  wire mk_pop;
  wire [MK_W-1:0] mk_head;
  wire [SIDE_ADDR_W:0] mk_count;

  sfh_fifo #(
      .WIDTH (MK_W),
      .DEPTH (SIDE_DEPTH),
      .ADDR_W(SIDE_ADDR_W)
  ) u_mk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (frm_accept && frm_marker),
      .push_data({frm_data, wr_count_q}),
      .pop      (mk_pop),
      .head     (mk_head),
      .empty    (mk_empty),
      .full     (mk_full),
      .count    (mk_count)
  );

  // current frame
  wire ctx_valid = !ctx_empty;
  wire [SFH_LINE_W-1:0] ctx_line = ctx_head[CTX_W-1-:SFH_LINE_W];
  wire [SFH_SEQ_W-1:0] ctx_first_seq = ctx_head[SFH_COUNT_W+SFH_KEEP_W+:SFH_SEQ_W];
  wire [SFH_COUNT_W-1:0] ctx_count_field = ctx_head[SFH_KEEP_W+:SFH_COUNT_W];
  wire [SFH_KEEP_W-1:0] ctx_keep = ctx_head[SFH_KEEP_W-1:0];
  wire end_known = !end_empty;
  wire [POS_W-1:0] end_pos = end_head[WORD_IDX_W+:POS_W];
  wire [WORD_IDX_W-1:0] next_word = end_head[WORD_IDX_W-1:0];

  // ring
  wire [RING_WORDS*SFH_WORD_W-1:0] ring_flat;
  genvar g;
  generate
    for (g = 0; g < RING_WORDS; g = g + 1) begin : g_ring
      assign ring_flat[g*SFH_WORD_W+:SFH_WORD_W] = ring_q[g];
    end
  endgenerate

  always @(posedge clk) begin
    if (word_accept) begin
      ring_q[wr_count_q[RING_ADDR_W-1:0]] <= frm_data;
    end
  end

  // length prefix at the walker position
  wire [RING_POS_W-1:0] len_hi_at = pos_q[RING_POS_W-1:0];
  wire [RING_POS_W-1:0] len_lo_at = pos_q[RING_POS_W-1:0] + 1'b1;
  wire [LEN_FIELD_W-1:0] msg_length = {ring_flat[len_hi_at*8+:8], ring_flat[len_lo_at*8+:8]};
  wire length_big = |msg_length[LEN_FIELD_W-1:LEN_BIG_LSB];
  wire [POS_W-1:0] length_ext = {{(POS_W - LEN_BIG_LSB) {1'b0}}, msg_length[LEN_BIG_LSB-1:0]};
  wire [LEN_SAT_W-1:0] length_sat = (|msg_length[LEN_FIELD_W-1:LEN_SAT_W]) ? {LEN_SAT_W{1'b1}} :
      msg_length[LEN_SAT_W-1:0];

  // positions relative to the walker, all modulo the position space
  wire [POS_W-1:0] recv_end = {wr_count_q, {LANE_W{1'b0}}};
  wire [POS_W-1:0] avail = recv_end - pos_q;
  wire [POS_W-1:0] body_avail = avail - LEN_PREFIX_BYTES;
  wire [POS_W-1:0] remain = end_pos - pos_q;
  wire [POS_W-1:0] body_remain = remain - LEN_PREFIX_BYTES;
  wire [POS_W-1:0] body_pos = pos_q + LEN_PREFIX_BYTES;
  wire [POS_W-1:0] msg_end = body_pos + length_ext;

  wire length_known = ctx_valid && !avail[POS_W-1] && (avail >= LEN_PREFIX_BYTES);
  wire frame_tail = ctx_valid && end_known && (remain < LEN_PREFIX_BYTES);
  wire overrun = end_known && (length_big || ($signed(length_ext) > $signed(body_remain)));
  wire ends_frame = end_known && ($signed(length_ext) >= $signed(body_remain - 1'b1));
  wire is_long = length_big || (msg_length > WINDOW_LEN);
  wire window_ready = !body_avail[POS_W-1] && (body_avail >= WINDOW_POS);
  wire complete = $signed(length_ext) <= $signed(body_avail);

  wire [POS_W-1:0] long_to_recv = recv_end - long_end_q;
  wire [POS_W-1:0] long_to_end = end_pos - long_end_q;
  wire long_complete = !long_big_q && !long_to_recv[POS_W-1];
  wire long_overrun = end_known && (long_big_q || long_to_end[POS_W-1]);
  wire long_ends_frame = end_known && ($signed(long_to_end) <= 1);

  // keep intervals of the current message
  reg kept;
  reg last_kept;
  reg [SFH_CLASS_W-1:0] kept_class;
  reg [SFH_GAP_ID_W-1:0] kept_gap;
  reg [SFH_MSG_INDEX_W-1:0] iv_lo;
  reg [SFH_MSG_INDEX_W-1:0] iv_hi;
  reg iv_hit;
  wire [SFH_MSG_INDEX_W:0] index_next = {1'b0, index_q} + 1'b1;
  integer j;

  always @(*) begin
    kept = 1'b0;
    last_kept = 1'b1;
    kept_class = {SFH_CLASS_W{1'b0}};
    kept_gap = {SFH_GAP_ID_W{1'b0}};
    for (j = 0; j < SFH_KEEP_INTERVALS; j = j + 1) begin
      iv_lo  = ctx_keep[j*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W];
      iv_hi  = ctx_keep[j*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W];
      iv_hit = (index_q >= iv_lo) && (index_q < iv_hi);
      if (iv_hit) begin
        kept = 1'b1;
        kept_class = ctx_keep[j*SFH_KEEP_IV_W+SFH_KIV_CLASS_LSB+:SFH_CLASS_W];
        kept_gap = ctx_keep[j*SFH_KEEP_IV_W+SFH_KIV_GAP_LSB+:SFH_GAP_ID_W];
      end
      if ((iv_lo != iv_hi) && ({1'b0, iv_hi} > index_next)) begin
        last_kept = 1'b0;
      end
    end
    if (index_q >= ctx_count_field) begin
      kept = 1'b0;
    end
    if (index_next >= {1'b0, ctx_count_field}) begin
      last_kept = 1'b1;
    end
  end

  wire kept_snap = (kept_class == SFH_CLASS_SNAP);

  // a marker waits for every message that ends in an earlier word
  wire mk_valid = !mk_empty;
  wire [WORD_IDX_W-1:0] mk_tag = mk_head[WORD_IDX_W-1:0];
  wire [SFH_MARKER_W-1:0] mk_data = mk_head[MK_W-1-:SFH_MARKER_W];
  wire [POS_W-1:0] mk_pos = {mk_tag, {LANE_W{1'b0}}};
  wire [POS_W-1:0] mk_body_limit = mk_pos - body_pos;
  wire [POS_W-1:0] mk_long_limit = mk_pos - long_end_q;
  wire mk_blocked_short = !long_q && length_known && !frame_tail && !overrun && ($signed(
      length_ext
  ) <= $signed(
      mk_body_limit
  ));
  wire mk_blocked_long = long_q && !long_overrun && !long_big_q && !mk_long_limit[POS_W-1];
  wire [POS_W-1:0] mk_next_limit = mk_pos - {next_word, {LANE_W{1'b0}}};
  wire drop_pending = (!long_q && frame_tail) || (!long_q && length_known && overrun) ||
      (long_q && long_overrun);
  wire mk_blocked_jump = drop_pending && ($signed(mk_next_limit) > 0);
  wire mk_issue = mk_valid && !stall && !mk_blocked_short && !mk_blocked_long && !mk_blocked_jump;
  assign mk_pop = mk_issue;

  // walker step
  wire walk_en = !mk_issue;
  wire short_tail = !long_q && frame_tail;
  wire short_live = !long_q && length_known && !frame_tail;
  wire short_over = short_live && overrun;
  wire short_capture = short_live && !overrun && is_long && window_ready;
  wire short_done = short_live && !overrun && !is_long && complete;
  wire long_drop = long_q && long_overrun;
  wire long_done = long_q && !long_overrun && long_complete;
  wire msg_done = short_done || long_done;
  wire take_msg = walk_en && msg_done && (!kept || !stall);
  wire msg_issue = take_msg && kept;
  wire msg_last_of_frame = long_q ? long_ends_frame : ends_frame;
  wire jump = walk_en && (short_tail || short_over || long_drop || (take_msg && msg_last_of_frame));
  wire capture = walk_en && short_capture;
  assign ctx_pop = jump;

  // short message window straight from the ring
  wire [RING_ADDR_W-1:0] body_slot = body_pos[RING_POS_W-1:LANE_W];
  reg [RAW_W-1:0] short_raw;
  reg [RING_ADDR_W-1:0] raw_slot;
  integer k;

  always @(*) begin
    for (k = 0; k < RAW_WORDS; k = k + 1) begin
      raw_slot = body_slot + k[RING_ADDR_W-1:0];
      short_raw[k*SFH_WORD_W+:SFH_WORD_W] = ring_q[raw_slot];
    end
  end

  // input side, limited to the words the walker may still need
  wire [WORD_IDX_W-1:0] need_word = (long_q && !end_known) ? long_end_q[POS_W-1:LANE_W] :
      pos_q[POS_W-1:LANE_W];
  wire [WORD_IDX_W-1:0] ring_fill = wr_count_q - need_word;
  wire ring_room = (long_q && !end_known && long_big_q) || ring_fill[WORD_IDX_W-1] ||
      (ring_fill < RING_FILL_MAX);
  assign frm_ready = ring_room && !ctx_full && !end_full && !mk_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count_q <= {WORD_IDX_W{1'b0}};
    end else if (word_accept) begin
      wr_count_q <= wr_count_q + 1'b1;
    end
  end

  // walker state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q       <= {POS_W{1'b0}};
      index_q     <= {SFH_MSG_INDEX_W{1'b0}};
      kept_seen_q <= 1'b0;
      long_q      <= 1'b0;
    end else if (jump) begin
      pos_q       <= {next_word, {LANE_W{1'b0}}};
      index_q     <= {SFH_MSG_INDEX_W{1'b0}};
      kept_seen_q <= 1'b0;
      long_q      <= 1'b0;
    end else if (take_msg) begin
      pos_q   <= long_q ? long_end_q : msg_end;
      index_q <= index_q + 1'b1;
      long_q  <= 1'b0;
      if (kept) begin
        kept_seen_q <= 1'b1;
      end
    end else if (capture) begin
      long_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      long_big_q    <= length_big;
      long_end_q    <= msg_end;
      long_raw_q    <= short_raw;
      long_offset_q <= body_pos[LANE_W-1:0];
      long_length_q <= length_sat;
    end
  end

  // token into the extraction pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_s1 <= 1'b0;
    end else if (!stall) begin
      tok_valid_s1 <= mk_issue || msg_issue;
    end
  end

  always @(posedge clk) begin
    if (!stall && (mk_issue || msg_issue)) begin
      tok_marker_s1 <= mk_issue;
      tok_line_s1   <= mk_issue ? {SFH_LINE_W{1'b0}} : ctx_line;
      tok_class_s1  <= mk_issue ? {SFH_CLASS_W{1'b0}} : kept_class;
      tok_gap_s1    <= mk_issue ? {SFH_GAP_ID_W{1'b0}} : kept_gap;
      tok_first_s1  <= !mk_issue && !kept_seen_q;
      tok_last_s1   <= !mk_issue && last_kept;
      tok_seq_s1    <= ctx_first_seq;
      tok_index_s1  <= kept_snap ? {SFH_MSG_INDEX_W{1'b0}} : index_q;
      tok_mark_s1   <= mk_data;
      tok_raw_s1    <= long_q ? long_raw_q : short_raw;
      tok_offset_s1 <= long_q ? long_offset_q : body_pos[LANE_W-1:0];
      tok_length_s1 <= long_q ? long_length_q : length_sat;
    end
  end

  wire unused_counts = &{1'b0, ctx_count, end_count, mk_count};

endmodule
