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
  logic [ 12:0] acl_rule_wr_addr;
  logic [383:0] acl_rule_wr_data;
  logic         acl_rule_wr_commit;
  logic         upd_write_waiting;
  logic         upd_cnt_command;

  om_upd #(
      .TILE_BITS(4),
      .WORD_BITS(8),
      .RECORD_BITS(14),
      .BUCKET_BITS(12),
      .GROUP_BITS(GROUP_BITS),
      .SLOT_BITS(SLOT_BITS),
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS(ACL_ROW_BITS)
  ) dut (
      .m_axi_rid    (4'd0),
      .m_axi_bid    (4'd0),
      .upd_init_done(1'b1),
      .upd_cmd_base (64'd0),
      .upd_cmd_size (5'd4),
      .upd_cpl_base (64'h1000),
      .upd_cpl_size (5'd2),
      .*
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // host memory: read bursts answered in order, beats counted against ARLEN
  logic [7:0] burst_len                                [0:15];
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
  logic   [7:0] posted_open                             [0:7];
  wire          mem_fire = mem_wr_valid && mem_wr_ready;
  integer       level;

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
  logic [7:0] acl_taken                                          [0:8];
  logic [7:0] acl_landed                                         [0:8];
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
  wire        tok_fire = upd_tok_valid && upd_tok_ready;
  logic [7:0] fences_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fences_open <= '0;
    else
      fences_open <= fences_open + 8'(tok_fire && upd_tok_mask[OM_TOK_FENCE_BIT]) -
        8'(upd_fence_drained);
  end

  // om_dir reports a flip staged from the last entry of a flip to its toggle
  logic [7:0] flips_written;
  logic [7:0] flips_toggled;
  logic       staged_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) staged_held <= 1'b0;
    else staged_held <= dir_flip_staged && !(tok_fire && upd_tok_mask[OM_TOK_FLIP_BIT]);
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flips_written <= '0;
      flips_toggled <= '0;
    end else begin
      flips_written <= flips_written + 8'(dir_flip_wr_valid && dir_flip_wr_ready && dir_flip_wr_last);
      flips_toggled <= flips_toggled + 8'(tok_fire && upd_tok_mask[OM_TOK_FLIP_BIT]);
    end
  end

  always @(posedge clk) begin
    if (!started)
      assume (!rst_n);
      else begin
        assume (rst_n);
        assume (!m_axi_rvalid || bursts_open != 0);
        assume (!m_axi_bvalid || writes_sent != 0);
        assume (!upd_fence_drained || fences_open != 0);
        assume (!dir_flip_staged || flips_written != flips_toggled);
        if (staged_held) assume (dir_flip_staged);
        for (level = 0; level < 8; level = level + 1) begin
          assume (!mem_posted_landed[level] || posted_open[level] != 0);
        end
        assume (!ecmp_posted_landed || member_landed != member_taken);
        for (level = 0; level < 9; level = level + 1) begin
          assume (!acl_posted_landed[level] || acl_landed[level] != acl_taken[level]);
        end
      end
  end

  // The proof is bounded to 24 cycles, enough for a command to be fetched, decoded and handed on
  // and for a group entry behind a posted member word to reach its token.
  always @(posedge clk) begin
    if (started && rst_n) begin
      // a group carries at most one commit of the shared short-prefix and VRF-default queue
      if (upd_tok_valid) assert (!(upd_tok_mask[OM_TOK_SPT_BIT] && upd_tok_mask[OM_TOK_VDEF_BIT]));
      if (upd_tok_valid) assert (upd_tok_mask != '0);


      // only checked entries and words in range leave for om_ecmp and om_acl
      if (ecmp_grp_wr_valid) begin
        assert (13'(ecmp_grp_wr_group) < (13'd1 << GROUP_BITS));
        assert (!ecmp_grp_wr_data[OM_GRP_BASE_LSB]);
        assert (ecmp_grp_wr_data[OM_GRP_SIZE_MSB:OM_GRP_SIZE_LSB] <= 11'(OM_GROUP_SIZE_MAX));
        assert (16'(ecmp_grp_wr_data[OM_GRP_BASE_MSB:OM_GRP_BASE_LSB]) +
                16'(ecmp_grp_wr_data[OM_GRP_SIZE_MSB:OM_GRP_SIZE_LSB]) <= (16'd1 << SLOT_BITS));
      end
      if (ecmp_mbr_wr_valid) assert (14'(ecmp_mbr_wr_word) < (14'd1 << (SLOT_BITS - 1)));
      if (acl_word_wr_valid) assert (11'(acl_word_wr_word) < (11'd1 << ACL_WORD_BITS));
      if (acl_rule_wr_valid) begin
        assert (15'(acl_rule_wr_addr) < (15'd1 << (ACL_ROW_BITS + 4)));
        assert (!acl_rule_wr_data[OM_RULE_TYPE_MSB]);
        assert (acl_rule_wr_data[OM_RULE_RSVD_MSB:OM_RULE_RSVD_LSB] == '0);
      end

      // none lost: an idle ring has every posted member word, ACL word and rule row landed
      if (upd_idle) assert (member_landed == member_taken);
      for (level = 0; level < 9; level = level + 1) begin
        if (upd_idle) assert (acl_landed[level] == acl_taken[level]);
      end
    end
  end

endmodule

// The decoder and the commit groups, checked on om_upd's own stage signals: each property here is
// also a concurrent assertion of the unit's bound checker.
module om_upd_pipe_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        upd_idle,
    input logic        upd_tok_valid,
    input logic        upd_tok_ready,
    input logic [32:0] upd_tok_mask,
    input logic        upd_fence_drained,
    input logic        mem_wr_valid,
    input logic        mem_wr_ready,
    input logic        mem_wr_commit,
    input logic [ 2:0] mem_wr_level,
    input logic [ 7:0] mem_posted_landed,
    input logic        mem_map_wr_valid,
    input logic        mem_map_wr_ready,
    input logic [ 2:0] mem_map_wr_level,
    input logic        dir_rec_wr_valid,
    input logic        dir_rec_wr_ready,
    input logic        spt_wr_valid,
    input logic        spt_wr_ready,
    input logic        dir_flip_wr_valid,
    input logic        dir_flip_wr_ready,
    input logic        dir_flip_wr_last,
    input logic        dir_flip_staged,
    input logic        ecmp_grp_wr_valid,
    input logic        ecmp_grp_wr_ready,
    input logic        ecmp_mbr_wr_valid,
    input logic        ecmp_mbr_wr_ready,
    input logic        ecmp_mbr_wr_commit,
    input logic        ecmp_posted_landed,
    input logic        acl_root_wr_valid,
    input logic        acl_root_wr_ready,
    input logic        acl_word_wr_valid,
    input logic        acl_word_wr_ready,
    input logic        acl_word_wr_commit,
    input logic [ 2:0] acl_word_wr_level,
    input logic        acl_rule_wr_valid,
    input logic        acl_rule_wr_ready,
    input logic        acl_rule_wr_commit,
    input logic [ 8:0] acl_posted_landed,
    input logic        seq_push,
    input logic [32:0] seq_push_mask,
    input logic        cpl_push,
    input logic        cpl_pop,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic        dec_pop,
    input logic        dec_beat_valid,
    input logic        dec_d_valid,
    input logic        dec_advance,
    input logic        dec_run,
    input logic        dec_hold,
    input logic        dec_error_now,
    input logic        dec_header_error,
    input logic        dec_stop,
    input logic        dec_load,
    input logic        dec_halt,
    input logic        dec_start,
    input logic        dec_dispatch,
    input logic        dec_posted
);

  `include "om_defs.vh"

  localparam MASK_BITS = OM_TOK_MASK_BITS;
  localparam CLASSES = 31;
  localparam COUNTERS = 18;
  localparam SHADOW = 32;
  localparam ENTRIES_MAX = 20;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  wire tok_fire = upd_tok_valid && upd_tok_ready;
  wire mem_fire = mem_wr_valid && mem_wr_ready;
  wire word_fire = acl_word_wr_valid && acl_word_wr_ready;
  wire rule_fire = acl_rule_wr_valid && acl_rule_wr_ready;
  wire mbr_fire = ecmp_mbr_wr_valid && ecmp_mbr_wr_ready;
  integer ram;
  integer level;
  integer k;

  // commits handed on, taken by their units and applied by tokens, per RAM
  function automatic logic [CLASSES-1:0] mask_classes(input logic [MASK_BITS-1:0] mask);
    logic [CLASSES-1:0] classes;
    classes = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      classes[bit_index] = mask[OM_TOK_NODE_LSB+bit_index];
      classes[8+bit_index] = mask[OM_TOK_MAP_LSB+bit_index];
      classes[22+bit_index] = mask[OM_TOK_ACL_LEVEL_LSB+bit_index];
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

  logic [CLASSES-1:0] hand_now;
  logic [CLASSES-1:0] take_now;
  logic [CLASSES-1:0] apply_now;
  logic [7:0] handed[0:CLASSES-1];
  logic [7:0] taken[0:CLASSES-1];
  logic [7:0] applied[0:CLASSES-1];

  always_comb begin
    hand_now  = seq_push ? mask_classes(seq_push_mask) : '0;
    apply_now = tok_fire ? mask_classes(upd_tok_mask) : '0;
    take_now  = '0;
    for (ram = 0; ram < 8; ram = ram + 1) begin
      take_now[ram] = mem_fire && mem_wr_commit && mem_wr_level == 3'(ram);
      take_now[8+ram] = mem_map_wr_valid && mem_map_wr_ready && mem_map_wr_level == 3'(ram);
      take_now[22+ram] = word_fire && acl_word_wr_commit && acl_word_wr_level == 3'(ram);
    end
    take_now[16] = dir_rec_wr_valid && dir_rec_wr_ready;
    take_now[17] = spt_wr_valid && spt_wr_ready;
    take_now[18] = dir_flip_wr_valid && dir_flip_wr_ready && dir_flip_wr_last;
    take_now[19] = ecmp_grp_wr_valid && ecmp_grp_wr_ready;
    take_now[20] = mbr_fire && ecmp_mbr_wr_commit;
    take_now[21] = acl_root_wr_valid && acl_root_wr_ready;
    take_now[30] = rule_fire && acl_rule_wr_commit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ram = 0; ram < CLASSES; ram = ram + 1) begin
        handed[ram]  <= '0;
        taken[ram]   <= '0;
        applied[ram] <= '0;
      end
    end else begin
      for (ram = 0; ram < CLASSES; ram = ram + 1) begin
        handed[ram]  <= handed[ram] + 8'(hand_now[ram]);
        taken[ram]   <= taken[ram] + 8'(take_now[ram]);
        applied[ram] <= applied[ram] + 8'(apply_now[ram]);
      end
    end
  end

  // posted writes taken and landed, and the one held in each channel
  logic [7:0] posted_taken [0:COUNTERS-1];
  logic [7:0] posted_landed[0:COUNTERS-1];
  logic [7:0] posted_seen  [0:COUNTERS-1];
  always_comb begin
    for (level = 0; level < COUNTERS; level = level + 1) posted_seen[level] = posted_taken[level];
    for (level = 0; level < 8; level = level + 1) begin
      if (mem_wr_valid && !mem_wr_commit && mem_wr_level == 3'(level))
        posted_seen[level] = posted_taken[level] + 8'd1;
      if (acl_word_wr_valid && !acl_word_wr_commit && acl_word_wr_level == 3'(level))
        posted_seen[9+level] = posted_taken[9+level] + 8'd1;
    end
    if (ecmp_mbr_wr_valid && !ecmp_mbr_wr_commit) posted_seen[8] = posted_taken[8] + 8'd1;
    if (acl_rule_wr_valid && !acl_rule_wr_commit) posted_seen[17] = posted_taken[17] + 8'd1;
  end

  // one shadow entry per push, its posted snapshot taken in the next cycle
  logic [MASK_BITS-1:0] shadow_mask[0:SHADOW-1];
  logic [7:0] shadow_snap[0:SHADOW-1][0:COUNTERS-1];
  logic [5:0] shadow_wr;
  logic [5:0] shadow_rd;
  logic snap_due;
  logic [5:0] snap_slot;
  logic [5:0] tok_entries;
  logic tok_whole;
  logic tok_landed;
  logic tok_fence_last;
  logic [MASK_BITS-1:0] tok_union;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (level = 0; level < COUNTERS; level = level + 1) begin
        posted_taken[level]  <= '0;
        posted_landed[level] <= '0;
      end
      shadow_wr <= '0;
      shadow_rd <= '0;
      snap_due  <= 1'b0;
      snap_slot <= '0;
    end else begin
      for (level = 0; level < 8; level = level + 1) begin
        posted_taken[level] <= posted_taken[level] +
            8'(mem_fire && !mem_wr_commit && mem_wr_level == 3'(level));
        posted_landed[level] <= posted_landed[level] + 8'(mem_posted_landed[level]);
        posted_taken[9+level] <= posted_taken[9+level] +
            8'(word_fire && !acl_word_wr_commit && acl_word_wr_level == 3'(level));
      end
      posted_taken[8]  <= posted_taken[8] + 8'(mbr_fire && !ecmp_mbr_wr_commit);
      posted_landed[8] <= posted_landed[8] + 8'(ecmp_posted_landed);
      posted_taken[17] <= posted_taken[17] + 8'(rule_fire && !acl_rule_wr_commit);
      for (level = 0; level < 9; level = level + 1)
      posted_landed[9+level] <= posted_landed[9+level] + 8'(acl_posted_landed[level]);

      snap_due  <= seq_push;
      snap_slot <= shadow_wr;
      if (snap_due) begin
        for (level = 0; level < COUNTERS; level = level + 1)
        shadow_snap[snap_slot[4:0]][level] <= posted_seen[level];
      end
      if (seq_push) begin
        shadow_mask[shadow_wr[4:0]] <= seq_push_mask;
        shadow_wr <= shadow_wr + 6'd1;
      end
      if (tok_fire) shadow_rd <= shadow_rd + tok_entries;
    end
  end

  always_comb begin
    tok_entries = '0;
    tok_union   = '0;
    tok_whole   = 1'b0;
    for (k = 0; k < ENTRIES_MAX; k = k + 1) begin
      if (!tok_whole && 6'(k) < shadow_wr - shadow_rd) begin
        tok_union = tok_union | shadow_mask[5'(shadow_rd+6'(k))];
        if (tok_union == upd_tok_mask) begin
          tok_whole   = 1'b1;
          tok_entries = 6'(k + 1);
        end
      end
    end
    tok_landed = 1'b1;
    tok_fence_last = 1'b1;
    for (k = 0; k < ENTRIES_MAX; k = k + 1) begin
      if (6'(k) < tok_entries) begin
        for (level = 0; level < COUNTERS; level = level + 1) begin
          if (posted_landed[level] < shadow_snap[5'(shadow_rd+6'(k))][level]) tok_landed = 1'b0;
        end
        if (shadow_mask[5'(shadow_rd+6'(k))][OM_TOK_FENCE_BIT] && 6'(k + 1) != tok_entries)
          tok_fence_last = 1'b0;
      end
    end
  end

  // completions resolved and fences drained
  logic [7:0] resolved;
  logic [7:0] drains;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved <= '0;
      drains   <= '0;
    end else begin
      resolved <= resolved + 8'(cpl_pop);
      drains   <= drains + 8'(upd_fence_drained);
    end
  end

  // dispatch blocked from an error, a halt or a stop until the next load
  logic blocked;
  logic [7:0] command_number;
  logic [7:0] handed_command;
  logic handed_any;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked        <= 1'b0;
      command_number <= '0;
      handed_command <= '0;
      handed_any     <= 1'b0;
    end else begin
      if (dec_load) blocked <= 1'b0;
      else if (dec_error_now || dec_halt || dec_stop) blocked <= 1'b1;
      if (dec_start) command_number <= command_number + 8'd1;
      if (seq_push && !seq_push_mask[OM_TOK_FENCE_BIT]) begin
        handed_command <= command_number;
        handed_any     <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // every handed commit reaches its unit and exactly one token, the toggle of a flip after
      // its entries
      for (ram = 0; ram < CLASSES; ram = ram + 1) begin
        if (ram != 18) assert (taken[ram] + 8'(take_now[ram]) <= handed[ram] + 8'(hand_now[ram]));
        assert (!(apply_now[ram] && applied[ram] >= taken[ram]));
        if (upd_idle) assert (applied[ram] == taken[ram] && taken[ram] == handed[ram]);
      end
      if (tok_fire && upd_tok_mask[OM_TOK_FLIP_BIT]) assert (dir_flip_staged);

      // a token carries whole entries in ring order, each after the posted writes before it
      if (tok_fire) begin
        assert (tok_whole);
        assert (tok_landed && !(snap_due && snap_slot - shadow_rd < tok_entries));
        assert (tok_fence_last);
      end

      // one beat per cycle while nothing stalls
      if (dec_beat_valid && dec_run && !dec_hold && (!dec_d_valid || dec_advance)) assert (dec_pop);

      // nothing written for a refused command, or behind an error, a halt or a stop
      if (dec_header_error) assert (!dec_dispatch);
      if ((blocked || dec_stop) && !dec_load) assert (!dec_dispatch && !dec_pop);

      // a command's commits are handed after every posted word of it
      if (dec_posted) assert (!(handed_any && handed_command == command_number));

      // no completion is written, or dropped, before its own fence token has drained
      if (m_axi_awvalid && m_axi_awready) assert (drains > resolved);
      if (cpl_pop) assert (drains > resolved);

      // a fence or an error takes its group place and its completion slot in one cycle
      if (cpl_push) assert (seq_push && seq_push_mask == MASK_BITS'(1) << OM_TOK_FENCE_BIT);
      if (seq_push && seq_push_mask[OM_TOK_FENCE_BIT]) assert (cpl_push);
    end
  end

endmodule

bind om_upd om_upd_pipe_formal u_om_upd_pipe_formal (
    .seq_push(u_seq.seq_push),
    .seq_push_mask(u_seq.seq_push_mask),
    .cpl_push(u_dec.cpl_push),
    .cpl_pop(u_cpl.pop),
    .dec_pop(u_dec.dec_beat_pop),
    .dec_beat_valid(u_dec.dec_beat_valid),
    .dec_d_valid(u_dec.d_valid),
    .dec_advance(u_dec.advance),
    .dec_run(u_dec.run),
    .dec_hold(u_dec.hold_halt),
    .dec_error_now(u_dec.error_now),
    .dec_header_error(u_dec.header_error),
    .dec_stop(u_dec.dec_stop),
    .dec_load(u_dec.dec_load),
    .dec_halt(u_dec.dec_halt),
    .dec_start(u_dec.one_go || u_dec.open_go),
    .dec_dispatch    (u_dec.stage_post || u_dec.stage_write || u_dec.map_load || u_dec.rec_load ||
                      u_dec.spt_load || u_dec.grp_load || u_dec.mbr_load || u_dec.root_load ||
                      u_dec.word_load || u_dec.row_load || u_dec.flip_go || u_dec.fence_go),
    .dec_posted      (u_dec.stage_post || ((u_dec.mbr_load || u_dec.word_load || u_dec.row_load) &&
                      !u_dec.d_commit)),
    .*
);
