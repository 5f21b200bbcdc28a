module om_secded_dec72 (
    input  [71:0] code,
    output [63:0] data,
    output        single,
    // the lint C++ model renames this port, which keeps its name because the interface uses it
    /* verilator lint_off SYMRSVDWORD */
    output        double,
    /* verilator lint_on SYMRSVDWORD */
    output [ 7:0] syndrome
);

  `include "om_secded.vh"

  localparam DATA_BITS = 64;
  localparam CHECK_BITS = 8;
  localparam CODE_BITS = DATA_BITS + CHECK_BITS;

  wire [CODE_BITS-1:0] flip;

  genvar row;
  genvar bit_index;
  generate
    for (row = 0; row < CHECK_BITS; row = row + 1) begin : check
      localparam [CODE_BITS-1:0] ROW_MASK = secded_row_mask(row);
      assign syndrome[row] = ^(code & ROW_MASK);
    end

    // one-hot flip vector of the bit that the syndrome names
    for (bit_index = 0; bit_index < CODE_BITS; bit_index = bit_index + 1) begin : match
      localparam [CHECK_BITS-1:0] COLUMN = secded_column(bit_index);
      assign flip[bit_index] = syndrome == COLUMN;
    end
  endgenerate

  assign data   = code[DATA_BITS-1:0] ^ flip[DATA_BITS-1:0];
  assign single = |flip;
  assign double = (|syndrome) & ~single;

endmodule
