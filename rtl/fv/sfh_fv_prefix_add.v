module sfh_fv_prefix_add #(
    parameter integer WIDTH = 74
) (
    input  wire [WIDTH-1:0] in_a,
    input  wire [WIDTH-1:0] in_b,
    output wire [WIDTH-1:0] sum
);

  localparam integer LEVELS = $clog2(WIDTH);

  // kogge-stone carry tree, written out so that the loop adder keeps log depth in any flow
  wire [WIDTH-1:0] gen [0:LEVELS];
  wire [WIDTH-1:0] prop[0:LEVELS];

  assign gen[0]  = in_a & in_b;
  assign prop[0] = in_a ^ in_b;

  genvar level;
  genvar bit_index;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
        if (bit_index >= (1 << level)) begin : g_combine
          assign gen[level+1][bit_index] = gen[level][bit_index] |
              (prop[level][bit_index] & gen[level][bit_index-(1<<level)]);
          assign prop[level+1][bit_index] = prop[level][bit_index] &
              prop[level][bit_index-(1<<level)];
        end else begin : g_pass
          assign gen[level+1][bit_index]  = gen[level][bit_index];
          assign prop[level+1][bit_index] = prop[level][bit_index];
        end
      end
    end
  endgenerate

  assign sum = prop[0] ^ {gen[LEVELS][WIDTH-2:0], 1'b0};

endmodule
