module om_ecmp #(
    parameter GROUP_BITS = 12,
    parameter SLOT_BITS  = 14
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ecmp_lookup_s49,
    input  wire [11:0] ecmp_group_s49,
    input  wire [15:0] ecmp_hash_s51,
    input  wire        ecmp_tok_group_s49,
    input  wire        ecmp_tok_member_s52,
    output wire        ecmp_valid_s54,
    output wire        ecmp_poison_s54,
    output wire        ecmp_empty_s54,
    output wire [19:0] ecmp_member_s54,
    input  wire        ecmp_grp_wr_valid,
    output wire        ecmp_grp_wr_ready,
    input  wire [11:0] ecmp_grp_wr_group,
    input  wire [63:0] ecmp_grp_wr_data,
    input  wire        ecmp_mbr_wr_valid,
    output wire        ecmp_mbr_wr_ready,
    input  wire [12:0] ecmp_mbr_wr_word,
    input  wire [63:0] ecmp_mbr_wr_data,
    input  wire        ecmp_mbr_wr_commit,
    output wire        ecmp_posted_landed,
    input  wire [15:0] ecmp_scrub_interval,
    output wire        ecmp_init_done,
    output wire        ecmp_write_waiting,
    output wire [ 1:0] ecmp_scrub_pass,
    output wire [ 1:0] ecmp_err_valid,
    output wire [67:0] ecmp_err_info
);

  `include "om_defs.vh"
  `include "om_regs.vh"

  localparam WORD_BITS = SLOT_BITS - 1;
  localparam SWEEP_BITS = (GROUP_BITS > WORD_BITS) ? GROUP_BITS : WORD_BITS;
  localparam SIZE_BITS = OM_GRP_SIZE_MSB - OM_GRP_SIZE_LSB + 1;
  localparam BASE_BITS = OM_GRP_BASE_MSB - OM_GRP_BASE_LSB + 1;
  localparam SUM_BITS = BASE_BITS + OM_FLOW_HASH_BITS;
  localparam ERR_ADDR_BITS = OM_ERRI_ADDR_MSB - OM_ERRI_ADDR_LSB + 1;
  localparam SYND_BITS = OM_ERRI_SYND_MSB - OM_ERRI_SYND_LSB + 1;
  localparam CW_BITS = OM_ERRI_CW_MSB - OM_ERRI_CW_LSB + 1;
  localparam SCRUB_BITS = 16;

  // clearing sweep of both tables
  reg                  ecmp_sweep_active_q;
  reg [SWEEP_BITS-1:0] ecmp_sweep_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecmp_sweep_active_q <= 1'b1;
      ecmp_sweep_addr_q   <= {SWEEP_BITS{1'b0}};
    end else if (ecmp_sweep_active_q) begin
      ecmp_sweep_addr_q <= ecmp_sweep_addr_q + 1'b1;
      if (&ecmp_sweep_addr_q) ecmp_sweep_active_q <= 1'b0;
    end
  end

  wire ecmp_sweep_group;
  wire ecmp_sweep_member;
  wire ecmp_scrub_on;

  assign ecmp_sweep_group = ecmp_sweep_active_q && ((ecmp_sweep_addr_q >> GROUP_BITS) == 0);
  assign ecmp_sweep_member = ecmp_sweep_active_q && ((ecmp_sweep_addr_q >> WORD_BITS) == 0);
  assign ecmp_init_done = !ecmp_sweep_active_q;
  assign ecmp_scrub_on = ecmp_init_done && (ecmp_scrub_interval != {SCRUB_BITS{1'b0}});

  // stage 49: group range check and group read
  wire ecmp_in_range_s49;
  wire ecmp_group_read_s49;

  generate
    if (GROUP_BITS < OM_GROUP_NUM_BITS) begin : g_group_check
      assign ecmp_in_range_s49 = ~|ecmp_group_s49[OM_GROUP_NUM_BITS-1:GROUP_BITS];
    end else begin : g_group_full
      assign ecmp_in_range_s49 = 1'b1;
    end
  endgenerate

  assign ecmp_group_read_s49 = ecmp_lookup_s49 && ecmp_in_range_s49;

  // group table
  wire [ OM_DATA64-1:0] ecmp_grp_data_s51;
  wire                  ecmp_grp_single_s51;
  wire                  ecmp_grp_double_s51;
  wire [ SYND_BITS-1:0] ecmp_grp_synd_s51;
  wire                  ecmp_gscrub_s51;
  wire [GROUP_BITS-1:0] ecmp_gscrub_addr;
  wire                  ecmp_grp_waiting;
  wire                  ecmp_grp_landed;
  reg                   ecmp_gscrub_held_q;

  om_ecmp_table #(
      .ADDR_BITS(GROUP_BITS),
      .POSTED   (0)
  ) u_group (
      .clk                 (clk),
      .rst_n               (rst_n),
      .table_sweep_en      (ecmp_sweep_group),
      .table_sweep_addr    (ecmp_sweep_addr_q[GROUP_BITS-1:0]),
      .table_read          (ecmp_group_read_s49),
      .table_read_addr     (ecmp_group_s49[GROUP_BITS-1:0]),
      .table_tok           (ecmp_tok_group_s49),
      .table_wr_valid      (ecmp_grp_wr_valid),
      .table_wr_ready      (ecmp_grp_wr_ready),
      .table_wr_commit     (1'b1),
      .table_wr_addr       (ecmp_grp_wr_group[GROUP_BITS-1:0]),
      .table_wr_data       (ecmp_grp_wr_data),
      .table_posted_landed (ecmp_grp_landed),
      .table_scrub_enable  (ecmp_scrub_on),
      .table_scrub_interval(ecmp_scrub_interval),
      .table_scrub_hold    (ecmp_gscrub_held_q),
      .table_rd_data       (ecmp_grp_data_s51),
      .table_rd_single     (ecmp_grp_single_s51),
      .table_rd_double     (ecmp_grp_double_s51),
      .table_rd_syndrome   (ecmp_grp_synd_s51),
      .table_scrub_result  (ecmp_gscrub_s51),
      .table_scrub_addr    (ecmp_gscrub_addr),
      .table_scrub_pass    (ecmp_scrub_pass[0]),
      .table_waiting       (ecmp_grp_waiting)
  );

  // lookup context to stage 51
  reg                         ecmp_valid_s50;
  reg                         ecmp_valid_s51;
  reg                         ecmp_in_range_s50;
  reg                         ecmp_in_range_s51;
  reg [OM_GROUP_NUM_BITS-1:0] ecmp_group_s50;
  reg [OM_GROUP_NUM_BITS-1:0] ecmp_group_s51;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecmp_valid_s50 <= 1'b0;
      ecmp_valid_s51 <= 1'b0;
    end else begin
      ecmp_valid_s50 <= ecmp_lookup_s49;
      ecmp_valid_s51 <= ecmp_valid_s50;
    end
  end

  always @(posedge clk) begin
    ecmp_in_range_s50 <= ecmp_in_range_s49;
    ecmp_in_range_s51 <= ecmp_in_range_s50;
    ecmp_group_s50 <= ecmp_group_s49;
    ecmp_group_s51 <= ecmp_group_s50;
  end

  // stage 51: group entry decisions and member slot
  wire                 ecmp_grp_read_s51;
  wire                 ecmp_grp_ue_s51;
  wire [SIZE_BITS-1:0] ecmp_size_s51;
  wire [BASE_BITS-1:0] ecmp_base_s51;
  wire                 ecmp_size_zero_s51;
  wire [ SUM_BITS-1:0] ecmp_slot_sum_s51;
  wire [BASE_BITS-1:0] ecmp_slot_s51;
  wire                 ecmp_member_read_s51;

  assign ecmp_grp_read_s51 = ecmp_valid_s51 && ecmp_in_range_s51;
  assign ecmp_grp_ue_s51 = ecmp_grp_read_s51 && ecmp_grp_double_s51;
  assign ecmp_size_s51 = ecmp_grp_data_s51[OM_GRP_SIZE_MSB:OM_GRP_SIZE_LSB];
  assign ecmp_base_s51 = ecmp_grp_data_s51[OM_GRP_BASE_MSB:OM_GRP_BASE_LSB];
  assign ecmp_size_zero_s51 = ecmp_size_s51 == {SIZE_BITS{1'b0}};
  assign ecmp_member_read_s51 = ecmp_grp_read_s51 && !ecmp_grp_double_s51 && !ecmp_size_zero_s51;

  // The base enters as one more row of the multiply, so the slot is a single carry-save sum and
  // one carry-propagate add, with the top bits taken as the slot.
  assign ecmp_slot_sum_s51 = {ecmp_base_s51, {OM_FLOW_HASH_BITS{1'b0}}} +
                             ecmp_hash_s51 * ecmp_size_s51;
  assign ecmp_slot_s51 = ecmp_slot_sum_s51[SUM_BITS-1:OM_FLOW_HASH_BITS];

  // Group table event. A scrub read can share its cycle with a lookup whose group number is past
  // the table, so the lookup's format event goes first and the scrubber's waits in a register,
  // holding back the next scrub read until it has gone out.
  wire                        ecmp_grp_lookup_err_s51;
  wire                        ecmp_gscrub_err_s51;
  wire [OM_ERR_INFO_BITS-1:0] ecmp_grp_lookup_info_s51;
  wire [OM_ERR_INFO_BITS-1:0] ecmp_gscrub_info_s51;
  reg  [OM_ERR_INFO_BITS-1:0] ecmp_gscrub_held_info_q;
  reg                         ecmp_grp_err_q;
  reg  [OM_ERR_INFO_BITS-1:0] ecmp_grp_info_q;

  assign ecmp_grp_lookup_err_s51 = ecmp_valid_s51 &&
      (!ecmp_in_range_s51 || ecmp_grp_single_s51 || ecmp_grp_double_s51);
  assign ecmp_gscrub_err_s51 = ecmp_gscrub_s51 && (ecmp_grp_single_s51 || ecmp_grp_double_s51);
  assign ecmp_grp_lookup_info_s51 = {
    ecmp_in_range_s51 ?
        (ecmp_grp_double_s51 ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED) : OM_ERRK_FORMAT,
    1'b0,
    {CW_BITS{1'b0}},
    ecmp_in_range_s51 ? ecmp_grp_synd_s51 : {SYND_BITS{1'b0}},
    {(ERR_ADDR_BITS - OM_GROUP_NUM_BITS) {1'b0}},
    ecmp_group_s51
  };
  assign ecmp_gscrub_info_s51 = {
    ecmp_grp_double_s51 ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED,
    1'b1,
    {CW_BITS{1'b0}},
    ecmp_grp_synd_s51,
    {(ERR_ADDR_BITS - GROUP_BITS) {1'b0}},
    ecmp_gscrub_addr
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecmp_grp_err_q <= 1'b0;
      ecmp_grp_info_q <= {OM_ERR_INFO_BITS{1'b0}};
      ecmp_gscrub_held_q <= 1'b0;
    end else begin
      ecmp_grp_err_q <= ecmp_grp_lookup_err_s51 || ecmp_gscrub_err_s51 || ecmp_gscrub_held_q;
      ecmp_grp_info_q <= ecmp_grp_lookup_err_s51 ? ecmp_grp_lookup_info_s51 :
                         ecmp_gscrub_held_q ? ecmp_gscrub_held_info_q :
                         ecmp_gscrub_err_s51 ? ecmp_gscrub_info_s51 : {OM_ERR_INFO_BITS{1'b0}};
      if (ecmp_grp_lookup_err_s51 && ecmp_gscrub_err_s51) ecmp_gscrub_held_q <= 1'b1;
      else if (!ecmp_grp_lookup_err_s51) ecmp_gscrub_held_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ecmp_gscrub_err_s51) ecmp_gscrub_held_info_q <= ecmp_gscrub_info_s51;
  end

  // member request, registered at the end of stage 51
  reg                 ecmp_valid_s52;
  reg                 ecmp_poison_s52;
  reg                 ecmp_empty_s52;
  reg                 ecmp_member_read_s52;
  reg [WORD_BITS-1:0] ecmp_word_s52;
  reg                 ecmp_odd_s52;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecmp_valid_s52 <= 1'b0;
      ecmp_poison_s52 <= 1'b0;
      ecmp_empty_s52 <= 1'b0;
      ecmp_member_read_s52 <= 1'b0;
    end else begin
      ecmp_valid_s52 <= ecmp_valid_s51;
      ecmp_poison_s52 <= ecmp_valid_s51 && (!ecmp_in_range_s51 || ecmp_grp_ue_s51);
      ecmp_empty_s52 <= ecmp_grp_read_s51 && !ecmp_grp_double_s51 && ecmp_size_zero_s51;
      ecmp_member_read_s52 <= ecmp_member_read_s51;
    end
  end

  always @(posedge clk) begin
    ecmp_word_s52 <= ecmp_slot_s51[SLOT_BITS-1:1];
    ecmp_odd_s52  <= ecmp_slot_s51[0];
  end

  // member table
  wire [OM_DATA64-1:0] ecmp_mbr_data_s54;
  wire                 ecmp_mbr_single_s54;
  wire                 ecmp_mbr_double_s54;
  wire [SYND_BITS-1:0] ecmp_mbr_synd_s54;
  wire                 ecmp_mscrub_s54;
  wire [WORD_BITS-1:0] ecmp_mscrub_addr;
  wire                 ecmp_mbr_waiting;

  om_ecmp_table #(
      .ADDR_BITS(WORD_BITS),
      .POSTED   (1)
  ) u_member (
      .clk                 (clk),
      .rst_n               (rst_n),
      .table_sweep_en      (ecmp_sweep_member),
      .table_sweep_addr    (ecmp_sweep_addr_q[WORD_BITS-1:0]),
      .table_read          (ecmp_member_read_s52),
      .table_read_addr     (ecmp_word_s52),
      .table_tok           (ecmp_tok_member_s52),
      .table_wr_valid      (ecmp_mbr_wr_valid),
      .table_wr_ready      (ecmp_mbr_wr_ready),
      .table_wr_commit     (ecmp_mbr_wr_commit),
      .table_wr_addr       (ecmp_mbr_wr_word[WORD_BITS-1:0]),
      .table_wr_data       (ecmp_mbr_wr_data),
      .table_posted_landed (ecmp_posted_landed),
      .table_scrub_enable  (ecmp_scrub_on),
      .table_scrub_interval(ecmp_scrub_interval),
      .table_scrub_hold    (1'b0),
      .table_rd_data       (ecmp_mbr_data_s54),
      .table_rd_single     (ecmp_mbr_single_s54),
      .table_rd_double     (ecmp_mbr_double_s54),
      .table_rd_syndrome   (ecmp_mbr_synd_s54),
      .table_scrub_result  (ecmp_mscrub_s54),
      .table_scrub_addr    (ecmp_mscrub_addr),
      .table_scrub_pass    (ecmp_scrub_pass[1]),
      .table_waiting       (ecmp_mbr_waiting)
  );

  // lookup context to stage 54
  reg                 ecmp_valid_s53;
  reg                 ecmp_valid_s54_q;
  reg                 ecmp_poison_s53;
  reg                 ecmp_poison_s54_q;
  reg                 ecmp_empty_s53;
  reg                 ecmp_empty_s54_q;
  reg                 ecmp_member_read_s53;
  reg                 ecmp_member_read_s54;
  reg [WORD_BITS-1:0] ecmp_word_s53;
  reg [WORD_BITS-1:0] ecmp_word_s54;
  reg                 ecmp_odd_s53;
  reg                 ecmp_odd_s54;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecmp_valid_s53 <= 1'b0;
      ecmp_valid_s54_q <= 1'b0;
      ecmp_poison_s53 <= 1'b0;
      ecmp_poison_s54_q <= 1'b0;
      ecmp_empty_s53 <= 1'b0;
      ecmp_empty_s54_q <= 1'b0;
      ecmp_member_read_s53 <= 1'b0;
      ecmp_member_read_s54 <= 1'b0;
    end else begin
      ecmp_valid_s53 <= ecmp_valid_s52;
      ecmp_valid_s54_q <= ecmp_valid_s53;
      ecmp_poison_s53 <= ecmp_poison_s52;
      ecmp_poison_s54_q <= ecmp_poison_s53;
      ecmp_empty_s53 <= ecmp_empty_s52;
      ecmp_empty_s54_q <= ecmp_empty_s53;
      ecmp_member_read_s53 <= ecmp_member_read_s52;
      ecmp_member_read_s54 <= ecmp_member_read_s53;
    end
  end

  always @(posedge clk) begin
    ecmp_word_s53 <= ecmp_word_s52;
    ecmp_word_s54 <= ecmp_word_s53;
    ecmp_odd_s53  <= ecmp_odd_s52;
    ecmp_odd_s54  <= ecmp_odd_s53;
  end

  // stage 54: member select
  wire ecmp_member_ue_s54;
  wire ecmp_member_hit_s54;

  assign ecmp_member_ue_s54 = ecmp_member_read_s54 && ecmp_mbr_double_s54;
  assign ecmp_member_hit_s54 = ecmp_member_read_s54 && !ecmp_mbr_double_s54;

  assign ecmp_valid_s54 = ecmp_valid_s54_q;
  assign ecmp_poison_s54 = ecmp_poison_s54_q || ecmp_member_ue_s54;
  assign ecmp_empty_s54 = ecmp_empty_s54_q;
  assign ecmp_member_s54 = !ecmp_member_hit_s54 ? {OM_RESULT_BITS{1'b0}} :
                           ecmp_odd_s54 ? ecmp_mbr_data_s54[OM_MBR_SLOT1_MSB:OM_MBR_SLOT1_LSB] :
                                          ecmp_mbr_data_s54[OM_MBR_SLOT0_MSB:OM_MBR_SLOT0_LSB];

  // member table event: lookup ecc error, else the scrubber's
  wire                        ecmp_mbr_err_s54;
  wire [OM_ERR_INFO_BITS-1:0] ecmp_mbr_info_s54;
  reg                         ecmp_mbr_err_q;
  reg  [OM_ERR_INFO_BITS-1:0] ecmp_mbr_info_q;

  assign ecmp_mbr_err_s54 = (ecmp_member_read_s54 || ecmp_mscrub_s54) &&
                            (ecmp_mbr_single_s54 || ecmp_mbr_double_s54);
  assign ecmp_mbr_info_s54 = {
    ecmp_mbr_double_s54 ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED,
    !ecmp_member_read_s54,
    {CW_BITS{1'b0}},
    ecmp_mbr_synd_s54,
    {(ERR_ADDR_BITS - WORD_BITS) {1'b0}},
    ecmp_member_read_s54 ? ecmp_word_s54 : ecmp_mscrub_addr
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecmp_mbr_err_q  <= 1'b0;
      ecmp_mbr_info_q <= {OM_ERR_INFO_BITS{1'b0}};
    end else begin
      ecmp_mbr_err_q  <= ecmp_mbr_err_s54;
      ecmp_mbr_info_q <= ecmp_mbr_err_s54 ? ecmp_mbr_info_s54 : {OM_ERR_INFO_BITS{1'b0}};
    end
  end

  assign ecmp_err_valid = {ecmp_mbr_err_q, ecmp_grp_err_q};
  assign ecmp_err_info = {ecmp_mbr_info_q, ecmp_grp_info_q};

  assign ecmp_write_waiting = ecmp_grp_waiting || ecmp_mbr_waiting;

  // group and word bits above the geometry, reserved entry bits, and the group table's posted port
  wire ecmp_unused = &{
    1'b0,
    ecmp_grp_wr_group,
    ecmp_mbr_wr_word,
    ecmp_grp_data_s51,
    ecmp_mbr_data_s54[OM_DATA64-1:OM_MBR_SLOT1_MSB+1],
    ecmp_slot_s51,
    ecmp_slot_sum_s51[OM_FLOW_HASH_BITS-1:0],
    ecmp_grp_landed
  };

endmodule
