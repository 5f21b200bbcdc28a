module om_upd_check #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10,
    parameter RECORD_BITS = 14,
    parameter GROUP_BITS = 12,
    parameter SLOT_BITS = 14,
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS = 9
) (
    input  wire [255:0] check_beat,
    output reg  [  7:0] check_code
);

  `include "om_defs.vh"
  `include "om_cmd.vh"
  `include "om_acl_defs.vh"

  localparam BEAT_MSB = OM_BEAT_BITS - 1;
  localparam TARGET_FIELDS = OM_NODE_TGT_MAX * OM_NODE_TGT_BITS;
  localparam [4:0] TILE_LIMIT = 5'd1 << TILE_BITS;
  localparam [11:0] WORD_LIMIT = 12'd1 << WORD_BITS;
  localparam [14:0] RECORD_LIMIT = 15'd1 << RECORD_BITS;
  localparam [12:0] GROUP_LIMIT = 13'd1 << GROUP_BITS;
  localparam [15:0] SLOT_LIMIT = 16'd1 << SLOT_BITS;
  localparam [14:0] MEMBER_WORD_LIMIT = 15'd1 << (SLOT_BITS - 1);
  localparam GROUP_ENTRY_BITS = OM_GRPW_DATA_MSB - OM_GRPW_DATA_LSB + 1;
  localparam [10:0] ACL_WORD_LIMIT = 11'd1 << ACL_WORD_BITS;
  localparam [10:0] ACL_ROW_LIMIT = 11'd1 << ACL_ROW_BITS;
  localparam [14:0] RULE_LIMIT = 15'd1 << (ACL_ROW_BITS + OM_ACL_BANK_BITS);
  localparam ROOT_ENTRY_LSB = OM_ROOTW_DATA_LSB + OM_ACLR_RSVD_LSB;

  wire    [                 7:0] opcode = check_beat[OM_OPCODE_MSB:OM_OPCODE_LSB];

  // node header
  wire    [                 3:0] node_count = check_beat[OM_NODE_NTGT_MSB:OM_NODE_NTGT_LSB];
  wire    [   TARGET_FIELDS-1:0] node_targets = check_beat[OM_NODE_TGT_BASE+:TARGET_FIELDS];
  reg     [                 7:0] node_used;
  reg                            node_unused_set;
  reg                            node_level_bad;
  reg                            node_tile_bad;
  reg                            node_word_bad;
  reg                            node_commit_bad;
  reg     [                 3:0] node_commits;
  reg                            node_commit_shared;

  reg     [OM_NODE_TGT_BITS-1:0] target;
  reg     [                 3:0] target_level;
  reg     [                 3:0] target_tile;
  reg     [                 9:0] target_word;
  reg     [                 9:0] target_count_m1;
  reg     [                11:0] target_end;
  integer                        k;
  integer                        other;

  always @(*) begin
    node_unused_set = 1'b0;
    node_level_bad = 1'b0;
    node_tile_bad = 1'b0;
    node_word_bad = 1'b0;
    node_commit_bad = 1'b0;
    node_commits = 4'd0;
    node_used = 8'd0;
    for (k = 0; k < OM_NODE_TGT_MAX; k = k + 1) begin
      target = node_targets[k*OM_NODE_TGT_BITS+:OM_NODE_TGT_BITS];
      target_level = target[OM_TGT_LEVEL_MSB:OM_TGT_LEVEL_LSB];
      target_tile = target[OM_TGT_TILE_MSB:OM_TGT_TILE_LSB];
      target_word = target[OM_TGT_WORD_MSB:OM_TGT_WORD_LSB];
      target_count_m1 = target[OM_TGT_CNTM1_MSB:OM_TGT_CNTM1_LSB];
      target_end = {2'b0, target_word} + {2'b0, target_count_m1};
      node_used[k] = k < node_count;
      if (!node_used[k] && target != {OM_NODE_TGT_BITS{1'b0}}) node_unused_set = 1'b1;
      if (node_used[k]) begin
        if (target_level >= OM_LEVELS) node_level_bad = 1'b1;
        if ({1'b0, target_tile} >= TILE_LIMIT) node_tile_bad = 1'b1;
        if ({2'b0, target_word} >= WORD_LIMIT || target_end >= WORD_LIMIT) node_word_bad = 1'b1;
        if (target[OM_TGT_COMMIT_BIT] && target_count_m1 != 10'd0) node_commit_bad = 1'b1;
        if (target[OM_TGT_COMMIT_BIT]) node_commits = node_commits + 4'd1;
      end
    end
  end

  // The token carries one node commit per level, so the commits of one command go into force
  // together only at distinct levels.
  always @(*) begin
    node_commit_shared = 1'b0;
    for (k = 0; k < OM_NODE_TGT_MAX; k = k + 1) begin
      for (other = k + 1; other < OM_NODE_TGT_MAX; other = other + 1) begin
        if (other < node_count && node_targets[k*OM_NODE_TGT_BITS+OM_TGT_COMMIT_BIT] &&
            node_targets[other*OM_NODE_TGT_BITS+OM_TGT_COMMIT_BIT] &&
            node_targets[k*OM_NODE_TGT_BITS+OM_TGT_LEVEL_LSB+:4] ==
            node_targets[other*OM_NODE_TGT_BITS+OM_TGT_LEVEL_LSB+:4])
          node_commit_shared = 1'b1;
      end
    end
  end

  wire node_reserved = check_beat[OM_NODE_HDR_RSVD_MSB:OM_NODE_HDR_RSVD_LSB] != 0 ||
      node_unused_set;
  wire node_count_bad = node_count == 4'd0 || node_count > OM_NODE_TGT_MAX ||
      node_commits > OM_NODE_COMMIT_MAX || node_commit_shared;

  // bin record
  wire [13:0] record_slot = check_beat[OM_RECW_SLOT_MSB:OM_RECW_SLOT_LSB];
  wire record_reserved = check_beat[OM_RECW_RSVD_MSB:OM_RECW_RSVD_LSB] != 0 ||
      check_beat[OM_RECW_DATA_LSB+OM_REC_RSVD_MSB:OM_RECW_DATA_LSB] != 0;
  wire record_slot_bad = {1'b0, record_slot} >= RECORD_LIMIT;

  // short-prefix or VRF-default entry
  wire entry_vdef = check_beat[OM_ENTW_TABLE_BIT] == OM_ENTW_TABLE_VDEF;
  wire [15:0] entry_index = check_beat[OM_ENTW_INDEX_MSB:OM_ENTW_INDEX_LSB];
  wire [OM_SPT_ENTRY_BITS-1:0] entry_data = check_beat[OM_ENTW_DATA_MSB:OM_ENTW_DATA_LSB];
  wire [4:0] entry_length = entry_data[OM_SPT_LEN_MSB:OM_SPT_LEN_LSB];
  wire entry_data_reserved = entry_vdef ?
      entry_data[OM_SPT_ENTRY_BITS-1:OM_VDEF_VALID_BIT+1] != 0 :
      entry_data[OM_SPT_ENTRY_BITS-1:OM_SPT_RESULT_MSB+1] != 0;
  wire entry_reserved = check_beat[OM_ENTW_RSVD0_MSB:OM_ENTW_RSVD0_LSB] != 0 ||
      check_beat[OM_ENTW_RSVD1_MSB:OM_ENTW_RSVD1_LSB] != 0 ||
      check_beat[BEAT_MSB:OM_ENTW_RSVD2_LSB] != 0 || entry_data_reserved;
  wire entry_index_bad = entry_vdef ? (entry_index >> OM_VDEF_INDEX_BITS) != 16'd0 :
      (entry_index >> OM_SPT_INDEX_BITS) != 16'd0;
  wire entry_length_bad = !entry_vdef && entry_data[OM_SPT_VALID_BIT] &&
      (entry_length == 5'd0 || entry_length > OM_SPT_LEN_MAX);

  // tile reassign
  wire [3:0] reassign_level = check_beat[OM_RASG_LEVEL_MSB:OM_RASG_LEVEL_LSB];
  wire [3:0] reassign_tile = check_beat[OM_RASG_TILE_MSB:OM_RASG_TILE_LSB];
  wire [2:0] reassign_engine = check_beat[OM_RASG_ENGINE_MSB:OM_RASG_ENGINE_LSB];
  wire reassign_reserved = check_beat[BEAT_MSB:OM_RASG_RSVD_LSB] != 0;

  // displacement flip header, its payload is checked as it arrives
  wire [5:0] flip_count = check_beat[OM_FLIP_N_MSB:OM_FLIP_N_LSB];
  wire flip_reserved = check_beat[BEAT_MSB:OM_FLIP_RSVD_LSB] != 0;

  // fence
  wire fence_reserved = check_beat[OM_FENCE_RSVD0_MSB:OM_FENCE_RSVD0_LSB] != 0 ||
      check_beat[BEAT_MSB:OM_FENCE_RSVD1_LSB] != 0;

  // group entry
  wire [11:0] group_number = check_beat[OM_GRPW_GROUP_MSB:OM_GRPW_GROUP_LSB];
  wire [GROUP_ENTRY_BITS-1:0] group_entry = check_beat[OM_GRPW_DATA_MSB:OM_GRPW_DATA_LSB];
  wire [13:0] group_base = group_entry[OM_GRP_BASE_MSB:OM_GRP_BASE_LSB];
  wire [10:0] group_size = group_entry[OM_GRP_SIZE_MSB:OM_GRP_SIZE_LSB];
  wire [15:0] group_end = {2'b0, group_base} + {5'b0, group_size};
  wire group_reserved = check_beat[OM_GRPW_RSVD0_MSB:OM_GRPW_RSVD0_LSB] != 0 ||
      check_beat[BEAT_MSB:OM_GRPW_RSVD1_LSB] != 0 ||
      group_entry[OM_GRP_SIZE_LSB-1:OM_GRP_BASE_MSB+1] != 0 ||
      group_entry[GROUP_ENTRY_BITS-1:OM_GRP_SIZE_MSB+1] != 0;
  wire group_bad = {1'b0, group_number} >= GROUP_LIMIT || group_size > OM_GROUP_SIZE_MAX ||
      group_base[0] || group_end > SLOT_LIMIT;

  // member words
  wire member_commit = check_beat[OM_MBRW_COMMIT_BIT];
  wire [12:0] member_first = check_beat[OM_MBRW_WORD_MSB:OM_MBRW_WORD_LSB];
  wire [8:0] member_count_m1 = check_beat[OM_MBRW_CNTM1_MSB:OM_MBRW_CNTM1_LSB];
  wire [14:0] member_end = {2'b0, member_first} + {6'b0, member_count_m1} + 15'd1;
  wire member_reserved = check_beat[OM_MBRW_RSVD0_MSB:OM_MBRW_RSVD0_LSB] != 0 ||
      check_beat[OM_MBRW_RSVD1_MSB:OM_MBRW_RSVD1_LSB] != 0 ||
      check_beat[BEAT_MSB:OM_MBRW_RSVD2_LSB] != 0;
  wire member_count_bad = member_commit && member_count_m1 != 9'd0;
  wire member_bad = {2'b0, member_first} >= MEMBER_WORD_LIMIT || member_end > MEMBER_WORD_LIMIT;

  // ACL root entry
  wire root_reserved = check_beat[OM_ROOTW_RSVD0_MSB:OM_ROOTW_RSVD0_LSB] != 0 ||
      check_beat[OM_ROOTW_DATA_MSB:ROOT_ENTRY_LSB] != 0 ||
      check_beat[BEAT_MSB:OM_ROOTW_RSVD1_LSB] != 0;

  // ACL words
  wire acl_commit = check_beat[OM_ACLW_COMMIT_BIT];
  wire [3:0] acl_level = check_beat[OM_ACLW_LEVEL_MSB:OM_ACLW_LEVEL_LSB];
  wire [9:0] acl_first = check_beat[OM_ACLW_WORD_MSB:OM_ACLW_WORD_LSB];
  wire [9:0] acl_count_m1 = check_beat[OM_ACLW_CNTM1_MSB:OM_ACLW_CNTM1_LSB];
  wire [11:0] acl_end = {2'b0, acl_first} + {2'b0, acl_count_m1} + 12'd1;
  wire acl_reserved = check_beat[OM_ACLW_RSVD0_MSB:OM_ACLW_RSVD0_LSB] != 0 ||
      check_beat[OM_ACLW_RSVD1_MSB:OM_ACLW_RSVD1_LSB] != 0 ||
      check_beat[BEAT_MSB:OM_ACLW_RSVD2_LSB] != 0;
  wire acl_word_bad = {1'b0, acl_first} >= ACL_WORD_LIMIT || acl_end > {1'b0, ACL_WORD_LIMIT};

  // rule rows, addressed row by row over the sixteen banks
  wire rule_commit = check_beat[OM_RULEW_COMMIT_BIT];
  wire [9:0] rule_row = check_beat[OM_RULEW_ROW_MSB:OM_RULEW_ROW_LSB];
  wire [3:0] rule_bank = check_beat[OM_RULEW_BANK_MSB:OM_RULEW_BANK_LSB];
  wire [12:0] rule_count_m1 = check_beat[OM_RULEW_CNTM1_MSB:OM_RULEW_CNTM1_LSB];
  wire [14:0] rule_end = {1'b0, rule_row, rule_bank} + {2'b0, rule_count_m1} + 15'd1;
  wire rule_reserved = check_beat[OM_RULEW_RSVD0_MSB:OM_RULEW_RSVD0_LSB] != 0 ||
      check_beat[OM_RULEW_RSVD1_MSB:OM_RULEW_RSVD1_LSB] != 0 ||
      check_beat[BEAT_MSB:OM_RULEW_RSVD2_LSB] != 0;
  wire rule_row_bad = {1'b0, rule_row} >= ACL_ROW_LIMIT || rule_end > RULE_LIMIT;

  // first failing check wins
  always @(*) begin
    check_code = OM_ERR_NONE;
    case (opcode)
      OM_OP_NODE: begin
        if (node_reserved) check_code = OM_ERR_RESERVED;
        else if (node_count_bad) check_code = OM_ERR_COUNT;
        else if (node_level_bad) check_code = OM_ERR_LEVEL;
        else if (node_tile_bad) check_code = OM_ERR_TILE;
        else if (node_word_bad) check_code = OM_ERR_WORD;
        else if (node_commit_bad) check_code = OM_ERR_COUNT;
      end
      OM_OP_RECORD: begin
        if (record_reserved) check_code = OM_ERR_RESERVED;
        else if (record_slot_bad) check_code = OM_ERR_SLOT;
      end
      OM_OP_ENTRY: begin
        if (entry_reserved) check_code = OM_ERR_RESERVED;
        else if (entry_index_bad || entry_length_bad) check_code = OM_ERR_ENTRY;
      end
      OM_OP_REASSIGN: begin
        if (reassign_reserved) check_code = OM_ERR_RESERVED;
        else if (reassign_level >= OM_LEVELS) check_code = OM_ERR_LEVEL;
        else if ({1'b0, reassign_tile} >= TILE_LIMIT) check_code = OM_ERR_TILE;
        else if (reassign_engine >= OM_ENGINES) check_code = OM_ERR_ENGINE;
      end
      OM_OP_FLIP: begin
        if (flip_reserved) check_code = OM_ERR_RESERVED;
        else if (flip_count == 6'd0 || flip_count > OM_FLIP_MAX_ENTRIES) check_code = OM_ERR_COUNT;
      end
      OM_OP_FENCE: begin
        if (fence_reserved) check_code = OM_ERR_RESERVED;
      end
      OM_OP_GROUP: begin
        if (group_reserved) check_code = OM_ERR_RESERVED;
        else if (group_bad) check_code = OM_ERR_GROUP;
      end
      OM_OP_MEMBER: begin
        if (member_reserved) check_code = OM_ERR_RESERVED;
        else if (member_count_bad) check_code = OM_ERR_COUNT;
        else if (member_bad) check_code = OM_ERR_MEMBER;
      end
      OM_OP_ACL_ROOT: begin
        if (root_reserved) check_code = OM_ERR_RESERVED;
      end
      OM_OP_ACL_WORDS: begin
        if (acl_reserved) check_code = OM_ERR_RESERVED;
        else if (acl_level >= OM_ACL_LEVELS) check_code = OM_ERR_LEVEL;
        else if (acl_word_bad) check_code = OM_ERR_WORD;
        else if (acl_commit && acl_count_m1 != 10'd0) check_code = OM_ERR_COUNT;
      end
      OM_OP_RULES: begin
        if (rule_reserved) check_code = OM_ERR_RESERVED;
        else if (rule_commit && rule_count_m1 != 13'd0) check_code = OM_ERR_COUNT;
        else if (rule_row_bad) check_code = OM_ERR_ROW;
      end
      default: check_code = OM_ERR_OPCODE;
    endcase
  end

endmodule
