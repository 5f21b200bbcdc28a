module om_mem_scrub #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        scrub_init_done,
    input  wire [                15:0] scrub_interval,
    output wire                        scrub_waiting,
    output wire                        scrub_req_valid,
    output wire                        scrub_req_write,
    output wire [       TILE_BITS-1:0] scrub_req_tile,
    output wire [       WORD_BITS-1:0] scrub_req_word,
    output wire [               287:0] scrub_req_code,
    input  wire                        scrub_grant,
    input  wire [(288<<TILE_BITS)-1:0] scrub_tile_rdata,
    input  wire                        scrub_posted_valid,
    input  wire [       TILE_BITS-1:0] scrub_posted_tile,
    input  wire [       WORD_BITS-1:0] scrub_posted_word,
    input  wire                        scrub_commit_write,
    input  wire [       TILE_BITS-1:0] scrub_commit_tile,
    input  wire [       WORD_BITS-1:0] scrub_commit_word,
    output reg                         scrub_event_valid,
    output reg  [                33:0] scrub_event_info,
    input  wire                        scrub_event_taken,
    output reg                         scrub_pass
);

  `include "om_defs.vh"
  `include "om_regs.vh"

  localparam TILES = 1 << TILE_BITS;
  localparam ADDR_BITS = TILE_BITS + WORD_BITS;

  // read pacing
  reg  [                   15:0] wait_count;
  reg  [          ADDR_BITS-1:0] scan_addr;
  wire                           scrub_on = scrub_init_done & (scrub_interval != 16'd0);
  wire                           read_due = scrub_on & (wait_count >= scrub_interval);

  // write-back buffer
  reg                            wb_valid;
  reg                            wb_dirty;
  reg  [          ADDR_BITS-1:0] wb_addr;
  reg  [       OM_WORD_BITS-1:0] wb_data;

  // read pipeline: issued, data registered, decoded
  reg                            issue_valid_s1;
  reg  [          ADDR_BITS-1:0] addr_s1;
  reg                            dirty_s1;
  reg                            valid_s2;
  reg  [          ADDR_BITS-1:0] addr_s2;
  reg                            dirty_s2;
  reg  [OM_STORED_WORD_BITS-1:0] code_s2;
  reg                            valid_s3;
  reg  [          ADDR_BITS-1:0] addr_s3;
  reg                            dirty_s3;
  reg  [       OM_WORD_BITS-1:0] data_s3;
  reg                            corrected_s3;
  reg                            ue_s3;
  reg  [                    7:0] syndrome_s3;
  reg  [                    1:0] codeword_s3;

  wire                           read_issue = scrub_grant & ~wb_valid;
  wire                           wb_issue = scrub_grant & wb_valid;

  assign scrub_req_valid = wb_valid ? ~wb_dirty : (read_due & ~scrub_event_valid);
  assign scrub_req_write = wb_valid;
  assign scrub_req_tile = wb_valid ? wb_addr[ADDR_BITS-1:WORD_BITS] : scan_addr[ADDR_BITS-1:WORD_BITS];
  assign scrub_req_word = wb_valid ? wb_addr[WORD_BITS-1:0] : scan_addr[WORD_BITS-1:0];

  // A due read counts as waiting while its event is still staged, so that the forced bubble also
  // gives the staged event a cycle free of lookup errors.
  assign scrub_waiting = wb_valid ? ~wb_dirty : read_due;

  // A write after the scrub read makes its write-back stale. The posted head counts whether it
  // lands or not, since a stale mark only costs a write-back.
  function write_hits;
    input [ADDR_BITS-1:0] addr;
    begin
      write_hits = (scrub_posted_valid && (addr == {scrub_posted_tile, scrub_posted_word})) ||
          (scrub_commit_write && (addr == {scrub_commit_tile, scrub_commit_word}));
    end
  endfunction

  // tile data select
  reg [OM_STORED_WORD_BITS-1:0] rdata_s1;
  integer tile;
  always @(*) begin
    rdata_s1 = {OM_STORED_WORD_BITS{1'b0}};
    for (tile = 0; tile < TILES; tile = tile + 1) begin
      if (addr_s1[ADDR_BITS-1:WORD_BITS] == tile[TILE_BITS-1:0]) begin
        rdata_s1 = scrub_tile_rdata[OM_STORED_WORD_BITS*tile+:OM_STORED_WORD_BITS];
      end
    end
  end

  // decode
  wire [OM_WORD_BITS-1:0] data_dec;
  wire                    corrected_dec;
  wire                    ue_dec;
  wire [             7:0] syndrome_dec;
  wire [             1:0] codeword_dec;

  om_mem_ecc u_ecc (
      .ecc_code     (code_s2),
      .ecc_data     (data_dec),
      .ecc_corrected(corrected_dec),
      .ecc_ue       (ue_dec),
      .ecc_syndrome (syndrome_dec),
      .ecc_codeword (codeword_dec)
  );

  // corrected word, encoded again
  genvar k;
  generate
    for (k = 0; k < OM_WORD_CODEWORDS; k = k + 1) begin : g_encode
      om_secded_enc72 u_enc (
          .data(wb_data[OM_DATA64*k+:OM_DATA64]),
          .code(scrub_req_code[OM_CODE_BITS*k+:OM_CODE_BITS])
      );
    end
  endgenerate

  // decision on the decoded word
  wire needs_event = valid_s3 & (corrected_s3 | ue_s3);
  wire needs_wb = valid_s3 & corrected_s3 & ~ue_s3;
  wire event_busy = scrub_event_valid & ~scrub_event_taken;

  // a result that finds its buffer full rewinds the scan to its word and drops the reads behind it
  wire rewind = (needs_event & event_busy) | (needs_wb & wb_valid & ~wb_dirty);
  wire accept = valid_s3 & ~rewind;

  reg [OM_PTR_TILE_BITS-1:0] event_tile;
  reg [OM_PTR_WORD_BITS-1:0] event_word;
  wire [OM_ERR_INFO_BITS-1:0] event_info;

  always @(*) begin
    event_tile = {OM_PTR_TILE_BITS{1'b0}};
    event_word = {OM_PTR_WORD_BITS{1'b0}};
    event_tile[TILE_BITS-1:0] = addr_s3[ADDR_BITS-1:WORD_BITS];
    event_word[WORD_BITS-1:0] = addr_s3[WORD_BITS-1:0];
  end

  assign event_info[OM_ERRI_ADDR_MSB:OM_ERRI_ADDR_LSB] = {
    {(OM_ERRI_ADDR_MSB - OM_ERRI_ADDR_LSB + 1 - OM_PTR_BITS) {1'b0}}, event_tile, event_word
  };
  assign event_info[OM_ERRI_SYND_MSB:OM_ERRI_SYND_LSB] = syndrome_s3;
  assign event_info[OM_ERRI_CW_MSB:OM_ERRI_CW_LSB] = {1'b0, codeword_s3};
  assign event_info[OM_ERRI_SCRUB_BIT] = 1'b1;
  assign event_info[OM_ERRI_KIND_MSB:OM_ERRI_KIND_LSB] =
      ue_s3 ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED;

  // pacing and scan
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= 16'd0;
      scan_addr  <= {ADDR_BITS{1'b0}};
    end else begin
      if (read_issue) begin
        wait_count <= 16'd1;
      end else if (scrub_on && (wait_count != 16'hffff)) begin
        wait_count <= wait_count + 16'd1;
      end
      if (rewind) begin
        scan_addr <= addr_s3;
      end else if (read_issue) begin
        scan_addr <= scan_addr + {{(ADDR_BITS - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // read pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s1 <= 1'b0;
      dirty_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      dirty_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      dirty_s3 <= 1'b0;
    end else begin
      issue_valid_s1 <= read_issue;
      dirty_s1 <= 1'b0;
      valid_s2 <= issue_valid_s1 & ~rewind;
      dirty_s2 <= dirty_s1 | write_hits(addr_s1);
      valid_s3 <= valid_s2 & ~rewind;
      dirty_s3 <= dirty_s2 | write_hits(addr_s2);
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      addr_s1 <= scan_addr;
    end
    if (issue_valid_s1) begin
      addr_s2 <= addr_s1;
      code_s2 <= rdata_s1;
    end
    if (valid_s2) begin
      addr_s3 <= addr_s2;
      data_s3 <= data_dec;
      corrected_s3 <= corrected_dec;
      ue_s3 <= ue_dec;
      syndrome_s3 <= syndrome_dec;
      codeword_s3 <= codeword_dec;
    end
  end

  // write-back buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
      wb_dirty <= 1'b0;
    end else begin
      if (accept && needs_wb) begin
        wb_valid <= 1'b1;
        wb_dirty <= dirty_s3 | write_hits(addr_s3);
      end else if (wb_issue || wb_dirty) begin
        wb_valid <= 1'b0;
        wb_dirty <= 1'b0;
      end else if (wb_valid && write_hits(wb_addr)) begin
        wb_dirty <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept && needs_wb) begin
      wb_addr <= addr_s3;
      wb_data <= data_s3;
    end
  end

  // pass ends with the check of the last word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pass <= 1'b0;
    end else begin
      scrub_pass <= accept & (&addr_s3);
    end
  end

  // error event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_event_valid <= 1'b0;
      scrub_event_info  <= {OM_ERR_INFO_BITS{1'b0}};
    end else begin
      if (accept && needs_event) begin
        scrub_event_valid <= 1'b1;
        scrub_event_info  <= event_info;
      end else if (scrub_event_taken) begin
        scrub_event_valid <= 1'b0;
      end
    end
  end

endmodule
