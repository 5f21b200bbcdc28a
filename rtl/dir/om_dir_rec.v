module om_dir_rec #(
    parameter RECORD_BITS = 14,
    parameter BANK_BITS   = 3
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             rec_sweep_en,
    input  wire [RECORD_BITS-BANK_BITS-1:0] rec_sweep_row,
    input  wire                             rec_rd_en,
    input  wire [          RECORD_BITS-1:0] rec_rd_slot,
    output wire [                    215:0] rec_rd_code,
    input  wire                             rec_wr_en,
    input  wire [          RECORD_BITS-1:0] rec_wr_slot,
    input  wire [                    215:0] rec_wr_code,
    input  wire                             rec_scrub_en,
    input  wire                             rec_scrub_we,
    input  wire [          RECORD_BITS-1:0] rec_scrub_slot,
    input  wire [                    215:0] rec_scrub_code
);

  `include "om_defs.vh"

  localparam BANKS = 1 << BANK_BITS;
  localparam ROW_BITS = RECORD_BITS - BANK_BITS;

  reg  [         BANK_BITS-1:0] rec_rd_bank_q;
  wire [OM_REC_STORED_BITS-1:0] rec_bank_rdata[0:BANKS-1];

  // banks interleaved on the low slot bits so that the sweep clears all of them at once
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_BITS-1:0] BANK = b;
      wire bank_scrub = rec_scrub_en && (rec_scrub_slot[BANK_BITS-1:0] == BANK);
      wire bank_read = (rec_rd_en && (rec_rd_slot[BANK_BITS-1:0] == BANK)) ||
                       (bank_scrub && !rec_scrub_we);
      wire bank_commit = rec_wr_en && (rec_wr_slot[BANK_BITS-1:0] == BANK);
      wire bank_write = rec_sweep_en || bank_commit || (bank_scrub && rec_scrub_we);
      wire [ROW_BITS-1:0] bank_row = rec_sweep_en ? rec_sweep_row :
                                     bank_commit ? rec_wr_slot[RECORD_BITS-1:BANK_BITS] :
                                     bank_scrub ? rec_scrub_slot[RECORD_BITS-1:BANK_BITS] :
                                     rec_rd_slot[RECORD_BITS-1:BANK_BITS];
      wire [OM_REC_STORED_BITS-1:0] bank_wdata = rec_sweep_en ? {OM_REC_STORED_BITS{1'b0}} :
                                                 bank_commit ? rec_wr_code : rec_scrub_code;

      om_ram_sp #(
          .ADDR_BITS(ROW_BITS),
          .DATA_BITS(OM_REC_STORED_BITS)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bank_read || bank_write),
          .ram_we   (bank_write),
          .ram_addr (bank_row),
          .ram_wdata(bank_wdata),
          .ram_rdata(rec_bank_rdata[b])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_rd_bank_q <= {BANK_BITS{1'b0}};
    else if (rec_rd_en) rec_rd_bank_q <= rec_rd_slot[BANK_BITS-1:0];
    else if (rec_scrub_en && !rec_scrub_we) rec_rd_bank_q <= rec_scrub_slot[BANK_BITS-1:0];
  end

  assign rec_rd_code = rec_bank_rdata[rec_rd_bank_q];

endmodule
