module om_secded_enc72 (
    input  [63:0] data,
    output [71:0] code
);

  `include "om_secded.vh"

  localparam DATA_BITS = 64;
  localparam CHECK_BITS = 8;

  genvar row;
  generate
    for (row = 0; row < CHECK_BITS; row = row + 1) begin : check
      localparam [71:0] ROW_MASK = secded_row_mask(row);
      assign code[DATA_BITS+row] = ^(data & ROW_MASK[DATA_BITS-1:0]);
    end
  endgenerate

  assign code[DATA_BITS-1:0] = data;

endmodule
