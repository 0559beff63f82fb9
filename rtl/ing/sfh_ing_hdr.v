module sfh_ing_hdr #(
    parameter integer LINE = 0
) (
    clk,
    rst_n,
    win_take,
    win_beat,
    win_data,
    s1_valid,
    s1_beat,
    s1_last,
    s1_last_lane,
    s1_data,
    cfg_hdr_len,
    cfg_session_off,
    cfg_seq_off,
    cfg_count_off,
    cfg_group_ip,
    cfg_group_port,
    cfg_group_valid,
    msg_start,
    msg_start_beat,
    first_group_beat,
    start_lane,
    hdr_end_beat,
    hdr_end_lane,
    pay_end_m1,
    msg_bytes,
    msg_words,
    fail_ip_hdr,
    fail_ip_csum,
    fail_udp_len,
    fail_group,
    hdr_session,
    hdr_first,
    hdr_count
);

  `include "sfh_params.vh"

  localparam integer BYTE_W = 8;
  localparam integer BEAT_W = 8;
  localparam integer LANE_W = 3;
  localparam integer POS_W = 12;
  localparam integer HDR_LEN_W = 6;
  localparam integer HDR_OFF_W = 5;
  localparam integer START_W = 7;
  localparam integer CSUM_ACC_W = 20;
  localparam integer HALF_W = 16;

  // frame bytes 8 to 47 (beats 1 to 5) hold every checked field
  localparam integer CAP_FIRST_BEAT = 1;
  localparam integer CAP_BEATS = 5;
  localparam integer CAP_FIRST_POS = CAP_FIRST_BEAT * SFH_AXIS_KEEP_W;
  localparam integer CAP_W = CAP_BEATS * SFH_AXIS_W;

  // frame bytes 40 to 79 (beats 5 to 9) hold the sequenced header
  localparam integer WIN_FIRST_BEAT = 5;
  localparam integer WIN_BEATS = 5;
  localparam integer WIN_FIRST_POS = WIN_FIRST_BEAT * SFH_AXIS_KEEP_W;
  localparam integer WIN_W = WIN_BEATS * SFH_AXIS_W;
  localparam integer WIN_IDX_W = 6;
  localparam integer WIN_PAD_W = (1 << WIN_IDX_W) * BYTE_W;

  // ethernet, ipv4 and udp layout without a tag
  localparam integer ETH_TYPE_POS = 12;
  localparam integer VLAN_TYPE_POS = 16;
  localparam integer VLAN_BYTES = 4;
  localparam integer IP_POS = 14;
  localparam integer IP_TLEN_POS = IP_POS + 2;
  localparam integer IP_FRAG_POS = IP_POS + 6;
  localparam integer IP_PROTO_POS = IP_POS + 9;
  localparam integer IP_DST_POS = IP_POS + 16;
  localparam integer IP_HDR_BYTES = 20;
  localparam integer UDP_POS = IP_POS + IP_HDR_BYTES;
  localparam integer UDP_PORT_POS = UDP_POS + 2;
  localparam integer UDP_LEN_POS = UDP_POS + 4;
  localparam integer UDP_HDR_BYTES = 8;
  localparam integer PAYLOAD_POS = UDP_POS + UDP_HDR_BYTES;
  localparam integer IP_WORDS_LAST_BEAT = 4;
  localparam integer WORD_SHIFT = 4;
  localparam integer WORD_LAST_ROUND = SFH_WORD_BYTES - 1;

  // sized forms for comparisons
  localparam [BEAT_W-1:0] CAP_FIRST_BEAT_B = CAP_FIRST_BEAT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] WIN_FIRST_BEAT_B = WIN_FIRST_BEAT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] IP_WORDS_LAST_BEAT_B = IP_WORDS_LAST_BEAT[BEAT_W-1:0];
  localparam [POS_W-1:0] TAG_P = VLAN_BYTES[POS_W-1:0];
  localparam [POS_W-1:0] TYPE_END_P = ETH_TYPE_POS[POS_W-1:0] + 1'b1;
  localparam [POS_W-1:0] VLAN_TYPE_END_P = VLAN_TYPE_POS[POS_W-1:0] + 1'b1;
  localparam [POS_W-1:0] IP_P = IP_POS[POS_W-1:0];
  localparam [POS_W-1:0] FRAG_END_P = IP_FRAG_POS[POS_W-1:0] + 1'b1;
  localparam [POS_W-1:0] PROTO_P = IP_PROTO_POS[POS_W-1:0];
  localparam [POS_W-1:0] IP_END_P = UDP_POS[POS_W-1:0] - 1'b1;
  localparam [POS_W-1:0] PORT_END_P = UDP_PORT_POS[POS_W-1:0] + 1'b1;
  localparam [POS_W-1:0] UDP_LEN_END_P = UDP_LEN_POS[POS_W-1:0] + 1'b1;
  localparam [POS_W-1:0] UDP_P = UDP_POS[POS_W-1:0];
  localparam [POS_W-1:0] IP_LAST_P = IP_POS[POS_W-1:0] - 1'b1;
  localparam [HALF_W:0] IP_HDR_H = IP_HDR_BYTES[HALF_W:0];
  localparam [HALF_W-1:0] UDP_MAX_H = UDP_HDR_BYTES[HALF_W-1:0] + SFH_PAYLOAD_MAX_BYTES[HALF_W-1:0];
  localparam [HALF_W-1:0] UDP_HDR_H = UDP_HDR_BYTES[HALF_W-1:0];
  localparam [START_W-1:0] PAYLOAD_S = PAYLOAD_POS[START_W-1:0];
  localparam [START_W-1:0] LANE_ROUND_S = SFH_AXIS_KEEP_W[START_W-1:0] - 1'b1;
  localparam [WIN_IDX_W-1:0] WIN_BASE_W = PAYLOAD_POS[WIN_IDX_W-1:0] - WIN_FIRST_POS[WIN_IDX_W-1:0];
  localparam [SFH_PAYLOAD_LEN_W-1:0] IP_UDP_HDR_L = IP_HDR_BYTES[SFH_PAYLOAD_LEN_W-1:0] +
      UDP_HDR_BYTES[SFH_PAYLOAD_LEN_W-1:0];
  localparam [SFH_PAYLOAD_LEN_W:0] WORD_ROUND_L = WORD_LAST_ROUND[SFH_PAYLOAD_LEN_W:0];

  localparam [HALF_W-1:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [HALF_W-1:0] ETHERTYPE_VLAN = 16'h8100;
  localparam [BYTE_W-1:0] IPV4_VER_IHL = 8'h45;
  localparam [BYTE_W-1:0] IP_PROTO_UDP = 8'd17;
  localparam [HALF_W-1:0] IP_FRAG_MASK = 16'h3FFF;
  localparam [HALF_W:0] CSUM_GOOD = 17'h0FFFF;

  input wire clk;
  input wire rst_n;

  input wire win_take;
  input wire [BEAT_W-1:0] win_beat;
  input wire [SFH_AXIS_W-1:0] win_data;

  input wire s1_valid;
  input wire [BEAT_W-1:0] s1_beat;
  input wire s1_last;
  input wire [LANE_W-1:0] s1_last_lane;
  input wire [SFH_AXIS_W-1:0] s1_data;

  input wire [HDR_LEN_W-1:0] cfg_hdr_len;
  input wire [HDR_OFF_W-1:0] cfg_session_off;
  input wire [HDR_OFF_W-1:0] cfg_seq_off;
  input wire [HDR_OFF_W-1:0] cfg_count_off;
  input wire [SFH_NUM_GROUPS*32-1:0] cfg_group_ip;
  input wire [SFH_NUM_GROUPS*16-1:0] cfg_group_port;
  input wire [SFH_NUM_GROUPS-1:0] cfg_group_valid;

  output reg [START_W-1:0] msg_start;
  output reg [BEAT_W-1:0] msg_start_beat;
  output reg [BEAT_W-1:0] first_group_beat;
  output wire [LANE_W-1:0] start_lane;
  output reg [BEAT_W-1:0] hdr_end_beat;
  output reg [LANE_W-1:0] hdr_end_lane;
  output reg [POS_W-1:0] pay_end_m1;
  output reg [SFH_PAYLOAD_LEN_W-1:0] msg_bytes;
  output reg [SFH_FRAME_WORDS_W-1:0] msg_words;
  output wire fail_ip_hdr;
  output wire fail_ip_csum;
  output wire fail_udp_len;
  output wire fail_group;
  output reg [SFH_SESSION_W-1:0] hdr_session;
  output reg [SFH_SEQ_W-1:0] hdr_first;
  output reg [SFH_COUNT_W-1:0] hdr_count;

  reg [CAP_W-1:0] cap_q;
  reg [POS_W-1:0] rx_m1_q;
  reg [CSUM_ACC_W-1:0] csum_q;
  reg [WIN_W-1:0] win_q;
  reg [WIN_IDX_W-1:0] session_idx_q;
  reg [WIN_IDX_W-1:0] seq_idx_q;
  reg [WIN_IDX_W-1:0] count_idx_q;

  integer b;
  integer w;
  integer i;

  function automatic [BYTE_W-1:0] cap_byte;
    input [CAP_W-1:0] cap;
    input integer pos;
    begin
      cap_byte = cap[(pos-CAP_FIRST_POS)*BYTE_W+:BYTE_W];
    end
  endfunction

  function automatic [HALF_W-1:0] cap_half;
    input [CAP_W-1:0] cap;
    input integer pos;
    begin
      cap_half = {cap_byte(cap, pos), cap_byte(cap, pos + 1)};
    end
  endfunction

  wire [BEAT_W-1:0] win_rel = win_beat - WIN_FIRST_BEAT_B;
  wire [BEAT_W-1:0] cap_rel = s1_beat - CAP_FIRST_BEAT_B;

  // sequenced header window, straight from the line
  always @(posedge clk) begin
    if (win_take) begin
      for (b = 0; b < WIN_BEATS; b = b + 1) begin
        if (win_rel == b[BEAT_W-1:0]) begin
          win_q[b*SFH_AXIS_W+:SFH_AXIS_W] <= win_data;
        end
      end
    end
  end

  // header capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < CAP_BEATS; b = b + 1) begin
        cap_q[b*SFH_AXIS_W+:SFH_AXIS_W] <= {SFH_AXIS_W{1'b0}};
      end
      rx_m1_q <= {POS_W{1'b0}};
    end else if (s1_valid) begin
      for (b = 0; b < CAP_BEATS; b = b + 1) begin
        if (cap_rel == b[BEAT_W-1:0]) begin
          cap_q[b*SFH_AXIS_W+:SFH_AXIS_W] <= s1_data;
        end
      end
      rx_m1_q <= {
        {(POS_W - BEAT_W - LANE_W) {1'b0}}, s1_beat, s1_last ? s1_last_lane : {LANE_W{1'b1}}
      };
    end
  end

  // field decode
  wire have_type = (rx_m1_q >= TYPE_END_P);
  wire [HALF_W-1:0] eth_type = cap_half(cap_q, ETH_TYPE_POS);
  wire vlan = have_type && (eth_type == ETHERTYPE_VLAN);
  wire [HALF_W-1:0] vlan_type = cap_half(cap_q, VLAN_TYPE_POS);
  wire [BYTE_W-1:0] ver_ihl = vlan ? cap_byte(cap_q, IP_POS + VLAN_BYTES) : cap_byte(cap_q, IP_POS);
  wire [HALF_W-1:0] ip_tlen = vlan ? cap_half(
      cap_q, IP_TLEN_POS + VLAN_BYTES
  ) : cap_half(
      cap_q, IP_TLEN_POS
  );
  wire [HALF_W-1:0] ip_frag = vlan ? cap_half(
      cap_q, IP_FRAG_POS + VLAN_BYTES
  ) : cap_half(
      cap_q, IP_FRAG_POS
  );
  wire [BYTE_W-1:0] ip_proto = vlan ? cap_byte(
      cap_q, IP_PROTO_POS + VLAN_BYTES
  ) : cap_byte(
      cap_q, IP_PROTO_POS
  );
  wire [2*HALF_W-1:0] ip_dst = vlan ? {cap_half(
      cap_q, IP_DST_POS + VLAN_BYTES
  ), cap_half(
      cap_q, IP_DST_POS + VLAN_BYTES + 2
  )} : {cap_half(
      cap_q, IP_DST_POS
  ), cap_half(
      cap_q, IP_DST_POS + 2
  )};
  wire [HALF_W-1:0] udp_port = vlan ? cap_half(
      cap_q, UDP_PORT_POS + VLAN_BYTES
  ) : cap_half(
      cap_q, UDP_PORT_POS
  );
  wire [HALF_W-1:0] udp_len = vlan ? cap_half(
      cap_q, UDP_LEN_POS + VLAN_BYTES
  ) : cap_half(
      cap_q, UDP_LEN_POS
  );

  // a check fails only on bytes that have arrived
  wire [POS_W-1:0] tag_bytes = vlan ? TAG_P : {POS_W{1'b0}};
  wire [POS_W-1:0] rx_untagged = rx_m1_q - tag_bytes;
  wire have_vlan_type = vlan && (rx_m1_q >= VLAN_TYPE_END_P);
  wire have_ver = (rx_untagged >= IP_P);
  wire have_frag = (rx_untagged >= FRAG_END_P);
  wire have_proto = (rx_untagged >= PROTO_P);
  wire have_ip = (rx_untagged >= IP_END_P);
  wire have_port = (rx_untagged >= PORT_END_P);
  wire have_udp_len = (rx_untagged >= UDP_LEN_END_P);

  wire type_bad = have_type && (eth_type != ETHERTYPE_IPV4) && !vlan;
  wire vlan_type_bad = have_vlan_type && (vlan_type != ETHERTYPE_IPV4);
  wire ver_bad = have_ver && (ver_ihl != IPV4_VER_IHL);
  wire frag_bad = have_frag && ((ip_frag & IP_FRAG_MASK) != {HALF_W{1'b0}});
  wire proto_bad = have_proto && (ip_proto != IP_PROTO_UDP);
  assign fail_ip_hdr = type_bad || vlan_type_bad || ver_bad || frag_bad || proto_bad;

  // ipv4 header checksum, one's complement sum folded once
  wire [HALF_W:0] csum_fold = {1'b0, csum_q[HALF_W-1:0]} +
      {{(2 * HALF_W + 1 - CSUM_ACC_W) {1'b0}}, csum_q[CSUM_ACC_W-1:HALF_W]};
  assign fail_ip_csum = have_ip && (csum_fold != CSUM_GOOD);

  wire [HALF_W:0] udp_plus_ip = {1'b0, udp_len} + IP_HDR_H;
  wire [HALF_W-1:0] udp_min = UDP_HDR_H + {{(HALF_W - HDR_LEN_W) {1'b0}}, cfg_hdr_len};
  wire udp_len_bad = (udp_plus_ip != {1'b0, ip_tlen}) || (udp_len > UDP_MAX_H) ||
      (udp_len < udp_min);
  assign fail_udp_len = have_udp_len && udp_len_bad;

  // group filter, lines A and B only
  reg group_hit;
  always @* begin
    group_hit = 1'b0;
    for (i = 0; i < SFH_NUM_GROUPS; i = i + 1) begin
      if (cfg_group_valid[i] && (cfg_group_ip[i*32+:32] == ip_dst) &&
          (cfg_group_port[i*16+:16] == udp_port)) begin
        group_hit = 1'b1;
      end
    end
  end
  assign fail_group = (LINE != 2) && have_port && !group_hit;

  // checksum accumulation over the ipv4 words of beats 1 to 4
  wire [HALF_W-1:0] s1_type = {s1_data[4*BYTE_W+:BYTE_W], s1_data[5*BYTE_W+:BYTE_W]};
  wire s1_vlan = (s1_beat == CAP_FIRST_BEAT_B) ? (s1_type == ETHERTYPE_VLAN) : vlan;
  wire [POS_W-1:0] s1_tag = s1_vlan ? TAG_P : {POS_W{1'b0}};
  wire [POS_W-1:0] ip_first = IP_P + s1_tag;
  wire [POS_W-1:0] ip_after = UDP_P + s1_tag;
  reg [CSUM_ACC_W-1:0] csum_next;
  reg [POS_W-1:0] word_pos;
  always @* begin
    csum_next = (s1_beat == CAP_FIRST_BEAT_B) ? {CSUM_ACC_W{1'b0}} : csum_q;
    for (w = 0; w < SFH_AXIS_KEEP_W / 2; w = w + 1) begin
      word_pos = {{(POS_W - BEAT_W - LANE_W) {1'b0}}, s1_beat, w[1:0], 1'b0};
      if ((word_pos >= ip_first) && (word_pos < ip_after)) begin
        csum_next = csum_next + {{(CSUM_ACC_W - HALF_W) {1'b0}}, s1_data[2*w*BYTE_W+:BYTE_W],
                                 s1_data[(2*w+1)*BYTE_W+:BYTE_W]};
      end
    end
  end

  wire csum_beat = s1_valid && (s1_beat >= CAP_FIRST_BEAT_B) && (s1_beat <= IP_WORDS_LAST_BEAT_B);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csum_q <= {CSUM_ACC_W{1'b0}};
    end else if (csum_beat) begin
      csum_q <= csum_next;
    end
  end

  // frame layout, registered once the fields settle
  wire [START_W-1:0] start_now = PAYLOAD_S + tag_bytes[START_W-1:0] + {1'b0, cfg_hdr_len};
  wire [START_W-1:0] hdr_last_now = start_now - 1'b1;
  wire [START_W-1:0] start_round = start_now + LANE_ROUND_S;
  wire [WIN_IDX_W-1:0] win_base = WIN_BASE_W + tag_bytes[WIN_IDX_W-1:0];
  wire [SFH_PAYLOAD_LEN_W:0] bytes_round = {1'b0, msg_bytes} + WORD_ROUND_L;
  wire unused_round = ^{
    start_round[LANE_W-1:0], bytes_round[SFH_PAYLOAD_LEN_W], bytes_round[WORD_SHIFT-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_start <= {START_W{1'b0}};
      msg_start_beat <= {BEAT_W{1'b1}};
      first_group_beat <= {BEAT_W{1'b1}};
      hdr_end_beat <= {BEAT_W{1'b1}};
      hdr_end_lane <= {LANE_W{1'b0}};
      pay_end_m1 <= {POS_W{1'b0}};
      msg_bytes <= {SFH_PAYLOAD_LEN_W{1'b0}};
      msg_words <= {SFH_FRAME_WORDS_W{1'b0}};
      session_idx_q <= {WIN_IDX_W{1'b0}};
      seq_idx_q <= {WIN_IDX_W{1'b0}};
      count_idx_q <= {WIN_IDX_W{1'b0}};
    end else begin
      msg_start <= start_now;
      msg_start_beat <= {{(BEAT_W + LANE_W - START_W) {1'b0}}, start_now[START_W-1:LANE_W]};
      first_group_beat <= {{(BEAT_W + LANE_W - START_W) {1'b0}}, start_round[START_W-1:LANE_W]};
      hdr_end_beat <= {{(BEAT_W + LANE_W - START_W) {1'b0}}, hdr_last_now[START_W-1:LANE_W]};
      hdr_end_lane <= hdr_last_now[LANE_W-1:0];
      pay_end_m1 <= ip_tlen[POS_W-1:0] + tag_bytes + IP_LAST_P;
      msg_bytes <= ip_tlen[SFH_PAYLOAD_LEN_W-1:0] - IP_UDP_HDR_L -
          {{(SFH_PAYLOAD_LEN_W - HDR_LEN_W) {1'b0}}, cfg_hdr_len};
      msg_words <= bytes_round[SFH_PAYLOAD_LEN_W-1:WORD_SHIFT];
      session_idx_q <= win_base + {1'b0, cfg_session_off};
      seq_idx_q <= win_base + {1'b0, cfg_seq_off};
      count_idx_q <= win_base + {1'b0, cfg_count_off};
    end
  end

  assign start_lane = msg_start[LANE_W-1:0];

  // sequenced header fields, big-endian
  wire [WIN_PAD_W-1:0] win_pad = {{(WIN_PAD_W - WIN_W) {1'b0}}, win_q};
  reg  [WIN_IDX_W-1:0] idx;
  always @* begin
    hdr_session = {SFH_SESSION_W{1'b0}};
    hdr_first   = {SFH_SEQ_W{1'b0}};
    hdr_count   = {SFH_COUNT_W{1'b0}};
    for (i = 0; i < SFH_SESSION_W / BYTE_W; i = i + 1) begin
      idx = session_idx_q + i[WIN_IDX_W-1:0];
      hdr_session[SFH_SESSION_W-BYTE_W*(i+1)+:BYTE_W] = win_pad[idx*BYTE_W+:BYTE_W];
      idx = seq_idx_q + i[WIN_IDX_W-1:0];
      hdr_first[SFH_SEQ_W-BYTE_W*(i+1)+:BYTE_W] = win_pad[idx*BYTE_W+:BYTE_W];
    end
    for (i = 0; i < SFH_COUNT_W / BYTE_W; i = i + 1) begin
      idx = count_idx_q + i[WIN_IDX_W-1:0];
      hdr_count[SFH_COUNT_W-BYTE_W*(i+1)+:BYTE_W] = win_pad[idx*BYTE_W+:BYTE_W];
    end
  end

endmodule
