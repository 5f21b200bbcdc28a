module om_mem_sched_formal #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_done,
    input logic [                   3:0] req_valid,
    input logic [                  55:0] req_ptr,
    input logic [(2*(1<<TILE_BITS))-1:0] map,
    input logic                          tok_node,
    input logic                          commit_valid,
    input logic [         TILE_BITS-1:0] commit_tile,
    input logic                          posted_valid,
    input logic [         TILE_BITS-1:0] posted_tile,
    input logic                          scrub_valid,
    input logic [         TILE_BITS-1:0] scrub_tile
);

  `include "om_defs.vh"

  localparam TILES = 1 << TILE_BITS;

  logic [                    3:0] fault;
  logic [        4*TILES-1:0] read_select;
  logic [          TILES-1:0] tile_read;
  logic [(WORD_BITS*TILES)-1:0] tile_read_word;
  logic [          TILES-1:0] tile_commit;
  logic [          TILES-1:0] tile_posted_target;
  logic [          TILES-1:0] tile_posted;
  logic [          TILES-1:0] tile_scrub;
  logic                       commit_write;
  logic                       posted_land;
  logic                       scrub_grant;

  om_mem_sched #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sched_init_done     (init_done),
      .sched_req_valid     (req_valid),
      .sched_req_ptr       (req_ptr),
      .sched_map           (map),
      .sched_tok_node      (tok_node),
      .sched_commit_valid  (commit_valid),
      .sched_commit_tile   (commit_tile),
      .sched_posted_valid  (posted_valid),
      .sched_posted_tile   (posted_tile),
      .sched_scrub_valid   (scrub_valid),
      .sched_scrub_tile    (scrub_tile),
      .sched_fault         (fault),
      .sched_read_select   (read_select),
      .sched_tile_read     (tile_read),
      .sched_tile_read_word(tile_read_word),
      .sched_tile_commit   (tile_commit),
      .sched_tile_posted_target(tile_posted_target),
      .sched_tile_posted   (tile_posted),
      .sched_tile_scrub    (tile_scrub),
      .sched_commit_write  (commit_write),
      .sched_posted_land   (posted_land),
      .sched_scrub_grant   (scrub_grant)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always @(posedge clk) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // free cycles of the scrub tile taken by the posted head since the last scrub access
  logic [7:0] passed;
  wire scrub_passed = scrub_valid && tile_posted[scrub_tile];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) passed <= '0;
    else if (scrub_grant) passed <= '0;
    else if (scrub_passed) passed <= passed + 8'd1;
  end

  wire aged = passed == 8'(OM_SCRUB_AGE);
  wire scrub_free = init_done && !tile_read[scrub_tile] &&
      !(commit_write && commit_tile == scrub_tile);
  wire posted_free = init_done && !tile_read[posted_tile] &&
      !(commit_write && commit_tile == posted_tile);
  wire posted_on_scrub = posted_valid && posted_tile == scrub_tile;

  integer tile;
  integer engine;
  integer readers;

  always_comb begin
    // a token occupies its stage alone, so no engine reads the level in a token's cycle
    assume (!tok_node || req_valid == 4'd0);

    for (tile = 0; tile < TILES; tile = tile + 1) begin
      // no tile is read and written in one cycle, and no tile takes two writes
      assert (!(tile_read[tile] && (tile_commit[tile] || tile_posted[tile] || tile_scrub[tile])));
      assert (2'(tile_commit[tile]) + 2'(tile_posted[tile]) + 2'(tile_scrub[tile]) <= 2'd1);

      // A tile takes its write word and code by the writers' targets alone, so a posted write
      // must find no commit target on its tile, and a scrub access neither a commit nor a posted
      // target. The posted target is the head's tile, unless an aged scrub access holds it.
      if (tile_posted_target[tile]) assert (posted_valid && posted_tile == tile);
      if (tile_posted[tile]) begin
        assert (tile_posted_target[tile]);
        assert (!(commit_write && commit_tile == tile));
      end
      if (tile_scrub[tile]) begin
        assert (scrub_valid && scrub_tile == tile);
        assert (!(commit_write && commit_tile == tile));
        assert (!tile_posted_target[tile]);
      end

      // one reader per tile, the engine the map gives it to
      readers = 0;
      for (engine = 0; engine < 4; engine = engine + 1) begin
        if (read_select[TILES*engine+tile]) begin
          readers = readers + 1;
          assert (map[2*tile+:2] == engine);
        end
      end
      assert (readers <= 1);
    end

    // a token's commit is written in its own cycle, never held back or dropped
    assert (commit_write == (tok_node && commit_valid));
    if (commit_write) assert (tile_commit == (TILES'(1) << commit_tile));

    // a write lands only after the clearing sweep
    if (posted_land || scrub_grant) assert (init_done);

    if (rst_n) begin
      // the posted head passes a waiting scrub access over at most OM_SCRUB_AGE times
      assert (passed <= 8'(OM_SCRUB_AGE));

      // A scrub access takes the first free cycle of its tile that the posted head does not
      // target, and once aged the first free cycle at all. The posted head takes every free
      // cycle of its tile that an aged scrub access does not.
      if (scrub_valid && scrub_free && (aged || !posted_on_scrub)) assert (tile_scrub[scrub_tile]);
      if (posted_valid && posted_free && !(scrub_valid && aged && posted_on_scrub))
        assert (tile_posted[posted_tile]);
      if (scrub_grant && posted_on_scrub) assert (aged);
    end
  end

endmodule
