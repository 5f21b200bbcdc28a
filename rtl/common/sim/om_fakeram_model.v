module om_fakeram_model #(
    parameter ADDR_BITS = 8,
    parameter DATA_BITS = 32
) (
    input                      clk,
    input                      ce_in,
    input                      we_in,
    input      [ADDR_BITS-1:0] addr_in,
    input      [DATA_BITS-1:0] wd_in,
    output reg [DATA_BITS-1:0] rd_out
);

  localparam WORDS = 1 << ADDR_BITS;

  reg     [DATA_BITS-1:0] mem   [0:WORDS-1];
  integer                 index;

  // Read data is unknown after any cycle that is not a read, because the macro's views say
  // nothing about it. A write with unknown controls spoils the whole array.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (index = 0; index < WORDS; index = index + 1) mem[index] <= {DATA_BITS{1'bx}};
    end

    if (ce_in === 1'b1 && we_in === 1'b0) rd_out <= mem[addr_in];
    else rd_out <= {DATA_BITS{1'bx}};
  end

endmodule
