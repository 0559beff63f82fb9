module sfh_ram_sp #(
    parameter integer DEPTH  = 1024,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer NUM_KINDS = 15;

  // fakeram catalogue
  function integer kind_depth(input integer kind);
    case (kind)
      0: kind_depth = 2048;
      1: kind_depth = 256;
      2: kind_depth = 256;
      3: kind_depth = 256;
      4: kind_depth = 128;
      5: kind_depth = 64;
      6: kind_depth = 64;
      7: kind_depth = 64;
      8: kind_depth = 64;
      9: kind_depth = 256;
      10: kind_depth = 256;
      11: kind_depth = 32;
      12: kind_depth = 512;
      13: kind_depth = 64;
      default: kind_depth = 64;
    endcase
  endfunction

  function integer kind_width(input integer kind);
    case (kind)
      0: kind_width = 39;
      1: kind_width = 256;
      2: kind_width = 32;
      3: kind_width = 34;
      4: kind_width = 64;
      5: kind_width = 21;
      6: kind_width = 25;
      7: kind_width = 256;
      8: kind_width = 28;
      9: kind_width = 128;
      10: kind_width = 64;
      11: kind_width = 46;
      12: kind_width = 8;
      13: kind_width = 20;
      default: kind_width = 22;
    endcase
  endfunction

  // footprint in 0.001 um2, including the 2 um placement halo on every side
  function integer kind_cost(input integer kind);
    case (kind)
      0: kind_cost = 4150698;
      1: kind_cost = 3278000;
      2: kind_cost = 568560;
      3: kind_cost = 594780;
      4: kind_cost = 530432;
      5: kind_cost = 144552;
      6: kind_cost = 171100;
      7: kind_cost = 1892300;
      8: kind_cost = 186300;
      9: kind_cost = 1823360;
      10: kind_cost = 953120;
      11: kind_cost = 153216;
      12: kind_cost = 376280;
      13: kind_cost = 141664;
      default: kind_cost = 150328;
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

  function integer kind_total(input integer kind);
    kind_total = div_ceil(DEPTH, kind_depth(kind)) * div_ceil(WIDTH, kind_width(kind)) *
        kind_cost(kind);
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
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macros

      localparam integer KIND = best_kind(0);
      localparam integer TILE_D = kind_depth(KIND);
      localparam integer TILE_W = kind_width(KIND);
      localparam integer TILE_AW = log2_ceil(TILE_D);
      localparam integer ROWS = div_ceil(DEPTH, TILE_D);
      localparam integer COLS = div_ceil(WIDTH, TILE_W);
      localparam integer ROW_W = (ROWS > 1) ? log2_ceil(ROWS) : 1;
      localparam integer BUS_W = COLS * TILE_W;
      localparam integer SPAN_W = TILE_AW + ROW_W + ADDR_W;

      // address fields
      wire [SPAN_W-1:0] span = {{(SPAN_W - ADDR_W) {1'b0}}, addr};
      wire [TILE_AW-1:0] tile_addr = span[TILE_AW-1:0];
      wire [ROW_W-1:0] row_sel = span[TILE_AW+:ROW_W];
      wire [BUS_W-1:0] bus_wdata;
      wire read = en && !we;

      assign bus_wdata[WIDTH-1:0] = wdata;
      if (BUS_W > WIDTH) begin : g_pad
        assign bus_wdata[BUS_W-1:WIDTH] = {(BUS_W - WIDTH) {1'b0}};
      end

      // macro tiles
      wire [ROWS*BUS_W-1:0] tile_rdata;

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_ce = en && (row_sel == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_W-1:0] col_wdata = bus_wdata[col*TILE_W+:TILE_W];
          wire [TILE_W-1:0] col_rdata;

          if (KIND == 0) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 1) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 2) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 3) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 4) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 5) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 6) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 7) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 8) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 9) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 10) begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 11) begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 12) begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else if (KIND == 13) begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end else begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (col_wdata),
                .rd_out (col_rdata)
            );
          end

          assign tile_rdata[row*BUS_W+col*TILE_W+:TILE_W] = col_rdata;
        end
      end

      // read select
      reg [ROW_W-1:0] row_q;
      reg fresh_q;

      always @(posedge clk) begin
        fresh_q <= read;
        if (read) begin
          row_q <= row_sel;
        end
      end

      wire [BUS_W-1:0] line_rdata = tile_rdata[row_q*BUS_W+:BUS_W];
      wire [WIDTH-1:0] word_rdata = line_rdata[WIDTH-1:0];

      // the macro output also changes on a write, so the wrapper holds the last read word itself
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
