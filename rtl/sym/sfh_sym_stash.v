module sfh_sym_stash (
    clk,
    rst_n,
    key,
    hit,
    hit_vec,
    hit_sym,
    wr_en,
    wr_entry,
    wr_valid,
    wr_key,
    wr_sym
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [SFH_LOC_W-1:0] key;
  output wire hit;
  output wire [SFH_LOC_STASH-1:0] hit_vec;
  output reg [SFH_SYM_W-1:0] hit_sym;
  input wire wr_en;
  input wire [SFH_LOC_STASH_W-1:0] wr_entry;
  input wire wr_valid;
  input wire [SFH_LOC_W-1:0] wr_key;
  input wire [SFH_SYM_W-1:0] wr_sym;

  reg [SFH_LOC_STASH-1:0] valid_q;
  reg [SFH_LOC_W-1:0] key_q[0:SFH_LOC_STASH-1];
  reg [SFH_SYM_W-1:0] sym_q[0:SFH_LOC_STASH-1];

  // compare every entry
  genvar g;
  generate
    for (g = 0; g < SFH_LOC_STASH; g = g + 1) begin : g_cmp
      assign hit_vec[g] = valid_q[g] && (key_q[g] == key);
    end
  endgenerate

  assign hit = |hit_vec;

  integer e;

  always @(*) begin
    hit_sym = {SFH_SYM_W{1'b0}};
    for (e = 0; e < SFH_LOC_STASH; e = e + 1) begin
      hit_sym = hit_sym | (sym_q[e] & {SFH_SYM_W{hit_vec[e]}});
    end
  end

  // host write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {SFH_LOC_STASH{1'b0}};
    end else if (wr_en) begin
      valid_q[wr_entry] <= wr_valid;
    end
  end

  always @(posedge clk) begin
    if (wr_en) begin
      key_q[wr_entry] <= wr_key;
      sym_q[wr_entry] <= wr_sym;
    end
  end

endmodule
