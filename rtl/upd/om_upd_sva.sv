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
    input logic         mem_wr_valid,
    input logic         mem_wr_ready,
    input logic [  2:0] mem_wr_level,
    input logic [  3:0] mem_wr_tile,
    input logic [  9:0] mem_wr_word,
    input logic [255:0] mem_wr_data,
    input logic         mem_wr_commit,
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
    input logic [  7:0] cpl_code,
    input logic         dec_one_go,
    input logic         dec_open_go,
    input logic [255:0] dec_d_data,
    input logic         dec_pop,
    input logic         dec_beat_valid,
    input logic         dec_d_valid,
    input logic         dec_d_last,
    input logic         dec_d_commit,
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

  localparam MASK_BITS = OM_TOK_MASK_BITS;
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
    .cpl_code(u_dec.cpl_code),
    .dec_one_go(u_dec.one_go),
    .dec_open_go(u_dec.open_go),
    .dec_d_data(u_dec.d_data),
    .dec_pop(u_dec.dec_beat_pop),
    .dec_beat_valid(u_dec.dec_beat_valid),
    .dec_d_valid(u_dec.d_valid),
    .dec_d_last(u_dec.d_last),
    .dec_d_commit(u_dec.d_commit),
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
