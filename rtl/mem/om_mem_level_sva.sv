// reset is sampled by disable iff as well as by the design flops
/* verilator lint_off SYNCASYNCNET */
module om_mem_level_sva #(
    parameter TILE_BITS = 4,
    parameter POSTED_DEPTH_BITS = 3,
    parameter COMMIT_DEPTH_BITS = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       level_init_done,
    input logic                       level_sweep,
    input logic [                3:0] level_req_valid,
    input logic                       level_tok_node,
    input logic                       level_tok_map,
    input logic                       level_push_posted,
    input logic                       level_push_commit,
    input logic                       level_posted_full,
    input logic                       level_commit_full,
    input logic                       level_posted_landed,
    input logic                       level_map_push,
    input logic                       level_map_full,
    input logic                       posted_empty,
    input logic                       commit_empty,
    input logic                       map_empty,
    input logic [POSTED_DEPTH_BITS:0] posted_count,
    input logic [COMMIT_DEPTH_BITS:0] commit_count,
    input logic                       posted_land,
    input logic                       commit_write,
    input logic [                3:0] fault,
    input logic [ (4<<TILE_BITS)-1:0] read_select,
    input logic [ (1<<TILE_BITS)-1:0] tile_read,
    input logic [ (1<<TILE_BITS)-1:0] tile_commit,
    input logic [ (1<<TILE_BITS)-1:0] tile_posted,
    input logic [ (1<<TILE_BITS)-1:0] tile_scrub,
    input logic                       scrub_req_valid,
    input logic                       scrub_req_write,
    input logic [      TILE_BITS-1:0] scrub_req_tile,
    input logic [      TILE_BITS-1:0] posted_tile,
    input logic                       level_write_waiting
);

  `include "om_defs.vh"

  localparam TILES = 1 << TILE_BITS;
  localparam ENGINES = 4;

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // queue handshakes
  a_posted_push_not_full :
  assert property (level_push_posted |-> !level_posted_full);

  a_commit_push_not_full :
  assert property (level_push_commit |-> !level_commit_full);

  a_map_push_not_full :
  assert property (level_map_push |-> !level_map_full);

  a_posted_land_not_empty :
  assert property (posted_land |-> !posted_empty && level_init_done);

  // a node token must find its commit queued, a map token its reassign
  a_node_token_has_commit :
  assert property (level_tok_node |-> !commit_empty);

  a_map_token_has_reassign :
  assert property (level_tok_map |-> !map_empty);

  a_commit_only_on_token :
  assert property (commit_write |-> level_tok_node);

  // never a tile read and written in one cycle, nor two writes at once
  genvar tile;
  generate
    for (tile = 0; tile < TILES; tile++) begin : g_tile
      wire [ENGINES-1:0] readers;
      for (genvar engine = 0; engine < ENGINES; engine++) begin : g_reader
        assign readers[engine] = read_select[TILES*engine+tile];
      end

      a_one_reader :
      assert property ($onehot0(readers));

      a_one_access :
      assert property ($onehot0(
          {tile_read[tile], tile_commit[tile], tile_posted[tile], tile_scrub[tile]}
      ));

      a_sweep_alone :
      assert property (level_sweep |-> !tile_read[tile] && !tile_commit[tile] && !tile_posted[tile] &&
                       !tile_scrub[tile]);
    end
  endgenerate

  // every request either reads its tile or faults
  generate
    for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
      a_read_or_fault :
      assert property (level_req_valid[engine] |-> ($countones(
          read_select[TILES*engine+:TILES]
      ) + 32'(fault[engine])) == 1);

      a_quiet_without_request :
      assert property (!level_req_valid[engine] |->
                       read_select[TILES*engine+:TILES] == '0 && !fault[engine]);
    end
  endgenerate

  // no write lost or duplicated: queued = pushed - written, one tile write per landing
  logic [31:0] posted_pushed;
  logic [31:0] posted_written;
  logic [31:0] commit_pushed;
  logic [31:0] commit_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_pushed  <= '0;
      posted_written <= '0;
      commit_pushed  <= '0;
      commit_written <= '0;
    end else begin
      posted_pushed  <= posted_pushed + 32'(level_push_posted);
      posted_written <= posted_written + $countones(tile_posted);
      commit_pushed  <= commit_pushed + 32'(level_push_commit);
      commit_written <= commit_written + $countones(tile_commit);
    end
  end

  a_posted_conserved :
  assert property (posted_pushed - posted_written == 32'(posted_count));

  a_commit_conserved :
  assert property (commit_pushed - commit_written == 32'(commit_count));

  a_posted_one_write :
  assert property ($countones(tile_posted) == 32'(posted_land));

  a_commit_one_write :
  assert property ($countones(tile_commit) == 32'(commit_write));

  a_landed_pulse :
  assert property (level_posted_landed == $past(posted_land));

  // scrub writes happen only after init
  a_scrub_after_init :
  assert property ((|tile_scrub) |-> level_init_done);

  // a scrub access that waits for its tile asks for a forced bubble
  a_scrub_request_waits :
  assert property (scrub_req_valid |-> level_write_waiting);

  // A scrub access takes the first cycle in which no lookup reads its tile, no commit writes it
  // and the posted head targets another tile. The posted head can take the tile from a waiting
  // scrub access at most OM_SCRUB_AGE times between two accesses, and then the access goes first.
  logic [7:0] scrub_passed_count;
  wire scrub_tile_free = level_init_done && !tile_read[scrub_req_tile] &&
      !tile_commit[scrub_req_tile];
  wire scrub_passed = scrub_req_valid && tile_posted[scrub_req_tile];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_passed_count <= '0;
    else if (|tile_scrub) scrub_passed_count <= '0;
    else if (scrub_passed) scrub_passed_count <= scrub_passed_count + 8'd1;
  end

  a_scrub_takes_free_tile :
  assert property (scrub_req_valid && scrub_tile_free &&
                   (posted_empty || posted_tile != scrub_req_tile) |-> tile_scrub[scrub_req_tile]);

  a_scrub_passed_at_most_age :
  assert property (scrub_passed |-> scrub_passed_count < 8'(OM_SCRUB_AGE));

  a_scrub_aged_goes_first :
  assert property (scrub_req_valid && scrub_tile_free && scrub_passed_count == 8'(OM_SCRUB_AGE) |->
                   tile_scrub[scrub_req_tile]);

  // The scrub age holds the posted head back only while its scrub access waits, so turning
  // scrubbing off leaves the head free to land.
  a_posted_takes_free_tile :
  assert property (level_init_done && !posted_empty && !scrub_req_valid &&
                   !tile_read[posted_tile] && !tile_commit[posted_tile] |-> posted_land);

  a_scrub_only_own_tile :
  assert property ((|tile_scrub) |-> scrub_req_valid && tile_scrub == TILES'(1) << scrub_req_tile);

  c_scrub_aged :
  cover property (scrub_req_valid && scrub_passed_count == 8'(OM_SCRUB_AGE) && (|tile_scrub) &&
                  !posted_empty && posted_tile == scrub_req_tile);

  c_posted_blocked :
  cover property (!posted_empty && !posted_land);

  c_scrub_write :
  cover property ((|tile_scrub) && scrub_req_write);

endmodule

bind om_mem_level om_mem_level_sva #(
    .TILE_BITS        (TILE_BITS),
    .POSTED_DEPTH_BITS(POSTED_DEPTH_BITS),
    .COMMIT_DEPTH_BITS(COMMIT_DEPTH_BITS)
) u_om_mem_level_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .level_init_done    (level_init_done),
    .level_sweep        (level_sweep),
    .level_req_valid    (level_req_valid),
    .level_tok_node     (level_tok_node),
    .level_tok_map      (level_tok_map),
    .level_push_posted  (level_push_posted),
    .level_push_commit  (level_push_commit),
    .level_posted_full  (level_posted_full),
    .level_commit_full  (level_commit_full),
    .level_posted_landed(level_posted_landed),
    .level_map_push     (level_map_push),
    .level_map_full     (level_map_full),
    .posted_empty       (posted_empty),
    .commit_empty       (commit_empty),
    .map_empty          (map_empty),
    .posted_count       (posted_count),
    .commit_count       (commit_count),
    .posted_land        (posted_land),
    .commit_write       (commit_write),
    .fault              (fault),
    .read_select        (read_select),
    .tile_read          (tile_read),
    .tile_commit        (tile_commit),
    .tile_posted        (tile_posted),
    .tile_scrub         (tile_scrub),
    .scrub_req_valid    (scrub_req_valid),
    .scrub_req_write    (scrub_req_write),
    .scrub_req_tile     (scrub_req_tile),
    .posted_tile        (posted_tile),
    .level_write_waiting(level_write_waiting)
);
