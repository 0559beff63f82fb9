module sfh_msx (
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
    cfg_type_ctrl,
    cfg_type_cond,
    cfg_type_field,
    cfg_type_off,
    cfg_ts_shift,
    out_valid,
    out_ready,
    out_data,
    line_evt
);

  `include "sfh_params.vh"

  localparam integer LANE_W = 4;
  localparam integer RAW_W = 6 * SFH_WORD_W;
  localparam integer LEN_SAT_W = 7;
  localparam integer EVT_W = SFH_NUM_LINES * SFH_LINE_CNT;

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
  input wire [SFH_NUM_TYPES*SFH_TYPE_CTRL_W-1:0] cfg_type_ctrl;
  input wire [SFH_NUM_TYPES*SFH_TYPE_COND_W-1:0] cfg_type_cond;
  input wire [SFH_NUM_TYPES*SFH_NUM_FIELDS*SFH_FIELD_DESC_W-1:0] cfg_type_field;
  input wire [SFH_TYPE_OFF_W-1:0] cfg_type_off;
  input wire [SFH_TS_SHIFT_W-1:0] cfg_ts_shift;
  output wire out_valid;
  input wire out_ready;
  output wire [SFH_ITEM_W-1:0] out_data;
  output wire [EVT_W-1:0] line_evt;

  // the whole pipeline holds while the output item waits
  wire stall = out_valid && !out_ready;

  wire tok_valid_s1;
  wire tok_marker_s1;
  wire [SFH_LINE_W-1:0] tok_line_s1;
  wire [SFH_CLASS_W-1:0] tok_class_s1;
  wire [SFH_GAP_ID_W-1:0] tok_gap_s1;
  wire tok_first_s1;
  wire tok_last_s1;
  wire [SFH_SEQ_W-1:0] tok_seq_s1;
  wire [SFH_MSG_INDEX_W-1:0] tok_index_s1;
  wire [SFH_MARKER_W-1:0] tok_mark_s1;
  wire [RAW_W-1:0] tok_raw_s1;
  wire [LANE_W-1:0] tok_offset_s1;
  wire [LEN_SAT_W-1:0] tok_length_s1;

  sfh_msx_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .frm_valid    (frm_valid),
      .frm_ready    (frm_ready),
      .frm_marker   (frm_marker),
      .frm_first    (frm_first),
      .frm_last     (frm_last),
      .frm_data     (frm_data),
      .frm_bytes    (frm_bytes),
      .frm_line     (frm_line),
      .frm_first_seq(frm_first_seq),
      .frm_count    (frm_count),
      .frm_keep     (frm_keep),
      .stall        (stall),
      .tok_valid_s1 (tok_valid_s1),
      .tok_marker_s1(tok_marker_s1),
      .tok_line_s1  (tok_line_s1),
      .tok_class_s1 (tok_class_s1),
      .tok_gap_s1   (tok_gap_s1),
      .tok_first_s1 (tok_first_s1),
      .tok_last_s1  (tok_last_s1),
      .tok_seq_s1   (tok_seq_s1),
      .tok_index_s1 (tok_index_s1),
      .tok_mark_s1  (tok_mark_s1),
      .tok_raw_s1   (tok_raw_s1),
      .tok_offset_s1(tok_offset_s1),
      .tok_length_s1(tok_length_s1)
  );

  sfh_msx_ext u_ext (
      .clk           (clk),
      .rst_n         (rst_n),
      .stall         (stall),
      .tok_valid_s1  (tok_valid_s1),
      .tok_marker_s1 (tok_marker_s1),
      .tok_line_s1   (tok_line_s1),
      .tok_class_s1  (tok_class_s1),
      .tok_gap_s1    (tok_gap_s1),
      .tok_first_s1  (tok_first_s1),
      .tok_last_s1   (tok_last_s1),
      .tok_seq_s1    (tok_seq_s1),
      .tok_index_s1  (tok_index_s1),
      .tok_mark_s1   (tok_mark_s1),
      .tok_raw_s1    (tok_raw_s1),
      .tok_offset_s1 (tok_offset_s1),
      .tok_length_s1 (tok_length_s1),
      .cfg_type_ctrl (cfg_type_ctrl),
      .cfg_type_cond (cfg_type_cond),
      .cfg_type_field(cfg_type_field),
      .cfg_type_off  (cfg_type_off),
      .cfg_ts_shift  (cfg_ts_shift),
      .out_valid     (out_valid),
      .out_data      (out_data),
      .line_evt      (line_evt)
  );

endmodule
