module om_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1,
    parameter RESET = 1
) (
    // clk is unused when DEPTH is 0, and rst_n when DEPTH or RESET is 0
    /* verilator lint_off UNUSEDSIGNAL */
    input              clk,
    input              rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [WIDTH-1:0] delay_in,
    output [WIDTH-1:0] delay_out
);

  generate
    if (DEPTH == 0) begin : wire_through
      assign delay_out = delay_in;
    end else begin : stages
      reg     [WIDTH-1:0] stage_q[0:DEPTH-1];
      integer             index;

      if (RESET != 0) begin : reset
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            for (index = 0; index < DEPTH; index = index + 1) stage_q[index] <= {WIDTH{1'b0}};
          end else begin
            stage_q[0] <= delay_in;
            for (index = 1; index < DEPTH; index = index + 1) stage_q[index] <= stage_q[index-1];
          end
        end
      end else begin : no_reset
        always @(posedge clk) begin
          stage_q[0] <= delay_in;
          for (index = 1; index < DEPTH; index = index + 1) stage_q[index] <= stage_q[index-1];
        end
      end

      assign delay_out = stage_q[DEPTH-1];
    end
  endgenerate

endmodule
