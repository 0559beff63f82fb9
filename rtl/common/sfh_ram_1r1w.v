module sfh_ram_1r1w #(
    parameter integer DEPTH  = 1024,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 10
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [ WIDTH-1:0] rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // a read of the address being written returns the old word
  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
