// The common headers' functions are otherwise evaluated only at elaboration, so this wrapper calls them on
// driven inputs for the coverage run and for a check against the test's own values.
module om_function_probe (
    input  wire [31:0] bit_index,
    input  wire [ 2:0] row_index,
    input  wire [31:0] macro_kind,
    input  wire [31:0] kind_first,
    input  wire [31:0] kind_last,
    input  wire [31:0] ram_addr_bits,
    input  wire [31:0] ram_data_bits,
    output reg  [ 7:0] bit_column,
    output reg  [71:0] row_mask,
    output reg  [31:0] kind_addr_bits,
    output reg  [31:0] kind_data_bits,
    output reg  [31:0] kind_cost,
    output reg  [31:0] count,
    output reg  [31:0] split
);

  `include "om_secded.vh"
  `include "om_ram_macros.vh"

  always @* begin
    bit_column = secded_column(bit_index);
    row_mask   = secded_row_mask(row_index);
  end

  always @* begin
    kind_addr_bits = macro_addr_bits(macro_kind);
    kind_data_bits = macro_data_bits(macro_kind);
    kind_cost = macro_cost(macro_kind);
    count = macro_count(macro_kind, ram_addr_bits, ram_data_bits);
    split = macro_split(kind_first, kind_last, ram_addr_bits, ram_data_bits);
  end

endmodule
