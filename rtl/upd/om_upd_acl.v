module om_upd_acl (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [255:0] acl_header,
    input  wire         acl_root_load,
    input  wire         acl_start,
    input  wire         acl_run,
    input  wire         acl_beat_valid,
    input  wire [255:0] acl_beat_data,
    input  wire         acl_seq_room,
    output wire         acl_beat_pop,
    output wire         acl_last,
    output wire         acl_row_bad,
    output wire [  7:0] acl_row_code,
    output wire         acl_word_posted,
    output wire [  2:0] acl_word_posted_level,
    output wire         acl_rule_posted,
    output wire         acl_commit_fire,
    output wire         acl_commit_valid,
    output wire [  5:0] acl_commit_bit,
    output wire         acl_busy,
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
    output wire         acl_rule_wr_commit
);

  `include "om_defs.vh"
  `include "om_cmd.vh"
  `include "om_acl_defs.vh"

  localparam ROOT_DATA_BITS = OM_ROOTW_DATA_MSB - OM_ROOTW_DATA_LSB + 1;
  localparam ROW_BITS = OM_RULE_DATA_BITS;
  localparam HALF_BITS = OM_BEAT_BITS / 2;
  localparam ADDR_BITS = OM_ACL_RULE_ADDR_BITS;
  localparam WORD_ADDR_BITS = OM_ACL_WORD_ADDR_BITS;
  localparam [1:0] PHASE_FIRST = 2'd0;
  localparam [1:0] PHASE_SECOND = 2'd1;
  localparam [1:0] PHASE_THIRD = 2'd2;

  // header fields, held for the whole command
  wire rules_mode = acl_header[OM_OPCODE_MSB:OM_OPCODE_LSB] == OM_OP_RULES;
  wire                      header_commit = rules_mode ? acl_header[OM_RULEW_COMMIT_BIT] :
      acl_header[OM_ACLW_COMMIT_BIT];

  // payload position
  reg [OM_ACL_LEVEL_BITS-1:0] word_level_q;
  reg [WORD_ADDR_BITS-1:0] word_next_q;
  reg [WORD_ADDR_BITS-1:0] word_left_m1_q;
  reg [ADDR_BITS-1:0] rule_next_q;
  reg [ADDR_BITS-1:0] rule_left_m1_q;
  reg [1:0] phase_q;
  reg commit_q;
  reg [OM_BEAT_BITS-1:0] part_q;

  // channels to om_acl
  reg root_valid_q;
  reg [OM_ACL_ROOT_INDEX_BITS-1:0] root_index_q;
  reg [ROOT_DATA_BITS-1:0] root_data_q;
  reg word_valid_q;
  reg [OM_ACL_LEVEL_BITS-1:0] word_level_out_q;
  reg [WORD_ADDR_BITS-1:0] word_addr_q;
  reg [OM_BEAT_BITS-1:0] word_data_q;
  reg word_commit_q;
  reg rule_valid_q;
  reg [ADDR_BITS-1:0] rule_addr_q;
  reg [ROW_BITS-1:0] rule_data_q;
  reg rule_commit_q;

  wire root_fire = root_valid_q && acl_root_wr_ready;
  wire word_fire = word_valid_q && acl_word_wr_ready;
  wire rule_fire = rule_valid_q && acl_rule_wr_ready;
  wire word_free = !word_valid_q || acl_word_wr_ready;
  wire rule_free = !rule_valid_q || acl_rule_wr_ready;
  wire room = !commit_q || acl_seq_room;

  // A row takes one and a half beats: the first beat and the low half of the second, or the
  // high half of the second and the whole third.
  wire [ROW_BITS-1:0] row_data = phase_q == PHASE_SECOND ?
      {acl_beat_data[HALF_BITS-1:0], part_q} : {acl_beat_data, part_q[HALF_BITS-1:0]};
  wire row_beat = acl_run && rules_mode && acl_beat_valid;
  wire row_complete = row_beat && phase_q != PHASE_FIRST;

  // row checks
  wire [1:0] row_type = row_data[OM_RULE_TYPE_MSB:OM_RULE_TYPE_LSB];
  wire row_ipv6 = row_data[OM_RULE_FAMILY_BIT];
  wire [OM_LEN_BITS-1:0] row_src_len = row_data[OM_RULE_SLEN_MSB:OM_RULE_SLEN_LSB];
  wire [OM_LEN_BITS-1:0] row_dst_len = row_data[OM_RULE_DLEN_MSB:OM_RULE_DLEN_LSB];
  wire [OM_LEN_BITS-1:0] row_len_max = row_ipv6 ? OM_RULE_LEN_MAX_IPV6[OM_LEN_BITS-1:0] :
      OM_RULE_LEN_MAX_IPV4[OM_LEN_BITS-1:0];
  wire [OM_ACL_PORT_BITS-1:0] row_sport_low = row_data[OM_RULE_SPORT_LO_MSB:OM_RULE_SPORT_LO_LSB];
  wire [OM_ACL_PORT_BITS-1:0] row_sport_high = row_data[OM_RULE_SPORT_HI_MSB:OM_RULE_SPORT_HI_LSB];
  wire [OM_ACL_PORT_BITS-1:0] row_dport_low = row_data[OM_RULE_DPORT_LO_MSB:OM_RULE_DPORT_LO_LSB];
  wire [OM_ACL_PORT_BITS-1:0] row_dport_high = row_data[OM_RULE_DPORT_HI_MSB:OM_RULE_DPORT_HI_LSB];
  wire row_reserved = row_type[1] || row_data[OM_RULE_RSVD_MSB:OM_RULE_RSVD_LSB] != 0;
  wire row_rule_bad = row_type == OM_RULE_TYPE_RULE && (row_src_len > row_len_max ||
      row_dst_len > row_len_max || row_sport_low > row_sport_high || row_dport_low > row_dport_high);

  assign acl_row_bad  = row_complete && (row_reserved || row_rule_bad);
  assign acl_row_code = row_reserved ? OM_ERR_RESERVED : OM_ERR_RULE;

  // loads and pops
  wire word_load = acl_run && !rules_mode && acl_beat_valid && word_free && room;
  wire row_hold = row_beat && phase_q == PHASE_FIRST;
  wire row_load = row_complete && !acl_row_bad && rule_free && room;
  wire word_last = word_left_m1_q == {WORD_ADDR_BITS{1'b0}};
  wire rule_last = rule_left_m1_q == {ADDR_BITS{1'b0}};

  assign acl_beat_pop = word_load || row_hold || row_load;
  assign acl_last = (word_load && word_last) || (row_load && rule_last);
  assign acl_word_posted = word_load && !commit_q;
  assign acl_word_posted_level = word_level_q;
  assign acl_rule_posted = row_load && !commit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_level_q   <= {OM_ACL_LEVEL_BITS{1'b0}};
      word_next_q    <= {WORD_ADDR_BITS{1'b0}};
      word_left_m1_q <= {WORD_ADDR_BITS{1'b0}};
      rule_next_q    <= {ADDR_BITS{1'b0}};
      rule_left_m1_q <= {ADDR_BITS{1'b0}};
      phase_q        <= PHASE_FIRST;
      commit_q       <= 1'b0;
    end else if (acl_start) begin
      word_level_q <= acl_header[OM_ACLW_LEVEL_LSB+:OM_ACL_LEVEL_BITS];
      word_next_q <= acl_header[OM_ACLW_WORD_MSB:OM_ACLW_WORD_LSB];
      word_left_m1_q <= acl_header[OM_ACLW_CNTM1_MSB:OM_ACLW_CNTM1_LSB];
      rule_next_q <= {
        acl_header[OM_RULEW_ROW_MSB:OM_RULEW_ROW_LSB],
        acl_header[OM_RULEW_BANK_MSB:OM_RULEW_BANK_LSB]
      };
      rule_left_m1_q <= {1'b0, acl_header[OM_RULEW_CNTM1_MSB:OM_RULEW_CNTM1_LSB]};
      phase_q <= PHASE_FIRST;
      commit_q <= header_commit;
    end else begin
      if (word_load) begin
        word_next_q    <= word_next_q + 1'b1;
        word_left_m1_q <= word_left_m1_q - 1'b1;
      end
      if (row_hold) phase_q <= PHASE_SECOND;
      if (row_load) begin
        rule_next_q    <= rule_next_q + 1'b1;
        rule_left_m1_q <= rule_left_m1_q - 1'b1;
        phase_q        <= phase_q == PHASE_SECOND ? PHASE_THIRD : PHASE_FIRST;
      end
    end
  end

  always @(posedge clk) begin
    if (row_hold) part_q <= acl_beat_data;
    else if (row_load) part_q[HALF_BITS-1:0] <= acl_beat_data[OM_BEAT_BITS-1:HALF_BITS];
  end

  // channels, each holds its write until om_acl takes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_q     <= 1'b0;
      root_index_q     <= {OM_ACL_ROOT_INDEX_BITS{1'b0}};
      root_data_q      <= {ROOT_DATA_BITS{1'b0}};
      word_valid_q     <= 1'b0;
      word_level_out_q <= {OM_ACL_LEVEL_BITS{1'b0}};
      word_addr_q      <= {WORD_ADDR_BITS{1'b0}};
      word_data_q      <= {OM_BEAT_BITS{1'b0}};
      word_commit_q    <= 1'b0;
      rule_valid_q     <= 1'b0;
      rule_addr_q      <= {ADDR_BITS{1'b0}};
      rule_data_q      <= {ROW_BITS{1'b0}};
      rule_commit_q    <= 1'b0;
    end else begin
      if (acl_root_load) begin
        root_valid_q <= 1'b1;
        root_index_q <= {
          acl_header[OM_ROOTW_FAMILY_BIT], acl_header[OM_ROOTW_ACL_MSB:OM_ROOTW_ACL_LSB]
        };
        root_data_q <= acl_header[OM_ROOTW_DATA_MSB:OM_ROOTW_DATA_LSB];
      end else if (root_fire) begin
        root_valid_q <= 1'b0;
      end

      if (word_load) begin
        word_valid_q     <= 1'b1;
        word_level_out_q <= word_level_q;
        word_addr_q      <= word_next_q;
        word_data_q      <= acl_beat_data;
        word_commit_q    <= commit_q;
      end else if (acl_word_wr_ready) begin
        word_valid_q <= 1'b0;
      end

      if (row_load) begin
        rule_valid_q  <= 1'b1;
        rule_addr_q   <= rule_next_q;
        rule_data_q   <= row_data;
        rule_commit_q <= commit_q;
      end else if (acl_rule_wr_ready) begin
        rule_valid_q <= 1'b0;
      end
    end
  end

  // committed writes for the sequencer
  assign acl_commit_fire = root_fire || (word_fire && word_commit_q) || (rule_fire && rule_commit_q);
  assign acl_commit_valid = root_valid_q || (word_valid_q && word_commit_q) ||
      (rule_valid_q && rule_commit_q);
  assign acl_commit_bit = root_valid_q ? OM_TOK_ACL_ROOT_BIT[5:0] :
      (word_valid_q && word_commit_q) ? OM_TOK_ACL_LEVEL_LSB[5:0] + {3'd0, word_level_out_q} :
      OM_TOK_ACL_RULE_BIT[5:0];
  assign acl_busy = root_valid_q || word_valid_q || rule_valid_q;

  assign acl_root_wr_valid = root_valid_q;
  assign acl_root_wr_index = root_index_q;
  assign acl_root_wr_data = root_data_q;
  assign acl_word_wr_valid = word_valid_q;
  assign acl_word_wr_level = word_level_out_q;
  assign acl_word_wr_word = word_addr_q;
  assign acl_word_wr_data = word_data_q;
  assign acl_word_wr_commit = word_commit_q;
  assign acl_rule_wr_valid = rule_valid_q;
  assign acl_rule_wr_addr = rule_addr_q;
  assign acl_rule_wr_data = rule_data_q;
  assign acl_rule_wr_commit = rule_commit_q;

endmodule
