module sfh_arb_xfer (
    clk,
    rst_n,
    d_dispatch,
    d_cut,
    d_snap,
    d_session,
    dispatch_keep,
    fill_keep,
    fill_front,
    fill_back,
    sub_lo,
    sub_hi,
    d_again,
    run_skip,
    sel_line,
    sel_first,
    sel_count,
    sel_words,
    sel_last_bytes,
    sel_start,
    expected,
    session,
    session_first,
    session_mark,
    report_valid,
    report_id,
    report_state,
    report_first,
    report_count,
    hd_avail,
    hd_done,
    hd_good,
    rd_en,
    rd_addr,
    rd_data,
    idle,
    out_clear,
    report_take,
    issue_session,
    issue_end,
    end_slot,
    end_good,
    ctx_cut,
    ctx_line,
    ctx_fill,
    ctx_front,
    ctx_back,
    ctx_first,
    ctx_fend,
    ctx_skip,
    ctx_again,
    ctx_rollback,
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
    frm_keep
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;

  input wire d_dispatch;
  input wire d_cut;
  input wire d_snap;
  input wire d_session;
  input wire [SFH_KEEP_W-1:0] dispatch_keep;
  input wire [SFH_NUM_GAPS-1:0] fill_keep;
  input wire [SFH_NUM_GAPS-1:0] fill_front;
  input wire [SFH_NUM_GAPS-1:0] fill_back;
  input wire [SFH_MSG_INDEX_W-1:0] sub_lo;
  input wire [SFH_MSG_INDEX_W-1:0] sub_hi;
  input wire d_again;
  input wire [SFH_MAP_LEN_W-1:0] run_skip;
  input wire [SFH_LINE_W-1:0] sel_line;
  input wire [SFH_SEQ_W-1:0] sel_first;
  input wire [SFH_COUNT_W-1:0] sel_count;
  input wire [SFH_FRAME_WORDS_W-1:0] sel_words;
  input wire [SFH_WORD_BYTES_W-1:0] sel_last_bytes;
  input wire [SFH_FIFO_ADDR_W-1:0] sel_start;

  input wire [SFH_SEQ_W-1:0] expected;
  input wire [SFH_SESSION_W-1:0] session;
  input wire [SFH_FV_W-1:0] session_first;
  input wire session_mark;
  input wire report_valid;
  input wire [SFH_GAP_ID_W-1:0] report_id;
  input wire [SFH_GAP_STATE_W-1:0] report_state;
  input wire [SFH_SEQ_W-1:0] report_first;
  input wire [SFH_MK_SPAN_W-1:0] report_count;

  input wire [SFH_NUM_LINES*SFH_FRAME_WORDS_W-1:0] hd_avail;
  input wire [SFH_NUM_LINES-1:0] hd_done;
  input wire [SFH_NUM_LINES-1:0] hd_good;
  output wire [SFH_NUM_LINES-1:0] rd_en;
  output wire [SFH_FIFO_ADDR_W-1:0] rd_addr;
  input wire [SFH_NUM_LINES*SFH_WORD_W-1:0] rd_data;

  output wire idle;
  output wire out_clear;
  output wire report_take;
  output wire issue_session;
  output wire issue_end;
  output wire end_slot;
  output wire end_good;
  output wire ctx_cut;
  output wire [SFH_LINE_W-1:0] ctx_line;
  output wire [SFH_NUM_GAPS-1:0] ctx_fill;
  output wire [SFH_NUM_GAPS-1:0] ctx_front;
  output wire [SFH_NUM_GAPS-1:0] ctx_back;
  output wire [SFH_SEQ_W-1:0] ctx_first;
  output wire [SFH_SEQ_W-1:0] ctx_fend;
  output wire [SFH_MAP_LEN_W-1:0] ctx_skip;
  output wire ctx_again;
  output wire [SFH_SEQ_W-1:0] ctx_rollback;

  output wire frm_valid;
  input wire frm_ready;
  output wire frm_marker;
  output wire frm_first;
  output wire frm_last;
  output wire [SFH_WORD_W-1:0] frm_data;
  output wire [SFH_WORD_BYTES_W-1:0] frm_bytes;
  output wire [SFH_LINE_W-1:0] frm_line;
  output wire [SFH_SEQ_W-1:0] frm_first_seq;
  output wire [SFH_COUNT_W-1:0] frm_count;
  output wire [SFH_KEEP_W-1:0] frm_keep;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_XFER = 2'd1;
  localparam [1:0] ST_END = 2'd2;

  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;
  localparam integer OUT_W = 3 + SFH_WORD_BYTES_W + SFH_WORD_W;
  localparam integer OUT_DATA_LSB = 0;
  localparam integer OUT_BYTES_LSB = SFH_WORD_W;
  localparam integer OUT_LAST_BIT = SFH_WORD_W + SFH_WORD_BYTES_W;
  localparam integer OUT_FIRST_BIT = OUT_LAST_BIT + 1;
  localparam integer OUT_MARKER_BIT = OUT_LAST_BIT + 2;

  integer s;

  // frame in flight
  reg [1:0] state_q;
  reg ctx_cut_q;
  reg [SFH_LINE_W-1:0] ctx_line_q;
  reg [SFH_SEQ_W-1:0] ctx_first_q;
  reg [SFH_COUNT_W-1:0] ctx_count_q;
  reg [SFH_KEEP_W-1:0] ctx_keep_q;
  reg [SFH_FIFO_ADDR_W-1:0] ctx_start_q;
  reg [SFH_FRAME_WORDS_W-1:0] ctx_words_q;
  reg [SFH_WORD_BYTES_W-1:0] ctx_last_bytes_q;
  reg [SFH_SEQ_W-1:0] ctx_rollback_q;
  reg [SFH_SEQ_W-1:0] ctx_fill_end_q;
  reg [SFH_SEQ_W-1:0] ctx_fill_first_q;
  reg [SFH_MAP_LEN_W-1:0] ctx_skip_q;
  reg ctx_again_q;
  reg [SFH_NUM_GAPS-1:0] ctx_fill_q;
  reg [SFH_NUM_GAPS-1:0] ctx_front_q;
  reg [SFH_NUM_GAPS-1:0] ctx_back_q;
  reg [SFH_FRAME_WORDS_W-1:0] idx_q;
  reg [SFH_COUNT_W-1:0] kept_q;

  // issue stage and output queue
  reg issue_valid_q;
  reg issue_marker_q;
  reg [SFH_LINE_W-1:0] issue_line_q;
  reg issue_first_q;
  reg issue_last_q;
  reg [SFH_WORD_BYTES_W-1:0] issue_bytes_q;
  reg [SFH_MARKER_W-1:0] issue_mark_q;
  reg [2:0] words_out_q;

  // live status of the line in flight
  wire [SFH_FRAME_WORDS_W-1:0] ctx_avail = hd_avail[ctx_line_q*SFH_FRAME_WORDS_W+:SFH_FRAME_WORDS_W];
  wire ctx_done = hd_done[ctx_line_q];
  wire ctx_good = hd_good[ctx_line_q];
  wire cut_bad_now = ctx_cut_q && ctx_done && !ctx_good;

  // issue slot, markers first
  wire [OUT_ADDR_W:0] out_count;
  wire out_empty;
  wire [OUT_ADDR_W:0] out_slots = OUT_DEPTH[OUT_ADDR_W:0] - out_count;
  wire credit = out_slots > {{OUT_ADDR_W{1'b0}}, issue_valid_q};
  wire mark_block = report_valid || session_mark;
  wire word_avail = !ctx_cut_q || (idx_q < ctx_avail);
  wire issue_word = credit && !mark_block && (state_q == ST_XFER) &&
      (ctx_words_q != {SFH_FRAME_WORDS_W{1'b0}}) && word_avail;
  wire issue_any = report_take || issue_session || issue_word || issue_end;
  wire last_word = idx_q == ctx_words_q - {{(SFH_FRAME_WORDS_W - 1) {1'b0}}, 1'b1};

  assign report_take = credit && report_valid;
  assign issue_session = credit && !report_valid && session_mark;
  // The gap table takes the slot without the end status of the line, which arrives late and
  // matters only to a cut-through frame, and such a frame fills no gap.
  assign end_slot = credit && !mark_block && (state_q == ST_END);
  assign issue_end = end_slot && (!ctx_cut_q || ctx_done);
  assign end_good = !ctx_cut_q || ctx_good;

  // a bad cut-through frame still sends the words already written, so that each message it
  // holds is applied and then corrected, and it stops at the first word never written
  wire cut_stop = cut_bad_now && !word_avail;

  // frame reads
  assign rd_en = issue_word ? ({{(SFH_NUM_LINES - 1) {1'b0}}, 1'b1} << ctx_line_q) :
      {SFH_NUM_LINES{1'b0}};
  assign rd_addr = ctx_start_q + {{(SFH_FIFO_ADDR_W - SFH_FRAME_WORDS_W) {1'b0}}, idx_q};

  // markers
  reg [SFH_MARKER_W-1:0] mark;

  always @(*) begin
    mark = {SFH_MARKER_W{1'b0}};
    if (report_take) begin
      mark[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] = SFH_MK_GAP_SET;
      mark[SFH_MK_GAP_ID_LSB+:SFH_GAP_ID_W] = report_id;
      mark[SFH_MK_GAP_STATE_LSB+:SFH_GAP_STATE_W] = report_state;
      mark[SFH_MK_COUNT_LSB+:SFH_MK_SPAN_W] = report_count;
      mark[SFH_MK_SEQ_LSB+:SFH_SEQ_W] = report_first;
    end else if (issue_session) begin
      mark[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] = SFH_MK_SESSION;
      mark[SFH_MK_COUNT_LSB+:SFH_FV_W] = session_first;
      mark[SFH_MK_SEQ_LSB+:SFH_SESSION_W] = session;
    end else begin
      mark[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] = SFH_MK_FRAME_END;
      mark[SFH_MK_GOOD_BIT] = end_good;
      mark[SFH_MK_CUT_BIT] = ctx_cut_q;
      mark[SFH_MK_LINE_LSB+:SFH_LINE_W] = ctx_line_q;
      mark[SFH_MK_COUNT_LSB+:SFH_COUNT_W] = kept_q;
      mark[SFH_MK_SEQ_LSB+:SFH_SEQ_W] = end_good ? expected : ctx_rollback_q;
    end
  end

  // frame in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ctx_cut_q <= 1'b0;
      ctx_line_q <= SFH_LINE_A;
      ctx_fill_q <= {SFH_NUM_GAPS{1'b0}};
      idx_q <= {SFH_FRAME_WORDS_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (d_dispatch) begin
            state_q <= ST_XFER;
            ctx_cut_q <= d_cut;
            ctx_line_q <= sel_line;
            ctx_fill_q <= (d_snap || d_session) ? {SFH_NUM_GAPS{1'b0}} : fill_keep;
            idx_q <= {SFH_FRAME_WORDS_W{1'b0}};
          end
        end
        ST_XFER: begin
          if (cut_stop || ctx_words_q == {SFH_FRAME_WORDS_W{1'b0}}) begin
            state_q <= ST_END;
          end else if (issue_word) begin
            idx_q <= idx_q + {{(SFH_FRAME_WORDS_W - 1) {1'b0}}, 1'b1};
            if (last_word) begin
              state_q <= ST_END;
            end
          end
        end
        default: begin
          if (issue_end) begin
            state_q <= ST_IDLE;
            ctx_fill_q <= {SFH_NUM_GAPS{1'b0}};
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (d_dispatch) begin
      ctx_first_q <= sel_first;
      ctx_count_q <= sel_count;
      ctx_keep_q <= dispatch_keep;
      ctx_start_q <= sel_start;
      ctx_words_q <= sel_words;
      ctx_last_bytes_q <= sel_last_bytes;
      ctx_rollback_q <= expected;
      ctx_fill_first_q <= sel_first + {{(SFH_SEQ_W - SFH_MSG_INDEX_W) {1'b0}}, sub_lo};
      ctx_fill_end_q <= sel_first + {{(SFH_SEQ_W - SFH_MSG_INDEX_W) {1'b0}}, sub_hi};
      ctx_skip_q <= run_skip;
      ctx_again_q <= d_again;
      ctx_front_q <= fill_front;
      ctx_back_q <= fill_back;
    end
  end

  // kept messages of the frame in flight
  reg [SFH_COUNT_W-1:0] kept_sum;

  always @(*) begin
    kept_sum = {SFH_COUNT_W{1'b0}};
    for (s = 0; s < SFH_KEEP_INTERVALS; s = s + 1) begin
      kept_sum = kept_sum + ctx_keep_q[s*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W] -
          ctx_keep_q[s*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W];
    end
  end

  always @(posedge clk) begin
    kept_q <= kept_sum;
  end

  // issue stage, one cycle to meet the read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      words_out_q   <= 3'd0;
    end else begin
      issue_valid_q <= issue_any;
      words_out_q <= words_out_q + {2'd0, issue_word} -
          {2'd0, frm_valid && frm_ready && !frm_marker};
    end
  end

  always @(posedge clk) begin
    issue_marker_q <= !issue_word;
    issue_line_q <= ctx_line_q;
    issue_first_q <= issue_word && (idx_q == {SFH_FRAME_WORDS_W{1'b0}});
    issue_last_q <= issue_word && last_word;
    issue_bytes_q <= (issue_word && last_word) ? ctx_last_bytes_q :
        (issue_word ? SFH_WORD_BYTES[SFH_WORD_BYTES_W-1:0] : {SFH_WORD_BYTES_W{1'b0}});
    issue_mark_q <= mark;
  end

  wire [SFH_WORD_W-1:0] read_word = rd_data[issue_line_q*SFH_WORD_W+:SFH_WORD_W];
  wire [OUT_W-1:0] out_push_data = {
    issue_marker_q,
    issue_first_q,
    issue_last_q,
    issue_bytes_q,
    issue_marker_q ? issue_mark_q : read_word
  };
  wire [OUT_W-1:0] out_head;

  sfh_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue_valid_q),
      .push_data(out_push_data),
      .pop      (frm_valid && frm_ready),
      .head     (out_head),
      .empty    (out_empty),
      .full     (),
      .count    (out_count)
  );

  assign frm_valid = !out_empty;
  assign frm_marker = out_head[OUT_MARKER_BIT];
  assign frm_first = out_head[OUT_FIRST_BIT];
  assign frm_last = out_head[OUT_LAST_BIT];
  assign frm_bytes = out_head[OUT_BYTES_LSB+:SFH_WORD_BYTES_W];
  assign frm_data = out_head[OUT_DATA_LSB+:SFH_WORD_W];
  assign frm_line = ctx_line_q;
  assign frm_first_seq = ctx_first_q;
  assign frm_count = ctx_count_q;
  assign frm_keep = ctx_keep_q;

  assign idle = state_q == ST_IDLE;
  assign out_clear = words_out_q == 3'd0;
  assign ctx_cut = ctx_cut_q;
  assign ctx_line = ctx_line_q;
  assign ctx_fill = ctx_fill_q;
  assign ctx_front = ctx_front_q;
  assign ctx_back = ctx_back_q;
  assign ctx_first = ctx_fill_first_q;
  assign ctx_fend = ctx_fill_end_q;
  assign ctx_skip = ctx_skip_q;
  assign ctx_again = ctx_again_q;
  assign ctx_rollback = ctx_rollback_q;

endmodule
