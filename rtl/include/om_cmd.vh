// command ring beats
localparam OM_BEAT_BITS = 256;
localparam OM_BEAT_BYTES = 32;
localparam OM_OPCODE_MSB = 7;
localparam OM_OPCODE_LSB = 0;

localparam [7:0] OM_OP_NODE = 8'h01;
localparam [7:0] OM_OP_RECORD = 8'h02;
localparam [7:0] OM_OP_ENTRY = 8'h03;
localparam [7:0] OM_OP_REASSIGN = 8'h04;
localparam [7:0] OM_OP_FLIP = 8'h05;
localparam [7:0] OM_OP_FENCE = 8'h06;
localparam [7:0] OM_OP_GROUP = 8'h07;
localparam [7:0] OM_OP_MEMBER = 8'h08;
localparam [7:0] OM_OP_ACL_ROOT = 8'h09;
localparam [7:0] OM_OP_ACL_WORDS = 8'h0A;
localparam [7:0] OM_OP_RULES = 8'h0B;

// node write header and its targets
localparam OM_NODE_NTGT_MSB = 11;
localparam OM_NODE_NTGT_LSB = 8;
localparam OM_NODE_HDR_RSVD_MSB = 23;
localparam OM_NODE_HDR_RSVD_LSB = 12;
localparam OM_NODE_TGT_BASE = 24;
localparam OM_NODE_TGT_BITS = 29;
localparam OM_NODE_TGT_MAX = 8;
localparam OM_NODE_COMMIT_MAX = 4;
localparam OM_TGT_LEVEL_MSB = 3;
localparam OM_TGT_LEVEL_LSB = 0;
localparam OM_TGT_TILE_MSB = 7;
localparam OM_TGT_TILE_LSB = 4;
localparam OM_TGT_WORD_MSB = 17;
localparam OM_TGT_WORD_LSB = 8;
localparam OM_TGT_CNTM1_MSB = 27;
localparam OM_TGT_CNTM1_LSB = 18;
localparam OM_TGT_COMMIT_BIT = 28;

// bin record write
localparam OM_RECW_SLOT_MSB = 21;
localparam OM_RECW_SLOT_LSB = 8;
localparam OM_RECW_RSVD_MSB = 63;
localparam OM_RECW_RSVD_LSB = 22;
localparam OM_RECW_DATA_LSB = 64;

// short-prefix or VRF-default entry write
localparam OM_ENTW_TABLE_BIT = 8;
localparam OM_ENTW_RSVD0_MSB = 15;
localparam OM_ENTW_RSVD0_LSB = 9;
localparam OM_ENTW_INDEX_MSB = 31;
localparam OM_ENTW_INDEX_LSB = 16;
localparam OM_ENTW_RSVD1_MSB = 63;
localparam OM_ENTW_RSVD1_LSB = 32;
localparam OM_ENTW_DATA_MSB = 127;
localparam OM_ENTW_DATA_LSB = 64;
localparam OM_ENTW_RSVD2_LSB = 128;
localparam OM_ENTW_TABLE_SPT = 1'b0;
localparam OM_ENTW_TABLE_VDEF = 1'b1;

// tile reassign
localparam OM_RASG_LEVEL_MSB = 11;
localparam OM_RASG_LEVEL_LSB = 8;
localparam OM_RASG_TILE_MSB = 15;
localparam OM_RASG_TILE_LSB = 12;
localparam OM_RASG_ENGINE_MSB = 18;
localparam OM_RASG_ENGINE_LSB = 16;
localparam OM_RASG_RSVD_LSB = 19;

// displacement flip
localparam OM_FLIP_N_MSB = 13;
localparam OM_FLIP_N_LSB = 8;
localparam OM_FLIP_RSVD_LSB = 14;
localparam OM_FLIP_MAX_ENTRIES = 32;
localparam OM_FLIP_PER_BEAT = 6;
localparam OM_FLIP_ENTRY_BITS = 40;
localparam OM_FLIPE_BUCKET_MSB = 11;
localparam OM_FLIPE_BUCKET_LSB = 0;
localparam OM_FLIPE_D0_MSB = 25;
localparam OM_FLIPE_D0_LSB = 12;
localparam OM_FLIPE_D1_MSB = 39;
localparam OM_FLIPE_D1_LSB = 26;
localparam OM_FLIP_BEAT_RSVD_LSB = 240;

// fence
localparam OM_FENCE_RSVD0_MSB = 63;
localparam OM_FENCE_RSVD0_LSB = 8;
localparam OM_FENCE_COOKIE_MSB = 127;
localparam OM_FENCE_COOKIE_LSB = 64;
localparam OM_FENCE_RSVD1_LSB = 128;

// ECMP group entry write, always a commit
localparam OM_GRPW_GROUP_MSB = 19;
localparam OM_GRPW_GROUP_LSB = 8;
localparam OM_GRPW_RSVD0_MSB = 63;
localparam OM_GRPW_RSVD0_LSB = 20;
localparam OM_GRPW_DATA_MSB = 127;
localparam OM_GRPW_DATA_LSB = 64;
localparam OM_GRPW_RSVD1_LSB = 128;

// ECMP member word write, posted or one committed word
localparam OM_MBRW_COMMIT_BIT = 8;
localparam OM_MBRW_RSVD0_MSB = 15;
localparam OM_MBRW_RSVD0_LSB = 9;
localparam OM_MBRW_WORD_MSB = 28;
localparam OM_MBRW_WORD_LSB = 16;
localparam OM_MBRW_RSVD1_MSB = 31;
localparam OM_MBRW_RSVD1_LSB = 29;
localparam OM_MBRW_CNTM1_MSB = 40;
localparam OM_MBRW_CNTM1_LSB = 32;
localparam OM_MBRW_RSVD2_LSB = 41;
localparam OM_MBRW_PER_BEAT = 4;
localparam OM_MBRW_WORDS_MAX = 512;

// ACL root entry write, always a commit
localparam OM_ROOTW_ACL_MSB = 13;
localparam OM_ROOTW_ACL_LSB = 8;
localparam OM_ROOTW_FAMILY_BIT = 14;
localparam OM_ROOTW_RSVD0_MSB = 63;
localparam OM_ROOTW_RSVD0_LSB = 15;
localparam OM_ROOTW_DATA_MSB = 127;
localparam OM_ROOTW_DATA_LSB = 64;
localparam OM_ROOTW_RSVD1_LSB = 128;

// ACL word write, posted or one committed word
localparam OM_ACLW_COMMIT_BIT = 8;
localparam OM_ACLW_RSVD0_MSB = 11;
localparam OM_ACLW_RSVD0_LSB = 9;
localparam OM_ACLW_LEVEL_MSB = 15;
localparam OM_ACLW_LEVEL_LSB = 12;
localparam OM_ACLW_WORD_MSB = 25;
localparam OM_ACLW_WORD_LSB = 16;
localparam OM_ACLW_RSVD1_MSB = 31;
localparam OM_ACLW_RSVD1_LSB = 26;
localparam OM_ACLW_CNTM1_MSB = 41;
localparam OM_ACLW_CNTM1_LSB = 32;
localparam OM_ACLW_RSVD2_LSB = 42;
localparam OM_ACLW_WORDS_MAX = 1024;

// rule row write, posted or one committed row; rows run over the banks of a row first
localparam OM_RULEW_COMMIT_BIT = 8;
localparam OM_RULEW_RSVD0_MSB = 11;
localparam OM_RULEW_RSVD0_LSB = 9;
localparam OM_RULEW_BANK_MSB = 15;
localparam OM_RULEW_BANK_LSB = 12;
localparam OM_RULEW_ROW_MSB = 25;
localparam OM_RULEW_ROW_LSB = 16;
localparam OM_RULEW_RSVD1_MSB = 31;
localparam OM_RULEW_RSVD1_LSB = 26;
localparam OM_RULEW_CNTM1_MSB = 44;
localparam OM_RULEW_CNTM1_LSB = 32;
localparam OM_RULEW_RSVD2_LSB = 45;
localparam OM_RULEW_ROWS_MAX = 8192;
// two rows to three payload beats
localparam OM_RULEW_STREAM_ROWS = 2;
localparam OM_RULEW_STREAM_BEATS = 3;

// completion record, one beat
localparam OM_CPL_COOKIE_MSB = 63;
localparam OM_CPL_COOKIE_LSB = 0;
localparam OM_CPL_INDEX_MSB = 95;
localparam OM_CPL_INDEX_LSB = 64;
localparam OM_CPL_CODE_MSB = 103;
localparam OM_CPL_CODE_LSB = 96;
localparam OM_CPL_OPCODE_MSB = 111;
localparam OM_CPL_OPCODE_LSB = 104;
localparam OM_CPL_PHASE_BIT = 128;

// completion and error codes
localparam [7:0] OM_ERR_NONE = 8'd0;
localparam [7:0] OM_ERR_OPCODE = 8'd1;
localparam [7:0] OM_ERR_RESERVED = 8'd2;
localparam [7:0] OM_ERR_LEVEL = 8'd3;
localparam [7:0] OM_ERR_TILE = 8'd4;
localparam [7:0] OM_ERR_WORD = 8'd5;
localparam [7:0] OM_ERR_COUNT = 8'd6;
localparam [7:0] OM_ERR_SLOT = 8'd7;
localparam [7:0] OM_ERR_ENTRY = 8'd8;
localparam [7:0] OM_ERR_ENGINE = 8'd9;
localparam [7:0] OM_ERR_BUCKET = 8'd10;
localparam [7:0] OM_ERR_SLVERR = 8'd11;
localparam [7:0] OM_ERR_DECERR = 8'd12;
localparam [7:0] OM_ERR_GROUP = 8'd13;
localparam [7:0] OM_ERR_MEMBER = 8'd14;
localparam [7:0] OM_ERR_ROW = 8'd15;
localparam [7:0] OM_ERR_RULE = 8'd16;

// host memory master
localparam OM_AXI_ADDR_BITS = 64;
localparam OM_AXI_ID_BITS = 4;
localparam OM_AXI_DATA_BITS = 256;
localparam OM_AXI_STRB_BITS = 32;
localparam OM_FETCH_BURST_MAX = 16;
localparam OM_FETCH_BURSTS_MAX = 16;
localparam OM_CMD_FIFO_BITS = 9;
localparam OM_RING_SIZE_MIN = 4;
localparam OM_RING_SIZE_MAX = 20;
localparam OM_CPL_SIZE_MIN = 2;
localparam OM_CPL_SIZE_MAX = 20;
localparam OM_CPL_PENDING_BITS = 2;
