module om_acl_level #(
    parameter LEVEL     = 0,
    parameter WORD_BITS = 10,
    parameter ROW_BITS  = 9
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 level_sweep_en,
    input  wire [WORD_BITS-1:0] level_sweep_word,
    input  wire                 level_tok,
    input  wire                 level_wr_valid,
    output wire                 level_wr_ready,
    output wire                 level_commit_ready,
    output wire                 level_posted_ready,
    input  wire                 level_wr_commit,
    input  wire [WORD_BITS-1:0] level_wr_word,
    input  wire [        255:0] level_wr_data,
    output wire                 level_posted_landed,
    input  wire                 level_scrub_enable,
    input  wire [         15:0] level_scrub_interval,
    input  wire [        127:0] level_src_r3,
    input  wire [        127:0] level_dst_r3,
    input  wire [         15:0] level_sport_r3,
    input  wire [         15:0] level_dport_r3,
    input  wire [          7:0] level_proto_r3,
    input  wire                 level_valid_r0,
    input  wire                 level_family_r0,
    input  wire                 level_poison_r0,
    input  wire                 level_catch_r0,
    input  wire [         15:0] level_catch_rule_r0,
    input  wire                 level_pending_r0,
    input  wire [          2:0] level_level_r0,
    input  wire [         13:0] level_ref_r0,
    input  wire                 level_block_r0,
    input  wire [          9:0] level_row_r0,
    input  wire [         15:0] level_banks_r0,
    output reg                  level_valid_r5,
    output reg                  level_family_r5,
    output reg                  level_poison_r5,
    output reg                  level_catch_r5,
    output reg  [         15:0] level_catch_rule_r5,
    output reg                  level_pending_r5,
    output reg  [          2:0] level_level_r5,
    output reg  [         13:0] level_ref_r5,
    output reg                  level_block_r5,
    output reg  [          9:0] level_row_r5,
    output reg  [         15:0] level_banks_r5,
    output reg                  level_err_valid,
    output reg  [         33:0] level_err_info,
    output wire                 level_scrub_pass,
    output wire                 level_waiting
);

  `include "om_defs.vh"
  `include "om_regs.vh"
  `include "om_acl_defs.vh"

  localparam CTRL_BITS = 6;
  localparam DATA_BITS = 1 + OM_ACL_RULE_NUM_BITS + OM_ACL_LEVEL_BITS + OM_ACL_REF_BITS +
      OM_ACL_ROW_ADDR_BITS + OM_ACL_BANKS;
  localparam [OM_ACL_LEVEL_BITS-1:0] THIS_LEVEL = LEVEL;
  localparam [OM_ACL_LEVEL_BITS-1:0] NEXT_LEVEL = (LEVEL == OM_ACL_LEVELS - 1) ? 0 : LEVEL + 1;
  localparam [OM_ACL_WORD_ADDR_BITS:0] WORD_LIMIT = 1 << WORD_BITS;
  localparam [OM_ACL_ROW_ADDR_BITS:0] ROW_LIMIT = 1 << ROW_BITS;
  localparam ERR_ADDR_BITS = OM_ERRI_ADDR_MSB - OM_ERRI_ADDR_LSB + 1;
  localparam SYND_BITS = OM_ERRI_SYND_MSB - OM_ERRI_SYND_LSB + 1;
  localparam CW_BITS = OM_ERRI_CW_MSB - OM_ERRI_CW_LSB + 1;

  // stage r0: the read, only for a walk whose next word sits at this level
  wire level_read_r0;

  assign level_read_r0 = level_valid_r0 && !level_poison_r0 && level_pending_r0 &&
                         (level_level_r0 == THIS_LEVEL);

  // walk state to the decode stage
  wire [CTRL_BITS-1:0] level_ctrl_r3;
  wire [DATA_BITS-1:0] level_data_r3;

  om_delay #(
      .WIDTH(CTRL_BITS),
      .DEPTH(3),
      .RESET(1)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in({
        level_valid_r0,
        level_poison_r0,
        level_catch_r0,
        level_pending_r0,
        level_block_r0,
        level_read_r0
      }),
      .delay_out(level_ctrl_r3)
  );

  om_delay #(
      .WIDTH(DATA_BITS),
      .DEPTH(3),
      .RESET(0)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .delay_in({
        level_family_r0,
        level_catch_rule_r0,
        level_level_r0,
        level_ref_r0,
        level_row_r0,
        level_banks_r0
      }),
      .delay_out(level_data_r3)
  );

  // level RAM
  wire [        255:0] level_word_r2;
  wire                 level_ue_r2;
  wire                 level_mem_event_r2;
  wire                 level_mem_ue_r2;
  wire [          7:0] level_mem_syndrome_r2;
  wire [          2:0] level_mem_codeword_r2;
  wire [WORD_BITS-1:0] level_mem_addr_r2;
  wire                 level_scrub_event;
  wire                 level_scrub_ue;
  wire [          7:0] level_scrub_syndrome;
  wire [          2:0] level_scrub_codeword;
  wire [WORD_BITS-1:0] level_scrub_addr;
  wire                 level_lookup_event_r4;

  om_acl_table #(
      .BANK_BITS        (0),
      .ROW_BITS         (WORD_BITS),
      .CODEWORDS        (OM_WORD_CODEWORDS),
      .POSTED           (1),
      .COMMIT_DEPTH_BITS($clog2(OM_ACL_COMMIT_QUEUE))
  ) u_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .table_sweep_en            (level_sweep_en),
      .table_sweep_row           (level_sweep_word),
      .table_read                (level_read_r0),
      .table_read_row            (level_ref_r0[WORD_BITS-1:0]),
      .table_tok                 (level_tok),
      .table_wr_valid            (level_wr_valid),
      .table_wr_ready            (level_wr_ready),
      .table_commit_ready        (level_commit_ready),
      .table_posted_ready        (level_posted_ready),
      .table_wr_commit           (level_wr_commit),
      .table_wr_addr             (level_wr_word),
      .table_wr_data             (level_wr_data),
      .table_posted_landed       (level_posted_landed),
      .table_scrub_enable        (level_scrub_enable),
      .table_scrub_interval      (level_scrub_interval),
      .table_rd_data             (level_word_r2),
      .table_rd_ue               (level_ue_r2),
      .table_rd_event            (level_mem_event_r2),
      .table_rd_event_ue         (level_mem_ue_r2),
      .table_rd_event_syndrome   (level_mem_syndrome_r2),
      .table_rd_event_codeword   (level_mem_codeword_r2),
      .table_rd_event_addr       (level_mem_addr_r2),
      .table_event_busy          (level_lookup_event_r4),
      .table_scrub_event         (level_scrub_event),
      .table_scrub_event_ue      (level_scrub_ue),
      .table_scrub_event_syndrome(level_scrub_syndrome),
      .table_scrub_event_codeword(level_scrub_codeword),
      .table_scrub_event_addr    (level_scrub_addr),
      .table_scrub_pass          (level_scrub_pass),
      .table_waiting             (level_waiting)
  );

  // corrected word and memory error, registered into the decode stage
  reg [        255:0] level_word_r3;
  reg                 level_ue_r3;
  reg                 level_mem_event_r3;
  reg                 level_mem_ue_r3;
  reg [SYND_BITS-1:0] level_mem_syndrome_r3;
  reg [  CW_BITS-1:0] level_mem_codeword_r3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_ue_r3 <= 1'b0;
      level_mem_event_r3 <= 1'b0;
      level_mem_ue_r3 <= 1'b0;
    end else begin
      level_ue_r3 <= level_ue_r2;
      level_mem_event_r3 <= level_mem_event_r2;
      level_mem_ue_r3 <= level_mem_ue_r2;
    end
  end

  always @(posedge clk) begin
    level_word_r3 <= level_word_r2;
    level_mem_syndrome_r3 <= level_mem_syndrome_r2;
    level_mem_codeword_r3 <= level_mem_codeword_r2;
  end

  // stage r3: word type, cut slices and child index, or the descriptor at the leaf slot
  wire level_valid_r3 = level_ctrl_r3[5];
  wire level_poison_r3 = level_ctrl_r3[4];
  wire level_catch_r3 = level_ctrl_r3[3];
  wire level_pending_r3 = level_ctrl_r3[2];
  wire level_block_r3 = level_ctrl_r3[1];
  wire level_read_r3 = level_ctrl_r3[0];
  wire level_family_r3 = level_data_r3[DATA_BITS-1];
  wire [ OM_ACL_RULE_NUM_BITS-1:0] level_catch_rule_r3 = level_data_r3[DATA_BITS-2-:OM_ACL_RULE_NUM_BITS];
  wire [OM_ACL_LEVEL_BITS-1:0] level_level_r3;
  wire [OM_ACL_REF_BITS-1:0] level_ref_r3;
  wire [OM_ACL_ROW_ADDR_BITS-1:0] level_row_r3;
  wire [OM_ACL_BANKS-1:0] level_banks_r3;

  assign {level_level_r3, level_ref_r3, level_row_r3, level_banks_r3} =
      level_data_r3[OM_ACL_LEVEL_BITS+OM_ACL_REF_BITS+OM_ACL_ROW_ADDR_BITS+OM_ACL_BANKS-1:0];

  wire [1:0] level_type_r3 = level_word_r3[OM_ACLN_TYPE_MSB:OM_ACLN_TYPE_LSB];
  wire level_leaf_ref_r3 = level_ref_r3[OM_ACL_REF_LEAF_BIT];
  wire level_type_err_r3 = level_leaf_ref_r3 ? (level_type_r3 != OM_ACL_TYPE_LEAF) :
                                               (level_type_r3 != OM_ACL_TYPE_NODE);

  // Cut fields, each left-aligned in 128 bits so that position p is bit 127 - p. The fields are
  // arguments, because a continuous assignment re-evaluates only when its arguments change.
  function [131:0] field_bits;
    input [2:0] code;
    input [127:0] src;
    input [127:0] dst;
    input [15:0] sport;
    input [15:0] dport;
    input [7:0] proto;
    begin
      case (code)
        OM_ACL_FIELD_SRC:   field_bits = {src, 4'd0};
        OM_ACL_FIELD_DST:   field_bits = {dst, 4'd0};
        OM_ACL_FIELD_SPORT: field_bits = {sport, 116'd0};
        OM_ACL_FIELD_DPORT: field_bits = {dport, 116'd0};
        default:            field_bits = {proto, 124'd0};
      endcase
    end
  endfunction

  function [7:0] field_width;
    input [2:0] code;
    begin
      case (code)
        OM_ACL_FIELD_SRC, OM_ACL_FIELD_DST:     field_width = 8'd128;
        OM_ACL_FIELD_SPORT, OM_ACL_FIELD_DPORT: field_width = 8'd16;
        default:                                field_width = 8'd8;
      endcase
    end
  endfunction

  wire [OM_ACL_FIELD_CODE_BITS-1:0] level_field_a_r3 = level_word_r3[OM_ACLN_FIELD_A_MSB:OM_ACLN_FIELD_A_LSB];
  wire [OM_ACL_OFFSET_BITS-1:0] level_offset_a_r3 = level_word_r3[OM_ACLN_OFFSET_A_MSB:OM_ACLN_OFFSET_A_LSB];
  wire [OM_ACL_WIDTH_BITS-1:0] level_width_a_r3 = level_word_r3[OM_ACLN_WIDTH_A_MSB:OM_ACLN_WIDTH_A_LSB];
  wire [OM_ACL_FIELD_CODE_BITS-1:0] level_field_b_r3 = level_word_r3[OM_ACLN_FIELD_B_MSB:OM_ACLN_FIELD_B_LSB];
  wire [OM_ACL_OFFSET_BITS-1:0] level_offset_b_r3 = level_word_r3[OM_ACLN_OFFSET_B_MSB:OM_ACLN_OFFSET_B_LSB];
  wire [OM_ACL_WIDTH_BITS-1:0] level_width_b_r3 = level_word_r3[OM_ACLN_WIDTH_B_MSB:OM_ACLN_WIDTH_B_LSB];

  // four bits from the offset on, then the top width bits of them
  wire [131:0] level_bits_a_r3 = field_bits(
      level_field_a_r3, level_src_r3, level_dst_r3, level_sport_r3, level_dport_r3, level_proto_r3
  );
  wire [131:0] level_bits_b_r3 = field_bits(
      level_field_b_r3, level_src_r3, level_dst_r3, level_sport_r3, level_dport_r3, level_proto_r3
  );
  wire [3:0] level_window_a_r3 = level_bits_a_r3[131-level_offset_a_r3-:4];
  wire [3:0] level_window_b_r3 = level_bits_b_r3[131-level_offset_b_r3-:4];
  wire [3:0] level_slice_a_r3 = level_window_a_r3 >> (3'd4 - level_width_a_r3);
  wire [3:0] level_slice_b_r3 = level_window_b_r3 >> (3'd4 - level_width_b_r3);
  wire [3:0] level_child_r3 = (level_slice_a_r3 << level_width_b_r3) | level_slice_b_r3;

  wire [8:0] level_end_a_r3 = {2'd0, level_offset_a_r3} + {6'd0, level_width_a_r3};
  wire [8:0] level_end_b_r3 = {2'd0, level_offset_b_r3} + {6'd0, level_width_b_r3};
  wire [3:0] level_widths_r3 = {1'b0, level_width_a_r3} + {1'b0, level_width_b_r3};
  wire level_cut_err_r3 =
      (level_field_a_r3 >= OM_ACL_FIELD_CODES) || (level_width_a_r3 == 3'd0) ||
      (level_widths_r3 > OM_ACL_CUT_MAX) ||
      (level_end_a_r3 > {1'b0, field_width(
      level_field_a_r3
  )}) || ((level_width_b_r3 != 3'd0) &&
          ((level_field_b_r3 >= OM_ACL_FIELD_CODES) || (level_end_b_r3 > {1'b0, field_width(
      level_field_b_r3
  )})));

  // leaf word: count and the descriptor of the reference's slot
  wire [3:0] level_count_r3 = level_word_r3[OM_ACLL_COUNT_MSB:OM_ACLL_COUNT_LSB];
  wire [OM_ACL_DESC_SLOT_BITS-1:0] level_slot_r3 =
      level_ref_r3[OM_ACL_REF_SLOT_MSB:OM_ACL_REF_SLOT_LSB];
  wire [OM_ACL_DESC_BITS-1:0] level_desc_r3 =
      level_word_r3[OM_ACLL_DESC0_MSB-OM_ACL_DESC_BITS*level_slot_r3-:OM_ACL_DESC_BITS];
  wire level_count_err_r3 = (level_count_r3 == 4'd0) || (level_count_r3 > OM_ACL_DESC_MAX) ||
                            ({1'b0, level_slot_r3} >= level_count_r3);

  wire level_node_err_r3 = level_cut_err_r3 || (LEVEL == OM_ACL_LEVELS - 1);
  wire level_word_err_r3 = level_type_err_r3 ||
                           (level_leaf_ref_r3 ? level_count_err_r3 : level_node_err_r3);

  // decode results into the select stage
  reg level_valid_r4;
  reg level_poison_r4;
  reg level_catch_r4;
  reg level_pending_r4;
  reg level_block_r4;
  reg level_read_r4;
  reg level_leaf_r4;
  reg level_ue_r4;
  reg level_word_err_r4;
  reg level_mem_event_r4;
  reg level_mem_ue_r4;
  reg level_family_r4;
  reg [OM_ACL_RULE_NUM_BITS-1:0] level_catch_rule_r4;
  reg [OM_ACL_LEVEL_BITS-1:0] level_level_r4;
  reg [OM_ACL_REF_BITS-1:0] level_ref_r4;
  reg [OM_ACL_ROW_ADDR_BITS-1:0] level_row_r4;
  reg [OM_ACL_BANKS-1:0] level_banks_r4;
  reg [3:0] level_child_r4;
  reg [OM_ACL_CHILDREN*OM_ACL_REF_BITS-1:0] level_refs_r4;
  reg [OM_ACL_DESC_BITS-1:0] level_desc_r4;
  reg [SYND_BITS-1:0] level_mem_syndrome_r4;
  reg [CW_BITS-1:0] level_mem_codeword_r4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid_r4 <= 1'b0;
      level_poison_r4 <= 1'b0;
      level_catch_r4 <= 1'b0;
      level_pending_r4 <= 1'b0;
      level_block_r4 <= 1'b0;
      level_read_r4 <= 1'b0;
      level_leaf_r4 <= 1'b0;
      level_ue_r4 <= 1'b0;
      level_word_err_r4 <= 1'b0;
      level_mem_event_r4 <= 1'b0;
      level_mem_ue_r4 <= 1'b0;
    end else begin
      level_valid_r4 <= level_valid_r3;
      level_poison_r4 <= level_poison_r3;
      level_catch_r4 <= level_catch_r3;
      level_pending_r4 <= level_pending_r3;
      level_block_r4 <= level_block_r3;
      level_read_r4 <= level_read_r3;
      level_leaf_r4 <= level_leaf_ref_r3;
      level_ue_r4 <= level_read_r3 && level_ue_r3;
      level_word_err_r4 <= level_read_r3 && level_word_err_r3;
      level_mem_event_r4 <= level_read_r3 && level_mem_event_r3;
      level_mem_ue_r4 <= level_mem_ue_r3;
    end
  end

  always @(posedge clk) begin
    level_family_r4 <= level_family_r3;
    level_catch_rule_r4 <= level_catch_rule_r3;
    level_level_r4 <= level_level_r3;
    level_ref_r4 <= level_ref_r3;
    level_row_r4 <= level_row_r3;
    level_banks_r4 <= level_banks_r3;
    level_child_r4 <= level_child_r3;
    level_refs_r4 <= level_word_r3[OM_ACLN_REF0_MSB:0];
    level_desc_r4 <= level_desc_r3;
    level_mem_syndrome_r4 <= level_mem_syndrome_r3;
    level_mem_codeword_r4 <= level_mem_codeword_r3;
  end

  // stage r4: the selected child and its checks, or the block of the descriptor and its checks
  wire [OM_ACL_REF_BITS-1:0] level_child_ref_r4 =
      level_refs_r4[OM_ACLN_REF0_MSB-OM_ACL_REF_BITS*level_child_r4-:OM_ACL_REF_BITS];
  wire [2:0] level_child_kind_r4 = level_child_ref_r4[OM_ACL_REF_KIND_MSB:OM_ACL_REF_KIND_LSB];
  wire level_child_leaf_r4 = level_child_ref_r4[OM_ACL_REF_LEAF_BIT];
  wire level_child_empty_r4 = !level_child_leaf_r4 && (level_child_kind_r4 == OM_ACL_KIND_EMPTY);
  wire level_child_node_r4 = !level_child_leaf_r4 && (level_child_kind_r4 == OM_ACL_KIND_NODE);
  wire level_child_err_r4 =
      (!level_child_empty_r4 && !level_child_node_r4 && !level_child_leaf_r4) ||
      (!level_child_empty_r4 &&
       ({1'b0, level_child_ref_r4[OM_ACL_REF_WORD_MSB:OM_ACL_REF_WORD_LSB]} >= WORD_LIMIT));

  wire [OM_ACL_ROW_ADDR_BITS-1:0] level_desc_row_r4 = level_desc_r4[OM_ACLD_ROW_MSB:OM_ACLD_ROW_LSB];
  wire [OM_ACL_BANK_BITS-1:0] level_desc_bank_r4 = level_desc_r4[OM_ACLD_BANK_MSB:OM_ACLD_BANK_LSB];
  wire [4:0] level_desc_count_r4 = level_desc_r4[OM_ACLD_COUNT_MSB:OM_ACLD_COUNT_LSB];
  wire [5:0] level_desc_end_r4 = {2'd0, level_desc_bank_r4} + {1'b0, level_desc_count_r4};
  wire level_desc_err_r4 = (level_desc_count_r4 == 5'd0) || (level_desc_end_r4 > OM_ACL_BLOCK_MAX) ||
                           ({1'b0, level_desc_row_r4} >= ROW_LIMIT);
  wire [31:0] level_run_r4 = (32'd1 << level_desc_count_r4) - 32'd1;
  wire [31:0] level_desc_banks_r4 = level_run_r4 << level_desc_bank_r4;

  wire level_format_r4 = level_word_err_r4 ||
                         (level_leaf_r4 ? level_desc_err_r4 : level_child_err_r4);
  wire level_walk_err_r4 = level_read_r4 && (level_ue_r4 || level_format_r4);
  wire level_walk_ok_r4 = level_read_r4 && !level_ue_r4 && !level_format_r4;

  // walk state for the next level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid_r5   <= 1'b0;
      level_poison_r5  <= 1'b0;
      level_catch_r5   <= 1'b0;
      level_pending_r5 <= 1'b0;
      level_block_r5   <= 1'b0;
    end else begin
      level_valid_r5 <= level_valid_r4;
      level_poison_r5 <= level_poison_r4 || level_walk_err_r4;
      level_catch_r5 <= level_catch_r4;
      level_pending_r5 <= level_read_r4 ? level_walk_ok_r4 && !level_leaf_r4 && !level_child_empty_r4 :
                                          level_pending_r4;
      level_block_r5 <= level_read_r4 ? level_walk_ok_r4 && level_leaf_r4 : level_block_r4;
    end
  end

  always @(posedge clk) begin
    level_family_r5     <= level_family_r4;
    level_catch_rule_r5 <= level_catch_rule_r4;
    level_level_r5      <= level_read_r4 ? NEXT_LEVEL : level_level_r4;
    level_ref_r5        <= level_read_r4 ? level_child_ref_r4 : level_ref_r4;
    level_row_r5        <= level_read_r4 ? level_desc_row_r4 : level_row_r4;
    level_banks_r5      <= level_read_r4 ? level_desc_banks_r4[OM_ACL_BANKS-1:0] : level_banks_r4;
  end

  // One event per cycle: the lookup's memory error, else its format error, else the scrubber's.
  wire [OM_ERR_INFO_BITS-1:0] level_lookup_info_r4;
  wire [OM_ERR_INFO_BITS-1:0] level_scrub_info;

  assign level_lookup_event_r4 = level_read_r4 && (level_mem_event_r4 || level_format_r4);
  assign level_lookup_info_r4 = {
    level_mem_event_r4 ? (level_mem_ue_r4 ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED) :
                         OM_ERRK_FORMAT,
    1'b0,
    level_mem_event_r4 ? level_mem_codeword_r4 : {CW_BITS{1'b0}},
    level_mem_event_r4 ? level_mem_syndrome_r4 : {SYND_BITS{1'b0}},
    {(ERR_ADDR_BITS - WORD_BITS) {1'b0}},
    level_ref_r4[WORD_BITS-1:0]
  };
  assign level_scrub_info = {
    level_scrub_ue ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED,
    1'b1,
    level_scrub_codeword,
    level_scrub_syndrome,
    {(ERR_ADDR_BITS - WORD_BITS) {1'b0}},
    level_scrub_addr
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_err_valid <= 1'b0;
      level_err_info  <= {OM_ERR_INFO_BITS{1'b0}};
    end else begin
      level_err_valid <= level_lookup_event_r4 || level_scrub_event;
      level_err_info  <= level_lookup_event_r4 ? level_lookup_info_r4 :
                         level_scrub_event ? level_scrub_info : {OM_ERR_INFO_BITS{1'b0}};
    end
  end

  // the memory address repeats the word that the walk carries, and the upper run bits are spare
  wire level_unused = &{
    1'b0,
    level_mem_addr_r2,
    level_pending_r3,
    level_ref_r0[OM_ACL_REF_BITS-1:WORD_BITS],
    level_word_r3[OM_ACLN_REF0_MSB+4:OM_ACLN_REF0_MSB+1],
    level_word_r3[OM_ACLL_DESC0_MSB-OM_ACL_DESC_MAX*OM_ACL_DESC_BITS:0],
    level_run_r4,
    level_desc_banks_r4[31:OM_ACL_BANKS]
  };

endmodule
