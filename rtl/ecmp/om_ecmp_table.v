module om_ecmp_table #(
    parameter ADDR_BITS = 12,
    parameter POSTED    = 0
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 table_sweep_en,
    input  wire [ADDR_BITS-1:0] table_sweep_addr,
    input  wire                 table_read,
    input  wire [ADDR_BITS-1:0] table_read_addr,
    input  wire                 table_tok,
    input  wire                 table_wr_valid,
    output wire                 table_wr_ready,
    input  wire                 table_wr_commit,
    input  wire [ADDR_BITS-1:0] table_wr_addr,
    input  wire [         63:0] table_wr_data,
    output wire                 table_posted_landed,
    input  wire                 table_scrub_enable,
    input  wire [         15:0] table_scrub_interval,
    input  wire                 table_scrub_hold,
    output wire [         63:0] table_rd_data,
    output wire                 table_rd_single,
    output wire                 table_rd_double,
    output wire [          7:0] table_rd_syndrome,
    output wire                 table_scrub_result,
    output wire [ADDR_BITS-1:0] table_scrub_addr,
    output wire                 table_scrub_pass,
    output wire                 table_waiting
);

  `include "om_defs.vh"

  localparam QUEUE_DEPTH_BITS = $clog2(OM_ECMP_COMMIT_QUEUE);
  localparam POSTED_DEPTH_BITS = 3;
  localparam ENTRY_BITS = ADDR_BITS + OM_CODE_BITS;
  localparam SYND_BITS = 8;

  reg table_running_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_running_q <= 1'b0;
    else table_running_q <= 1'b1;
  end

  // words are encoded once, on the way into a queue
  wire [OM_CODE_BITS-1:0] table_wr_code;

  om_secded_enc72 u_wr_enc (
      .data(table_wr_data),
      .code(table_wr_code)
  );

  // commit queue, written in the token's own cycle
  wire                      table_commit_push;
  wire                      table_commit_full;
  wire                      table_commit_empty;
  wire                      table_commit_write;
  wire [    ENTRY_BITS-1:0] table_commit_head;
  wire [QUEUE_DEPTH_BITS:0] table_commit_count;
  wire [     ADDR_BITS-1:0] table_commit_addr;
  wire [  OM_CODE_BITS-1:0] table_commit_code;
  wire                      table_scrub_aged;

  assign table_commit_push = table_wr_valid && table_wr_ready && table_wr_commit;
  assign table_commit_write = table_tok && !table_commit_empty;
  assign {table_commit_addr, table_commit_code} = table_commit_head;

  om_fifo #(
      .WIDTH     (ENTRY_BITS),
      .DEPTH_BITS(QUEUE_DEPTH_BITS)
  ) u_commit (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (table_commit_push),
      .push_data({table_wr_addr, table_wr_code}),
      .full     (table_commit_full),
      .pop      (table_commit_write),
      .pop_data (table_commit_head),
      .empty    (table_commit_empty),
      .count    (table_commit_count)
  );

  // posted words, in free cycles in arrival order
  wire                    table_posted_valid;
  wire                    table_posted_full;
  wire [   ADDR_BITS-1:0] table_posted_addr;
  wire [OM_CODE_BITS-1:0] table_posted_code;
  wire                    table_posted_pick;
  wire                    table_posted_land;

  generate
    if (POSTED != 0) begin : g_posted
      wire                       posted_push;
      wire                       posted_empty;
      wire [     ENTRY_BITS-1:0] posted_head;
      wire [POSTED_DEPTH_BITS:0] posted_count;

      assign posted_push = table_wr_valid && table_wr_ready && !table_wr_commit;

      om_fifo #(
          .WIDTH     (ENTRY_BITS),
          .DEPTH_BITS(POSTED_DEPTH_BITS)
      ) u_posted (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (posted_push),
          .push_data({table_wr_addr, table_wr_code}),
          .full     (table_posted_full),
          .pop      (table_posted_land),
          .pop_data (posted_head),
          .empty    (posted_empty),
          .count    (posted_count)
      );

      assign table_posted_valid = !posted_empty;
      assign {table_posted_addr, table_posted_code} = posted_head;

      wire posted_unused = &{1'b0, posted_count};
    end else begin : g_commit_only
      assign table_posted_valid = 1'b0;
      assign table_posted_full  = 1'b1;
      assign table_posted_addr  = {ADDR_BITS{1'b0}};
      assign table_posted_code  = {OM_CODE_BITS{1'b0}};
    end
  endgenerate

  // An aged scrub access closes the port to commits until it is made, so that the queue drains
  // and a free cycle without a commit soon comes.
  assign table_wr_ready = table_running_q &&
      (table_wr_commit ? !table_commit_full && !table_scrub_aged : !table_posted_full);
  assign table_posted_landed = table_posted_land;

  // scrubber
  wire                    table_scrub_req;
  wire                    table_scrub_write;
  wire [   ADDR_BITS-1:0] table_scrub_req_addr;
  wire [   ADDR_BITS-1:0] table_scrub_read_addr;
  wire [   OM_DATA64-1:0] table_scrub_word;
  wire [OM_CODE_BITS-1:0] table_scrub_code;
  wire                    table_scrub_pick;
  wire                    table_scrub_grant;
  wire                    table_scrub_written;

  // A commit to the word after the scrub read, or a posted word to it at the queue head, makes
  // the corrected copy stale. The head counts whether it lands or not.
  assign table_scrub_written =
      (table_commit_write && (table_commit_addr == table_scrub_read_addr)) ||
      (table_posted_valid && (table_posted_addr == table_scrub_read_addr));

  om_dir_scrub #(
      .ADDR_BITS(ADDR_BITS),
      .WORD_BITS(OM_DATA64)
  ) u_scrub (
      .clk                (clk),
      .rst_n              (rst_n),
      .scrub_enable       (table_scrub_enable),
      .scrub_interval     (table_scrub_interval),
      .scrub_req          (table_scrub_req),
      .scrub_req_write    (table_scrub_write),
      .scrub_req_addr     (table_scrub_req_addr),
      .scrub_req_word     (table_scrub_word),
      .scrub_grant        (table_scrub_grant),
      .scrub_read_addr    (table_scrub_read_addr),
      .scrub_result_valid (table_scrub_result),
      .scrub_result_single(table_rd_single),
      .scrub_result_double(table_rd_double),
      .scrub_result_word  (table_rd_data),
      .scrub_write_seen   (table_scrub_written),
      .scrub_write_addr   (table_scrub_read_addr),
      .scrub_pass         (table_scrub_pass)
  );

  om_secded_enc72 u_scrub_enc (
      .data(table_scrub_word),
      .code(table_scrub_code)
  );

  // scrub age, free cycles that updates took from a waiting access
  reg [OM_SCRUB_AGE_BITS-1:0] table_scrub_age_q;

  // An access that is no longer due, because scrubbing was turned off, holds back nothing.
  assign table_scrub_aged = table_scrub_req &&
                            (table_scrub_age_q == OM_SCRUB_AGE[OM_SCRUB_AGE_BITS-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_scrub_age_q <= {OM_SCRUB_AGE_BITS{1'b0}};
    else if (table_scrub_grant) table_scrub_age_q <= {OM_SCRUB_AGE_BITS{1'b0}};
    else if (table_scrub_req && !table_scrub_aged &&
             (table_posted_land || (table_commit_write && !table_read)))
      table_scrub_age_q <= table_scrub_age_q + 1'b1;
  end

  // Write candidate from registered state: sweep, commit, posted head, scrub access. The lookup is
  // the last choice in front of the RAM, because its address arrives late in the cycle.
  wire                    table_slot_free;
  wire                    table_cand_en;
  wire                    table_cand_we;
  wire [   ADDR_BITS-1:0] table_cand_addr;
  wire [OM_CODE_BITS-1:0] table_cand_code;

  assign table_slot_free = !table_sweep_en && !table_commit_write;
  assign table_posted_pick = table_slot_free && table_posted_valid &&
                             !(table_scrub_req && table_scrub_aged);
  assign table_scrub_pick = table_slot_free && table_scrub_req &&
                            (table_scrub_aged || !table_posted_valid) &&
                            (table_scrub_write || !table_scrub_hold);

  assign table_cand_en = table_sweep_en || table_commit_write || table_posted_pick ||
                         table_scrub_pick;
  assign table_cand_we = table_sweep_en || table_commit_write || table_posted_pick ||
                         (table_scrub_pick && table_scrub_write);
  assign table_cand_addr = table_sweep_en ? table_sweep_addr :
                           table_commit_write ? table_commit_addr :
                           table_posted_pick ? table_posted_addr : table_scrub_req_addr;
  assign table_cand_code = table_sweep_en ? {OM_CODE_BITS{1'b0}} :
                           table_commit_write ? table_commit_code :
                           table_posted_pick ? table_posted_code : table_scrub_code;

  assign table_posted_land = table_posted_pick && !table_read;
  assign table_scrub_grant = table_scrub_pick && !table_read;

  // RAM
  wire                    table_ram_en;
  wire                    table_ram_we;
  wire [   ADDR_BITS-1:0] table_ram_addr;
  wire [OM_CODE_BITS-1:0] table_ram_rdata;

  assign table_ram_en   = table_read || table_cand_en;
  assign table_ram_we   = !table_read && table_cand_we;
  assign table_ram_addr = table_read ? table_read_addr : table_cand_addr;

  om_ram_sp #(
      .ADDR_BITS(ADDR_BITS),
      .DATA_BITS(OM_CODE_BITS),
      .HOLD     (0)
  ) u_ram (
      .clk      (clk),
      .ram_en   (table_ram_en),
      .ram_we   (table_ram_we),
      .ram_addr (table_ram_addr),
      .ram_wdata(table_cand_code),
      .ram_rdata(table_ram_rdata)
  );

  // read data: raw word and flips registered, correction applied in the cycle after
  reg table_read_q;
  reg table_scrub_read_q;
  reg table_scrub_read_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_read_q        <= 1'b0;
      table_scrub_read_q  <= 1'b0;
      table_scrub_read_q2 <= 1'b0;
    end else begin
      table_read_q        <= table_ram_en && !table_ram_we;
      table_scrub_read_q  <= table_scrub_grant && !table_scrub_write;
      table_scrub_read_q2 <= table_scrub_read_q;
    end
  end

  wire [OM_DATA64-1:0] table_dec_data;
  wire [SYND_BITS-1:0] table_dec_syndrome;
  reg  [OM_DATA64-1:0] table_raw_q;
  reg  [OM_DATA64-1:0] table_flips_q;
  reg  [SYND_BITS-1:0] table_syndrome_q;

  // the decoder's flags are decoded again from the registered syndrome
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 table_dec_single;
  wire                 table_dec_double;
  /* verilator lint_on UNUSEDSIGNAL */

  om_secded_dec72 u_dec (
      .code    (table_ram_rdata),
      .data    (table_dec_data),
      .single  (table_dec_single),
      .double  (table_dec_double),
      .syndrome(table_dec_syndrome)
  );

  always @(posedge clk) begin
    if (table_read_q) begin
      table_raw_q      <= table_ram_rdata[OM_DATA64-1:0];
      table_flips_q    <= table_dec_data ^ table_ram_rdata[OM_DATA64-1:0];
      table_syndrome_q <= table_dec_syndrome;
    end
  end

  assign table_rd_data = table_raw_q ^ table_flips_q;
  assign table_rd_syndrome = table_syndrome_q;

  om_mem_syndrome u_flags (
      .syndrome_value (table_syndrome_q),
      .syndrome_single(table_rd_single),
      .syndrome_double(table_rd_double)
  );

  assign table_scrub_result = table_scrub_read_q2;
  assign table_scrub_addr = table_scrub_read_addr;
  assign table_waiting = !table_commit_empty || table_posted_valid || table_scrub_req;

  // occupancy that only the checker reads
  wire table_unused = &{1'b0, table_commit_count};

endmodule
