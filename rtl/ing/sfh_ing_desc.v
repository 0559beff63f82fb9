module sfh_ing_desc (
    clk,
    rst_n,
    push_words,
    fits,
    push,
    push_snapshot,
    push_session,
    push_first,
    push_count,
    push_bytes,
    push_avail,
    tail,
    cur_open,
    cur_start,
    avail_upd,
    avail_words,
    end_upd,
    end_good,
    hd_valid,
    hd_snapshot,
    hd_session,
    hd_first,
    hd_count,
    hd_bytes,
    hd_start,
    hd_avail,
    hd_done,
    hd_good,
    hd_pop,
    head_words,
    free_words,
    desc_count
);

  `include "sfh_params.vh"

  localparam integer FREE_W = SFH_FIFO_ADDR_W + 1;
  localparam integer DESC_W = 1 + SFH_SESSION_W + SFH_SEQ_W + SFH_COUNT_W + SFH_PAYLOAD_LEN_W +
      SFH_FIFO_ADDR_W + SFH_FRAME_WORDS_W;
  localparam [FREE_W-1:0] ALL_WORDS = SFH_FIFO_WORDS[FREE_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire [SFH_FRAME_WORDS_W-1:0] push_words;
  output wire fits;
  input wire push;
  input wire push_snapshot;
  input wire [SFH_SESSION_W-1:0] push_session;
  input wire [SFH_SEQ_W-1:0] push_first;
  input wire [SFH_COUNT_W-1:0] push_count;
  input wire [SFH_PAYLOAD_LEN_W-1:0] push_bytes;
  input wire [SFH_FRAME_WORDS_W-1:0] push_avail;
  output wire [SFH_FIFO_ADDR_W-1:0] tail;

  output wire cur_open;
  output wire [SFH_FIFO_ADDR_W-1:0] cur_start;
  input wire avail_upd;
  input wire [SFH_FRAME_WORDS_W-1:0] avail_words;
  input wire end_upd;
  input wire end_good;

  output wire hd_valid;
  output wire hd_snapshot;
  output wire [SFH_SESSION_W-1:0] hd_session;
  output wire [SFH_SEQ_W-1:0] hd_first;
  output wire [SFH_COUNT_W-1:0] hd_count;
  output wire [SFH_PAYLOAD_LEN_W-1:0] hd_bytes;
  output wire [SFH_FIFO_ADDR_W-1:0] hd_start;
  output wire [SFH_FRAME_WORDS_W-1:0] hd_avail;
  output wire hd_done;
  output wire hd_good;
  input wire hd_pop;

  output wire [SFH_FRAME_WORDS_W-1:0] head_words;
  output wire [FREE_W-1:0] free_words;
  output wire [SFH_DESC_ADDR_W:0] desc_count;

  wire [DESC_W-1:0] head;
  wire empty;
  wire full;

  reg [SFH_DESC_ADDR_W-1:0] wr_idx_q;
  reg [SFH_DESC_ADDR_W-1:0] rd_idx_q;
  reg [FREE_W-1:0] free_q;
  reg [SFH_FIFO_ADDR_W-1:0] tail_q;
  reg cur_live_q;
  reg [SFH_DESC_ADDR_W-1:0] cur_idx_q;
  reg [SFH_FIFO_ADDR_W-1:0] cur_start_q;
  reg [SFH_DESC_DEPTH-1:0] done_q;
  reg [SFH_DESC_DEPTH-1:0] good_q;
  reg [SFH_DESC_DEPTH*SFH_FRAME_WORDS_W-1:0] avail_q;

  wire do_push = push && !full;
  wire do_pop = hd_pop && !empty;
  wire pop_cur = do_pop && cur_live_q && (rd_idx_q == cur_idx_q);
  assign cur_open = cur_live_q && !pop_cur;

  assign fits = ({{(FREE_W - SFH_FRAME_WORDS_W) {1'b0}}, push_words} <= free_q) && !full;

  sfh_fifo #(
      .WIDTH (DESC_W),
      .DEPTH (SFH_DESC_DEPTH),
      .ADDR_W(SFH_DESC_ADDR_W)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(do_push),
      .push_data({
        push_snapshot, push_session, push_first, push_count, push_bytes, tail_q, push_words
      }),
      .pop(do_pop),
      .head(head),
      .empty(empty),
      .full(full),
      .count(desc_count)
  );

  assign {hd_snapshot, hd_session, hd_first, hd_count, hd_bytes, hd_start, head_words} = head;
  assign hd_valid = !empty;
  assign hd_done = done_q[rd_idx_q];
  assign hd_good = good_q[rd_idx_q];
  assign hd_avail = avail_q[rd_idx_q*SFH_FRAME_WORDS_W+:SFH_FRAME_WORDS_W];

  // free space, reserved whole at the push and returned whole at the pop
  wire [FREE_W-1:0] push_take = do_push ? {{(FREE_W - SFH_FRAME_WORDS_W) {1'b0}}, push_words} :
      {FREE_W{1'b0}};
  wire [FREE_W-1:0] pop_give = do_pop ? {{(FREE_W - SFH_FRAME_WORDS_W) {1'b0}}, head_words} :
      {FREE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_idx_q <= {SFH_DESC_ADDR_W{1'b0}};
      rd_idx_q <= {SFH_DESC_ADDR_W{1'b0}};
      free_q <= ALL_WORDS;
      tail_q <= {SFH_FIFO_ADDR_W{1'b0}};
      cur_live_q <= 1'b0;
      cur_idx_q <= {SFH_DESC_ADDR_W{1'b0}};
      cur_start_q <= {SFH_FIFO_ADDR_W{1'b0}};
    end else begin
      free_q <= free_q - push_take + pop_give;
      if (do_push) begin
        wr_idx_q <= wr_idx_q + 1'b1;
        tail_q <= tail_q + {{(SFH_FIFO_ADDR_W - SFH_FRAME_WORDS_W) {1'b0}}, push_words};
        cur_idx_q <= wr_idx_q;
        cur_start_q <= tail_q;
      end
      if (do_pop) begin
        rd_idx_q <= rd_idx_q + 1'b1;
      end
      if (do_push) begin
        cur_live_q <= 1'b1;
      end else if (pop_cur || end_upd) begin
        cur_live_q <= 1'b0;
      end
    end
  end

  // end status and written words, per entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= {SFH_DESC_DEPTH{1'b0}};
      good_q  <= {SFH_DESC_DEPTH{1'b0}};
      avail_q <= {SFH_DESC_DEPTH * SFH_FRAME_WORDS_W{1'b0}};
    end else begin
      if (do_push) begin
        done_q[wr_idx_q] <= 1'b0;
        good_q[wr_idx_q] <= 1'b0;
        avail_q[wr_idx_q*SFH_FRAME_WORDS_W+:SFH_FRAME_WORDS_W] <= push_avail;
      end
      if (cur_open && avail_upd) begin
        avail_q[cur_idx_q*SFH_FRAME_WORDS_W+:SFH_FRAME_WORDS_W] <= avail_words;
      end
      if (cur_open && end_upd) begin
        done_q[cur_idx_q] <= 1'b1;
        good_q[cur_idx_q] <= end_good;
      end
    end
  end

  assign tail = tail_q;
  assign free_words = free_q;
  assign cur_start = cur_start_q;

endmodule
