module om_mem #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [  31:0] mem_req_valid,
    input  wire [ 447:0] mem_req_ptr,
    output wire [8191:0] mem_resp_data,
    output wire [  31:0] mem_resp_ue,
    output wire [  31:0] mem_resp_fault,
    input  wire [   7:0] mem_tok_node,
    input  wire [   7:0] mem_tok_map,
    input  wire          mem_wr_valid,
    output wire          mem_wr_ready,
    input  wire [   2:0] mem_wr_level,
    // bits above the geometry are zero, the command decoder refuses such writes
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   3:0] mem_wr_tile,
    input  wire [   9:0] mem_wr_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 255:0] mem_wr_data,
    input  wire          mem_wr_commit,
    output wire [   7:0] mem_posted_landed,
    input  wire          mem_map_wr_valid,
    output wire          mem_map_wr_ready,
    input  wire [   2:0] mem_map_wr_level,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   3:0] mem_map_wr_tile,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   1:0] mem_map_wr_engine,
    input  wire [  15:0] mem_scrub_interval,
    output wire          mem_init_done,
    output wire          mem_write_waiting,
    output wire [   7:0] mem_scrub_pass,
    output wire [   7:0] mem_err_valid,
    output wire [ 271:0] mem_err_info,
    output wire          mem_cnt_node_word
);

  `include "om_defs.vh"

  // clearing sweep, every tile of every level in parallel
  reg                 sweep_active;
  reg [WORD_BITS-1:0] sweep_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_word   <= {WORD_BITS{1'b0}};
    end else if (sweep_active) begin
      sweep_word <= sweep_word + {{(WORD_BITS - 1) {1'b0}}, 1'b1};
      if (&sweep_word) begin
        sweep_active <= 1'b0;
      end
    end
  end

  assign mem_init_done = ~sweep_active;

  // write intake, check bits made once here for both queues
  wire [OM_STORED_WORD_BITS-1:0] wr_code;
  wire [          OM_LEVELS-1:0] posted_full;
  wire [          OM_LEVELS-1:0] commit_full;
  wire [          OM_LEVELS-1:0] map_full;
  wire [          OM_LEVELS-1:0] level_waiting;
  reg                            cnt_node_word;

  genvar k;
  generate
    for (k = 0; k < OM_WORD_CODEWORDS; k = k + 1) begin : g_encode
      om_secded_enc72 u_enc (
          .data(mem_wr_data[OM_DATA64*k+:OM_DATA64]),
          .code(wr_code[OM_CODE_BITS*k+:OM_CODE_BITS])
      );
    end
  endgenerate

  assign mem_wr_ready = mem_init_done &
      ~(mem_wr_commit ? commit_full[mem_wr_level] : posted_full[mem_wr_level]);
  assign mem_map_wr_ready = ~map_full[mem_map_wr_level];
  assign mem_write_waiting = |level_waiting;

  wire wr_accept = mem_wr_valid & mem_wr_ready;
  wire map_accept = mem_map_wr_valid & mem_map_wr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_node_word <= 1'b0;
    end else begin
      cnt_node_word <= wr_accept;
    end
  end

  assign mem_cnt_node_word = cnt_node_word;

  // levels, request and response slot 8*engine + level
  genvar level;
  genvar engine;
  generate
    for (level = 0; level < OM_LEVELS; level = level + 1) begin : g_level
      wire [             OM_ENGINES-1:0] req_valid;
      wire [ OM_ENGINES*OM_PTR_BITS-1:0] req_ptr;
      wire [OM_ENGINES*OM_WORD_BITS-1:0] resp_data;
      wire [             OM_ENGINES-1:0] resp_ue;
      wire [             OM_ENGINES-1:0] resp_fault;

      for (engine = 0; engine < OM_ENGINES; engine = engine + 1) begin : g_slot
        localparam SLOT = OM_LEVELS * engine + level;
        assign req_valid[engine] = mem_req_valid[SLOT];
        assign req_ptr[OM_PTR_BITS*engine+:OM_PTR_BITS] = mem_req_ptr[OM_PTR_BITS*SLOT+:OM_PTR_BITS];
        assign mem_resp_data[OM_WORD_BITS*SLOT+:OM_WORD_BITS] =
            resp_data[OM_WORD_BITS*engine+:OM_WORD_BITS];
        assign mem_resp_ue[SLOT] = resp_ue[engine];
        assign mem_resp_fault[SLOT] = resp_fault[engine];
      end

      om_mem_level #(
          .TILE_BITS(TILE_BITS),
          .WORD_BITS(WORD_BITS)
      ) u_level (
          .clk                 (clk),
          .rst_n               (rst_n),
          .level_init_done     (mem_init_done),
          .level_sweep         (sweep_active),
          .level_sweep_word    (sweep_word),
          .level_req_valid     (req_valid),
          .level_req_ptr       (req_ptr),
          .level_resp_data     (resp_data),
          .level_resp_ue       (resp_ue),
          .level_resp_fault    (resp_fault),
          .level_tok_node      (mem_tok_node[level]),
          .level_tok_map       (mem_tok_map[level]),
          .level_push_posted   (wr_accept & ~mem_wr_commit & (mem_wr_level == level)),
          .level_push_commit   (wr_accept & mem_wr_commit & (mem_wr_level == level)),
          .level_push_tile     (mem_wr_tile[TILE_BITS-1:0]),
          .level_push_word     (mem_wr_word[WORD_BITS-1:0]),
          .level_push_code     (wr_code),
          .level_posted_full   (posted_full[level]),
          .level_commit_full   (commit_full[level]),
          .level_posted_landed (mem_posted_landed[level]),
          .level_map_push      (map_accept & (mem_map_wr_level == level)),
          .level_map_tile      (mem_map_wr_tile[TILE_BITS-1:0]),
          .level_map_engine    (mem_map_wr_engine),
          .level_map_full      (map_full[level]),
          .level_scrub_interval(mem_scrub_interval),
          .level_write_waiting (level_waiting[level]),
          .level_scrub_pass    (mem_scrub_pass[level]),
          .level_err_valid     (mem_err_valid[level]),
          .level_err_info      (mem_err_info[OM_ERR_INFO_BITS*level+:OM_ERR_INFO_BITS])
      );
    end
  endgenerate

endmodule
