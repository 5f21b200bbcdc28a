module om_fakeregfile_model #(
    parameter ADDR_BITS = 7,
    parameter DATA_BITS = 64
) (
    input                      rclk,
    input                      wclk,
    input                      ren_in,
    input      [ADDR_BITS-1:0] raddr_in,
    output reg [DATA_BITS-1:0] rdata_out,
    input                      wen_in,
    input      [ADDR_BITS-1:0] waddr_in,
    input      [DATA_BITS-1:0] wdata_in,
    input      [DATA_BITS-1:0] wmask_in
);

  localparam WORDS = 1 << ADDR_BITS;

  reg     [DATA_BITS-1:0] mem   [0:WORDS-1];
  integer                 index;

  // A write with unknown controls spoils the whole array.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (index = 0; index < WORDS; index = index + 1) mem[index] <= {DATA_BITS{1'bx}};
    end
  end

  // Read data is unknown after a cycle without a read, because the macro's views say nothing
  // about it. A read of the word written at the same edge returns the old word.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= mem[raddr_in];
    else rdata_out <= {DATA_BITS{1'bx}};
  end

endmodule
