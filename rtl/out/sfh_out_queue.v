module sfh_out_queue #(
    parameter integer WIDTH  = 128,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              push,
    input  wire [ WIDTH-1:0] push_data,
    input  wire              pop,
    output wire [ WIDTH-1:0] head,
    output wire              head_valid,
    output wire [ADDR_W+1:0] count
);

  localparam integer SKID_DEPTH = 2;
  localparam integer SKID_ADDR_W = 1;

  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [ADDR_W:0] ram_count_q;
  reg read_pending_q;

  wire [WIDTH-1:0] ram_rdata;
  wire [WIDTH-1:0] skid_push_data;
  wire [SKID_ADDR_W:0] skid_count;
  wire skid_empty;
  wire skid_full;

  wire ram_empty = (ram_count_q == {(ADDR_W + 1) {1'b0}});
  wire ram_full = (ram_count_q == DEPTH[ADDR_W:0]);
  wire pop_now = pop && !skid_empty;

  // words go straight to the skid only when nothing older sits in the ram
  wire bypass = push && ram_empty && !read_pending_q && !skid_full;
  wire ram_write = push && !bypass && !ram_full;

  // a read is issued only if its word will find room in the skid when it lands
  wire [SKID_ADDR_W+1:0] skid_claimed = {1'b0, skid_count} +
      {{(SKID_ADDR_W + 1) {1'b0}}, read_pending_q};
  wire ram_read = !ram_empty &&
      (skid_claimed <= {{SKID_ADDR_W{1'b0}}, 1'b0, 1'b1} + {{(SKID_ADDR_W + 1) {1'b0}}, pop_now});

  assign skid_push_data = read_pending_q ? ram_rdata : push_data;

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q       <= {ADDR_W{1'b0}};
      rd_ptr_q       <= {ADDR_W{1'b0}};
      ram_count_q    <= {(ADDR_W + 1) {1'b0}};
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q    <= ram_count_q + {{ADDR_W{1'b0}}, ram_write} - {{ADDR_W{1'b0}}, ram_read};
      read_pending_q <= ram_read;
    end
  end

  sfh_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(rd_ptr_q),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(wr_ptr_q),
      .wdata(push_data)
  );

  sfh_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (SKID_DEPTH),
      .ADDR_W(SKID_ADDR_W)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (bypass || read_pending_q),
      .push_data(skid_push_data),
      .pop      (pop_now),
      .head     (head),
      .empty    (skid_empty),
      .full     (skid_full),
      .count    (skid_count)
  );

  assign head_valid = !skid_empty;
  assign count = {1'b0, ram_count_q} + {{(ADDR_W + 1) {1'b0}}, read_pending_q} +
      {{ADDR_W{1'b0}}, skid_count};

endmodule
