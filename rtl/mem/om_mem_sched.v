module om_mem_sched #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              sched_init_done,
    input  wire [                       3:0] sched_req_valid,
    input  wire [                      55:0] sched_req_ptr,
    input  wire [    (2*(1<<TILE_BITS))-1:0] sched_map,
    input  wire                              sched_tok_node,
    input  wire                              sched_commit_valid,
    input  wire [             TILE_BITS-1:0] sched_commit_tile,
    input  wire                              sched_posted_valid,
    input  wire [             TILE_BITS-1:0] sched_posted_tile,
    input  wire                              sched_scrub_valid,
    input  wire [             TILE_BITS-1:0] sched_scrub_tile,
    output wire [                       3:0] sched_fault,
    output wire [    (4*(1<<TILE_BITS))-1:0] sched_read_select,
    output wire [        (1<<TILE_BITS)-1:0] sched_tile_read,
    output wire [(WORD_BITS<<TILE_BITS)-1:0] sched_tile_read_word,
    output wire [        (1<<TILE_BITS)-1:0] sched_tile_commit,
    output wire [        (1<<TILE_BITS)-1:0] sched_tile_posted_target,
    output wire [        (1<<TILE_BITS)-1:0] sched_tile_posted,
    output wire [        (1<<TILE_BITS)-1:0] sched_tile_scrub,
    output wire                              sched_commit_write,
    output wire                              sched_posted_land,
    output wire                              sched_scrub_grant
);

  `include "om_defs.vh"

  localparam TILES = 1 << TILE_BITS;

  // request decode
  wire [OM_ENGINES-1:0] engine_in_range;
  wire [OM_ENGINES-1:0] read_ok;
  wire [OM_ENGINES*OM_PTR_TILE_BITS-1:0] engine_tile;
  wire [OM_ENGINES*WORD_BITS-1:0] engine_word;

  genvar engine;
  genvar tile;
  generate
    for (engine = 0; engine < OM_ENGINES; engine = engine + 1) begin : g_engine
      wire [OM_PTR_BITS-1:0] ptr = sched_req_ptr[OM_PTR_BITS*engine+:OM_PTR_BITS];
      wire [OM_PTR_TILE_BITS-1:0] ptr_tile = ptr[OM_PTR_BITS-1:OM_PTR_WORD_BITS];
      wire [OM_PTR_WORD_BITS-1:0] ptr_word = ptr[OM_PTR_WORD_BITS-1:0];
      wire tile_ok;
      wire word_ok;

      if (TILE_BITS < OM_PTR_TILE_BITS) begin : g_tile_check
        assign tile_ok = ~|ptr_tile[OM_PTR_TILE_BITS-1:TILE_BITS];
      end else begin : g_tile_full
        assign tile_ok = 1'b1;
      end
      if (WORD_BITS < OM_PTR_WORD_BITS) begin : g_word_check
        assign word_ok = ~|ptr_word[OM_PTR_WORD_BITS-1:WORD_BITS];
      end else begin : g_word_full
        assign word_ok = 1'b1;
      end

      assign engine_in_range[engine] = tile_ok & word_ok;
      assign engine_tile[OM_PTR_TILE_BITS*engine+:OM_PTR_TILE_BITS] = ptr_tile;
      assign engine_word[WORD_BITS*engine+:WORD_BITS] = ptr_word[WORD_BITS-1:0];
    end

    // a tile has one owner, so at most one engine hits it
    for (engine = 0; engine < OM_ENGINES; engine = engine + 1) begin : g_hit_engine
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_hit_tile
        assign sched_read_select[TILES*engine+tile] =
            sched_req_valid[engine] & engine_in_range[engine] &
            (engine_tile[OM_PTR_TILE_BITS*engine+:OM_PTR_TILE_BITS] == tile) &
            (sched_map[2*tile+:2] == engine);
      end
      assign read_ok[engine] = |sched_read_select[TILES*engine+:TILES];
      assign sched_fault[engine] = sched_req_valid[engine] & ~read_ok[engine];
    end

    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      wire [OM_ENGINES-1:0] hit;
      reg [WORD_BITS-1:0] word;
      integer index;

      for (engine = 0; engine < OM_ENGINES; engine = engine + 1) begin : g_collect
        assign hit[engine] = sched_read_select[TILES*engine+tile];
      end

      always @(*) begin
        word = {WORD_BITS{1'b0}};
        for (index = 0; index < OM_ENGINES; index = index + 1) begin
          word = word | ({WORD_BITS{hit[index]}} & engine_word[WORD_BITS*index+:WORD_BITS]);
        end
      end

      assign sched_tile_read[tile] = |hit;
      assign sched_tile_read_word[WORD_BITS*tile+:WORD_BITS] = word;
    end
  endgenerate

  // scrub age, free cycles of the scrub tile that the posted head took
  reg [OM_SCRUB_AGE_BITS-1:0] scrub_age_q;
  wire scrub_aged = scrub_age_q == OM_SCRUB_AGE[OM_SCRUB_AGE_BITS-1:0];
  wire scrub_passed = sched_scrub_valid & sched_tile_posted[sched_scrub_tile];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_age_q <= {OM_SCRUB_AGE_BITS{1'b0}};
    end else if (sched_scrub_grant) begin
      scrub_age_q <= {OM_SCRUB_AGE_BITS{1'b0}};
    end else if (scrub_passed) begin
      scrub_age_q <= scrub_age_q + {{(OM_SCRUB_AGE_BITS - 1) {1'b0}}, 1'b1};
    end
  end

  // Write slots, lookups first, then the commit, then the posted head and the scrubber. Each tile
  // decides its own write, so a lookup's tile decode reaches the RAM through a few gates instead
  // of a choice by the writer's tile and a fan-out back to every tile.
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_slot
      wire posted_here = sched_posted_valid & (sched_posted_tile == tile);
      wire scrub_here = sched_scrub_valid & (sched_scrub_tile == tile);

      // An aged scrub access takes the posted head's place as the tile's target, whether or not
      // the tile is free, which keeps the landing decision off both writers' paths.
      assign sched_tile_posted_target[tile] = posted_here & ~(scrub_here & scrub_aged);

      assign sched_tile_commit[tile] = sched_commit_write & (sched_commit_tile == tile) &
          ~sched_tile_read[tile];
      assign sched_tile_posted[tile] = sched_init_done & sched_tile_posted_target[tile] &
          ~sched_tile_read[tile] & ~sched_tile_commit[tile];
      assign sched_tile_scrub[tile] = sched_init_done & scrub_here & ~sched_tile_read[tile] &
          ~sched_tile_commit[tile] & ~sched_tile_posted_target[tile];
    end
  endgenerate

  assign sched_commit_write = sched_tok_node & sched_commit_valid;
  assign sched_posted_land  = |sched_tile_posted;
  assign sched_scrub_grant  = |sched_tile_scrub;

endmodule
