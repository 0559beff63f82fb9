module sfh_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire             empty,
    output wire             full,
    output wire [ ADDR_W:0] count
);

  reg [WIDTH-1:0] slot_q[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [ADDR_W:0] count_q;

  localparam [ADDR_W-1:0] LAST = DEPTH[ADDR_W-1:0] - 1'b1;

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      count_q  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {ADDR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {ADDR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{ADDR_W{1'b0}}, do_push} - {{ADDR_W{1'b0}}, do_pop};
    end
  end

  // storage
  always @(posedge clk) begin
    if (do_push) begin
      slot_q[wr_ptr_q] <= push_data;
    end
  end

  assign head  = slot_q[rd_ptr_q];
  assign empty = (count_q == {(ADDR_W + 1) {1'b0}});
  assign full  = (count_q == DEPTH[ADDR_W:0]);
  assign count = count_q;

endmodule
