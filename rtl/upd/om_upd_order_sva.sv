module om_upd_order_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [111:0] cpl_record,
    input logic         upd_tok_valid,
    input logic [ 32:0] upd_tok_mask,
    input logic         upd_tok_ready,
    input logic         upd_fence_drained,
    input logic         mem_wr_valid,
    input logic         mem_wr_ready,
    input logic [  2:0] mem_wr_level,
    input logic         mem_wr_commit,
    input logic [  7:0] mem_posted_landed,
    input logic         mem_map_wr_valid,
    input logic         mem_map_wr_ready,
    input logic [  2:0] mem_map_wr_level,
    input logic         dir_rec_wr_valid,
    input logic         dir_rec_wr_ready,
    input logic         dir_flip_wr_valid,
    input logic         dir_flip_wr_ready,
    input logic         dir_flip_wr_last,
    input logic         dir_flip_staged,
    input logic         spt_wr_valid,
    input logic         spt_wr_ready,
    input logic         ecmp_grp_wr_valid,
    input logic         ecmp_grp_wr_ready,
    input logic         ecmp_mbr_wr_valid,
    input logic         ecmp_mbr_wr_ready,
    input logic         ecmp_mbr_wr_commit,
    input logic         ecmp_posted_landed,
    input logic         acl_root_wr_valid,
    input logic         acl_root_wr_ready,
    input logic         acl_word_wr_valid,
    input logic         acl_word_wr_ready,
    input logic [  2:0] acl_word_wr_level,
    input logic         acl_word_wr_commit,
    input logic         acl_rule_wr_valid,
    input logic         acl_rule_wr_ready,
    input logic         acl_rule_wr_commit,
    input logic [  8:0] acl_posted_landed,
    input logic         upd_idle,
    input logic         dir_flip_busy,
    input logic         seq_push,
    input logic         cpl_push,
    input logic [ 63:0] cpl_cookie,
    input logic [ 19:0] cpl_index,
    input logic [  7:0] cpl_code,
    input logic [  7:0] cpl_opcode,
    input logic         cpl_pop,
    input logic         dec_d_commit,
    input logic [  2:0] dec_d_level,
    input logic         dec_stage_post,
    input logic         dec_mbr_load,
    input logic         dec_word_load,
    input logic         dec_row_load,
    input logic [ 32:0] seq_push_mask
);

  `include "om_defs.vh"
  `include "om_cmd.vh"

  localparam SHADOW = 64;

  `include "om_sva_reset.vh"

  // the checks sample the same reset that clears the flops
  /* verilator lint_off SYNCASYNCNET */
  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // One entry per command with commits, per fence and per error, in ring order: a token carries
  // a run of whole entries, and every entry's posted writes landed before it.
  localparam MASK_BITS = OM_TOK_MASK_BITS;
  localparam MEMBER_COUNTER = OM_LEVELS;
  localparam ACL_COUNTER = OM_LEVELS + 1;
  localparam RULE_COUNTER = ACL_COUNTER + OM_LEVELS;
  localparam COUNTERS = RULE_COUNTER + 1;
  localparam ENTRIES_MAX = 40;

  wire                 mem_fire = mem_wr_valid && mem_wr_ready;
  wire                 tok_fire = upd_tok_valid && upd_tok_ready;
  wire                 aw_fire = m_axi_awvalid && m_axi_awready;
  wire                 w_fire = m_axi_wvalid && m_axi_wready;
  wire                 flip_fire = dir_flip_wr_valid && dir_flip_wr_ready;
  wire                 grp_fire = ecmp_grp_wr_valid && ecmp_grp_wr_ready;
  wire                 mbr_fire = ecmp_mbr_wr_valid && ecmp_mbr_wr_ready;
  wire                 root_fire = acl_root_wr_valid && acl_root_wr_ready;
  wire                 word_fire = acl_word_wr_valid && acl_word_wr_ready;
  wire                 rule_fire = acl_rule_wr_valid && acl_rule_wr_ready;

  // posted writes dispatched by the decoder, taken by their units and landed, per memory level,
  // member table, ACL level and rule RAM
  logic [        31:0] posted_sent                                        [0:COUNTERS-1];
  logic [        31:0] posted_taken                                       [0:COUNTERS-1];
  logic [        31:0] posted_landed                                      [0:COUNTERS-1];
  logic [        31:0] posted_snap                                        [0:COUNTERS-1];
  logic [COUNTERS-1:0] sent_now;
  always_comb begin
    sent_now = '0;
    for (int level = 0; level < OM_LEVELS; level++) begin
      sent_now[level] = dec_stage_post && dec_d_level == 3'(level);
      sent_now[ACL_COUNTER+level] = dec_word_load && !dec_d_commit && dec_d_level == 3'(level);
    end
    sent_now[MEMBER_COUNTER] = dec_mbr_load && !dec_d_commit;
    sent_now[RULE_COUNTER]   = dec_row_load && !dec_d_commit;
    for (int level = 0; level < COUNTERS; level++)
    posted_snap[level] = posted_sent[level] + 32'(sent_now[level]);
  end

  // the same snapshot from the ports alone, taken a cycle after the push: the words taken by then
  // and the word held in each channel, as the proof of the update engine counts it
  logic [31:0] posted_seen[0:COUNTERS-1];
  always_comb begin
    for (int level = 0; level < COUNTERS; level++) posted_seen[level] = posted_taken[level];
    for (int level = 0; level < OM_LEVELS; level++) begin
      if (mem_wr_valid && !mem_wr_commit && mem_wr_level == 3'(level))
        posted_seen[level] = posted_taken[level] + 1;
      if (acl_word_wr_valid && !acl_word_wr_commit && acl_word_wr_level == 3'(level))
        posted_seen[ACL_COUNTER+level] = posted_taken[ACL_COUNTER+level] + 1;
    end
    if (ecmp_mbr_wr_valid && !ecmp_mbr_wr_commit)
      posted_seen[MEMBER_COUNTER] = posted_taken[MEMBER_COUNTER] + 1;
    if (acl_rule_wr_valid && !acl_rule_wr_commit)
      posted_seen[RULE_COUNTER] = posted_taken[RULE_COUNTER] + 1;
  end
  logic [31:0] seen_snap[0:SHADOW-1][0:COUNTERS-1];
  logic snap_due;
  logic [6:0] snap_slot;

  logic [MASK_BITS-1:0] shadow_mask[0:SHADOW-1];
  logic [6:0] tok_entries;
  logic tok_whole;
  logic tok_landed;
  logic tok_seen_landed;
  logic tok_fence_last;
  logic [MASK_BITS-1:0] tok_union;
  logic [31:0] shadow_snap[0:SHADOW-1][0:COUNTERS-1];
  logic [6:0] shadow_wr;
  logic [6:0] shadow_rd;

  // An entry waits for every posted word dispatched up to its own cycle, that cycle's included.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int level = 0; level < COUNTERS; level++) begin
        posted_sent[level]   <= '0;
        posted_taken[level]  <= '0;
        posted_landed[level] <= '0;
      end
      shadow_wr <= '0;
      shadow_rd <= '0;
      snap_due  <= 1'b0;
      snap_slot <= '0;
    end else begin
      snap_due  <= seq_push;
      snap_slot <= shadow_wr;
      if (snap_due) begin
        for (int level = 0; level < COUNTERS; level++) begin
          seen_snap[snap_slot[5:0]][level] <= posted_seen[level];
        end
      end
      for (int level = 0; level < COUNTERS; level++) posted_sent[level] <= posted_snap[level];
      for (int level = 0; level < OM_LEVELS; level++) begin
        if (mem_fire && !mem_wr_commit && mem_wr_level == 3'(level))
          posted_taken[level] <= posted_taken[level] + 1;
        if (mem_posted_landed[level]) posted_landed[level] <= posted_landed[level] + 1;
        if (word_fire && !acl_word_wr_commit && acl_word_wr_level == 3'(level))
          posted_taken[ACL_COUNTER+level] <= posted_taken[ACL_COUNTER+level] + 1;
      end
      if (mbr_fire && !ecmp_mbr_wr_commit)
        posted_taken[MEMBER_COUNTER] <= posted_taken[MEMBER_COUNTER] + 1;
      if (ecmp_posted_landed) posted_landed[MEMBER_COUNTER] <= posted_landed[MEMBER_COUNTER] + 1;
      if (rule_fire && !acl_rule_wr_commit)
        posted_taken[RULE_COUNTER] <= posted_taken[RULE_COUNTER] + 1;
      for (int level = 0; level <= OM_LEVELS; level++) begin
        if (acl_posted_landed[level])
          posted_landed[ACL_COUNTER+level] <= posted_landed[ACL_COUNTER+level] + 1;
      end

      if (seq_push) begin
        shadow_mask[shadow_wr[5:0]] <= seq_push_mask;
        for (int level = 0; level < COUNTERS; level++) begin
          shadow_snap[shadow_wr[5:0]][level] <= posted_snap[level];
        end
        shadow_wr <= shadow_wr + 7'd1;
      end
      if (tok_fire) shadow_rd <= shadow_rd + tok_entries;
    end
  end

  // the run of oldest entries whose commits make up the group on the port
  always_comb begin
    tok_entries = '0;
    tok_union   = '0;
    tok_whole   = 1'b0;
    for (int k = 0; k < ENTRIES_MAX; k++) begin
      if (!tok_whole && 7'(k) < shadow_wr - shadow_rd) begin
        tok_union = tok_union | shadow_mask[6'(shadow_rd+7'(k))];
        if (tok_union == upd_tok_mask) begin
          tok_whole   = 1'b1;
          tok_entries = 7'(k + 1);
        end
      end
    end
    tok_landed = 1'b1;
    tok_seen_landed = 1'b1;
    tok_fence_last = 1'b1;
    for (int k = 0; k < ENTRIES_MAX; k++) begin
      if (7'(k) < tok_entries) begin
        for (int level = 0; level < COUNTERS; level++) begin
          if (posted_landed[level] < shadow_snap[6'(shadow_rd+7'(k))][level]) tok_landed = 1'b0;
          if (posted_landed[level] < seen_snap[6'(shadow_rd+7'(k))][level]) tok_seen_landed = 1'b0;
        end
        if (shadow_mask[6'(shadow_rd+7'(k))][OM_TOK_FENCE_BIT] && 7'(k + 1) != tok_entries)
          tok_fence_last = 1'b0;
      end
    end
  end

  a_tok_order :
  assert property (tok_fire |-> tok_whole);
  a_tok_after_posted :
  assert property (tok_fire |-> tok_landed);
  a_tok_after_seen :
  assert property (tok_fire |-> tok_seen_landed && !(snap_due && snap_slot - shadow_rd < tok_entries));
  logic posted_counts_ok;
  always_comb begin
    posted_counts_ok = 1'b1;
    for (int level = 0; level < COUNTERS; level++) begin
      if (posted_landed[level] > posted_taken[level] || posted_taken[level] > posted_sent[level])
        posted_counts_ok = 1'b0;
    end
  end
  // a unit takes only posted words the decoder dispatched, and lands only those it took
  a_posted_counts :
  assert property (posted_counts_ok);
  a_tok_fence_last :
  assert property (tok_fire |-> tok_fence_last);
  a_shadow_room :
  assert property (shadow_wr - shadow_rd <= 7'd32);

  // commits handed on, taken by their units and applied by tokens, per RAM: a token applies only
  // a commit that its unit holds, and every handed commit reaches exactly one token
  localparam CLASSES = 31;
  logic [CLASSES-1:0] hand_now;
  logic [CLASSES-1:0] take_now;
  logic [CLASSES-1:0] apply_now;
  logic [31:0] handed[0:CLASSES-1];
  logic [31:0] taken[0:CLASSES-1];
  logic [31:0] applied[0:CLASSES-1];

  function automatic logic [CLASSES-1:0] mask_classes(input logic [MASK_BITS-1:0] mask);
    logic [CLASSES-1:0] classes;
    classes = '0;
    for (int ram = 0; ram < 8; ram++) begin
      classes[ram] = mask[OM_TOK_NODE_LSB+ram];
      classes[8+ram] = mask[OM_TOK_MAP_LSB+ram];
      classes[22+ram] = mask[OM_TOK_ACL_LEVEL_LSB+ram];
    end
    classes[16] = mask[OM_TOK_RECORD_BIT];
    classes[17] = mask[OM_TOK_SPT_BIT] || mask[OM_TOK_VDEF_BIT];
    classes[18] = mask[OM_TOK_FLIP_BIT];
    classes[19] = mask[OM_TOK_GROUP_BIT];
    classes[20] = mask[OM_TOK_MEMBER_BIT];
    classes[21] = mask[OM_TOK_ACL_ROOT_BIT];
    classes[30] = mask[OM_TOK_ACL_RULE_BIT];
    return classes;
  endfunction

  always_comb begin
    hand_now  = seq_push ? mask_classes(seq_push_mask) : '0;
    apply_now = tok_fire ? mask_classes(upd_tok_mask) : '0;
    take_now  = '0;
    for (int ram = 0; ram < 8; ram++) begin
      take_now[ram] = mem_fire && mem_wr_commit && mem_wr_level == 3'(ram);
      take_now[8+ram] = mem_map_wr_valid && mem_map_wr_ready && mem_map_wr_level == 3'(ram);
      take_now[22+ram] = word_fire && acl_word_wr_commit && acl_word_wr_level == 3'(ram);
    end
    take_now[16] = dir_rec_wr_valid && dir_rec_wr_ready;
    take_now[17] = spt_wr_valid && spt_wr_ready;
    take_now[18] = flip_fire && dir_flip_wr_last;
    take_now[19] = grp_fire;
    take_now[20] = mbr_fire && ecmp_mbr_wr_commit;
    take_now[21] = root_fire;
    take_now[30] = rule_fire && acl_rule_wr_commit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ram = 0; ram < CLASSES; ram++) begin
        handed[ram]  <= '0;
        taken[ram]   <= '0;
        applied[ram] <= '0;
      end
    end else begin
      for (int ram = 0; ram < CLASSES; ram++) begin
        handed[ram]  <= handed[ram] + 32'(hand_now[ram]);
        taken[ram]   <= taken[ram] + 32'(take_now[ram]);
        applied[ram] <= applied[ram] + 32'(apply_now[ram]);
      end
    end
  end

  logic commit_counts_ok;
  logic commit_applied_ok;
  logic commit_idle_ok;
  always_comb begin
    commit_counts_ok = 1'b1;
    commit_applied_ok = 1'b1;
    commit_idle_ok = 1'b1;
    for (int ram = 0; ram < CLASSES; ram++) begin
      // the flip's toggle is handed when its entries start, before they reach om_dir
      if (ram != 18 && taken[ram] + 32'(take_now[ram]) > handed[ram] + 32'(hand_now[ram]))
        commit_counts_ok = 1'b0;
      if (apply_now[ram] && applied[ram] >= taken[ram]) commit_applied_ok = 1'b0;
      if (applied[ram] != taken[ram] || taken[ram] != handed[ram]) commit_idle_ok = 1'b0;
    end
  end

  a_commit_taken_handed :
  assert property (commit_counts_ok);
  a_commit_applied_taken :
  assert property (commit_applied_ok);
  a_commit_one_token :
  assert property (upd_idle |-> commit_idle_ok);
  a_idle_flip_done :
  assert property (upd_idle |-> !$past(dir_flip_busy));
  a_flip_staged :
  assert property (tok_fire && upd_tok_mask[OM_TOK_FLIP_BIT] |-> dir_flip_staged);


  // pending completions: each waits for its own drain and they are written in ring order
  logic [63:0] pend_cookie[0:7];
  logic [19:0] pend_index[0:7];
  logic [7:0] pend_code[0:7];
  logic [7:0] pend_opcode[0:7];
  logic [3:0] pend_wr;
  logic [3:0] pend_rd;
  logic [31:0] fence_tokens;
  logic [31:0] drains;
  logic [31:0] pushed;
  logic [31:0] resolved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_wr      <= '0;
      pend_rd      <= '0;
      fence_tokens <= '0;
      drains       <= '0;
      pushed       <= '0;
      resolved     <= '0;
    end else begin
      if (cpl_push) begin
        pend_cookie[pend_wr[2:0]] <= cpl_cookie;
        pend_index[pend_wr[2:0]] <= cpl_index;
        pend_code[pend_wr[2:0]] <= cpl_code;
        pend_opcode[pend_wr[2:0]] <= cpl_opcode;
        pend_wr <= pend_wr + 4'd1;
        pushed <= pushed + 1;
      end
      if (cpl_pop) begin
        pend_rd  <= pend_rd + 4'd1;
        resolved <= resolved + 1;
      end
      if (tok_fire && upd_tok_mask[OM_TOK_FENCE_BIT]) fence_tokens <= fence_tokens + 1;
      if (upd_fence_drained) drains <= drains + 1;
    end
  end

  a_pend_room :
  assert property (pend_wr - pend_rd <= 4'd4);
  a_fence_token_owner :
  assert property (tok_fire && upd_tok_mask[OM_TOK_FENCE_BIT] |-> fence_tokens < pushed);
  a_drain_expected :
  assert property (upd_fence_drained |-> drains < fence_tokens);
  a_cpl_after_drain :
  assert property (aw_fire |-> drains > resolved && pend_wr != pend_rd);
  a_cpl_popped_drained :
  assert property (cpl_pop |-> drains > resolved);
  a_cpl_in_order :
  assert property (w_fire |-> pend_wr != pend_rd &&
      cpl_record[OM_CPL_COOKIE_MSB:OM_CPL_COOKIE_LSB] == pend_cookie[pend_rd[2:0]] &&
      cpl_record[OM_CPL_INDEX_MSB:OM_CPL_INDEX_LSB] == {12'd0, pend_index[pend_rd[2:0]]} &&
      cpl_record[OM_CPL_CODE_MSB:OM_CPL_CODE_LSB] == pend_code[pend_rd[2:0]] &&
      cpl_record[OM_CPL_OPCODE_MSB:OM_CPL_OPCODE_LSB] == pend_opcode[pend_rd[2:0]]);

endmodule

bind om_upd om_upd_order_sva u_om_upd_order_sva (
    .seq_push(u_seq.seq_push),
    .seq_push_mask(u_seq.seq_push_mask),
    .cpl_push(u_dec.cpl_push),
    .cpl_cookie(u_dec.cpl_cookie),
    .cpl_index(u_dec.cpl_index),
    .cpl_code(u_dec.cpl_code),
    .cpl_opcode(u_dec.cpl_opcode),
    .cpl_pop(u_cpl.pop),
    .dec_d_commit(u_dec.d_commit),
    .dec_d_level(u_dec.d_level),
    .dec_stage_post(u_dec.stage_post),
    .dec_mbr_load(u_dec.mbr_load),
    .dec_word_load(u_dec.word_load),
    .dec_row_load(u_dec.row_load),
    .cpl_record(m_axi_wdata[111:0]),
    .*
);
