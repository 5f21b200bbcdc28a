module om_upd_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_arready,
    input logic         m_axi_rvalid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_awready,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic [  1:0] m_axi_bresp,
    input logic         upd_ring_en,
    input logic         upd_ring_reset,
    input logic         upd_restart,
    input logic         upd_doorbell,
    input logic [ 19:0] upd_cmd_prod,
    input logic         upd_cmd_cons_wr,
    input logic [ 19:0] upd_cmd_cons_wdata,
    input logic [ 19:0] upd_cpl_cons,
    input logic         upd_tok_ready,
    input logic         upd_fence_drained,
    input logic         mem_wr_ready,
    input logic [  7:0] mem_posted_landed,
    input logic         mem_map_wr_ready,
    input logic         dir_rec_wr_ready,
    input logic         dir_flip_wr_ready,
    input logic         dir_flip_staged,
    input logic         dir_flip_busy,
    input logic         spt_wr_ready,
    input logic         ecmp_grp_wr_ready,
    input logic         ecmp_mbr_wr_ready,
    input logic         ecmp_posted_landed,
    input logic         acl_root_wr_ready,
    input logic         acl_word_wr_ready,
    input logic         acl_rule_wr_ready,
    input logic [  8:0] acl_posted_landed
);

  `include "om_defs.vh"
  `include "om_acl_defs.vh"

  localparam GROUP_BITS = 10;
  localparam SLOT_BITS = 12;
  localparam ACL_WORD_BITS = 8;
  localparam ACL_ROW_BITS = 7;

  logic         m_axi_arvalid;
  logic [  3:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_rready;
  logic         m_axi_rlast;
  logic         m_axi_awvalid;
  logic [  3:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_wvalid;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bready;
  logic [ 19:0] upd_cmd_cons;
  logic [ 19:0] upd_cpl_prod;
  logic         upd_halted;
  logic [  7:0] upd_halt_code;
  logic [  7:0] upd_halt_opcode;
  logic         upd_reset_done;
  logic         upd_idle;
  logic         upd_cpl_event;
  logic         upd_halt_event;
  logic         upd_cpl_wr_error_event;
  logic         upd_reset_done_event;
  logic         upd_tok_valid;
  logic [ 32:0] upd_tok_mask;
  logic         mem_wr_valid;
  logic [  2:0] mem_wr_level;
  logic [  3:0] mem_wr_tile;
  logic [  9:0] mem_wr_word;
  logic [255:0] mem_wr_data;
  logic         mem_wr_commit;
  logic         mem_map_wr_valid;
  logic [  2:0] mem_map_wr_level;
  logic [  3:0] mem_map_wr_tile;
  logic [  1:0] mem_map_wr_engine;
  logic         dir_rec_wr_valid;
  logic [ 13:0] dir_rec_wr_slot;
  logic [191:0] dir_rec_wr_data;
  logic         dir_flip_wr_valid;
  logic [ 11:0] dir_flip_wr_bucket;
  logic [ 13:0] dir_flip_wr_d0;
  logic [ 13:0] dir_flip_wr_d1;
  logic         dir_flip_wr_last;
  logic         spt_wr_valid;
  logic         spt_wr_table;
  logic [ 12:0] spt_wr_index;
  logic [ 63:0] spt_wr_data;
  logic         ecmp_grp_wr_valid;
  logic [ 11:0] ecmp_grp_wr_group;
  logic [ 63:0] ecmp_grp_wr_data;
  logic         ecmp_mbr_wr_valid;
  logic [ 12:0] ecmp_mbr_wr_word;
  logic [ 63:0] ecmp_mbr_wr_data;
  logic         ecmp_mbr_wr_commit;
  logic         acl_root_wr_valid;
  logic [  6:0] acl_root_wr_index;
  logic [ 63:0] acl_root_wr_data;
  logic         acl_word_wr_valid;
  logic [  2:0] acl_word_wr_level;
  logic [  9:0] acl_word_wr_word;
  logic [255:0] acl_word_wr_data;
  logic         acl_word_wr_commit;
  logic         acl_rule_wr_valid;
  logic [ 13:0] acl_rule_wr_addr;
  logic [383:0] acl_rule_wr_data;
  logic         acl_rule_wr_commit;
  logic         upd_write_waiting;
  logic         upd_cnt_command;

  om_upd #(
      .TILE_BITS  (4),
      .WORD_BITS  (8),
      .RECORD_BITS(14),
      .BUCKET_BITS(12),
      .GROUP_BITS (GROUP_BITS),
      .SLOT_BITS  (SLOT_BITS),
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS(ACL_ROW_BITS)
  ) dut (
      .m_axi_rid         (4'd0),
      .m_axi_bid         (4'd0),
      .upd_init_done     (1'b1),
      .upd_cmd_base      (64'd0),
      .upd_cmd_size      (5'd4),
      .upd_cpl_base      (64'h1000),
      .upd_cpl_size      (5'd2),
      .*
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // host memory: read bursts answered in order, beats counted against ARLEN
  logic [7:0] burst_len[0:15];
  logic [3:0] burst_head;
  logic [3:0] burst_tail;
  logic [4:0] bursts_open;
  logic [7:0] beat;
  wire        ar_fire = m_axi_arvalid && m_axi_arready;
  wire        r_fire = m_axi_rvalid && m_axi_rready;

  assign m_axi_rlast = beat == burst_len[burst_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_head <= '0;
      burst_tail <= '0;
      bursts_open <= '0;
      beat <= '0;
    end else begin
      if (ar_fire) begin
        burst_len[burst_tail] <= m_axi_arlen;
        burst_tail <= burst_tail + 1'b1;
      end
      if (r_fire) beat <= m_axi_rlast ? 8'd0 : beat + 1'b1;
      if (r_fire && m_axi_rlast) burst_head <= burst_head + 1'b1;
      bursts_open <= bursts_open + 5'(ar_fire) - 5'(r_fire && m_axi_rlast);
    end
  end

  // completion writes: one response for each write whose last beat was sent
  logic [3:0] writes_sent;
  wire        w_last_fire = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  wire        b_fire = m_axi_bvalid && m_axi_bready;
  wire        aw_fire = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_sent <= '0;
    else writes_sent <= writes_sent + 4'(w_last_fire) - 4'(b_fire);
  end

  // the memory's posted queues: a level lands only what was posted to it
  logic [7:0] posted_open[0:7];
  wire        mem_fire = mem_wr_valid && mem_wr_ready;
  integer     level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (level = 0; level < 8; level = level + 1) posted_open[level] <= '0;
    end else begin
      for (level = 0; level < 8; level = level + 1) begin
        posted_open[level] <= posted_open[level] +
            8'(mem_fire && !mem_wr_commit && mem_wr_level == 3'(level)) - 8'(mem_posted_landed[level]);
      end
    end
  end

  // om_ecmp lands only the posted member words it was given
  wire        mbr_fire = ecmp_mbr_wr_valid && ecmp_mbr_wr_ready;
  wire        mbr_posted = mbr_fire && !ecmp_mbr_wr_commit;
  logic [7:0] member_taken;
  logic [7:0] member_landed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_taken  <= '0;
      member_landed <= '0;
    end else begin
      member_taken  <= member_taken + 8'(mbr_posted);
      member_landed <= member_landed + 8'(ecmp_posted_landed);
    end
  end

  // om_acl lands only the posted words and rows it was given, per level and for the rule RAM
  wire        word_fire = acl_word_wr_valid && acl_word_wr_ready;
  wire        rule_fire = acl_rule_wr_valid && acl_rule_wr_ready;
  logic [7:0] acl_taken [0:8];
  logic [7:0] acl_landed[0:8];
  logic [8:0] acl_taken_now;

  always_comb begin
    for (level = 0; level < 8; level = level + 1)
      acl_taken_now[level] = word_fire && !acl_word_wr_commit && acl_word_wr_level == 3'(level);
    acl_taken_now[8] = rule_fire && !acl_rule_wr_commit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (level = 0; level < 9; level = level + 1) begin
        acl_taken[level]  <= '0;
        acl_landed[level] <= '0;
      end
    end else begin
      for (level = 0; level < 9; level = level + 1) begin
        acl_taken[level]  <= acl_taken[level] + 8'(acl_taken_now[level]);
        acl_landed[level] <= acl_landed[level] + 8'(acl_posted_landed[level]);
      end
    end
  end

  // the pipeline: a fence token drains after it was taken, in order
  wire       tok_fire = upd_tok_valid && upd_tok_ready;
  logic [7:0] fences_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fences_open <= '0;
    else fences_open <= fences_open + 8'(tok_fire && upd_tok_mask[OM_TOK_FENCE_BIT]) -
        8'(upd_fence_drained);
  end

  always @(posedge clk) begin
    if (!started) assume (!rst_n);
    else begin
      assume (rst_n);
      assume (!m_axi_rvalid || bursts_open != 0);
      assume (!m_axi_bvalid || writes_sent != 0);
      assume (!upd_fence_drained || fences_open != 0);
      for (level = 0; level < 8; level = level + 1) begin
        assume (!mem_posted_landed[level] || posted_open[level] != 0);
      end
      assume (!ecmp_posted_landed || member_landed != member_taken);
      for (level = 0; level < 9; level = level + 1) begin
        assume (!acl_posted_landed[level] || acl_landed[level] != acl_taken[level]);
      end
    end
  end

  // commits handed to the units, and the token bits that apply them, per RAM
  localparam CLASSES = 31;
  logic [7:0] pushed [0:CLASSES-1];
  logic [7:0] applied[0:CLASSES-1];
  logic [CLASSES-1:0] push_now;
  logic [CLASSES-1:0] apply_now;
  integer ram;

  always_comb begin
    push_now = '0;
    apply_now = '0;
    for (ram = 0; ram < 8; ram = ram + 1) begin
      push_now[ram] = mem_fire && mem_wr_commit && mem_wr_level == 3'(ram);
      push_now[8+ram] = mem_map_wr_valid && mem_map_wr_ready && mem_map_wr_level == 3'(ram);
      apply_now[ram] = tok_fire && upd_tok_mask[OM_TOK_NODE_LSB+ram];
      apply_now[8+ram] = tok_fire && upd_tok_mask[OM_TOK_MAP_LSB+ram];
    end
    push_now[16] = dir_rec_wr_valid && dir_rec_wr_ready;
    push_now[17] = spt_wr_valid && spt_wr_ready;
    push_now[18] = dir_flip_wr_valid && dir_flip_wr_ready && dir_flip_wr_last;
    push_now[19] = ecmp_grp_wr_valid && ecmp_grp_wr_ready;
    push_now[20] = mbr_fire && ecmp_mbr_wr_commit;
    push_now[21] = acl_root_wr_valid && acl_root_wr_ready;
    for (ram = 0; ram < 8; ram = ram + 1) begin
      push_now[22+ram] = word_fire && acl_word_wr_commit && acl_word_wr_level == 3'(ram);
      apply_now[22+ram] = tok_fire && upd_tok_mask[OM_TOK_ACL_LEVEL_LSB+ram];
    end
    push_now[30] = rule_fire && acl_rule_wr_commit;
    apply_now[16] = tok_fire && upd_tok_mask[OM_TOK_RECORD_BIT];
    apply_now[17] = tok_fire && (upd_tok_mask[OM_TOK_SPT_BIT] || upd_tok_mask[OM_TOK_VDEF_BIT]);
    apply_now[18] = tok_fire && upd_tok_mask[OM_TOK_FLIP_BIT];
    apply_now[19] = tok_fire && upd_tok_mask[OM_TOK_GROUP_BIT];
    apply_now[20] = tok_fire && upd_tok_mask[OM_TOK_MEMBER_BIT];
    apply_now[21] = tok_fire && upd_tok_mask[OM_TOK_ACL_ROOT_BIT];
    apply_now[30] = tok_fire && upd_tok_mask[OM_TOK_ACL_RULE_BIT];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ram = 0; ram < CLASSES; ram = ram + 1) begin
        pushed[ram]  <= '0;
        applied[ram] <= '0;
      end
    end else begin
      for (ram = 0; ram < CLASSES; ram = ram + 1) begin
        pushed[ram]  <= pushed[ram] + 8'(push_now[ram]);
        applied[ram] <= applied[ram] + 8'(apply_now[ram]);
      end
    end
  end

  // node commits numbered by the commands completed before them; a token ends only at the end of a
  // command whose commits have all been handed over
  logic [7:0] node_pushed;
  logic [7:0] node_applied;
  logic [7:0] commands_done;
  logic [7:0] node_command[0:31];
  logic [3:0] tok_node_members;
  wire        node_push = mem_fire && mem_wr_commit;
  wire  [7:0] tok_node_last = node_applied + 8'(tok_node_members) - 8'd1;

  always_comb begin
    tok_node_members = '0;
    for (ram = 0; ram < 8; ram = ram + 1)
      tok_node_members = tok_node_members + 4'(upd_tok_mask[OM_TOK_NODE_LSB+ram]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_pushed   <= '0;
      node_applied  <= '0;
      commands_done <= '0;
    end else begin
      if (node_push) begin
        node_command[node_pushed[4:0]] <= commands_done;
        node_pushed <= node_pushed + 8'd1;
      end
      if (tok_fire) node_applied <= node_applied + 8'(tok_node_members);
      if (upd_cnt_command) commands_done <= commands_done + 8'd1;
    end
  end

  // ECMP commits in ring order, each with the posted member words handed out before it
  logic [7:0] ecmp_pushed;
  logic [7:0] ecmp_applied;
  logic [7:0] ecmp_snap[0:15];
  wire  [1:0] tok_ecmp_members = 2'(upd_tok_mask[OM_TOK_GROUP_BIT]) + 2'(upd_tok_mask[OM_TOK_MEMBER_BIT]);
  wire  [7:0] tok_ecmp_last = ecmp_applied + 8'(tok_ecmp_members) - 8'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecmp_pushed  <= '0;
      ecmp_applied <= '0;
    end else begin
      if (push_now[19] || push_now[20]) begin
        ecmp_snap[ecmp_pushed[3:0]] <= member_taken + 8'(ecmp_mbr_wr_valid && !ecmp_mbr_wr_commit);
        ecmp_pushed <= ecmp_pushed + 8'd1;
      end
      if (tok_fire) ecmp_applied <= ecmp_applied + 8'(tok_ecmp_members);
    end
  end

  // ACL commits in ring order, each with the posted ACL words and rows handed out before it
  logic [7:0] acl_pushed;
  logic [7:0] acl_applied;
  logic [7:0] acl_snap[0:3][0:8];
  logic [3:0] tok_acl_members;
  logic       acl_push;
  logic       acl_landed_ok;
  wire  [7:0] tok_acl_last = acl_applied + 8'(tok_acl_members) - 8'd1;

  always_comb begin
    acl_push = push_now[21] || push_now[30];
    tok_acl_members = 4'(upd_tok_mask[OM_TOK_ACL_ROOT_BIT]) + 4'(upd_tok_mask[OM_TOK_ACL_RULE_BIT]);
    for (ram = 0; ram < 8; ram = ram + 1) begin
      acl_push = acl_push || push_now[22+ram];
      tok_acl_members = tok_acl_members + 4'(upd_tok_mask[OM_TOK_ACL_LEVEL_LSB+ram]);
    end
    acl_landed_ok = 1'b1;
    for (ram = 0; ram < 9; ram = ram + 1) begin
      if (acl_landed[ram] < acl_snap[tok_acl_last[1:0]][ram]) acl_landed_ok = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_pushed  <= '0;
      acl_applied <= '0;
    end else begin
      if (acl_push) begin
        for (ram = 0; ram < 8; ram = ram + 1) begin
          acl_snap[acl_pushed[1:0]][ram] <= acl_taken[ram] +
              8'(acl_word_wr_valid && !acl_word_wr_commit && acl_word_wr_level == 3'(ram));
        end
        acl_snap[acl_pushed[1:0]][8] <= acl_taken[8] + 8'(acl_rule_wr_valid && !acl_rule_wr_commit);
        acl_pushed <= acl_pushed + 8'd1;
      end
      if (tok_fire) acl_applied <= acl_applied + 8'(tok_acl_members);
    end
  end

  // completions written and fences drained
  logic [7:0] completions;
  logic [7:0] drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completions <= '0;
      drained <= '0;
    end else begin
      completions <= completions + 8'(aw_fire);
      drained <= drained + 8'(upd_fence_drained);
    end
  end

  // The proof is bounded to 24 cycles, enough for a posted member word to land and a group entry
  // behind it to reach its token.
  always @(posedge clk) begin
    if (started && rst_n) begin
      for (ram = 0; ram < CLASSES; ram = ram + 1) begin
        // no commit applied that was not handed over, and none applied twice
        assert (applied[ram] <= pushed[ram]);
        assert (!(apply_now[ram] && applied[ram] == pushed[ram]));
        // none lost: when the ring is idle every commit handed over has been applied
        if (upd_idle) assert (applied[ram] == pushed[ram]);
      end

      // a group carries at most one commit of the shared short-prefix and VRF-default queue
      if (upd_tok_valid) assert (!(upd_tok_mask[OM_TOK_SPT_BIT] && upd_tok_mask[OM_TOK_VDEF_BIT]));
      if (upd_tok_valid) assert (upd_tok_mask != '0);

      // the commits of one node command share one token
      if (tok_fire && tok_node_members != 0) begin
        assert (commands_done != node_command[tok_node_last[4:0]]);
        if (node_pushed != tok_node_last + 8'd1)
          assert (node_command[tok_node_last[4:0]] != node_command[5'(tok_node_last+8'd1)]);
      end

      // no completion is written before a fence token has drained for it
      if (aw_fire) assert (completions < drained);

      // a group entry and a member word join in ring order, each after the posted words before it
      assert (!(push_now[19] && push_now[20]));
      if (tok_fire && tok_ecmp_members != 0) begin
        assert (ecmp_applied + 8'(tok_ecmp_members) <= ecmp_pushed);
        assert (member_landed >= ecmp_snap[tok_ecmp_last[3:0]]);
      end

      // only checked entries and words in range leave for om_ecmp
      if (ecmp_grp_wr_valid) begin
        assert (13'(ecmp_grp_wr_group) < (13'd1 << GROUP_BITS));
        assert (!ecmp_grp_wr_data[OM_GRP_BASE_LSB]);
        assert (ecmp_grp_wr_data[OM_GRP_SIZE_MSB:OM_GRP_SIZE_LSB] <= 11'(OM_GROUP_SIZE_MAX));
        assert (16'(ecmp_grp_wr_data[OM_GRP_BASE_MSB:OM_GRP_BASE_LSB]) +
                16'(ecmp_grp_wr_data[OM_GRP_SIZE_MSB:OM_GRP_SIZE_LSB]) <= (16'd1 << SLOT_BITS));
      end
      if (ecmp_mbr_wr_valid) assert (14'(ecmp_mbr_wr_word) < (14'd1 << (SLOT_BITS - 1)));

      // none lost: an idle ring has every posted member word landed
      if (upd_idle) assert (member_landed == member_taken);

      // an ACL commit goes into force only after the posted ACL words and rows before it landed
      if (tok_fire && tok_acl_members != 0) begin
        assert (acl_applied + 8'(tok_acl_members) <= acl_pushed);
        assert (acl_landed_ok);
      end

      // only checked words and rows in range leave for om_acl, and an idle ring has landed them all
      if (acl_word_wr_valid) assert (11'(acl_word_wr_word) < (11'd1 << ACL_WORD_BITS));
      if (acl_rule_wr_valid) begin
        assert (15'(acl_rule_wr_addr) < (15'd1 << (ACL_ROW_BITS + 4)));
        assert (!acl_rule_wr_data[OM_RULE_TYPE_MSB]);
        assert (acl_rule_wr_data[OM_RULE_RSVD_MSB:OM_RULE_RSVD_LSB] == '0);
      end
      for (ram = 0; ram < 9; ram = ram + 1) begin
        if (upd_idle) assert (acl_landed[ram] == acl_taken[ram]);
      end
    end
  end

endmodule
