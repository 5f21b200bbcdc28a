module om_dir_gfmul (
    input  wire [13:0] gf_a,
    input  wire [13:0] gf_b,
    output wire [13:0] gf_product
);

  `include "om_defs.vh"

  localparam GF_BITS = OM_DISP_D1_MSB - OM_DISP_D1_LSB + 1;
  localparam WIDE_BITS = 2 * GF_BITS - 1;

  reg [WIDE_BITS-1:0] gf_wide;
  reg [GF_BITS-1:0] gf_reduced;
  integer i;

  // carry-less product, then fold the high terms back with the field polynomial
  always @(*) begin
    gf_wide = {WIDE_BITS{1'b0}};
    for (i = 0; i < GF_BITS; i = i + 1) begin
      if (gf_a[i]) gf_wide = gf_wide ^ ({{(GF_BITS - 1) {1'b0}}, gf_b} << i);
    end
    for (i = WIDE_BITS - 1; i >= GF_BITS; i = i - 1) begin
      if (gf_wide[i]) begin
        gf_wide[i] = 1'b0;
        gf_wide = gf_wide ^ ({{(GF_BITS - 1) {1'b0}}, OM_GF_POLY} << (i - GF_BITS));
      end
    end
    gf_reduced = gf_wide[GF_BITS-1:0];
  end

  assign gf_product = gf_reduced;

endmodule
