module om_res_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         res_valid_s48,
    input logic [ 15:0] res_tag_s48,
    input logic [  3:0] res_eng_hit_s48,
    input logic [ 31:0] res_eng_len_s48,
    input logic [ 79:0] res_eng_result_s48,
    input logic [  3:0] res_eng_poison_s48,
    input logic         res_bin_hit_s48,
    input logic         res_dir_poison_s48,
    input logic         res_def_valid_s48,
    input logic [  7:0] res_def_len_s48,
    input logic [ 19:0] res_def_result_s48,
    input logic         res_spt_hit_s48,
    input logic [  7:0] res_spt_len_s48,
    input logic [ 19:0] res_spt_result_s48,
    input logic         res_vdef_valid_s48,
    input logic [ 19:0] res_vdef_result_s48,
    input logic         res_vdef_poison_s48,
    input logic         res_urpf_s48,
    input logic         res_source_s48,
    input logic         res_allow_default_s48,
    input logic [ 19:0] res_discard_lo,
    input logic [ 19:0] res_discard_hi,
    input logic         res_ecmp_enable,
    input logic [  7:0] res_ecmp_base,
    input logic         res_ecmp_lookup_s49,
    input logic [ 11:0] res_ecmp_group_s49,
    input logic         res_ecmp_valid_s54,
    input logic         res_ecmp_poison_s54,
    input logic         res_ecmp_empty_s54,
    input logic [ 19:0] res_ecmp_member_s54,
    input logic         res_acl_classify_s54,
    input logic [  1:0] res_acl_status_s54,
    input logic [ 15:0] res_acl_rule_s54,
    input logic         res_valid_s49,
    input logic         res_valid_s50,
    input logic         res_push_s54,
    input logic [111:0] res_push_data,
    input logic         res_fifo_push,
    input logic         res_fifo_full,
    input logic         res_fifo_empty,
    input logic [  6:0] res_fifo_count,
    input logic [  6:0] res_fifo_upper_count,
    input logic         m_res_tvalid,
    input logic         m_res_tready,
    input logic [111:0] m_res_tdata,
    input logic         res_credit_return,
    input logic         res_empty,
    input logic         res_cnt_lookup,
    input logic         res_cnt_hit,
    input logic         res_cnt_miss,
    input logic         res_cnt_poison,
    input logic         res_cnt_spt,
    input logic         res_cnt_urpf_checked,
    input logic         res_cnt_urpf_fail,
    input logic         res_cnt_urpf_unknown,
    input logic         res_cnt_resolved,
    input logic         res_cnt_empty,
    input logic         res_cnt_acl_classified,
    input logic         res_cnt_acl_match,
    input logic         res_cnt_acl_no_match,
    input logic         res_cnt_acl_poison
);

  `include "om_defs.vh"
  `include "om_acl_defs.vh"

  localparam BOARD_BITS = 7;
  localparam BOARD_DEPTH = 1 << BOARD_BITS;
  localparam ASK = OM_STAGE_GROUP_READ;
  localparam MERGE = ASK + 1;
  localparam PUSH = OM_STAGE_MEMBER_DONE;
  localparam STORED_BITS = OM_RES_RULE_MSB + 1;

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  // set at the first clock edge of the simulation
  logic edge_seen;

  initial edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // an unknown reset counts as reset, so an edge before the bench drives it checks nothing
  wire in_reset;

  assign in_reset = (rst_n !== 1'b1) || !reset_seen;

  default disable iff (in_reset);

  // resolution as the specification orders it
  typedef struct packed {
    logic        from_spt;
    logic [1:0]  status;
    logic [7:0]  len;
    logic [19:0] result;
  } answer_t;

  answer_t expected_s48;
  answer_t expected_s49;
  answer_t expected_s50;
  logic [15:0] tag_s49;
  logic [15:0] tag_s50;
  logic valid_s49;
  logic valid_s50;
  logic urpf_s49;
  logic urpf_s50;
  logic source_s49;
  logic source_s50;
  logic allow_default_s49;

  always_comb begin
    logic        found;
    logic [ 7:0] best_len;
    logic [19:0] best_result;

    found = 1'b0;
    best_len = 8'd0;
    best_result = 20'd0;
    expected_s48 = '0;
    if (res_bin_hit_s48) begin
      for (int e = 0; e < OM_ENGINES; e++) begin
        if (res_eng_hit_s48[e] && (!found || res_eng_len_s48[8*e+:8] > best_len)) begin
          found = 1'b1;
          best_len = res_eng_len_s48[8*e+:8];
          best_result = res_eng_result_s48[20*e+:20];
        end
      end
      if (res_def_valid_s48 && (!found || res_def_len_s48 > best_len)) begin
        found = 1'b1;
        best_len = res_def_len_s48;
        best_result = res_def_result_s48;
      end
    end else if (res_spt_hit_s48) begin
      found = 1'b1;
      best_len = res_spt_len_s48;
      best_result = res_spt_result_s48;
      expected_s48.from_spt = 1'b1;
    end
    if (!found && res_vdef_valid_s48) begin
      found = 1'b1;
      best_len = 8'd0;
      best_result = res_vdef_result_s48;
    end
    if (res_dir_poison_s48 || res_vdef_poison_s48 || (|res_eng_poison_s48)) begin
      expected_s48.status   = OM_STATUS_POISON;
      expected_s48.from_spt = 1'b0;
    end else if (found) begin
      expected_s48.status = OM_STATUS_HIT;
      expected_s48.len = best_len;
      expected_s48.result = best_result;
    end else begin
      expected_s48.status = OM_STATUS_MISS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s49 <= 1'b0;
      valid_s50 <= 1'b0;
    end else begin
      valid_s49 <= res_valid_s48;
      valid_s50 <= valid_s49;
    end
  end

  always_ff @(posedge clk) begin
    expected_s49 <= expected_s48;
    expected_s50 <= expected_s49;
    tag_s49 <= res_tag_s48;
    tag_s50 <= tag_s49;
    urpf_s49 <= res_urpf_s48;
    urpf_s50 <= urpf_s49;
    source_s49 <= res_source_s48;
    source_s50 <= source_s49;
    allow_default_s49 <= res_allow_default_s48;
  end

  // the window, with the register values of the stage-49 cycle
  logic ask_s49;

  assign ask_s49 = valid_s49 && !source_s49 && res_ecmp_enable && expected_s49.status == OM_STATUS_HIT &&
      expected_s49.result[OM_RESULT_BITS-1:OM_GROUP_NUM_BITS] == res_ecmp_base;

  a_window :
  assert property (res_ecmp_lookup_s49 == ask_s49)
  else
    $error(
        "group request %0b, expected %0b: status %0d result %h window %0b/%h",
        res_ecmp_lookup_s49,
        ask_s49,
        expected_s49.status,
        expected_s49.result,
        res_ecmp_enable,
        res_ecmp_base
    );

  a_group_number :
  assert property (ask_s49 |-> res_ecmp_group_s49 == expected_s49.result[OM_GROUP_NUM_BITS-1:0])
  else $error("group %h requested for result %h", res_ecmp_group_s49, expected_s49.result);

  a_source_never_asks :
  assert property (valid_s49 && source_s49 |-> !res_ecmp_lookup_s49)
  else $error("source half asked for a group");

  a_idle_never_asks :
  assert property (!valid_s49 |-> !res_ecmp_lookup_s49)
  else $error("group asked for in a stage without a lookup");

  // loose uRPF verdict of a source answer
  function automatic logic [1:0] verdict_of(logic [1:0] status, logic [7:0] len,
                                            logic [19:0] result, logic allow_default,
                                            logic [19:0] lo, logic [19:0] hi);
    if (status == OM_STATUS_POISON) return OM_VERDICT_UNKNOWN;
    if (status == OM_STATUS_HIT && !(result >= lo && result <= hi) && (len != 8'd0 || allow_default))
      return OM_VERDICT_PASS;
    return OM_VERDICT_FAIL;
  endfunction

  // the destination half in stage 50, with the source answer in stage 49 behind it
  logic        key_s50;
  logic [ 1:0] verdict_s50;
  logic [79:0] word_s50;

  assign key_s50 = valid_s50 && !source_s50;
  assign verdict_s50 = verdict_of(
      expected_s49.status,
      expected_s49.len,
      expected_s49.result,
      allow_default_s49,
      res_discard_lo,
      res_discard_hi
  );
  assign word_s50 = {
    urpf_s50 ? {verdict_s50, expected_s49.status, expected_s49.len, expected_s49.result} : 32'd0,
    tag_s50,
    2'b00,
    expected_s50.status,
    expected_s50.len,
    expected_s50.result
  };

  a_pipeline_valid :
  assert property (res_valid_s49 == valid_s49 && res_valid_s50 == valid_s50)
  else $error("result stage valid lost or invented");

  // the bench or the intake must send each source half right behind its destination half
  a_pair_source_follows :
  assert property (valid_s50 && urpf_s50 && !source_s50 |-> valid_s49 && urpf_s49 && source_s49)
  else $error("destination half with uRPF in stage 50 without its source half in stage 49");

  a_pair_destination_leads :
  assert property (valid_s49 && source_s49 |-> valid_s50 && urpf_s50 && !source_s50 && urpf_s49)
  else $error("source half in stage 49 without its destination half in stage 50");

  // stages 50 to 54 of the reference, one result per key
  logic        key_at     [MERGE+1:PUSH];
  logic        ask_at     [  MERGE:PUSH];
  logic        from_spt_at[MERGE+1:PUSH];
  logic [79:0] word_at    [MERGE+1:PUSH];
  logic [11:0] group_at   [  MERGE:PUSH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = MERGE; stage <= PUSH; stage++) ask_at[stage] <= 1'b0;
      for (int stage = MERGE + 1; stage <= PUSH; stage++) key_at[stage] <= 1'b0;
    end else begin
      ask_at[MERGE]   <= ask_s49;
      key_at[MERGE+1] <= key_s50;
      for (int stage = MERGE + 1; stage <= PUSH; stage++) ask_at[stage] <= ask_at[stage-1];
      for (int stage = MERGE + 2; stage <= PUSH; stage++) key_at[stage] <= key_at[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    group_at[MERGE] <= expected_s49.result[OM_GROUP_NUM_BITS-1:0];
    from_spt_at[MERGE+1] <= expected_s50.from_spt;
    word_at[MERGE+1] <= word_s50;
    for (int stage = MERGE + 1; stage <= PUSH; stage++) group_at[stage] <= group_at[stage-1];
    for (int stage = MERGE + 2; stage <= PUSH; stage++) begin
      from_spt_at[stage] <= from_spt_at[stage-1];
      word_at[stage] <= word_at[stage-1];
    end
  end

  // the member answer comes for exactly the lookups that asked five cycles before
  a_member_answer_on_time :
  assert property (res_ecmp_valid_s54 == ask_at[PUSH])
  else
    $error(
        "member answer valid %0b in stage %0d, request at stage %0d was %0b",
        res_ecmp_valid_s54,
        PUSH,
        ASK,
        ask_at[PUSH]
    );

  a_asks_only_destination :
  assert property (ask_at[PUSH] |-> key_at[PUSH])
  else $error("a resolved result in stage %0d without its key", PUSH);

  // the outcome table of the specification
  logic [STORED_BITS-1:0] final_s54;
  logic [            1:0] final_status;
  logic                   final_resolved;

  always_comb begin
    final_s54 = {32'd0, word_at[PUSH]};
    if (res_acl_classify_s54) begin
      final_s54[OM_RES_ACL_STATUS_MSB:OM_RES_ACL_STATUS_LSB] = res_acl_status_s54;
      if (res_acl_status_s54 == OM_ACL_MATCH)
        final_s54[OM_RES_RULE_MSB:OM_RES_RULE_LSB] = res_acl_rule_s54;
    end
    if (ask_at[PUSH]) begin
      if (res_ecmp_poison_s54) begin
        final_s54[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB] = OM_STATUS_POISON;
        final_s54[OM_RES_LEN_MSB:OM_RES_LEN_LSB] = '0;
        final_s54[OM_RES_RESULT_MSB:OM_RES_RESULT_LSB] = '0;
      end else if (res_ecmp_empty_s54) begin
        final_s54[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB] = OM_STATUS_EMPTY;
        final_s54[OM_RES_RESULT_MSB:OM_RES_RESULT_LSB] = '0;
        final_s54[OM_RES_GROUP_MSB:OM_RES_GROUP_LSB]   = group_at[PUSH];
      end else begin
        final_s54[OM_RES_RESULT_MSB:OM_RES_RESULT_LSB] = res_ecmp_member_s54;
        final_s54[OM_RES_RESOLVED_BIT] = 1'b1;
        final_s54[OM_RES_GROUP_MSB:OM_RES_GROUP_LSB] = group_at[PUSH];
      end
    end
  end

  assign final_status   = final_s54[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB];
  assign final_resolved = final_s54[OM_RES_RESOLVED_BIT];

  a_push_per_key :
  assert property (res_push_s54 == key_at[PUSH])
  else $error("push in stage %0d differs from a destination half there", PUSH);

  a_fifo_push_is_key :
  assert property (res_fifo_push |-> key_at[PUSH])
  else $error("FIFO pushed without a destination half in stage %0d", PUSH);

  a_pushed_word :
  assert property (key_at[PUSH] |-> res_push_data == final_s54)
  else $error("pushed result %h, expected %h", $sampled(res_push_data), $sampled(final_s54));

  a_source_fields_kept :
  assert property (key_at[PUSH] |-> res_push_data[OM_RES_VERDICT_MSB:OM_RES_SRC_RESULT_LSB] ==
                   word_at[PUSH][OM_RES_VERDICT_MSB:OM_RES_SRC_RESULT_LSB])
  else $error("source fields changed on the way to the push");

  a_no_urpf_zero :
  assert property (key_s50 && !urpf_s50 |-> word_s50[OM_RES_VERDICT_MSB:OM_RES_SRC_RESULT_LSB] == '0)
  else $error("source fields of a key without uRPF not zero");

  // counter strobes, one per key, with the status that is pushed
  a_count_lookup :
  assert property (res_cnt_lookup == key_at[PUSH])
  else $error("lookup count strobe differs from a result");

  a_count_status :
  assert property (res_cnt_lookup ? $onehot(
      {res_cnt_hit, res_cnt_miss, res_cnt_poison, res_cnt_empty}
  ) : !(res_cnt_hit || res_cnt_miss || res_cnt_poison || res_cnt_empty || res_cnt_spt ||
        res_cnt_resolved))
  else $error("status count strobes wrong");

  a_count_status_value :
  assert property (key_at[PUSH] |-> res_cnt_hit == (final_status == OM_STATUS_HIT) &&
                   res_cnt_poison == (final_status == OM_STATUS_POISON) &&
                   res_cnt_empty == (final_status == OM_STATUS_EMPTY) &&
                   res_cnt_resolved == final_resolved)
  else $error("status count strobes differ from the pushed result");

  a_count_spt :
  assert property (key_at[PUSH] |-> res_cnt_spt == (from_spt_at[PUSH] &&
      (final_status == OM_STATUS_HIT || final_status == OM_STATUS_EMPTY)))
  else $error("short-prefix answer count strobe wrong");

  logic [1:0] verdict_s54;

  assign verdict_s54 = word_at[PUSH][OM_RES_VERDICT_MSB:OM_RES_VERDICT_LSB];

  a_count_urpf :
  assert property (res_cnt_urpf_checked == (key_at[PUSH] && verdict_s54 != OM_VERDICT_NONE) &&
                   res_cnt_urpf_fail == (key_at[PUSH] && verdict_s54 == OM_VERDICT_FAIL) &&
                   res_cnt_urpf_unknown == (key_at[PUSH] && verdict_s54 == OM_VERDICT_UNKNOWN))
  else
    $error(
        "uRPF count strobes %b%b%b wrong",
        res_cnt_urpf_checked,
        res_cnt_urpf_fail,
        res_cnt_urpf_unknown
    );

  // one ACL answer for each classified key, in the stage of its push, and none elsewhere
  wire [1:0] acl_final_s54 = final_s54[OM_RES_ACL_STATUS_MSB:OM_RES_ACL_STATUS_LSB];

  a_acl_request_with_key :
  assert property (res_acl_classify_s54 |-> key_at[PUSH])
  else $error("classify request at stage %0d without a key", PUSH);

  a_acl_answer_per_request :
  assert property ((res_acl_status_s54 != OM_ACL_NONE) == res_acl_classify_s54)
  else
    $error(
        "ACL status %0d at stage %0d, classify request %0b",
        res_acl_status_s54,
        PUSH,
        res_acl_classify_s54
    );

  a_acl_rule_only_on_match :
  assert property (res_acl_status_s54 != OM_ACL_MATCH |-> res_acl_rule_s54 == '0)
  else $error("ACL rule number %0d without a match", res_acl_rule_s54);

  a_acl_counts :
  assert property (res_cnt_acl_classified == (key_at[PUSH] && acl_final_s54 != OM_ACL_NONE) &&
                   res_cnt_acl_match == (key_at[PUSH] && acl_final_s54 == OM_ACL_MATCH) &&
                   res_cnt_acl_no_match == (key_at[PUSH] && acl_final_s54 == OM_ACL_NO_MATCH) &&
                   res_cnt_acl_poison == (key_at[PUSH] && acl_final_s54 == OM_ACL_POISON))
  else
    $error(
        "ACL count strobes %b%b%b%b wrong",
        res_cnt_acl_classified,
        res_cnt_acl_match,
        res_cnt_acl_no_match,
        res_cnt_acl_poison
    );

  // the verdict judged with the range of the cycle in which the source half is in stage 49
  a_verdict :
  assert property (key_s50 && urpf_s50 |-> word_s50[OM_RES_VERDICT_MSB:OM_RES_VERDICT_LSB] ==
                   verdict_s50 && verdict_s50 != OM_VERDICT_NONE)
  else $error("verdict of a key with uRPF missing");

  // results leave in key order, each once
  logic [STORED_BITS-1:0] board       [0:BOARD_DEPTH-1];
  logic                   board_urpf  [0:BOARD_DEPTH-1];
  logic [ BOARD_BITS-1:0] board_head;
  logic [ BOARD_BITS-1:0] board_tail;
  logic [   BOARD_BITS:0] board_count;
  logic                   transfer;
  logic [   BOARD_BITS:0] carried;

  assign transfer = m_res_tvalid && m_res_tready;

  always_comb begin
    carried = (BOARD_BITS + 1)'(valid_s49 && !source_s49) + (BOARD_BITS + 1)'(key_s50);
    for (int stage = MERGE + 1; stage <= PUSH; stage++) carried += (BOARD_BITS + 1)'(key_at[stage]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      board_head  <= '0;
      board_tail  <= '0;
      board_count <= '0;
    end else begin
      if (key_at[PUSH]) board_tail <= board_tail + 1'b1;
      if (transfer) board_head <= board_head + 1'b1;
      board_count <= board_count + (BOARD_BITS + 1)'(key_at[PUSH]) - (BOARD_BITS + 1)'(transfer);
    end
  end

  always_ff @(posedge clk) begin
    if (key_at[PUSH]) begin
      board[board_tail] <= final_s54;
      board_urpf[board_tail] <= word_at[PUSH][OM_RES_VERDICT_MSB:OM_RES_VERDICT_LSB] != OM_VERDICT_NONE;
    end
  end

  a_transfer_has_result :
  assert property (transfer |-> board_count != 0)
  else $error("result transferred with none pushed");

  a_transfer_in_order :
  assert property (transfer |-> m_res_tdata == board[board_head])
  else
    $error(
        "result %h leaves out of order, expected %h",
        $sampled(
            m_res_tdata
        ),
        $sampled(
            board[board_head]
        )
    );

  a_transfer_no_urpf_zero :
  assert property (transfer && board_count != 0 && !board_urpf[board_head] |->
                   m_res_tdata[OM_RES_VERDICT_MSB:OM_RES_SRC_RESULT_LSB] == '0)
  else $error("result %h of a key without uRPF has source fields", m_res_tdata);

  // a key holds its credit from intake to the transfer, and its source half holds none
  a_within_credits :
  assert property (board_count + carried <= (BOARD_BITS + 1)'(OM_RESULT_CREDITS))
  else $error("more keys in flight than result credits");

  a_fifo_no_overflow :
  assert property (res_fifo_push |-> !res_fifo_full)
  else $error("result pushed into a full FIFO");

  a_fifos_together :
  assert property (res_fifo_upper_count == res_fifo_count)
  else $error("upper field FIFO out of step with the result FIFO");

  a_bypass :
  assert property (key_at[PUSH] && res_fifo_empty && (!m_res_tvalid || m_res_tready) |=>
      m_res_tvalid && m_res_tdata == $past(
      final_s54
  ))
  else $error("result not presented the cycle after stage %0d with the path free", PUSH);

  // stream rules
  a_tvalid_held :
  assert property (m_res_tvalid && !m_res_tready |=> m_res_tvalid && $stable(m_res_tdata))
  else $error("result tvalid dropped or tdata changed before the transfer");

  a_credit_on_transfer :
  assert property (res_credit_return == transfer)
  else $error("credit return differs from a result transfer");

  // zero fields, index 0 unless a hit, length 0 on a miss or poison, group only when resolved
  // or empty, and the resolved bit only on a hit
  logic [1:0] out_status;

  assign out_status = m_res_tdata[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB];

  a_result_format :
  assert property (m_res_tvalid |-> m_res_tdata[OM_RES_RESOLVED_BIT+1] == 1'b0 &&
      m_res_tdata[OM_RES_RULE_LSB-1:OM_RES_ACL_STATUS_MSB+1] == '0 &&
      (m_res_tdata[OM_RES_ACL_STATUS_MSB:OM_RES_ACL_STATUS_LSB] == OM_ACL_MATCH ||
       m_res_tdata[OM_RES_RULE_MSB:OM_RES_RULE_LSB] == '0) &&
      (out_status == OM_STATUS_HIT || m_res_tdata[OM_RES_RESULT_MSB:OM_RES_RESULT_LSB] == '0) &&
      (out_status == OM_STATUS_HIT || out_status == OM_STATUS_EMPTY ||
       m_res_tdata[OM_RES_LEN_MSB:OM_RES_LEN_LSB] == '0) &&
      (!m_res_tdata[OM_RES_RESOLVED_BIT] || out_status == OM_STATUS_HIT) &&
      (m_res_tdata[OM_RES_RESOLVED_BIT] || out_status == OM_STATUS_EMPTY ||
       m_res_tdata[OM_RES_GROUP_MSB:OM_RES_GROUP_LSB] == '0))
  else $error("result word %h malformed", m_res_tdata);

  a_result_source_format :
  assert property (m_res_tvalid |-> (m_res_tdata[OM_RES_VERDICT_MSB:OM_RES_VERDICT_LSB] == OM_VERDICT_NONE ?
      m_res_tdata[OM_RES_SRC_STATUS_MSB:OM_RES_SRC_RESULT_LSB] == '0 :
      m_res_tdata[OM_RES_SRC_STATUS_MSB:OM_RES_SRC_STATUS_LSB] != OM_STATUS_EMPTY &&
      (m_res_tdata[OM_RES_SRC_STATUS_MSB:OM_RES_SRC_STATUS_LSB] == OM_STATUS_HIT ||
       m_res_tdata[OM_RES_SRC_LEN_MSB:OM_RES_SRC_RESULT_LSB] == '0) &&
      ((m_res_tdata[OM_RES_SRC_STATUS_MSB:OM_RES_SRC_STATUS_LSB] == OM_STATUS_POISON) ==
       (m_res_tdata[OM_RES_VERDICT_MSB:OM_RES_VERDICT_LSB] == OM_VERDICT_UNKNOWN)) &&
      (m_res_tdata[OM_RES_SRC_STATUS_MSB:OM_RES_SRC_STATUS_LSB] != OM_STATUS_MISS ||
       m_res_tdata[OM_RES_VERDICT_MSB:OM_RES_VERDICT_LSB] == OM_VERDICT_FAIL)))
  else $error("source fields of result word %h malformed", m_res_tdata);

  logic carried_busy;

  always_comb begin
    carried_busy = 1'b0;
    for (int stage = MERGE + 1; stage <= PUSH; stage++) carried_busy |= key_at[stage];
  end

  a_empty :
  assert property (res_empty == (!res_valid_s49 && !res_valid_s50 && !carried_busy && board_count == 0))
  else $error("empty flag wrong with %0d results held", board_count);

  a_known :
  assert property (!$isunknown(
      {
        m_res_tvalid,
        res_credit_return,
        res_empty,
        res_ecmp_lookup_s49,
        res_cnt_lookup,
        res_cnt_hit,
        res_cnt_miss,
        res_cnt_poison,
        res_cnt_spt,
        res_cnt_urpf_checked,
        res_cnt_urpf_fail,
        res_cnt_urpf_unknown,
        res_cnt_resolved,
        res_cnt_empty,
        res_acl_classify_s54,
        res_cnt_acl_classified,
        res_cnt_acl_match,
        res_cnt_acl_no_match,
        res_cnt_acl_poison
      }
  ) && (!m_res_tvalid || !$isunknown(
      m_res_tdata
  )) && (!res_ecmp_lookup_s49 || !$isunknown(
      res_ecmp_group_s49
  )))
  else $error("result control or data unknown");

  a_window_known :
  assert property (valid_s49 && !source_s49 |-> !$isunknown({res_ecmp_enable, res_ecmp_base}))
  else $error("window register unknown at stage %0d", ASK);

  a_member_answer_known :
  assert property (ask_at[PUSH] |-> !$isunknown(
      {res_ecmp_valid_s54, res_ecmp_poison_s54, res_ecmp_empty_s54}
  ) && (res_ecmp_poison_s54 || res_ecmp_empty_s54 || !$isunknown(
      res_ecmp_member_s54
  )))
  else $error("member answer unknown");

  // from the second clock edge on: a random start state has no falling reset edge, so the
  // asynchronous reset takes hold in simulation only at the first clock edge
  a_no_result_in_reset :
  assert property (disable iff (1'b0) !rst_n && edge_seen |-> !m_res_tvalid && !res_credit_return &&
                   !res_ecmp_lookup_s49)
  else $error("result valid or group request in reset");

endmodule

bind om_res om_res_sva u_om_res_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .res_valid_s48         (res_valid_s48),
    .res_tag_s48           (res_tag_s48),
    .res_eng_hit_s48       (res_eng_hit_s48),
    .res_eng_len_s48       (res_eng_len_s48),
    .res_eng_result_s48    (res_eng_result_s48),
    .res_eng_poison_s48    (res_eng_poison_s48),
    .res_bin_hit_s48       (res_bin_hit_s48),
    .res_dir_poison_s48    (res_dir_poison_s48),
    .res_def_valid_s48     (res_def_valid_s48),
    .res_def_len_s48       (res_def_len_s48),
    .res_def_result_s48    (res_def_result_s48),
    .res_spt_hit_s48       (res_spt_hit_s48),
    .res_spt_len_s48       (res_spt_len_s48),
    .res_spt_result_s48    (res_spt_result_s48),
    .res_vdef_valid_s48    (res_vdef_valid_s48),
    .res_vdef_result_s48   (res_vdef_result_s48),
    .res_vdef_poison_s48   (res_vdef_poison_s48),
    .res_urpf_s48          (res_urpf_s48),
    .res_source_s48        (res_source_s48),
    .res_allow_default_s48 (res_allow_default_s48),
    .res_discard_lo        (res_discard_lo),
    .res_discard_hi        (res_discard_hi),
    .res_ecmp_enable       (res_ecmp_enable),
    .res_ecmp_base         (res_ecmp_base),
    .res_ecmp_lookup_s49   (res_ecmp_lookup_s49),
    .res_ecmp_group_s49    (res_ecmp_group_s49),
    .res_ecmp_valid_s54    (res_ecmp_valid_s54),
    .res_ecmp_poison_s54   (res_ecmp_poison_s54),
    .res_ecmp_empty_s54    (res_ecmp_empty_s54),
    .res_ecmp_member_s54   (res_ecmp_member_s54),
    .res_acl_classify_s54  (res_acl_classify_s54),
    .res_acl_status_s54    (res_acl_status_s54),
    .res_acl_rule_s54      (res_acl_rule_s54),
    .res_valid_s49         (res_valid_s49),
    .res_valid_s50         (res_valid_s50),
    .res_push_s54          (res_push_s54),
    .res_push_data         (res_push_data),
    .res_fifo_push         (res_fifo_push),
    .res_fifo_full         (res_fifo_full),
    .res_fifo_empty        (res_fifo_empty),
    .res_fifo_count        (res_fifo_count),
    .res_fifo_upper_count  (res_fifo_upper_count),
    .m_res_tvalid          (m_res_tvalid),
    .m_res_tready          (m_res_tready),
    .m_res_tdata           (m_res_tdata),
    .res_credit_return     (res_credit_return),
    .res_empty             (res_empty),
    .res_cnt_lookup        (res_cnt_lookup),
    .res_cnt_hit           (res_cnt_hit),
    .res_cnt_miss          (res_cnt_miss),
    .res_cnt_poison        (res_cnt_poison),
    .res_cnt_spt           (res_cnt_spt),
    .res_cnt_urpf_checked  (res_cnt_urpf_checked),
    .res_cnt_urpf_fail     (res_cnt_urpf_fail),
    .res_cnt_urpf_unknown  (res_cnt_urpf_unknown),
    .res_cnt_resolved      (res_cnt_resolved),
    .res_cnt_empty         (res_cnt_empty),
    .res_cnt_acl_classified(res_cnt_acl_classified),
    .res_cnt_acl_match     (res_cnt_acl_match),
    .res_cnt_acl_no_match  (res_cnt_acl_no_match),
    .res_cnt_acl_poison    (res_cnt_acl_poison)
);
