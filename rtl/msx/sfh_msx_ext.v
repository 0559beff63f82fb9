module sfh_msx_ext (
    clk,
    rst_n,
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
    tok_length_s1,
    cfg_type_ctrl,
    cfg_type_cond,
    cfg_type_field,
    cfg_type_off,
    cfg_ts_shift,
    out_valid,
    out_data,
    line_evt
);

  `include "sfh_params.vh"

  localparam integer LANE_W = 4;
  localparam integer RAW_WORDS = 6;
  localparam integer RAW_W = RAW_WORDS * SFH_WORD_W;
  localparam integer WINDOW_BYTES = SFH_MSG_WINDOW_BYTES + 8;
  localparam integer WINDOW_W = WINDOW_BYTES * 8;
  localparam integer LEN_SAT_W = 7;
  localparam integer HALF_W = SFH_SEQ_W / 2;
  localparam integer VALUE_W = 64;
  localparam integer TYPE_IDX_W = 4;
  localparam integer ENTRY_FIELDS_W = SFH_NUM_FIELDS * SFH_FIELD_DESC_W;
  localparam integer EVT_W = SFH_NUM_LINES * SFH_LINE_CNT;

  // type control word
  localparam integer TC_CODE_LSB = 0;
  localparam integer TC_ACTION_LSB = 8;
  localparam integer TC_LE_BIT = 11;
  localparam integer TC_BID_LSB = 16;
  localparam integer TC_VALID_BIT = 31;
  localparam integer DESC_EN_BIT = 9;

  input wire clk;
  input wire rst_n;
  input wire stall;
  input wire tok_valid_s1;
  input wire tok_marker_s1;
  input wire [SFH_LINE_W-1:0] tok_line_s1;
  input wire [SFH_CLASS_W-1:0] tok_class_s1;
  input wire [SFH_GAP_ID_W-1:0] tok_gap_s1;
  input wire tok_first_s1;
  input wire tok_last_s1;
  input wire [SFH_SEQ_W-1:0] tok_seq_s1;
  input wire [SFH_MSG_INDEX_W-1:0] tok_index_s1;
  input wire [SFH_MARKER_W-1:0] tok_mark_s1;
  input wire [RAW_W-1:0] tok_raw_s1;
  input wire [LANE_W-1:0] tok_offset_s1;
  input wire [LEN_SAT_W-1:0] tok_length_s1;
  input wire [SFH_NUM_TYPES*SFH_TYPE_CTRL_W-1:0] cfg_type_ctrl;
  input wire [SFH_NUM_TYPES*SFH_TYPE_COND_W-1:0] cfg_type_cond;
  input wire [SFH_NUM_TYPES*ENTRY_FIELDS_W-1:0] cfg_type_field;
  input wire [SFH_TYPE_OFF_W-1:0] cfg_type_off;
  input wire [SFH_TS_SHIFT_W-1:0] cfg_ts_shift;
  output reg out_valid;
  output reg [SFH_ITEM_W-1:0] out_data;
  output reg [EVT_W-1:0] line_evt;

  // type byte and table match
  wire [LANE_W:0] type_at = {1'b0, tok_offset_s1} + {1'b0, cfg_type_off};
  wire [7:0] type_byte = tok_raw_s1[type_at*8+:8];
  reg [SFH_NUM_TYPES-1:0] type_match;
  reg [TYPE_IDX_W-1:0] type_sel;
  integer t;

  always @(*) begin
    type_sel = {TYPE_IDX_W{1'b0}};
    for (t = 0; t < SFH_NUM_TYPES; t = t + 1) begin
      type_match[t] = cfg_type_ctrl[t*32+TC_VALID_BIT] &&
          (cfg_type_ctrl[t*32+TC_CODE_LSB+:8] == type_byte);
    end
    for (t = SFH_NUM_TYPES - 1; t >= 0; t = t - 1) begin
      if (type_match[t]) begin
        type_sel = t[TYPE_IDX_W-1:0];
      end
    end
  end

  wire [RAW_W-1:0] raw_aligned = tok_raw_s1 >> ({tok_offset_s1, 3'b000});
  wire [HALF_W:0] seq_low_sum = {1'b0, tok_seq_s1[HALF_W-1:0]} +
      {{(HALF_W + 1 - SFH_MSG_INDEX_W) {1'b0}}, tok_index_s1};

  // stage 2
  reg valid_s2;
  reg marker_s2;
  reg [SFH_LINE_W-1:0] line_s2;
  reg [SFH_CLASS_W-1:0] class_s2;
  reg [SFH_GAP_ID_W-1:0] gap_s2;
  reg first_s2;
  reg last_s2;
  reg [HALF_W-1:0] seq_high_s2;
  reg [HALF_W-1:0] seq_low_s2;
  reg seq_carry_s2;
  reg [SFH_MARKER_W-1:0] mark_s2;
  reg [WINDOW_W-1:0] window_s2;
  reg [LEN_SAT_W-1:0] length_s2;
  reg type_hit_s2;
  reg type_short_s2;
  reg [31:0] type_ctrl_s2;
  reg [7:0] type_cond_s2;
  reg [ENTRY_FIELDS_W-1:0] type_fields_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (!stall) begin
      valid_s2 <= tok_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (!stall && tok_valid_s1) begin
      marker_s2      <= tok_marker_s1;
      line_s2        <= tok_line_s1;
      class_s2       <= tok_class_s1;
      gap_s2         <= tok_gap_s1;
      first_s2       <= tok_first_s1;
      last_s2        <= tok_last_s1;
      seq_high_s2    <= tok_seq_s1[SFH_SEQ_W-1:HALF_W];
      seq_low_s2     <= seq_low_sum[HALF_W-1:0];
      seq_carry_s2   <= seq_low_sum[HALF_W];
      mark_s2        <= tok_mark_s1;
      window_s2      <= raw_aligned[WINDOW_W-1:0];
      length_s2      <= tok_length_s1;
      type_hit_s2    <= |type_match;
      type_short_s2  <= tok_length_s1 <= {3'b000, cfg_type_off};
      type_ctrl_s2   <= cfg_type_ctrl[type_sel*32+:32];
      type_cond_s2   <= cfg_type_cond[type_sel*8+:8];
      type_fields_s2 <= cfg_type_field[type_sel*ENTRY_FIELDS_W+:ENTRY_FIELDS_W];
    end
  end

  // field extraction
  wire [SFH_NUM_FIELDS*VALUE_W-1:0] field_value;
  wire [SFH_NUM_FIELDS-1:0] field_past_end;
  genvar f;
  generate
    for (f = 0; f < SFH_NUM_FIELDS; f = f + 1) begin : g_field
      sfh_msx_field u_field (
          .window       (window_s2),
          .body_length  (length_s2),
          .desc         (type_fields_s2[f*SFH_FIELD_DESC_W+:SFH_FIELD_DESC_W]),
          .little_endian(type_ctrl_s2[TC_LE_BIT]),
          .value        (field_value[f*VALUE_W+:VALUE_W]),
          .past_end     (field_past_end[f])
      );
    end
  endgenerate

  wire [VALUE_W-1:0] time_value = field_value[SFH_FIELD_TIME*VALUE_W+:VALUE_W];
  wire [VALUE_W-1:0] side_value = field_value[SFH_FIELD_SIDE*VALUE_W+:VALUE_W];
  wire [VALUE_W-1:0] cond_value = field_value[SFH_FIELD_COND*VALUE_W+:VALUE_W];
  wire [VALUE_W-1:0] tick_shifted = time_value >> cfg_ts_shift;
  wire cond_enable = type_fields_s2[SFH_FIELD_COND*SFH_FIELD_DESC_W+DESC_EN_BIT];
  wire [SFH_ACTION_W-1:0] type_action = type_ctrl_s2[TC_ACTION_LSB+:SFH_ACTION_W];
  wire [7:0] bid_code = type_ctrl_s2[TC_BID_LSB+:8];
  wire is_snap = (class_s2 == SFH_CLASS_SNAP);
  wire unknown = !type_hit_s2 || type_short_s2 || (|field_past_end);
  wire cond_fail = cond_enable && (cond_value[7:0] != type_cond_s2);

  // action
  reg [SFH_ACTION_W-1:0] action;

  always @(*) begin
    action = SFH_ACT_NOOP;
    if (unknown || cond_fail) begin
      action = SFH_ACT_NOOP;
    end else if (is_snap) begin
      if (type_action == SFH_ACT_SNAPSHOT) begin
        action = SFH_ACT_SNAPSHOT;
      end
    end else begin
      case (type_action)
        SFH_ACT_BID, SFH_ACT_ASK, SFH_ACT_TRADE: action = type_action;
        SFH_ACT_SIDE:
        action = (side_value == {{(VALUE_W - 8) {1'b0}}, bid_code}) ? SFH_ACT_BID : SFH_ACT_ASK;
        default: action = SFH_ACT_NOOP;
      endcase
    end
  end

  // item
  reg [SFH_ITEM_W-1:0] item;
  reg [SFH_ITEM_FLAGS_W-1:0] flags;

  always @(*) begin
    flags = {SFH_ITEM_FLAGS_W{1'b0}};
    flags[SFH_IFLAG_UNKNOWN_TYPE] = unknown;
    flags[SFH_IFLAG_FIRST] = first_s2;
    flags[SFH_IFLAG_LAST] = last_s2;
    item = {SFH_ITEM_W{1'b0}};
    item[SFH_ITEM_KIND_BIT] = marker_s2;
    item[SFH_ITEM_LINE_LSB+:SFH_LINE_W] = line_s2;
    if (marker_s2) begin
      item[SFH_ITEM_MARKER_LSB+:SFH_MARKER_W] = mark_s2;
    end else begin
      item[SFH_ITEM_CLASS_LSB+:SFH_CLASS_W] = class_s2;
      item[SFH_ITEM_GAP_LSB+:SFH_GAP_ID_W] = gap_s2;
      item[SFH_ITEM_ACTION_LSB+:SFH_ACTION_W] = action;
      item[SFH_ITEM_FLAGS_LSB+:SFH_ITEM_FLAGS_W] = flags;
      item[SFH_ITEM_SEQ_LSB+:SFH_SEQ_W] = {
        seq_high_s2 + {{(HALF_W - 1) {1'b0}}, seq_carry_s2}, seq_low_s2
      };
      item[SFH_ITEM_LOC_LSB+:SFH_LOC_W] = field_value[SFH_FIELD_LOC*VALUE_W+:SFH_LOC_W];
      item[SFH_ITEM_PRICE_LSB+:SFH_PRICE_W] = field_value[SFH_FIELD_PRICE*VALUE_W+:SFH_PRICE_W];
      item[SFH_ITEM_SIZE_LSB+:SFH_QTY_W] = field_value[SFH_FIELD_SIZE*VALUE_W+:SFH_QTY_W];
      item[SFH_ITEM_TICK_LSB+:SFH_ROW_TICK_W] = tick_shifted[SFH_ROW_TICK_W-1:0];
      item[SFH_ITEM_TICK_HIGH_LSB+:SFH_TICK_W-SFH_ROW_TICK_W] =
          tick_shifted[SFH_TICK_W-1:SFH_ROW_TICK_W];
      item[SFH_ITEM_ASK_PRICE_LSB+:SFH_PRICE_W] =
          field_value[SFH_FIELD_ASK_PRICE*VALUE_W+:SFH_PRICE_W];
      item[SFH_ITEM_ASK_SIZE_LSB+:SFH_QTY_W] = field_value[SFH_FIELD_ASK_SIZE*VALUE_W+:SFH_QTY_W];
    end
  end

  // counter pulses of the line
  wire take_s2 = valid_s2 && !stall;
  wire message_s2 = take_s2 && !marker_s2;
  wire held_s2 = class_s2 == SFH_CLASS_PROV;
  wire cut_end_s2 = take_s2 && marker_s2 &&
      mark_s2[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] == SFH_MK_FRAME_END && mark_s2[SFH_MK_CUT_BIT];
  wire [SFH_NUM_LINES-1:0] message_pulse;
  wire [SFH_NUM_LINES-1:0] unknown_pulse;

  sfh_cut_through_count u_message_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_valid  (message_s2),
      .count_held   (held_s2),
      .count_line   (line_s2),
      .verdict_valid(cut_end_s2),
      .verdict_good (mark_s2[SFH_MK_GOOD_BIT]),
      .verdict_line (mark_s2[SFH_MK_LINE_LSB+:SFH_LINE_W]),
      .line_pulse   (message_pulse)
  );

  sfh_cut_through_count u_unknown_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_valid  (message_s2 && unknown),
      .count_held   (held_s2),
      .count_line   (line_s2),
      .verdict_valid(cut_end_s2),
      .verdict_good (mark_s2[SFH_MK_GOOD_BIT]),
      .verdict_line (mark_s2[SFH_MK_LINE_LSB+:SFH_LINE_W]),
      .line_pulse   (unknown_pulse)
  );

  wire [EVT_W-1:0] evt;
  genvar gl;

  generate
    for (gl = 0; gl < SFH_NUM_LINES; gl = gl + 1) begin : g_line
      assign evt[gl*SFH_LINE_CNT+:SFH_LINE_CNT] =
          ({{(SFH_LINE_CNT - 1) {1'b0}}, message_pulse[gl]} << SFH_LC_MESSAGES) |
          ({{(SFH_LINE_CNT - 1) {1'b0}}, unknown_pulse[gl]} << SFH_LC_UNKNOWN_TYPE);
    end
  endgenerate

  // output stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      line_evt  <= {EVT_W{1'b0}};
    end else begin
      line_evt <= evt;
      if (!stall) begin
        out_valid <= valid_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (!stall && valid_s2) begin
      out_data <= item;
    end
  end

  wire unused_bits = &{1'b0, type_ctrl_s2[15:12], type_ctrl_s2[30:24], type_ctrl_s2[7:0],
                       type_ctrl_s2[31], cond_value[VALUE_W-1:8],
                       raw_aligned[RAW_W-1:WINDOW_W], field_value[SFH_FIELD_LOC*VALUE_W+32+:32],
                       field_value[SFH_FIELD_PRICE*VALUE_W+32+:32],
                       field_value[SFH_FIELD_SIZE*VALUE_W+32+:32],
                       field_value[SFH_FIELD_ASK_PRICE*VALUE_W+32+:32],
                       field_value[SFH_FIELD_ASK_SIZE*VALUE_W+32+:32]};

endmodule
