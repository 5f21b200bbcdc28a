module om_acl_rules #(
    parameter ROW_BITS = 9
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                rules_sweep_en,
    input  wire [ROW_BITS-1:0] rules_sweep_row,
    input  wire                rules_tok_s47,
    input  wire                rules_wr_valid,
    output wire                rules_wr_ready,
    output wire                rules_commit_ready,
    output wire                rules_posted_ready,
    input  wire                rules_wr_commit,
    input  wire [ROW_BITS+3:0] rules_wr_addr,
    input  wire [       383:0] rules_wr_data,
    output wire                rules_posted_landed,
    input  wire                rules_scrub_enable,
    input  wire [        15:0] rules_scrub_interval,
    input  wire                rules_valid_s47,
    input  wire                rules_family_s47,
    input  wire                rules_poison_s47,
    input  wire                rules_catch_s47,
    input  wire [        15:0] rules_catch_rule_s47,
    input  wire                rules_block_s47,
    input  wire [         9:0] rules_row_s47,
    input  wire [        15:0] rules_banks_s47,
    input  wire [       127:0] rules_key_src_s50,
    input  wire [       127:0] rules_key_dst_s50,
    input  wire [        15:0] rules_key_sport_s50,
    input  wire [        15:0] rules_key_dport_s50,
    input  wire [         7:0] rules_key_proto_s50,
    output reg  [         1:0] rules_status_s54,
    output reg  [        15:0] rules_rule_s54,
    output reg                 rules_err_valid,
    output reg  [        33:0] rules_err_info,
    output wire                rules_scrub_pass,
    output wire                rules_waiting
);

  `include "om_defs.vh"
  `include "om_regs.vh"
  `include "om_acl_defs.vh"

  localparam BANKS = OM_ACL_BANKS;
  localparam ADDR_BITS = ROW_BITS + OM_ACL_BANK_BITS;
  localparam CTRL_BITS = 4;
  localparam DATA_BITS = 1 + OM_ACL_RULE_NUM_BITS + OM_ACL_ROW_ADDR_BITS + BANKS;
  localparam NUM_BITS = OM_ACL_RULE_NUM_BITS;
  localparam LEN_BITS = OM_RULE_SLEN_MSB - OM_RULE_SLEN_LSB + 1;
  localparam PORT_BITS = OM_ACL_PORT_BITS;
  localparam ERR_ADDR_BITS = OM_ERRI_ADDR_MSB - OM_ERRI_ADDR_LSB + 1;
  localparam SYND_BITS = OM_ERRI_SYND_MSB - OM_ERRI_SYND_LSB + 1;
  localparam CW_BITS = OM_ERRI_CW_MSB - OM_ERRI_CW_LSB + 1;

  // stage 47: every bank of the block reads its row
  wire             rules_read_s47;
  wire [BANKS-1:0] rules_bank_read_s47;

  assign rules_read_s47 = rules_valid_s47 && !rules_poison_s47 && rules_block_s47;
  assign rules_bank_read_s47 = rules_read_s47 ? rules_banks_s47 : {BANKS{1'b0}};

  // walk state to the correction stage
  wire [CTRL_BITS-1:0] rules_ctrl_s49;
  wire [DATA_BITS-1:0] rules_data_s49;

  om_delay #(
      .WIDTH(CTRL_BITS),
      .DEPTH(2),
      .RESET(1)
  ) u_ctrl (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in ({rules_valid_s47, rules_poison_s47, rules_catch_s47, rules_read_s47}),
      .delay_out(rules_ctrl_s49)
  );

  om_delay #(
      .WIDTH(DATA_BITS),
      .DEPTH(2),
      .RESET(0)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in ({rules_family_s47, rules_catch_rule_s47, rules_row_s47, rules_banks_s47}),
      .delay_out(rules_data_s49)
  );

  // rule banks
  wire [BANKS*OM_RULE_DATA_BITS-1:0] rules_rows_s49;
  wire [                  BANKS-1:0] rules_ue_s49;
  wire                               rules_mem_event_s49;
  wire                               rules_mem_ue_s49;
  wire [                        7:0] rules_mem_syndrome_s49;
  wire [                        2:0] rules_mem_codeword_s49;
  wire [              ADDR_BITS-1:0] rules_mem_addr_s49;
  wire                               rules_scrub_event;
  wire                               rules_scrub_ue;
  wire [                        7:0] rules_scrub_syndrome;
  wire [                        2:0] rules_scrub_codeword;
  wire [              ADDR_BITS-1:0] rules_scrub_addr;
  wire                               rules_lookup_event_s51;

  om_acl_table #(
      .BANK_BITS        (OM_ACL_BANK_BITS),
      .ROW_BITS         (ROW_BITS),
      .CODEWORDS        (OM_RULE_CODEWORDS),
      .POSTED           (1),
      .COMMIT_DEPTH_BITS($clog2(OM_ACL_COMMIT_QUEUE))
  ) u_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .table_sweep_en            (rules_sweep_en),
      .table_sweep_row           (rules_sweep_row),
      .table_read                (rules_bank_read_s47),
      .table_read_row            (rules_row_s47[ROW_BITS-1:0]),
      .table_tok                 (rules_tok_s47),
      .table_wr_valid            (rules_wr_valid),
      .table_wr_ready            (rules_wr_ready),
      .table_commit_ready        (rules_commit_ready),
      .table_posted_ready        (rules_posted_ready),
      .table_wr_commit           (rules_wr_commit),
      .table_wr_addr             (rules_wr_addr),
      .table_wr_data             (rules_wr_data),
      .table_posted_landed       (rules_posted_landed),
      .table_scrub_enable        (rules_scrub_enable),
      .table_scrub_interval      (rules_scrub_interval),
      .table_rd_data             (rules_rows_s49),
      .table_rd_ue               (rules_ue_s49),
      .table_rd_event            (rules_mem_event_s49),
      .table_rd_event_ue         (rules_mem_ue_s49),
      .table_rd_event_syndrome   (rules_mem_syndrome_s49),
      .table_rd_event_codeword   (rules_mem_codeword_s49),
      .table_rd_event_addr       (rules_mem_addr_s49),
      .table_event_busy          (rules_lookup_event_s51),
      .table_scrub_event         (rules_scrub_event),
      .table_scrub_event_ue      (rules_scrub_ue),
      .table_scrub_event_syndrome(rules_scrub_syndrome),
      .table_scrub_event_codeword(rules_scrub_codeword),
      .table_scrub_event_addr    (rules_scrub_addr),
      .table_scrub_pass          (rules_scrub_pass),
      .table_waiting             (rules_waiting)
  );

  // stage 49: prefix masks from the corrected lengths
  function [127:0] length_mask;
    input [LEN_BITS-1:0] length;
    integer position;
    begin
      length_mask = 128'd0;
      for (position = 0; position < 128; position = position + 1) begin
        length_mask[127-position] = {{(32 - LEN_BITS) {1'b0}}, length} > position;
      end
    end
  endfunction

  reg [BANKS*128-1:0] rules_src_pfx_s50;
  reg [BANKS*128-1:0] rules_dst_pfx_s50;
  reg [BANKS*128-1:0] rules_src_mask_s50;
  reg [BANKS*128-1:0] rules_dst_mask_s50;
  reg [BANKS*4*PORT_BITS-1:0] rules_ports_s50;
  reg [BANKS-1:0] rules_any_proto_s50;
  reg [BANKS*OM_ACL_PROTO_BITS-1:0] rules_row_proto_s50;
  reg [BANKS-1:0] rules_type_ok_s50;
  reg [BANKS-1:0] rules_row_family_s50;
  reg [BANKS*NUM_BITS-1:0] rules_number_s50;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_fields
      wire [OM_RULE_DATA_BITS-1:0] row = rules_rows_s49[OM_RULE_DATA_BITS*bank+:OM_RULE_DATA_BITS];

      always @(posedge clk) begin
        rules_src_pfx_s50[128*bank+:128] <= row[OM_RULE_SPFX_MSB:OM_RULE_SPFX_LSB];
        rules_dst_pfx_s50[128*bank+:128] <= row[OM_RULE_DPFX_MSB:OM_RULE_DPFX_LSB];
        rules_src_mask_s50[128*bank+:128] <= length_mask(row[OM_RULE_SLEN_MSB:OM_RULE_SLEN_LSB]);
        rules_dst_mask_s50[128*bank+:128] <= length_mask(row[OM_RULE_DLEN_MSB:OM_RULE_DLEN_LSB]);
        rules_ports_s50[4*PORT_BITS*bank+:4*PORT_BITS] <=
            row[OM_RULE_SPORT_LO_MSB:OM_RULE_DPORT_HI_LSB];
        rules_any_proto_s50[bank] <= row[OM_RULE_ANY_PROTO_BIT];
        rules_row_proto_s50[OM_ACL_PROTO_BITS*bank+:OM_ACL_PROTO_BITS] <=
            row[OM_RULE_PROTO_MSB:OM_RULE_PROTO_LSB];
        rules_type_ok_s50[bank] <= row[OM_RULE_TYPE_MSB:OM_RULE_TYPE_LSB] == OM_RULE_TYPE_RULE;
        rules_row_family_s50[bank] <= row[OM_RULE_FAMILY_BIT];
        rules_number_s50[NUM_BITS*bank+:NUM_BITS] <= row[OM_RULE_NUMBER_MSB:OM_RULE_NUMBER_LSB];
      end
    end
  endgenerate

  // walk state, bank errors and the memory event into the compare stage
  reg                            rules_valid_s50;
  reg                            rules_poison_s50;
  reg                            rules_catch_s50;
  reg                            rules_read_s50;
  reg                            rules_family_s50;
  reg [            NUM_BITS-1:0] rules_catch_rule_s50;
  reg [OM_ACL_ROW_ADDR_BITS-1:0] rules_row_s50;
  reg [               BANKS-1:0] rules_banks_s50;
  reg [               BANKS-1:0] rules_ue_s50;
  reg                            rules_mem_event_s50;
  reg                            rules_mem_ue_s50;
  reg [           SYND_BITS-1:0] rules_mem_syndrome_s50;
  reg [             CW_BITS-1:0] rules_mem_codeword_s50;
  reg [           ADDR_BITS-1:0] rules_mem_addr_s50;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rules_valid_s50 <= 1'b0;
      rules_poison_s50 <= 1'b0;
      rules_catch_s50 <= 1'b0;
      rules_read_s50 <= 1'b0;
      rules_ue_s50 <= {BANKS{1'b0}};
      rules_mem_event_s50 <= 1'b0;
      rules_mem_ue_s50 <= 1'b0;
    end else begin
      {rules_valid_s50, rules_poison_s50, rules_catch_s50, rules_read_s50} <= rules_ctrl_s49;
      rules_ue_s50 <= rules_ue_s49;
      rules_mem_event_s50 <= rules_mem_event_s49;
      rules_mem_ue_s50 <= rules_mem_ue_s49;
    end
  end

  always @(posedge clk) begin
    {rules_family_s50, rules_catch_rule_s50, rules_row_s50, rules_banks_s50} <= rules_data_s49;
    rules_mem_syndrome_s50 <= rules_mem_syndrome_s49;
    rules_mem_codeword_s50 <= rules_mem_codeword_s49;
    rules_mem_addr_s50 <= rules_mem_addr_s49;
  end

  // stage 50: field compares per bank
  reg [BANKS-1:0] rules_fields_ok_s51;
  reg [BANKS-1:0] rules_format_s51;
  reg [BANKS*NUM_BITS-1:0] rules_number_s51;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_compare
      wire [127:0] src_mask = rules_src_mask_s50[128*bank+:128];
      wire [127:0] dst_mask = rules_dst_mask_s50[128*bank+:128];
      wire [4*PORT_BITS-1:0] ports = rules_ports_s50[4*PORT_BITS*bank+:4*PORT_BITS];
      wire [PORT_BITS-1:0] sport_low = ports[4*PORT_BITS-1-:PORT_BITS];
      wire [PORT_BITS-1:0] sport_high = ports[3*PORT_BITS-1-:PORT_BITS];
      wire [PORT_BITS-1:0] dport_low = ports[2*PORT_BITS-1-:PORT_BITS];
      wire [PORT_BITS-1:0] dport_high = ports[PORT_BITS-1:0];
      wire src_ok = ~|((rules_src_pfx_s50[128*bank+:128] ^ rules_key_src_s50) & src_mask);
      wire dst_ok = ~|((rules_dst_pfx_s50[128*bank+:128] ^ rules_key_dst_s50) & dst_mask);
      wire sport_ok = (rules_key_sport_s50 >= sport_low) && (rules_key_sport_s50 <= sport_high);
      wire dport_ok = (rules_key_dport_s50 >= dport_low) && (rules_key_dport_s50 <= dport_high);
      wire proto_ok = rules_any_proto_s50[bank] ||
           (rules_row_proto_s50[OM_ACL_PROTO_BITS*bank+:OM_ACL_PROTO_BITS] == rules_key_proto_s50);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rules_fields_ok_s51[bank] <= 1'b0;
          rules_format_s51[bank] <= 1'b0;
        end else begin
          rules_fields_ok_s51[bank] <= src_ok && dst_ok && sport_ok && dport_ok && proto_ok;
          rules_format_s51[bank] <= rules_banks_s50[bank] &&
              (!rules_type_ok_s50[bank] || (rules_row_family_s50[bank] != rules_family_s50));
        end
      end
    end
  endgenerate

  // rule numbers and the walk state down to the answer
  reg                            rules_valid_s51;
  reg                            rules_poison_s51;
  reg                            rules_catch_s51;
  reg                            rules_read_s51;
  reg [            NUM_BITS-1:0] rules_catch_rule_s51;
  reg [OM_ACL_ROW_ADDR_BITS-1:0] rules_row_s51;
  reg [               BANKS-1:0] rules_banks_s51;
  reg [               BANKS-1:0] rules_ue_s51;
  reg                            rules_mem_event_s51;
  reg                            rules_mem_ue_s51;
  reg [           SYND_BITS-1:0] rules_mem_syndrome_s51;
  reg [             CW_BITS-1:0] rules_mem_codeword_s51;
  reg [           ADDR_BITS-1:0] rules_mem_addr_s51;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rules_valid_s51 <= 1'b0;
      rules_poison_s51 <= 1'b0;
      rules_catch_s51 <= 1'b0;
      rules_read_s51 <= 1'b0;
      rules_ue_s51 <= {BANKS{1'b0}};
      rules_mem_event_s51 <= 1'b0;
      rules_mem_ue_s51 <= 1'b0;
    end else begin
      rules_valid_s51 <= rules_valid_s50;
      rules_poison_s51 <= rules_poison_s50;
      rules_catch_s51 <= rules_catch_s50;
      rules_read_s51 <= rules_read_s50;
      rules_ue_s51 <= rules_ue_s50;
      rules_mem_event_s51 <= rules_mem_event_s50;
      rules_mem_ue_s51 <= rules_mem_ue_s50;
    end
  end

  always @(posedge clk) begin
    rules_catch_rule_s51 <= rules_catch_rule_s50;
    rules_row_s51 <= rules_row_s50;
    rules_banks_s51 <= rules_banks_s50;
    rules_number_s51 <= rules_number_s50;
    rules_mem_syndrome_s51 <= rules_mem_syndrome_s50;
    rules_mem_codeword_s51 <= rules_mem_codeword_s50;
    rules_mem_addr_s51 <= rules_mem_addr_s50;
  end

  // stage 51: match and error bits of the block's banks
  wire [BANKS-1:0] rules_match_s51;
  wire [BANKS-1:0] rules_format_err_s51;
  wire [BANKS-1:0] rules_format_first_s51;
  wire [OM_ACL_BANK_BITS-1:0] rules_format_bank_s51;
  wire rules_format_event_s51;

  assign rules_match_s51 = rules_read_s51 ? rules_fields_ok_s51 & rules_banks_s51 : {BANKS{1'b0}};
  assign rules_format_err_s51 = rules_read_s51 ? rules_format_s51 : {BANKS{1'b0}};
  assign rules_format_first_s51 = rules_format_err_s51 & (~rules_format_err_s51 + 1'b1);
  assign rules_format_event_s51 = |rules_format_err_s51;

  function [OM_ACL_BANK_BITS-1:0] bank_index;
    input [BANKS-1:0] one_hot;
    integer position;
    begin
      bank_index = {OM_ACL_BANK_BITS{1'b0}};
      for (position = 0; position < BANKS; position = position + 1) begin
        if (one_hot[position]) bank_index = bank_index | position[OM_ACL_BANK_BITS-1:0];
      end
    end
  endfunction

  assign rules_format_bank_s51 = bank_index(rules_format_first_s51);

  // One event per cycle: the memory error of the lowest bank that has one, else the format error
  // of the lowest bank, else the scrubber's.
  wire [OM_ERR_INFO_BITS-1:0] rules_lookup_info_s51;
  wire [OM_ERR_INFO_BITS-1:0] rules_scrub_info;
  wire [   ADDR_BITS-1:0] rules_format_addr_s51;

  assign rules_format_addr_s51 = {rules_row_s51[ROW_BITS-1:0], rules_format_bank_s51};
  assign rules_lookup_event_s51 = rules_read_s51 && (rules_mem_event_s51 || rules_format_event_s51);
  assign rules_lookup_info_s51 = {
    rules_mem_event_s51 ? (rules_mem_ue_s51 ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED) :
                          OM_ERRK_FORMAT,
    1'b0,
    rules_mem_event_s51 ? rules_mem_codeword_s51 : {CW_BITS{1'b0}},
    rules_mem_event_s51 ? rules_mem_syndrome_s51 : {SYND_BITS{1'b0}},
    {(ERR_ADDR_BITS - ADDR_BITS) {1'b0}},
    rules_mem_event_s51 ? rules_mem_addr_s51 : rules_format_addr_s51
  };
  assign rules_scrub_info = {
    rules_scrub_ue ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED,
    1'b1,
    rules_scrub_codeword,
    rules_scrub_syndrome,
    {(ERR_ADDR_BITS - ADDR_BITS) {1'b0}},
    rules_scrub_addr
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rules_err_valid <= 1'b0;
      rules_err_info  <= {OM_ERR_INFO_BITS{1'b0}};
    end else begin
      rules_err_valid <= rules_lookup_event_s51 || rules_scrub_event;
      rules_err_info  <= rules_lookup_event_s51 ? rules_lookup_info_s51 :
                         rules_scrub_event ? rules_scrub_info : {OM_ERR_INFO_BITS{1'b0}};
    end
  end

  // stage 52: first matching bank, and the block's poison
  reg                      rules_valid_s52;
  reg                      rules_poison_s52;
  reg                      rules_catch_s52;
  reg [      NUM_BITS-1:0] rules_catch_rule_s52;
  reg [         BANKS-1:0] rules_match_s52;
  reg [BANKS*NUM_BITS-1:0] rules_number_s52;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rules_valid_s52  <= 1'b0;
      rules_poison_s52 <= 1'b0;
      rules_catch_s52  <= 1'b0;
      rules_match_s52  <= {BANKS{1'b0}};
    end else begin
      rules_valid_s52 <= rules_valid_s51;
      rules_poison_s52 <= rules_poison_s51 || (rules_read_s51 &&
                          ((|rules_ue_s51) || rules_format_event_s51));
      rules_catch_s52 <= rules_catch_s51;
      rules_match_s52 <= rules_match_s51;
    end
  end

  always @(posedge clk) begin
    rules_catch_rule_s52 <= rules_catch_rule_s51;
    rules_number_s52 <= rules_number_s51;
  end

  wire [BANKS-1:0] rules_first_s52;

  assign rules_first_s52 = rules_match_s52 & (~rules_match_s52 + 1'b1);

  reg                      rules_valid_s53;
  reg                      rules_poison_s53;
  reg                      rules_catch_s53;
  reg                      rules_hit_s53;
  reg [      NUM_BITS-1:0] rules_catch_rule_s53;
  reg [         BANKS-1:0] rules_first_s53;
  reg [BANKS*NUM_BITS-1:0] rules_number_s53;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rules_valid_s53  <= 1'b0;
      rules_poison_s53 <= 1'b0;
      rules_catch_s53  <= 1'b0;
      rules_hit_s53    <= 1'b0;
      rules_first_s53  <= {BANKS{1'b0}};
    end else begin
      rules_valid_s53  <= rules_valid_s52;
      rules_poison_s53 <= rules_poison_s52;
      rules_catch_s53  <= rules_catch_s52;
      rules_hit_s53    <= |rules_match_s52;
      rules_first_s53  <= rules_first_s52;
    end
  end

  always @(posedge clk) begin
    rules_catch_rule_s53 <= rules_catch_rule_s52;
    rules_number_s53 <= rules_number_s52;
  end

  // stage 53: rule number of the first match, catch-all and status
  reg [NUM_BITS-1:0] rules_first_number_s53;
  integer index;

  always @(*) begin
    rules_first_number_s53 = {NUM_BITS{1'b0}};
    for (index = 0; index < BANKS; index = index + 1) begin
      rules_first_number_s53 = rules_first_number_s53 |
          ({NUM_BITS{rules_first_s53[index]}} & rules_number_s53[NUM_BITS*index+:NUM_BITS]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rules_status_s54 <= OM_ACL_NONE;
      rules_rule_s54   <= {NUM_BITS{1'b0}};
    end else if (!rules_valid_s53) begin
      rules_status_s54 <= OM_ACL_NONE;
      rules_rule_s54   <= {NUM_BITS{1'b0}};
    end else if (rules_poison_s53) begin
      rules_status_s54 <= OM_ACL_POISON;
      rules_rule_s54   <= {NUM_BITS{1'b0}};
    end else if (rules_hit_s53) begin
      rules_status_s54 <= OM_ACL_MATCH;
      rules_rule_s54   <= rules_first_number_s53;
    end else if (rules_catch_s53) begin
      rules_status_s54 <= OM_ACL_MATCH;
      rules_rule_s54   <= rules_catch_rule_s53;
    end else begin
      rules_status_s54 <= OM_ACL_NO_MATCH;
      rules_rule_s54   <= {NUM_BITS{1'b0}};
    end
  end

  // row bits above the geometry
  generate
    if (ROW_BITS < OM_ACL_ROW_ADDR_BITS) begin : g_row_unused
      wire rules_unused = &{
        1'b0,
        rules_row_s47[OM_ACL_ROW_ADDR_BITS-1:ROW_BITS],
        rules_row_s51[OM_ACL_ROW_ADDR_BITS-1:ROW_BITS]
      };
    end
  endgenerate

endmodule
