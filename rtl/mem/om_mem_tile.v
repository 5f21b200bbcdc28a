module om_mem_tile #(
    parameter WORD_BITS = 10
) (
    input  wire                 clk,
    input  wire                 tile_sweep,
    input  wire [WORD_BITS-1:0] tile_sweep_word,
    input  wire                 tile_read,
    input  wire [WORD_BITS-1:0] tile_read_word,
    input  wire                 tile_commit_target,
    input  wire                 tile_commit,
    input  wire [WORD_BITS-1:0] tile_commit_word,
    input  wire [        287:0] tile_commit_code,
    input  wire                 tile_posted_target,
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

  wire ram_en;
  wire ram_we;
  wire [WORD_BITS-1:0] ram_addr;
  wire [OM_STORED_WORD_BITS-1:0] ram_wdata;

  // The write word and code are chosen by the writers' targets alone, which are known early in
  // the cycle. The scheduler gives a tile one access at a time, and a commit or posted target
  // keeps the scrubber off the tile, so the choice is right whenever the tile is written.
  wire [          WORD_BITS-1:0] write_word = tile_commit_target ? tile_commit_word :
                                              tile_posted_target ? tile_posted_word : tile_scrub_word;
  wire [OM_STORED_WORD_BITS-1:0] write_code = tile_commit_target ? tile_commit_code :
                                              tile_posted_target ? tile_posted_code : tile_scrub_code;

  // port mux, the sweep writes zero alone
  assign ram_en = tile_sweep | tile_read | tile_commit | tile_posted | tile_scrub_read | tile_scrub_write;
  assign ram_we = tile_sweep | tile_commit | tile_posted | tile_scrub_write;
  assign ram_addr = tile_sweep ? tile_sweep_word : tile_read ? tile_read_word : write_word;
  assign ram_wdata = tile_sweep ? {OM_STORED_WORD_BITS{1'b0}} : write_code;

  // the crossbar and the scrubber take the data only in the cycle after their read
  om_ram_sp #(
      .ADDR_BITS(WORD_BITS),
      .DATA_BITS(OM_STORED_WORD_BITS),
      .HOLD     (0)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(tile_rdata)
  );

endmodule
