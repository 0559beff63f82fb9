module sfh_sym (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    loc_wr_valid,
    loc_wr_key,
    loc_wr_data,
    loc_wr_index,
    loc_wr_done,
    sweep_active,
    sweep_addr,
    line_evt
);

  `include "sfh_params.vh"

  localparam integer EVT_W = SFH_NUM_LINES * SFH_LINE_CNT;
  localparam integer WAY_W = 2;

  // set row, one entry per way
  localparam integer ENT_SYM_LSB = 0;
  localparam integer ENT_KEY_LSB = SFH_SYM_W;
  localparam integer ENT_VALID_BIT = SFH_SYM_W + SFH_LOC_W;

  // host write registers
  localparam integer IDX_WAY_LSB = 0;
  localparam integer IDX_SET_LSB = 2;
  localparam integer IDX_BANK_BIT = 11;
  localparam integer IDX_STASH_LSB = 16;
  localparam integer IDX_STASH_BIT = 23;
  localparam integer DATA_SYM_LSB = 0;
  localparam integer DATA_VALID_BIT = 31;

  // output fifo, sized for the items in flight
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_ADDR_W = 2;
  localparam [OUT_ADDR_W:0] OUT_LIMIT = OUT_DEPTH[OUT_ADDR_W:0];

  // host write states
  localparam integer HST_W = 3;
  localparam [HST_W-1:0] HST_IDLE = 3'd0;
  localparam [HST_W-1:0] HST_READ = 3'd1;
  localparam [HST_W-1:0] HST_MERGE = 3'd2;
  localparam [HST_W-1:0] HST_WRITE = 3'd3;
  localparam [HST_W-1:0] HST_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [SFH_ITEM_W-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [SFH_ITEM_W-1:0] out_data;
  input wire loc_wr_valid;
  input wire [31:0] loc_wr_key;
  input wire [31:0] loc_wr_data;
  input wire [31:0] loc_wr_index;
  output wire loc_wr_done;
  input wire sweep_active;
  input wire [SFH_SYM_W-1:0] sweep_addr;
  output reg [EVT_W-1:0] line_evt;

  // lookup request
  wire in_accept = in_valid && in_ready;
  wire in_marker = in_data[SFH_ITEM_KIND_BIT];
  wire [SFH_ACTION_W-1:0] in_action = in_data[SFH_ITEM_ACTION_LSB+:SFH_ACTION_W];
  wire [SFH_LOC_W-1:0] in_key = in_data[SFH_ITEM_LOC_LSB+:SFH_LOC_W];
  wire lookup = in_accept && !in_marker && (in_action != SFH_ACT_NOOP);
  wire [SFH_LOC_SET_W-1:0] set0;
  wire [SFH_LOC_SET_W-1:0] set1;

  sfh_sym_hash u_hash (
      .key (in_key),
      .set0(set0),
      .set1(set1)
  );

  // host write fields
  wire [WAY_W-1:0] host_way = loc_wr_index[IDX_WAY_LSB+:WAY_W];
  wire [SFH_LOC_SET_W-1:0] host_set = loc_wr_index[IDX_SET_LSB+:SFH_LOC_SET_W];
  wire host_bank = loc_wr_index[IDX_BANK_BIT];
  wire [SFH_LOC_STASH_W-1:0] host_entry = loc_wr_index[IDX_STASH_LSB+:SFH_LOC_STASH_W];
  wire host_stash = loc_wr_index[IDX_STASH_BIT];
  wire [SFH_LOC_ENTRY_W-1:0] host_new_entry = {
    loc_wr_data[DATA_VALID_BIT], loc_wr_key, loc_wr_data[DATA_SYM_LSB+:SFH_SYM_W]
  };

  reg [HST_W-1:0] host_state_q;
  reg [SFH_LOC_ROW_W-1:0] host_row_q;

  // a host access takes a bank only in a cycle without a lookup
  wire host_free = !lookup && !sweep_active;
  wire host_read = (host_state_q == HST_READ) && host_free;
  wire host_write = (host_state_q == HST_WRITE) && host_free;
  wire stash_write = (host_state_q == HST_IDLE) && loc_wr_valid && !sweep_active && host_stash;
  assign loc_wr_done = (host_state_q == HST_DONE);

  // banks
  wire [SFH_LOC_ROW_W-1:0] row0;
  wire [SFH_LOC_ROW_W-1:0] row1;
  wire host_use0 = (host_read || host_write) && !host_bank;
  wire host_use1 = (host_read || host_write) && host_bank;

  sfh_ram_sp #(
      .DEPTH (SFH_LOC_SETS),
      .WIDTH (SFH_LOC_ROW_W),
      .ADDR_W(SFH_LOC_SET_W)
  ) u_bank0 (
      .clk  (clk),
      .en   (sweep_active || lookup || host_use0),
      .we   (sweep_active || (host_write && !host_bank)),
      .addr (sweep_active ? sweep_addr[SFH_LOC_SET_W-1:0] : lookup ? set0 : host_set),
      .wdata(sweep_active ? {SFH_LOC_ROW_W{1'b0}} : host_row_q),
      .rdata(row0)
  );

  sfh_ram_sp #(
      .DEPTH (SFH_LOC_SETS),
      .WIDTH (SFH_LOC_ROW_W),
      .ADDR_W(SFH_LOC_SET_W)
  ) u_bank1 (
      .clk  (clk),
      .en   (sweep_active || lookup || host_use1),
      .we   (sweep_active || (host_write && host_bank)),
      .addr (sweep_active ? sweep_addr[SFH_LOC_SET_W-1:0] : lookup ? set1 : host_set),
      .wdata(sweep_active ? {SFH_LOC_ROW_W{1'b0}} : host_row_q),
      .rdata(row1)
  );

  // stash
  wire stash_hit;
  wire [SFH_LOC_STASH-1:0] stash_hit_vec;
  wire [SFH_SYM_W-1:0] stash_sym;

  sfh_sym_stash u_stash (
      .clk     (clk),
      .rst_n   (rst_n),
      .key     (in_key),
      .hit     (stash_hit),
      .hit_vec (stash_hit_vec),
      .hit_sym (stash_sym),
      .wr_en   (stash_write),
      .wr_entry(host_entry),
      .wr_valid(loc_wr_data[DATA_VALID_BIT]),
      .wr_key  (loc_wr_key),
      .wr_sym  (loc_wr_data[DATA_SYM_LSB+:SFH_SYM_W])
  );

  // host read-modify-write of one set row
  reg [SFH_LOC_ROW_W-1:0] merged_row;
  integer w;

  always @(*) begin
    merged_row = host_bank ? row1 : row0;
    for (w = 0; w < SFH_LOC_WAYS; w = w + 1) begin
      if (host_way == w[WAY_W-1:0]) begin
        merged_row[w*SFH_LOC_ENTRY_W+:SFH_LOC_ENTRY_W] = host_new_entry;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state_q <= HST_IDLE;
    end else begin
      case (host_state_q)
        HST_IDLE: begin
          if (loc_wr_valid && !sweep_active) begin
            host_state_q <= host_stash ? HST_DONE : HST_READ;
          end
        end
        HST_READ: begin
          if (host_read) begin
            host_state_q <= HST_MERGE;
          end
        end
        HST_MERGE: host_state_q <= HST_WRITE;
        HST_WRITE: begin
          if (host_write) begin
            host_state_q <= HST_DONE;
          end
        end
        default:   host_state_q <= HST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (host_state_q == HST_MERGE) begin
      host_row_q <= merged_row;
    end
  end

  // stage 1
  reg valid_s1;
  reg lookup_s1;
  reg [SFH_ITEM_W-1:0] item_s1;
  reg stash_hit_s1;
  reg [SFH_SYM_W-1:0] stash_sym_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_accept;
    end
  end

  always @(posedge clk) begin
    if (in_accept) begin
      lookup_s1    <= lookup;
      item_s1      <= in_data;
      stash_hit_s1 <= stash_hit;
      stash_sym_s1 <= stash_sym;
    end
  end

  // way compare
  wire [SFH_LOC_W-1:0] key_s1 = item_s1[SFH_ITEM_LOC_LSB+:SFH_LOC_W];
  reg [SFH_LOC_WAYS-1:0] way_hit0;
  reg [SFH_LOC_WAYS-1:0] way_hit1;
  reg [SFH_SYM_W-1:0] found_sym;
  reg found;

  always @(*) begin
    found = stash_hit_s1;
    found_sym = stash_sym_s1;
    for (w = SFH_LOC_WAYS - 1; w >= 0; w = w - 1) begin
      way_hit1[w] = row1[w*SFH_LOC_ENTRY_W+ENT_VALID_BIT] &&
          (row1[w*SFH_LOC_ENTRY_W+ENT_KEY_LSB+:SFH_LOC_W] == key_s1);
      if (way_hit1[w]) begin
        found = 1'b1;
        found_sym = row1[w*SFH_LOC_ENTRY_W+ENT_SYM_LSB+:SFH_SYM_W];
      end
    end
    for (w = SFH_LOC_WAYS - 1; w >= 0; w = w - 1) begin
      way_hit0[w] = row0[w*SFH_LOC_ENTRY_W+ENT_VALID_BIT] &&
          (row0[w*SFH_LOC_ENTRY_W+ENT_KEY_LSB+:SFH_LOC_W] == key_s1);
      if (way_hit0[w]) begin
        found = 1'b1;
        found_sym = row0[w*SFH_LOC_ENTRY_W+ENT_SYM_LSB+:SFH_SYM_W];
      end
    end
  end

  // result item
  wire miss = lookup_s1 && !found;
  reg [SFH_ITEM_W-1:0] item_out;

  always @(*) begin
    item_out = item_s1;
    if (lookup_s1) begin
      if (found) begin
        item_out[SFH_ITEM_SYM_LSB+:SFH_SYM_W] = found_sym;
      end else begin
        item_out[SFH_ITEM_ACTION_LSB+:SFH_ACTION_W] = SFH_ACT_NOOP;
        item_out[SFH_ITEM_FLAGS_LSB+SFH_IFLAG_UNKNOWN_LOC] = 1'b1;
      end
    end
  end

  // output fifo
  wire out_empty;
  wire out_full;
  wire [OUT_ADDR_W:0] out_count;

  sfh_fifo #(
      .WIDTH (SFH_ITEM_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (valid_s1),
      .push_data(item_out),
      .pop      (out_valid && out_ready),
      .head     (out_data),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign out_valid = !out_empty;

  // every accepted item has a fifo place reserved
  assign in_ready  = !sweep_active && ((out_count + {{OUT_ADDR_W{1'b0}}, valid_s1}) < OUT_LIMIT);

  // unknown locator count
  wire [SFH_LINE_W-1:0] line_s1 = item_s1[SFH_ITEM_LINE_LSB+:SFH_LINE_W];
  wire marker_s1 = item_s1[SFH_ITEM_KIND_BIT];
  wire [SFH_MARKER_W-1:0] mark_s1 = item_s1[SFH_ITEM_MARKER_LSB+:SFH_MARKER_W];
  wire held_s1 = item_s1[SFH_ITEM_CLASS_LSB+:SFH_CLASS_W] == SFH_CLASS_PROV;
  wire cut_end_s1 = valid_s1 && marker_s1 &&
      mark_s1[SFH_MK_KIND_LSB+:SFH_MK_KIND_W] == SFH_MK_FRAME_END && mark_s1[SFH_MK_CUT_BIT];
  wire [SFH_NUM_LINES-1:0] miss_pulse;

  sfh_cut_through_count u_miss_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_valid  (valid_s1 && miss),
      .count_held   (held_s1),
      .count_line   (line_s1),
      .verdict_valid(cut_end_s1),
      .verdict_good (mark_s1[SFH_MK_GOOD_BIT]),
      .verdict_line (mark_s1[SFH_MK_LINE_LSB+:SFH_LINE_W]),
      .line_pulse   (miss_pulse)
  );

  wire [EVT_W-1:0] evt;
  genvar gl;

  generate
    for (gl = 0; gl < SFH_NUM_LINES; gl = gl + 1) begin : g_line
      assign evt[gl*SFH_LINE_CNT+:SFH_LINE_CNT] =
          {{(SFH_LINE_CNT - 1) {1'b0}}, miss_pulse[gl]} << SFH_LC_UNKNOWN_LOC;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_evt <= {EVT_W{1'b0}};
    end else begin
      line_evt <= evt;
    end
  end

  wire unused_bits = &{1'b0, out_full, stash_hit_vec, sweep_addr[SFH_SYM_W-1:SFH_LOC_SET_W], loc_wr_index[31:24],
                       loc_wr_index[15:12], loc_wr_data[30:SFH_SYM_W]};

endmodule
