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
    input logic [ 12:0] acl_rule_wr_addr,
    input logic [383:0] acl_rule_wr_data,
    input logic         acl_rule_wr_commit,
    input logic [  8:0] acl_posted_landed,
    input logic         upd_write_waiting,
    input logic         upd_cnt_command,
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
    input logic         dec_release,
    input logic         dec_head_pop,
    input logic [255:0] dec_beat_data,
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

  // every member of a group, in ring order, after the posted writes before it landed
  localparam MASK_BITS = OM_TOK_MASK_BITS;

  // posted writes per level, to the member table, per ACL level and to the rule RAM
  localparam MEMBER_COUNTER = OM_LEVELS;
  localparam ACL_COUNTER = OM_LEVELS + 1;
  localparam RULE_COUNTER = ACL_COUNTER + OM_LEVELS;
  localparam COUNTERS = RULE_COUNTER + 1;

  logic [31:0] posted_taken                                       [0:COUNTERS-1];
  logic [31:0] posted_landed                                      [0:COUNTERS-1];
  logic [ 5:0] shadow_bit                                         [  0:SHADOW-1];
  logic [31:0] shadow_snap                                        [  0:SHADOW-1] [0:COUNTERS-1];
  logic [31:0] shadow_command                                     [  0:SHADOW-1];
  logic [ 6:0] shadow_wr;
  logic [ 6:0] shadow_rd;
  logic        flip_open;

  wire         mem_fire = mem_wr_valid && mem_wr_ready;
  wire         tok_fire = upd_tok_valid && upd_tok_ready;
  wire         aw_fire = m_axi_awvalid && m_axi_awready;
  wire         w_fire = m_axi_wvalid && m_axi_wready;
  wire         flip_fire = dir_flip_wr_valid && dir_flip_wr_ready;
  wire         grp_fire = ecmp_grp_wr_valid && ecmp_grp_wr_ready;
  wire         mbr_fire = ecmp_mbr_wr_valid && ecmp_mbr_wr_ready;
  wire         root_fire = acl_root_wr_valid && acl_root_wr_ready;
  wire         word_fire = acl_word_wr_valid && acl_word_wr_ready;
  wire         rule_fire = acl_rule_wr_valid && acl_rule_wr_ready;

  logic        commit_fire;
  logic [ 5:0] commit_bit;
  logic [ 2:0] commit_sources;
  always_comb begin
    commit_fire    = 1'b0;
    commit_bit     = 6'(OM_TOK_FENCE_BIT);
    commit_sources = 3'd0;
    if (mem_fire && mem_wr_commit) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_NODE_LSB) + 6'(mem_wr_level);
      commit_sources = commit_sources + 3'd1;
    end
    if (mem_map_wr_valid && mem_map_wr_ready) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_MAP_LSB) + 6'(mem_map_wr_level);
      commit_sources = commit_sources + 3'd1;
    end
    if (dir_rec_wr_valid && dir_rec_wr_ready) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_RECORD_BIT);
      commit_sources = commit_sources + 3'd1;
    end
    if (spt_wr_valid && spt_wr_ready) begin
      commit_fire    = 1'b1;
      commit_bit     = spt_wr_table ? 6'(OM_TOK_VDEF_BIT) : 6'(OM_TOK_SPT_BIT);
      commit_sources = commit_sources + 3'd1;
    end
    if (flip_fire && dir_flip_wr_last) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_FLIP_BIT);
      commit_sources = commit_sources + 3'd1;
    end
    if (grp_fire) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_GROUP_BIT);
      commit_sources = commit_sources + 3'd1;
    end
    if (mbr_fire && ecmp_mbr_wr_commit) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_MEMBER_BIT);
      commit_sources = commit_sources + 3'd1;
    end
    if (root_fire) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_ACL_ROOT_BIT);
      commit_sources = commit_sources + 3'd1;
    end
    if (word_fire && acl_word_wr_commit) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_ACL_LEVEL_LSB) + 6'(acl_word_wr_level);
      commit_sources = commit_sources + 3'd1;
    end
    if (rule_fire && acl_rule_wr_commit) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_ACL_RULE_BIT);
      commit_sources = commit_sources + 3'd1;
    end
    if (cpl_push) begin
      commit_fire    = 1'b1;
      commit_bit     = 6'(OM_TOK_FENCE_BIT);
      commit_sources = commit_sources + 3'd1;
    end
  end

  // the group on the port against the oldest members not yet sent
  logic [5:0] tok_members;
  logic [MASK_BITS-1:0] tok_expected;
  logic tok_landed;
  logic tok_fence_last;
  always_comb begin
    tok_members = '0;
    for (int b = 0; b < MASK_BITS; b++) tok_members = tok_members + 6'(upd_tok_mask[b]);
    tok_expected = '0;
    tok_landed = 1'b1;
    tok_fence_last = 1'b1;
    for (int k = 0; k < MASK_BITS; k++) begin
      if (k < tok_members) begin
        tok_expected = tok_expected | (MASK_BITS'(1) << shadow_bit[6'(shadow_rd+7'(k))]);
        for (int level = 0; level < COUNTERS; level++) begin
          if (posted_landed[level] < shadow_snap[6'(shadow_rd+7'(k))][level]) tok_landed = 1'b0;
        end
        if (shadow_bit[6'(shadow_rd+7'(k))] == 6'(OM_TOK_FENCE_BIT) && k + 1 != 32'(tok_members))
          tok_fence_last = 1'b0;
      end
    end
  end

  // commands counted by their headers, and the command of the last member taken
  logic [31:0] command_number;
  logic [31:0] taken_command;
  logic        taken_any;
  wire  [ 6:0] tok_last = shadow_rd + 7'(tok_members) - 7'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_number <= '0;
      taken_command  <= '0;
      taken_any      <= 1'b0;
    end else begin
      if (dec_head_pop) command_number <= command_number + 1;
      if (tok_fire && tok_members != 6'd0) begin
        taken_command <= shadow_command[tok_last[5:0]];
        taken_any     <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int level = 0; level < COUNTERS; level++) begin
        posted_taken[level]  <= '0;
        posted_landed[level] <= '0;
      end
      shadow_wr <= '0;
      shadow_rd <= '0;
      flip_open <= 1'b0;
    end else begin
      for (int level = 0; level < OM_LEVELS; level++) begin
        if (mem_fire && !mem_wr_commit && mem_wr_level == 3'(level))
          posted_taken[level] <= posted_taken[level] + 1;
        if (mem_posted_landed[level]) posted_landed[level] <= posted_landed[level] + 1;
      end
      if (mbr_fire && !ecmp_mbr_wr_commit)
        posted_taken[MEMBER_COUNTER] <= posted_taken[MEMBER_COUNTER] + 1;
      if (ecmp_posted_landed) posted_landed[MEMBER_COUNTER] <= posted_landed[MEMBER_COUNTER] + 1;
      for (int level = 0; level < OM_LEVELS; level++) begin
        if (word_fire && !acl_word_wr_commit && acl_word_wr_level == 3'(level))
          posted_taken[ACL_COUNTER+level] <= posted_taken[ACL_COUNTER+level] + 1;
      end
      if (rule_fire && !acl_rule_wr_commit)
        posted_taken[RULE_COUNTER] <= posted_taken[RULE_COUNTER] + 1;
      for (int level = 0; level <= OM_LEVELS; level++) begin
        if (acl_posted_landed[level])
          posted_landed[ACL_COUNTER+level] <= posted_landed[ACL_COUNTER+level] + 1;
      end
      if (commit_fire) begin
        shadow_bit[shadow_wr[5:0]] <= commit_bit;
        shadow_command[shadow_wr[5:0]] <= command_number;
        for (int level = 0; level < OM_LEVELS; level++) begin
          shadow_snap[shadow_wr[5:0]][level] <= posted_taken[level] +
              ((mem_wr_valid && !mem_wr_commit && mem_wr_level == 3'(level)) ? 1 : 0);
        end
        shadow_snap[shadow_wr[5:0]][MEMBER_COUNTER] <= posted_taken[MEMBER_COUNTER] +
            ((ecmp_mbr_wr_valid && !ecmp_mbr_wr_commit) ? 1 : 0);
        for (int level = 0; level < OM_LEVELS; level++) begin
          shadow_snap[shadow_wr[5:0]][ACL_COUNTER+level] <= posted_taken[ACL_COUNTER+level] +
              ((acl_word_wr_valid && !acl_word_wr_commit && acl_word_wr_level == 3'(level)) ? 1 : 0);
        end
        shadow_snap[shadow_wr[5:0]][RULE_COUNTER] <= posted_taken[RULE_COUNTER] +
            ((acl_rule_wr_valid && !acl_rule_wr_commit) ? 1 : 0);
        shadow_wr <= shadow_wr + 7'd1;
      end
      if (tok_fire) shadow_rd <= shadow_rd + 7'(tok_members);
      if (flip_fire && dir_flip_wr_last) flip_open <= 1'b0;
      else if (dir_flip_wr_valid) flip_open <= 1'b1;
    end
  end

  a_commit_one_source :
  assert property (commit_sources <= 3'd1);
  a_tok_members :
  assert property (tok_fire |-> 7'(tok_members) <= shadow_wr - shadow_rd);
  a_tok_order :
  assert property (tok_fire |-> tok_expected == upd_tok_mask);
  a_tok_after_posted :
  assert property (tok_fire |-> tok_landed);
  a_tok_fence_last :
  assert property (tok_fire |-> tok_fence_last);
  // the commits of one command share one token: no token ends inside a command
  a_command_one_token :
  assert property (tok_fire && shadow_wr - shadow_rd > 7'(tok_members) |->
      shadow_command[tok_last[5:0]] != shadow_command[6'(tok_last+7'd1)]);
  a_command_not_taken :
  assert property (commit_fire |-> !(taken_any && taken_command == command_number) &&
      !(tok_fire && tok_members != 6'd0 && shadow_command[tok_last[5:0]] == command_number));
  a_flip_staged :
  assert property (tok_fire && upd_tok_mask[OM_TOK_FLIP_BIT] |-> dir_flip_staged);
  a_flip_start :
  assert property (dir_flip_wr_valid && !flip_open |-> !dir_flip_busy);
  a_shadow_room :
  assert property (shadow_wr - shadow_rd <= 7'd32);

  // node commits leave only in the release of a whole command
  a_commit_released :
  assert property (mem_wr_valid && mem_wr_commit && !$past(
      mem_wr_valid && mem_wr_commit && !mem_wr_ready
  ) |-> $past(
      dec_release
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
      if (dec_head_pop) begin
        header       <= dec_beat_data;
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
  wire [12:0] header_rule_first = {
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
      if (dec_head_pop) acl_loads <= '0;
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
      14'(acl_rule_wr_addr) == 14'(header_rule_first) + acl_loads - 14'd1);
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
    .fetch_push       (u_fetch.push),
    .fetch_ram_read   (u_fetch.ram_read),
    .fetch_pop        (u_fetch.pop),
    .fetch_ram_count  (u_fetch.ram_count),
    .fetch_reserved   (u_fetch.reserved_q),
    .fetch_out_count  (u_fetch.out_count_q),
    .fetch_read_busy  (u_fetch.read_busy_q),
    .seq_push         (u_seq.seq_push),
    .seq_pop          (u_seq.queue_pop),
    .seq_count        (u_seq.queue_count_q),
    .cpl_push         (u_dec.cpl_push),
    .cpl_cookie       (u_dec.cpl_cookie),
    .cpl_index        (u_dec.cpl_index),
    .cpl_code         (u_dec.cpl_code),
    .cpl_opcode       (u_dec.cpl_opcode),
    .cpl_pop          (u_cpl.pop),
    .dec_release      (u_dec.release_load),
    .dec_head_pop     (u_dec.head_pop),
    .dec_beat_data    (u_dec.dec_beat_data),
    .dec_member_load  (u_dec.member_load),
    .dec_member_pop   (u_dec.member_pop),
    .dec_member_last  (u_dec.member_last_word),
    .dec_acl_word_load(u_dec.u_acl.word_load),
    .dec_acl_row_load (u_dec.u_acl.row_load),
    .dec_acl_last     (u_dec.u_acl.acl_last),
    .*
);
