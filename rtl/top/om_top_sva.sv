module om_top_sva (
    input logic          clk,
    input logic          rst_sync_n,
    input logic          s_key_tvalid,
    input logic          s_key_tready,
    input logic [ 351:0] s_key_tdata,
    input logic          m_res_tvalid,
    input logic          m_res_tready,
    input logic [ 111:0] m_res_tdata,
    input logic          m_axi_arvalid,
    input logic          m_axi_awvalid,
    input logic          m_axi_wvalid,
    input logic          irq,
    input logic          top_init_done,
    input logic          kin_tok_valid,
    input logic          kin_tok_ready,
    input logic [  32:0] kin_tok_mask,
    input logic          kin_valid_s1,
    input logic [  32:0] kin_tok_mask_s1,
    input logic          kin_urpf_s1,
    input logic          kin_source_s1,
    input logic          kin_allow_default_s1,
    input logic          kin_classify_s1,
    input logic          ctx_classify        [2:54],
    input logic          csr_acl_enable,
    input logic          tok_acl_root_s1,
    input logic [   7:0] tok_acl_level_early,
    input logic          tok_acl_rule_s46,
    input logic [1023:0] acl_src_cut,
    input logic [1023:0] acl_dst_cut,
    input logic [ 127:0] acl_sport_cut,
    input logic [ 127:0] acl_dport_cut,
    input logic [  63:0] acl_proto_cut,
    input logic [ 127:0] acl_src_s49,
    input logic [ 127:0] acl_dst_s49,
    input logic [  15:0] acl_sport_s49,
    input logic [  15:0] acl_dport_s49,
    input logic [   7:0] acl_proto_s49,
    input logic [   1:0] acl_status_s54,
    input logic          ctx_valid           [2:48],
    input logic [  32:0] ctx_tok_mask        [2:53],
    input logic          ctx_urpf            [2:48],
    input logic          ctx_source          [2:48],
    input logic          ctx_allow_default   [2:48],
    input logic [  15:0] ctx_hash            [2:51],
    input logic [  15:0] csr_ecmp_seed,
    input logic          tok_flip_s2,
    input logic          tok_record_s5,
    input logic          tok_spt_s5,
    input logic          tok_vdef_s5,
    input logic          tok_group_s49,
    input logic          tok_member_s52,
    input logic          tok_fence_done,
    input logic          ecmp_lookup_s49,
    input logic [   7:0] tok_node,
    input logic [   7:0] tok_map,
    input logic          acl_root_wr_valid,
    input logic          acl_root_wr_ready,
    input logic          acl_word_wr_valid,
    input logic          acl_word_wr_ready,
    input logic [   2:0] acl_word_wr_level,
    input logic          acl_word_wr_commit,
    input logic          acl_rule_wr_valid,
    input logic          acl_rule_wr_ready,
    input logic          acl_rule_wr_commit,
    input logic [1023:0] eng_key,
    input logic          pipe_empty
);

  `include "om_defs.vh"
  `include "om_acl_defs.vh"

  localparam LAST = OM_STAGE_WALK_DONE;
  localparam TOK_LAST = OM_STAGE_LAST_READ + 1;
  localparam HASH_LAST = OM_STAGE_GROUP_CHECK;
  localparam DUE = OM_STAGE_RESULT;
  localparam BOARD_BITS = 7;
  localparam BOARD_DEPTH = 1 << BOARD_BITS;
  localparam KEY_LAST = OM_STAGE_ACL_COMPARE;
  localparam ACL_LAST = OM_STAGE_ACL_MERGE;
  localparam CUT_DELAY = 3;

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_sync_n)

  default clocking @(posedge clk);
  endclocking

  // set at the first clock edge of the simulation
  logic edge_seen;

  initial edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // an unknown reset counts as reset, so an edge before the bench drives it checks nothing
  wire in_reset;

  assign in_reset = (rst_sync_n !== 1'b1) || !reset_seen;

  default disable iff (in_reset);

  // reference pipeline driven from the handshakes alone; a key with uRPF takes the cycle of its
  // transfer and the next one, its second slot
  logic                   key_fire;
  logic                   key_urpf;
  logic                   token_fire;
  logic                   result_fire;
  logic                   second_slot;
  logic                   slot_fire;
  logic [OM_KEY_BITS-1:0] key_norm;
  logic [OM_KEY_BITS-1:0] source_norm;
  logic [OM_KEY_BITS-1:0] held_source;
  logic                   held_family;
  logic                   held_allow_default;
  logic                   lookup_at          [      0:DUE];
  logic                   source_at          [      0:DUE];
  logic                   urpf_at            [     0:LAST];
  logic                   allow_default_at   [     0:LAST];
  logic [           32:0] mask_at            [ 0:TOK_LAST];
  logic [OM_KEY_BITS-1:0] key_at             [ 0:KEY_LAST];
  logic                   classify_at        [ 0:ACL_LAST];
  logic [OM_KEY_BITS-1:0] acl_src_at         [ 0:KEY_LAST];
  logic [           39:0] acl_l4_at          [ 0:KEY_LAST];
  logic [           15:0] hash_s0;
  logic [           15:0] mixed_at           [1:HASH_LAST];

  // flow hash mixing as the specification gives it
  function automatic logic [15:0] mix_step(logic [15:0] value);
    logic [15:0] x1;
    logic [15:0] x2;
    x1 = value ^ (value << 7);
    x2 = x1 ^ (x1 >> 9);
    return x2 ^ (x2 << 8);
  endfunction

  function automatic logic [OM_KEY_BITS-1:0] normalized(logic [OM_KEY_BITS-1:0] address,
                                                        logic family);
    return (family == OM_FAMILY_IPV4) ? {address[31:0], 96'd0} : address;
  endfunction

  assign key_fire = s_key_tvalid && s_key_tready;
  assign key_urpf = s_key_tdata[OM_KEY_URPF_BIT];
  assign token_fire = kin_tok_valid && kin_tok_ready;
  assign result_fire = m_res_tvalid && m_res_tready;
  assign slot_fire = key_fire || second_slot;
  assign key_norm = normalized(
      s_key_tdata[OM_KEY_ADDR_MSB:OM_KEY_ADDR_LSB], s_key_tdata[OM_KEY_FAMILY_BIT]
  );
  assign source_norm = normalized(held_source, held_family);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      second_slot <= 1'b0;
      for (int n = 0; n <= DUE; n++) lookup_at[n] <= 1'b0;
      for (int n = 0; n <= TOK_LAST; n++) mask_at[n] <= '0;
      for (int n = 0; n <= ACL_LAST; n++) classify_at[n] <= 1'b0;
    end else begin
      // a classified key asks in its destination half, with the enable of stage 0
      classify_at[0] <= key_fire && s_key_tdata[OM_KEY_CLASSIFY_BIT];
      classify_at[1] <= classify_at[0] && csr_acl_enable;
      for (int n = 2; n <= ACL_LAST; n++) classify_at[n] <= classify_at[n-1];
      second_slot  <= key_fire && key_urpf;
      lookup_at[0] <= slot_fire;
      mask_at[0]   <= token_fire ? kin_tok_mask : '0;
      for (int n = 1; n <= DUE; n++) lookup_at[n] <= lookup_at[n-1];
      for (int n = 1; n <= TOK_LAST; n++) mask_at[n] <= mask_at[n-1];
    end
  end

  always_ff @(posedge clk) begin
    if (key_fire) begin
      held_source <= s_key_tdata[OM_KEY_SOURCE_MSB:OM_KEY_SOURCE_LSB];
      held_family <= s_key_tdata[OM_KEY_FAMILY_BIT];
      held_allow_default <= s_key_tdata[OM_KEY_ALLOW_DEFAULT_BIT];
    end
    // the seed of the cycle after the transfer, stage 0
    if (key_fire) hash_s0 <= s_key_tdata[OM_KEY_HASH_MSB:OM_KEY_HASH_LSB];
    mixed_at[1] <= mix_step(mix_step(hash_s0) + csr_ecmp_seed);
    for (int n = 2; n <= HASH_LAST; n++) mixed_at[n] <= mixed_at[n-1];
    key_at[0] <= second_slot ? source_norm : key_norm;
    acl_src_at[0] <= normalized(
        s_key_tdata[OM_KEY_SOURCE_MSB:OM_KEY_SOURCE_LSB], s_key_tdata[OM_KEY_FAMILY_BIT]
    );
    acl_l4_at[0] <= s_key_tdata[OM_KEY_DPORT_MSB:OM_KEY_PROTO_LSB];
    for (int n = 1; n <= KEY_LAST; n++) begin
      acl_src_at[n] <= acl_src_at[n-1];
      acl_l4_at[n]  <= acl_l4_at[n-1];
    end
    for (int n = LAST + 1; n <= KEY_LAST; n++) key_at[n] <= key_at[n-1];
    source_at[0] <= second_slot;
    urpf_at[0] <= second_slot || key_urpf;
    allow_default_at[0] <= second_slot ? held_allow_default : s_key_tdata[OM_KEY_ALLOW_DEFAULT_BIT];
    for (int n = 1; n <= DUE; n++) source_at[n] <= source_at[n-1];
    for (int n = 1; n <= LAST; n++) begin
      key_at[n] <= key_at[n-1];
      urpf_at[n] <= urpf_at[n-1];
      allow_default_at[n] <= allow_default_at[n-1];
    end
  end

  // nothing else enters in the second slot
  a_second_slot_closed :
  assert property (second_slot |-> !s_key_tready && !kin_tok_ready)
  else $error("key port or token slot open in the second slot of a key with uRPF");

  // one lookup or one token per stage, each where the handshakes put it
  a_stage1 :
  assert property (kin_valid_s1 == lookup_at[1] && kin_tok_mask_s1 == mask_at[1] &&
                   !(kin_valid_s1 && kin_tok_mask_s1 != '0))
  else $error("stage 1 holds the wrong lookup or token");

  a_stage1_flags :
  assert property (kin_valid_s1 |-> kin_source_s1 == source_at[1] && kin_urpf_s1 == urpf_at[1] &&
                   (!urpf_at[1] || kin_allow_default_s1 == allow_default_at[1]))
  else $error("stage 1 holds the wrong uRPF, source or allow-default flag");

  genvar stage;
  generate
    for (stage = 2; stage <= LAST; stage++) begin : g_stage
      a_one_per_stage :
      assert property (!(ctx_valid[stage] && ctx_tok_mask[stage] != '0))
      else $error("lookup and token share stage %0d", stage);

      a_context :
      assert property (ctx_valid[stage] == lookup_at[stage] && ctx_tok_mask[stage] == mask_at[stage])
      else $error("stage %0d holds the wrong lookup or token", stage);

      a_context_flags :
      assert property (lookup_at[stage] |-> ctx_source[stage] == source_at[stage] &&
                       ctx_urpf[stage] == urpf_at[stage] &&
                       (!urpf_at[stage] || ctx_allow_default[stage] == allow_default_at[stage]))
      else $error("stage %0d holds the wrong uRPF, source or allow-default flag", stage);
    end
  endgenerate

  // tokens go on to the stage after the last memory read
  generate
    for (stage = LAST + 1; stage <= TOK_LAST; stage++) begin : g_token_stage
      a_token_context :
      assert property (ctx_tok_mask[stage] == mask_at[stage])
      else $error("stage %0d holds the wrong token", stage);
    end
  endgenerate

  // classification requests and their context, for the destination half of a classified key
  a_classify_s1 :
  assert property (kin_classify_s1 == classify_at[1])
  else $error("stage 1 classify request differs from the key and ACL_CTRL.ENABLE");

  generate
    for (stage = 2; stage <= ACL_LAST; stage++) begin : g_classify_stage
      a_classify_context :
      assert property (ctx_classify[stage] == classify_at[stage])
      else $error("stage %0d holds the wrong classify request", stage);
    end
  endgenerate

  a_classify_destination :
  assert property (classify_at[1] |-> lookup_at[1] && !source_at[1])
  else $error("classify request outside a destination half");

  genvar cut;
  generate
    for (cut = 0; cut < OM_ACL_LEVELS; cut++) begin : g_acl_cut
      localparam AT = OM_STAGE_ACL_LEVEL0 + OM_ACL_LEVEL_CYCLES * cut + CUT_DELAY;

      a_acl_cut :
      assert property (classify_at[AT] |-> acl_src_cut[OM_KEY_BITS*cut+:OM_KEY_BITS] == acl_src_at[AT] &&
          acl_dst_cut[OM_KEY_BITS*cut+:OM_KEY_BITS] == key_at[AT] &&
          {acl_dport_cut[16*cut+:16], acl_sport_cut[16*cut+:16], acl_proto_cut[8*cut+:8]} ==
          acl_l4_at[AT])
      else $error("ACL level %0d decodes a five-tuple other than its key's at stage %0d", cut, AT);

      a_acl_level_strobe :
      assert property (tok_acl_level_early[cut] ==
                       mask_at[OM_STAGE_ACL_LEVEL0+OM_ACL_LEVEL_CYCLES*cut-1][OM_TOK_ACL_LEVEL_LSB+cut])
      else $error("ACL level %0d commit strobe not a stage before its read stage", cut);
    end
  endgenerate

  // om_acl takes the compare fields a stage early and registers them into the compare stage
  a_acl_compare_key :
  assert property (classify_at[OM_STAGE_ACL_COMPARE-1] |->
      acl_src_s49 == acl_src_at[OM_STAGE_ACL_COMPARE-1] && acl_dst_s49 == key_at[OM_STAGE_ACL_COMPARE-1] &&
      {acl_dport_s49, acl_sport_s49, acl_proto_s49} == acl_l4_at[OM_STAGE_ACL_COMPARE-1])
  else $error("rule compare takes a five-tuple other than its key's");

  // om_acl registers the commit strobes into each RAM's read stage
  a_acl_root_strobe :
  assert property (tok_acl_root_s1 == mask_at[OM_STAGE_ACL_ROOT_READ-1][OM_TOK_ACL_ROOT_BIT])
  else $error("ACL root commit strobe not at stage %0d", OM_STAGE_ACL_ROOT_READ - 1);

  a_acl_rule_strobe :
  assert property (tok_acl_rule_s46 == mask_at[OM_STAGE_ACL_RULE_READ-1][OM_TOK_ACL_RULE_BIT])
  else $error("rule commit strobe not at stage %0d", OM_STAGE_ACL_RULE_READ - 1);

  // exactly one ACL answer per classified key, at the merge stage
  a_acl_one_answer :
  assert property ((acl_status_s54 != OM_ACL_NONE) == classify_at[ACL_LAST])
  else
    $error(
        "ACL status %0d at stage %0d with classify request %0b",
        acl_status_s54,
        ACL_LAST,
        classify_at[ACL_LAST]
    );

  a_key_or_token :
  assert property (!(key_fire && token_fire))
  else $error("key and token entered in one cycle");

  // token strobes at the stage of each RAM
  a_flip_strobe :
  assert property (tok_flip_s2 == mask_at[OM_STAGE_DISP_READ][OM_TOK_FLIP_BIT])
  else $error("flip strobe not exactly 2 cycles after the token entered stage 0");

  a_record_strobe :
  assert property (tok_record_s5 == mask_at[OM_STAGE_RECORD_READ][OM_TOK_RECORD_BIT])
  else $error("record strobe not exactly 5 cycles after the token entered stage 0");

  a_spt_strobe :
  assert property (tok_spt_s5 == mask_at[OM_STAGE_RECORD_READ][OM_TOK_SPT_BIT])
  else $error("short-prefix strobe not exactly 5 cycles after the token entered stage 0");

  a_vdef_strobe :
  assert property (tok_vdef_s5 == mask_at[OM_STAGE_RECORD_READ][OM_TOK_VDEF_BIT])
  else $error("VRF default strobe not exactly 5 cycles after the token entered stage 0");

  a_group_strobe :
  assert property (tok_group_s49 == mask_at[OM_STAGE_GROUP_READ][OM_TOK_GROUP_BIT])
  else
    $error(
        "group commit strobe not exactly %0d cycles after the token entered stage 0",
        OM_STAGE_GROUP_READ
    );

  a_member_strobe :
  assert property (tok_member_s52 == mask_at[OM_STAGE_MEMBER_READ][OM_TOK_MEMBER_BIT])
  else
    $error(
        "member commit strobe not exactly %0d cycles after the token entered stage 0",
        OM_STAGE_MEMBER_READ
    );

  // the group table is read only for a destination half, never in a token's slot
  a_group_read_slot :
  assert property (ecmp_lookup_s49 |-> lookup_at[OM_STAGE_GROUP_READ] && !source_at[OM_STAGE_GROUP_READ])
  else $error("group table read without a destination half in stage %0d", OM_STAGE_GROUP_READ);

  a_mixed_hash :
  assert property (lookup_at[HASH_LAST] && !source_at[HASH_LAST] |-> ctx_hash[HASH_LAST] == mixed_at[HASH_LAST])
  else
    $error(
        "mixed flow hash %h in stage %0d, expected %h",
        ctx_hash[HASH_LAST],
        HASH_LAST,
        mixed_at[HASH_LAST]
    );

  a_fence_drained :
  assert property (tok_fence_done == mask_at[TOK_LAST][OM_TOK_FENCE_BIT])
  else
    $error("fence drained pulse not exactly when the fence passed stage %0d", OM_STAGE_LAST_READ);

  genvar level;
  generate
    for (level = 0; level < OM_LEVELS; level++) begin : g_level
      localparam AT = OM_STAGE_LEVEL0 + OM_LEVEL_CYCLES * level;
      localparam KEY_AT = AT + OM_MEM_RESP_DELAY;

      a_node_strobe :
      assert property (tok_node[level] == mask_at[AT][OM_TOK_NODE_LSB+level])
      else $error("node commit strobe of level %0d not at stage %0d", level, AT);

      a_map_strobe :
      assert property (tok_map[level] == mask_at[AT][OM_TOK_MAP_LSB+level])
      else $error("reassign strobe of level %0d not at stage %0d", level, AT);

      a_engine_key :
      assert property (lookup_at[KEY_AT] |-> eng_key[OM_KEY_BITS*level+:OM_KEY_BITS] == key_at[KEY_AT])
      else $error("engine key of level %0d is not the key at stage %0d", level, KEY_AT);
    end
  endgenerate

  // every admitted key gives one result, in order, on time when nothing waits ahead of it; the
  // source half of a key with uRPF gives none
  logic [OM_TAG_BITS-1:0] board            [0:BOARD_DEPTH-1];
  logic                   board_urpf       [0:BOARD_DEPTH-1];
  logic                   board_classify   [0:BOARD_DEPTH-1];
  logic [ BOARD_BITS-1:0] classify_tail;
  logic [ BOARD_BITS-1:0] board_head;
  logic [ BOARD_BITS-1:0] board_tail;
  logic [   BOARD_BITS:0] open_keys;
  logic [   BOARD_BITS:0] waiting;
  logic                   tokens_in_flight;
  logic                   result_due;
  logic [OM_TAG_BITS-1:0] m_res_tag;

  assign result_due = lookup_at[DUE] && !source_at[DUE];
  assign m_res_tag  = m_res_tdata[OM_RES_TAG_MSB:OM_RES_TAG_LSB];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      board_head <= '0;
      board_tail <= '0;
      classify_tail <= '0;
      open_keys <= '0;
      waiting <= '0;
    end else begin
      if (key_fire) board_tail <= board_tail + 1'b1;
      if (result_fire) board_head <= board_head + 1'b1;
      if (lookup_at[1] && !source_at[1]) classify_tail <= classify_tail + 1'b1;
      open_keys <= open_keys + (BOARD_BITS + 1)'(key_fire) - (BOARD_BITS + 1)'(result_fire);
      waiting   <= waiting + (BOARD_BITS + 1)'(result_due) - (BOARD_BITS + 1)'(result_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (key_fire) begin
      board[board_tail] <= s_key_tdata[OM_KEY_TAG_MSB:OM_KEY_TAG_LSB];
      board_urpf[board_tail] <= key_urpf;
    end
    if (lookup_at[1] && !source_at[1]) board_classify[classify_tail] <= classify_at[1];
  end

  always_comb begin
    tokens_in_flight = 1'b0;
    for (int at = 0; at <= TOK_LAST; at++) tokens_in_flight |= (mask_at[at] != '0);
  end

  a_credits :
  assert property (open_keys <= (BOARD_BITS + 1)'(OM_RESULT_CREDITS))
  else $error("%0d keys admitted without a result", open_keys);

  a_result_has_key :
  assert property (result_fire |-> open_keys != 0 && (waiting != 0 || result_due))
  else $error("result transferred before any key was due");

  a_result_order :
  assert property (result_fire |-> m_res_tag == board[board_head])
  else $error("result tag %h out of order, expected %h", m_res_tag, board[board_head]);

  a_result_source_fields :
  assert property (result_fire && open_keys != 0 |-> (board_urpf[board_head] ?
      m_res_tdata[OM_RES_VERDICT_MSB:OM_RES_VERDICT_LSB] != OM_VERDICT_NONE :
      m_res_tdata[OM_RES_VERDICT_MSB:OM_RES_SRC_RESULT_LSB] == '0))
  else $error("result %h has the wrong source fields for its key", $sampled(m_res_tdata));

  a_result_acl_fields :
  assert property (result_fire && open_keys != 0 |-> (board_classify[board_head] ?
      m_res_tdata[OM_RES_ACL_STATUS_MSB:OM_RES_ACL_STATUS_LSB] != OM_ACL_NONE :
      m_res_tdata[OM_RES_RULE_MSB:OM_RES_ACL_STATUS_LSB] == '0))
  else $error("result %h has the wrong ACL fields for its key", $sampled(m_res_tdata));

  a_latency :
  assert property (result_due && waiting == 0 |-> m_res_tvalid)
  else $error("result not presented %0d cycles after its key", DUE);

  // status and reset
  a_pipe_empty :
  assert property (pipe_empty == (open_keys == 0 && !tokens_in_flight))
  else $error("PIPE_EMPTY wrong with %0d keys open", open_keys);

  a_master_after_init :
  assert property (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid |-> top_init_done)
  else $error("AXI4 request before the clearing sweep is done");

  a_key_after_init :
  assert property (s_key_tready |-> top_init_done)
  else $error("key port open before the clearing sweep is done");

  // An ACL commit is in its RAM's commit queue from the edge that accepts it at om_acl's port, so
  // its token may come in the next cycle at the earliest. The update engine offers the token two
  // cycles after the acceptance, and intake puts it in stage 1 two cycles later, so the token
  // reaches the RAM's stage s at least s + 3 cycles after its commit was accepted. Each RAM keeps
  // the acceptance cycles of its queued commits, oldest first, as its commit queue does.
  localparam ACL_RAMS = OM_ACL_LEVELS + 2;
  localparam ACL_TOKEN_GAP = 3;
  localparam QUEUE_BITS = $clog2(OM_ACL_COMMIT_QUEUE);

  logic [31:0] cycle_count;
  logic [ACL_RAMS-1:0] acl_commit_accept;
  logic [ACL_RAMS-1:0] acl_commit_token;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) cycle_count <= '0;
    else cycle_count <= cycle_count + 32'd1;
  end

  always_comb begin
    acl_commit_accept[0] = acl_root_wr_valid && acl_root_wr_ready;
    acl_commit_token[0]  = mask_at[OM_STAGE_ACL_ROOT_READ][OM_TOK_ACL_ROOT_BIT];
    for (int index = 0; index < OM_ACL_LEVELS; index++) begin
      acl_commit_accept[1+index] = acl_word_wr_valid && acl_word_wr_ready && acl_word_wr_commit &&
          acl_word_wr_level == 3'(index);
      acl_commit_token[1+index] =
          mask_at[OM_STAGE_ACL_LEVEL0+OM_ACL_LEVEL_CYCLES*index][OM_TOK_ACL_LEVEL_LSB+index];
    end
    acl_commit_accept[ACL_RAMS-1] = acl_rule_wr_valid && acl_rule_wr_ready && acl_rule_wr_commit;
    acl_commit_token[ACL_RAMS-1]  = mask_at[OM_STAGE_ACL_RULE_READ][OM_TOK_ACL_RULE_BIT];
  end

  generate
    for (genvar ram = 0; ram < ACL_RAMS; ram++) begin : g_acl_commit
      localparam STAGE = (ram == 0) ? OM_STAGE_ACL_ROOT_READ :
          (ram == ACL_RAMS - 1) ? OM_STAGE_ACL_RULE_READ :
          OM_STAGE_ACL_LEVEL0 + OM_ACL_LEVEL_CYCLES * (ram - 1);
      localparam [31:0] LEAST = STAGE + ACL_TOKEN_GAP;

      logic [31:0] accepted_at[OM_ACL_COMMIT_QUEUE];
      logic [QUEUE_BITS-1:0] first;
      logic [QUEUE_BITS-1:0] next;
      logic [QUEUE_BITS:0] held;

      always_ff @(posedge clk or negedge rst_sync_n) begin
        if (!rst_sync_n) begin
          first <= '0;
          next  <= '0;
          held  <= '0;
        end else begin
          if (acl_commit_accept[ram]) next <= next + 1'b1;
          if (acl_commit_token[ram]) first <= first + 1'b1;
          held <= held + (QUEUE_BITS + 1)'(acl_commit_accept[ram]) -
              (QUEUE_BITS + 1)'(acl_commit_token[ram]);
        end
      end

      always_ff @(posedge clk) begin
        if (acl_commit_accept[ram]) accepted_at[next] <= cycle_count;
      end

      a_acl_token_after_commit :
      assert property (acl_commit_token[ram] |-> held != 0 &&
                       cycle_count - accepted_at[first] >= LEAST)
      else
        $error(
            "ACL RAM %0d token %0d cycles after its commit's acceptance",
            ram,
            cycle_count - accepted_at[first]
        );
    end
  endgenerate

  // from the second clock edge on: a random start state has no falling reset edge, so the
  // asynchronous reset takes hold in simulation only at the first clock edge
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_sync_n && edge_seen |-> !s_key_tready && !m_res_tvalid && !irq && !m_axi_arvalid &&
                   !m_axi_awvalid && !m_axi_wvalid)
  else $error("port valid or ready high in reset");

endmodule

bind om_top om_top_sva u_om_top_sva (
    .clk                 (clk),
    .rst_sync_n          (rst_sync_n),
    .s_key_tvalid        (s_key_tvalid),
    .s_key_tready        (s_key_tready),
    .s_key_tdata         (s_key_tdata),
    .m_res_tvalid        (m_res_tvalid),
    .m_res_tready        (m_res_tready),
    .m_res_tdata         (m_res_tdata),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_wvalid        (m_axi_wvalid),
    .irq                 (irq),
    .top_init_done       (top_init_done),
    .kin_tok_valid       (kin_tok_valid),
    .kin_tok_ready       (kin_tok_ready),
    .kin_tok_mask        (kin_tok_mask),
    .kin_valid_s1        (kin_valid_s1),
    .kin_tok_mask_s1     (kin_tok_mask_s1),
    .kin_urpf_s1         (kin_urpf_s1),
    .kin_source_s1       (kin_source_s1),
    .kin_allow_default_s1(kin_allow_default_s1),
    .kin_classify_s1     (kin_classify_s1),
    .ctx_classify        (ctx_classify),
    .csr_acl_enable      (csr_acl_enable),
    .tok_acl_root_s1     (tok_acl_root_s1),
    .tok_acl_level_early (tok_acl_level_early),
    .tok_acl_rule_s46    (tok_acl_rule_s46),
    .acl_src_cut         (acl_src_cut),
    .acl_dst_cut         (acl_dst_cut),
    .acl_sport_cut       (acl_sport_cut),
    .acl_dport_cut       (acl_dport_cut),
    .acl_proto_cut       (acl_proto_cut),
    .acl_src_s49         (ctx_acl_src[49]),
    .acl_dst_s49         (ctx_key[49]),
    .acl_sport_s49       (ctx_acl_sport[49]),
    .acl_dport_s49       (ctx_acl_dport[49]),
    .acl_proto_s49       (ctx_acl_proto[49]),
    .acl_status_s54      (acl_status_s54),
    .ctx_valid           (ctx_valid),
    .ctx_tok_mask        (ctx_tok_mask),
    .ctx_urpf            (ctx_urpf),
    .ctx_source          (ctx_source),
    .ctx_allow_default   (ctx_allow_default),
    .ctx_hash            (ctx_hash),
    .csr_ecmp_seed       (csr_ecmp_seed),
    .tok_flip_s2         (tok_flip_s2),
    .tok_record_s5       (tok_record_s5),
    .tok_spt_s5          (tok_spt_s5),
    .tok_vdef_s5         (tok_vdef_s5),
    .tok_group_s49       (tok_group_s49),
    .tok_member_s52      (tok_member_s52),
    .tok_fence_done      (tok_fence_done),
    .ecmp_lookup_s49     (ecmp_lookup_s49),
    .tok_node            (tok_node),
    .tok_map             (tok_map),
    .acl_root_wr_valid   (acl_root_wr_valid),
    .acl_root_wr_ready   (acl_root_wr_ready),
    .acl_word_wr_valid   (acl_word_wr_valid),
    .acl_word_wr_ready   (acl_word_wr_ready),
    .acl_word_wr_level   (acl_word_wr_level),
    .acl_word_wr_commit  (acl_word_wr_commit),
    .acl_rule_wr_valid   (acl_rule_wr_valid),
    .acl_rule_wr_ready   (acl_rule_wr_ready),
    .acl_rule_wr_commit  (acl_rule_wr_commit),
    .eng_key             (eng_key),
    .pipe_empty          (u_csr.csr_pipe_empty)
);
