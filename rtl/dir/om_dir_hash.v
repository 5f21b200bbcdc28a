module om_dir_hash (
    input  wire [36:0] hash_key,
    output wire [11:0] hash_g,
    output wire [13:0] hash_h1,
    output wire [13:0] hash_h2
);

  `include "om_defs.vh"

  localparam GF_BITS = OM_DISP_D1_MSB - OM_DISP_D1_LSB + 1;
  localparam H1_LSB = GF_BITS;
  localparam G_LSB = 2 * GF_BITS;

  wire [OM_HASH_BITS-1:0] hash_x;
  wire [OM_HASH_BITS-1:0] hash_y1;
  wire [OM_HASH_BITS-1:0] hash_y2;
  wire [OM_HASH_BITS-1:0] hash_y3;

  // three shift-xor rounds, truncated to the hash width
  assign hash_x  = {{(OM_HASH_BITS - OM_HASH_KEY_BITS) {1'b0}}, hash_key};
  assign hash_y1 = hash_x ^ (hash_x << OM_HASH_S1) ^ (hash_x << OM_HASH_S2);
  assign hash_y2 = hash_y1 ^ (hash_y1 >> OM_HASH_S3) ^ (hash_y1 >> OM_HASH_S4);
  assign hash_y3 = hash_y2 ^ (hash_y2 << OM_HASH_S5) ^ (hash_y2 << OM_HASH_S6);

  assign hash_g  = hash_y3[OM_HASH_BITS-1:G_LSB];
  assign hash_h1 = hash_y3[G_LSB-1:H1_LSB];
  assign hash_h2 = hash_y3[H1_LSB-1:0];

endmodule
