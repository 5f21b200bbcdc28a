module om_upd_acl (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [255:0] acl_data,
    input  wire         acl_root_load,
    input  wire         acl_word_load,
    input  wire [  2:0] acl_word_level,
    input  wire [  9:0] acl_word_addr,
    input  wire         acl_commit,
    input  wire [  1:0] acl_phase,
    input  wire [ 13:0] acl_rule_addr,
    input  wire         acl_row_hold,
    input  wire         acl_row_load,
    output wire         acl_row_bad,
    output wire [  7:0] acl_row_code,
    output wire         acl_root_free,
    output wire         acl_word_free,
    output wire         acl_rule_free,
    output wire         acl_word_posted,
    output wire [  2:0] acl_word_posted_level,
    output wire         acl_rule_posted,
    output wire         acl_root_fire,
    output wire         acl_word_commit_fire,
    output wire         acl_rule_commit_fire,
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

  // A row takes one and a half beats: the first beat and the low half of the second, or the
  // high half of the second and the whole third.
  wire [ROW_BITS-1:0] row_data = acl_phase == PHASE_SECOND ?
      {acl_data[HALF_BITS-1:0], part_q} : {acl_data, part_q[HALF_BITS-1:0]};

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

  assign acl_row_bad  = acl_phase != PHASE_FIRST && (row_reserved || row_rule_bad);
  assign acl_row_code = row_reserved ? OM_ERR_RESERVED : OM_ERR_RULE;

  wire root_fire = root_valid_q && acl_root_wr_ready;
  wire word_fire = word_valid_q && acl_word_wr_ready;
  wire rule_fire = rule_valid_q && acl_rule_wr_ready;

  assign acl_word_posted = acl_word_load && !acl_commit;
  assign acl_word_posted_level = acl_word_level;
  assign acl_rule_posted = acl_row_load && !acl_commit;

  always @(posedge clk) begin
    if (acl_row_hold) part_q <= acl_data;
    else if (acl_row_load) part_q[HALF_BITS-1:0] <= acl_data[OM_BEAT_BITS-1:HALF_BITS];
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
          acl_data[OM_ROOTW_FAMILY_BIT], acl_data[OM_ROOTW_ACL_MSB:OM_ROOTW_ACL_LSB]
        };
        root_data_q <= acl_data[OM_ROOTW_DATA_MSB:OM_ROOTW_DATA_LSB];
      end else if (root_fire) begin
        root_valid_q <= 1'b0;
      end

      if (acl_word_load) begin
        word_valid_q     <= 1'b1;
        word_level_out_q <= acl_word_level;
        word_addr_q      <= acl_word_addr[WORD_ADDR_BITS-1:0];
        word_data_q      <= acl_data;
        word_commit_q    <= acl_commit;
      end else if (acl_word_wr_ready) begin
        word_valid_q <= 1'b0;
      end

      if (acl_row_load) begin
        rule_valid_q  <= 1'b1;
        rule_addr_q   <= acl_rule_addr[ADDR_BITS-1:0];
        rule_data_q   <= row_data;
        rule_commit_q <= acl_commit;
      end else if (acl_rule_wr_ready) begin
        rule_valid_q <= 1'b0;
      end
    end
  end

  assign acl_root_free = !root_valid_q || acl_root_wr_ready;
  assign acl_word_free = !word_valid_q || acl_word_wr_ready;
  assign acl_rule_free = !rule_valid_q || acl_rule_wr_ready;
  assign acl_root_fire = root_fire;
  assign acl_word_commit_fire = word_fire && word_commit_q;
  assign acl_rule_commit_fire = rule_fire && rule_commit_q;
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
