module sfh_ing_desc #(
    parameter integer WORDS  = 512,
    parameter integer ADDR_W = 9,
    parameter integer DEPTH  = 16,
    parameter integer IDX_W  = 4
) (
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

  localparam integer FREE_W = ADDR_W + 1;
  localparam integer DESC_W = 1 + SFH_SESSION_W + SFH_SEQ_W + SFH_COUNT_W + SFH_PAYLOAD_LEN_W +
      ADDR_W + SFH_FRAME_WORDS_W;
  localparam integer ENTRY_W = DESC_W + 1 + SFH_FRAME_WORDS_W;
  localparam [FREE_W-1:0] ALL_WORDS = WORDS[FREE_W-1:0];
  localparam [IDX_W:0] FULL_COUNT = DEPTH[IDX_W:0];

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
  output wire [ADDR_W-1:0] tail;

  output wire cur_open;
  output wire [ADDR_W-1:0] cur_start;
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
  output wire [ADDR_W-1:0] hd_start;
  output wire [SFH_FRAME_WORDS_W-1:0] hd_avail;
  output wire hd_done;
  output wire hd_good;
  input wire hd_pop;

  output wire [SFH_FRAME_WORDS_W-1:0] head_words;
  output wire [FREE_W-1:0] free_words;
  output wire [IDX_W:0] desc_count;

  reg [IDX_W-1:0] wr_idx_q;
  reg [IDX_W-1:0] rd_idx_q;
  reg [IDX_W:0] count_q;
  reg [FREE_W-1:0] free_q;
  reg [ADDR_W-1:0] tail_q;
  reg cur_live_q;
  reg [IDX_W-1:0] cur_idx_q;
  reg [ADDR_W-1:0] cur_start_q;
  reg [DESC_W-1:0] cur_desc_q;
  reg [SFH_FRAME_WORDS_W-1:0] cur_avail_q;
  reg bypass_q;
  reg [ENTRY_W-1:0] bypass_entry_q;

  wire empty = (count_q == {(IDX_W + 1) {1'b0}});
  wire full = (count_q == FULL_COUNT);
  wire do_push = push && !full;
  wire do_pop = hd_pop && !empty;
  wire head_is_cur = cur_live_q && (rd_idx_q == cur_idx_q);
  wire pop_cur = do_pop && head_is_cur;
  assign cur_open = cur_live_q && !pop_cur;

  assign fits = ({{(FREE_W - SFH_FRAME_WORDS_W) {1'b0}}, push_words} <= free_q) && !full;

  // entry ram, written at the push and again with the end status of the frame
  wire [DESC_W-1:0] push_desc = {
    push_snapshot, push_session, push_first, push_count, push_bytes, tail_q, push_words
  };
  wire end_write = cur_open && end_upd;
  wire [SFH_FRAME_WORDS_W-1:0] final_avail = (cur_open && avail_upd) ? avail_words : cur_avail_q;
  wire ram_we = do_push || end_write;
  wire [IDX_W-1:0] ram_waddr = do_push ? wr_idx_q : cur_idx_q;
  wire [ENTRY_W-1:0] ram_wdata = do_push ? {push_desc, 1'b0, push_avail} :
      {cur_desc_q, end_good, final_avail};
  wire [IDX_W-1:0] ram_raddr = do_pop ? rd_idx_q + 1'b1 : rd_idx_q;
  wire [ENTRY_W-1:0] ram_rdata;

  sfh_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (ENTRY_W),
      .ADDR_W(IDX_W)
  ) u_entries (
      .clk  (clk),
      .re   (1'b1),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // the ram returns the old word when the head entry is written, so that write is forwarded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= ram_we && (ram_waddr == ram_raddr);
    end
  end

  always @(posedge clk) begin
    bypass_entry_q <= ram_wdata;
  end

  wire [ENTRY_W-1:0] head = bypass_q ? bypass_entry_q : ram_rdata;
  wire head_good;
  wire [SFH_FRAME_WORDS_W-1:0] head_avail;

  assign {hd_snapshot, hd_session, hd_first, hd_count, hd_bytes, hd_start, head_words, head_good,
          head_avail} = head;
  assign hd_valid = !empty;
  assign hd_done = !head_is_cur;
  assign hd_good = head_good;
  assign hd_avail = head_is_cur ? cur_avail_q : head_avail;

  // free space, reserved whole at the push and returned whole at the pop
  wire [FREE_W-1:0] push_take = do_push ? {{(FREE_W - SFH_FRAME_WORDS_W) {1'b0}}, push_words} :
      {FREE_W{1'b0}};
  wire [FREE_W-1:0] pop_give = do_pop ? {{(FREE_W - SFH_FRAME_WORDS_W) {1'b0}}, head_words} :
      {FREE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_idx_q <= {IDX_W{1'b0}};
      rd_idx_q <= {IDX_W{1'b0}};
      count_q <= {(IDX_W + 1) {1'b0}};
      free_q <= ALL_WORDS;
      tail_q <= {ADDR_W{1'b0}};
      cur_live_q <= 1'b0;
      cur_idx_q <= {IDX_W{1'b0}};
      cur_start_q <= {ADDR_W{1'b0}};
      cur_avail_q <= {SFH_FRAME_WORDS_W{1'b0}};
    end else begin
      free_q  <= free_q - push_take + pop_give;
      count_q <= count_q + {{IDX_W{1'b0}}, do_push} - {{IDX_W{1'b0}}, do_pop};
      if (do_push) begin
        wr_idx_q <= wr_idx_q + 1'b1;
        tail_q <= tail_q + {{(ADDR_W - SFH_FRAME_WORDS_W) {1'b0}}, push_words};
        cur_idx_q <= wr_idx_q;
        cur_start_q <= tail_q;
        cur_avail_q <= push_avail;
      end else if (cur_open && avail_upd) begin
        cur_avail_q <= avail_words;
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

  always @(posedge clk) begin
    if (do_push) begin
      cur_desc_q <= push_desc;
    end
  end

  assign tail = tail_q;
  assign free_words = free_q;
  assign cur_start = cur_start_q;
  assign desc_count = count_q;

endmodule
