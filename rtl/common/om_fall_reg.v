module om_fall_reg #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] fall_in,
    output reg  [WIDTH-1:0] fall_out
);

  // Taken at the falling edge, so a value launched at a rising edge reaches the logic behind it
  // in the same cycle. No reset: the register holds nothing from one cycle to the next.
  always @(negedge clk) begin
    fall_out <= fall_in;
  end

endmodule
