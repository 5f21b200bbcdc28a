module om_dir #(
    parameter RECORD_BITS = 14,
    parameter BUCKET_BITS = 12
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         dir_valid_s1,
    input  wire [ 11:0] dir_vrf_s1,
    input  wire         dir_family_s1,
    input  wire [ 23:0] dir_bin_s1,
    input  wire         dir_tok_flip_s2,
    input  wire         dir_tok_record_s5,
    output wire         dir_hit_s8,
    output wire         dir_poison_s8,
    output wire         dir_def_valid_s8,
    output wire [  7:0] dir_def_len_s8,
    output wire [ 19:0] dir_def_result_s8,
    output wire [ 91:0] dir_roots_s8,
    input  wire         dir_rec_wr_valid,
    output wire         dir_rec_wr_ready,
    input  wire [ 13:0] dir_rec_wr_slot,
    input  wire [191:0] dir_rec_wr_data,
    input  wire         dir_flip_wr_valid,
    output wire         dir_flip_wr_ready,
    input  wire [ 11:0] dir_flip_wr_bucket,
    input  wire [ 13:0] dir_flip_wr_d0,
    input  wire [ 13:0] dir_flip_wr_d1,
    input  wire         dir_flip_wr_last,
    output wire         dir_flip_staged,
    output wire         dir_flip_busy,
    input  wire [ 15:0] dir_scrub_interval,
    output wire         dir_init_done,
    output wire         dir_write_waiting,
    output wire [  1:0] dir_scrub_pass,
    output wire [  1:0] dir_err_valid,
    output wire [ 67:0] dir_err_info
);

  `include "om_defs.vh"
  `include "om_cmd.vh"
  `include "om_regs.vh"

  localparam GF_BITS = OM_DISP_D1_MSB - OM_DISP_D1_LSB + 1;
  localparam G_BITS = OM_HASH_BITS - 2 * GF_BITS;
  localparam SLOT_BITS = OM_RECW_SLOT_MSB - OM_RECW_SLOT_LSB + 1;
  localparam KEY_BITS = OM_HASH_KEY_BITS;
  localparam REC_BANK_BITS = 3;
  localparam REC_ROW_BITS = RECORD_BITS - REC_BANK_BITS;
  localparam SWEEP_BITS = (BUCKET_BITS > REC_ROW_BITS) ? BUCKET_BITS : REC_ROW_BITS;
  localparam COMMIT_DEPTH_BITS = 3;
  localparam COMMIT_BITS = SLOT_BITS + OM_REC_BITS;
  localparam ROOTS_BITS = OM_ENGINES * OM_REC_ROOT_BITS;
  localparam ERR_ADDR_BITS = OM_ERRI_ADDR_MSB - OM_ERRI_ADDR_LSB + 1;
  localparam SYND_BITS = OM_ERRI_SYND_MSB - OM_ERRI_SYND_LSB + 1;
  localparam CW_BITS = OM_ERRI_CW_MSB - OM_ERRI_CW_LSB + 1;
  localparam DISP_ADDR_BITS = BUCKET_BITS + 1;
  localparam SCRUB_BITS = 16;

  // clearing sweep
  reg                   dir_sweep_active_q;
  reg  [SWEEP_BITS-1:0] dir_sweep_addr_q;
  wire                  dir_sweep_disp;
  wire                  dir_sweep_rec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_sweep_active_q <= 1'b1;
      dir_sweep_addr_q   <= {SWEEP_BITS{1'b0}};
    end else if (dir_sweep_active_q) begin
      dir_sweep_addr_q <= dir_sweep_addr_q + 1'b1;
      if (&dir_sweep_addr_q) dir_sweep_active_q <= 1'b0;
    end
  end

  assign dir_sweep_disp = dir_sweep_active_q && ((dir_sweep_addr_q >> BUCKET_BITS) == 0);
  assign dir_sweep_rec  = dir_sweep_active_q && ((dir_sweep_addr_q >> REC_ROW_BITS) == 0);
  assign dir_init_done  = !dir_sweep_active_q;

  // stage 1: hash
  wire [KEY_BITS-1:0] dir_key_s1;
  wire [  G_BITS-1:0] dir_g_s1;
  wire [ GF_BITS-1:0] dir_h1_s1;
  wire [ GF_BITS-1:0] dir_h2_s1;

  assign dir_key_s1 = {dir_vrf_s1, dir_family_s1, dir_bin_s1};

  om_dir_hash u_hash (
      .hash_key(dir_key_s1),
      .hash_g  (dir_g_s1),
      .hash_h1 (dir_h1_s1),
      .hash_h2 (dir_h2_s1)
  );

  // lookup valid pipe
  reg dir_valid_s2;
  reg dir_valid_s3;
  reg dir_valid_s4;
  reg dir_valid_s5;
  reg dir_valid_s6;
  reg dir_valid_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_valid_s2 <= 1'b0;
      dir_valid_s3 <= 1'b0;
      dir_valid_s4 <= 1'b0;
      dir_valid_s5 <= 1'b0;
      dir_valid_s6 <= 1'b0;
      dir_valid_s7 <= 1'b0;
    end else begin
      dir_valid_s2 <= dir_valid_s1;
      dir_valid_s3 <= dir_valid_s2;
      dir_valid_s4 <= dir_valid_s3;
      dir_valid_s5 <= dir_valid_s4;
      dir_valid_s6 <= dir_valid_s5;
      dir_valid_s7 <= dir_valid_s6;
    end
  end

  // key and hash context
  reg [   KEY_BITS-1:0] dir_key_s2;
  reg [   KEY_BITS-1:0] dir_key_s3;
  reg [   KEY_BITS-1:0] dir_key_s4;
  reg [   KEY_BITS-1:0] dir_key_s5;
  reg [   KEY_BITS-1:0] dir_key_s6;
  reg [   KEY_BITS-1:0] dir_key_s7;
  reg [BUCKET_BITS-1:0] dir_bucket_s2;
  reg [BUCKET_BITS-1:0] dir_bucket_s3;
  reg [BUCKET_BITS-1:0] dir_bucket_s4;
  reg [    GF_BITS-1:0] dir_h1_s2;
  reg [    GF_BITS-1:0] dir_h1_s3;
  reg [    GF_BITS-1:0] dir_h1_s4;
  reg [    GF_BITS-1:0] dir_h1_s5;
  reg [    GF_BITS-1:0] dir_h2_s2;
  reg [    GF_BITS-1:0] dir_h2_s3;
  reg [    GF_BITS-1:0] dir_h2_s4;
  reg [    GF_BITS-1:0] dir_h2_s5;

  always @(posedge clk) begin
    dir_key_s2 <= dir_key_s1;
    dir_key_s3 <= dir_key_s2;
    dir_key_s4 <= dir_key_s3;
    dir_key_s5 <= dir_key_s4;
    dir_key_s6 <= dir_key_s5;
    dir_key_s7 <= dir_key_s6;
    dir_bucket_s2 <= dir_g_s1[BUCKET_BITS-1:0];
    dir_bucket_s3 <= dir_bucket_s2;
    dir_bucket_s4 <= dir_bucket_s3;
    dir_h1_s2 <= dir_h1_s1;
    dir_h1_s3 <= dir_h1_s2;
    dir_h1_s4 <= dir_h1_s3;
    dir_h1_s5 <= dir_h1_s4;
    dir_h2_s2 <= dir_h2_s1;
    dir_h2_s3 <= dir_h2_s2;
    dir_h2_s4 <= dir_h2_s3;
    dir_h2_s5 <= dir_h2_s4;
  end

  // stage 2: displacement read, bank toggle
  wire [  OM_CODE_BITS-1:0] dir_disp_code_s3;
  wire                      dir_disp_bank_s3;
  wire                      dir_active_bank;
  wire [               5:0] dir_flip_count;

  // displacement scrubber, over {bank, bucket}
  wire                      dir_scrub_on;
  wire                      dir_dscrub_req;
  wire                      dir_dscrub_write;
  wire [DISP_ADDR_BITS-1:0] dir_dscrub_addr;
  wire [DISP_ADDR_BITS-1:0] dir_dscrub_read_addr;
  wire [     OM_DATA64-1:0] dir_dscrub_word;
  wire [  OM_CODE_BITS-1:0] dir_dscrub_code;
  wire                      dir_dscrub_active;
  wire                      dir_dscrub_grant;
  wire                      dir_disp_wr_busy;
  wire [DISP_ADDR_BITS-1:0] dir_disp_wr_addr;
  wire                      dir_dscrub_result_s4;
  wire [     OM_DATA64-1:0] dir_disp_data_s4;
  wire                      dir_disp_single_s4;
  wire                      dir_disp_double_s4;

  assign dir_scrub_on = dir_init_done && (dir_scrub_interval != {SCRUB_BITS{1'b0}});

  // A scrub read shares the lookups' read path, so it needs a cycle with no lookup at stage 2.
  // A write-back to the active bank needs the same, one to the other bank a cycle with no flip write.
  assign dir_dscrub_active = (dir_dscrub_addr[BUCKET_BITS] == dir_active_bank);
  assign dir_dscrub_grant = dir_dscrub_req && (dir_dscrub_write ?
      (dir_dscrub_active ? !dir_valid_s2 : !dir_disp_wr_busy) :
      (!dir_valid_s2 && (dir_dscrub_active || !dir_disp_wr_busy)));

  om_dir_scrub #(
      .ADDR_BITS(DISP_ADDR_BITS),
      .WORD_BITS(OM_DATA64)
  ) u_disp_scrub (
      .clk                (clk),
      .rst_n              (rst_n),
      .scrub_enable       (dir_scrub_on),
      .scrub_interval     (dir_scrub_interval),
      .scrub_req          (dir_dscrub_req),
      .scrub_req_write    (dir_dscrub_write),
      .scrub_req_addr     (dir_dscrub_addr),
      .scrub_req_word     (dir_dscrub_word),
      .scrub_grant        (dir_dscrub_grant),
      .scrub_read_addr    (dir_dscrub_read_addr),
      .scrub_result_valid (dir_dscrub_result_s4),
      .scrub_result_single(dir_disp_single_s4),
      .scrub_result_double(dir_disp_double_s4),
      .scrub_result_word  (dir_disp_data_s4),
      .scrub_write_seen   (dir_disp_wr_busy),
      .scrub_write_addr   (dir_disp_wr_addr),
      .scrub_pass         (dir_scrub_pass[1])
  );

  om_secded_enc72 u_dscrub_enc (
      .data(dir_dscrub_word),
      .code(dir_dscrub_code)
  );

  om_dir_disp #(
      .BUCKET_BITS(BUCKET_BITS)
  ) u_disp (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_init_done   (dir_init_done),
      .disp_sweep_en    (dir_sweep_disp),
      .disp_sweep_addr  (dir_sweep_addr_q[BUCKET_BITS-1:0]),
      .disp_rd_en       (dir_valid_s2),
      .disp_rd_bucket   (dir_bucket_s2),
      .disp_rd_code     (dir_disp_code_s3),
      .disp_rd_bank     (dir_disp_bank_s3),
      .disp_tok_flip    (dir_tok_flip_s2),
      .disp_active_bank (dir_active_bank),
      .disp_flip_valid  (dir_flip_wr_valid),
      .disp_flip_ready  (dir_flip_wr_ready),
      .disp_flip_bucket (dir_flip_wr_bucket),
      .disp_flip_d0     (dir_flip_wr_d0),
      .disp_flip_d1     (dir_flip_wr_d1),
      .disp_flip_last   (dir_flip_wr_last),
      .disp_flip_staged (dir_flip_staged),
      .disp_flip_busy   (dir_flip_busy),
      .disp_flip_count  (dir_flip_count),
      .disp_scrub_en    (dir_dscrub_grant),
      .disp_scrub_we    (dir_dscrub_write),
      .disp_scrub_bank  (dir_dscrub_addr[BUCKET_BITS]),
      .disp_scrub_bucket(dir_dscrub_addr[BUCKET_BITS-1:0]),
      .disp_scrub_code  (dir_dscrub_code),
      .disp_wr_busy     (dir_disp_wr_busy),
      .disp_wr_addr     (dir_disp_wr_addr)
  );

  // stage 3: displacement data
  reg [OM_CODE_BITS-1:0] dir_disp_code_s4;
  reg                    dir_disp_bank_s4;
  reg                    dir_dscrub_s3;
  reg                    dir_dscrub_s4;

  always @(posedge clk) begin
    dir_disp_code_s4 <= dir_disp_code_s3;
    dir_disp_bank_s4 <= dir_disp_bank_s3;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_dscrub_s3 <= 1'b0;
      dir_dscrub_s4 <= 1'b0;
    end else begin
      dir_dscrub_s3 <= dir_dscrub_grant && !dir_dscrub_write;
      dir_dscrub_s4 <= dir_dscrub_s3;
    end
  end

  assign dir_dscrub_result_s4 = dir_dscrub_s4;

  // stage 4: displacement ecc
  wire [    SYND_BITS-1:0] dir_disp_synd_s4;
  wire [ERR_ADDR_BITS-1:0] dir_disp_addr_s4;

  om_secded_dec72 u_disp_dec (
      .code    (dir_disp_code_s4),
      .data    (dir_disp_data_s4),
      .single  (dir_disp_single_s4),
      .double  (dir_disp_double_s4),
      .syndrome(dir_disp_synd_s4)
  );

  wire dir_disp_err_s4;

  assign dir_disp_err_s4 = (dir_valid_s4 || dir_dscrub_s4) &&
                           (dir_disp_single_s4 || dir_disp_double_s4);
  assign dir_disp_addr_s4 = {
    {(ERR_ADDR_BITS - DISP_ADDR_BITS) {1'b0}},
    dir_dscrub_s4 ? dir_dscrub_read_addr : {dir_disp_bank_s4, dir_bucket_s4}
  };

  reg [         GF_BITS-1:0] dir_d0_s5;
  reg [         GF_BITS-1:0] dir_d1_s5;
  reg                        dir_disp_ue_s5;
  reg                        dir_disp_err_s5;
  reg [OM_ERR_INFO_BITS-1:0] dir_disp_info_s5;

  always @(posedge clk) begin
    dir_d0_s5 <= dir_disp_data_s4[OM_DISP_D0_MSB:OM_DISP_D0_LSB];
    dir_d1_s5 <= dir_disp_data_s4[OM_DISP_D1_MSB:OM_DISP_D1_LSB];
    dir_disp_ue_s5 <= dir_disp_double_s4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_disp_err_s5  <= 1'b0;
      dir_disp_info_s5 <= {OM_ERR_INFO_BITS{1'b0}};
    end else begin
      dir_disp_err_s5 <= dir_disp_err_s4;
      dir_disp_info_s5 <= !dir_disp_err_s4 ? {OM_ERR_INFO_BITS{1'b0}} : {
        dir_disp_double_s4 ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED,
        dir_dscrub_s4,
        {CW_BITS{1'b0}},
        dir_disp_synd_s4,
        dir_disp_addr_s4
      };
    end
  end

  // stage 5: slot and record read
  wire [    GF_BITS-1:0] dir_product_s5;
  wire [    GF_BITS-1:0] dir_slot14_s5;
  wire [RECORD_BITS-1:0] dir_slot_s5;

  om_dir_gfmul u_gfmul (
      .gf_a      (dir_d0_s5),
      .gf_b      (dir_h2_s5),
      .gf_product(dir_product_s5)
  );

  assign dir_slot14_s5 = dir_h1_s5 ^ dir_product_s5 ^ dir_d1_s5;
  assign dir_slot_s5   = dir_slot14_s5[RECORD_BITS-1:0];

  // record commits, written when their token reaches this stage
  reg dir_running_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dir_running_q <= 1'b0;
    else dir_running_q <= 1'b1;
  end

  wire                          dir_commit_full;
  wire                          dir_commit_empty;
  wire                          dir_commit_load;
  wire                          dir_commit_write;
  wire [       COMMIT_BITS-1:0] dir_commit_next;
  wire [   COMMIT_DEPTH_BITS:0] dir_commit_count;
  wire [OM_REC_STORED_BITS-1:0] dir_commit_next_code;
  reg                           dir_head_valid_q;
  reg  [       RECORD_BITS-1:0] dir_head_slot_q;
  reg  [OM_REC_STORED_BITS-1:0] dir_head_code_q;

  om_fifo #(
      .WIDTH     (COMMIT_BITS),
      .DEPTH_BITS(COMMIT_DEPTH_BITS)
  ) u_commit (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dir_rec_wr_valid && dir_rec_wr_ready),
      .push_data({dir_rec_wr_slot, dir_rec_wr_data}),
      .full     (dir_commit_full),
      .pop      (dir_commit_load),
      .pop_data (dir_commit_next),
      .empty    (dir_commit_empty),
      .count    (dir_commit_count)
  );

  // An aged record scrub access holds new record writes back until it is made, so that the queue
  // drains and a cycle without a lookup soon comes without a commit as well.
  wire dir_rscrub_aged;

  assign dir_rec_wr_ready = dir_running_q && !dir_commit_full && !dir_rscrub_aged;

  genvar cw;
  generate
    for (cw = 0; cw < OM_REC_CODEWORDS; cw = cw + 1) begin : g_rec_enc
      om_secded_enc72 u_enc (
          .data(dir_commit_next[OM_DATA64*cw+:OM_DATA64]),
          .code(dir_commit_next_code[OM_CODE_BITS*cw+:OM_CODE_BITS])
      );
    end
  endgenerate

  // The queue head waits encoded in a register, so that the token's write starts from flops
  // instead of the queue's read mux.
  assign dir_commit_write = dir_tok_record_s5 && dir_head_valid_q;
  assign dir_commit_load  = !dir_commit_empty && (!dir_head_valid_q || dir_commit_write);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dir_head_valid_q <= 1'b0;
    else if (dir_commit_load) dir_head_valid_q <= 1'b1;
    else if (dir_commit_write) dir_head_valid_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (dir_commit_load) begin
      dir_head_slot_q <= dir_commit_next[OM_REC_BITS+RECORD_BITS-1:OM_REC_BITS];
      dir_head_code_q <= dir_commit_next_code;
    end
  end

  // record scrubber, in slots with no lookup and no commit at stage 5
  wire                          dir_rscrub_req;
  wire                          dir_rscrub_write;
  wire [       RECORD_BITS-1:0] dir_rscrub_addr;
  wire [       RECORD_BITS-1:0] dir_rscrub_read_addr;
  wire [       OM_REC_BITS-1:0] dir_rscrub_word;
  wire [OM_REC_STORED_BITS-1:0] dir_rscrub_code;
  wire                          dir_rscrub_grant;
  wire                          dir_rscrub_result_s7;
  wire [       OM_REC_BITS-1:0] dir_rec_s7;
  wire [  OM_REC_CODEWORDS-1:0] dir_rec_single_s7;
  wire [  OM_REC_CODEWORDS-1:0] dir_rec_double_s7;

  assign dir_rscrub_grant = dir_rscrub_req && !dir_valid_s5 && !dir_commit_write;

  // record scrub age, free stage-5 cycles that a commit took from a waiting access
  reg [OM_SCRUB_AGE_BITS-1:0] dir_rscrub_age_q;

  // An access that is no longer due, because scrubbing was turned off, holds back nothing.
  assign dir_rscrub_aged = dir_rscrub_req &&
                           (dir_rscrub_age_q == OM_SCRUB_AGE[OM_SCRUB_AGE_BITS-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dir_rscrub_age_q <= {OM_SCRUB_AGE_BITS{1'b0}};
    else if (dir_rscrub_grant) dir_rscrub_age_q <= {OM_SCRUB_AGE_BITS{1'b0}};
    else if (dir_rscrub_req && !dir_valid_s5 && dir_commit_write && !dir_rscrub_aged)
      dir_rscrub_age_q <= dir_rscrub_age_q + 1'b1;
  end

  om_dir_scrub #(
      .ADDR_BITS(RECORD_BITS),
      .WORD_BITS(OM_REC_BITS)
  ) u_rec_scrub (
      .clk                (clk),
      .rst_n              (rst_n),
      .scrub_enable       (dir_scrub_on),
      .scrub_interval     (dir_scrub_interval),
      .scrub_req          (dir_rscrub_req),
      .scrub_req_write    (dir_rscrub_write),
      .scrub_req_addr     (dir_rscrub_addr),
      .scrub_req_word     (dir_rscrub_word),
      .scrub_grant        (dir_rscrub_grant),
      .scrub_read_addr    (dir_rscrub_read_addr),
      .scrub_result_valid (dir_rscrub_result_s7),
      .scrub_result_single(|dir_rec_single_s7),
      .scrub_result_double(|dir_rec_double_s7),
      .scrub_result_word  (dir_rec_s7),
      .scrub_write_seen   (dir_commit_write),
      .scrub_write_addr   (dir_head_slot_q),
      .scrub_pass         (dir_scrub_pass[0])
  );

  generate
    for (cw = 0; cw < OM_REC_CODEWORDS; cw = cw + 1) begin : g_rscrub_enc
      om_secded_enc72 u_enc (
          .data(dir_rscrub_word[OM_DATA64*cw+:OM_DATA64]),
          .code(dir_rscrub_code[OM_CODE_BITS*cw+:OM_CODE_BITS])
      );
    end
  endgenerate

  wire [OM_REC_STORED_BITS-1:0] dir_rec_code_s6;

  om_dir_rec #(
      .RECORD_BITS(RECORD_BITS),
      .BANK_BITS  (REC_BANK_BITS)
  ) u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_sweep_en  (dir_sweep_rec),
      .rec_sweep_row (dir_sweep_addr_q[REC_ROW_BITS-1:0]),
      .rec_rd_en     (dir_valid_s5),
      .rec_rd_slot   (dir_slot_s5),
      .rec_rd_code   (dir_rec_code_s6),
      .rec_wr_en     (dir_commit_write),
      .rec_wr_slot   (dir_head_slot_q),
      .rec_wr_code   (dir_head_code_q),
      .rec_scrub_en  (dir_rscrub_grant),
      .rec_scrub_we  (dir_rscrub_write),
      .rec_scrub_slot(dir_rscrub_addr),
      .rec_scrub_code(dir_rscrub_code)
  );

  reg                   dir_disp_ue_s6;
  reg [RECORD_BITS-1:0] dir_slot_s6;

  always @(posedge clk) begin
    dir_disp_ue_s6 <= dir_disp_ue_s5;
    dir_slot_s6 <= dir_slot_s5;
  end

  // stage 6: record data
  reg [OM_REC_STORED_BITS-1:0] dir_rec_code_s7;
  reg                          dir_disp_ue_s7;
  reg [       RECORD_BITS-1:0] dir_slot_s7;

  always @(posedge clk) begin
    dir_rec_code_s7 <= dir_rec_code_s6;
    dir_disp_ue_s7 <= dir_disp_ue_s6;
    dir_slot_s7 <= dir_slot_s6;
  end

  reg dir_rscrub_s6;
  reg dir_rscrub_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_rscrub_s6 <= 1'b0;
      dir_rscrub_s7 <= 1'b0;
    end else begin
      dir_rscrub_s6 <= dir_rscrub_grant && !dir_rscrub_write;
      dir_rscrub_s7 <= dir_rscrub_s6;
    end
  end

  assign dir_rscrub_result_s7 = dir_rscrub_s7;

  // stage 7: record ecc and key check
  wire [SYND_BITS*OM_REC_CODEWORDS-1:0] dir_rec_synd_s7;

  generate
    for (cw = 0; cw < OM_REC_CODEWORDS; cw = cw + 1) begin : g_rec_dec
      om_secded_dec72 u_dec (
          .code    (dir_rec_code_s7[OM_CODE_BITS*cw+:OM_CODE_BITS]),
          .data    (dir_rec_s7[OM_DATA64*cw+:OM_DATA64]),
          .single  (dir_rec_single_s7[cw]),
          .double  (dir_rec_double_s7[cw]),
          .syndrome(dir_rec_synd_s7[SYND_BITS*cw+:SYND_BITS])
      );
    end
  endgenerate

  wire                  dir_poison_s7;
  wire                  dir_key_match_s7;
  wire                  dir_hit_s7;
  wire [  KEY_BITS-1:0] dir_rec_key_s7;
  wire [ROOTS_BITS-1:0] dir_roots_s7;

  assign dir_poison_s7 = dir_valid_s7 && (dir_disp_ue_s7 || (|dir_rec_double_s7));
  assign dir_rec_key_s7 = {
    dir_rec_s7[OM_REC_VRF_MSB:OM_REC_VRF_LSB],
    dir_rec_s7[OM_REC_FAMILY_BIT],
    dir_rec_s7[OM_REC_BIN_MSB:OM_REC_BIN_LSB]
  };
  assign dir_key_match_s7 = dir_rec_s7[OM_REC_KEY_VALID_BIT] && (dir_rec_key_s7 == dir_key_s7);
  assign dir_hit_s7 = dir_valid_s7 && !dir_poison_s7 && dir_key_match_s7;

  // root e of the record goes to bits 23e+22..23e of the roots bus
  genvar e;
  generate
    for (e = 0; e < OM_ENGINES; e = e + 1) begin : g_root
      assign dir_roots_s7[OM_REC_ROOT_BITS*e+:OM_REC_ROOT_BITS] =
          dir_hit_s7 ? dir_rec_s7[OM_REC_ROOT0_MSB-OM_REC_ROOT_BITS*e-:OM_REC_ROOT_BITS] :
                       {OM_REC_ROOT_BITS{1'b0}};
    end
  endgenerate

  // record error event, uncorrectable codewords first
  reg [CW_BITS-1:0] dir_rec_err_cw_s7;
  reg [SYND_BITS-1:0] dir_rec_err_synd_s7;
  integer k;

  always @(*) begin
    dir_rec_err_cw_s7   = {CW_BITS{1'b0}};
    dir_rec_err_synd_s7 = {SYND_BITS{1'b0}};
    for (k = OM_REC_CODEWORDS - 1; k >= 0; k = k - 1) begin
      if (dir_rec_single_s7[k]) begin
        dir_rec_err_cw_s7   = k[CW_BITS-1:0];
        dir_rec_err_synd_s7 = dir_rec_synd_s7[SYND_BITS*k+:SYND_BITS];
      end
    end
    for (k = OM_REC_CODEWORDS - 1; k >= 0; k = k - 1) begin
      if (dir_rec_double_s7[k]) begin
        dir_rec_err_cw_s7   = k[CW_BITS-1:0];
        dir_rec_err_synd_s7 = dir_rec_synd_s7[SYND_BITS*k+:SYND_BITS];
      end
    end
  end

  wire                        dir_rec_err_s7;
  wire [OM_ERR_INFO_BITS-1:0] dir_rec_info_s7;

  assign dir_rec_err_s7 = (dir_valid_s7 || dir_rscrub_s7) &&
                          ((|dir_rec_single_s7) || (|dir_rec_double_s7));
  assign dir_rec_info_s7 = {
    (|dir_rec_double_s7) ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED,
    dir_rscrub_s7,
    dir_rec_err_cw_s7,
    dir_rec_err_synd_s7,
    {{(ERR_ADDR_BITS - RECORD_BITS) {1'b0}}, dir_rscrub_s7 ? dir_rscrub_read_addr : dir_slot_s7}
  };

  // stage 8 outputs
  reg                        dir_hit_q;
  reg                        dir_poison_q;
  reg                        dir_def_valid_q;
  reg [     OM_LEN_BITS-1:0] dir_def_len_q;
  reg [  OM_RESULT_BITS-1:0] dir_def_result_q;
  reg [      ROOTS_BITS-1:0] dir_roots_q;
  reg                        dir_rec_err_q;
  reg [OM_ERR_INFO_BITS-1:0] dir_rec_info_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_hit_q <= 1'b0;
      dir_poison_q <= 1'b0;
      dir_def_valid_q <= 1'b0;
      dir_def_len_q <= {OM_LEN_BITS{1'b0}};
      dir_def_result_q <= {OM_RESULT_BITS{1'b0}};
      dir_roots_q <= {ROOTS_BITS{1'b0}};
      dir_rec_err_q <= 1'b0;
      dir_rec_info_q <= {OM_ERR_INFO_BITS{1'b0}};
    end else begin
      dir_hit_q <= dir_hit_s7;
      dir_poison_q <= dir_poison_s7;
      dir_def_valid_q <= dir_hit_s7 && dir_rec_s7[OM_REC_DEF_VALID_BIT];
      dir_def_len_q <= dir_hit_s7 ? dir_rec_s7[OM_REC_DEF_LEN_MSB:OM_REC_DEF_LEN_LSB] :
                                    {OM_LEN_BITS{1'b0}};
      dir_def_result_q <= dir_hit_s7 ? dir_rec_s7[OM_REC_DEF_RESULT_MSB:OM_REC_DEF_RESULT_LSB] :
                                       {OM_RESULT_BITS{1'b0}};
      dir_roots_q <= dir_roots_s7;
      dir_rec_err_q <= dir_rec_err_s7;
      dir_rec_info_q <= dir_rec_err_s7 ? dir_rec_info_s7 : {OM_ERR_INFO_BITS{1'b0}};
    end
  end

  assign dir_hit_s8 = dir_hit_q;
  assign dir_poison_s8 = dir_poison_q;
  assign dir_def_valid_s8 = dir_def_valid_q;
  assign dir_def_len_s8 = dir_def_len_q;
  assign dir_def_result_s8 = dir_def_result_q;
  assign dir_roots_s8 = dir_roots_q;

  // error events: record at stage 8, displacement at stage 5
  assign dir_err_valid = {dir_disp_err_s5, dir_rec_err_q};
  assign dir_err_info = {dir_disp_info_s5, dir_rec_info_q};

  assign dir_write_waiting = dir_head_valid_q || !dir_commit_empty || dir_dscrub_req ||
                             dir_rscrub_req;

  // geometry-dependent upper bits, and state that only the checker reads
  wire dir_unused = &{
    1'b0,
    dir_g_s1,
    dir_slot14_s5,
    dir_commit_next,
    dir_rec_s7[OM_REC_RSVD_MSB:0],
    dir_disp_data_s4[OM_DATA64-1:OM_DISP_DATA_BITS],
    dir_commit_count,
    dir_flip_count,
    dir_active_bank
  };

endmodule
