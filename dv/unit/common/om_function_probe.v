// The common headers' functions are otherwise evaluated only at elaboration, so this wrapper calls them on
// driven inputs for the coverage run and for a check against the test's own values.
module om_function_probe (
    input  wire [31:0] position,
    input  wire [ 2:0] check_row,
    input  wire [31:0] kind,
    input  wire [31:0] first_kind,
    input  wire [31:0] last_kind,
    input  wire [31:0] addr_bits,
    input  wire [31:0] data_bits,
    output reg  [ 7:0] column,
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
    column   = secded_column(position);
    row_mask = secded_row_mask(check_row);
  end

  always @* begin
    kind_addr_bits = macro_addr_bits(kind);
    kind_data_bits = macro_data_bits(kind);
    kind_cost = macro_cost(kind);
    count = macro_count(kind, addr_bits, data_bits);
    split = macro_split(first_kind, last_kind, addr_bits, data_bits);
  end

endmodule
