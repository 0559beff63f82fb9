module sfh_ram_1r1w #(
    parameter integer DEPTH  = 1024,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer NUM_KINDS = 3;

  // fakeregfile catalogue
  function integer kind_depth(input integer kind);
    case (kind)
      0: kind_depth = 128;
      1: kind_depth = 64;
      default: kind_depth = 32;
    endcase
  endfunction

  function integer kind_width(input integer kind);
    case (kind)
      0: kind_width = 64;
      1: kind_width = 64;
      default: kind_width = 46;
    endcase
  endfunction

  // footprint in 0.001 um2, including the 2 um placement halo on every side
  function integer kind_cost(input integer kind);
    case (kind)
      0: kind_cost = 464736;
      1: kind_cost = 395520;
      default: kind_cost = 209664;
    endcase
  endfunction

  function integer log2_ceil(input integer value);
    integer bits;
    begin
      log2_ceil = 0;
      for (bits = 0; bits < 31; bits = bits + 1) begin
        if ((1 << bits) < value) begin
          log2_ceil = bits + 1;
        end
      end
    end
  endfunction

  function integer div_ceil(input integer num, input integer den);
    div_ceil = (num + den - 1) / den;
  endfunction

  // words packed side by side in one macro row, written through the write mask
  function integer kind_fold(input integer kind);
    integer step;
    begin
      kind_fold = 1;
      for (step = 0; step < 6; step = step + 1) begin
        if (2 * kind_fold * WIDTH <= kind_width(kind) && kind_fold < DEPTH) begin
          kind_fold = 2 * kind_fold;
        end
      end
    end
  endfunction

  function integer kind_total(input integer kind);
    kind_total = div_ceil(div_ceil(DEPTH, kind_fold(kind)), kind_depth(kind)) *
        div_ceil(WIDTH * kind_fold(kind), kind_width(kind)) * kind_cost(kind);
  endfunction

  function integer best_kind(input integer unused);
    integer kind;
    begin
      best_kind = 0;
      for (kind = 1; kind < NUM_KINDS; kind = kind + 1) begin
        if (kind_total(kind) < kind_total(best_kind)) begin
          best_kind = kind;
        end
      end
    end
  endfunction

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
        if (re) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macros

      localparam integer KIND = best_kind(0);
      localparam integer TILE_D = kind_depth(KIND);
      localparam integer TILE_W = kind_width(KIND);
      localparam integer TILE_AW = log2_ceil(TILE_D);
      localparam integer FOLD = kind_fold(KIND);
      localparam integer FOLD_W = log2_ceil(FOLD);
      localparam integer LANE_W = (FOLD_W > 0) ? FOLD_W : 1;
      localparam integer LINE_W = WIDTH * FOLD;
      localparam integer ROWS = div_ceil(div_ceil(DEPTH, FOLD), TILE_D);
      localparam integer COLS = div_ceil(LINE_W, TILE_W);
      localparam integer ROW_W = (ROWS > 1) ? log2_ceil(ROWS) : 1;
      localparam integer BUS_W = COLS * TILE_W;
      localparam integer SPAN_W = LANE_W + TILE_AW + ROW_W + ADDR_W;

      // address fields
      wire [ SPAN_W-1:0] rspan = {{(SPAN_W - ADDR_W) {1'b0}}, raddr};
      wire [ SPAN_W-1:0] wspan = {{(SPAN_W - ADDR_W) {1'b0}}, waddr};
      wire [TILE_AW-1:0] rtile = rspan[FOLD_W+:TILE_AW];
      wire [TILE_AW-1:0] wtile = wspan[FOLD_W+:TILE_AW];
      wire [  ROW_W-1:0] rrow = rspan[FOLD_W+TILE_AW+:ROW_W];
      wire [  ROW_W-1:0] wrow = wspan[FOLD_W+TILE_AW+:ROW_W];
      wire [ LANE_W-1:0] rlane = (FOLD > 1) ? rspan[LANE_W-1:0] : {LANE_W{1'b0}};
      wire [ LANE_W-1:0] wlane = (FOLD > 1) ? wspan[LANE_W-1:0] : {LANE_W{1'b0}};

      // write data and mask of one line
      wire [  BUS_W-1:0] bus_wdata;
      wire [  BUS_W-1:0] bus_wmask;

      genvar lane;
      for (lane = 0; lane < FOLD; lane = lane + 1) begin : g_lane
        assign bus_wdata[lane*WIDTH+:WIDTH] = wdata;
        assign bus_wmask[lane*WIDTH+:WIDTH] = {WIDTH{(FOLD == 1) || (wlane == lane)}};
      end
      if (BUS_W > LINE_W) begin : g_pad
        assign bus_wdata[BUS_W-1:LINE_W] = {(BUS_W - LINE_W) {1'b0}};
        assign bus_wmask[BUS_W-1:LINE_W] = {(BUS_W - LINE_W) {1'b0}};
      end

      // macro tiles
      wire [ROWS*BUS_W-1:0] tile_rdata;

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_re = re && (rrow == row);
        wire row_we = we && (wrow == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_W-1:0] col_wdata = bus_wdata[col*TILE_W+:TILE_W];
          wire [TILE_W-1:0] col_wmask = bus_wmask[col*TILE_W+:TILE_W];
          wire [TILE_W-1:0] col_rdata;

          if (KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (rtile),
                .rdata_out(col_rdata),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (wtile),
                .wdata_in (col_wdata),
                .wmask_in (col_wmask)
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (rtile),
                .rdata_out(col_rdata),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (wtile),
                .wdata_in (col_wdata),
                .wmask_in (col_wmask)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (rtile),
                .rdata_out(col_rdata),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (wtile),
                .wdata_in (col_wdata),
                .wmask_in (col_wmask)
            );
          end

          assign tile_rdata[row*BUS_W+col*TILE_W+:TILE_W] = col_rdata;
        end
      end

      // read select
      reg [ROW_W-1:0] rrow_q;
      reg [LANE_W-1:0] rlane_q;
      reg fresh_q;

      always @(posedge clk) begin
        fresh_q <= re;
        if (re) begin
          rrow_q  <= rrow;
          rlane_q <= rlane;
        end
      end

      wire [BUS_W-1:0] line_rdata = tile_rdata[rrow_q*BUS_W+:BUS_W];
      wire [WIDTH-1:0] word_rdata = line_rdata[rlane_q*WIDTH+:WIDTH];

      // the macro output is undefined after a cycle without a read, so the wrapper holds the last word itself
      reg  [WIDTH-1:0] hold_q;

      always @(posedge clk) begin
        if (fresh_q) begin
          hold_q <= word_rdata;
        end
      end

      assign rdata = fresh_q ? word_rdata : hold_q;

    end
  endgenerate

endmodule
