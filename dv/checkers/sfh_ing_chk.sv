module sfh_ing_chk #(
    parameter int LINE = 0,
    parameter int WORDS = 512,
    parameter int ADDR_W = 9,
    parameter int DEPTH = 16,
    parameter int IDX_W = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_tvalid,
    input logic        s_tready,
    input logic        s_tlast,
    input logic [63:0] s_tdata,
    input logic [ 7:0] s_tkeep,
    input logic        s1_valid,
    input logic        hd_valid,
    input logic        hd_pop,
    input logic [ 8:0] hd_start,
    input logic [10:0] hd_bytes,
    input logic [ 6:0] hd_avail,
    input logic        hd_done,
    input logic        hd_good,
    input logic [ 6:0] head_words,
    input logic        rd_en,
    input logic [ 8:0] rd_addr,
    input logic        push,
    input logic [IDX_W:0] desc_count,
    input logic [ADDR_W:0] free_words,
    input logic [ 6:0] push_words,
    input logic        overflow,
    input logic        cur_open,
    input logic        emit,
    input logic [ 6:0] words_done,
    input logic [ADDR_W-1:0] wr_base,
    input logic        lo_we,
    input logic [ADDR_W-1:0] lo_addr,
    input logic        hi_we,
    input logic [ADDR_W-1:0] head_start,
    input logic [ADDR_W-1:0] rd_addr_full,
    input logic        end_write,
    input logic        ram_we,
    input logic        head_is_cur,
    input logic [ADDR_W-1:0] hi_addr,
    input logic [15:0] line_evt
);

  `include "sfh_params.vh"

  localparam logic [SFH_LINE_CNT-1:0] OWNED = (1 << SFH_LC_FRAMES) | (1 << SFH_LC_BAD_FCS) |
      (1 << SFH_LC_IP_HDR) | (1 << SFH_LC_IP_CSUM) | (1 << SFH_LC_UDP_LEN) |
      (1 << SFH_LC_GROUP_MISS) | (1 << SFH_LC_TRUNC) | (1 << SFH_LC_OVERRUN) |
      (1 << SFH_LC_COUNT) | (1 << SFH_LC_FIFO_OVF);
  localparam logic [SFH_LINE_CNT-1:0] FAILURES = OWNED & ~(1 << SFH_LC_FRAMES);
  localparam int WORD_SHIFT = 4;

  logic [SFH_FIFO_ADDR_W-1:0] rd_offset;
  logic [ADDR_W-1:0] lo_offset;
  logic [ADDR_W-1:0] hi_offset;
  logic [ADDR_W-1:0] rd_full_offset;
  logic [SFH_PAYLOAD_LEN_W:0] bytes_round;
  logic head_open;

  assign rd_offset   = rd_addr - hd_start;
  assign lo_offset   = lo_addr - wr_base;
  assign hi_offset   = hi_addr - wr_base;
  assign rd_full_offset = rd_addr_full - head_start;
  assign bytes_round = {1'b0, hd_bytes} + (SFH_WORD_BYTES - 1);

  // descriptor fifo
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> desc_count < DEPTH);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= DEPTH);

  // one write port serves the push and the end status, which never meet
  a_push_end_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && end_write));
  a_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we == (push || end_write));
  a_end_not_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) end_write |-> cur_open);
  a_cur_in_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) head_is_cur |-> hd_valid);
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hd_pop |-> hd_valid);
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid == (desc_count != 0));

  // frame fifo words
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_words <= WORDS);
  a_free_count_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !hd_valid |-> free_words == WORDS);
  a_push_fits :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_words <= free_words);
  a_head_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_valid |-> head_words == bytes_round[SFH_PAYLOAD_LEN_W:WORD_SHIFT]);
  a_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> hd_valid && (rd_offset < head_words));
  a_read_full_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> rd_full_offset < head_words);
  a_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid |-> hd_avail <= head_words);
  a_good_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_valid && hd_done && hd_good |-> hd_avail == head_words);
  a_write_lo_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      lo_we |-> (push || cur_open) && (lo_offset < push_words));
  a_write_hi_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      hi_we |-> (push || cur_open) && (hi_offset < push_words));

  // a completed word is counted one cycle after its write
  a_avail_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit && cur_open && hd_valid && !hd_pop && (head_start == wr_base) && (head_words != 0) |=>
      hd_avail == $past(
      words_done
  ));

  // counters
  a_evt_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (line_evt & ~OWNED) == '0);
  a_evt_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(line_evt & FAILURES));
  a_evt_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(line_evt & FAILURES) |-> line_evt[SFH_LC_FRAMES]);

  // ready and backpressure
  if (LINE == 2) begin : g_recovery
    a_no_take_stalled :
    assert property (@(posedge clk) disable iff (!rst_n) !s_tready |=> !s1_valid);
    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) !overflow);
    a_evt_no_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        !line_evt[SFH_LC_GROUP_MISS] && !line_evt[SFH_LC_FIFO_OVF]);
    m_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_tvalid && !s_tready |=> s_tvalid && $stable(
        s_tdata
    ) && $stable(
        s_tkeep
    ) && $stable(
        s_tlast
    ));
  end else begin : g_line
    a_ready_high :
    assert property (@(posedge clk) disable iff (!rst_n) s_tready);
  end

endmodule
