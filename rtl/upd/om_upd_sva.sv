module om_upd_sva #(
    parameter GROUP_BITS = 12,
    parameter SLOT_BITS = 14,
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS = 9
) (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  1:0] m_axi_bresp,
    input logic         upd_init_done,
    input logic         upd_ring_reset,
    input logic         upd_cmd_cons_wr,
    input logic [ 19:0] upd_cmd_cons_wdata,
    input logic [ 19:0] upd_cmd_cons,
    input logic         upd_reset_done,
    input logic         upd_tok_valid,
    input logic [ 32:0] upd_tok_mask,
    input logic         upd_tok_ready,
    input logic         upd_fence_drained,
    input logic         mem_wr_valid,
    input logic         mem_wr_ready,
    input logic [  2:0] mem_wr_level,
    input logic [  3:0] mem_wr_tile,
    input logic [  9:0] mem_wr_word,
    input logic [255:0] mem_wr_data,
    input logic         mem_wr_commit,
    input logic [  7:0] mem_posted_landed,
    input logic         mem_map_wr_valid,
    input logic         mem_map_wr_ready,
    input logic [  2:0] mem_map_wr_level,
    input logic [  3:0] mem_map_wr_tile,
    input logic [  1:0] mem_map_wr_engine,
    input logic         dir_rec_wr_valid,
    input logic         dir_rec_wr_ready,
    input logic [ 13:0] dir_rec_wr_slot,
    input logic [191:0] dir_rec_wr_data,
    input logic         dir_flip_wr_valid,
    input logic         dir_flip_wr_ready,
    input logic [ 11:0] dir_flip_wr_bucket,
    input logic [ 13:0] dir_flip_wr_d0,
    input logic [ 13:0] dir_flip_wr_d1,
    input logic         dir_flip_wr_last,
    input logic         dir_flip_staged,
    input logic         dir_flip_busy,
    input logic         spt_wr_valid,
    input logic         spt_wr_ready,
    input logic         spt_wr_table,
    input logic [ 12:0] spt_wr_index,
    input logic [ 63:0] spt_wr_data,
    input logic         ecmp_grp_wr_valid,
    input logic         ecmp_grp_wr_ready,
    input logic [ 11:0] ecmp_grp_wr_group,
    input logic [ 63:0] ecmp_grp_wr_data,
    input logic         ecmp_mbr_wr_valid,
    input logic         ecmp_mbr_wr_ready,
    input logic [ 12:0] ecmp_mbr_wr_word,
    input logic [ 63:0] ecmp_mbr_wr_data,
    input logic         ecmp_mbr_wr_commit,
    input logic         ecmp_posted_landed,
    input logic         acl_root_wr_valid,
    input logic         acl_root_wr_ready,
    input logic [  6:0] acl_root_wr_index,
    input logic [ 63:0] acl_root_wr_data,
    input logic         acl_word_wr_valid,
    input logic         acl_word_wr_ready,
    input logic [  2:0] acl_word_wr_level,
    input logic [  9:0] acl_word_wr_word,
    input logic [255:0] acl_word_wr_data,
    input logic         acl_word_wr_commit,
    input logic         acl_rule_wr_valid,
    input logic         acl_rule_wr_ready,
    input logic [ 13:0] acl_rule_wr_addr,
    input logic [383:0] acl_rule_wr_data,
    input logic         acl_rule_wr_commit,
    input logic [  8:0] acl_posted_landed,
    input logic         upd_write_waiting,
    input logic         upd_cnt_command,
    input logic         upd_idle,
    input logic         fetch_push,
    input logic         fetch_ram_read,
    input logic         fetch_pop,
    input logic [  9:0] fetch_ram_count,
    input logic [  9:0] fetch_reserved,
    input logic [  1:0] fetch_out_count,
    input logic         fetch_read_busy,
    input logic         seq_push,
    input logic         seq_pop,
    input logic [  3:0] seq_count,
    input logic         cpl_push,
    input logic [ 63:0] cpl_cookie,
    input logic [ 19:0] cpl_index,
    input logic [  7:0] cpl_code,
    input logic [  7:0] cpl_opcode,
    input logic         cpl_pop,
    input logic         dec_one_go,
    input logic         dec_open_go,
    input logic [255:0] dec_d_data,
    input logic         dec_pop,
    input logic         dec_beat_valid,
    input logic         dec_d_valid,
    input logic         dec_d_last,
    input logic         dec_d_commit,
    input logic [  2:0] dec_d_level,
    input logic [  7:0] dec_d_opcode,
    input logic [  1:0] dec_d_phase,
    input logic         dec_advance,
    input logic         dec_run,
    input logic         dec_hold,
    input logic         dec_cpl_hold,
    input logic         dec_error_now,
    input logic         dec_header,
    input logic         dec_d_header,
    input logic         dec_header_bad,
    input logic         dec_header_error,
    input logic         dec_stop,
    input logic         dec_load,
    input logic         dec_halt,
    input logic         dec_node_beat,
    input logic         dec_node_hand,
    input logic         dec_member_beat,
    input logic         dec_lane_last,
    input logic         dec_words_beat,
    input logic         dec_rules_beat,
    input logic         dec_flip_payload,
    input logic         dec_flip_go,
    input logic         dec_fence_go,
    input logic         dec_stage_post,
    input logic         dec_stage_write,
    input logic         dec_stage_post_ready,
    input logic         dec_stage_room,
    input logic [  7:0] dec_loads,
    input logic [  7:0] dec_frees,
    input logic         cpl_room_now,
    input logic         dec_flip_idle,
    input logic         seq_room,
    input logic         seq_flip_pending,
    input logic [ 32:0] seq_push_mask,
    input logic         flip_sending,
    input logic         dec_member_load,
    input logic         dec_member_pop,
    input logic         dec_member_last,
    input logic         dec_acl_word_load,
    input logic         dec_acl_row_load,
    input logic         dec_acl_last
);

  `include "om_defs.vh"
  `include "om_cmd.vh"
  `include "om_acl_defs.vh"

  localparam SHADOW = 64;
  localparam MAX_BURSTS = 16;

  `include "om_sva_reset.vh"

  // the checks sample the same reset that clears the flops
  /* verilator lint_off SYNCASYNCNET */
  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // AXI4 handshakes hold their payload until taken
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_r_stable :
  assert property (m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      {m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));
  a_b_stable :
  assert property (m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(m_axi_bresp));

  // read bursts: size, length, 4 KiB, nothing before init done
  a_ar_shape :
  assert property (m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
      m_axi_arid == 4'd0 && m_axi_arlen < OM_FETCH_BURST_MAX && m_axi_araddr[4:0] == 5'd0);
  a_ar_page :
  assert property (m_axi_arvalid |-> {1'b0, m_axi_araddr[11:5]} + {1'b0, m_axi_arlen} < 9'd128);
  a_ar_init :
  assert property (m_axi_arvalid |-> upd_init_done);
  a_aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awlen == 8'd0 && m_axi_awsize == 3'd5 &&
      m_axi_awburst == 2'b01 && m_axi_awid == 4'd0);
  a_w_shape :
  assert property (m_axi_wvalid |-> m_axi_wlast && m_axi_wstrb == '1);

  // unit channels and tokens hold until taken
  a_mem_stable :
  assert property (mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable(
      {mem_wr_level, mem_wr_tile, mem_wr_word, mem_wr_data, mem_wr_commit}
  ));
  a_map_stable :
  assert property (mem_map_wr_valid && !mem_map_wr_ready |=> mem_map_wr_valid && $stable(
      {mem_map_wr_level, mem_map_wr_tile, mem_map_wr_engine}
  ));
  a_rec_stable :
  assert property (dir_rec_wr_valid && !dir_rec_wr_ready |=> dir_rec_wr_valid && $stable(
      {dir_rec_wr_slot, dir_rec_wr_data}
  ));
  a_flip_stable :
  assert property (dir_flip_wr_valid && !dir_flip_wr_ready |=> dir_flip_wr_valid && $stable(
      {dir_flip_wr_bucket, dir_flip_wr_d0, dir_flip_wr_d1, dir_flip_wr_last}
  ));
  a_spt_stable :
  assert property (spt_wr_valid && !spt_wr_ready |=> spt_wr_valid && $stable(
      {spt_wr_table, spt_wr_index, spt_wr_data}
  ));
  a_grp_stable :
  assert property (ecmp_grp_wr_valid && !ecmp_grp_wr_ready |=> ecmp_grp_wr_valid && $stable(
      {ecmp_grp_wr_group, ecmp_grp_wr_data}
  ));
  a_mbr_stable :
  assert property (ecmp_mbr_wr_valid && !ecmp_mbr_wr_ready |=> ecmp_mbr_wr_valid && $stable(
      {ecmp_mbr_wr_word, ecmp_mbr_wr_data, ecmp_mbr_wr_commit}
  ));
  a_acl_root_stable :
  assert property (acl_root_wr_valid && !acl_root_wr_ready |=> acl_root_wr_valid && $stable(
      {acl_root_wr_index, acl_root_wr_data}
  ));
  a_acl_word_stable :
  assert property (acl_word_wr_valid && !acl_word_wr_ready |=> acl_word_wr_valid && $stable(
      {acl_word_wr_level, acl_word_wr_word, acl_word_wr_data, acl_word_wr_commit}
  ));
  a_acl_rule_stable :
  assert property (acl_rule_wr_valid && !acl_rule_wr_ready |=> acl_rule_wr_valid && $stable(
      {acl_rule_wr_addr, acl_rule_wr_data, acl_rule_wr_commit}
  ));
  // a word or row taken leaves the channel unless the next one was loaded behind it
  a_acl_word_once :
  assert property (acl_word_wr_valid && acl_word_wr_ready |=> !acl_word_wr_valid || $past(
      dec_acl_word_load
  ));
  a_acl_rule_once :
  assert property (acl_rule_wr_valid && acl_rule_wr_ready |=> !acl_rule_wr_valid || $past(
      dec_acl_row_load
  ));
  // a member word taken leaves the channel unless the next word was loaded behind it
  a_mbr_once :
  assert property (ecmp_mbr_wr_valid && ecmp_mbr_wr_ready |=> !ecmp_mbr_wr_valid || $past(
      dec_member_load
  ));
  a_write_waiting :
  assert property (upd_tok_valid || mem_wr_valid || mem_map_wr_valid || dir_rec_wr_valid ||
      dir_flip_wr_valid || spt_wr_valid || ecmp_grp_wr_valid || ecmp_mbr_wr_valid ||
      acl_root_wr_valid || acl_word_wr_valid || acl_rule_wr_valid |->
      upd_write_waiting);
  // a group on offer only grows until intake takes it
  a_tok_grows :
  assert property (upd_tok_valid && !upd_tok_ready |=> upd_tok_valid && (($past(
      upd_tok_mask
  ) & ~upd_tok_mask) == '0));
  a_tok_mask :
  assert property (upd_tok_valid == (upd_tok_mask != '0));
  a_tok_shared :
  assert property (upd_tok_valid |-> !(upd_tok_mask[OM_TOK_SPT_BIT] && upd_tok_mask[OM_TOK_VDEF_BIT]));
  a_tok_fence_flip :
  assert property (upd_tok_valid && upd_tok_mask[OM_TOK_FENCE_BIT] |-> !upd_tok_mask[OM_TOK_FLIP_BIT]);

  // command queue and token queue never overflow or underflow
  a_fifo_space :
  assert property ({1'b0, fetch_ram_count} + {1'b0, fetch_reserved} <= 11'd512);
  a_fifo_push :
  assert property (fetch_push |-> fetch_reserved != 10'd0);
  a_fifo_read :
  assert property (fetch_ram_read |-> fetch_ram_count != 10'd0);
  a_fifo_out :
  assert property ({1'b0, fetch_out_count} + {2'b0, fetch_read_busy} <= 3'd3);
  a_fifo_pop :
  assert property (fetch_pop |-> fetch_out_count != 2'd0);
  a_seq_push :
  assert property (seq_push |-> seq_count < 4'd8);
  a_seq_pop :
  assert property (seq_pop |-> seq_count != 4'd0);

  // read bursts end with RLAST on the ARLEN-th beat
  logic [7:0] burst_len[0:MAX_BURSTS-1];
  logic [4:0] burst_wr;
  logic [4:0] burst_rd;
  logic [8:0] burst_beat;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire [4:0] bursts_open = burst_wr - burst_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_wr   <= '0;
      burst_rd   <= '0;
      burst_beat <= '0;
    end else begin
      if (ar_fire) begin
        burst_len[burst_wr[3:0]] <= m_axi_arlen;
        burst_wr <= burst_wr + 5'd1;
      end
      if (r_fire) begin
        if (m_axi_rlast) begin
          burst_rd   <= burst_rd + 5'd1;
          burst_beat <= '0;
        end else begin
          burst_beat <= burst_beat + 9'd1;
        end
      end
    end
  end

  a_r_open :
  assert property (r_fire |-> bursts_open != 5'd0);

  // an error completion is queued only once every read burst has ended
  a_error_after_bursts :
  assert property (cpl_push && cpl_code != OM_ERR_NONE |-> bursts_open == 5'd0)
  else $error("error completion queued with %0d read bursts outstanding", bursts_open);
  a_r_last :
  assert property (r_fire && bursts_open != 5'd0 |->
      m_axi_rlast == (burst_beat == {1'b0, burst_len[burst_rd[3:0]]}));
  a_bursts_max :
  assert property (bursts_open <= OM_FETCH_BURSTS_MAX);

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
      sent_now[ACL_COUNTER+level] = dec_loads[6] && !dec_d_commit && dec_d_level == 3'(level);
    end
    sent_now[MEMBER_COUNTER] = dec_loads[4] && !dec_d_commit;
    sent_now[RULE_COUNTER]   = dec_loads[7] && !dec_d_commit;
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
  a_flip_staged :
  assert property (tok_fire && upd_tok_mask[OM_TOK_FLIP_BIT] |-> dir_flip_staged);

  // a started flip writes its entries whatever stops the ring behind it
  a_flip_runs :
  assert property (flip_sending && !dir_flip_wr_valid |=> dir_flip_wr_valid || !flip_sending);

  // decoder events, from its stage signals
  localparam [1:0] PHASE_FIRST = 2'd0;
  wire dec_start = dec_one_go || dec_open_go;
  wire [255:0] dec_start_data = dec_d_data;
  wire dec_mbr_load = dec_loads[4];
  wire dec_word_load = dec_loads[6];
  wire dec_row_load = dec_loads[7];
  wire dec_dispatch = dec_stage_post || dec_stage_write || dec_loads != '0 || dec_flip_go ||
      dec_fence_go;
  wire dec_posted = dec_stage_post || ((dec_mbr_load || dec_word_load || dec_row_load) &&
      !dec_d_commit);
  wire dec_lanes_left = dec_member_beat && !dec_lane_last;

  // The stall causes the specification names: a full posted queue, full staging slots, a commit
  // queue still holding an earlier commit, no room for an entry or a completion, a flip waiting
  // for its bank, a held completion.
  wire row_complete = dec_rules_beat && dec_d_phase != PHASE_FIRST;
  wire single = dec_header && !dec_header_bad && dec_d_last;
  wire flip_header = dec_header && !dec_header_bad && dec_d_opcode == OM_OP_FLIP;
  logic single_free;
  always_comb begin
    case (dec_d_opcode)
      OM_OP_REASSIGN: single_free = dec_frees[0];
      OM_OP_RECORD: single_free = dec_frees[1];
      OM_OP_ENTRY: single_free = dec_frees[2];
      OM_OP_GROUP: single_free = dec_frees[3];
      OM_OP_ACL_ROOT: single_free = dec_frees[5];
      default: single_free = 1'b1;
    endcase
  end
  wire stall_posted = (dec_node_beat && !dec_d_commit && !dec_stage_post_ready) ||
      (dec_member_beat && !dec_frees[4]) || (dec_words_beat && !dec_frees[6]) ||
      (row_complete && !dec_frees[7]);
  wire stall_commit = (dec_node_beat && dec_d_commit && !dec_stage_room) || (single && !single_free);
  wire needs_entry = single || (dec_node_beat && dec_node_hand) ||
      ((dec_member_beat || dec_words_beat || row_complete) && dec_d_commit) ||
      (dec_flip_payload && dec_d_last);
  wire stall_flip = (flip_header && !dec_flip_idle) ||
      (dec_flip_payload && dec_d_last && (dir_flip_busy || seq_flip_pending));
  wire dec_stall = stall_posted || stall_commit || (needs_entry && !seq_room) ||
      (single && dec_d_opcode == OM_OP_FENCE && !cpl_room_now) || stall_flip ||
      (dec_d_header && dec_cpl_hold);

  // the decoder: one beat per cycle while nothing stalls, nothing written for a refused command
  // or for beats behind an error, a halt, a ring reset or a consumer write
  a_rate_pop :
  assert property (dec_beat_valid && dec_run && !dec_hold && (!dec_d_valid || dec_advance) |->
      dec_pop);
  a_rate_advance :
  assert property (dec_d_valid && dec_run && !dec_hold && !dec_error_now && !dec_stall &&
      !dec_lanes_left |-> dec_advance);
  a_refused_nothing :
  assert property (dec_header_error |-> !dec_dispatch);

  logic blocked;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) blocked <= 1'b0;
    else if (dec_load) blocked <= 1'b0;
    else if (dec_error_now || dec_halt || dec_stop) blocked <= 1'b1;
  end

  a_blocked_nothing :
  assert property ((blocked || dec_stop) && !dec_load |-> !dec_dispatch && !dec_pop);

  // a command's commits are handed with its last beat, after every posted word of it
  logic [31:0] command_number;
  logic [31:0] handed_command;
  logic handed_any;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_number <= '0;
      handed_command <= '0;
      handed_any     <= 1'b0;
    end else begin
      if (dec_start) command_number <= command_number + 1;
      if (seq_push && !seq_push_mask[OM_TOK_FENCE_BIT]) begin
        handed_command <= command_number;
        handed_any     <= 1'b1;
      end
    end
  end

  a_posted_before_hand :
  assert property (dec_posted |-> !(handed_any && handed_command == command_number));

  // a fence or an error takes its group place and its completion slot in one cycle
  a_fence_one_cycle :
  assert property (cpl_push |-> seq_push && seq_push_mask == MASK_BITS'(1) << OM_TOK_FENCE_BIT);
  a_fence_cpl :
  assert property (seq_push && seq_push_mask[OM_TOK_FENCE_BIT] |-> cpl_push);

  // A ring reset or a consumer write, seen a cycle after the register file accepted it: no
  // command starts and no completion enters the queue at the next edge, and a written index
  // reads back from then on.
  a_reset_no_start :
  assert property (upd_ring_reset || upd_cmd_cons_wr |-> !dec_start && !cpl_push);
  a_cons_written :
  assert property (upd_cmd_cons_wr && upd_reset_done && !upd_ring_reset |=> upd_cmd_cons == $past(
      upd_cmd_cons_wdata
  ));

  // ECMP writes against the header of their command: every word of a member write once, in
  // order, a committed word only with the command's last beat, and only entries that passed
  // the checks
  localparam [12:0] GROUP_LIMIT = 13'd1 << GROUP_BITS;
  localparam [15:0] SLOT_LIMIT = 16'd1 << SLOT_BITS;
  localparam [14:0] WORD_LIMIT = 15'd1 << (SLOT_BITS - 1);

  logic [255:0] header;
  logic [10:0] member_loads;
  logic member_new;
  wire [7:0] header_opcode = header[OM_OPCODE_MSB:OM_OPCODE_LSB];
  wire [12:0] header_first = header[OM_MBRW_WORD_MSB:OM_MBRW_WORD_LSB];
  wire [10:0] header_count = 11'(header[OM_MBRW_CNTM1_MSB:OM_MBRW_CNTM1_LSB]) + 11'd1;
  wire header_commit = header[OM_MBRW_COMMIT_BIT];
  wire  [ 15:0] group_end = 16'(ecmp_grp_wr_data[OM_GRP_BASE_MSB:OM_GRP_BASE_LSB]) +
      16'(ecmp_grp_wr_data[OM_GRP_SIZE_MSB:OM_GRP_SIZE_LSB]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header       <= '0;
      member_loads <= '0;
      member_new   <= 1'b0;
    end else begin
      member_new <= dec_member_load;
      if (dec_start) begin
        header       <= dec_start_data;
        member_loads <= '0;
      end else if (dec_member_load) begin
        member_loads <= member_loads + 11'd1;
      end
    end
  end

  a_member_load_kind :
  assert property (dec_member_load |-> header_opcode == OM_OP_MEMBER &&
      member_loads < header_count);
  a_member_word :
  assert property (member_new |-> ecmp_mbr_wr_valid &&
      ecmp_mbr_wr_commit == header_commit &&
      14'(ecmp_mbr_wr_word) == 14'(header_first) + 14'(member_loads) - 14'd1);
  a_member_range :
  assert property (ecmp_mbr_wr_valid |-> 15'(ecmp_mbr_wr_word) < WORD_LIMIT);
  a_member_done :
  assert property (upd_cnt_command && header_opcode == OM_OP_MEMBER |->
      member_loads == header_count);
  a_member_commit_whole :
  assert property (member_new && ecmp_mbr_wr_commit |-> $past(
      dec_member_pop && dec_member_last
  ) && header_count == 11'd1);
  a_group_entry :
  assert property (ecmp_grp_wr_valid |-> 13'(ecmp_grp_wr_group) < GROUP_LIMIT &&
      !ecmp_grp_wr_data[OM_GRP_BASE_LSB] &&
      ecmp_grp_wr_data[OM_GRP_SIZE_MSB:OM_GRP_SIZE_LSB] <= 11'(OM_GROUP_SIZE_MAX) &&
      group_end <= SLOT_LIMIT);
  a_group_header :
  assert property (ecmp_grp_wr_valid && !$past(
      ecmp_grp_wr_valid
  ) |-> header_opcode == OM_OP_GROUP &&
      ecmp_grp_wr_group == header[OM_GRPW_GROUP_MSB:OM_GRPW_GROUP_LSB] &&
      ecmp_grp_wr_data == header[OM_GRPW_DATA_MSB:OM_GRPW_DATA_LSB]);

  // ACL writes against the header of their command: every word and row once, in order, in
  // range and checked, a commit only as the single write of its command
  localparam [10:0] ACL_WORD_LIMIT = 11'd1 << ACL_WORD_BITS;
  localparam [14:0] RULE_LIMIT = 15'd1 << (ACL_ROW_BITS + OM_ACL_BANK_BITS);

  logic [13:0] acl_loads;
  logic acl_word_new;
  logic acl_row_new;
  wire [9:0] header_acl_first = header[OM_ACLW_WORD_MSB:OM_ACLW_WORD_LSB];
  wire [13:0] header_acl_count = 14'(header[OM_ACLW_CNTM1_MSB:OM_ACLW_CNTM1_LSB]) + 14'd1;
  wire [13:0] header_rule_first = {
    header[OM_RULEW_ROW_MSB:OM_RULEW_ROW_LSB], header[OM_RULEW_BANK_MSB:OM_RULEW_BANK_LSB]
  };
  wire [13:0] header_rule_count = 14'(header[OM_RULEW_CNTM1_MSB:OM_RULEW_CNTM1_LSB]) + 14'd1;
  wire  [13:0] header_acl_total = header_opcode == OM_OP_RULES ? header_rule_count :
      header_acl_count;
  wire  [ 7:0] rule_len_max = acl_rule_wr_data[OM_RULE_FAMILY_BIT] ? 8'(OM_RULE_LEN_MAX_IPV6) :
      8'(OM_RULE_LEN_MAX_IPV4);
  wire         rule_fields_ok =
      acl_rule_wr_data[OM_RULE_SLEN_MSB:OM_RULE_SLEN_LSB] <= rule_len_max &&
      acl_rule_wr_data[OM_RULE_DLEN_MSB:OM_RULE_DLEN_LSB] <= rule_len_max &&
      acl_rule_wr_data[OM_RULE_SPORT_LO_MSB:OM_RULE_SPORT_LO_LSB] <=
      acl_rule_wr_data[OM_RULE_SPORT_HI_MSB:OM_RULE_SPORT_HI_LSB] &&
      acl_rule_wr_data[OM_RULE_DPORT_LO_MSB:OM_RULE_DPORT_LO_LSB] <=
      acl_rule_wr_data[OM_RULE_DPORT_HI_MSB:OM_RULE_DPORT_HI_LSB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_loads    <= '0;
      acl_word_new <= 1'b0;
      acl_row_new  <= 1'b0;
    end else begin
      acl_word_new <= dec_acl_word_load;
      acl_row_new  <= dec_acl_row_load;
      if (dec_start) acl_loads <= '0;
      else if (dec_acl_word_load || dec_acl_row_load) acl_loads <= acl_loads + 14'd1;
    end
  end

  a_acl_word_load_kind :
  assert property (dec_acl_word_load |-> header_opcode == OM_OP_ACL_WORDS &&
      acl_loads < header_acl_count);
  a_acl_row_load_kind :
  assert property (dec_acl_row_load |-> header_opcode == OM_OP_RULES &&
      acl_loads < header_rule_count);
  a_acl_word :
  assert property (acl_word_new |-> acl_word_wr_valid &&
      acl_word_wr_commit == header[OM_ACLW_COMMIT_BIT] &&
      acl_word_wr_level == header[OM_ACLW_LEVEL_LSB+:3] &&
      11'(acl_word_wr_word) == 11'(header_acl_first) + 11'(acl_loads) - 11'd1);
  a_acl_row :
  assert property (acl_row_new |-> acl_rule_wr_valid &&
      acl_rule_wr_commit == header[OM_RULEW_COMMIT_BIT] &&
      acl_rule_wr_addr == header_rule_first + acl_loads - 14'd1);
  a_acl_word_range :
  assert property (acl_word_wr_valid |-> 11'(acl_word_wr_word) < ACL_WORD_LIMIT);
  a_acl_rule_range :
  assert property (acl_rule_wr_valid |-> 15'(acl_rule_wr_addr) < RULE_LIMIT);
  a_acl_rule_checked :
  assert property (acl_rule_wr_valid |-> !acl_rule_wr_data[OM_RULE_TYPE_MSB] &&
      acl_rule_wr_data[OM_RULE_RSVD_MSB:OM_RULE_RSVD_LSB] == '0 &&
      (acl_rule_wr_data[OM_RULE_TYPE_MSB:OM_RULE_TYPE_LSB] != OM_RULE_TYPE_RULE || rule_fields_ok));
  a_acl_commit_whole :
  assert property ((acl_word_new && acl_word_wr_commit) || (acl_row_new && acl_rule_wr_commit) |->
      $past(
      dec_acl_last
  ) && acl_loads == 14'd1 && header_acl_total == 14'd1);
  a_acl_done :
  assert property (upd_cnt_command && (header_opcode == OM_OP_ACL_WORDS ||
      header_opcode == OM_OP_RULES) |-> acl_loads == header_acl_total);
  a_acl_root_header :
  assert property (acl_root_wr_valid && !$past(
      acl_root_wr_valid
  ) |-> header_opcode == OM_OP_ACL_ROOT && acl_root_wr_index ==
      {header[OM_ROOTW_FAMILY_BIT], header[OM_ROOTW_ACL_MSB:OM_ROOTW_ACL_LSB]} &&
      acl_root_wr_data == header[OM_ROOTW_DATA_MSB:OM_ROOTW_DATA_LSB] &&
      acl_root_wr_data[OM_ACLR_RSVD_MSB:OM_ACLR_RSVD_LSB] == '0);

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
      m_axi_wdata[OM_CPL_COOKIE_MSB:OM_CPL_COOKIE_LSB] == pend_cookie[pend_rd[2:0]] &&
      m_axi_wdata[OM_CPL_INDEX_MSB:OM_CPL_INDEX_LSB] == {12'd0, pend_index[pend_rd[2:0]]} &&
      m_axi_wdata[OM_CPL_CODE_MSB:OM_CPL_CODE_LSB] == pend_code[pend_rd[2:0]] &&
      m_axi_wdata[OM_CPL_OPCODE_MSB:OM_CPL_OPCODE_LSB] == pend_opcode[pend_rd[2:0]]);

endmodule

bind om_upd om_upd_sva #(
    .GROUP_BITS(GROUP_BITS),
    .SLOT_BITS(SLOT_BITS),
    .ACL_WORD_BITS(ACL_WORD_BITS),
    .ACL_ROW_BITS(ACL_ROW_BITS)
) u_om_upd_sva (
    .fetch_push(u_fetch.push),
    .fetch_ram_read(u_fetch.ram_read),
    .fetch_pop(u_fetch.pop),
    .fetch_ram_count(u_fetch.ram_count),
    .fetch_reserved(u_fetch.reserved_q),
    .fetch_out_count(u_fetch.out_count_q),
    .fetch_read_busy(u_fetch.read_busy_q),
    .seq_push(u_seq.seq_push),
    .seq_pop(u_seq.queue_pop),
    .seq_count(u_seq.queue_count_q),
    .cpl_push(u_dec.cpl_push),
    .cpl_cookie(u_dec.cpl_cookie),
    .cpl_index(u_dec.cpl_index),
    .cpl_code(u_dec.cpl_code),
    .cpl_opcode(u_dec.cpl_opcode),
    .cpl_pop(u_cpl.pop),
    .dec_one_go(u_dec.one_go),
    .dec_open_go(u_dec.open_go),
    .dec_d_data(u_dec.d_data),
    .dec_pop(u_dec.dec_beat_pop),
    .dec_beat_valid(u_dec.dec_beat_valid),
    .dec_d_valid(u_dec.d_valid),
    .dec_d_last(u_dec.d_last),
    .dec_d_commit(u_dec.d_commit),
    .dec_d_level(u_dec.d_level),
    .dec_d_opcode(u_dec.d_opcode),
    .dec_d_phase(u_dec.d_phase),
    .dec_advance(u_dec.advance),
    .dec_run(u_dec.run),
    .dec_hold(u_dec.hold_halt),
    .dec_cpl_hold(u_dec.cpl_hold),
    .dec_error_now(u_dec.error_now),
    .dec_header(u_dec.header),
    .dec_d_header(u_dec.d_header),
    .dec_header_bad(u_dec.header_bad),
    .dec_header_error(u_dec.header_error),
    .dec_stop(u_dec.dec_stop),
    .dec_load(u_dec.dec_load),
    .dec_halt(u_dec.dec_halt),
    .dec_node_beat(u_dec.node_beat),
    .dec_node_hand(u_dec.node_hand),
    .dec_member_beat(u_dec.member_beat),
    .dec_lane_last(u_dec.lane_last),
    .dec_words_beat(u_dec.words_beat),
    .dec_rules_beat(u_dec.rules_beat),
    .dec_flip_payload(u_dec.flip_payload),
    .dec_flip_go(u_dec.flip_go),
    .dec_fence_go(u_dec.fence_go),
    .dec_stage_post(u_dec.stage_post),
    .dec_stage_write(u_dec.stage_write),
    .dec_stage_post_ready(u_dec.stage_post_ready),
    .dec_stage_room(u_dec.stage_room),
    .dec_loads({
      u_dec.row_load,
      u_dec.word_load,
      u_dec.root_load,
      u_dec.mbr_load,
      u_dec.grp_load,
      u_dec.spt_load,
      u_dec.rec_load,
      u_dec.map_load
    }),
    .dec_frees({
      u_dec.rule_free,
      u_dec.word_free,
      u_dec.root_free,
      u_dec.mbr_free,
      u_dec.grp_free,
      u_dec.spt_free,
      u_dec.rec_free,
      u_dec.map_free
    }),
    .dec_flip_idle(u_dec.flip_idle),
    .cpl_room_now(u_cpl.cpl_room),
    .seq_room(u_seq.seq_room),
    .seq_flip_pending(u_seq.seq_flip_pending),
    .seq_push_mask(u_seq.seq_push_mask),
    .flip_sending(u_dec.u_flip.sending_q),
    .dec_member_load(u_dec.mbr_load),
    .dec_member_pop(u_dec.member_go && u_dec.lane_last),
    .dec_member_last(u_dec.d_last),
    .dec_acl_word_load(u_dec.word_load),
    .dec_acl_row_load(u_dec.row_load),
    .dec_acl_last(u_dec.d_last && (u_dec.words_go || u_dec.row_go)),
    .*
);
