module om_mem_tile #(
    parameter WORD_BITS = 10
) (
    input  wire                 clk,
    input  wire                 tile_sweep,
    input  wire [WORD_BITS-1:0] tile_sweep_word,
    input  wire                 tile_read,
    input  wire [WORD_BITS-1:0] tile_read_word,
    input  wire                 tile_commit,
    input  wire [WORD_BITS-1:0] tile_commit_word,
    input  wire [        287:0] tile_commit_code,
    input  wire                 tile_posted,
    input  wire [WORD_BITS-1:0] tile_posted_word,
    input  wire [        287:0] tile_posted_code,
    input  wire                 tile_scrub_read,
    input  wire                 tile_scrub_write,
    input  wire [WORD_BITS-1:0] tile_scrub_word,
    input  wire [        287:0] tile_scrub_code,
    output wire [        287:0] tile_rdata
);

  `include "om_defs.vh"

  reg                           ram_en;
  reg                           ram_we;
  reg [          WORD_BITS-1:0] ram_addr;
  reg [OM_STORED_WORD_BITS-1:0] ram_wdata;

  // port mux, the scheduler never enables two sources at once
  always @(*) begin
    ram_en = 1'b1;
    ram_we = 1'b1;
    ram_addr = tile_sweep_word;
    ram_wdata = {OM_STORED_WORD_BITS{1'b0}};
    if (tile_sweep) begin
      ram_addr = tile_sweep_word;
    end else if (tile_read) begin
      ram_we   = 1'b0;
      ram_addr = tile_read_word;
    end else if (tile_commit) begin
      ram_addr  = tile_commit_word;
      ram_wdata = tile_commit_code;
    end else if (tile_posted) begin
      ram_addr  = tile_posted_word;
      ram_wdata = tile_posted_code;
    end else if (tile_scrub_read || tile_scrub_write) begin
      ram_we    = tile_scrub_write;
      ram_addr  = tile_scrub_word;
      ram_wdata = tile_scrub_code;
    end else begin
      ram_en = 1'b0;
      ram_we = 1'b0;
    end
  end

  om_ram_sp #(
      .ADDR_BITS(WORD_BITS),
      .DATA_BITS(OM_STORED_WORD_BITS)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(tile_rdata)
  );

endmodule
