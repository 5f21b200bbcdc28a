module om_mem_level #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10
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
    output reg  [          3:0] level_resp_fault,
    input  wire                 level_tok_node,
    input  wire                 level_tok_map,
    input  wire                 level_push_posted,
    input  wire                 level_push_commit,
    input  wire [TILE_BITS-1:0] level_push_tile,
    input  wire [WORD_BITS-1:0] level_push_word,
    input  wire [        287:0] level_push_code,
    output wire                 level_posted_full,
    output wire                 level_commit_full,
    output reg                  level_posted_landed,
    input  wire                 level_map_push,
    input  wire [TILE_BITS-1:0] level_map_tile,
    input  wire [          1:0] level_map_engine,
    output wire                 level_map_full,
    input  wire [         15:0] level_scrub_interval,
    output wire                 level_write_waiting,
    output wire                 level_scrub_pass,
    output reg                  level_err_valid,
    output reg  [         33:0] level_err_info
);

  `include "om_defs.vh"
  `include "om_regs.vh"

  localparam TILES = 1 << TILE_BITS;
  localparam ENTRY_BITS = TILE_BITS + WORD_BITS + OM_STORED_WORD_BITS;
  localparam MAP_ENTRY_BITS = TILE_BITS + OM_ENGINE_BITS;
  localparam POSTED_DEPTH_BITS = 3;
  localparam [POSTED_DEPTH_BITS:0] POSTED_LAST = (1 << POSTED_DEPTH_BITS) - 1;
  // A level-7 commit waits about 50 cycles for its token to reach the level, so one commit every
  // 4 cycles to one level needs 13 entries.
  localparam COMMIT_DEPTH_BITS = 4;
  localparam [COMMIT_DEPTH_BITS:0] COMMIT_LAST = (1 << COMMIT_DEPTH_BITS) - 1;
  localparam MAP_DEPTH_BITS = 2;

  // write queues
  // occupancy is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POSTED_DEPTH_BITS:0] posted_count;
  wire [COMMIT_DEPTH_BITS:0] commit_count;
  wire [MAP_DEPTH_BITS:0] map_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire posted_empty;
  wire [ENTRY_BITS-1:0] posted_head;
  wire posted_land;
  wire commit_empty;
  wire [ENTRY_BITS-1:0] commit_head;
  wire commit_write;
  wire [ENTRY_BITS-1:0] push_entry = {level_push_tile, level_push_word, level_push_code};

  wire [TILE_BITS-1:0] posted_tile = posted_head[ENTRY_BITS-1-:TILE_BITS];
  wire [WORD_BITS-1:0] posted_word = posted_head[OM_STORED_WORD_BITS+:WORD_BITS];
  wire [OM_STORED_WORD_BITS-1:0] posted_code = posted_head[OM_STORED_WORD_BITS-1:0];
  wire [TILE_BITS-1:0] commit_tile = commit_head[ENTRY_BITS-1-:TILE_BITS];
  wire [WORD_BITS-1:0] commit_word = commit_head[OM_STORED_WORD_BITS+:WORD_BITS];
  wire [OM_STORED_WORD_BITS-1:0] commit_code = commit_head[OM_STORED_WORD_BITS-1:0];

  // The posted head waits in a register of its own, so its tile, word and code reach the tiles
  // straight from flops. The queue behind it holds the rest, and the two keep the depth of
  // 2^POSTED_DEPTH_BITS entries together.
  reg posted_head_valid;
  reg [ENTRY_BITS-1:0] posted_head_entry;
  wire posted_rest_empty;
  wire [ENTRY_BITS-1:0] posted_rest_head;
  wire [POSTED_DEPTH_BITS:0] posted_rest_count;
  // the rest never fills, as the head holds one of the entries
  /* verilator lint_off UNUSEDSIGNAL */
  wire posted_rest_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire posted_head_load = (~posted_head_valid | posted_land) & (~posted_rest_empty | level_push_posted);
  wire posted_bypass = posted_head_load & posted_rest_empty;

  om_fifo #(
      .WIDTH     (ENTRY_BITS),
      .DEPTH_BITS(POSTED_DEPTH_BITS)
  ) u_posted_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (level_push_posted & ~posted_bypass),
      .push_data(push_entry),
      .full     (posted_rest_full),
      .pop      (posted_head_load & ~posted_rest_empty),
      .pop_data (posted_rest_head),
      .empty    (posted_rest_empty),
      .count    (posted_rest_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_head_valid <= 1'b0;
    end else if (posted_head_load | posted_land) begin
      posted_head_valid <= posted_head_load;
    end
  end

  always @(posedge clk) begin
    if (posted_head_load) begin
      posted_head_entry <= posted_rest_empty ? push_entry : posted_rest_head;
    end
  end

  assign posted_head = posted_head_entry;
  assign posted_empty = ~posted_head_valid;
  assign posted_count = posted_rest_count + {{POSTED_DEPTH_BITS{1'b0}}, posted_head_valid};
  assign level_posted_full = posted_head_valid & (posted_rest_count == POSTED_LAST);

  // The commit head waits in a register of its own as well, so the commit's tile reaches the
  // slot decisions from flops. The queue behind it is stored as two halves that move together,
  // because one array of its full size is over the flow's memory limit for an inferred RAM.
  localparam COMMIT_LOW_BITS = ENTRY_BITS / 2;
  localparam COMMIT_HIGH_BITS = ENTRY_BITS - COMMIT_LOW_BITS;

  reg commit_head_valid;
  reg [ENTRY_BITS-1:0] commit_head_entry;
  wire commit_rest_empty;
  wire [ENTRY_BITS-1:0] commit_rest_head;
  wire [COMMIT_DEPTH_BITS:0] commit_rest_count;
  // the rest never fills, and the second half's flags repeat the first's
  /* verilator lint_off UNUSEDSIGNAL */
  wire commit_rest_full;
  wire commit_low_full;
  wire commit_low_empty;
  wire [COMMIT_DEPTH_BITS:0] commit_low_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire commit_head_load = (~commit_head_valid | commit_write) & (~commit_rest_empty | level_push_commit);
  wire commit_bypass = commit_head_load & commit_rest_empty;
  wire commit_rest_push = level_push_commit & ~commit_bypass;
  wire commit_rest_pop = commit_head_load & ~commit_rest_empty;

  om_fifo #(
      .WIDTH     (COMMIT_HIGH_BITS),
      .DEPTH_BITS(COMMIT_DEPTH_BITS)
  ) u_commit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (commit_rest_push),
      .push_data(push_entry[ENTRY_BITS-1:COMMIT_LOW_BITS]),
      .full     (commit_rest_full),
      .pop      (commit_rest_pop),
      .pop_data (commit_rest_head[ENTRY_BITS-1:COMMIT_LOW_BITS]),
      .empty    (commit_rest_empty),
      .count    (commit_rest_count)
  );

  om_fifo #(
      .WIDTH     (COMMIT_LOW_BITS),
      .DEPTH_BITS(COMMIT_DEPTH_BITS)
  ) u_commit_low_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (commit_rest_push),
      .push_data(push_entry[COMMIT_LOW_BITS-1:0]),
      .full     (commit_low_full),
      .pop      (commit_rest_pop),
      .pop_data (commit_rest_head[COMMIT_LOW_BITS-1:0]),
      .empty    (commit_low_empty),
      .count    (commit_low_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_head_valid <= 1'b0;
    end else if (commit_head_load | commit_write) begin
      commit_head_valid <= commit_head_load;
    end
  end

  always @(posedge clk) begin
    if (commit_head_load) begin
      commit_head_entry <= commit_rest_empty ? push_entry : commit_rest_head;
    end
  end

  assign commit_head = commit_head_entry;
  assign commit_empty = ~commit_head_valid;
  assign commit_count = commit_rest_count + {{COMMIT_DEPTH_BITS{1'b0}}, commit_head_valid};
  assign level_commit_full = commit_head_valid & (commit_rest_count == COMMIT_LAST);

  wire scrub_waiting;

  assign level_write_waiting = ~posted_empty | ~commit_empty | scrub_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_posted_landed <= 1'b0;
    end else begin
      level_posted_landed <= posted_land;
    end
  end

  // tile map
  wire                      map_empty;
  wire [MAP_ENTRY_BITS-1:0] map_head;
  wire                      map_apply = level_tok_map & ~map_empty;
  wire [     TILE_BITS-1:0] map_head_tile = map_head[MAP_ENTRY_BITS-1-:TILE_BITS];
  wire [OM_ENGINE_BITS-1:0] map_head_engine = map_head[OM_ENGINE_BITS-1:0];
  reg  [       2*TILES-1:0] map_engine;

  om_fifo #(
      .WIDTH     (MAP_ENTRY_BITS),
      .DEPTH_BITS(MAP_DEPTH_BITS)
  ) u_map_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (level_map_push),
      .push_data({level_map_tile, level_map_engine}),
      .full     (level_map_full),
      .pop      (map_apply),
      .pop_data (map_head),
      .empty    (map_empty),
      .count    (map_count)
  );

  integer tile;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tile = 0; tile < TILES; tile = tile + 1) begin
        map_engine[2*tile+:2] <= tile[1:0];
      end
    end else if (map_apply) begin
      map_engine[2*map_head_tile+:2] <= map_head_engine;
    end
  end

  // scheduling
  wire                           scrub_req_valid;
  wire                           scrub_req_write;
  wire [          TILE_BITS-1:0] scrub_req_tile;
  wire [          WORD_BITS-1:0] scrub_req_word;
  wire [OM_STORED_WORD_BITS-1:0] scrub_req_code;
  wire                           scrub_grant;
  wire [                    3:0] fault;
  wire [   OM_ENGINES*TILES-1:0] read_select;
  wire [              TILES-1:0] tile_read;
  wire [    TILES*WORD_BITS-1:0] tile_read_word;
  wire [              TILES-1:0] tile_commit;
  wire [              TILES-1:0] tile_posted_target;
  wire [              TILES-1:0] tile_posted;
  wire [              TILES-1:0] tile_scrub;

  om_mem_sched #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS)
  ) u_sched (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sched_init_done         (level_init_done),
      .sched_req_valid         (level_req_valid),
      .sched_req_ptr           (level_req_ptr),
      .sched_map               (map_engine),
      .sched_tok_node          (level_tok_node),
      .sched_commit_valid      (~commit_empty),
      .sched_commit_tile       (commit_tile),
      .sched_posted_valid      (~posted_empty),
      .sched_posted_tile       (posted_tile),
      .sched_scrub_valid       (scrub_req_valid),
      .sched_scrub_tile        (scrub_req_tile),
      .sched_fault             (fault),
      .sched_read_select       (read_select),
      .sched_tile_read         (tile_read),
      .sched_tile_read_word    (tile_read_word),
      .sched_tile_commit       (tile_commit),
      .sched_tile_posted_target(tile_posted_target),
      .sched_tile_posted       (tile_posted),
      .sched_tile_scrub        (tile_scrub),
      .sched_commit_write      (commit_write),
      .sched_posted_land       (posted_land),
      .sched_scrub_grant       (scrub_grant)
  );

  // tiles
  wire [OM_STORED_WORD_BITS*TILES-1:0] tile_rdata;

  genvar tile_index;
  generate
    for (tile_index = 0; tile_index < TILES; tile_index = tile_index + 1) begin : g_tile
      wire commit_target = commit_write & (commit_tile == tile_index);

      om_mem_tile #(
          .WORD_BITS(WORD_BITS)
      ) u_tile (
          .clk               (clk),
          .tile_sweep        (level_sweep),
          .tile_sweep_word   (level_sweep_word),
          .tile_read         (tile_read[tile_index]),
          .tile_read_word    (tile_read_word[WORD_BITS*tile_index+:WORD_BITS]),
          .tile_commit_target(commit_target),
          .tile_commit       (tile_commit[tile_index]),
          .tile_commit_word  (commit_word),
          .tile_commit_code  (commit_code),
          .tile_posted_target(tile_posted_target[tile_index]),
          .tile_posted       (tile_posted[tile_index]),
          .tile_posted_word  (posted_word),
          .tile_posted_code  (posted_code),
          .tile_scrub_read   (tile_scrub[tile_index] & ~scrub_req_write),
          .tile_scrub_write  (tile_scrub[tile_index] & scrub_req_write),
          .tile_scrub_word   (scrub_req_word),
          .tile_scrub_code   (scrub_req_code),
          .tile_rdata        (tile_rdata[OM_STORED_WORD_BITS*tile_index+:OM_STORED_WORD_BITS])
      );
    end
  endgenerate

  // request stage to ram data stage
  reg [            OM_ENGINES-1:0] fault_ram;
  reg [      OM_ENGINES*TILES-1:0] select_ram;
  reg [OM_ENGINES*OM_PTR_BITS-1:0] ptr_ram;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_ram  <= {OM_ENGINES{1'b0}};
      select_ram <= {(OM_ENGINES * TILES) {1'b0}};
    end else begin
      fault_ram  <= fault;
      select_ram <= read_select;
    end
  end

  always @(posedge clk) begin
    ptr_ram <= level_req_ptr;
  end

  // crossbar, an engine with no read gets the zero codeword
  reg [OM_ENGINES*OM_STORED_WORD_BITS-1:0] xbar_code;
  integer engine;
  integer index;
  always @(*) begin
    xbar_code = {(OM_ENGINES * OM_STORED_WORD_BITS) {1'b0}};
    for (engine = 0; engine < OM_ENGINES; engine = engine + 1) begin
      for (index = 0; index < TILES; index = index + 1) begin
        xbar_code[OM_STORED_WORD_BITS*engine+:OM_STORED_WORD_BITS] =
            xbar_code[OM_STORED_WORD_BITS*engine+:OM_STORED_WORD_BITS] |
            ({OM_STORED_WORD_BITS{select_ram[TILES*engine+index]}} &
             tile_rdata[OM_STORED_WORD_BITS*index+:OM_STORED_WORD_BITS]);
      end
    end
  end

  // Correction and response. The crossbar's cycle ends with the syndromes and the bits that they
  // flip, and the response cycle applies the flips and decodes the error flags, because the
  // crossbar, the syndromes and the correction together filled the crossbar's cycle.
  localparam CODEWORDS = OM_ENGINES * OM_WORD_CODEWORDS;

  wire [OM_ENGINES*OM_WORD_BITS-1:0] dec_data;
  wire [OM_ENGINES*OM_WORD_BITS-1:0] xbar_data;
  wire [            CODEWORDS*8-1:0] dec_syndrome;

  // the flags are decoded again from the registered syndromes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              CODEWORDS-1:0] dec_single;
  wire [              CODEWORDS-1:0] dec_double;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar engine_index;
  genvar codeword_index;
  generate
    for (
        engine_index = 0; engine_index < OM_ENGINES; engine_index = engine_index + 1
    ) begin : g_engine
      for (
          codeword_index = 0;
          codeword_index < OM_WORD_CODEWORDS;
          codeword_index = codeword_index + 1
      ) begin : g_codeword
        localparam CODEWORD = OM_WORD_CODEWORDS * engine_index + codeword_index;
        localparam CODE_LSB = OM_STORED_WORD_BITS * engine_index + OM_CODE_BITS * codeword_index;
        localparam DATA_LSB = OM_WORD_BITS * engine_index + OM_DATA64 * codeword_index;

        om_secded_dec72 u_dec (
            .code    (xbar_code[CODE_LSB+:OM_CODE_BITS]),
            .data    (dec_data[DATA_LSB+:OM_DATA64]),
            .single  (dec_single[CODEWORD]),
            .double  (dec_double[CODEWORD]),
            .syndrome(dec_syndrome[8*CODEWORD+:8])
        );

        assign xbar_data[DATA_LSB+:OM_DATA64] = xbar_code[CODE_LSB+:OM_DATA64];
      end
    end
  endgenerate

  reg [            CODEWORDS*8-1:0] syndrome_resp;
  reg [OM_ENGINES*OM_WORD_BITS-1:0] raw_resp;
  reg [OM_ENGINES*OM_WORD_BITS-1:0] flip_resp;
  reg [ OM_ENGINES*OM_PTR_BITS-1:0] ptr_resp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_resp_fault <= {OM_ENGINES{1'b0}};
      syndrome_resp    <= {(CODEWORDS * 8) {1'b0}};
    end else begin
      level_resp_fault <= fault_ram;
      syndrome_resp    <= dec_syndrome;
    end
  end

  // The flips are the decoder's data against the raw data, which synthesis reduces to the
  // syndrome match alone. Data and log fields follow the reset syndromes, so they need no reset
  // of their own.
  always @(posedge clk) begin
    raw_resp  <= xbar_data;
    flip_resp <= dec_data ^ xbar_data;
    ptr_resp  <= ptr_ram;
  end

  assign level_resp_data = raw_resp ^ flip_resp;

  wire [ CODEWORDS-1:0] single_resp;
  wire [ CODEWORDS-1:0] double_resp;
  wire [OM_ENGINES-1:0] corrected_resp;

  generate
    for (
        engine_index = 0; engine_index < OM_ENGINES; engine_index = engine_index + 1
    ) begin : g_flags
      for (
          codeword_index = 0;
          codeword_index < OM_WORD_CODEWORDS;
          codeword_index = codeword_index + 1
      ) begin : g_codeword
        localparam CODEWORD = OM_WORD_CODEWORDS * engine_index + codeword_index;

        om_mem_syndrome u_flags (
            .syndrome_value (syndrome_resp[8*CODEWORD+:8]),
            .syndrome_single(single_resp[CODEWORD]),
            .syndrome_double(double_resp[CODEWORD])
        );
      end

      assign level_resp_ue[engine_index] = |double_resp[OM_WORD_CODEWORDS*engine_index+:OM_WORD_CODEWORDS];
      assign corrected_resp[engine_index] = |single_resp[OM_WORD_CODEWORDS*engine_index+:OM_WORD_CODEWORDS];
    end
  endgenerate

  // codeword and syndrome of the lowest uncorrectable codeword, else of the lowest corrected one
  function [9:0] pick_codeword;
    input [OM_WORD_CODEWORDS-1:0] single;
    input [OM_WORD_CODEWORDS-1:0] double;
    input [OM_WORD_CODEWORDS*8-1:0] syndrome;
    integer position;
    begin
      pick_codeword = 10'd0;
      for (position = OM_WORD_CODEWORDS - 1; position >= 0; position = position - 1) begin
        if (single[position] && !(|double))
          pick_codeword = {position[1:0], syndrome[8*position+:8]};
      end
      for (position = OM_WORD_CODEWORDS - 1; position >= 0; position = position - 1) begin
        if (double[position]) pick_codeword = {position[1:0], syndrome[8*position+:8]};
      end
    end
  endfunction

  // one error event per cycle, the lowest engine first, the scrubber when no lookup has one
  wire [OM_ENGINES-1:0] lookup_error = level_resp_fault | level_resp_ue | corrected_resp;
  reg [OM_ERR_INFO_BITS-1:0] lookup_info;
  reg [9:0] picked;

  always @(*) begin
    lookup_info = {OM_ERR_INFO_BITS{1'b0}};
    picked = 10'd0;
    for (engine = OM_ENGINES - 1; engine >= 0; engine = engine - 1) begin
      if (lookup_error[engine]) begin
        picked = pick_codeword(
          single_resp[OM_WORD_CODEWORDS*engine+:OM_WORD_CODEWORDS],
          double_resp[OM_WORD_CODEWORDS*engine+:OM_WORD_CODEWORDS],
          syndrome_resp[8*OM_WORD_CODEWORDS*engine+:8*OM_WORD_CODEWORDS]
        );
        lookup_info = {OM_ERR_INFO_BITS{1'b0}};
        lookup_info[OM_ERRI_ADDR_LSB+:OM_PTR_BITS] = ptr_resp[OM_PTR_BITS*engine+:OM_PTR_BITS];
        if (level_resp_fault[engine]) begin
          lookup_info[OM_ERRI_KIND_MSB:OM_ERRI_KIND_LSB] = OM_ERRK_MAP_FAULT;
        end else begin
          lookup_info[OM_ERRI_SYND_MSB:OM_ERRI_SYND_LSB] = picked[7:0];
          lookup_info[OM_ERRI_CW_MSB:OM_ERRI_CW_LSB] = {1'b0, picked[9:8]};
          lookup_info[OM_ERRI_KIND_MSB:OM_ERRI_KIND_LSB] =
              level_resp_ue[engine] ? OM_ERRK_UNCORRECTABLE : OM_ERRK_CORRECTED;
        end
      end
    end
  end

  wire                        scrub_event_valid;
  wire [OM_ERR_INFO_BITS-1:0] scrub_event_info;
  // Any nonzero syndrome is a corrected or uncorrectable event, which the scrubber's hand-off
  // takes without waiting for the flags' decode.
  wire [      OM_ENGINES-1:0] syndrome_seen;

  generate
    for (
        engine_index = 0; engine_index < OM_ENGINES; engine_index = engine_index + 1
    ) begin : g_seen
      assign syndrome_seen[engine_index] =
          |syndrome_resp[8*OM_WORD_CODEWORDS*engine_index+:8*OM_WORD_CODEWORDS];
    end
  endgenerate

  wire scrub_event_taken = ~|(level_resp_fault | syndrome_seen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_err_valid <= 1'b0;
      level_err_info  <= {OM_ERR_INFO_BITS{1'b0}};
    end else begin
      level_err_valid <= (|lookup_error) | scrub_event_valid;
      level_err_info  <= (|lookup_error) ? lookup_info : scrub_event_info;
    end
  end

  // scrubber
  om_mem_scrub #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS)
  ) u_scrub (
      .clk               (clk),
      .rst_n             (rst_n),
      .scrub_init_done   (level_init_done),
      .scrub_interval    (level_scrub_interval),
      .scrub_waiting     (scrub_waiting),
      .scrub_req_valid   (scrub_req_valid),
      .scrub_req_write   (scrub_req_write),
      .scrub_req_tile    (scrub_req_tile),
      .scrub_req_word    (scrub_req_word),
      .scrub_req_code    (scrub_req_code),
      .scrub_grant       (scrub_grant),
      .scrub_tile_rdata  (tile_rdata),
      .scrub_posted_valid(~posted_empty),
      .scrub_posted_tile (posted_tile),
      .scrub_posted_word (posted_word),
      .scrub_commit_write(commit_write),
      .scrub_commit_tile (commit_tile),
      .scrub_commit_word (commit_word),
      .scrub_event_valid (scrub_event_valid),
      .scrub_event_info  (scrub_event_info),
      .scrub_event_taken (scrub_event_taken),
      .scrub_pass        (level_scrub_pass)
  );

endmodule
