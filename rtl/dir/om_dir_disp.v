module om_dir_disp #(
    parameter BUCKET_BITS = 12
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   disp_init_done,
    input  wire                   disp_sweep_en,
    input  wire [BUCKET_BITS-1:0] disp_sweep_addr,
    input  wire                   disp_rd_en,
    input  wire [BUCKET_BITS-1:0] disp_rd_bucket,
    output wire [           71:0] disp_rd_code,
    output wire                   disp_rd_bank,
    input  wire                   disp_tok_flip,
    output wire                   disp_active_bank,
    input  wire                   disp_flip_valid,
    output wire                   disp_flip_ready,
    input  wire [           11:0] disp_flip_bucket,
    input  wire [           13:0] disp_flip_d0,
    input  wire [           13:0] disp_flip_d1,
    input  wire                   disp_flip_last,
    output wire                   disp_flip_staged,
    output wire                   disp_flip_busy,
    output wire [            5:0] disp_flip_count,
    input  wire                   disp_scrub_en,
    input  wire                   disp_scrub_we,
    input  wire                   disp_scrub_bank,
    input  wire [BUCKET_BITS-1:0] disp_scrub_bucket,
    input  wire [           71:0] disp_scrub_code,
    output wire                   disp_wr_busy,
    output wire [  BUCKET_BITS:0] disp_wr_addr
);

  `include "om_defs.vh"

  localparam ENTRY_BITS = BUCKET_BITS + OM_DISP_DATA_BITS;
  localparam BUF_BITS = 5;
  localparam COUNT_BITS = BUF_BITS + 1;

  localparam [2:0] FLIP_IDLE = 3'd0;
  localparam [2:0] FLIP_LOAD = 3'd1;
  localparam [2:0] FLIP_LAST = 3'd2;
  localparam [2:0] FLIP_STAGED = 3'd3;
  localparam [2:0] FLIP_COPY = 3'd4;
  localparam [2:0] FLIP_DRAIN = 3'd5;

  reg                     disp_active_q;
  reg  [             2:0] disp_state_q;
  reg  [  COUNT_BITS-1:0] disp_count_q;
  reg  [    BUF_BITS-1:0] disp_copy_index_q;
  reg                     disp_copy_read_q;
  reg                     disp_wr_valid_q;
  reg  [  ENTRY_BITS-1:0] disp_wr_entry_q;
  reg                     disp_rd_bank_q;

  wire                    disp_accept;
  wire                    disp_copy_read;
  wire [  ENTRY_BITS-1:0] disp_flip_entry;
  wire [  ENTRY_BITS-1:0] disp_buf_rdata;
  wire [   OM_DATA64-1:0] disp_wr_data;
  wire [OM_CODE_BITS-1:0] disp_wr_code;
  wire [ BUCKET_BITS-1:0] disp_wr_bucket;
  wire [OM_CODE_BITS-1:0] disp_bank_rdata   [0:1];

  assign disp_flip_ready = disp_init_done &&
                           ((disp_state_q == FLIP_IDLE) || (disp_state_q == FLIP_LOAD));
  assign disp_accept = disp_flip_valid && disp_flip_ready;
  assign disp_copy_read = (disp_state_q == FLIP_COPY);
  assign disp_flip_entry = {disp_flip_bucket[BUCKET_BITS-1:0], disp_flip_d0, disp_flip_d1};

  // flip sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_active_q <= 1'b0;
      disp_state_q <= FLIP_IDLE;
      disp_count_q <= {COUNT_BITS{1'b0}};
      disp_copy_index_q <= {BUF_BITS{1'b0}};
      disp_copy_read_q <= 1'b0;
      disp_wr_valid_q <= 1'b0;
    end else begin
      if (disp_tok_flip) disp_active_q <= !disp_active_q;
      disp_copy_read_q <= disp_copy_read;
      disp_wr_valid_q  <= disp_accept || disp_copy_read_q;
      case (disp_state_q)
        FLIP_IDLE, FLIP_LOAD: begin
          if (disp_accept) begin
            disp_count_q <= disp_count_q + 1'b1;
            disp_state_q <= disp_flip_last ? FLIP_LAST : FLIP_LOAD;
          end
        end
        FLIP_LAST: disp_state_q <= FLIP_STAGED;
        FLIP_STAGED: begin
          if (disp_tok_flip) begin
            disp_copy_index_q <= {BUF_BITS{1'b0}};
            disp_state_q <= FLIP_COPY;
          end
        end
        FLIP_COPY: begin
          disp_copy_index_q <= disp_copy_index_q + 1'b1;
          if ({1'b0, disp_copy_index_q} == disp_count_q - 1'b1) disp_state_q <= FLIP_DRAIN;
        end
        FLIP_DRAIN: begin
          if (!disp_copy_read_q) begin
            disp_count_q <= {COUNT_BITS{1'b0}};
            disp_state_q <= FLIP_IDLE;
          end
        end
        default:   disp_state_q <= FLIP_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (disp_accept) disp_wr_entry_q <= disp_flip_entry;
    else if (disp_copy_read_q) disp_wr_entry_q <= disp_buf_rdata;
  end

  assign disp_flip_staged = (disp_state_q == FLIP_STAGED);
  assign disp_flip_busy   = (disp_state_q != FLIP_IDLE);
  assign disp_flip_count  = disp_count_q;
  assign disp_active_bank = disp_active_q;

  // entries kept for the copy after the toggle
  om_ram_dp #(
      .ADDR_BITS(BUF_BITS),
      .DATA_BITS(ENTRY_BITS)
  ) u_flip_buf (
      .clk        (clk),
      .ram_rd_en  (disp_copy_read),
      .ram_rd_addr(disp_copy_index_q),
      .ram_rdata  (disp_buf_rdata),
      .ram_wr_en  (disp_accept),
      .ram_wr_addr(disp_count_q[BUF_BITS-1:0]),
      .ram_wdata  (disp_flip_entry)
  );

  // bank write data
  assign disp_wr_bucket = disp_wr_entry_q[ENTRY_BITS-1:OM_DISP_DATA_BITS];
  assign disp_wr_data = {
    {(OM_DATA64 - OM_DISP_DATA_BITS) {1'b0}}, disp_wr_entry_q[OM_DISP_DATA_BITS-1:0]
  };

  om_secded_enc72 u_enc (
      .data(disp_wr_data),
      .code(disp_wr_code)
  );

  // lookups read the active bank, writes go to the other one
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      localparam [0:0] BANK = b;
      wire bank_active = (disp_active_q == BANK);
      wire bank_scrub = disp_scrub_en && (disp_scrub_bank == BANK);
      wire bank_read = (disp_rd_en && bank_active) || (bank_scrub && !disp_scrub_we);
      wire bank_write = disp_sweep_en || (disp_wr_valid_q && !bank_active) ||
                        (bank_scrub && disp_scrub_we);
      wire [BUCKET_BITS-1:0] bank_addr = disp_sweep_en ? disp_sweep_addr :
                                         bank_scrub ? disp_scrub_bucket :
                                         bank_active ? disp_rd_bucket : disp_wr_bucket;
      wire [OM_CODE_BITS-1:0] bank_wdata = disp_sweep_en ? {OM_CODE_BITS{1'b0}} :
                                           bank_scrub ? disp_scrub_code : disp_wr_code;

      om_ram_sp #(
          .ADDR_BITS(BUCKET_BITS),
          .DATA_BITS(OM_CODE_BITS)
      ) u_ram (
          .clk      (clk),
          .ram_en   (bank_read || bank_write),
          .ram_we   (bank_write),
          .ram_addr (bank_addr),
          .ram_wdata(bank_wdata),
          .ram_rdata(disp_bank_rdata[b])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) disp_rd_bank_q <= 1'b0;
    else if (disp_rd_en) disp_rd_bank_q <= disp_active_q;
    else if (disp_scrub_en && !disp_scrub_we) disp_rd_bank_q <= disp_scrub_bank;
  end

  // flip writes, which make a scrub copy of the same word stale
  assign disp_wr_busy = disp_wr_valid_q;
  assign disp_wr_addr = {!disp_active_q, disp_wr_bucket};

  // bucket bits above the geometry
  wire disp_unused = &{1'b0, disp_flip_bucket};

  assign disp_rd_bank = disp_rd_bank_q;
  assign disp_rd_code = disp_bank_rdata[disp_rd_bank_q];

endmodule
