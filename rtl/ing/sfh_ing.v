module sfh_ing #(
    parameter integer LINE = 0
) (
    clk,
    rst_n,
    s_tdata,
    s_tkeep,
    s_tvalid,
    s_tready,
    s_tlast,
    s_tuser,
    cfg_enable,
    sweep_done,
    cfg_hdr_len,
    cfg_session_off,
    cfg_seq_off,
    cfg_count_off,
    cfg_group_ip,
    cfg_group_port,
    cfg_group_valid,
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
    rd_en,
    rd_addr,
    rd_data,
    line_evt
);

  `include "sfh_params.vh"

  localparam integer TUSER_W = 2;
  localparam integer TUSER_FCS = 0;
  localparam integer TUSER_SNAPSHOT = 1;
  localparam integer HDR_LEN_W = 6;
  localparam integer HDR_OFF_W = 5;
  localparam integer BEAT_W = 8;
  localparam integer LANE_W = 3;
  localparam integer LANES = SFH_AXIS_KEEP_W;
  localparam integer POS_W = 12;
  localparam integer START_W = 7;
  localparam [BEAT_W-1:0] BEAT_MAX = {BEAT_W{1'b1}};
  localparam [POS_W-1:0] FRAME_LAST_POS = SFH_FRAME_MAX_BYTES[POS_W-1:0] - 1'b1;
  localparam integer IS_RECOVERY = (LINE == 2) ? 1 : 0;

  // the recovery stream waits instead of dropping, so it keeps the small fifo
  localparam integer FIFO_WORDS = (IS_RECOVERY != 0) ? SFH_FIFO_WORDS : SFH_LINE_FIFO_WORDS;
  localparam integer FIFO_ADDR_W = (IS_RECOVERY != 0) ? SFH_FIFO_ADDR_W : SFH_LINE_FIFO_ADDR_W;
  localparam integer DESC_DEPTH = (IS_RECOVERY != 0) ? SFH_DESC_DEPTH : SFH_LINE_DESC_DEPTH;
  localparam integer DESC_ADDR_W = (IS_RECOVERY != 0) ? SFH_DESC_ADDR_W : SFH_LINE_DESC_ADDR_W;
  localparam integer FREE_W = FIFO_ADDR_W + 1;

  input wire clk;
  input wire rst_n;

  input wire [SFH_AXIS_W-1:0] s_tdata;
  input wire [SFH_AXIS_KEEP_W-1:0] s_tkeep;
  input wire s_tvalid;
  output wire s_tready;
  input wire s_tlast;
  input wire [TUSER_W-1:0] s_tuser;

  input wire cfg_enable;
  input wire sweep_done;
  input wire [HDR_LEN_W-1:0] cfg_hdr_len;
  input wire [HDR_OFF_W-1:0] cfg_session_off;
  input wire [HDR_OFF_W-1:0] cfg_seq_off;
  input wire [HDR_OFF_W-1:0] cfg_count_off;
  input wire [SFH_NUM_GROUPS*32-1:0] cfg_group_ip;
  input wire [SFH_NUM_GROUPS*16-1:0] cfg_group_port;
  input wire [SFH_NUM_GROUPS-1:0] cfg_group_valid;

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

  input wire rd_en;
  input wire [SFH_FIFO_ADDR_W-1:0] rd_addr;
  output wire [SFH_WORD_W-1:0] rd_data;

  output reg [SFH_LINE_CNT-1:0] line_evt;

  // frame layout from the header unit
  wire [START_W-1:0] msg_start;
  wire [BEAT_W-1:0] msg_start_beat;
  wire [BEAT_W-1:0] first_group_beat;
  wire [LANE_W-1:0] start_lane;
  wire [BEAT_W-1:0] hdr_end_beat;
  wire [LANE_W-1:0] hdr_end_lane;
  wire [POS_W-1:0] pay_end_m1;
  wire [SFH_PAYLOAD_LEN_W-1:0] msg_bytes;
  wire [SFH_FRAME_WORDS_W-1:0] msg_words;
  wire fail_ip_hdr;
  wire fail_ip_csum;
  wire fail_udp_len;
  wire fail_group;
  wire [SFH_SESSION_W-1:0] hdr_session;
  wire [SFH_SEQ_W-1:0] hdr_first;
  wire [SFH_COUNT_W-1:0] hdr_count;
  wire hdr_fail = fail_ip_hdr || fail_ip_csum || fail_udp_len || fail_group;

  wire fits;
  wire push_now;
  wire [FIFO_ADDR_W-1:0] tail;
  wire cur_open;
  wire [FIFO_ADDR_W-1:0] cur_start;
  wire [FIFO_ADDR_W-1:0] head_start;
  wire [SFH_FRAME_WORDS_W-1:0] head_words;
  wire [FREE_W-1:0] free_words;
  wire [DESC_ADDR_W:0] desc_count;
  // observed by the bound checker only
  wire unused_chk = ^{head_words, free_words, desc_count};
  wire overrun;
  wire [SFH_MSG_INDEX_W-1:0] msg_count;
  wire emit;
  wire [SFH_FRAME_WORDS_W-1:0] words_done;
  reg end_valid_q;
  reg end_fcs_q;
  reg end_trunc_q;
  wire end_good;

  // frame boundaries, tracked from reset whether or not frames are accepted
  reg in_frame_q;
  reg live_q;
  reg [BEAT_W-1:0] beat_q;

  wire first = !in_frame_q;
  wire [BEAT_W-1:0] beat = first ? {BEAT_W{1'b0}} : beat_q;
  wire take = s_tvalid && s_tready;
  wire live = first ? (cfg_enable && sweep_done) : live_q;
  wire live_take = take && live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      live_q <= 1'b0;
      beat_q <= {BEAT_W{1'b0}};
    end else if (take) begin
      in_frame_q <= !s_tlast;
      live_q <= live;
      beat_q <= (beat == BEAT_MAX) ? BEAT_MAX : beat + 1'b1;
    end
  end

  // recovery waits at the header's last beat until the frame fits
  generate
    if (IS_RECOVERY != 0) begin : g_ready
      wire stall = !first && live_q && (beat_q == hdr_end_beat) && !fits && !hdr_fail;
      assign s_tready = sweep_done && !stall;
    end else begin : g_no_ready
      assign s_tready = 1'b1;
    end
  endgenerate

  reg [LANE_W-1:0] keep_last;
  integer k;
  always @* begin
    keep_last = {LANE_W{1'b0}};
    for (k = 1; k < LANES; k = k + 1) begin
      if (s_tkeep[k]) begin
        keep_last = k[LANE_W-1:0];
      end
    end
  end

  // message groups completed by this beat
  wire [BEAT_W:0] beat_wide = {1'b0, beat};
  wire [BEAT_W:0] end_beat = {{(BEAT_W + LANE_W + 1 - POS_W) {1'b0}}, pay_end_m1[POS_W-1:LANE_W]};
  wire [LANE_W-1:0] end_lane = pay_end_m1[LANE_W-1:0];
  wire at_end_beat = (beat_wide == end_beat);
  wire regular_now = (beat >= first_group_beat) && (beat_wide <= end_beat);
  wire trailing_now = at_end_beat && (beat >= msg_start_beat) && (start_lane != {LANE_W{1'b0}}) &&
      (end_lane >= start_lane);

  // stage 1
  reg s1_valid_q;
  reg s1_first_q;
  reg s1_last_q;
  reg s1_fcs_q;
  reg s1_snapshot_q;
  reg [BEAT_W-1:0] s1_beat_q;
  reg [LANE_W-1:0] s1_last_lane_q;
  reg s1_regular_q;
  reg s1_trailing_q;
  reg s1_end_beat_q;
  reg s1_hdr_end_q;
  reg [SFH_AXIS_W-1:0] s1_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_fcs_q <= 1'b0;
      s1_snapshot_q <= 1'b0;
      s1_beat_q <= {BEAT_W{1'b0}};
      s1_last_lane_q <= {LANE_W{1'b0}};
      s1_regular_q <= 1'b0;
      s1_trailing_q <= 1'b0;
      s1_end_beat_q <= 1'b0;
      s1_hdr_end_q <= 1'b0;
    end else begin
      s1_valid_q <= live_take;
      s1_first_q <= first;
      s1_last_q <= s_tlast;
      s1_fcs_q <= s_tuser[TUSER_FCS];
      s1_snapshot_q <= (IS_RECOVERY != 0) && s_tuser[TUSER_SNAPSHOT];
      s1_beat_q <= beat;
      s1_last_lane_q <= s_tlast ? keep_last : {LANE_W{1'b1}};
      s1_regular_q <= regular_now;
      s1_trailing_q <= trailing_now;
      s1_end_beat_q <= at_end_beat;
      s1_hdr_end_q <= (beat == hdr_end_beat);
    end
  end

  always @(posedge clk) begin
    if (live_take) begin
      s1_data_q <= s_tdata;
    end
  end

  sfh_ing_hdr #(
      .LINE(LINE)
  ) u_hdr (
      .clk             (clk),
      .rst_n           (rst_n),
      .win_take        (live_take),
      .win_beat        (beat),
      .win_data        (s_tdata),
      .s1_valid        (s1_valid_q),
      .s1_beat         (s1_beat_q),
      .s1_last         (s1_last_q),
      .s1_last_lane    (s1_last_lane_q),
      .s1_data         (s1_data_q),
      .cfg_hdr_len     (cfg_hdr_len),
      .cfg_session_off (cfg_session_off),
      .cfg_seq_off     (cfg_seq_off),
      .cfg_count_off   (cfg_count_off),
      .cfg_group_ip    (cfg_group_ip),
      .cfg_group_port  (cfg_group_port),
      .cfg_group_valid (cfg_group_valid),
      .msg_start       (msg_start),
      .msg_start_beat  (msg_start_beat),
      .first_group_beat(first_group_beat),
      .start_lane      (start_lane),
      .hdr_end_beat    (hdr_end_beat),
      .hdr_end_lane    (hdr_end_lane),
      .pay_end_m1      (pay_end_m1),
      .msg_bytes       (msg_bytes),
      .msg_words       (msg_words),
      .fail_ip_hdr     (fail_ip_hdr),
      .fail_ip_csum    (fail_ip_csum),
      .fail_udp_len    (fail_udp_len),
      .fail_group      (fail_group),
      .hdr_session     (hdr_session),
      .hdr_first       (hdr_first),
      .hdr_count       (hdr_count)
  );

  sfh_ing_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .s0_beat   (beat),
      .pay_end_m1(pay_end_m1),
      .msg_start (msg_start),
      .s1_valid  (s1_valid_q),
      .s1_first  (s1_first_q),
      .s1_beat   (s1_beat_q),
      .s1_data   (s1_data_q),
      .overrun   (overrun),
      .msg_count (msg_count)
  );

  // header complete, descriptor push or overflow
  reg hdr_done_q;
  reg overflow_q;
  reg snapshot_q;
  reg [SFH_COUNT_W-1:0] count_q;

  wire hdr_here = s1_valid_q && s1_hdr_end_q && !s1_first_q &&
      (!s1_last_q || (s1_last_lane_q >= hdr_end_lane));
  wire hdr_complete = hdr_done_q || hdr_here;
  assign push_now = hdr_here && !hdr_fail && fits;
  wire overflow_now = hdr_here && !hdr_fail && !fits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_done_q <= 1'b0;
      overflow_q <= 1'b0;
      snapshot_q <= 1'b0;
      count_q <= {SFH_COUNT_W{1'b0}};
    end else if (s1_valid_q) begin
      if (s1_first_q) begin
        hdr_done_q <= 1'b0;
        overflow_q <= 1'b0;
        snapshot_q <= s1_snapshot_q;
      end else begin
        hdr_done_q <= hdr_complete;
        if (push_now) begin
          count_q <= hdr_count;
        end
        if (overflow_now) begin
          overflow_q <= 1'b1;
        end
      end
    end
  end

  sfh_ing_desc #(
      .WORDS (FIFO_WORDS),
      .ADDR_W(FIFO_ADDR_W),
      .DEPTH (DESC_DEPTH),
      .IDX_W (DESC_ADDR_W)
  ) u_desc (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_words   (msg_words),
      .fits         (fits),
      .push         (push_now),
      .push_snapshot(snapshot_q),
      .push_session (hdr_session),
      .push_first   (hdr_first),
      .push_count   (hdr_count),
      .push_bytes   (msg_bytes),
      .push_avail   (emit ? words_done : {SFH_FRAME_WORDS_W{1'b0}}),
      .tail         (tail),
      .cur_open     (cur_open),
      .cur_start    (cur_start),
      .avail_upd    (emit),
      .avail_words  (words_done),
      .end_upd      (end_valid_q),
      .end_good     (end_good),
      .hd_valid     (hd_valid),
      .hd_snapshot  (hd_snapshot),
      .hd_session   (hd_session),
      .hd_first     (hd_first),
      .hd_count     (hd_count),
      .hd_bytes     (hd_bytes),
      .hd_start     (head_start),
      .hd_avail     (hd_avail),
      .hd_done      (hd_done),
      .hd_good      (hd_good),
      .hd_pop       (hd_pop),
      .head_words   (head_words),
      .free_words   (free_words),
      .desc_count   (desc_count)
  );

  // message area into the frame fifo, dropped once the frame is popped
  wire wr_ok = push_now || cur_open;
  wire [FIFO_ADDR_W-1:0] wr_base = push_now ? tail : cur_start;

  // the arbiter reads only the head frame, with an address of SFH_FIFO_ADDR_W bits that wraps;
  // a frame is shorter than that wrap, so the upper bits follow from the head frame's start
  wire [FIFO_ADDR_W-1:0] rd_addr_full;
  assign hd_start = head_start[SFH_FIFO_ADDR_W-1:0];

  generate
    if (FIFO_ADDR_W > SFH_FIFO_ADDR_W) begin : g_addr_restore
      localparam integer UPPER_W = FIFO_ADDR_W - SFH_FIFO_ADDR_W;
      localparam [UPPER_W-1:0] UPPER_ONE = 1;
      wire wrapped = rd_addr < head_start[SFH_FIFO_ADDR_W-1:0];
      wire [UPPER_W-1:0] upper = head_start[FIFO_ADDR_W-1:SFH_FIFO_ADDR_W] +
          (wrapped ? UPPER_ONE : {UPPER_W{1'b0}});
      assign rd_addr_full = {upper, rd_addr};
    end else begin : g_addr_same
      assign rd_addr_full = rd_addr;
    end
  endgenerate

  sfh_ing_store #(
      .WORDS (FIFO_WORDS),
      .ADDR_W(FIFO_ADDR_W)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .s1_valid   (s1_valid_q),
      .s1_first   (s1_first_q),
      .s1_data    (s1_data_q),
      .s1_regular (s1_regular_q),
      .s1_trailing(s1_trailing_q),
      .s1_end_beat(s1_end_beat_q),
      .start_lane (start_lane),
      .wr_ok      (wr_ok),
      .wr_base    (wr_base),
      .emit       (emit),
      .words_done (words_done),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr_full),
      .rd_data    (rd_data)
  );

  // end of frame checks
  wire [POS_W-1:0] len_m1 = {{(POS_W - BEAT_W - LANE_W) {1'b0}}, s1_beat_q, s1_last_lane_q};
  wire trunc_now = !hdr_complete || (len_m1 < pay_end_m1) || (len_m1 > FRAME_LAST_POS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
      end_fcs_q   <= 1'b0;
      end_trunc_q <= 1'b0;
    end else begin
      end_valid_q <= s1_valid_q && s1_last_q;
      end_fcs_q   <= s1_fcs_q;
      end_trunc_q <= trunc_now;
    end
  end

  // stage 2, one counter per frame in the order of the drop rules
  wire count_bad = (msg_count != count_q);
  assign end_good = !end_fcs_q && !end_trunc_q && !overrun && !count_bad;
  reg [SFH_LINE_CNT-1:0] evt_next;

  always @* begin
    evt_next = {SFH_LINE_CNT{1'b0}};
    if (end_valid_q) begin
      evt_next[SFH_LC_FRAMES] = 1'b1;
      if (fail_ip_hdr) begin
        evt_next[SFH_LC_IP_HDR] = 1'b1;
      end else if (fail_ip_csum) begin
        evt_next[SFH_LC_IP_CSUM] = 1'b1;
      end else if (fail_udp_len) begin
        evt_next[SFH_LC_UDP_LEN] = 1'b1;
      end else if (fail_group) begin
        evt_next[SFH_LC_GROUP_MISS] = 1'b1;
      end else if (end_fcs_q) begin
        evt_next[SFH_LC_BAD_FCS] = 1'b1;
      end else if (overflow_q) begin
        evt_next[SFH_LC_FIFO_OVF] = 1'b1;
      end else if (end_trunc_q) begin
        evt_next[SFH_LC_TRUNC] = 1'b1;
      end else if (overrun) begin
        evt_next[SFH_LC_OVERRUN] = 1'b1;
      end else if (count_bad) begin
        evt_next[SFH_LC_COUNT] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_evt <= {SFH_LINE_CNT{1'b0}};
    end else begin
      line_evt <= evt_next;
    end
  end

endmodule
