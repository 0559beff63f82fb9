module sfh_msx_field (
    window,
    body_length,
    desc,
    little_endian,
    value,
    past_end
);

  `include "sfh_params.vh"

  localparam integer WINDOW_BYTES = SFH_MSG_WINDOW_BYTES + 8;
  localparam integer WINDOW_W = WINDOW_BYTES * 8;
  localparam integer LEN_SAT_W = 7;
  localparam integer FIELD_BYTES = 8;
  localparam integer VALUE_W = FIELD_BYTES * 8;
  localparam integer DESC_LEN_LSB = 0;
  localparam integer DESC_LEN_W = 3;
  localparam integer DESC_OFF_LSB = 3;
  localparam integer DESC_OFF_W = 6;
  localparam integer DESC_EN_BIT = 9;

  input wire [WINDOW_W-1:0] window;
  input wire [LEN_SAT_W-1:0] body_length;
  input wire [SFH_FIELD_DESC_W-1:0] desc;
  input wire little_endian;
  output wire [VALUE_W-1:0] value;
  output wire past_end;

  wire enable = desc[DESC_EN_BIT];
  wire [DESC_OFF_W-1:0] offset = desc[DESC_OFF_LSB+:DESC_OFF_W];
  wire [DESC_LEN_W-1:0] size_m1 = desc[DESC_LEN_LSB+:DESC_LEN_W];

  // the field ends past the body when offset + size exceeds the length
  wire [LEN_SAT_W:0] field_end = {2'b00, offset} + {{(LEN_SAT_W - DESC_LEN_W) {1'b0}}, size_m1} + 1'b1;
  assign past_end = enable && (field_end > {1'b0, body_length});

  // eight bytes from the offset, lowest address in byte 0
  reg [VALUE_W-1:0] gather;
  reg [VALUE_W-1:0] gather_rev;
  integer b;

  always @(*) begin
    for (b = 0; b < FIELD_BYTES; b = b + 1) begin
      gather[b*8+:8] = window[({1'b0, offset}+b[DESC_OFF_W:0])*8+:8];
      gather_rev[(FIELD_BYTES-1-b)*8+:8] = gather[b*8+:8];
    end
  end

  // byte order and length
  wire [VALUE_W-1:0] mask = {VALUE_W{1'b1}} >> ({3'b000, ~size_m1} << 3);
  wire [VALUE_W-1:0] le_value = gather & mask;
  wire [VALUE_W-1:0] be_value = gather_rev >> ({3'b000, ~size_m1} << 3);
  assign value = !enable ? {VALUE_W{1'b0}} : little_endian ? le_value : be_value;

endmodule
