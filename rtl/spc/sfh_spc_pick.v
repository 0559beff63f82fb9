module sfh_spc_pick (
    clk,
    rst_n,
    vec,
    pick_valid,
    pick_sym
);

  `include "sfh_params.vh"

  localparam integer GROUP_W = 6;
  localparam integer GROUPS = SFH_NUM_SYMBOLS >> GROUP_W;
  localparam integer GROUP_SIZE = 1 << GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire [SFH_NUM_SYMBOLS-1:0] vec;
  output reg pick_valid;
  output reg [SFH_SYM_W-1:0] pick_sym;

  reg [GROUPS-1:0] any_s1;
  reg [GROUP_W-1:0] low_s1[0:GROUPS-1];
  reg [GROUPS-1:0] any_c;
  reg [GROUP_W-1:0] low_c[0:GROUPS-1];
  reg found;
  reg [SFH_SYM_W-1:0] found_sym;

  integer g;
  integer b;

  // lowest set bit within each group
  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      any_c[g] = 1'b0;
      low_c[g] = {GROUP_W{1'b0}};
      for (b = GROUP_SIZE - 1; b >= 0; b = b - 1) begin
        if (vec[g*GROUP_SIZE+b]) begin
          any_c[g] = 1'b1;
          low_c[g] = b[GROUP_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_s1 <= {GROUPS{1'b0}};
    end else begin
      any_s1 <= any_c;
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      low_s1[g] <= low_c[g];
    end
  end

  // lowest group
  always @(*) begin
    found = 1'b0;
    found_sym = {SFH_SYM_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (any_s1[g]) begin
        found = 1'b1;
        found_sym = {g[SFH_SYM_W-GROUP_W-1:0], low_s1[g]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_sym   <= {SFH_SYM_W{1'b0}};
    end else begin
      pick_valid <= found;
      pick_sym   <= found_sym;
    end
  end

endmodule
