module om_eng_sva #(
    parameter       TILE_BITS     = 4,
    parameter       WORD_BITS     = 10,
    parameter [2:0] WALK_DONE     = 3'd0,
    parameter [2:0] WALK_WORD     = 3'd1,
    parameter [2:0] WALK_SLOT     = 3'd2,
    parameter [2:0] WALK_CONT     = 3'd3,
    parameter [2:0] WALK_ROOT_ERR = 3'd4
) (
    input         clk,
    input         rst_n,
    input         eng_valid_s8,
    input [  7:0] eng_req_valid,
    input [111:0] eng_req_ptr,
    input [  7:0] eng_fmt_err,
    input         eng_hit_s48,
    input [  7:0] eng_len_s48,
    input         eng_poison_s48,
    input [  8:0] walk_valid,
    input [  8:0] walk_poison,
    input [  8:0] walk_hit,
    input [ 71:0] walk_len,
    input [179:0] walk_result,
    input [ 23:0] walk_kind,
    input [ 23:0] walk_start
);

  localparam LEVELS = 8;
  localparam LEVEL_CYCLES = 5;
  localparam WALK_CYCLES = LEVELS * LEVEL_CYCLES;
  localparam [4:0] TILE_LIMIT = 1 << TILE_BITS;
  localparam [10:0] WORD_LIMIT = 1 << WORD_BITS;

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire in_reset = !rst_n || !reset_seen;

  default disable iff (in_reset); last_answer_is_zero :
  assert property (walk_valid[LEVELS] && !walk_hit[LEVELS] |-> walk_len[8*LEVELS+:8] == '0 &&
                   walk_result[20*LEVELS+:20] == '0)
  else $error("engine result carries a length or result without a hit");

  // result timing
  result_follows_lookup :
  assert property (eng_valid_s8 |-> ##WALK_CYCLES walk_valid[LEVELS])
  else $error("lookup lost between s8 and s48");

  no_result_from_bubble :
  assert property (!eng_valid_s8 |-> ##WALK_CYCLES !walk_valid[LEVELS])
  else $error("s48 valid without a lookup at s8");

  hit_not_poisoned :
  assert property (eng_hit_s48 |-> !eng_poison_s48 && eng_len_s48 <= 8'd128)
  else $error("hit with poison or with length %0d", eng_len_s48);

  controls_known :
  assert property (!$isunknown({eng_req_valid, eng_fmt_err, eng_hit_s48, eng_poison_s48}))
  else $error("engine control output unknown");

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : step
      localparam [LEVELS-1:0] REACHED = (2 << level) - 1;
      wire [ 2:0] kind = walk_kind[3*level+:3];
      wire [ 2:0] start = walk_start[3*level+:3];
      wire [13:0] ptr = eng_req_ptr[14*level+:14];

      // a read only for a walk that has started and is still live
      request_from_active_walk :
      assert property (eng_req_valid[level] |-> walk_valid[level] && !walk_poison[level] && REACHED[start] &&
                       (kind == WALK_WORD || kind == WALK_SLOT || kind == WALK_CONT))
      else $error("level %0d read without an active walk", level);

      request_in_range :
      assert property (eng_req_valid[level] |-> {1'b0, ptr[13:10]} < TILE_LIMIT && {1'b0, ptr[9:0]} < WORD_LIMIT)
      else $error("level %0d read of pointer %h out of range", level, ptr);

      // a walk that reaches its start level reads there, unless its root is malformed
      start_level_read :
      assert property (walk_valid[level] && start == level && (kind == WALK_WORD || kind == WALK_SLOT) |->
                       eng_req_valid[level])
      else $error("level %0d walk did not read at its start level", level);

      poison_is_sticky :
      assert property (walk_valid[level] && walk_poison[level] |-> ##LEVEL_CYCLES
                       walk_valid[level+1] && walk_poison[level+1])
      else $error("poison lost after level %0d", level);

      poisoned_walk_is_done :
      assert property (walk_valid[level] && walk_poison[level] |-> kind == WALK_DONE)
      else $error("poisoned walk still live at level %0d", level);

      // poison and an answer only ride on a live walk, and no answer carries a length or result
      poison_only_when_valid :
      assert property (walk_poison[level] |-> walk_valid[level])
      else $error("level %0d poison without a walk", level);

      no_answer_is_zero :
      assert property (walk_valid[level] && !walk_hit[level] |-> walk_len[8*level+:8] == '0 &&
                       walk_result[20*level+:20] == '0)
      else $error("level %0d carries a length or result without a hit", level);

      format_error_poisons :
      assert property (eng_fmt_err[level] |-> walk_valid[level+1] && walk_poison[level+1])
      else $error("level %0d format error did not poison the walk", level);

      if (level < LEVELS - 1) begin : more
        done_stays_done :
        assert property (walk_valid[level] && kind == WALK_DONE |-> ##LEVEL_CYCLES
                         walk_kind[3*(level+1)+:3] == WALK_DONE)
        else $error("finished walk restarted after level %0d", level);

        start_level_kept :
        assert property (walk_valid[level+1] |-> walk_start[3*(level+1)+:3] == $past(
            walk_start[3*level+:3], LEVEL_CYCLES
        ))
        else $error("start level changed after level %0d", level);

        root_error_reported :
        assert property (walk_valid[level] && kind == WALK_ROOT_ERR && start == level |-> ##LEVEL_CYCLES
                         eng_fmt_err[level])
        else $error("malformed root at level %0d not reported", level);
      end
    end
  endgenerate

endmodule

bind om_eng om_eng_sva #(
    .TILE_BITS    (TILE_BITS),
    .WORD_BITS    (WORD_BITS),
    .WALK_DONE    (WALK_DONE),
    .WALK_WORD    (WALK_WORD),
    .WALK_SLOT    (WALK_SLOT),
    .WALK_CONT    (WALK_CONT),
    .WALK_ROOT_ERR(WALK_ROOT_ERR)
) u_om_eng_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .eng_valid_s8  (eng_valid_s8),
    .eng_req_valid (eng_req_valid),
    .eng_req_ptr   (eng_req_ptr),
    .eng_fmt_err   (eng_fmt_err),
    .eng_hit_s48   (eng_hit_s48),
    .eng_len_s48   (eng_len_s48),
    .eng_poison_s48(eng_poison_s48),
    .walk_valid    (walk_valid),
    .walk_poison   (walk_poison),
    .walk_hit      (walk_hit),
    .walk_len      (walk_len),
    .walk_result   (walk_result),
    .walk_kind     (walk_kind),
    .walk_start    (walk_start)
);
