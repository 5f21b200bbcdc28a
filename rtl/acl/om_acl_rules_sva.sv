module om_acl_rules_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        rules_tok_s47,
    input logic        rules_valid_s47,
    input logic        rules_poison_s47,
    input logic        rules_block_s47,
    input logic [15:0] rules_banks_s47,
    input logic [15:0] rules_bank_read_s47,
    input logic [15:0] rules_match_s51,
    input logic [15:0] rules_banks_s51,
    input logic        rules_lookup_event_s51,
    input logic        rules_read_s51,
    input logic [ 1:0] rules_status_s54,
    input logic [15:0] rules_rule_s54,
    input logic        rules_err_valid,
    input logic [33:0] rules_err_info
);

  `include "om_defs.vh"
  `include "om_acl_defs.vh"

  `include "om_sva_reset.vh"

  // the checks sample the same reset that clears the flops
  /* verilator lint_off SYNCASYNCNET */
  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire in_reset;

  assign in_reset = !rst_n || !reset_seen;

  default disable iff (in_reset);
  /* verilator lint_on SYNCASYNCNET */

  localparam ANSWER_DELAY = OM_STAGE_ACL_MERGE - OM_STAGE_ACL_RULE_READ;

  logic [3:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= '0;
    else if (settled != 4'hf) settled <= settled + 4'd1;
  end

  wire history = settled > 4'(ANSWER_DELAY);

  // the block's banks read their row, and no other bank is read
  a_block_banks_only :
  assert property (rules_bank_read_s47 ==
                   ((rules_valid_s47 && !rules_poison_s47 && rules_block_s47) ? rules_banks_s47 : '0))
  else $error("banks %04h read for block %04h", rules_bank_read_s47, rules_banks_s47);

  a_token_alone :
  assert property (rules_tok_s47 |-> rules_bank_read_s47 == '0)
  else $error("rule token beside a row read");

  a_match_in_block :
  assert property ((rules_match_s51 & ~rules_banks_s51) == '0 && (rules_read_s51 || rules_match_s51 == '0))
  else $error("match outside the block");

  // answers at a fixed stage, poison kept
  a_answer_timing :
  assert property (history |-> (rules_status_s54 != OM_ACL_NONE) == $past(
      rules_valid_s47, ANSWER_DELAY
  ))
  else $error("answer not seven stages after the rule read stage");

  a_poison_answer :
  assert property (history && $past(
      rules_valid_s47 && rules_poison_s47, ANSWER_DELAY
  ) |-> rules_status_s54 == OM_ACL_POISON)
  else $error("poisoned walk answered with status %0d", rules_status_s54);

  a_empty_walk_answer :
  assert property (history && $past(
      rules_valid_s47 && !rules_poison_s47 && !rules_block_s47, ANSWER_DELAY
  ) |-> rules_status_s54 inside {OM_ACL_MATCH, OM_ACL_NO_MATCH})
  else $error("walk without a block answered with status %0d", rules_status_s54);

  a_rule_only_on_match :
  assert property (rules_status_s54 != OM_ACL_MATCH |-> rules_rule_s54 == '0)
  else $error("rule number with ACL status %0d", rules_status_s54);

  a_lookup_event_out :
  assert property (rules_lookup_event_s51 |=> rules_err_valid && !rules_err_info[OM_ERRI_SCRUB_BIT])
  else $error("rule RAM lookup event not reported");

  c_first_match_high_bank :
  cover property (rules_status_s54 == OM_ACL_MATCH && $past(
      rules_match_s51, 3
  ) != '0 && $past(
      rules_match_s51[0], 3
  ) == 1'b0);

endmodule

bind om_acl_rules om_acl_rules_sva u_om_acl_rules_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rules_tok_s47         (rules_tok_s47),
    .rules_valid_s47       (rules_valid_s47),
    .rules_poison_s47      (rules_poison_s47),
    .rules_block_s47       (rules_block_s47),
    .rules_banks_s47       (rules_banks_s47),
    .rules_bank_read_s47   (rules_bank_read_s47),
    .rules_match_s51       (rules_match_s51),
    .rules_banks_s51       (rules_banks_s51),
    .rules_lookup_event_s51(rules_lookup_event_s51),
    .rules_read_s51        (rules_read_s51),
    .rules_status_s54      (rules_status_s54),
    .rules_rule_s54        (rules_rule_s54),
    .rules_err_valid       (rules_err_valid),
    .rules_err_info        (rules_err_info)
);
