// fixed sizes
localparam OM_ACL_LEVELS = 8;
localparam OM_ACL_LEVEL_BITS = 3;
localparam OM_ACL_NUM_BITS = 6;
localparam OM_ACL_ROOT_ENTRIES = 128;
localparam OM_ACL_ROOT_INDEX_BITS = 7;
localparam OM_ACL_BANKS = 16;
localparam OM_ACL_BANK_BITS = 4;
localparam OM_ACL_WORD_ADDR_BITS = 10;
localparam OM_ACL_ROW_ADDR_BITS = 10;
localparam OM_ACL_RULE_ADDR_BITS = 14;
localparam OM_ACL_RULE_NUM_BITS = 16;
localparam OM_ACL_PROTO_BITS = 8;
localparam OM_ACL_PORT_BITS = 16;
localparam OM_ACL_COMMIT_QUEUE = 4;

// ACL status in the result
localparam [1:0] OM_ACL_NONE = 2'd0;
localparam [1:0] OM_ACL_MATCH = 2'd1;
localparam [1:0] OM_ACL_NO_MATCH = 2'd2;
localparam [1:0] OM_ACL_POISON = 2'd3;

// pipeline stages of classification, counted in clock edges after the key transfer
localparam OM_STAGE_ACL_ENABLE = 0;
localparam OM_STAGE_ACL_CONTEXT = 1;
localparam OM_STAGE_ACL_ROOT_READ = 2;
localparam OM_STAGE_ACL_LEVEL0 = 7;
localparam OM_ACL_LEVEL_CYCLES = 5;
localparam OM_STAGE_ACL_RULE_READ = 47;
localparam OM_STAGE_ACL_RULE_DATA = 48;
localparam OM_STAGE_ACL_RULE_CORRECTED = 49;
localparam OM_STAGE_ACL_COMPARE = 50;
localparam OM_STAGE_ACL_MATCH = 51;
localparam OM_STAGE_ACL_SELECT = 52;
localparam OM_STAGE_ACL_STATUS = 53;
localparam OM_STAGE_ACL_MERGE = 54;

// root entry, one codeword per {family, ACL number}
localparam OM_ACLR_REF_MSB = 13;
localparam OM_ACLR_REF_LSB = 0;
localparam OM_ACLR_LEVEL_MSB = 16;
localparam OM_ACLR_LEVEL_LSB = 14;
localparam OM_ACLR_CATCH_VALID_BIT = 17;
localparam OM_ACLR_CATCH_RULE_MSB = 33;
localparam OM_ACLR_CATCH_RULE_LSB = 18;
localparam OM_ACLR_RSVD_MSB = 63;
localparam OM_ACLR_RSVD_LSB = 34;

// reference: a leaf spends bits 12:10 on its slot, other kinds use them as the kind
localparam OM_ACL_REF_BITS = 14;
localparam OM_ACL_REF_LEAF_BIT = 13;
localparam OM_ACL_REF_KIND_MSB = 12;
localparam OM_ACL_REF_KIND_LSB = 10;
localparam OM_ACL_REF_SLOT_MSB = 12;
localparam OM_ACL_REF_SLOT_LSB = 10;
localparam OM_ACL_REF_WORD_MSB = 9;
localparam OM_ACL_REF_WORD_LSB = 0;
localparam [2:0] OM_ACL_KIND_EMPTY = 3'd0;
localparam [2:0] OM_ACL_KIND_NODE = 3'd1;

// ACL word types, shared with the memory words
localparam [1:0] OM_ACL_TYPE_INVALID = 2'b00;
localparam [1:0] OM_ACL_TYPE_NODE = 2'b01;
localparam [1:0] OM_ACL_TYPE_LEAF = 2'b10;
localparam [1:0] OM_ACL_TYPE_RSVD = 2'b11;

// node word
localparam OM_ACL_CHILDREN = 16;
localparam OM_ACL_CUT_MAX = 4;
localparam OM_ACL_FIELD_CODE_BITS = 3;
localparam OM_ACL_OFFSET_BITS = 7;
localparam OM_ACL_WIDTH_BITS = 3;
localparam OM_ACLN_TYPE_MSB = 255;
localparam OM_ACLN_TYPE_LSB = 254;
localparam OM_ACLN_FIELD_A_MSB = 253;
localparam OM_ACLN_FIELD_A_LSB = 251;
localparam OM_ACLN_OFFSET_A_MSB = 250;
localparam OM_ACLN_OFFSET_A_LSB = 244;
localparam OM_ACLN_WIDTH_A_MSB = 243;
localparam OM_ACLN_WIDTH_A_LSB = 241;
localparam OM_ACLN_FIELD_B_MSB = 240;
localparam OM_ACLN_FIELD_B_LSB = 238;
localparam OM_ACLN_OFFSET_B_MSB = 237;
localparam OM_ACLN_OFFSET_B_LSB = 231;
localparam OM_ACLN_WIDTH_B_MSB = 230;
localparam OM_ACLN_WIDTH_B_LSB = 228;
localparam OM_ACLN_HDR_BITS = 28;
localparam OM_ACLN_REF0_MSB = 223;

// cut fields and their widths
localparam [2:0] OM_ACL_FIELD_SRC = 3'd0;
localparam [2:0] OM_ACL_FIELD_DST = 3'd1;
localparam [2:0] OM_ACL_FIELD_SPORT = 3'd2;
localparam [2:0] OM_ACL_FIELD_DPORT = 3'd3;
localparam [2:0] OM_ACL_FIELD_PROTO = 3'd4;
localparam OM_ACL_FIELD_CODES = 5;

// leaf word and its descriptors
localparam OM_ACL_DESC_MAX = 8;
localparam OM_ACL_DESC_SLOT_BITS = 3;
localparam OM_ACL_DESC_BITS = 19;
localparam OM_ACLL_TYPE_MSB = 255;
localparam OM_ACLL_TYPE_LSB = 254;
localparam OM_ACLL_COUNT_MSB = 253;
localparam OM_ACLL_COUNT_LSB = 250;
localparam OM_ACLL_DESC0_MSB = 249;
localparam OM_ACLD_ROW_MSB = 18;
localparam OM_ACLD_ROW_LSB = 9;
localparam OM_ACLD_BANK_MSB = 8;
localparam OM_ACLD_BANK_LSB = 5;
localparam OM_ACLD_COUNT_MSB = 4;
localparam OM_ACLD_COUNT_LSB = 0;
localparam OM_ACL_BLOCK_MAX = 16;

// rule row, 384 data bits in six codewords
localparam OM_RULE_DATA_BITS = 384;
localparam OM_RULE_CODEWORDS = 6;
localparam OM_RULE_STORED_BITS = 432;
localparam OM_RULE_TYPE_MSB = 383;
localparam OM_RULE_TYPE_LSB = 382;
localparam OM_RULE_FAMILY_BIT = 381;
localparam OM_RULE_SLEN_MSB = 380;
localparam OM_RULE_SLEN_LSB = 373;
localparam OM_RULE_DLEN_MSB = 372;
localparam OM_RULE_DLEN_LSB = 365;
localparam OM_RULE_ANY_PROTO_BIT = 364;
localparam OM_RULE_PROTO_MSB = 363;
localparam OM_RULE_PROTO_LSB = 356;
localparam OM_RULE_NUMBER_MSB = 355;
localparam OM_RULE_NUMBER_LSB = 340;
localparam OM_RULE_SPORT_LO_MSB = 339;
localparam OM_RULE_SPORT_LO_LSB = 324;
localparam OM_RULE_SPORT_HI_MSB = 323;
localparam OM_RULE_SPORT_HI_LSB = 308;
localparam OM_RULE_DPORT_LO_MSB = 307;
localparam OM_RULE_DPORT_LO_LSB = 292;
localparam OM_RULE_DPORT_HI_MSB = 291;
localparam OM_RULE_DPORT_HI_LSB = 276;
localparam OM_RULE_RSVD_MSB = 275;
localparam OM_RULE_RSVD_LSB = 256;
localparam OM_RULE_SPFX_MSB = 255;
localparam OM_RULE_SPFX_LSB = 128;
localparam OM_RULE_DPFX_MSB = 127;
localparam OM_RULE_DPFX_LSB = 0;
localparam [1:0] OM_RULE_TYPE_INVALID = 2'd0;
localparam [1:0] OM_RULE_TYPE_RULE = 2'd1;
localparam OM_RULE_LEN_MAX_IPV4 = 32;
localparam OM_RULE_LEN_MAX_IPV6 = 128;

// field budgets
localparam OM_ACL_NODE_USED_BITS = OM_ACLN_HDR_BITS + OM_ACL_CHILDREN * OM_ACL_REF_BITS;
localparam OM_ACL_NODE_FITS = (OM_ACL_NODE_USED_BITS <= OM_ACLN_TYPE_MSB + 1) &&
    (OM_ACLN_REF0_MSB + 1 == OM_ACL_CHILDREN * OM_ACL_REF_BITS) &&
    (OM_ACLN_WIDTH_B_LSB > OM_ACLN_REF0_MSB);
localparam OM_ACL_LEAF_USED_BITS = 6 + OM_ACL_DESC_MAX * OM_ACL_DESC_BITS;
localparam OM_ACL_LEAF_FITS = (OM_ACL_LEAF_USED_BITS <= OM_ACLL_TYPE_MSB + 1) &&
    (OM_ACLL_DESC0_MSB + 1 - OM_ACL_DESC_MAX * OM_ACL_DESC_BITS >= 0);
localparam OM_RULE_FITS = (OM_RULE_TYPE_MSB + 1 == OM_RULE_DATA_BITS) &&
    (OM_RULE_CODEWORDS * 64 == OM_RULE_DATA_BITS) && (OM_RULE_RSVD_LSB == OM_RULE_SPFX_MSB + 1);

// A layout that overflows its word instantiates a module that does not exist, so lint, elaboration and synthesis
// of every module that includes this file stop on its name. Verilog-2005 has no elaboration error of its own.
generate
  if (!OM_ACL_NODE_FITS) begin : g_acl_node_fits
    om_acl_node_fields_overflow_word u_refuse ();
  end
  if (!OM_ACL_LEAF_FITS) begin : g_acl_leaf_fits
    om_acl_leaf_fields_overflow_word u_refuse ();
  end
  if (!OM_RULE_FITS) begin : g_acl_rule_fits
    om_acl_rule_fields_overflow_row u_refuse ();
  end
endgenerate
