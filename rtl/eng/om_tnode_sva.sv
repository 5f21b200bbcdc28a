module om_tnode_sva (
    input clk,
    input rst_n,
    input tnode_valid,
    input tnode_out_valid,
    input tnode_fmt_err
);

  default clocking @(posedge clk);
  endclocking

  wire in_reset = !rst_n;

  default disable iff (in_reset);

  // two registers between the word and the child address
  valid_follows_input :
  assert property (1'b1 |=> ##1 tnode_out_valid == $past(tnode_valid, 2))
  else $error("decode valid does not follow the node valid");

  error_only_when_valid :
  assert property (tnode_fmt_err |-> tnode_out_valid)
  else $error("format error without a node");

  controls_known :
  assert property (!$isunknown({tnode_valid, tnode_out_valid}))
  else $error("node valid unknown");

endmodule

bind om_tnode om_tnode_sva u_om_tnode_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .tnode_valid    (tnode_valid),
    .tnode_out_valid(tnode_out_valid),
    .tnode_fmt_err  (tnode_fmt_err)
);
