module om_acl_level_sva #(
    parameter LEVEL = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        level_tok,
    input logic        level_read_r0,
    input logic        level_valid_r0,
    input logic        level_poison_r0,
    input logic        level_pending_r0,
    input logic [ 2:0] level_level_r0,
    input logic        level_block_r0,
    input logic [15:0] level_banks_r0,
    input logic        level_valid_r5,
    input logic        level_poison_r5,
    input logic        level_pending_r5,
    input logic [ 2:0] level_level_r5,
    input logic        level_block_r5,
    input logic [15:0] level_banks_r5,
    input logic        level_lookup_event_r4,
    input logic        level_read_r4,
    input logic        level_err_valid,
    input logic [33:0] level_err_info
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

  logic [2:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= '0;
    else if (settled != 3'h7) settled <= settled + 3'd1;
  end

  wire history = settled > 3'd5;

  // the walk state a level receives
  a_state_shape :
  assert property (!(level_pending_r0 && level_block_r0) &&
                   (!level_poison_r0 || (!level_pending_r0 && !level_block_r0)) &&
                   (level_valid_r0 || (!level_poison_r0 && !level_pending_r0 && !level_block_r0)))
  else
    $error(
        "level %0d: walk state pending %b, block %b, poison %b, valid %b",
        LEVEL,
        level_pending_r0,
        level_block_r0,
        level_poison_r0,
        level_valid_r0
    );

  a_pending_ahead :
  assert property (level_pending_r0 |-> int'(level_level_r0) >= LEVEL)
  else
    $error(
        "level %0d: walk waits for a word at level %0d, which it has passed", LEVEL, level_level_r0
    );

  a_block_run :
  assert property (level_block_r0 |-> level_banks_r0 != '0 &&
                   ((level_banks_r0 + (level_banks_r0 & -level_banks_r0)) & level_banks_r0) == '0)
  else $error("level %0d: block banks %04h are not one run", LEVEL, level_banks_r0);

  // a read only for a walk whose next word is here, and never beside a token
  a_read_decision :
  assert property (level_read_r0 == (level_valid_r0 && !level_poison_r0 && level_pending_r0 &&
                                     level_level_r0 == 3'(LEVEL)))
  else $error("level %0d: read decision wrong", LEVEL);

  a_token_alone :
  assert property (level_tok |-> !level_read_r0)
  else $error("level %0d: token beside a read", LEVEL);

  // five stages per level, and a walk that read here waits for nothing at this level again
  a_state_timing :
  assert property (history |-> level_valid_r5 == $past(level_valid_r0, 5))
  else $error("level %0d: walk state not five stages on", LEVEL);

  a_poison_kept :
  assert property (history && $past(level_poison_r0, 5) |-> level_poison_r5)
  else $error("level %0d: poison dropped", LEVEL);

  a_moves_on :
  assert property (history && $past(
      level_read_r0, 5
  ) && level_pending_r5 |-> level_level_r5 == 3'(LEVEL + 1) && LEVEL < OM_ACL_LEVELS - 1)
  else $error("level %0d: walk left pending at level %0d", LEVEL, level_level_r5);

  a_untouched_without_read :
  assert property (history && !$past(
      level_read_r0, 5
  ) |-> level_pending_r5 == $past(
      level_pending_r0, 5
  ) && level_block_r5 == $past(
      level_block_r0, 5
  ) && (!level_block_r5 || level_banks_r5 == $past(
      level_banks_r0, 5
  )) && (!level_pending_r5 || level_level_r5 == $past(
      level_level_r0, 5
  )))
  else $error("level %0d: walk state changed without a read", LEVEL);

  // a lookup's event only for a read, and it goes ahead of the scrubber's
  a_event_has_read :
  assert property (level_lookup_event_r4 |-> level_read_r4)
  else $error("level %0d: lookup event without a read", LEVEL);

  a_lookup_event_out :
  assert property (level_lookup_event_r4 |=> level_err_valid && !level_err_info[OM_ERRI_SCRUB_BIT])
  else $error("level %0d: lookup event not reported", LEVEL);

endmodule

bind om_acl_level om_acl_level_sva #(
    .LEVEL(LEVEL)
) u_om_acl_level_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .level_tok            (level_tok),
    .level_read_r0        (level_read_r0),
    .level_valid_r0       (level_valid_r0),
    .level_poison_r0      (level_poison_r0),
    .level_pending_r0     (level_pending_r0),
    .level_level_r0       (level_level_r0),
    .level_block_r0       (level_block_r0),
    .level_banks_r0       (level_banks_r0),
    .level_valid_r5       (level_valid_r5),
    .level_poison_r5      (level_poison_r5),
    .level_pending_r5     (level_pending_r5),
    .level_level_r5       (level_level_r5),
    .level_block_r5       (level_block_r5),
    .level_banks_r5       (level_banks_r5),
    .level_lookup_event_r4(level_lookup_event_r4),
    .level_read_r4        (level_read_r4),
    .level_err_valid      (level_err_valid),
    .level_err_info       (level_err_info)
);
