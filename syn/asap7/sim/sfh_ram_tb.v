`timescale 1ns / 1ps

module sfh_ram_tb;

  parameter integer DEPTH = 1024;
  parameter integer WIDTH = 32;
  parameter integer ADDR_W = 10;
  parameter integer CYCLES = 6000;
  parameter integer SEED = 1;

  reg clk = 1'b0;
  integer seed = SEED;
  integer cycle;
  integer lane;

  reg sp_en;
  reg sp_we;
  reg [ADDR_W-1:0] sp_addr;
  reg [WIDTH-1:0] sp_wdata;
  wire [WIDTH-1:0] sp_rdata;

  reg rf_re;
  reg [ADDR_W-1:0] rf_raddr;
  reg rf_we;
  reg [ADDR_W-1:0] rf_waddr;
  reg [WIDTH-1:0] rf_wdata;
  wire [WIDTH-1:0] rf_rdata;

  sfh_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  sfh_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_rf (
      .clk  (clk),
      .re   (rf_re),
      .raddr(rf_raddr),
      .rdata(rf_rdata),
      .we   (rf_we),
      .waddr(rf_waddr),
      .wdata(rf_wdata)
  );

  function [ADDR_W-1:0] random_addr(input integer unused);
    random_addr = $unsigned($random(seed)) % DEPTH;
  endfunction

  function [WIDTH-1:0] random_word(input integer unused);
    begin
      for (lane = 0; lane < WIDTH; lane = lane + 32) begin
        random_word = {random_word, $random(seed)};
      end
    end
  endfunction

  // the first DEPTH cycles write every word once, with reads mixed in on the second port
  always @(negedge clk) begin
    if (cycle < DEPTH) begin
      sp_en = 1'b1;
      sp_we = 1'b1;
      sp_addr = cycle;
      rf_we = 1'b1;
      rf_waddr = cycle;
    end else begin
      sp_en = ($random(seed) & 3) != 0;
      sp_we = ($random(seed) & 3) == 0;
      sp_addr = random_addr(0);
      rf_we = ($random(seed) & 1) != 0;
      rf_waddr = random_addr(0);
    end
    sp_wdata = random_word(0);
    rf_wdata = random_word(0);
    rf_re = ($random(seed) & 1) != 0;
    rf_raddr = (($random(seed) & 3) == 0) ? rf_waddr : random_addr(0);
  end

  // trace of both read ports, compared against the generic wrappers
  always @(posedge clk) begin
    #0.1 $display("%0d %h %h", cycle, sp_rdata, rf_rdata);
  end

  initial begin
    sp_en = 1'b0;
    sp_we = 1'b0;
    rf_re = 1'b0;
    rf_we = 1'b0;
    for (cycle = 0; cycle < DEPTH + CYCLES; cycle = cycle + 1) begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
    end
    $finish;
  end

endmodule
