module sfh_fv_csa #(
    parameter integer WIDTH = 74
) (
    input  wire [WIDTH-1:0] in_a,
    input  wire [WIDTH-1:0] in_b,
    input  wire [WIDTH-1:0] in_c,
    output wire [WIDTH-1:0] sum,
    output wire [WIDTH-1:0] carry
);

  // carry out of the top bit is dropped, the sum is modulo 2^WIDTH
  assign sum = in_a ^ in_b ^ in_c;
  assign carry = {
    ((in_a[WIDTH-2:0] & in_b[WIDTH-2:0]) |
                   (in_a[WIDTH-2:0] & in_c[WIDTH-2:0]) |
                   (in_b[WIDTH-2:0] & in_c[WIDTH-2:0])),
    1'b0
  };

endmodule
