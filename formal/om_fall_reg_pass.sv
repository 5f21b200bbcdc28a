// Falling-edge register stand-in. A proof step is one rising edge, and the inputs change only
// then, so the register hands each input on in the step it comes, as it does in the circuit.
module om_fall_reg #(
    parameter WIDTH = 1
) (
    input              clk,
    input  [WIDTH-1:0] fall_in,
    output [WIDTH-1:0] fall_out
);

  assign fall_out = fall_in;

endmodule
