// fixed sizes
localparam OM_LEVELS = 8;
localparam OM_LEVEL_BITS = 3;
localparam OM_ENGINES = 4;
localparam OM_ENGINE_BITS = 2;
localparam OM_KEY_BITS = 128;
localparam OM_POS_BITS = 7;
localparam OM_LEN_BITS = 8;
localparam OM_VRF_BITS = 12;
localparam OM_TAG_BITS = 16;
localparam OM_RESULT_BITS = 20;
localparam OM_BIN_BITS = 24;
localparam OM_HASH_KEY_BITS = 37;
localparam OM_HASH_BITS = 40;
localparam OM_PTR_BITS = 14;
localparam OM_PTR_TILE_BITS = 4;
localparam OM_PTR_WORD_BITS = 10;
localparam OM_WORD_BITS = 256;
localparam OM_CODE_BITS = 72;
localparam OM_DATA64 = 64;
localparam OM_WORD_CODEWORDS = 4;
localparam OM_STORED_WORD_BITS = 288;
localparam OM_STRIDE_MAX = 10;
localparam OM_SNM_MAX = 5;
localparam OM_SNM_ENTRY_BITS = 10;
localparam OM_LEAF_MAX_ENTRIES = 12;
localparam OM_SPT_ENTRIES = 256;
localparam OM_SPT_INDEX_BITS = 8;
localparam OM_VDEF_INDEX_BITS = 13;
localparam OM_W_MIN = 8;
localparam OM_W_MAX = 24;
localparam OM_W_RESET_IPV4 = 16;
localparam OM_W_RESET_IPV6 = 23;

// families
localparam OM_FAMILY_IPV4 = 1'b0;
localparam OM_FAMILY_IPV6 = 1'b1;

// GF(2^14) field polynomial x^14 + x^5 + x^3 + x + 1, low 14 bits
localparam [13:0] OM_GF_POLY = 14'h002B;

// hash mixing shifts, see the specification
localparam OM_HASH_S1 = 11;
localparam OM_HASH_S2 = 23;
localparam OM_HASH_S3 = 7;
localparam OM_HASH_S4 = 19;
localparam OM_HASH_S5 = 5;
localparam OM_HASH_S6 = 29;

// pipeline stages, counted in clock edges after the key transfer
localparam OM_STAGE_NORM = 1;
localparam OM_STAGE_DISP_READ = 2;
localparam OM_STAGE_RECORD_READ = 5;
localparam OM_STAGE_ROOT = 8;
localparam OM_LEVEL_CYCLES = 5;
localparam OM_STAGE_LEVEL0 = 8;
localparam OM_MEM_RESP_DELAY = 2;
localparam OM_STAGE_WALK_DONE = 48;
localparam OM_STAGE_GROUP_READ = 49;
localparam OM_STAGE_GROUP_CHECK = 51;
localparam OM_STAGE_MEMBER_READ = 52;
localparam OM_STAGE_MEMBER_DONE = 54;
localparam OM_STAGE_LAST_READ = 52;
localparam OM_STAGE_RESULT = 55;
localparam OM_LATENCY = 56;
localparam OM_RESULT_CREDITS = 64;

// free cycles that updates may take from a waiting scrub access before it goes first
localparam OM_SCRUB_AGE = 4;
localparam OM_SCRUB_AGE_BITS = 3;

// memory word types
localparam [1:0] OM_TYPE_INVALID = 2'b00;
localparam [1:0] OM_TYPE_NODE = 2'b01;
localparam [1:0] OM_TYPE_LEAF = 2'b10;
localparam [1:0] OM_TYPE_RSVD = 2'b11;

// trie node word
localparam OM_NODE_TYPE_MSB = 255;
localparam OM_NODE_TYPE_LSB = 254;
localparam OM_NODE_STRIDE_MSB = 253;
localparam OM_NODE_STRIDE_LSB = 250;
localparam OM_NODE_OFFSET_MSB = 249;
localparam OM_NODE_OFFSET_LSB = 243;
localparam OM_NODE_NL_MSB = 242;
localparam OM_NODE_NL_LSB = 240;
localparam OM_NODE_NH_MSB = 239;
localparam OM_NODE_NH_LSB = 237;
localparam OM_NODE_PACK_MSB = 236;
localparam OM_NODE_PACK_LSB = 235;
localparam OM_NODE_BASE_MSB = 234;
localparam OM_NODE_BASE_LSB = 221;
localparam OM_NODE_LTOH0_MSB = 220;
localparam OM_NODE_HTOL0_MSB = 170;

// child packing codes
localparam [1:0] OM_PACK_1 = 2'd0;
localparam [1:0] OM_PACK_2 = 2'd1;
localparam [1:0] OM_PACK_4 = 2'd2;
localparam [1:0] OM_PACK_RSVD = 2'd3;

// leaf header, shared by a leaf first word and a packed slot
localparam OM_LEAF_HDR_BITS = 20;
localparam OM_LEAF_COUNT_BITS = 4;
localparam OM_LEAF_WIDTH_BITS = 7;
localparam OM_ENTRY_FIXED_BITS = 28;

// leaf first word
localparam OM_LEAF_TYPE_MSB = 255;
localparam OM_LEAF_TYPE_LSB = 254;
localparam OM_LEAF_COUNT_MSB = 253;
localparam OM_LEAF_COUNT_LSB = 250;
localparam OM_LEAF_WIDTH_MSB = 249;
localparam OM_LEAF_WIDTH_LSB = 243;
localparam OM_LEAF_OFFSET_MSB = 242;
localparam OM_LEAF_OFFSET_LSB = 236;
localparam OM_LEAF_CONT_BIT = 235;
localparam OM_LEAF_CPTR_MSB = 234;
localparam OM_LEAF_CPTR_LSB = 221;
localparam OM_LEAF_ENTRY_MSB = 220;
localparam OM_LEAF_ENTRY_SPACE = 221;

// continuation word
localparam OM_CONT_TYPE_MSB = 255;
localparam OM_CONT_TYPE_LSB = 254;
localparam OM_CONT_COUNT_MSB = 253;
localparam OM_CONT_COUNT_LSB = 250;
localparam OM_CONT_CONT_BIT = 249;
localparam OM_CONT_CPTR_MSB = 248;
localparam OM_CONT_CPTR_LSB = 235;
localparam OM_CONT_ENTRY_MSB = 234;
localparam OM_CONT_ENTRY_SPACE = 235;

// packed slot entry space by packing
localparam OM_SLOT2_ENTRY_SPACE = 108;
localparam OM_SLOT4_ENTRY_SPACE = 44;

// bin record, 192 data bits in three codewords
localparam OM_REC_BITS = 192;
localparam OM_REC_CODEWORDS = 3;
localparam OM_REC_STORED_BITS = 216;
localparam OM_REC_KEY_VALID_BIT = 191;
localparam OM_REC_VRF_MSB = 190;
localparam OM_REC_VRF_LSB = 179;
localparam OM_REC_FAMILY_BIT = 178;
localparam OM_REC_BIN_MSB = 177;
localparam OM_REC_BIN_LSB = 154;
localparam OM_REC_DEF_VALID_BIT = 153;
localparam OM_REC_DEF_LEN_MSB = 152;
localparam OM_REC_DEF_LEN_LSB = 145;
localparam OM_REC_DEF_RESULT_MSB = 144;
localparam OM_REC_DEF_RESULT_LSB = 125;
localparam OM_REC_ROOT0_MSB = 124;
localparam OM_REC_ROOT_BITS = 23;
localparam OM_REC_RSVD_MSB = 32;

// root descriptor, relative to its own 23 bits
localparam OM_ROOT_TYPE_MSB = 22;
localparam OM_ROOT_TYPE_LSB = 21;
localparam OM_ROOT_LEVEL_MSB = 20;
localparam OM_ROOT_LEVEL_LSB = 18;
localparam OM_ROOT_PACK_MSB = 17;
localparam OM_ROOT_PACK_LSB = 16;
localparam OM_ROOT_SLOT_MSB = 15;
localparam OM_ROOT_SLOT_LSB = 14;
localparam OM_ROOT_PTR_MSB = 13;
localparam OM_ROOT_PTR_LSB = 0;
localparam [1:0] OM_ROOT_EMPTY = 2'b00;
localparam [1:0] OM_ROOT_NODE = 2'b01;
localparam [1:0] OM_ROOT_LEAF = 2'b10;
localparam [1:0] OM_ROOT_RSVD = 2'b11;

// displacement word, one codeword per bucket and bank
localparam OM_DISP_D0_MSB = 27;
localparam OM_DISP_D0_LSB = 14;
localparam OM_DISP_D1_MSB = 13;
localparam OM_DISP_D1_LSB = 0;
localparam OM_DISP_DATA_BITS = 28;

// short-prefix entry, 64 bits
localparam OM_SPT_VALID_BIT = 0;
localparam OM_SPT_VRF_MSB = 12;
localparam OM_SPT_VRF_LSB = 1;
localparam OM_SPT_FAMILY_BIT = 13;
localparam OM_SPT_LEN_MSB = 18;
localparam OM_SPT_LEN_LSB = 14;
localparam OM_SPT_PREFIX_MSB = 42;
localparam OM_SPT_PREFIX_LSB = 19;
localparam OM_SPT_RESULT_MSB = 62;
localparam OM_SPT_RESULT_LSB = 43;
localparam OM_SPT_ENTRY_BITS = 64;
localparam OM_SPT_LEN_MAX = 24;

// VRF default entry, one codeword per {family, VRF}
localparam OM_VDEF_VALID_BIT = 20;
localparam OM_VDEF_RESULT_MSB = 19;
localparam OM_VDEF_RESULT_LSB = 0;
localparam OM_VDEF_ENTRIES = 8192;

// key stream
localparam OM_KEY_TDATA_BITS = 352;
localparam OM_KEY_ADDR_MSB = 127;
localparam OM_KEY_ADDR_LSB = 0;
localparam OM_KEY_TAG_MSB = 143;
localparam OM_KEY_TAG_LSB = 128;
localparam OM_KEY_VRF_MSB = 155;
localparam OM_KEY_VRF_LSB = 144;
localparam OM_KEY_FAMILY_BIT = 156;
localparam OM_KEY_URPF_BIT = 157;
localparam OM_KEY_ALLOW_DEFAULT_BIT = 158;
localparam OM_KEY_SOURCE_MSB = 287;
localparam OM_KEY_SOURCE_LSB = 160;
localparam OM_KEY_HASH_MSB = 303;
localparam OM_KEY_HASH_LSB = 288;
localparam OM_KEY_PROTO_MSB = 311;
localparam OM_KEY_PROTO_LSB = 304;
localparam OM_KEY_SPORT_MSB = 327;
localparam OM_KEY_SPORT_LSB = 312;
localparam OM_KEY_DPORT_MSB = 343;
localparam OM_KEY_DPORT_LSB = 328;
localparam OM_KEY_ACL_MSB = 349;
localparam OM_KEY_ACL_LSB = 344;
localparam OM_KEY_CLASSIFY_BIT = 350;

// result stream
localparam OM_RES_TDATA_BITS = 112;
localparam OM_RES_RESULT_MSB = 19;
localparam OM_RES_RESULT_LSB = 0;
localparam OM_RES_LEN_MSB = 27;
localparam OM_RES_LEN_LSB = 20;
localparam OM_RES_STATUS_MSB = 29;
localparam OM_RES_STATUS_LSB = 28;
localparam OM_RES_RESOLVED_BIT = 30;
localparam OM_RES_TAG_MSB = 47;
localparam OM_RES_TAG_LSB = 32;
localparam OM_RES_SRC_RESULT_MSB = 67;
localparam OM_RES_SRC_RESULT_LSB = 48;
localparam OM_RES_SRC_LEN_MSB = 75;
localparam OM_RES_SRC_LEN_LSB = 68;
localparam OM_RES_SRC_STATUS_MSB = 77;
localparam OM_RES_SRC_STATUS_LSB = 76;
localparam OM_RES_VERDICT_MSB = 79;
localparam OM_RES_VERDICT_LSB = 78;
localparam OM_RES_GROUP_MSB = 91;
localparam OM_RES_GROUP_LSB = 80;
localparam OM_RES_ACL_STATUS_MSB = 93;
localparam OM_RES_ACL_STATUS_LSB = 92;
localparam OM_RES_RULE_MSB = 111;
localparam OM_RES_RULE_LSB = 96;
localparam [1:0] OM_STATUS_MISS = 2'd0;
localparam [1:0] OM_STATUS_HIT = 2'd1;
localparam [1:0] OM_STATUS_POISON = 2'd2;
localparam [1:0] OM_STATUS_EMPTY = 2'd3;

// uRPF verdicts
localparam [1:0] OM_VERDICT_NONE = 2'd0;
localparam [1:0] OM_VERDICT_PASS = 2'd1;
localparam [1:0] OM_VERDICT_FAIL = 2'd2;
localparam [1:0] OM_VERDICT_UNKNOWN = 2'd3;

// weighted ECMP: flow hash, group entry and member word
localparam OM_FLOW_HASH_BITS = 16;
localparam OM_GROUP_NUM_BITS = 12;
localparam OM_WINDOW_BASE_BITS = 8;
localparam OM_SLOT_INDEX_BITS = 14;
localparam OM_MEMBER_WORD_INDEX_BITS = 13;
localparam OM_GROUP_SIZE_BITS = 11;
localparam OM_GROUP_SIZE_MAX = 1024;
localparam OM_GRP_BASE_MSB = 13;
localparam OM_GRP_BASE_LSB = 0;
localparam OM_GRP_SIZE_MSB = 26;
localparam OM_GRP_SIZE_LSB = 16;
localparam OM_MBR_SLOT0_MSB = 19;
localparam OM_MBR_SLOT0_LSB = 0;
localparam OM_MBR_SLOT1_MSB = 39;
localparam OM_MBR_SLOT1_LSB = 20;
localparam OM_ECMP_COMMIT_QUEUE = 4;

// flow hash mixing shifts, see the specification
localparam OM_MIX_S1 = 7;
localparam OM_MIX_S2 = 9;
localparam OM_MIX_S3 = 8;

// commit tokens in the lookup pipeline: one bit per RAM that the token's group commits to
localparam OM_TOK_MASK_BITS = 33;
localparam OM_TOK_NODE_LSB = 0;
localparam OM_TOK_MAP_LSB = 8;
localparam OM_TOK_RECORD_BIT = 16;
localparam OM_TOK_SPT_BIT = 17;
localparam OM_TOK_VDEF_BIT = 18;
localparam OM_TOK_FLIP_BIT = 19;
localparam OM_TOK_FENCE_BIT = 20;
localparam OM_TOK_GROUP_BIT = 21;
localparam OM_TOK_MEMBER_BIT = 22;
localparam OM_TOK_ACL_ROOT_BIT = 23;
localparam OM_TOK_ACL_LEVEL_LSB = 24;
localparam OM_TOK_ACL_RULE_BIT = 32;

// error event from a RAM to the error log
localparam OM_ERR_INFO_BITS = 34;
localparam OM_ERRI_ADDR_MSB = 19;
localparam OM_ERRI_ADDR_LSB = 0;
localparam OM_ERRI_SYND_MSB = 27;
localparam OM_ERRI_SYND_LSB = 20;
localparam OM_ERRI_CW_MSB = 30;
localparam OM_ERRI_CW_LSB = 28;
localparam OM_ERRI_SCRUB_BIT = 31;
localparam OM_ERRI_KIND_MSB = 33;
localparam OM_ERRI_KIND_LSB = 32;
