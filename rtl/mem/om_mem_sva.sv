// reset is sampled by disable iff as well as by the design flops
/* verilator lint_off SYNCASYNCNET */
module om_mem_sva #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] mem_req_valid,
    input logic [ 7:0] mem_tok_node,
    input logic [ 7:0] mem_tok_map,
    input logic        mem_wr_valid,
    input logic        mem_wr_ready,
    input logic [ 3:0] mem_wr_tile,
    input logic [ 9:0] mem_wr_word,
    input logic        mem_map_wr_valid,
    input logic [ 3:0] mem_map_wr_tile,
    input logic        mem_init_done,
    input logic [31:0] mem_resp_ue,
    input logic [31:0] mem_resp_fault
);

  `include "om_defs.vh"

  localparam TILES = 1 << TILE_BITS;
  localparam WORDS = 1 << WORD_BITS;

  function automatic logic [OM_ENGINES-1:0] level_requests(input logic [31:0] valid,
                                                           input int level_index);
    for (int engine = 0; engine < OM_ENGINES; engine++) begin
      level_requests[engine] = valid[OM_LEVELS*engine+level_index];
    end
  endfunction

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // intake is closed until the sweep is done
  a_no_lookup_before_init :
  assert property (!mem_init_done |-> mem_req_valid == '0);

  a_no_write_before_init :
  assert property (!mem_init_done |-> !mem_wr_ready);

  // writes and reassigns name words and tiles of the geometry
  a_write_in_range :
  assert property (mem_wr_valid |-> (mem_wr_tile < TILES) && (mem_wr_word < WORDS));

  a_map_in_range :
  assert property (mem_map_wr_valid |-> mem_map_wr_tile < TILES);

  // a fault response never carries an ecc verdict
  a_fault_or_ue :
  assert property ((mem_resp_fault & mem_resp_ue) == '0);

  // a token slot carries no lookup
  genvar level;
  generate
    for (level = 0; level < OM_LEVELS; level++) begin : g_level
      a_node_token_slot_empty :
      assert property (mem_tok_node[level] |-> level_requests(mem_req_valid, level) == '0);

      a_map_token_slot_empty :
      assert property (mem_tok_map[level] |-> level_requests(mem_req_valid, level) == '0);
    end
  endgenerate

endmodule

bind om_mem om_mem_sva #(
    .TILE_BITS(TILE_BITS),
    .WORD_BITS(WORD_BITS)
) u_om_mem_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .mem_req_valid   (mem_req_valid),
    .mem_tok_node    (mem_tok_node),
    .mem_tok_map     (mem_tok_map),
    .mem_wr_valid    (mem_wr_valid),
    .mem_wr_ready    (mem_wr_ready),
    .mem_wr_tile     (mem_wr_tile),
    .mem_wr_word     (mem_wr_word),
    .mem_map_wr_valid(mem_map_wr_valid),
    .mem_map_wr_tile (mem_map_wr_tile),
    .mem_init_done   (mem_init_done),
    .mem_resp_ue     (mem_resp_ue),
    .mem_resp_fault  (mem_resp_fault)
);
