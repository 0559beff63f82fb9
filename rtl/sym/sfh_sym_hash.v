module sfh_sym_hash (
    key,
    set0,
    set1
);

  `include "sfh_params.vh"

  localparam integer HALF_W = SFH_LOC_W / 2;

  input wire [SFH_LOC_W-1:0] key;
  output wire [SFH_LOC_SET_W-1:0] set0;
  output wire [SFH_LOC_SET_W-1:0] set1;

  wire [SFH_LOC_W-1:0] key1 = {key[HALF_W-1:0], key[SFH_LOC_W-1:HALF_W]} ^ SFH_LOC_HASH1_XOR;

  assign set0 = key[8:0] ^ key[17:9] ^ key[26:18] ^ {4'b0000, key[31:27]};
  assign set1 = key1[8:0] ^ key1[17:9] ^ key1[26:18] ^ {4'b0000, key1[31:27]};

endmodule
