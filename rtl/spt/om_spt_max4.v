module om_spt_max4 #(
    parameter LEN_BITS    = 5,
    parameter RESULT_BITS = 20
) (
    input  wire [4*(LEN_BITS+RESULT_BITS)-1:0] max_in,
    output wire [  (LEN_BITS+RESULT_BITS)-1:0] max_out
);

  localparam CAND_BITS = LEN_BITS + RESULT_BITS;

  // A candidate wins when it is longer than every lower one and no shorter than every higher
  // one, so exactly one wins and equal lengths go to the lowest position.
  wire [3:0] max_pick;

  genvar k;
  genvar j;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_pick
      wire [LEN_BITS-1:0] own_len = max_in[CAND_BITS*k+RESULT_BITS+:LEN_BITS];
      wire [3:0] beats;
      for (j = 0; j < 4; j = j + 1) begin : g_versus
        if (j < k) begin : g_lower
          assign beats[j] = own_len > max_in[CAND_BITS*j+RESULT_BITS+:LEN_BITS];
        end else if (j > k) begin : g_higher
          assign beats[j] = own_len >= max_in[CAND_BITS*j+RESULT_BITS+:LEN_BITS];
        end else begin : g_self
          assign beats[j] = 1'b1;
        end
      end
      assign max_pick[k] = &beats;
    end
  endgenerate

  assign max_out = ({CAND_BITS{max_pick[0]}} & max_in[0+:CAND_BITS])
                 | ({CAND_BITS{max_pick[1]}} & max_in[CAND_BITS+:CAND_BITS])
                 | ({CAND_BITS{max_pick[2]}} & max_in[2*CAND_BITS+:CAND_BITS])
                 | ({CAND_BITS{max_pick[3]}} & max_in[3*CAND_BITS+:CAND_BITS]);

endmodule
