module om_mem_syndrome (
    input  wire [7:0] syndrome_value,
    output wire       syndrome_single,
    output wire       syndrome_double
);

  `include "om_secded.vh"

  localparam CODE_BITS = 72;

  // a nonzero syndrome is a single error when it names a column, else uncorrectable
  reg names_column;
  integer bit_index;

  always @(*) begin
    names_column = 1'b0;
    for (bit_index = 0; bit_index < CODE_BITS; bit_index = bit_index + 1) begin
      if (syndrome_value == secded_column(bit_index)) names_column = 1'b1;
    end
  end

  assign syndrome_single = names_column;
  assign syndrome_double = (|syndrome_value) & ~names_column;

endmodule
