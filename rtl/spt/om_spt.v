module om_spt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        spt_valid_s1,
    input  wire [11:0] spt_vrf_s1,
    input  wire        spt_family_s1,
    input  wire [23:0] spt_key_s1,
    input  wire        spt_tok_spt_s5,
    input  wire        spt_tok_vdef_s5,
    output wire        spt_hit_s8,
    output wire [ 7:0] spt_len_s8,
    output wire [19:0] spt_result_s8,
    output wire        spt_vdef_valid_s8,
    output wire [19:0] spt_vdef_result_s8,
    output wire        spt_vdef_poison_s8,
    input  wire        spt_wr_valid,
    output wire        spt_wr_ready,
    input  wire        spt_wr_table,
    input  wire [12:0] spt_wr_index,
    input  wire [63:0] spt_wr_data,
    input  wire [15:0] spt_scrub_interval,
    output wire        spt_init_done,
    output wire        spt_write_waiting,
    output wire        spt_scrub_pass,
    output wire        spt_err_valid,
    output wire [33:0] spt_err_info
);

  `include "om_defs.vh"
  `include "om_cmd.vh"
  `include "om_regs.vh"

  localparam LEN_BITS = OM_SPT_LEN_MSB - OM_SPT_LEN_LSB + 1;
  localparam PREFIX_BITS = OM_SPT_PREFIX_MSB - OM_SPT_PREFIX_LSB + 1;
  localparam CAND_BITS = LEN_BITS + OM_RESULT_BITS;
  localparam CONTEXT_BITS = OM_VRF_BITS + 1 + PREFIX_BITS;
  localparam GROUPS_S6 = OM_SPT_ENTRIES / 4;
  localparam GROUPS_S7 = GROUPS_S6 / 16;
  localparam VDEF_ROW_BITS = OM_VDEF_INDEX_BITS - 1;
  localparam VDEF_DATA_BITS = OM_VDEF_VALID_BIT + 1;
  localparam COMMIT_DEPTH_BITS = 3;
  localparam COMMIT_BITS = 1 + OM_VDEF_INDEX_BITS + OM_SPT_ENTRY_BITS;
  localparam ERR_ADDR_BITS = OM_ERRI_ADDR_MSB - OM_ERRI_ADDR_LSB + 1;
  localparam SYND_BITS = OM_ERRI_SYND_MSB - OM_ERRI_SYND_LSB + 1;
  localparam CW_BITS = OM_ERRI_CW_MSB - OM_ERRI_CW_LSB + 1;
  localparam SCRUB_BITS = 16;

  // clearing sweep of the VRF default banks
  reg                     spt_sweep_active_q;
  reg [VDEF_ROW_BITS-1:0] spt_sweep_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spt_sweep_active_q <= 1'b1;
      spt_sweep_addr_q   <= {VDEF_ROW_BITS{1'b0}};
    end else if (spt_sweep_active_q) begin
      spt_sweep_addr_q <= spt_sweep_addr_q + 1'b1;
      if (&spt_sweep_addr_q) spt_sweep_active_q <= 1'b0;
    end
  end

  assign spt_init_done = !spt_sweep_active_q;

  // lookup context to the version point
  reg                    spt_valid_s2;
  reg                    spt_valid_s3;
  reg                    spt_valid_s4;
  reg                    spt_valid_s5;
  reg                    spt_valid_s6;
  reg                    spt_valid_s7;
  reg [CONTEXT_BITS-1:0] spt_context_s2;
  reg [CONTEXT_BITS-1:0] spt_context_s3;
  reg [CONTEXT_BITS-1:0] spt_context_s4;
  reg [CONTEXT_BITS-1:0] spt_context_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spt_valid_s2 <= 1'b0;
      spt_valid_s3 <= 1'b0;
      spt_valid_s4 <= 1'b0;
      spt_valid_s5 <= 1'b0;
      spt_valid_s6 <= 1'b0;
      spt_valid_s7 <= 1'b0;
    end else begin
      spt_valid_s2 <= spt_valid_s1;
      spt_valid_s3 <= spt_valid_s2;
      spt_valid_s4 <= spt_valid_s3;
      spt_valid_s5 <= spt_valid_s4;
      spt_valid_s6 <= spt_valid_s5;
      spt_valid_s7 <= spt_valid_s6;
    end
  end

  always @(posedge clk) begin
    spt_context_s2 <= {spt_vrf_s1, spt_family_s1, spt_key_s1};
    spt_context_s3 <= spt_context_s2;
    spt_context_s4 <= spt_context_s3;
    spt_context_s5 <= spt_context_s4;
  end

  wire [OM_VRF_BITS-1:0] spt_vrf_s5;
  wire                   spt_family_s5;
  wire [PREFIX_BITS-1:0] spt_key_s5;

  assign spt_vrf_s5 = spt_context_s5[CONTEXT_BITS-1:PREFIX_BITS+1];
  assign spt_family_s5 = spt_context_s5[PREFIX_BITS];
  assign spt_key_s5 = spt_context_s5[PREFIX_BITS-1:0];

  // commits, applied when their token reaches stage 5
  reg spt_running_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) spt_running_q <= 1'b0;
    else spt_running_q <= 1'b1;
  end

  wire                          spt_commit_full;
  wire                          spt_commit_empty;
  wire [       COMMIT_BITS-1:0] spt_commit_head;
  wire [   COMMIT_DEPTH_BITS:0] spt_commit_count;
  wire                          spt_head_table;
  wire [OM_VDEF_INDEX_BITS-1:0] spt_head_index;
  wire [ OM_SPT_ENTRY_BITS-1:0] spt_head_data;
  wire                          spt_commit_pop;
  wire                          spt_entry_write;
  wire                          spt_vdef_write;

  om_fifo #(
      .WIDTH     (COMMIT_BITS),
      .DEPTH_BITS(COMMIT_DEPTH_BITS)
  ) u_commit (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (spt_wr_valid && spt_wr_ready),
      .push_data({spt_wr_table, spt_wr_index, spt_wr_data}),
      .full     (spt_commit_full),
      .pop      (spt_commit_pop),
      .pop_data (spt_commit_head),
      .empty    (spt_commit_empty),
      .count    (spt_commit_count)
  );

  // An aged VRF-default scrub access holds new entry writes back until it is made, so that the
  // queue drains and a cycle without a lookup soon comes without a commit as well.
  wire spt_scrub_aged;

  assign spt_wr_ready = spt_running_q && !spt_commit_full && !spt_scrub_aged;
  assign {spt_head_table, spt_head_index, spt_head_data} = spt_commit_head;

  // a token of the wrong kind still retires the head, so later commits stay in step
  assign spt_commit_pop = (spt_tok_spt_s5 || spt_tok_vdef_s5) && !spt_commit_empty;
  assign spt_entry_write = spt_commit_pop && spt_tok_spt_s5 && (spt_head_table == OM_ENTW_TABLE_SPT);
  assign spt_vdef_write = spt_commit_pop && spt_tok_vdef_s5 && (spt_head_table == OM_ENTW_TABLE_VDEF);

  // short-prefix entries and their match at stage 5
  wire [OM_SPT_ENTRIES*CAND_BITS-1:0] spt_cand_s5;

  genvar i;
  generate
    for (i = 0; i < OM_SPT_ENTRIES; i = i + 1) begin : g_entry
      reg                       entry_valid_q;
      reg  [   OM_VRF_BITS-1:0] entry_vrf_q;
      reg                       entry_family_q;
      reg  [      LEN_BITS-1:0] entry_len_q;
      reg  [   PREFIX_BITS-1:0] entry_prefix_q;
      reg  [OM_RESULT_BITS-1:0] entry_result_q;
      wire                      entry_load;
      wire [   PREFIX_BITS-1:0] entry_mask;
      wire                      entry_match;

      assign entry_load = spt_entry_write && (spt_head_index[OM_SPT_INDEX_BITS-1:0] == i);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) entry_valid_q <= 1'b0;
        else if (entry_load) entry_valid_q <= spt_head_data[OM_SPT_VALID_BIT];
      end

      always @(posedge clk) begin
        if (entry_load) begin
          entry_vrf_q <= spt_head_data[OM_SPT_VRF_MSB:OM_SPT_VRF_LSB];
          entry_family_q <= spt_head_data[OM_SPT_FAMILY_BIT];
          entry_len_q <= spt_head_data[OM_SPT_LEN_MSB:OM_SPT_LEN_LSB];
          entry_prefix_q <= spt_head_data[OM_SPT_PREFIX_MSB:OM_SPT_PREFIX_LSB];
          entry_result_q <= spt_head_data[OM_SPT_RESULT_MSB:OM_SPT_RESULT_LSB];
        end
      end

      assign entry_mask = ~({PREFIX_BITS{1'b1}} >> entry_len_q);
      assign entry_match = entry_valid_q && (entry_vrf_q == spt_vrf_s5) &&
                           (entry_family_q == spt_family_s5) &&
                           (((entry_prefix_q ^ spt_key_s5) & entry_mask) == {PREFIX_BITS{1'b0}});
      assign spt_cand_s5[CAND_BITS*i+:CAND_BITS] = {
        entry_match ? entry_len_q : {LEN_BITS{1'b0}}, entry_result_q
      };
    end
  endgenerate

  // longest select, four-way per level: stage 5 one level, stage 6 two, stage 7 one
  reg [GROUPS_S6*CAND_BITS-1:0] spt_cand_s6;
  reg [GROUPS_S7*CAND_BITS-1:0] spt_cand_s7;
  wire [GROUPS_S6*CAND_BITS-1:0] spt_best_s5;
  wire [GROUPS_S6*CAND_BITS/4-1:0] spt_mid_s6;
  wire [GROUPS_S7*CAND_BITS-1:0] spt_best_s6;
  wire [CAND_BITS-1:0] spt_best_s7;

  generate
    for (i = 0; i < GROUPS_S6; i = i + 1) begin : g_level0
      om_spt_max4 #(
          .LEN_BITS   (LEN_BITS),
          .RESULT_BITS(OM_RESULT_BITS)
      ) u_max (
          .max_in (spt_cand_s5[4*CAND_BITS*i+:4*CAND_BITS]),
          .max_out(spt_best_s5[CAND_BITS*i+:CAND_BITS])
      );
    end
    for (i = 0; i < GROUPS_S6 / 4; i = i + 1) begin : g_level1
      om_spt_max4 #(
          .LEN_BITS   (LEN_BITS),
          .RESULT_BITS(OM_RESULT_BITS)
      ) u_max (
          .max_in (spt_cand_s6[4*CAND_BITS*i+:4*CAND_BITS]),
          .max_out(spt_mid_s6[CAND_BITS*i+:CAND_BITS])
      );
    end
    for (i = 0; i < GROUPS_S7; i = i + 1) begin : g_level2
      om_spt_max4 #(
          .LEN_BITS   (LEN_BITS),
          .RESULT_BITS(OM_RESULT_BITS)
      ) u_max (
          .max_in (spt_mid_s6[4*CAND_BITS*i+:4*CAND_BITS]),
          .max_out(spt_best_s6[CAND_BITS*i+:CAND_BITS])
      );
    end
  endgenerate

  om_spt_max4 #(
      .LEN_BITS   (LEN_BITS),
      .RESULT_BITS(OM_RESULT_BITS)
  ) u_max_final (
      .max_in (spt_cand_s7),
      .max_out(spt_best_s7)
  );

  always @(posedge clk) begin
    spt_cand_s6 <= spt_best_s5;
    spt_cand_s7 <= spt_best_s6;
  end

  // VRF default banks, one per family
  wire [VDEF_ROW_BITS-1:0] spt_vdef_rd_row_s5;
  wire [ OM_CODE_BITS-1:0] spt_vdef_wr_code;
  wire [ OM_CODE_BITS-1:0] spt_vdef_rdata     [0:1];
  reg                      spt_vdef_bank_s6;
  reg  [VDEF_ROW_BITS-1:0] spt_vdef_row_s6;

  assign spt_vdef_rd_row_s5 = spt_vrf_s5;

  om_secded_enc72 u_vdef_enc (
      .data({{(OM_DATA64 - VDEF_DATA_BITS) {1'b0}}, spt_head_data[VDEF_DATA_BITS-1:0]}),
      .code(spt_vdef_wr_code)
  );

  // scrubber, in slots with no lookup and no commit at stage 5
  wire                          spt_scrub_on;
  wire                          spt_scrub_req;
  wire                          spt_scrub_write;
  wire [OM_VDEF_INDEX_BITS-1:0] spt_scrub_addr;
  wire [OM_VDEF_INDEX_BITS-1:0] spt_scrub_read_addr;
  wire [         OM_DATA64-1:0] spt_scrub_word;
  wire [      OM_CODE_BITS-1:0] spt_scrub_code;
  wire                          spt_scrub_grant;
  wire [         OM_DATA64-1:0] spt_vdef_data_s7;
  wire                          spt_vdef_single_s7;
  wire                          spt_vdef_double_s7;
  reg                           spt_scrub_s6;
  reg                           spt_scrub_s7;

  assign spt_scrub_on = spt_init_done && (spt_scrub_interval != {SCRUB_BITS{1'b0}});
  assign spt_scrub_grant = spt_scrub_req && !spt_valid_s5 && !spt_vdef_write;

  // scrub age, free stage-5 cycles that a VRF-default commit took from a waiting access
  reg [OM_SCRUB_AGE_BITS-1:0] spt_scrub_age_q;

  // An access that is no longer due, because scrubbing was turned off, holds back nothing.
  assign spt_scrub_aged = spt_scrub_req && (spt_scrub_age_q == OM_SCRUB_AGE[OM_SCRUB_AGE_BITS-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) spt_scrub_age_q <= {OM_SCRUB_AGE_BITS{1'b0}};
    else if (spt_scrub_grant) spt_scrub_age_q <= {OM_SCRUB_AGE_BITS{1'b0}};
    else if (spt_scrub_req && !spt_valid_s5 && spt_vdef_write && !spt_scrub_aged)
      spt_scrub_age_q <= spt_scrub_age_q + 1'b1;
  end

  om_dir_scrub #(
      .ADDR_BITS(OM_VDEF_INDEX_BITS),
      .WORD_BITS(OM_DATA64)
  ) u_scrub (
      .clk                (clk),
      .rst_n              (rst_n),
      .scrub_enable       (spt_scrub_on),
      .scrub_interval     (spt_scrub_interval),
      .scrub_req          (spt_scrub_req),
      .scrub_req_write    (spt_scrub_write),
      .scrub_req_addr     (spt_scrub_addr),
      .scrub_req_word     (spt_scrub_word),
      .scrub_grant        (spt_scrub_grant),
      .scrub_read_addr    (spt_scrub_read_addr),
      .scrub_result_valid (spt_scrub_s7),
      .scrub_result_single(spt_vdef_single_s7),
      .scrub_result_double(spt_vdef_double_s7),
      .scrub_result_word  (spt_vdef_data_s7),
      .scrub_write_seen   (spt_vdef_write),
      .scrub_write_addr   (spt_head_index),
      .scrub_pass         (spt_scrub_pass)
  );

  om_secded_enc72 u_scrub_enc (
      .data(spt_scrub_word),
      .code(spt_scrub_code)
  );

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_vdef
      localparam [0:0] BANK = b;
      wire bank_scrub = spt_scrub_grant && (spt_scrub_addr[OM_VDEF_INDEX_BITS-1] == BANK);
      wire bank_read = (spt_valid_s5 && (spt_family_s5 == BANK)) || (bank_scrub && !spt_scrub_write);
      wire bank_commit = spt_vdef_write && (spt_head_index[OM_VDEF_INDEX_BITS-1] == BANK);
      wire bank_write = spt_sweep_active_q || bank_commit || (bank_scrub && spt_scrub_write);
      wire [VDEF_ROW_BITS-1:0] bank_addr = spt_sweep_active_q ? spt_sweep_addr_q :
                                           bank_commit ? spt_head_index[VDEF_ROW_BITS-1:0] :
                                           bank_scrub ? spt_scrub_addr[VDEF_ROW_BITS-1:0] :
                                           spt_vdef_rd_row_s5;
      wire [OM_CODE_BITS-1:0] bank_wdata = spt_sweep_active_q ? {OM_CODE_BITS{1'b0}} :
                                           bank_commit ? spt_vdef_wr_code : spt_scrub_code;

      om_ram_sp #(
          .ADDR_BITS(VDEF_ROW_BITS),
          .DATA_BITS(OM_CODE_BITS)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bank_read || bank_write),
          .ram_we   (bank_write),
          .ram_addr (bank_addr),
          .ram_wdata(bank_wdata),
          .ram_rdata(spt_vdef_rdata[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    spt_vdef_bank_s6 <= spt_valid_s5 ? spt_family_s5 : spt_scrub_addr[OM_VDEF_INDEX_BITS-1];
    spt_vdef_row_s6  <= spt_vdef_rd_row_s5;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spt_scrub_s6 <= 1'b0;
      spt_scrub_s7 <= 1'b0;
    end else begin
      spt_scrub_s6 <= spt_scrub_grant && !spt_scrub_write;
      spt_scrub_s7 <= spt_scrub_s6;
    end
  end

  reg [OM_CODE_BITS-1:0] spt_vdef_code_s7;
  reg [OM_VDEF_INDEX_BITS-1:0] spt_vdef_index_s7;

  always @(posedge clk) begin
    spt_vdef_code_s7  <= spt_vdef_rdata[spt_vdef_bank_s6];
    spt_vdef_index_s7 <= {spt_vdef_bank_s6, spt_vdef_row_s6};
  end

  wire [SYND_BITS-1:0] spt_vdef_synd_s7;

  om_secded_dec72 u_vdef_dec (
      .code    (spt_vdef_code_s7),
      .data    (spt_vdef_data_s7),
      .single  (spt_vdef_single_s7),
      .double  (spt_vdef_double_s7),
      .syndrome(spt_vdef_synd_s7)
  );

  // stage 8 outputs
  reg                         spt_hit_q;
  reg  [        LEN_BITS-1:0] spt_len_q;
  reg  [  OM_RESULT_BITS-1:0] spt_result_q;
  reg                         spt_vdef_valid_q;
  reg  [  OM_RESULT_BITS-1:0] spt_vdef_result_q;
  reg                         spt_vdef_poison_q;
  reg                         spt_err_valid_q;
  reg  [OM_ERR_INFO_BITS-1:0] spt_err_info_q;

  wire                        spt_hit_s7;
  wire                        spt_vdef_valid_s7;
  wire                        spt_vdef_err_s7;

  assign spt_vdef_err_s7 = (spt_valid_s7 || spt_scrub_s7) &&
                           (spt_vdef_single_s7 || spt_vdef_double_s7);

  assign spt_hit_s7 = spt_valid_s7 && (spt_best_s7[CAND_BITS-1:OM_RESULT_BITS] != {LEN_BITS{1'b0}});
  assign spt_vdef_valid_s7 = spt_valid_s7 && !spt_vdef_double_s7 &&
                             spt_vdef_data_s7[OM_VDEF_VALID_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spt_hit_q <= 1'b0;
      spt_len_q <= {LEN_BITS{1'b0}};
      spt_result_q <= {OM_RESULT_BITS{1'b0}};
      spt_vdef_valid_q <= 1'b0;
      spt_vdef_result_q <= {OM_RESULT_BITS{1'b0}};
      spt_vdef_poison_q <= 1'b0;
      spt_err_valid_q <= 1'b0;
      spt_err_info_q <= {OM_ERR_INFO_BITS{1'b0}};
    end else begin
      spt_hit_q <= spt_hit_s7;
      spt_len_q <= spt_hit_s7 ? spt_best_s7[CAND_BITS-1:OM_RESULT_BITS] : {LEN_BITS{1'b0}};
      spt_result_q <= spt_hit_s7 ? spt_best_s7[OM_RESULT_BITS-1:0] : {OM_RESULT_BITS{1'b0}};
      spt_vdef_valid_q <= spt_vdef_valid_s7;
      spt_vdef_result_q <= spt_vdef_data_s7[OM_VDEF_RESULT_MSB:OM_VDEF_RESULT_LSB];
      spt_vdef_poison_q <= spt_valid_s7 && spt_vdef_double_s7;
      spt_err_valid_q <= spt_vdef_err_s7;
      spt_err_info_q <= !spt_vdef_err_s7 ? {OM_ERR_INFO_BITS{1'b0}} : {
        spt_vdef_double_s7 ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED,
        spt_scrub_s7,
        {CW_BITS{1'b0}},
        spt_vdef_synd_s7,
        {{(ERR_ADDR_BITS - OM_VDEF_INDEX_BITS) {1'b0}},
         spt_scrub_s7 ? spt_scrub_read_addr : spt_vdef_index_s7}
      };
    end
  end

  assign spt_hit_s8 = spt_hit_q;
  assign spt_len_s8 = {{(OM_LEN_BITS - LEN_BITS) {1'b0}}, spt_len_q};
  assign spt_result_s8 = spt_result_q;
  assign spt_vdef_valid_s8 = spt_vdef_valid_q;
  // The result is masked after the flop, which keeps the uncorrectable flag off the result path.
  assign spt_vdef_result_s8 = spt_vdef_valid_q ? spt_vdef_result_q : {OM_RESULT_BITS{1'b0}};
  assign spt_vdef_poison_s8 = spt_vdef_poison_q;
  assign spt_err_valid = spt_err_valid_q;
  assign spt_err_info = spt_err_info_q;
  assign spt_write_waiting = !spt_commit_empty || spt_scrub_req;

  // index bits above the table size, and state that only the checker reads
  wire spt_unused = &{
    1'b0,
    spt_commit_count,
    spt_vdef_data_s7[OM_DATA64-1:VDEF_DATA_BITS],
    spt_head_data[OM_SPT_ENTRY_BITS-1:OM_SPT_RESULT_MSB+1]
  };

endmodule
