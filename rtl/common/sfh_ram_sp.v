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
    output reg  [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // read data changes only on a read cycle
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
