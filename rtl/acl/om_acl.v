module om_acl #(
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS  = 9
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          acl_classify_s1,
    input  wire          acl_family_s1,
    input  wire [   5:0] acl_number_s1,
    input  wire          acl_tok_root_s1,
    input  wire [   7:0] acl_tok_level_early,
    input  wire          acl_tok_rule_s46,
    input  wire [1023:0] acl_src_cut,
    input  wire [1023:0] acl_dst_cut,
    input  wire [ 127:0] acl_sport_cut,
    input  wire [ 127:0] acl_dport_cut,
    input  wire [  63:0] acl_proto_cut,
    input  wire [ 127:0] acl_src_s49,
    input  wire [ 127:0] acl_dst_s49,
    input  wire [  15:0] acl_sport_s49,
    input  wire [  15:0] acl_dport_s49,
    input  wire [   7:0] acl_proto_s49,
    output wire [   1:0] acl_status_s54,
    output wire [  15:0] acl_rule_s54,
    input  wire          acl_root_wr_valid,
    output wire          acl_root_wr_ready,
    input  wire [   6:0] acl_root_wr_index,
    input  wire [  63:0] acl_root_wr_data,
    input  wire          acl_word_wr_valid,
    output wire          acl_word_wr_ready,
    input  wire [   2:0] acl_word_wr_level,
    input  wire [   9:0] acl_word_wr_word,
    input  wire [ 255:0] acl_word_wr_data,
    input  wire          acl_word_wr_commit,
    input  wire          acl_rule_wr_valid,
    output wire          acl_rule_wr_ready,
    input  wire [  13:0] acl_rule_wr_addr,
    input  wire [ 383:0] acl_rule_wr_data,
    input  wire          acl_rule_wr_commit,
    output wire [   8:0] acl_posted_landed,
    input  wire [  15:0] acl_scrub_interval,
    output wire          acl_init_done,
    output wire          acl_write_waiting,
    output wire [   9:0] acl_scrub_pass,
    output wire [   9:0] acl_err_valid,
    output wire [ 339:0] acl_err_info
);

  `include "om_defs.vh"
  `include "om_regs.vh"
  `include "om_acl_defs.vh"

  localparam LEVELS = OM_ACL_LEVELS;
  localparam WIDEST = (ACL_WORD_BITS > ACL_ROW_BITS) ? ACL_WORD_BITS : ACL_ROW_BITS;
  localparam SWEEP_BITS = (WIDEST > OM_ACL_ROOT_INDEX_BITS) ? WIDEST : OM_ACL_ROOT_INDEX_BITS;
  localparam [OM_ACL_WORD_ADDR_BITS:0] WORD_LIMIT = 1 << ACL_WORD_BITS;
  localparam NUM_BITS = OM_ACL_RULE_NUM_BITS;
  localparam ERR_ADDR_BITS = OM_ERRI_ADDR_MSB - OM_ERRI_ADDR_LSB + 1;
  localparam SYND_BITS = OM_ERRI_SYND_MSB - OM_ERRI_SYND_LSB + 1;
  localparam CW_BITS = OM_ERRI_CW_MSB - OM_ERRI_CW_LSB + 1;
  localparam INFO_BITS = OM_ERR_INFO_BITS;
  localparam KEY_BITS = 2 + OM_ACL_NUM_BITS;
  localparam CUT_BITS = LEVELS * (2 * OM_KEY_BITS + 2 * OM_ACL_PORT_BITS + OM_ACL_PROTO_BITS);
  localparam COMPARE_BITS = 2 * OM_KEY_BITS + 2 * OM_ACL_PORT_BITS + OM_ACL_PROTO_BITS;
  localparam TOKEN_BITS = LEVELS + 2;
  localparam ROOT_WRITE_BITS = 1 + OM_ACL_ROOT_INDEX_BITS + OM_DATA64;
  localparam WORD_DATA_BITS = OM_WORD_CODEWORDS * OM_DATA64;
  localparam WORD_WRITE_BITS = LEVELS + 1 + ACL_WORD_BITS + WORD_DATA_BITS;
  localparam RULE_WRITE_BITS = 2 + ACL_ROW_BITS + OM_ACL_BANK_BITS + OM_RULE_DATA_BITS;

  // Every input but the reset is taken at the falling edge before it is used. The clock tree
  // reaches the registers hundreds of picoseconds after the port delays' own clock, so a port
  // loading registers directly misses hold by that much, and the write ports load some hundred of
  // them per bit. Behind these registers each input bit loads one register with half a cycle to
  // spare, and the logic still sees each input in the cycle it comes. The reset still goes
  // straight to the registers, and layout pads its tree for removal.
  wire                                     acl_in_classify_s1;
  wire                                     acl_in_family_s1;
  wire [              OM_ACL_NUM_BITS-1:0] acl_in_number_s1;
  wire [                     CUT_BITS-1:0] acl_in_cut;
  wire [                 COMPARE_BITS-1:0] acl_in_compare_s49;
  wire                                     acl_in_tok_root_s1;
  wire [                       LEVELS-1:0] acl_in_tok_level_early;
  wire                                     acl_in_tok_rule_s46;
  wire                                     acl_in_root_valid;
  wire [       OM_ACL_ROOT_INDEX_BITS-1:0] acl_in_root_index;
  wire [                    OM_DATA64-1:0] acl_in_root_data;
  wire [                       LEVELS-1:0] acl_in_word_valid;
  wire [                ACL_WORD_BITS-1:0] acl_in_word_word;
  wire [               WORD_DATA_BITS-1:0] acl_in_word_data;
  wire                                     acl_in_word_commit;
  wire                                     acl_in_rule_valid;
  wire [ACL_ROW_BITS+OM_ACL_BANK_BITS-1:0] acl_in_rule_addr;
  wire [            OM_RULE_DATA_BITS-1:0] acl_in_rule_data;
  wire                                     acl_in_rule_commit;
  wire [                             15:0] acl_in_scrub_interval;

  om_fall_reg #(
      .WIDTH(KEY_BITS)
  ) u_key_fall (
      .clk     (clk),
      .fall_in ({acl_classify_s1, acl_family_s1, acl_number_s1}),
      .fall_out({acl_in_classify_s1, acl_in_family_s1, acl_in_number_s1})
  );

  om_fall_reg #(
      .WIDTH(CUT_BITS)
  ) u_cut_fall (
      .clk     (clk),
      .fall_in ({acl_src_cut, acl_dst_cut, acl_sport_cut, acl_dport_cut, acl_proto_cut}),
      .fall_out(acl_in_cut)
  );

  om_fall_reg #(
      .WIDTH(COMPARE_BITS)
  ) u_compare_fall (
      .clk     (clk),
      .fall_in ({acl_src_s49, acl_dst_s49, acl_sport_s49, acl_dport_s49, acl_proto_s49}),
      .fall_out(acl_in_compare_s49)
  );

  om_fall_reg #(
      .WIDTH(TOKEN_BITS)
  ) u_token_fall (
      .clk     (clk),
      .fall_in ({acl_tok_root_s1, acl_tok_level_early, acl_tok_rule_s46}),
      .fall_out({acl_in_tok_root_s1, acl_in_tok_level_early, acl_in_tok_rule_s46})
  );

  // The token strobes come a stage early, one stage before each RAM's read stage, and are
  // registered into it, so that a strobe starts the write of a RAM at a flop. In half a cycle the
  // commit queue's pop and the write decision of 16 banks did not fit.
  reg              acl_tok_root_s2;
  reg [LEVELS-1:0] acl_tok_level;
  reg              acl_tok_rule_s47;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_tok_root_s2  <= 1'b0;
      acl_tok_level    <= {LEVELS{1'b0}};
      acl_tok_rule_s47 <= 1'b0;
    end else begin
      acl_tok_root_s2  <= acl_in_tok_root_s1;
      acl_tok_level    <= acl_in_tok_level_early;
      acl_tok_rule_s47 <= acl_in_tok_rule_s46;
    end
  end

  om_fall_reg #(
      .WIDTH(ROOT_WRITE_BITS)
  ) u_root_fall (
      .clk     (clk),
      .fall_in ({acl_root_wr_valid, acl_root_wr_index, acl_root_wr_data}),
      .fall_out({acl_in_root_valid, acl_in_root_index, acl_in_root_data})
  );

  // the word write's level is decoded ahead of the register, to keep the decode off the half cycle
  wire [LEVELS-1:0] acl_word_wr_valid_level;

  assign acl_word_wr_valid_level = acl_word_wr_valid ? {{(LEVELS - 1) {1'b0}}, 1'b1} << acl_word_wr_level :
                                                       {LEVELS{1'b0}};

  om_fall_reg #(
      .WIDTH(WORD_WRITE_BITS)
  ) u_word_fall (
      .clk(clk),
      .fall_in({
        acl_word_wr_valid_level,
        acl_word_wr_word[ACL_WORD_BITS-1:0],
        acl_word_wr_data,
        acl_word_wr_commit
      }),
      .fall_out({acl_in_word_valid, acl_in_word_word, acl_in_word_data, acl_in_word_commit})
  );

  om_fall_reg #(
      .WIDTH(RULE_WRITE_BITS)
  ) u_rule_fall (
      .clk(clk),
      .fall_in({
        acl_rule_wr_valid,
        acl_rule_wr_addr[ACL_ROW_BITS+OM_ACL_BANK_BITS-1:0],
        acl_rule_wr_data,
        acl_rule_wr_commit
      }),
      .fall_out({acl_in_rule_valid, acl_in_rule_addr, acl_in_rule_data, acl_in_rule_commit})
  );

  om_fall_reg #(
      .WIDTH(16)
  ) u_interval_fall (
      .clk     (clk),
      .fall_in (acl_scrub_interval),
      .fall_out(acl_in_scrub_interval)
  );

  // The interval is registered once more, because the write-waiting output depends on it and
  // half a cycle is too short for that output.
  reg [15:0] acl_scrub_interval_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acl_scrub_interval_q <= 16'd0;
    else acl_scrub_interval_q <= acl_in_scrub_interval;
  end

  // key fields of the cut and compare stages
  wire [LEVELS*OM_KEY_BITS-1:0] acl_in_src_cut;
  wire [LEVELS*OM_KEY_BITS-1:0] acl_in_dst_cut;
  wire [LEVELS*OM_ACL_PORT_BITS-1:0] acl_in_sport_cut;
  wire [LEVELS*OM_ACL_PORT_BITS-1:0] acl_in_dport_cut;
  wire [LEVELS*OM_ACL_PROTO_BITS-1:0] acl_in_proto_cut;
  wire [OM_KEY_BITS-1:0] acl_in_src_s50;
  wire [OM_KEY_BITS-1:0] acl_in_dst_s50;
  wire [OM_ACL_PORT_BITS-1:0] acl_in_sport_s50;
  wire [OM_ACL_PORT_BITS-1:0] acl_in_dport_s50;
  wire [OM_ACL_PROTO_BITS-1:0] acl_in_proto_s50;

  assign {acl_in_src_cut, acl_in_dst_cut, acl_in_sport_cut, acl_in_dport_cut, acl_in_proto_cut} =
      acl_in_cut;
  // The compare fields come a stage early and are registered again, so that the port range
  // compares of stage 50 keep a whole cycle. In half a cycle they had no room for the wires.
  reg [COMPARE_BITS-1:0] acl_compare_s50;

  always @(posedge clk) begin
    acl_compare_s50 <= acl_in_compare_s49;
  end

  assign {acl_in_src_s50, acl_in_dst_s50, acl_in_sport_s50, acl_in_dport_s50, acl_in_proto_s50} =
      acl_compare_s50;

  // clearing sweep of every ACL RAM, each for its own depth
  reg                  acl_sweep_active_q;
  reg [SWEEP_BITS-1:0] acl_sweep_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_sweep_active_q <= 1'b1;
      acl_sweep_addr_q   <= {SWEEP_BITS{1'b0}};
    end else if (acl_sweep_active_q) begin
      acl_sweep_addr_q <= acl_sweep_addr_q + 1'b1;
      if (&acl_sweep_addr_q) acl_sweep_active_q <= 1'b0;
    end
  end

  wire acl_sweep_root;
  wire acl_sweep_words;
  wire acl_sweep_rows;
  wire acl_scrub_on;

  assign acl_sweep_root = acl_sweep_active_q && ((acl_sweep_addr_q >> OM_ACL_ROOT_INDEX_BITS) == 0);
  assign acl_sweep_words = acl_sweep_active_q && ((acl_sweep_addr_q >> ACL_WORD_BITS) == 0);
  assign acl_sweep_rows = acl_sweep_active_q && ((acl_sweep_addr_q >> ACL_ROW_BITS) == 0);
  assign acl_init_done = !acl_sweep_active_q;
  assign acl_scrub_on = acl_init_done && (acl_scrub_interval_q != 16'd0);

  // stage 1: root request
  reg                              acl_valid_s2;
  reg                              acl_family_s2;
  reg [OM_ACL_ROOT_INDEX_BITS-1:0] acl_index_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acl_valid_s2 <= 1'b0;
    else acl_valid_s2 <= acl_in_classify_s1;
  end

  always @(posedge clk) begin
    acl_family_s2 <= acl_in_family_s1;
    acl_index_s2  <= {acl_in_family_s1, acl_in_number_s1};
  end

  // root table, read in stage 2 with the entry corrected in stage 4
  wire [             OM_DATA64-1:0] acl_entry_s4;
  wire                              acl_root_ue_s4;
  wire                              acl_root_mem_event_s4;
  wire                              acl_root_mem_ue_s4;
  wire [                       7:0] acl_root_mem_syndrome_s4;
  wire [                       2:0] acl_root_mem_codeword_s4;
  wire [OM_ACL_ROOT_INDEX_BITS-1:0] acl_root_mem_addr_s4;
  wire                              acl_root_scrub_event;
  wire                              acl_root_scrub_ue;
  wire [                       7:0] acl_root_scrub_syndrome;
  wire [                       2:0] acl_root_scrub_codeword;
  wire [OM_ACL_ROOT_INDEX_BITS-1:0] acl_root_scrub_addr;
  wire                              acl_root_event_s5;
  wire                              acl_root_landed;
  wire                              acl_root_ready;
  wire                              acl_root_commit_ready;
  wire                              acl_root_posted_ready;
  wire                              acl_root_waiting;

  om_acl_table #(
      .BANK_BITS        (0),
      .ROW_BITS         (OM_ACL_ROOT_INDEX_BITS),
      .CODEWORDS        (1),
      .POSTED           (0),
      .COMMIT_DEPTH_BITS($clog2(OM_ACL_COMMIT_QUEUE))
  ) u_root (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .table_sweep_en            (acl_sweep_root),
      .table_sweep_row           (acl_sweep_addr_q[OM_ACL_ROOT_INDEX_BITS-1:0]),
      .table_read                (acl_valid_s2),
      .table_read_row            (acl_index_s2),
      .table_tok                 (acl_tok_root_s2),
      .table_wr_valid            (acl_in_root_valid),
      .table_wr_ready            (acl_root_ready),
      .table_commit_ready        (acl_root_commit_ready),
      .table_posted_ready        (acl_root_posted_ready),
      .table_wr_commit           (1'b1),
      .table_wr_addr             (acl_in_root_index),
      .table_wr_data             (acl_in_root_data),
      .table_posted_landed       (acl_root_landed),
      .table_scrub_enable        (acl_scrub_on),
      .table_scrub_interval      (acl_scrub_interval_q),
      .table_rd_data             (acl_entry_s4),
      .table_rd_ue               (acl_root_ue_s4),
      .table_rd_event            (acl_root_mem_event_s4),
      .table_rd_event_ue         (acl_root_mem_ue_s4),
      .table_rd_event_syndrome   (acl_root_mem_syndrome_s4),
      .table_rd_event_codeword   (acl_root_mem_codeword_s4),
      .table_rd_event_addr       (acl_root_mem_addr_s4),
      .table_event_busy          (acl_root_event_s5),
      .table_scrub_event         (acl_root_scrub_event),
      .table_scrub_event_ue      (acl_root_scrub_ue),
      .table_scrub_event_syndrome(acl_root_scrub_syndrome),
      .table_scrub_event_codeword(acl_root_scrub_codeword),
      .table_scrub_event_addr    (acl_root_scrub_addr),
      .table_scrub_pass          (acl_scrub_pass[0]),
      .table_waiting             (acl_root_waiting)
  );

  // lookup context to stage 4
  wire acl_valid_s4;
  wire [OM_ACL_ROOT_INDEX_BITS:0] acl_data_s4;

  om_delay #(
      .WIDTH(1),
      .DEPTH(2),
      .RESET(1)
  ) u_ctrl (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in (acl_valid_s2),
      .delay_out(acl_valid_s4)
  );

  om_delay #(
      .WIDTH(OM_ACL_ROOT_INDEX_BITS + 1),
      .DEPTH(2),
      .RESET(0)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in ({acl_family_s2, acl_index_s2}),
      .delay_out(acl_data_s4)
  );

  // entry into stage 5
  reg                              acl_valid_s5;
  reg                              acl_ue_s5;
  reg                              acl_mem_event_s5;
  reg                              acl_mem_ue_s5;
  reg                              acl_family_s5;
  reg [OM_ACL_ROOT_INDEX_BITS-1:0] acl_index_s5;
  reg [      OM_ACLR_RSVD_LSB-1:0] acl_entry_s5;
  reg [             SYND_BITS-1:0] acl_mem_syndrome_s5;
  reg [               CW_BITS-1:0] acl_mem_codeword_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_valid_s5 <= 1'b0;
      acl_ue_s5 <= 1'b0;
      acl_mem_event_s5 <= 1'b0;
      acl_mem_ue_s5 <= 1'b0;
    end else begin
      acl_valid_s5 <= acl_valid_s4;
      acl_ue_s5 <= acl_root_ue_s4;
      acl_mem_event_s5 <= acl_root_mem_event_s4;
      acl_mem_ue_s5 <= acl_root_mem_ue_s4;
    end
  end

  always @(posedge clk) begin
    {acl_family_s5, acl_index_s5} <= acl_data_s4;
    acl_entry_s5 <= acl_entry_s4[OM_ACLR_RSVD_LSB-1:0];
    acl_mem_syndrome_s5 <= acl_root_mem_syndrome_s4;
    acl_mem_codeword_s5 <= acl_root_mem_codeword_s4;
  end

  // stage 5: root reference decode and checks
  wire [OM_ACL_REF_BITS-1:0] acl_ref_s5 = acl_entry_s5[OM_ACLR_REF_MSB:OM_ACLR_REF_LSB];
  wire [OM_ACL_LEVEL_BITS-1:0] acl_start_s5 = acl_entry_s5[OM_ACLR_LEVEL_MSB:OM_ACLR_LEVEL_LSB];
  wire acl_catch_s5 = acl_entry_s5[OM_ACLR_CATCH_VALID_BIT];
  wire [NUM_BITS-1:0] acl_catch_rule_s5 = acl_entry_s5[OM_ACLR_CATCH_RULE_MSB:OM_ACLR_CATCH_RULE_LSB];
  wire acl_ref_leaf_s5 = acl_ref_s5[OM_ACL_REF_LEAF_BIT];
  wire [2:0] acl_ref_kind_s5 = acl_ref_s5[OM_ACL_REF_KIND_MSB:OM_ACL_REF_KIND_LSB];
  wire acl_ref_empty_s5 = !acl_ref_leaf_s5 && (acl_ref_kind_s5 == OM_ACL_KIND_EMPTY);
  wire acl_ref_node_s5 = !acl_ref_leaf_s5 && (acl_ref_kind_s5 == OM_ACL_KIND_NODE);
  wire acl_ref_err_s5 = (!acl_ref_empty_s5 && !acl_ref_node_s5 && !acl_ref_leaf_s5) ||
      (!acl_ref_empty_s5 &&
       ({1'b0, acl_ref_s5[OM_ACL_REF_WORD_MSB:OM_ACL_REF_WORD_LSB]} >= WORD_LIMIT));
  wire acl_root_bad_s5 = acl_ue_s5 || acl_ref_err_s5;

  // walk state for level 0, one stage later
  reg acl_valid_s6;
  reg acl_poison_s6;
  reg acl_catch_s6;
  reg acl_pending_s6;
  reg acl_family_s6;
  reg [NUM_BITS-1:0] acl_catch_rule_s6;
  reg [OM_ACL_LEVEL_BITS-1:0] acl_start_s6;
  reg [OM_ACL_REF_BITS-1:0] acl_ref_s6;
  reg acl_valid_s7;
  reg acl_poison_s7;
  reg acl_catch_s7;
  reg acl_pending_s7;
  reg acl_family_s7;
  reg [NUM_BITS-1:0] acl_catch_rule_s7;
  reg [OM_ACL_LEVEL_BITS-1:0] acl_start_s7;
  reg [OM_ACL_REF_BITS-1:0] acl_ref_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_valid_s6   <= 1'b0;
      acl_poison_s6  <= 1'b0;
      acl_catch_s6   <= 1'b0;
      acl_pending_s6 <= 1'b0;
      acl_valid_s7   <= 1'b0;
      acl_poison_s7  <= 1'b0;
      acl_catch_s7   <= 1'b0;
      acl_pending_s7 <= 1'b0;
    end else begin
      acl_valid_s6   <= acl_valid_s5;
      acl_poison_s6  <= acl_valid_s5 && acl_root_bad_s5;
      acl_catch_s6   <= acl_valid_s5 && !acl_ue_s5 && acl_catch_s5;
      acl_pending_s6 <= acl_valid_s5 && !acl_root_bad_s5 && !acl_ref_empty_s5;
      acl_valid_s7   <= acl_valid_s6;
      acl_poison_s7  <= acl_poison_s6;
      acl_catch_s7   <= acl_catch_s6;
      acl_pending_s7 <= acl_pending_s6;
    end
  end

  always @(posedge clk) begin
    acl_family_s6     <= acl_family_s5;
    acl_catch_rule_s6 <= acl_catch_rule_s5;
    acl_start_s6      <= acl_start_s5;
    acl_ref_s6        <= acl_ref_s5;
    acl_family_s7     <= acl_family_s6;
    acl_catch_rule_s7 <= acl_catch_rule_s6;
    acl_start_s7      <= acl_start_s6;
    acl_ref_s7        <= acl_ref_s6;
  end

  // root event: the lookup's memory error, else its reference error, else the scrubber's
  wire [INFO_BITS-1:0] acl_root_lookup_info_s5;
  wire [INFO_BITS-1:0] acl_root_scrub_info;
  reg                  acl_root_err_q;
  reg  [INFO_BITS-1:0] acl_root_info_q;

  assign acl_root_event_s5 = acl_valid_s5 && (acl_mem_event_s5 || acl_ref_err_s5);
  assign acl_root_lookup_info_s5 = {
    acl_mem_event_s5 ? (acl_mem_ue_s5 ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED) : OM_ERRK_FORMAT,
    1'b0,
    acl_mem_event_s5 ? acl_mem_codeword_s5 : {CW_BITS{1'b0}},
    acl_mem_event_s5 ? acl_mem_syndrome_s5 : {SYND_BITS{1'b0}},
    {(ERR_ADDR_BITS - OM_ACL_ROOT_INDEX_BITS) {1'b0}},
    acl_index_s5
  };
  assign acl_root_scrub_info = {
    acl_root_scrub_ue ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED,
    1'b1,
    acl_root_scrub_codeword,
    acl_root_scrub_syndrome,
    {(ERR_ADDR_BITS - OM_ACL_ROOT_INDEX_BITS) {1'b0}},
    acl_root_scrub_addr
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_root_err_q  <= 1'b0;
      acl_root_info_q <= {INFO_BITS{1'b0}};
    end else begin
      acl_root_err_q <= acl_root_event_s5 || acl_root_scrub_event;
      acl_root_info_q <= acl_root_event_s5 ? acl_root_lookup_info_s5 :
                         acl_root_scrub_event ? acl_root_scrub_info : {INFO_BITS{1'b0}};
    end
  end

  // tree levels, each passing the walk state five stages on
  wire [LEVELS:0] walk_valid;
  wire [LEVELS:0] walk_family;
  wire [LEVELS:0] walk_poison;
  wire [LEVELS:0] walk_catch;
  wire [(LEVELS+1)*NUM_BITS-1:0] walk_catch_rule;
  wire [LEVELS:0] walk_pending;
  wire [(LEVELS+1)*OM_ACL_LEVEL_BITS-1:0] walk_level;
  wire [(LEVELS+1)*OM_ACL_REF_BITS-1:0] walk_ref;
  wire [LEVELS:0] walk_block;
  wire [(LEVELS+1)*OM_ACL_ROW_ADDR_BITS-1:0] walk_row;
  wire [(LEVELS+1)*OM_ACL_BANKS-1:0] walk_banks;
  wire [LEVELS-1:0] level_wr_ready;
  wire [LEVELS-1:0] level_commit_ready;
  wire [LEVELS-1:0] level_posted_ready;
  wire [LEVELS-1:0] level_waiting;
  wire [LEVELS-1:0] level_err_valid;
  wire [LEVELS*INFO_BITS-1:0] level_err_info;

  assign walk_valid[0] = acl_valid_s7;
  assign walk_family[0] = acl_family_s7;
  assign walk_poison[0] = acl_poison_s7;
  assign walk_catch[0] = acl_catch_s7;
  assign walk_catch_rule[NUM_BITS-1:0] = acl_catch_rule_s7;
  assign walk_pending[0] = acl_pending_s7;
  assign walk_level[OM_ACL_LEVEL_BITS-1:0] = acl_start_s7;
  assign walk_ref[OM_ACL_REF_BITS-1:0] = acl_ref_s7;
  assign walk_block[0] = 1'b0;
  assign walk_row[OM_ACL_ROW_ADDR_BITS-1:0] = {OM_ACL_ROW_ADDR_BITS{1'b0}};
  assign walk_banks[OM_ACL_BANKS-1:0] = {OM_ACL_BANKS{1'b0}};

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      om_acl_level #(
          .LEVEL    (level),
          .WORD_BITS(ACL_WORD_BITS),
          .ROW_BITS (ACL_ROW_BITS)
      ) u_level (
          .clk                 (clk),
          .rst_n               (rst_n),
          .level_sweep_en      (acl_sweep_words),
          .level_sweep_word    (acl_sweep_addr_q[ACL_WORD_BITS-1:0]),
          .level_tok           (acl_tok_level[level]),
          .level_wr_valid      (acl_in_word_valid[level]),
          .level_wr_ready      (level_wr_ready[level]),
          .level_commit_ready  (level_commit_ready[level]),
          .level_posted_ready  (level_posted_ready[level]),
          .level_wr_commit     (acl_in_word_commit),
          .level_wr_word       (acl_in_word_word),
          .level_wr_data       (acl_in_word_data),
          .level_posted_landed (acl_posted_landed[level]),
          .level_scrub_enable  (acl_scrub_on),
          .level_scrub_interval(acl_scrub_interval_q),
          .level_src_r3        (acl_in_src_cut[128*level+:128]),
          .level_dst_r3        (acl_in_dst_cut[128*level+:128]),
          .level_sport_r3      (acl_in_sport_cut[16*level+:16]),
          .level_dport_r3      (acl_in_dport_cut[16*level+:16]),
          .level_proto_r3      (acl_in_proto_cut[8*level+:8]),
          .level_valid_r0      (walk_valid[level]),
          .level_family_r0     (walk_family[level]),
          .level_poison_r0     (walk_poison[level]),
          .level_catch_r0      (walk_catch[level]),
          .level_catch_rule_r0 (walk_catch_rule[NUM_BITS*level+:NUM_BITS]),
          .level_pending_r0    (walk_pending[level]),
          .level_level_r0      (walk_level[OM_ACL_LEVEL_BITS*level+:OM_ACL_LEVEL_BITS]),
          .level_ref_r0        (walk_ref[OM_ACL_REF_BITS*level+:OM_ACL_REF_BITS]),
          .level_block_r0      (walk_block[level]),
          .level_row_r0        (walk_row[OM_ACL_ROW_ADDR_BITS*level+:OM_ACL_ROW_ADDR_BITS]),
          .level_banks_r0      (walk_banks[OM_ACL_BANKS*level+:OM_ACL_BANKS]),
          .level_valid_r5      (walk_valid[level+1]),
          .level_family_r5     (walk_family[level+1]),
          .level_poison_r5     (walk_poison[level+1]),
          .level_catch_r5      (walk_catch[level+1]),
          .level_catch_rule_r5 (walk_catch_rule[NUM_BITS*(level+1)+:NUM_BITS]),
          .level_pending_r5    (walk_pending[level+1]),
          .level_level_r5      (walk_level[OM_ACL_LEVEL_BITS*(level+1)+:OM_ACL_LEVEL_BITS]),
          .level_ref_r5        (walk_ref[OM_ACL_REF_BITS*(level+1)+:OM_ACL_REF_BITS]),
          .level_block_r5      (walk_block[level+1]),
          .level_row_r5        (walk_row[OM_ACL_ROW_ADDR_BITS*(level+1)+:OM_ACL_ROW_ADDR_BITS]),
          .level_banks_r5      (walk_banks[OM_ACL_BANKS*(level+1)+:OM_ACL_BANKS]),
          .level_err_valid     (level_err_valid[level]),
          .level_err_info      (level_err_info[INFO_BITS*level+:INFO_BITS]),
          .level_scrub_pass    (acl_scrub_pass[1+level]),
          .level_waiting       (level_waiting[level])
      );
    end
  endgenerate

  // rule banks, compare and select
  wire rules_wr_ready;
  wire rules_commit_ready;
  wire rules_posted_ready;
  wire rules_waiting;
  wire rules_err_valid;
  wire [INFO_BITS-1:0] rules_err_info;

  om_acl_rules #(
      .ROW_BITS(ACL_ROW_BITS)
  ) u_rules (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rules_sweep_en      (acl_sweep_rows),
      .rules_sweep_row     (acl_sweep_addr_q[ACL_ROW_BITS-1:0]),
      .rules_tok_s47       (acl_tok_rule_s47),
      .rules_wr_valid      (acl_in_rule_valid),
      .rules_wr_ready      (rules_wr_ready),
      .rules_commit_ready  (rules_commit_ready),
      .rules_posted_ready  (rules_posted_ready),
      .rules_wr_commit     (acl_in_rule_commit),
      .rules_wr_addr       (acl_in_rule_addr),
      .rules_wr_data       (acl_in_rule_data),
      .rules_posted_landed (acl_posted_landed[LEVELS]),
      .rules_scrub_enable  (acl_scrub_on),
      .rules_scrub_interval(acl_scrub_interval_q),
      .rules_valid_s47     (walk_valid[LEVELS]),
      .rules_family_s47    (walk_family[LEVELS]),
      .rules_poison_s47    (walk_poison[LEVELS]),
      .rules_catch_s47     (walk_catch[LEVELS]),
      .rules_catch_rule_s47(walk_catch_rule[NUM_BITS*LEVELS+:NUM_BITS]),
      .rules_block_s47     (walk_block[LEVELS]),
      .rules_row_s47       (walk_row[OM_ACL_ROW_ADDR_BITS*LEVELS+:OM_ACL_ROW_ADDR_BITS]),
      .rules_banks_s47     (walk_banks[OM_ACL_BANKS*LEVELS+:OM_ACL_BANKS]),
      .rules_key_src_s50   (acl_in_src_s50),
      .rules_key_dst_s50   (acl_in_dst_s50),
      .rules_key_sport_s50 (acl_in_sport_s50),
      .rules_key_dport_s50 (acl_in_dport_s50),
      .rules_key_proto_s50 (acl_in_proto_s50),
      .rules_status_s54    (acl_status_s54),
      .rules_rule_s54      (acl_rule_s54),
      .rules_err_valid     (rules_err_valid),
      .rules_err_info      (rules_err_info),
      .rules_scrub_pass    (acl_scrub_pass[1+LEVELS]),
      .rules_waiting       (rules_waiting)
  );

  // The port readies are decided from the ports' own fields, which come early in the cycle. The
  // units decide again from the retimed copies, with the same state, so both agree.
  assign acl_root_wr_ready = acl_root_commit_ready;
  assign acl_word_wr_ready = acl_word_wr_commit ? level_commit_ready[acl_word_wr_level] :
                                                  level_posted_ready[acl_word_wr_level];
  assign acl_rule_wr_ready = acl_rule_wr_commit ? rules_commit_ready : rules_posted_ready;

  // events and status, in RAM order: root table, levels, rule RAM
  assign acl_err_valid = {rules_err_valid, level_err_valid, acl_root_err_q};
  assign acl_err_info = {rules_err_info, level_err_info, acl_root_info_q};
  assign acl_write_waiting = acl_root_waiting || (|level_waiting) || rules_waiting;

  // word and row bits above the geometry, a walk that never leaves level 7 pending, the root
  // table's posted port, the memory address that repeats the root index and the units' readies
  // from the retimed fields, which only the checkers read
  wire acl_unused = &{
    1'b0,
    acl_word_wr_word,
    acl_rule_wr_addr,
    acl_entry_s4[OM_DATA64-1:OM_ACLR_RSVD_LSB],
    acl_root_landed,
    acl_root_ready,
    acl_root_posted_ready,
    level_wr_ready,
    rules_wr_ready,
    acl_root_mem_addr_s4,
    walk_pending[LEVELS],
    walk_level[OM_ACL_LEVEL_BITS*LEVELS+:OM_ACL_LEVEL_BITS],
    walk_ref[OM_ACL_REF_BITS*LEVELS+:OM_ACL_REF_BITS]
  };

endmodule
