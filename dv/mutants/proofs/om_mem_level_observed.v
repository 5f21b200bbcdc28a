module om_mem_level_observed #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 8
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 level_init_done,
    input  wire                 level_sweep,
    input  wire [WORD_BITS-1:0] level_sweep_word,
    input  wire [          3:0] level_req_valid,
    input  wire [         55:0] level_req_ptr,
    output wire [       1023:0] level_resp_data,
    output wire [          3:0] level_resp_ue,
    output wire [          3:0] level_resp_fault,
    input  wire                 level_tok_node,
    input  wire                 level_tok_map,
    input  wire                 level_push_posted,
    input  wire                 level_push_commit,
    input  wire [TILE_BITS-1:0] level_push_tile,
    input  wire [WORD_BITS-1:0] level_push_word,
    input  wire [        287:0] level_push_code,
    output wire                 level_posted_full,
    output wire                 level_commit_full,
    output wire                 level_posted_landed,
    input  wire                 level_map_push,
    input  wire [TILE_BITS-1:0] level_map_tile,
    input  wire [          1:0] level_map_engine,
    output wire                 level_map_full,
    input  wire [         15:0] level_scrub_interval,
    output wire                 level_write_waiting,
    output wire [         33:0] level_err_observed
);

  wire        err_valid;
  wire [32:0] err_info;

  om_mem_level #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS)
  ) u_level (
      .clk                 (clk),
      .rst_n               (rst_n),
      .level_init_done     (level_init_done),
      .level_sweep         (level_sweep),
      .level_sweep_word    (level_sweep_word),
      .level_req_valid     (level_req_valid),
      .level_req_ptr       (level_req_ptr),
      .level_resp_data     (level_resp_data),
      .level_resp_ue       (level_resp_ue),
      .level_resp_fault    (level_resp_fault),
      .level_tok_node      (level_tok_node),
      .level_tok_map       (level_tok_map),
      .level_push_posted   (level_push_posted),
      .level_push_commit   (level_push_commit),
      .level_push_tile     (level_push_tile),
      .level_push_word     (level_push_word),
      .level_push_code     (level_push_code),
      .level_posted_full   (level_posted_full),
      .level_commit_full   (level_commit_full),
      .level_posted_landed (level_posted_landed),
      .level_map_push      (level_map_push),
      .level_map_tile      (level_map_tile),
      .level_map_engine    (level_map_engine),
      .level_map_full      (level_map_full),
      .level_scrub_interval(level_scrub_interval),
      .level_write_waiting (level_write_waiting),
      .level_err_valid     (err_valid),
      .level_err_info      (err_info)
  );

  // the error log takes the info field only with valid, so that is all that is compared
  assign level_err_observed = {err_valid, err_info & {33{err_valid}}};

endmodule
