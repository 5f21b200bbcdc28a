module om_leaf_sva (
    input       clk,
    input       rst_n,
    input       leaf_valid,
    input       leaf_out_valid,
    input       leaf_prior_hit,
    input [7:0] leaf_prior_len,
    input       leaf_hit,
    input [7:0] leaf_len,
    input       leaf_fmt_err
);

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire in_reset = !rst_n || !reset_seen;

  default disable iff (in_reset);

  // two registers between the word and the answer
  valid_follows_input :
  assert property (1'b1 |=> ##1 leaf_out_valid == $past(leaf_valid, 2))
  else $error("decode valid does not follow the leaf valid");

  error_only_when_valid :
  assert property (leaf_fmt_err |-> leaf_out_valid)
  else $error("format error without a leaf");

  // the answer never gets shorter than the earlier words' answer
  prior_kept :
  assert property (leaf_valid && leaf_prior_hit |=> ##1 leaf_hit && leaf_len >= $past(
      leaf_prior_len, 2
  ))
  else $error("leaf answer shorter than the prior answer");

  controls_known :
  assert property (!$isunknown({leaf_valid, leaf_out_valid}))
  else $error("leaf valid unknown");

endmodule

bind om_leaf om_leaf_sva u_om_leaf_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .leaf_valid    (leaf_valid),
    .leaf_out_valid(leaf_out_valid),
    .leaf_prior_hit(leaf_prior_hit),
    .leaf_prior_len(leaf_prior_len),
    .leaf_hit      (leaf_hit),
    .leaf_len      (leaf_len),
    .leaf_fmt_err  (leaf_fmt_err)
);
