module om_res (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         res_valid_s48,
    input  wire [ 15:0] res_tag_s48,
    input  wire [  3:0] res_eng_hit_s48,
    input  wire [ 31:0] res_eng_len_s48,
    input  wire [ 79:0] res_eng_result_s48,
    input  wire [  3:0] res_eng_poison_s48,
    input  wire         res_bin_hit_s48,
    input  wire         res_dir_poison_s48,
    input  wire         res_def_valid_s48,
    input  wire [  7:0] res_def_len_s48,
    input  wire [ 19:0] res_def_result_s48,
    input  wire         res_spt_hit_s48,
    input  wire [  7:0] res_spt_len_s48,
    input  wire [ 19:0] res_spt_result_s48,
    input  wire         res_vdef_valid_s48,
    input  wire [ 19:0] res_vdef_result_s48,
    input  wire         res_vdef_poison_s48,
    input  wire         res_urpf_s48,
    input  wire         res_source_s48,
    input  wire         res_allow_default_s48,
    input  wire [ 19:0] res_discard_lo,
    input  wire [ 19:0] res_discard_hi,
    input  wire         res_ecmp_enable,
    input  wire [  7:0] res_ecmp_base,
    output wire         res_ecmp_lookup_s49,
    output wire [ 11:0] res_ecmp_group_s49,
    input  wire         res_ecmp_valid_s54,
    input  wire         res_ecmp_poison_s54,
    input  wire         res_ecmp_empty_s54,
    input  wire [ 19:0] res_ecmp_member_s54,
    input  wire         res_acl_classify_s54,
    input  wire [  1:0] res_acl_status_s54,
    input  wire [ 15:0] res_acl_rule_s54,
    output wire         m_res_tvalid,
    input  wire         m_res_tready,
    output wire [111:0] m_res_tdata,
    output wire         res_credit_return,
    output wire         res_empty,
    output wire         res_cnt_lookup,
    output wire         res_cnt_hit,
    output wire         res_cnt_miss,
    output wire         res_cnt_poison,
    output wire         res_cnt_spt,
    output wire         res_cnt_urpf_checked,
    output wire         res_cnt_urpf_fail,
    output wire         res_cnt_urpf_unknown,
    output wire         res_cnt_resolved,
    output wire         res_cnt_empty,
    output wire         res_cnt_acl_classified,
    output wire         res_cnt_acl_match,
    output wire         res_cnt_acl_no_match,
    output wire         res_cnt_acl_poison
);

  `include "om_defs.vh"
  `include "om_acl_defs.vh"

  localparam FIFO_DEPTH_BITS = 6;
  localparam DEST_BITS = OM_RES_TAG_MSB + 1;
  localparam MERGED_BITS = OM_RES_VERDICT_MSB + 1;
  localparam SOURCE_BITS = MERGED_BITS - DEST_BITS;
  localparam GROUP_END = OM_RES_GROUP_MSB + 1;
  localparam ACL_STATUS_BITS = OM_RES_ACL_STATUS_MSB - OM_RES_ACL_STATUS_LSB + 1;
  localparam RULE_BITS = OM_RES_RULE_MSB - OM_RES_RULE_LSB + 1;
  localparam STORED_BITS = OM_RES_RULE_MSB + 1;
  localparam UPPER_BITS = GROUP_END - DEST_BITS + ACL_STATUS_BITS + RULE_BITS;
  localparam GROUP_BITS = OM_GROUP_NUM_BITS;
  localparam CARRY_FIRST = OM_STAGE_GROUP_READ + 2;
  localparam CARRY_LAST = OM_STAGE_MEMBER_DONE;

  integer                      n;

  // stage 48: best engine by pairs, then the two winners
  wire    [   OM_LEN_BITS-1:0] eng_len      [0:OM_ENGINES-1];
  wire    [OM_RESULT_BITS-1:0] eng_result   [0:OM_ENGINES-1];
  wire    [    OM_ENGINES-1:0] eng_over_def;

  genvar e;
  generate
    for (e = 0; e < OM_ENGINES; e = e + 1) begin : g_eng
      assign eng_len[e]      = res_eng_len_s48[OM_LEN_BITS*e+:OM_LEN_BITS];
      assign eng_result[e]   = res_eng_result_s48[OM_RESULT_BITS*e+:OM_RESULT_BITS];
      assign eng_over_def[e] = eng_len[e] >= res_def_len_s48;
    end
  endgenerate

  wire                      pair_low_take_1;
  wire                      pair_low_hit;
  wire [   OM_LEN_BITS-1:0] pair_low_len;
  wire [OM_RESULT_BITS-1:0] pair_low_result;
  wire                      pair_high_take_3;
  wire                      pair_high_hit;
  wire [   OM_LEN_BITS-1:0] pair_high_len;
  wire [OM_RESULT_BITS-1:0] pair_high_result;
  wire                      best_take_high;
  wire                      res_best_hit_c;
  wire [   OM_LEN_BITS-1:0] res_best_len_c;
  wire [OM_RESULT_BITS-1:0] res_best_result_c;
  wire                      res_best_over_def_c;

  // The higher engine of a pair wins only when strictly longer, so equal lengths go to the lower
  // engine. Engine 0's answer is cleared when it misses, to leave zeros when no engine hits.
  assign pair_low_take_1 = res_eng_hit_s48[1] && (!res_eng_hit_s48[0] || (eng_len[1] > eng_len[0]));
  assign pair_low_hit = res_eng_hit_s48[0] || res_eng_hit_s48[1];
  assign pair_low_len = pair_low_take_1 ? eng_len[1] :
      res_eng_hit_s48[0] ? eng_len[0] : {OM_LEN_BITS{1'b0}};
  assign pair_low_result = pair_low_take_1 ? eng_result[1] :
      res_eng_hit_s48[0] ? eng_result[0] : {OM_RESULT_BITS{1'b0}};

  assign pair_high_take_3 = res_eng_hit_s48[3] && (!res_eng_hit_s48[2] || (eng_len[3] > eng_len[2]));
  assign pair_high_hit = res_eng_hit_s48[2] || res_eng_hit_s48[3];
  assign pair_high_len = pair_high_take_3 ? eng_len[3] : eng_len[2];
  assign pair_high_result = pair_high_take_3 ? eng_result[3] : eng_result[2];

  // winners of the two pairs; the compare against the bin default is made per engine and
  // selected with the winner, so that it is off the stage-49 path
  assign best_take_high = pair_high_hit && (!pair_low_hit || (pair_high_len > pair_low_len));
  assign res_best_hit_c = pair_low_hit || pair_high_hit;
  assign res_best_len_c = best_take_high ? pair_high_len : pair_low_len;
  assign res_best_result_c = best_take_high ? pair_high_result : pair_low_result;
  assign res_best_over_def_c = best_take_high ?
      (pair_high_take_3 ? eng_over_def[3] : eng_over_def[2]) :
      (pair_low_take_1 ? eng_over_def[1] : eng_over_def[0]);

  reg                       res_valid_s49;
  reg                       res_ecmp_ok_s49;
  reg  [   OM_TAG_BITS-1:0] res_tag_s49;
  reg                       res_poison_s49;
  reg                       res_bin_hit_s49;
  reg                       res_eng_hit_s49;
  reg                       res_eng_over_def_s49;
  reg  [   OM_LEN_BITS-1:0] res_eng_len_s49;
  reg  [OM_RESULT_BITS-1:0] res_eng_result_s49;
  reg                       res_def_valid_s49;
  reg  [   OM_LEN_BITS-1:0] res_def_len_s49;
  reg  [OM_RESULT_BITS-1:0] res_def_result_s49;
  reg                       res_spt_hit_s49;
  reg  [   OM_LEN_BITS-1:0] res_spt_len_s49;
  reg  [OM_RESULT_BITS-1:0] res_spt_result_s49;
  reg                       res_vdef_valid_s49;
  reg  [OM_RESULT_BITS-1:0] res_vdef_result_s49;
  reg                       res_urpf_s49;
  reg                       res_source_s49;
  reg                       res_allow_default_s49;

  wire                      res_poison_s48;

  assign res_poison_s48 = res_dir_poison_s48 || res_vdef_poison_s48 || (|res_eng_poison_s48);

  // a destination answer that is not poisoned may ask for its group in stage 49
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_s49   <= 1'b0;
      res_ecmp_ok_s49 <= 1'b0;
    end else begin
      res_valid_s49   <= res_valid_s48;
      res_ecmp_ok_s49 <= res_valid_s48 && !res_source_s48 && !res_poison_s48;
    end
  end

  always @(posedge clk) begin
    res_tag_s49 <= res_tag_s48;
    res_poison_s49 <= res_poison_s48;
    res_bin_hit_s49 <= res_bin_hit_s48;
    res_eng_hit_s49 <= res_best_hit_c;
    res_eng_over_def_s49 <= res_best_over_def_c;
    res_eng_len_s49 <= res_best_len_c;
    res_eng_result_s49 <= res_best_result_c;
    res_def_valid_s49 <= res_def_valid_s48;
    res_def_len_s49 <= res_def_len_s48;
    res_def_result_s49 <= res_def_result_s48;
    res_spt_hit_s49 <= res_spt_hit_s48;
    res_spt_len_s49 <= res_spt_len_s48;
    res_spt_result_s49 <= res_spt_result_s48;
    res_vdef_valid_s49 <= res_vdef_valid_s48;
    res_vdef_result_s49 <= res_vdef_result_s48;
    res_urpf_s49 <= res_urpf_s48;
    res_source_s49 <= res_source_s48;
    res_allow_default_s49 <= res_allow_default_s48;
  end

  // stage 49: one-hot choice of the answering candidate
  wire res_take_eng_c;
  wire res_take_def_c;
  wire res_take_spt_c;
  wire res_take_vdef_c;

  assign res_take_eng_c = res_bin_hit_s49 && res_eng_hit_s49 &&
      (!res_def_valid_s49 || res_eng_over_def_s49);
  assign res_take_def_c = res_bin_hit_s49 && res_def_valid_s49 &&
      !(res_eng_hit_s49 && res_eng_over_def_s49);
  assign res_take_spt_c = !res_bin_hit_s49 && res_spt_hit_s49;
  assign res_take_vdef_c = res_vdef_valid_s49 &&
      !(res_bin_hit_s49 ? (res_eng_hit_s49 || res_def_valid_s49) : res_spt_hit_s49);

  // loose check of each candidate, beside the selection
  function discarded;
    input [OM_RESULT_BITS-1:0] result;
    input [OM_RESULT_BITS-1:0] first;
    input [OM_RESULT_BITS-1:0] last;
    begin
      discarded = (result >= first) && (result <= last);
    end
  endfunction

  wire eng_discard_c = discarded(res_eng_result_s49, res_discard_lo, res_discard_hi);
  wire def_discard_c = discarded(res_def_result_s49, res_discard_lo, res_discard_hi);
  wire spt_discard_c = discarded(res_spt_result_s49, res_discard_lo, res_discard_hi);
  wire vdef_discard_c = discarded(res_vdef_result_s49, res_discard_lo, res_discard_hi);
  wire eng_pass_c = !eng_discard_c && ((|res_eng_len_s49) || res_allow_default_s49);
  wire def_pass_c = !def_discard_c && ((|res_def_len_s49) || res_allow_default_s49);
  wire spt_pass_c = !spt_discard_c && ((|res_spt_len_s49) || res_allow_default_s49);
  wire vdef_pass_c = !vdef_discard_c && res_allow_default_s49;

  // window compare of each candidate, also beside the selection
  function in_window;
    input [OM_WINDOW_BASE_BITS-1:0] upper;
    input [OM_WINDOW_BASE_BITS-1:0] base;
    begin
      in_window = upper == base;
    end
  endfunction

  wire eng_window_c = in_window(res_eng_result_s49[OM_RESULT_BITS-1:GROUP_BITS], res_ecmp_base);
  wire def_window_c = in_window(res_def_result_s49[OM_RESULT_BITS-1:GROUP_BITS], res_ecmp_base);
  wire spt_window_c = in_window(res_spt_result_s49[OM_RESULT_BITS-1:GROUP_BITS], res_ecmp_base);
  wire vdef_window_c = in_window(res_vdef_result_s49[OM_RESULT_BITS-1:GROUP_BITS], res_ecmp_base);

  // final answer
  wire res_hit_c;
  wire [OM_LEN_BITS-1:0] res_answer_len_c;
  wire [OM_RESULT_BITS-1:0] res_answer_result_c;
  wire res_pass_c;
  wire res_window_c;
  wire [OM_LEN_BITS-1:0] res_len_c;
  wire [OM_RESULT_BITS-1:0] res_result_c;
  wire [1:0] res_status_c;
  wire res_from_spt_c;

  assign res_hit_c = res_take_eng_c || res_take_def_c || res_take_spt_c || res_take_vdef_c;
  assign res_answer_len_c = ({OM_LEN_BITS{res_take_eng_c}} & res_eng_len_s49) |
      ({OM_LEN_BITS{res_take_def_c}} & res_def_len_s49) |
      ({OM_LEN_BITS{res_take_spt_c}} & res_spt_len_s49);
  assign res_answer_result_c = ({OM_RESULT_BITS{res_take_eng_c}} & res_eng_result_s49) |
      ({OM_RESULT_BITS{res_take_def_c}} & res_def_result_s49) |
      ({OM_RESULT_BITS{res_take_spt_c}} & res_spt_result_s49) |
      ({OM_RESULT_BITS{res_take_vdef_c}} & res_vdef_result_s49);
  assign res_pass_c = (res_take_eng_c && eng_pass_c) || (res_take_def_c && def_pass_c) ||
      (res_take_spt_c && spt_pass_c) || (res_take_vdef_c && vdef_pass_c);
  assign res_window_c = (res_take_eng_c && eng_window_c) || (res_take_def_c && def_window_c) ||
      (res_take_spt_c && spt_window_c) || (res_take_vdef_c && vdef_window_c);

  assign res_len_c = res_poison_s49 ? {OM_LEN_BITS{1'b0}} : res_answer_len_c;
  assign res_result_c = res_poison_s49 ? {OM_RESULT_BITS{1'b0}} : res_answer_result_c;
  assign res_status_c = res_poison_s49 ? OM_STATUS_POISON : res_hit_c ? OM_STATUS_HIT : OM_STATUS_MISS;
  assign res_from_spt_c = res_take_spt_c && !res_poison_s49;

  // The group RAM takes its address straight from here, without a register, so the
  // request is formed from the one-hot choice and the window compares, both of which run
  // beside the answer mux.
  assign res_ecmp_lookup_s49 = res_ecmp_ok_s49 && res_ecmp_enable && res_window_c;
  assign res_ecmp_group_s49 = res_answer_result_c[GROUP_BITS-1:0];

  reg                  res_valid_s50;
  reg                  res_resolve_s50;
  reg                  res_from_spt_s50;
  reg                  res_urpf_s50;
  reg                  res_source_s50;
  reg [ DEST_BITS-1:0] res_tdata_s50;
  reg [GROUP_BITS-1:0] res_group_s50;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_s50   <= 1'b0;
      res_resolve_s50 <= 1'b0;
    end else begin
      res_valid_s50   <= res_valid_s49;
      res_resolve_s50 <= res_ecmp_lookup_s49;
    end
  end

  always @(posedge clk) begin
    res_from_spt_s50 <= res_from_spt_c;
    res_urpf_s50 <= res_urpf_s49;
    res_source_s50 <= res_source_s49;
    res_tdata_s50 <= {res_tag_s49, 2'b00, res_status_c, res_len_c, res_result_c};
    res_group_s50 <= res_ecmp_group_s49;
  end

  // A destination half with uRPF in stage 50 has its source half in stage 49 behind it, so the
  // source answer of this cycle joins it here. The source half itself is never carried on.
  wire                   res_key_s50;
  wire [            1:0] res_verdict_c;
  wire [SOURCE_BITS-1:0] res_source_c;
  wire [MERGED_BITS-1:0] res_merged_s50;

  assign res_key_s50 = res_valid_s50 && !res_source_s50;
  assign res_verdict_c = res_poison_s49 ? OM_VERDICT_UNKNOWN :
      res_pass_c ? OM_VERDICT_PASS : OM_VERDICT_FAIL;
  assign res_source_c = res_urpf_s50 ? {res_verdict_c, res_status_c, res_len_c, res_result_c} :
      {SOURCE_BITS{1'b0}};
  assign res_merged_s50 = {res_source_c, res_tdata_s50};

  // stages 51 to 54: the merged result waits for the member answer
  reg                   res_key_at     [CARRY_FIRST:CARRY_LAST];
  reg                   res_resolve_at [CARRY_FIRST:CARRY_LAST];
  reg                   res_from_spt_at[CARRY_FIRST:CARRY_LAST];
  reg [MERGED_BITS-1:0] res_merged_at  [CARRY_FIRST:CARRY_LAST];
  reg [ GROUP_BITS-1:0] res_group_at   [CARRY_FIRST:CARRY_LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = CARRY_FIRST; n <= CARRY_LAST; n = n + 1) begin
        res_key_at[n] <= 1'b0;
        res_resolve_at[n] <= 1'b0;
      end
    end else begin
      res_key_at[CARRY_FIRST] <= res_key_s50;
      res_resolve_at[CARRY_FIRST] <= res_resolve_s50;
      for (n = CARRY_FIRST + 1; n <= CARRY_LAST; n = n + 1) begin
        res_key_at[n] <= res_key_at[n-1];
        res_resolve_at[n] <= res_resolve_at[n-1];
      end
    end
  end

  always @(posedge clk) begin
    res_from_spt_at[CARRY_FIRST] <= res_from_spt_s50;
    res_merged_at[CARRY_FIRST] <= res_merged_s50;
    res_group_at[CARRY_FIRST] <= res_group_s50;
    for (n = CARRY_FIRST + 1; n <= CARRY_LAST; n = n + 1) begin
      res_from_spt_at[n] <= res_from_spt_at[n-1];
      res_merged_at[n] <= res_merged_at[n-1];
      res_group_at[n] <= res_group_at[n-1];
    end
  end

  // stage 54: the member answer patches a resolved result
  wire                      res_push_s54;
  wire                      res_resolve_s54;
  wire [   MERGED_BITS-1:0] res_merged_s54;
  wire [    GROUP_BITS-1:0] res_group_s54;
  wire [               1:0] res_carried_status;
  wire                      res_group_poison_c;
  wire                      res_group_empty_c;
  wire                      res_member_c;
  wire [               1:0] res_final_status_c;
  wire [   OM_LEN_BITS-1:0] res_final_len_c;
  wire [OM_RESULT_BITS-1:0] res_final_result_c;
  wire [    GROUP_BITS-1:0] res_final_group_c;
  wire [   STORED_BITS-1:0] res_push_data;

  assign res_push_s54 = res_key_at[CARRY_LAST];
  assign res_resolve_s54 = res_resolve_at[CARRY_LAST];
  assign res_merged_s54 = res_merged_at[CARRY_LAST];
  assign res_group_s54 = res_group_at[CARRY_LAST];
  assign res_carried_status = res_merged_s54[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB];

  // A resolved result without its member answer is poisoned rather than left with the
  // group route's own index; the checker flags the lost answer.
  assign res_group_poison_c = res_resolve_s54 && (res_ecmp_poison_s54 || !res_ecmp_valid_s54);
  assign res_group_empty_c = res_resolve_s54 && !res_group_poison_c && res_ecmp_empty_s54;
  assign res_member_c = res_resolve_s54 && !res_group_poison_c && !res_ecmp_empty_s54;

  assign res_final_status_c = res_group_poison_c ? OM_STATUS_POISON :
      res_group_empty_c ? OM_STATUS_EMPTY : res_carried_status;
  assign res_final_len_c = res_group_poison_c ? {OM_LEN_BITS{1'b0}} :
      res_merged_s54[OM_RES_LEN_MSB:OM_RES_LEN_LSB];
  assign res_final_result_c = res_member_c ? res_ecmp_member_s54 :
      res_resolve_s54 ? {OM_RESULT_BITS{1'b0}} : res_merged_s54[OM_RES_RESULT_MSB:OM_RES_RESULT_LSB];
  assign res_final_group_c = (res_member_c || res_group_empty_c) ? res_group_s54 : {GROUP_BITS{1'b0}};

  // the ACL answer of the key's destination half, status 0 and rule 0 for a key not classified
  wire [ACL_STATUS_BITS-1:0] res_acl_status_c;
  wire [      RULE_BITS-1:0] res_acl_rule_c;

  assign res_acl_status_c = res_acl_classify_s54 ? res_acl_status_s54 : OM_ACL_NONE;
  assign res_acl_rule_c = (res_acl_classify_s54 && (res_acl_status_s54 == OM_ACL_MATCH)) ?
      res_acl_rule_s54 : {RULE_BITS{1'b0}};

  assign res_push_data = {
    res_acl_rule_c,
    2'b00,
    res_acl_status_c,
    res_final_group_c,
    res_merged_s54[OM_RES_VERDICT_MSB:OM_RES_TAG_LSB],
    1'b0,
    res_member_c,
    res_final_status_c,
    res_final_len_c,
    res_final_result_c
  };

  // counters, per key, with the status that leaves
  wire [1:0] res_verdict_s54;

  assign res_verdict_s54 = res_merged_s54[OM_RES_VERDICT_MSB:OM_RES_VERDICT_LSB];
  assign res_cnt_lookup = res_push_s54;
  assign res_cnt_hit = res_push_s54 && (res_final_status_c == OM_STATUS_HIT);
  assign res_cnt_miss = res_push_s54 && (res_final_status_c == OM_STATUS_MISS);
  assign res_cnt_poison = res_push_s54 && (res_final_status_c == OM_STATUS_POISON);
  assign res_cnt_empty = res_push_s54 && res_group_empty_c;
  assign res_cnt_resolved = res_push_s54 && res_member_c;
  assign res_cnt_spt = res_push_s54 && res_from_spt_at[CARRY_LAST] && !res_group_poison_c;
  assign res_cnt_urpf_checked = res_push_s54 && (res_verdict_s54 != OM_VERDICT_NONE);
  assign res_cnt_urpf_fail = res_push_s54 && (res_verdict_s54 == OM_VERDICT_FAIL);
  assign res_cnt_urpf_unknown = res_push_s54 && (res_verdict_s54 == OM_VERDICT_UNKNOWN);
  assign res_cnt_acl_classified = res_push_s54 && (res_acl_status_c != OM_ACL_NONE);
  assign res_cnt_acl_match = res_push_s54 && (res_acl_status_c == OM_ACL_MATCH);
  assign res_cnt_acl_no_match = res_push_s54 && (res_acl_status_c == OM_ACL_NO_MATCH);
  assign res_cnt_acl_poison = res_push_s54 && (res_acl_status_c == OM_ACL_POISON);

  // output register with the FIFO behind it; an empty FIFO is bypassed
  reg                      res_out_valid_q;
  reg  [  STORED_BITS-1:0] res_out_data_q;
  wire                     res_out_free;
  wire                     res_fifo_push;
  wire                     res_fifo_pop;
  wire                     res_fifo_full;
  wire                     res_fifo_empty;
  wire [    DEST_BITS-1:0] res_fifo_head;
  wire [   UPPER_BITS-1:0] res_fifo_upper_head;
  wire [FIFO_DEPTH_BITS:0] res_fifo_count;
  wire                     res_fifo_upper_full;
  wire                     res_fifo_upper_empty;
  wire [FIFO_DEPTH_BITS:0] res_fifo_upper_count;

  assign res_out_free  = !res_out_valid_q || m_res_tready;
  assign res_fifo_pop  = res_out_free && !res_fifo_empty;
  assign res_fifo_push = res_push_s54 && !(res_out_free && res_fifo_empty);

  // The source, group and ACL fields have a FIFO of their own beside the destination fields, so
  // that neither array exceeds the size that synthesis builds from flops. Both move together.
  // The upper FIFO leaves out the two zero bits between the group and the ACL status.
  wire [ UPPER_BITS-1:0] res_push_upper;
  wire [STORED_BITS-1:0] res_fifo_data;

  assign res_push_upper = {
    res_push_data[OM_RES_RULE_MSB:OM_RES_RULE_LSB],
    res_push_data[OM_RES_ACL_STATUS_MSB:OM_RES_ACL_STATUS_LSB],
    res_push_data[GROUP_END-1:DEST_BITS]
  };
  assign res_fifo_data = {
    res_fifo_upper_head[UPPER_BITS-1:GROUP_END-DEST_BITS+ACL_STATUS_BITS],
    2'b00,
    res_fifo_upper_head[GROUP_END-DEST_BITS+ACL_STATUS_BITS-1:0],
    res_fifo_head
  };

  om_fifo #(
      .WIDTH     (DEST_BITS),
      .DEPTH_BITS(FIFO_DEPTH_BITS)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (res_fifo_push),
      .push_data(res_push_data[DEST_BITS-1:0]),
      .full     (res_fifo_full),
      .pop      (res_fifo_pop),
      .pop_data (res_fifo_head),
      .empty    (res_fifo_empty),
      .count    (res_fifo_count)
  );

  om_fifo #(
      .WIDTH     (UPPER_BITS),
      .DEPTH_BITS(FIFO_DEPTH_BITS)
  ) u_res_upper_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (res_fifo_push),
      .push_data(res_push_upper),
      .full     (res_fifo_upper_full),
      .pop      (res_fifo_pop),
      .pop_data (res_fifo_upper_head),
      .empty    (res_fifo_upper_empty),
      .count    (res_fifo_upper_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_out_valid_q <= 1'b0;
    end else if (res_out_free) begin
      res_out_valid_q <= !res_fifo_empty || res_push_s54;
    end
  end

  always @(posedge clk) begin
    if (res_out_free) begin
      res_out_data_q <= !res_fifo_empty ? res_fifo_data : res_push_data;
    end
  end

  // fullness is checked by the FIFO's own assertions
  // the carried word's bits 31:30 are always zero and are rebuilt at the push, and bits 95:94 are
  // zero and left out of the upper FIFO
  wire res_unused = &{
    1'b0,
    res_fifo_full,
    res_fifo_count,
    res_fifo_upper_full,
    res_fifo_upper_empty,
    res_fifo_upper_count,
    res_merged_s54[OM_RES_RESOLVED_BIT+1:OM_RES_RESOLVED_BIT],
    res_push_data[OM_RES_RULE_LSB-1:OM_RES_ACL_STATUS_MSB+1]
  };

  // pipeline empty
  reg res_carry_busy;

  always @(*) begin
    res_carry_busy = 1'b0;
    for (n = CARRY_FIRST; n <= CARRY_LAST; n = n + 1) begin
      res_carry_busy = res_carry_busy || res_key_at[n];
    end
  end

  assign m_res_tvalid = res_out_valid_q;
  assign m_res_tdata = res_out_data_q;
  assign res_credit_return = res_out_valid_q && m_res_tready;
  assign res_empty = !res_valid_s49 && !res_valid_s50 && !res_carry_busy && !res_out_valid_q &&
      res_fifo_empty;

endmodule
