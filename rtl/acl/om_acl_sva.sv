module om_acl_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         acl_init_done,
    input logic         acl_sweep_root,
    input logic         acl_sweep_words,
    input logic         acl_sweep_rows,
    input logic         acl_scrub_on,
    input logic         acl_classify_s1,
    input logic         acl_valid_s2,
    input logic [  8:0] walk_valid,
    input logic         acl_tok_root_s2,
    input logic [  7:0] acl_tok_level,
    input logic         acl_tok_rule_s47,
    input logic [  7:0] acl_level_read,
    input logic [ 15:0] acl_rule_read,
    input logic [  1:0] acl_status_s54,
    input logic [ 15:0] acl_rule_s54,
    input logic         acl_word_wr_valid,
    input logic         acl_word_wr_ready,
    input logic [  2:0] acl_word_wr_level,
    input logic [  7:0] level_wr_valid,
    input logic [  7:0] level_wr_ready,
    input logic         acl_write_waiting,
    input logic         acl_root_wr_valid,
    input logic         acl_root_wr_ready,
    input logic         acl_rule_wr_valid,
    input logic         acl_rule_wr_ready,
    input logic [  8:0] acl_posted_landed,
    input logic [  9:0] acl_scrub_pass,
    input logic [  9:0] acl_err_valid,
    input logic [339:0] acl_err_info,
    input logic [  5:0] retimed_same
);

  `include "om_defs.vh"
  `include "om_regs.vh"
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

  localparam ANSWER_DELAY = OM_STAGE_ACL_MERGE - OM_STAGE_ACL_CONTEXT;
  localparam RULE_DELAY = OM_STAGE_ACL_RULE_READ - OM_STAGE_ACL_CONTEXT;

  // Properties that look back in time hold once the pipeline has run that long since reset.
  logic [5:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= '0;
    else if (settled != 6'h3f) settled <= settled + 6'd1;
  end

  wire history = settled > 6'(ANSWER_DELAY);

  // classified keys by stage, bit n - 1 for the key that was in stage 1 n cycles ago
  logic [63:0] classified;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) classified <= '0;
    else classified <= {classified[62:0], acl_classify_s1};
  end

  // traffic only after the clearing sweep, which ends once
  a_no_traffic_in_sweep :
  assert property ((acl_classify_s1 || acl_tok_root_s2 || acl_tok_level != '0 || acl_tok_rule_s47) |->
                   acl_init_done)
  else $error("classified key or token during the clearing sweep");

  a_no_sweep_after_init :
  assert property (acl_init_done |-> !acl_sweep_root && !acl_sweep_words && !acl_sweep_rows)
  else $error("clearing sweep write after init done");

  a_scrub_after_init :
  assert property (acl_scrub_on |-> acl_init_done)
  else $error("scrubbing during the clearing sweep");

  a_init_done_stays :
  assert property (acl_init_done |=> acl_init_done)
  else $error("init done fell without a reset");

  // a classified key reads the root table in stage 2, and only then
  a_root_read :
  assert property (settled > 6'd1 |-> acl_valid_s2 == $past(acl_classify_s1))
  else $error("root read not one stage after the classified key");

  // a token owns its slot at every ACL RAM
  a_root_token_alone :
  assert property (acl_tok_root_s2 |-> !acl_valid_s2)
  else $error("root token beside a root read");

  generate
    for (genvar level = 0; level < OM_ACL_LEVELS; level++) begin : g_level
      localparam DELAY = OM_STAGE_ACL_LEVEL0 + OM_ACL_LEVEL_CYCLES * level - OM_STAGE_ACL_CONTEXT;

      a_level_token_alone :
      assert property (acl_tok_level[level] |-> !acl_level_read[level])
      else $error("level %0d token beside a read", level);

      a_level_read_has_key :
      assert property (history && acl_level_read[level] |-> classified[DELAY-1])
      else $error("level %0d read without a classified key", level);
    end
  endgenerate

  a_rule_token_alone :
  assert property (acl_tok_rule_s47 |-> acl_rule_read == '0)
  else $error("rule token beside a row read");

  // a walk is at each level and at the rule RAM exactly in its key's slot
  generate
    for (genvar level = 0; level < OM_ACL_LEVELS; level++) begin : g_slot
      localparam DELAY = OM_STAGE_ACL_LEVEL0 + OM_ACL_LEVEL_CYCLES * level - OM_STAGE_ACL_CONTEXT;

      a_level_slot :
      assert property (walk_valid[level] == classified[DELAY-1])
      else $error("level %0d walk valid out of its key's slot", level);
    end
  endgenerate

  a_rule_slot :
  assert property (walk_valid[OM_ACL_LEVELS] == classified[RULE_DELAY-1])
  else $error("rule walk valid out of its key's slot");

  a_keys_after_sweep :
  assert property (classified[RULE_DELAY-1:0] != '0 |-> acl_init_done)
  else $error("classified key in flight during the clearing sweep");

  a_rule_read_has_key :
  assert property (history && acl_rule_read != '0 |-> classified[RULE_DELAY-1])
  else $error("rule banks read without a classified key");

  // one answer per classified key, at a fixed stage, and none for any other slot
  a_one_answer :
  assert property (history |-> (acl_status_s54 != OM_ACL_NONE) == classified[ANSWER_DELAY-1])
  else $error("ACL answer without its classified key, or a classified key without its answer");

  a_rule_only_on_match :
  assert property (acl_status_s54 != OM_ACL_MATCH |-> acl_rule_s54 == '0)
  else $error("rule number %0h with ACL status %0d", acl_rule_s54, acl_status_s54);

  // Each register taken at the falling edge holds its input at the next rising edge, so the
  // logic behind it sees every input in the cycle it comes.
  a_retimed_inputs :
  assert property (settled != 0 |-> &retimed_same)
  else $error("falling-edge register %b differs from its input", ~retimed_same);

  // write ports
  a_word_write_held :
  assert property (acl_word_wr_valid && !acl_word_wr_ready |=> acl_word_wr_valid && $stable(
      acl_word_wr_level
  ))
  else $error("ACL word write moved to another level while stalled");

  // the word port reaches the addressed level alone, and its ready is that level's
  generate
    for (genvar level = 0; level < OM_ACL_LEVELS; level++) begin : g_word_port
      a_word_to_its_level :
      assert property (level_wr_valid[level] ==
                       (acl_word_wr_valid && acl_word_wr_level == 3'(level)))
      else $error("ACL word write for level %0d routed wrongly", level);
    end
  endgenerate

  a_word_ready_of_its_level :
  assert property (acl_word_wr_ready == level_wr_ready[acl_word_wr_level])
  else $error("ACL word port ready is not that of the addressed level");

  a_waiting_after_write :
  assert property ((acl_word_wr_valid && acl_word_wr_ready) || (acl_root_wr_valid && acl_root_wr_ready) ||
                   (acl_rule_wr_valid && acl_rule_wr_ready) |=> acl_write_waiting)
  else $error("write taken but nothing waits");

  // events carry a kind, and their fields are clear when no event is reported
  generate
    for (genvar ram = 0; ram < 10; ram++) begin : g_event
      wire [OM_ERR_INFO_BITS-1:0] info = acl_err_info[OM_ERR_INFO_BITS*ram+:OM_ERR_INFO_BITS];

      a_event_clear :
      assert property (!acl_err_valid[ram] |-> info == '0)
      else $error("RAM %0d event fields set without an event", ram);

      a_scrub_event_kind :
      assert property (acl_err_valid[ram] && info[OM_ERRI_SCRUB_BIT] |->
                       info[OM_ERRI_KIND_MSB:OM_ERRI_KIND_LSB] != OM_ERRK_FORMAT)
      else $error("RAM %0d scrub event of kind format", ram);
    end
  endgenerate

  a_outputs_known :
  assert property (!$isunknown(
      {
        acl_status_s54,
        acl_rule_s54,
        acl_root_wr_ready,
        acl_word_wr_ready,
        acl_rule_wr_ready,
        acl_posted_landed,
        acl_write_waiting,
        acl_scrub_pass,
        acl_err_valid,
        acl_init_done
      }
  ))
  else $error("control output unknown");

  c_match :
  cover property (acl_status_s54 == OM_ACL_MATCH);

  c_poison :
  cover property (acl_status_s54 == OM_ACL_POISON);

  c_full_depth :
  cover property (acl_level_read[OM_ACL_LEVELS-1] && acl_level_read == 8'h80);

endmodule

bind om_acl om_acl_sva u_om_acl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .acl_init_done(acl_init_done),
    .acl_sweep_root(acl_sweep_root),
    .acl_sweep_words(acl_sweep_words),
    .acl_sweep_rows(acl_sweep_rows),
    .acl_scrub_on(acl_scrub_on),
    .acl_classify_s1(acl_classify_s1),
    .acl_valid_s2(acl_valid_s2),
    .walk_valid(walk_valid),
    .acl_tok_root_s2(acl_tok_root_s2),
    .acl_tok_level(acl_tok_level),
    .acl_tok_rule_s47(acl_tok_rule_s47),
    .acl_level_read({
      g_level[7].u_level.level_read_r0,
      g_level[6].u_level.level_read_r0,
      g_level[5].u_level.level_read_r0,
      g_level[4].u_level.level_read_r0,
      g_level[3].u_level.level_read_r0,
      g_level[2].u_level.level_read_r0,
      g_level[1].u_level.level_read_r0,
      g_level[0].u_level.level_read_r0
    }),
    .acl_rule_read(u_rules.rules_bank_read_s47),
    .acl_status_s54(acl_status_s54),
    .acl_rule_s54(acl_rule_s54),
    .acl_word_wr_valid(acl_word_wr_valid),
    .acl_word_wr_ready(acl_word_wr_ready),
    .acl_word_wr_level(acl_word_wr_level),
    .level_wr_valid({
      g_level[7].u_level.level_wr_valid,
      g_level[6].u_level.level_wr_valid,
      g_level[5].u_level.level_wr_valid,
      g_level[4].u_level.level_wr_valid,
      g_level[3].u_level.level_wr_valid,
      g_level[2].u_level.level_wr_valid,
      g_level[1].u_level.level_wr_valid,
      g_level[0].u_level.level_wr_valid
    }),
    .level_wr_ready(level_wr_ready),
    .acl_write_waiting(acl_write_waiting),
    .acl_root_wr_valid(acl_root_wr_valid),
    .acl_root_wr_ready(acl_root_wr_ready),
    .acl_rule_wr_valid(acl_rule_wr_valid),
    .acl_rule_wr_ready(acl_rule_wr_ready),
    .acl_posted_landed(acl_posted_landed),
    .acl_scrub_pass(acl_scrub_pass),
    .acl_err_valid(acl_err_valid),
    .acl_err_info(acl_err_info),
    .retimed_same({
      u_key_fall.fall_out == u_key_fall.fall_in,
      u_cut_fall.fall_out == u_cut_fall.fall_in,
      u_compare_fall.fall_out == u_compare_fall.fall_in,
      u_token_fall.fall_out == u_token_fall.fall_in,
      {u_root_fall.fall_out, u_word_fall.fall_out, u_rule_fall.fall_out} ==
          {u_root_fall.fall_in, u_word_fall.fall_in, u_rule_fall.fall_in},
      u_interval_fall.fall_out == u_interval_fall.fall_in
    })
);
