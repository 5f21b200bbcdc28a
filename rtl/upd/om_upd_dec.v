module om_upd_dec #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10,
    parameter RECORD_BITS = 14,
    parameter BUCKET_BITS = 12,
    parameter GROUP_BITS = 12,
    parameter SLOT_BITS = 14,
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS = 9
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         dec_beat_valid,
    input  wire [255:0] dec_beat_data,
    input  wire [  1:0] dec_beat_resp,
    output wire         dec_beat_pop,
    input  wire [  4:0] dec_cmd_size,
    input  wire         dec_stop,
    input  wire         dec_fetch_quiet,
    input  wire         dec_load,
    input  wire [ 19:0] dec_load_index,
    output wire         mem_wr_valid,
    input  wire         mem_wr_ready,
    output wire [  2:0] mem_wr_level,
    output wire [  3:0] mem_wr_tile,
    output wire [  9:0] mem_wr_word,
    output wire [255:0] mem_wr_data,
    output wire         mem_wr_commit,
    output wire         mem_map_wr_valid,
    input  wire         mem_map_wr_ready,
    output wire [  2:0] mem_map_wr_level,
    output wire [  3:0] mem_map_wr_tile,
    output wire [  1:0] mem_map_wr_engine,
    output wire         dir_rec_wr_valid,
    input  wire         dir_rec_wr_ready,
    output wire [ 13:0] dir_rec_wr_slot,
    output wire [191:0] dir_rec_wr_data,
    output wire         dir_flip_wr_valid,
    input  wire         dir_flip_wr_ready,
    output wire [ 11:0] dir_flip_wr_bucket,
    output wire [ 13:0] dir_flip_wr_d0,
    output wire [ 13:0] dir_flip_wr_d1,
    output wire         dir_flip_wr_last,
    input  wire         dir_flip_busy,
    output wire         spt_wr_valid,
    input  wire         spt_wr_ready,
    output wire         spt_wr_table,
    output wire [ 12:0] spt_wr_index,
    output wire [ 63:0] spt_wr_data,
    output wire         ecmp_grp_wr_valid,
    input  wire         ecmp_grp_wr_ready,
    output wire [ 11:0] ecmp_grp_wr_group,
    output wire [ 63:0] ecmp_grp_wr_data,
    output wire         ecmp_mbr_wr_valid,
    input  wire         ecmp_mbr_wr_ready,
    output wire [ 12:0] ecmp_mbr_wr_word,
    output wire [ 63:0] ecmp_mbr_wr_data,
    output wire         ecmp_mbr_wr_commit,
    output wire         acl_root_wr_valid,
    input  wire         acl_root_wr_ready,
    output wire [  6:0] acl_root_wr_index,
    output wire [ 63:0] acl_root_wr_data,
    output wire         acl_word_wr_valid,
    input  wire         acl_word_wr_ready,
    output wire [  2:0] acl_word_wr_level,
    output wire [  9:0] acl_word_wr_word,
    output wire [255:0] acl_word_wr_data,
    output wire         acl_word_wr_commit,
    output wire         acl_rule_wr_valid,
    input  wire         acl_rule_wr_ready,
    output wire [ 13:0] acl_rule_wr_addr,
    output wire [383:0] acl_rule_wr_data,
    output wire         acl_rule_wr_commit,
    output wire         dec_posted_valid,
    output wire [  2:0] dec_posted_level,
    output wire         dec_member_posted,
    output wire         dec_acl_posted_valid,
    output wire [  2:0] dec_acl_posted_level,
    output wire         dec_rule_posted,
    output wire         dec_tok_push,
    output reg  [  5:0] dec_tok_bit,
    output wire         dec_tok_first,
    output wire         dec_tok_link,
    input  wire         seq_room,
    input  wire         seq_room_two,
    input  wire         seq_flip_pending,
    input  wire         cpl_room,
    output wire         cpl_push,
    output wire [ 63:0] cpl_cookie,
    output wire [ 19:0] cpl_index,
    output wire [  7:0] cpl_code,
    output wire [  7:0] cpl_opcode,
    input  wire         cpl_hold,
    input  wire [  7:0] cpl_hold_code,
    input  wire [  7:0] cpl_hold_opcode,
    input  wire         cpl_error_done,
    output wire         cpl_void_error,
    output wire [ 19:0] dec_cmd_cons,
    output reg          dec_cmd_done,
    output reg          dec_error_detect,
    output reg          dec_halt,
    output reg  [  7:0] dec_halt_code,
    output reg  [  7:0] dec_halt_opcode,
    output wire         dec_idle
);

  `include "om_defs.vh"
  `include "om_cmd.vh"

  localparam [3:0] ST_HEAD = 4'd0;
  localparam [3:0] ST_CHECK = 4'd1;
  localparam [3:0] ST_ACT = 4'd2;
  localparam [3:0] ST_NODE = 4'd3;
  localparam [3:0] ST_RELEASE = 4'd4;
  localparam [3:0] ST_ONE_WAIT = 4'd5;
  localparam [3:0] ST_FLIP_LOAD = 4'd6;
  localparam [3:0] ST_FLIP_DECIDE = 4'd7;
  localparam [3:0] ST_FLIP_WAIT = 4'd8;
  localparam [3:0] ST_FLIP_PUSH = 4'd9;
  localparam [3:0] ST_ERR_PUSH = 4'd10;
  localparam [3:0] ST_ERR_WAIT = 4'd11;
  localparam [3:0] ST_MEMBER = 4'd12;
  localparam [3:0] ST_ACL = 4'd13;

  localparam TGT_BITS = OM_NODE_TGT_BITS;
  localparam REST_BITS = (OM_NODE_TGT_MAX - 1) * TGT_BITS;
  localparam FLIP_BEATS = (OM_FLIP_MAX_ENTRIES + OM_FLIP_PER_BEAT - 1) / OM_FLIP_PER_BEAT;
  localparam FLIP_BEAT_BITS = OM_FLIP_PER_BEAT * OM_FLIP_ENTRY_BITS;
  localparam FLIP_BUF_BITS = FLIP_BEATS * FLIP_BEAT_BITS;
  localparam [5:0] FLIP_PER_BEAT = OM_FLIP_PER_BEAT;
  localparam [1:0] AXI_RESP_DECERR = 2'b11;
  localparam [12:0] BUCKET_LIMIT = 13'd1 << BUCKET_BITS;
  localparam STAGE_BITS = 2;
  localparam STAGE_ADDR_BITS = 3 + 4 + 10;
  localparam MEMBER_WORD_BITS = 64;
  localparam MEMBER_INDEX_BITS = OM_MEMBER_WORD_INDEX_BITS;
  localparam GROUP_ENTRY_BITS = OM_GRPW_DATA_MSB - OM_GRPW_DATA_LSB + 1;

  reg [3:0] state_q;
  reg [19:0] ring_mask_q;
  reg [19:0] index_q;
  reg [19:0] cons_q;

  // header
  reg [OM_BEAT_BITS-1:0] hdr_q;
  reg hdr_failed_q;
  reg [1:0] hdr_resp_q;
  reg [7:0] check_code_q;
  wire [7:0] check_code;
  wire [7:0] hdr_opcode = hdr_q[OM_OPCODE_MSB:OM_OPCODE_LSB];

  // error being reported
  reg [7:0] err_code_q;
  reg [7:0] err_opcode_q;

  // node targets
  reg [2:0] cur_level_q;
  reg [3:0] cur_tile_q;
  reg [9:0] cur_word_q;
  reg [9:0] cur_left_m1_q;
  reg cur_commit_q;
  reg [3:0] tgt_left_q;
  reg [REST_BITS-1:0] tgt_rest_q;

  // commit targets of the node command, held until its last beat has arrived
  reg [OM_BEAT_BITS-1:0] stage_data_q[0:OM_NODE_COMMIT_MAX-1];
  reg [STAGE_ADDR_BITS-1:0] stage_addr_q[0:OM_NODE_COMMIT_MAX-1];
  reg [STAGE_BITS:0] stage_count_q;
  reg [STAGE_BITS:0] release_q;

  // flip payload
  reg [FLIP_BUF_BITS-1:0] flip_buf_q;
  reg [2:0] flip_beat_q;
  reg [5:0] flip_rem_q;
  reg [5:0] flip_count_q;
  reg [5:0] flip_sent_q;
  reg flip_fetch_bad_q;
  reg [7:0] flip_fetch_code_q;
  reg flip_reserved_q;
  reg flip_bucket_bad_q;

  // member words of the command, four to a payload beat
  reg [MEMBER_INDEX_BITS-1:0] member_next_q;
  reg [9:0] member_left_m1_q;
  reg [1:0] member_lane_q;
  reg member_commit_q;

  // unit channels
  reg mem_valid_q;
  reg [2:0] mem_level_q;
  reg [3:0] mem_tile_q;
  reg [9:0] mem_word_q;
  reg [OM_BEAT_BITS-1:0] mem_data_q;
  reg mem_commit_q;
  reg mem_first_q;
  reg mem_link_q;
  reg map_valid_q;
  reg [2:0] map_level_q;
  reg [3:0] map_tile_q;
  reg [1:0] map_engine_q;
  reg rec_valid_q;
  reg [13:0] rec_slot_q;
  reg [OM_REC_BITS-1:0] rec_data_q;
  reg spt_valid_q;
  reg spt_table_q;
  reg [12:0] spt_index_q;
  reg [OM_SPT_ENTRY_BITS-1:0] spt_data_q;
  reg flip_valid_q;
  reg [OM_FLIP_ENTRY_BITS-1:0] flip_entry_q;
  reg flip_last_q;
  reg grp_valid_q;
  reg [OM_GROUP_NUM_BITS-1:0] grp_group_q;
  reg [GROUP_ENTRY_BITS-1:0] grp_data_q;
  reg mbr_valid_q;
  reg [MEMBER_INDEX_BITS-1:0] mbr_word_q;
  reg [MEMBER_WORD_BITS-1:0] mbr_data_q;
  reg mbr_commit_q;

  om_upd_check #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS),
      .RECORD_BITS(RECORD_BITS),
      .GROUP_BITS(GROUP_BITS),
      .SLOT_BITS(SLOT_BITS),
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS(ACL_ROW_BITS)
  ) u_check (
      .check_beat(hdr_q),
      .check_code(check_code)
  );

  // handshakes
  wire mem_fire = mem_valid_q && mem_wr_ready;
  wire map_fire = map_valid_q && mem_map_wr_ready;
  wire rec_fire = rec_valid_q && dir_rec_wr_ready;
  wire spt_fire = spt_valid_q && spt_wr_ready;
  wire flip_fire = flip_valid_q && dir_flip_wr_ready;
  wire grp_fire = grp_valid_q && ecmp_grp_wr_ready;
  wire mbr_commit_fire = mbr_valid_q && mbr_commit_q && ecmp_mbr_wr_ready;
  wire mem_free = !mem_valid_q || mem_wr_ready;
  wire flip_free = !flip_valid_q || dir_flip_wr_ready;
  wire mbr_free = !mbr_valid_q || ecmp_mbr_wr_ready;
  wire acl_commit_fire;
  wire one_fire = map_fire || rec_fire || spt_fire || grp_fire || mbr_commit_fire ||
      acl_commit_fire;

  wire beat_failed = dec_beat_resp[1];
  wire [7:0] beat_fail_code = dec_beat_resp == AXI_RESP_DECERR ? OM_ERR_DECERR : OM_ERR_SLVERR;
  wire [7:0] hdr_fail_code = hdr_resp_q == AXI_RESP_DECERR ? OM_ERR_DECERR : OM_ERR_SLVERR;
  wire [19:0] index_next = (index_q + 20'd1) & ring_mask_q;

  // node target fields
  wire [TGT_BITS-1:0] first_target = hdr_q[OM_NODE_TGT_BASE+:TGT_BITS];
  wire [TGT_BITS-1:0] next_target = tgt_rest_q[TGT_BITS-1:0];
  wire node_beat = state_q == ST_NODE && !dec_stop && dec_beat_valid && !beat_failed;
  wire node_pop = node_beat && (cur_commit_q || mem_free);
  wire node_last_beat = cur_left_m1_q == 10'd0;
  wire node_last_target = tgt_left_q == 4'd1;
  wire [STAGE_BITS:0] stage_count_next = stage_count_q + {{STAGE_BITS{1'b0}}, cur_commit_q};

  // A staged commit is loaded while the one before it may still wait in the channel, and each
  // pushes its member when the memory takes it, so two places must be free then.
  wire mem_holds_commit = mem_valid_q && mem_commit_q;
  wire release_load = state_q == ST_RELEASE && release_q != stage_count_q && mem_free &&
      (mem_holds_commit ? seq_room_two : seq_room);
  wire release_done = state_q == ST_RELEASE && release_q == stage_count_q &&
      (!mem_valid_q || mem_wr_ready);

  // Member words leave one per cycle straight from the head beat, which is popped with its last
  // word. A committed word is the only word of its command, so its beat is the command's last
  // and the word leaves without being held.
  wire member_beat = state_q == ST_MEMBER && !dec_stop && dec_beat_valid && !beat_failed;
  wire member_load = member_beat && mbr_free && (!member_commit_q || seq_room);
  wire member_last_word = member_left_m1_q == 10'd0;
  wire member_beat_end = member_lane_q == 2'd3 || member_last_word;
  wire member_pop = member_load && member_beat_end;
  wire [MEMBER_WORD_BITS-1:0] member_lane_word =
      dec_beat_data[member_lane_q*MEMBER_WORD_BITS+:MEMBER_WORD_BITS];

  // ACL root entries, words and rule rows
  wire act_ok = state_q == ST_ACT && !dec_stop && !cpl_hold && !hdr_failed_q &&
      check_code_q == OM_ERR_NONE;
  wire acl_run = state_q == ST_ACL && !dec_stop;
  wire acl_beat_ok = dec_beat_valid && !beat_failed;
  wire acl_root_load = act_ok && seq_room && hdr_opcode == OM_OP_ACL_ROOT;
  wire acl_start = act_ok && (hdr_opcode == OM_OP_ACL_WORDS || hdr_opcode == OM_OP_RULES);
  wire acl_pop;
  wire acl_last;
  wire acl_row_bad;
  wire [7:0] acl_row_code;
  wire acl_commit_valid;
  wire [5:0] acl_commit_bit;
  wire acl_busy;

  om_upd_acl u_acl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .acl_header           (hdr_q),
      .acl_root_load        (acl_root_load),
      .acl_start            (acl_start),
      .acl_run              (acl_run),
      .acl_beat_valid       (acl_beat_ok),
      .acl_beat_data        (dec_beat_data),
      .acl_seq_room         (seq_room),
      .acl_beat_pop         (acl_pop),
      .acl_last             (acl_last),
      .acl_row_bad          (acl_row_bad),
      .acl_row_code         (acl_row_code),
      .acl_word_posted      (dec_acl_posted_valid),
      .acl_word_posted_level(dec_acl_posted_level),
      .acl_rule_posted      (dec_rule_posted),
      .acl_commit_fire      (acl_commit_fire),
      .acl_commit_valid     (acl_commit_valid),
      .acl_commit_bit       (acl_commit_bit),
      .acl_busy             (acl_busy),
      .acl_root_wr_valid    (acl_root_wr_valid),
      .acl_root_wr_ready    (acl_root_wr_ready),
      .acl_root_wr_index    (acl_root_wr_index),
      .acl_root_wr_data     (acl_root_wr_data),
      .acl_word_wr_valid    (acl_word_wr_valid),
      .acl_word_wr_ready    (acl_word_wr_ready),
      .acl_word_wr_level    (acl_word_wr_level),
      .acl_word_wr_word     (acl_word_wr_word),
      .acl_word_wr_data     (acl_word_wr_data),
      .acl_word_wr_commit   (acl_word_wr_commit),
      .acl_rule_wr_valid    (acl_rule_wr_valid),
      .acl_rule_wr_ready    (acl_rule_wr_ready),
      .acl_rule_wr_addr     (acl_rule_wr_addr),
      .acl_rule_wr_data     (acl_rule_wr_data),
      .acl_rule_wr_commit   (acl_rule_wr_commit)
  );

  // flip payload checks of the beat at the head
  reg flip_beat_reserved;
  reg flip_beat_bucket_bad;
  reg [OM_FLIP_ENTRY_BITS-1:0] flip_beat_entry;
  integer j;
  always @(*) begin
    flip_beat_reserved   = dec_beat_data[OM_BEAT_BITS-1:OM_FLIP_BEAT_RSVD_LSB] != 0;
    flip_beat_bucket_bad = 1'b0;
    for (j = 0; j < OM_FLIP_PER_BEAT; j = j + 1) begin
      flip_beat_entry = dec_beat_data[j*OM_FLIP_ENTRY_BITS+:OM_FLIP_ENTRY_BITS];
      if (j >= flip_rem_q) begin
        if (flip_beat_entry != 0) flip_beat_reserved = 1'b1;
      end else if ({1'b0, flip_beat_entry[OM_FLIPE_BUCKET_MSB:OM_FLIPE_BUCKET_LSB]} >= BUCKET_LIMIT) begin
        flip_beat_bucket_bad = 1'b1;
      end
    end
  end
  wire flip_pop = state_q == ST_FLIP_LOAD && !dec_stop && dec_beat_valid;
  wire flip_last_beat = flip_rem_q <= FLIP_PER_BEAT;
  wire flip_load_entry = state_q == ST_FLIP_PUSH && flip_free && flip_sent_q != flip_count_q;

  // a completion that failed to write halts the ring before the next command starts
  wire head_pop = state_q == ST_HEAD && !dec_stop && !cpl_hold && dec_beat_valid;
  wire hold_halt = !dec_stop && cpl_hold &&
      (state_q == ST_HEAD || state_q == ST_ACT || state_q == ST_ERR_PUSH || state_q == ST_ERR_WAIT);

  // posted writes and commits for the sequencer
  assign dec_beat_pop = head_pop || node_pop || flip_pop || member_pop || acl_pop;
  assign dec_posted_valid = node_pop && !cur_commit_q;
  assign dec_posted_level = cur_level_q;
  assign dec_member_posted = member_load && !member_commit_q;

  wire fence_push = act_ok && hdr_opcode == OM_OP_FENCE && seq_room && cpl_room;
  // The error completion waits until no read burst is outstanding, so it is written only after
  // every beat fetched for the ring so far has arrived and been discarded.
  wire error_push = state_q == ST_ERR_PUSH && !dec_stop && !cpl_hold && seq_room && cpl_room &&
      dec_fetch_quiet;
  assign dec_tok_push = (mem_fire && mem_commit_q) || one_fire || (flip_fire && flip_last_q) ||
      fence_push || error_push;
  always @(*) begin
    dec_tok_bit = OM_TOK_FENCE_BIT[5:0];
    if (mem_valid_q && mem_commit_q) begin
      dec_tok_bit = OM_TOK_NODE_LSB[5:0] + {3'd0, mem_level_q};
    end else if (map_valid_q) begin
      dec_tok_bit = OM_TOK_MAP_LSB[5:0] + {3'd0, map_level_q};
    end else if (rec_valid_q) begin
      dec_tok_bit = OM_TOK_RECORD_BIT[5:0];
    end else if (spt_valid_q) begin
      dec_tok_bit = spt_table_q == OM_ENTW_TABLE_VDEF ? OM_TOK_VDEF_BIT[5:0] : OM_TOK_SPT_BIT[5:0];
    end else if (flip_valid_q) begin
      dec_tok_bit = OM_TOK_FLIP_BIT[5:0];
    end else if (grp_valid_q) begin
      dec_tok_bit = OM_TOK_GROUP_BIT[5:0];
    end else if (mbr_valid_q && mbr_commit_q) begin
      dec_tok_bit = OM_TOK_MEMBER_BIT[5:0];
    end else if (acl_commit_valid) begin
      dec_tok_bit = acl_commit_bit;
    end
  end

  // commits of one node command, first and followed by another, for the sequencer
  assign dec_tok_first = mem_holds_commit && mem_first_q;
  assign dec_tok_link = mem_holds_commit && mem_link_q;

  assign cpl_push = fence_push || error_push;
  assign cpl_cookie = error_push ? 64'd0 : hdr_q[OM_FENCE_COOKIE_MSB:OM_FENCE_COOKIE_LSB];
  assign cpl_index = cons_q;
  assign cpl_code = error_push ? err_code_q : OM_ERR_NONE;
  assign cpl_opcode = error_push ? err_opcode_q : hdr_opcode;
  assign cpl_void_error = hold_halt && state_q == ST_ERR_WAIT;

  // command flow
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= ST_HEAD;
      ring_mask_q       <= 20'd0;
      index_q           <= 20'd0;
      cons_q            <= 20'd0;
      hdr_q             <= {OM_BEAT_BITS{1'b0}};
      hdr_failed_q      <= 1'b0;
      hdr_resp_q        <= 2'b00;
      check_code_q      <= OM_ERR_NONE;
      err_code_q        <= OM_ERR_NONE;
      err_opcode_q      <= 8'd0;
      cur_level_q       <= 3'd0;
      cur_tile_q        <= 4'd0;
      cur_word_q        <= 10'd0;
      cur_left_m1_q     <= 10'd0;
      cur_commit_q      <= 1'b0;
      tgt_left_q        <= 4'd0;
      tgt_rest_q        <= {REST_BITS{1'b0}};
      stage_count_q     <= {(STAGE_BITS + 1) {1'b0}};
      release_q         <= {(STAGE_BITS + 1) {1'b0}};
      flip_beat_q       <= 3'd0;
      flip_rem_q        <= 6'd0;
      flip_count_q      <= 6'd0;
      flip_sent_q       <= 6'd0;
      flip_fetch_bad_q  <= 1'b0;
      flip_fetch_code_q <= OM_ERR_NONE;
      flip_reserved_q   <= 1'b0;
      flip_bucket_bad_q <= 1'b0;
      member_next_q     <= {MEMBER_INDEX_BITS{1'b0}};
      member_left_m1_q  <= 10'd0;
      member_lane_q     <= 2'd0;
      member_commit_q   <= 1'b0;
      dec_cmd_done      <= 1'b0;
      dec_error_detect  <= 1'b0;
      dec_halt          <= 1'b0;
      dec_halt_code     <= OM_ERR_NONE;
      dec_halt_opcode   <= 8'd0;
    end else begin
      ring_mask_q      <= ~({20{1'b1}} << dec_cmd_size);
      dec_cmd_done     <= 1'b0;
      dec_error_detect <= 1'b0;
      dec_halt         <= 1'b0;
      if (dec_beat_pop) index_q <= index_next;

      if (hold_halt) begin
        dec_halt        <= 1'b1;
        dec_halt_code   <= cpl_hold_code;
        dec_halt_opcode <= cpl_hold_opcode;
      end

      if (dec_load) begin
        index_q <= dec_load_index;
        cons_q  <= dec_load_index;
        state_q <= ST_HEAD;
      end else if (hold_halt) begin
        state_q <= ST_HEAD;
      end else begin
        case (state_q)
          ST_HEAD: begin
            if (head_pop) begin
              hdr_q        <= dec_beat_data;
              hdr_failed_q <= beat_failed;
              hdr_resp_q   <= dec_beat_resp;
              state_q      <= ST_CHECK;
            end
          end

          ST_CHECK: begin
            check_code_q <= check_code;
            state_q      <= dec_stop ? ST_HEAD : ST_ACT;
          end

          ST_ACT: begin
            if (dec_stop) begin
              state_q <= ST_HEAD;
            end else if (hdr_failed_q || check_code_q != OM_ERR_NONE) begin
              err_code_q       <= hdr_failed_q ? hdr_fail_code : check_code_q;
              err_opcode_q     <= hdr_failed_q ? 8'd0 : hdr_opcode;
              dec_error_detect <= 1'b1;
              state_q          <= ST_ERR_PUSH;
            end else begin
              case (hdr_opcode)
                OM_OP_NODE: begin
                  cur_level_q   <= first_target[OM_TGT_LEVEL_LSB+:OM_LEVEL_BITS];
                  cur_tile_q    <= first_target[OM_TGT_TILE_MSB:OM_TGT_TILE_LSB];
                  cur_word_q    <= first_target[OM_TGT_WORD_MSB:OM_TGT_WORD_LSB];
                  cur_left_m1_q <= first_target[OM_TGT_CNTM1_MSB:OM_TGT_CNTM1_LSB];
                  cur_commit_q  <= first_target[OM_TGT_COMMIT_BIT];
                  tgt_left_q    <= hdr_q[OM_NODE_NTGT_MSB:OM_NODE_NTGT_LSB];
                  tgt_rest_q    <= hdr_q[OM_BEAT_BITS-1:OM_NODE_TGT_BASE+TGT_BITS];
                  stage_count_q <= {(STAGE_BITS + 1) {1'b0}};
                  release_q     <= {(STAGE_BITS + 1) {1'b0}};
                  state_q       <= ST_NODE;
                end
                OM_OP_FLIP: begin
                  flip_beat_q       <= 3'd0;
                  flip_rem_q        <= hdr_q[OM_FLIP_N_MSB:OM_FLIP_N_LSB];
                  flip_count_q      <= hdr_q[OM_FLIP_N_MSB:OM_FLIP_N_LSB];
                  flip_fetch_bad_q  <= 1'b0;
                  flip_reserved_q   <= 1'b0;
                  flip_bucket_bad_q <= 1'b0;
                  state_q           <= ST_FLIP_LOAD;
                end
                OM_OP_ACL_WORDS, OM_OP_RULES: begin
                  state_q <= ST_ACL;
                end
                OM_OP_MEMBER: begin
                  member_next_q    <= hdr_q[OM_MBRW_WORD_MSB:OM_MBRW_WORD_LSB];
                  member_left_m1_q <= {1'b0, hdr_q[OM_MBRW_CNTM1_MSB:OM_MBRW_CNTM1_LSB]};
                  member_lane_q    <= 2'd0;
                  member_commit_q  <= hdr_q[OM_MBRW_COMMIT_BIT];
                  state_q          <= ST_MEMBER;
                end
                OM_OP_FENCE: begin
                  if (fence_push) begin
                    cons_q       <= index_q;
                    dec_cmd_done <= 1'b1;
                    state_q      <= ST_HEAD;
                  end
                end
                default: begin
                  if (seq_room) state_q <= ST_ONE_WAIT;
                end
              endcase
            end
          end

          ST_NODE: begin
            if (dec_stop) begin
              state_q <= ST_HEAD;
            end else if (dec_beat_valid && beat_failed) begin
              err_code_q       <= beat_fail_code;
              err_opcode_q     <= OM_OP_NODE;
              dec_error_detect <= 1'b1;
              state_q          <= ST_ERR_PUSH;
            end else if (node_pop) begin
              cur_word_q    <= cur_word_q + 10'd1;
              cur_left_m1_q <= cur_left_m1_q - 10'd1;
              stage_count_q <= stage_count_next;
              if (node_last_beat) begin
                if (node_last_target) begin
                  if (stage_count_next != 0) begin
                    state_q <= ST_RELEASE;
                  end else begin
                    cons_q       <= index_next;
                    dec_cmd_done <= 1'b1;
                    state_q      <= ST_HEAD;
                  end
                end else begin
                  cur_level_q   <= next_target[OM_TGT_LEVEL_LSB+:OM_LEVEL_BITS];
                  cur_tile_q    <= next_target[OM_TGT_TILE_MSB:OM_TGT_TILE_LSB];
                  cur_word_q    <= next_target[OM_TGT_WORD_MSB:OM_TGT_WORD_LSB];
                  cur_left_m1_q <= next_target[OM_TGT_CNTM1_MSB:OM_TGT_CNTM1_LSB];
                  cur_commit_q  <= next_target[OM_TGT_COMMIT_BIT];
                  tgt_left_q    <= tgt_left_q - 4'd1;
                  tgt_rest_q    <= tgt_rest_q >> TGT_BITS;
                end
              end
            end
          end

          ST_MEMBER: begin
            if (dec_stop) begin
              state_q <= ST_HEAD;
            end else if (dec_beat_valid && beat_failed) begin
              err_code_q       <= beat_fail_code;
              err_opcode_q     <= OM_OP_MEMBER;
              dec_error_detect <= 1'b1;
              state_q          <= ST_ERR_PUSH;
            end else if (member_load) begin
              member_next_q    <= member_next_q + 1'b1;
              member_left_m1_q <= member_left_m1_q - 10'd1;
              member_lane_q    <= member_beat_end ? 2'd0 : member_lane_q + 2'd1;
              if (member_last_word) begin
                if (member_commit_q) begin
                  state_q <= ST_ONE_WAIT;
                end else begin
                  cons_q       <= index_next;
                  dec_cmd_done <= 1'b1;
                  state_q      <= ST_HEAD;
                end
              end
            end
          end

          ST_ACL: begin
            if (dec_stop) begin
              state_q <= ST_HEAD;
            end else if (dec_beat_valid && beat_failed) begin
              err_code_q       <= beat_fail_code;
              err_opcode_q     <= hdr_opcode;
              dec_error_detect <= 1'b1;
              state_q          <= ST_ERR_PUSH;
            end else if (acl_row_bad) begin
              err_code_q       <= acl_row_code;
              err_opcode_q     <= hdr_opcode;
              dec_error_detect <= 1'b1;
              state_q          <= ST_ERR_PUSH;
            end else if (acl_last) begin
              if (hdr_q[OM_ACLW_COMMIT_BIT]) begin
                state_q <= ST_ONE_WAIT;
              end else begin
                cons_q       <= index_next;
                dec_cmd_done <= 1'b1;
                state_q      <= ST_HEAD;
              end
            end
          end

          // the command has arrived whole, so its commits are no longer cut by a stop
          ST_RELEASE: begin
            if (release_load) begin
              release_q <= release_q + 1'b1;
            end else if (release_done) begin
              cons_q       <= index_q;
              dec_cmd_done <= 1'b1;
              state_q      <= ST_HEAD;
            end
          end

          ST_ONE_WAIT: begin
            if (one_fire) begin
              cons_q       <= index_q;
              dec_cmd_done <= 1'b1;
              state_q      <= ST_HEAD;
            end
          end

          ST_FLIP_LOAD: begin
            if (dec_stop) begin
              state_q <= ST_HEAD;
            end else if (flip_pop) begin
              flip_beat_q <= flip_beat_q + 3'd1;
              if (beat_failed && !flip_fetch_bad_q) begin
                flip_fetch_bad_q  <= 1'b1;
                flip_fetch_code_q <= beat_fail_code;
              end
              if (flip_beat_reserved) flip_reserved_q <= 1'b1;
              if (flip_beat_bucket_bad) flip_bucket_bad_q <= 1'b1;
              if (flip_last_beat) state_q <= ST_FLIP_DECIDE;
              else flip_rem_q <= flip_rem_q - FLIP_PER_BEAT;
            end
          end

          ST_FLIP_DECIDE: begin
            if (flip_fetch_bad_q || flip_reserved_q || flip_bucket_bad_q) begin
              err_code_q       <= flip_fetch_bad_q ? flip_fetch_code_q :
                  flip_reserved_q ? OM_ERR_RESERVED : OM_ERR_BUCKET;
              err_opcode_q <= OM_OP_FLIP;
              dec_error_detect <= 1'b1;
              state_q <= ST_ERR_PUSH;
            end else begin
              state_q <= ST_FLIP_WAIT;
            end
          end

          ST_FLIP_WAIT: begin
            flip_sent_q <= 6'd0;
            if (dec_stop) state_q <= ST_HEAD;
            else if (!dir_flip_busy && !seq_flip_pending && seq_room) state_q <= ST_FLIP_PUSH;
          end

          ST_FLIP_PUSH: begin
            if (flip_load_entry) begin
              flip_sent_q <= flip_sent_q + 6'd1;
            end else if (flip_free && flip_sent_q == flip_count_q) begin
              cons_q       <= index_q;
              dec_cmd_done <= 1'b1;
              state_q      <= ST_HEAD;
            end
          end

          ST_ERR_PUSH: begin
            if (dec_stop) state_q <= ST_HEAD;
            else if (error_push) state_q <= ST_ERR_WAIT;
          end

          // The error completion waits behind earlier completions and the drain of its own
          // token, and the ring halts once it is written.
          ST_ERR_WAIT: begin
            if (cpl_error_done) begin
              dec_halt        <= 1'b1;
              dec_halt_code   <= err_code_q;
              dec_halt_opcode <= err_opcode_q;
              state_q         <= ST_HEAD;
            end
          end

          default: state_q <= ST_HEAD;
        endcase
      end
    end
  end

  // commit targets staged by beat, released in target order
  always @(posedge clk) begin
    if (node_pop && cur_commit_q) begin
      stage_data_q[stage_count_q[STAGE_BITS-1:0]] <= dec_beat_data;
      stage_addr_q[stage_count_q[STAGE_BITS-1:0]] <= {cur_level_q, cur_tile_q, cur_word_q};
    end
  end

  // flip payload, shifted out one entry per write
  always @(posedge clk) begin
    if (flip_pop)
      flip_buf_q[flip_beat_q*FLIP_BEAT_BITS+:FLIP_BEAT_BITS] <= dec_beat_data[FLIP_BEAT_BITS-1:0];
    else if (flip_load_entry) flip_buf_q <= flip_buf_q >> OM_FLIP_ENTRY_BITS;
  end

  // unit channels, each holds its write until the unit takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_valid_q  <= 1'b0;
      mem_level_q  <= 3'd0;
      mem_tile_q   <= 4'd0;
      mem_word_q   <= 10'd0;
      mem_data_q   <= {OM_BEAT_BITS{1'b0}};
      mem_commit_q <= 1'b0;
      mem_first_q  <= 1'b0;
      mem_link_q   <= 1'b0;
      map_valid_q  <= 1'b0;
      map_level_q  <= 3'd0;
      map_tile_q   <= 4'd0;
      map_engine_q <= 2'd0;
      rec_valid_q  <= 1'b0;
      rec_slot_q   <= 14'd0;
      rec_data_q   <= {OM_REC_BITS{1'b0}};
      spt_valid_q  <= 1'b0;
      spt_table_q  <= 1'b0;
      spt_index_q  <= 13'd0;
      spt_data_q   <= {OM_SPT_ENTRY_BITS{1'b0}};
      flip_valid_q <= 1'b0;
      flip_entry_q <= {OM_FLIP_ENTRY_BITS{1'b0}};
      flip_last_q  <= 1'b0;
      grp_valid_q  <= 1'b0;
      grp_group_q  <= {OM_GROUP_NUM_BITS{1'b0}};
      grp_data_q   <= {GROUP_ENTRY_BITS{1'b0}};
      mbr_valid_q  <= 1'b0;
      mbr_word_q   <= {MEMBER_INDEX_BITS{1'b0}};
      mbr_data_q   <= {MEMBER_WORD_BITS{1'b0}};
      mbr_commit_q <= 1'b0;
    end else begin
      if (node_pop && !cur_commit_q) begin
        mem_valid_q  <= 1'b1;
        mem_level_q  <= cur_level_q;
        mem_tile_q   <= cur_tile_q;
        mem_word_q   <= cur_word_q;
        mem_data_q   <= dec_beat_data;
        mem_commit_q <= 1'b0;
        mem_first_q  <= 1'b0;
        mem_link_q   <= 1'b0;
      end else if (release_load) begin
        mem_valid_q <= 1'b1;
        {mem_level_q, mem_tile_q, mem_word_q} <= stage_addr_q[release_q[STAGE_BITS-1:0]];
        mem_data_q <= stage_data_q[release_q[STAGE_BITS-1:0]];
        mem_commit_q <= 1'b1;
        mem_first_q <= release_q == {(STAGE_BITS + 1) {1'b0}} && stage_count_q != 1;
        mem_link_q <= release_q + 1'b1 != stage_count_q;
      end else if (mem_wr_ready) begin
        mem_valid_q <= 1'b0;
      end

      if (act_ok && seq_room) begin
        if (hdr_opcode == OM_OP_REASSIGN) begin
          map_valid_q  <= 1'b1;
          map_level_q  <= hdr_q[OM_RASG_LEVEL_LSB+:OM_LEVEL_BITS];
          map_tile_q   <= hdr_q[OM_RASG_TILE_MSB:OM_RASG_TILE_LSB];
          map_engine_q <= hdr_q[OM_RASG_ENGINE_LSB+:OM_ENGINE_BITS];
        end
        if (hdr_opcode == OM_OP_RECORD) begin
          rec_valid_q <= 1'b1;
          rec_slot_q  <= hdr_q[OM_RECW_SLOT_MSB:OM_RECW_SLOT_LSB];
          rec_data_q  <= hdr_q[OM_BEAT_BITS-1:OM_RECW_DATA_LSB];
        end
        if (hdr_opcode == OM_OP_ENTRY) begin
          spt_valid_q <= 1'b1;
          spt_table_q <= hdr_q[OM_ENTW_TABLE_BIT];
          spt_index_q <= hdr_q[OM_ENTW_INDEX_LSB+:OM_VDEF_INDEX_BITS];
          spt_data_q  <= hdr_q[OM_ENTW_DATA_MSB:OM_ENTW_DATA_LSB];
        end
        if (hdr_opcode == OM_OP_GROUP) begin
          grp_valid_q <= 1'b1;
          grp_group_q <= hdr_q[OM_GRPW_GROUP_MSB:OM_GRPW_GROUP_LSB];
          grp_data_q  <= hdr_q[OM_GRPW_DATA_MSB:OM_GRPW_DATA_LSB];
        end
      end
      if (map_fire) map_valid_q <= 1'b0;
      if (rec_fire) rec_valid_q <= 1'b0;
      if (spt_fire) spt_valid_q <= 1'b0;
      if (grp_fire) grp_valid_q <= 1'b0;

      if (member_load) begin
        mbr_valid_q  <= 1'b1;
        mbr_word_q   <= member_next_q;
        mbr_data_q   <= member_lane_word;
        mbr_commit_q <= member_commit_q;
      end else if (ecmp_mbr_wr_ready) begin
        mbr_valid_q <= 1'b0;
      end

      if (flip_load_entry) begin
        flip_valid_q <= 1'b1;
        flip_entry_q <= flip_buf_q[OM_FLIP_ENTRY_BITS-1:0];
        flip_last_q  <= flip_sent_q == flip_count_q - 6'd1;
      end else if (dir_flip_wr_ready) begin
        flip_valid_q <= 1'b0;
      end
    end
  end

  assign mem_wr_valid = mem_valid_q;
  assign mem_wr_level = mem_level_q;
  assign mem_wr_tile = mem_tile_q;
  assign mem_wr_word = mem_word_q;
  assign mem_wr_data = mem_data_q;
  assign mem_wr_commit = mem_commit_q;
  assign mem_map_wr_valid = map_valid_q;
  assign mem_map_wr_level = map_level_q;
  assign mem_map_wr_tile = map_tile_q;
  assign mem_map_wr_engine = map_engine_q;
  assign dir_rec_wr_valid = rec_valid_q;
  assign dir_rec_wr_slot = rec_slot_q;
  assign dir_rec_wr_data = rec_data_q;
  assign spt_wr_valid = spt_valid_q;
  assign spt_wr_table = spt_table_q;
  assign spt_wr_index = spt_index_q;
  assign spt_wr_data = spt_data_q;
  assign dir_flip_wr_valid = flip_valid_q;
  assign dir_flip_wr_bucket = flip_entry_q[OM_FLIPE_BUCKET_MSB:OM_FLIPE_BUCKET_LSB];
  assign dir_flip_wr_d0 = flip_entry_q[OM_FLIPE_D0_MSB:OM_FLIPE_D0_LSB];
  assign dir_flip_wr_d1 = flip_entry_q[OM_FLIPE_D1_MSB:OM_FLIPE_D1_LSB];
  assign dir_flip_wr_last = flip_last_q;
  assign ecmp_grp_wr_valid = grp_valid_q;
  assign ecmp_grp_wr_group = grp_group_q;
  assign ecmp_grp_wr_data = grp_data_q;
  assign ecmp_mbr_wr_valid = mbr_valid_q;
  assign ecmp_mbr_wr_word = mbr_word_q;
  assign ecmp_mbr_wr_data = mbr_data_q;
  assign ecmp_mbr_wr_commit = mbr_commit_q;

  assign dec_cmd_cons = cons_q;
  assign dec_idle = state_q == ST_HEAD && !mem_valid_q && !map_valid_q && !rec_valid_q &&
      !spt_valid_q && !flip_valid_q && !grp_valid_q && !mbr_valid_q && !acl_busy;

endmodule
