module om_upd_dec #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10,
    parameter RECORD_BITS = 14,
    parameter BUCKET_BITS = 12,
    parameter GROUP_BITS = 12,
    parameter SLOT_BITS = 14,
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS = 9
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         dec_beat_valid,
    input  wire [255:0] dec_beat_data,
    input  wire [  1:0] dec_beat_resp,
    output wire         dec_beat_pop,
    input  wire [  4:0] dec_cmd_size,
    input  wire         dec_stop,
    input  wire         dec_fetch_quiet,
    input  wire         dec_load,
    input  wire [ 19:0] dec_load_index,
    output wire         mem_wr_valid,
    input  wire         mem_wr_ready,
    output wire [  2:0] mem_wr_level,
    output wire [  3:0] mem_wr_tile,
    output wire [  9:0] mem_wr_word,
    output wire [255:0] mem_wr_data,
    output wire         mem_wr_commit,
    output wire         mem_map_wr_valid,
    input  wire         mem_map_wr_ready,
    output wire [  2:0] mem_map_wr_level,
    output wire [  3:0] mem_map_wr_tile,
    output wire [  1:0] mem_map_wr_engine,
    output wire         dir_rec_wr_valid,
    input  wire         dir_rec_wr_ready,
    output wire [ 13:0] dir_rec_wr_slot,
    output wire [191:0] dir_rec_wr_data,
    output wire         dir_flip_wr_valid,
    input  wire         dir_flip_wr_ready,
    output wire [ 11:0] dir_flip_wr_bucket,
    output wire [ 13:0] dir_flip_wr_d0,
    output wire [ 13:0] dir_flip_wr_d1,
    output wire         dir_flip_wr_last,
    input  wire         dir_flip_busy,
    output wire         spt_wr_valid,
    input  wire         spt_wr_ready,
    output wire         spt_wr_table,
    output wire [ 12:0] spt_wr_index,
    output wire [ 63:0] spt_wr_data,
    output wire         ecmp_grp_wr_valid,
    input  wire         ecmp_grp_wr_ready,
    output wire [ 11:0] ecmp_grp_wr_group,
    output wire [ 63:0] ecmp_grp_wr_data,
    output wire         ecmp_mbr_wr_valid,
    input  wire         ecmp_mbr_wr_ready,
    output wire [ 12:0] ecmp_mbr_wr_word,
    output wire [ 63:0] ecmp_mbr_wr_data,
    output wire         ecmp_mbr_wr_commit,
    output wire         acl_root_wr_valid,
    input  wire         acl_root_wr_ready,
    output wire [  6:0] acl_root_wr_index,
    output wire [ 63:0] acl_root_wr_data,
    output wire         acl_word_wr_valid,
    input  wire         acl_word_wr_ready,
    output wire [  2:0] acl_word_wr_level,
    output wire [  9:0] acl_word_wr_word,
    output wire [255:0] acl_word_wr_data,
    output wire         acl_word_wr_commit,
    output wire         acl_rule_wr_valid,
    input  wire         acl_rule_wr_ready,
    output wire [ 13:0] acl_rule_wr_addr,
    output wire [383:0] acl_rule_wr_data,
    output wire         acl_rule_wr_commit,
    output wire         dec_posted_valid,
    output wire [  2:0] dec_posted_level,
    output wire         dec_member_posted,
    output wire         dec_acl_posted_valid,
    output wire [  2:0] dec_acl_posted_level,
    output wire         dec_rule_posted,
    output wire         dec_tok_push,
    output reg  [ 32:0] dec_tok_mask,
    output wire         dec_tok_multi,
    output wire [  8:0] dec_commit_fire,
    input  wire         seq_room,
    input  wire         seq_flip_pending,
    input  wire         cpl_room,
    output wire         cpl_push,
    output wire [ 63:0] cpl_cookie,
    output wire [ 19:0] cpl_index,
    output wire [  7:0] cpl_code,
    output wire [  7:0] cpl_opcode,
    input  wire         cpl_hold,
    input  wire [  7:0] cpl_hold_code,
    input  wire [  7:0] cpl_hold_opcode,
    input  wire         cpl_error_done,
    output wire         cpl_void_error,
    output wire [ 19:0] dec_cmd_cons,
    output reg          dec_cmd_done,
    output reg          dec_error_detect,
    output reg          dec_halt,
    output reg  [  7:0] dec_halt_code,
    output reg  [  7:0] dec_halt_opcode,
    output wire         dec_idle
);

  `include "om_defs.vh"
  `include "om_cmd.vh"

  localparam [1:0] ST_RUN = 2'd0;
  localparam [1:0] ST_ERR_PUSH = 2'd1;
  localparam [1:0] ST_ERR_WAIT = 2'd2;
  localparam [1:0] AXI_RESP_DECERR = 2'b11;
  localparam [1:0] PHASE_FIRST = 2'd0;
  localparam MASK_BITS = OM_TOK_MASK_BITS;
  localparam MEMBER_WORD_BITS = 64;

  reg [1:0] state_q;
  reg [19:0] ring_mask_q;
  reg [19:0] cons_q;
  reg [19:0] shown_q;
  reg cons_pending_q;
  reg [19:0] cons_next_q;
  reg command_q;
  reg [OM_LEVELS-1:0] node_levels_q;
  reg [1:0] lane_q;
  reg [7:0] err_code_q;
  reg [7:0] err_opcode_q;

  // decode register, filled from the head of the beat FIFO
  wire d_valid;
  wire [OM_BEAT_BITS-1:0] d_data;
  wire [1:0] d_resp;
  wire [19:0] d_index;
  wire d_header;
  wire [7:0] d_opcode;
  wire [7:0] d_code;
  wire d_last;
  wire [2:0] d_level;
  wire [3:0] d_tile;
  wire [9:0] d_word;
  wire d_commit;
  wire [1:0] d_lanes_m1;
  wire [12:0] d_member_word;
  wire [1:0] d_phase;
  wire [13:0] d_rule_addr;
  wire [2:0] d_flip_beat;
  wire [5:0] d_flip_rem;

  wire take;
  wire advance;
  wire flush;

  om_upd_track #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS),
      .RECORD_BITS(RECORD_BITS),
      .GROUP_BITS(GROUP_BITS),
      .SLOT_BITS(SLOT_BITS),
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS(ACL_ROW_BITS)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .track_beat_valid(dec_beat_valid),
      .track_beat_data (dec_beat_data),
      .track_beat_resp (dec_beat_resp),
      .track_beat_pop  (dec_beat_pop),
      .track_take      (take),
      .track_flush     (flush),
      .track_cmd_size  (dec_cmd_size),
      .track_load      (dec_load),
      .track_load_index(dec_load_index),
      .track_advance   (advance),
      .d_valid         (d_valid),
      .d_data          (d_data),
      .d_resp          (d_resp),
      .d_index         (d_index),
      .d_header        (d_header),
      .d_opcode        (d_opcode),
      .d_code          (d_code),
      .d_last          (d_last),
      .d_level         (d_level),
      .d_tile          (d_tile),
      .d_word          (d_word),
      .d_commit        (d_commit),
      .d_lanes_m1      (d_lanes_m1),
      .d_member_word   (d_member_word),
      .d_phase         (d_phase),
      .d_rule_addr     (d_rule_addr),
      .d_flip_beat     (d_flip_beat),
      .d_flip_rem      (d_flip_rem)
  );

  // units behind the decoder
  wire stage_post;
  wire stage_write;
  wire stage_hand;
  wire stage_post_ready;
  wire stage_room;
  wire stage_commit_fire;
  wire stage_idle;
  wire stage_quiet;
  wire map_load;
  wire rec_load;
  wire spt_load;
  wire grp_load;
  wire mbr_load;
  wire map_free;
  wire rec_free;
  wire spt_free;
  wire grp_free;
  wire mbr_free;
  wire map_fire;
  wire rec_fire;
  wire spt_fire;
  wire grp_fire;
  wire mbr_commit_fire;
  wire chan_idle;
  wire flip_start;
  wire flip_beat;
  wire flip_go;
  wire flip_bad;
  wire [7:0] flip_code;
  wire flip_idle;
  wire root_load;
  wire word_load;
  wire row_hold;
  wire row_load;
  wire row_bad;
  wire [7:0] row_code;
  wire root_free;
  wire word_free;
  wire rule_free;
  wire root_fire;
  wire word_commit_fire;
  wire rule_commit_fire;
  wire acl_busy;

  om_upd_stage u_stage (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_post       (stage_post),
      .stage_write      (stage_write),
      .stage_hand       (stage_hand),
      .stage_cut        (flush),
      .stage_level      (d_level),
      .stage_tile       (d_tile),
      .stage_word       (d_word),
      .stage_data       (d_data),
      .stage_post_ready (stage_post_ready),
      .stage_room       (stage_room),
      .stage_commit_fire(stage_commit_fire),
      .stage_idle       (stage_idle),
      .stage_quiet      (stage_quiet),
      .mem_wr_valid     (mem_wr_valid),
      .mem_wr_ready     (mem_wr_ready),
      .mem_wr_level     (mem_wr_level),
      .mem_wr_tile      (mem_wr_tile),
      .mem_wr_word      (mem_wr_word),
      .mem_wr_data      (mem_wr_data),
      .mem_wr_commit    (mem_wr_commit)
  );

  wire [MEMBER_WORD_BITS-1:0] lane_word = d_data[lane_q*MEMBER_WORD_BITS+:MEMBER_WORD_BITS];

  om_upd_chan u_chan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .chan_header         (d_data),
      .chan_map_load       (map_load),
      .chan_rec_load       (rec_load),
      .chan_spt_load       (spt_load),
      .chan_grp_load       (grp_load),
      .chan_mbr_load       (mbr_load),
      .chan_mbr_word       (d_member_word + {11'd0, lane_q}),
      .chan_mbr_data       (lane_word),
      .chan_mbr_commit     (d_commit),
      .chan_map_free       (map_free),
      .chan_rec_free       (rec_free),
      .chan_spt_free       (spt_free),
      .chan_grp_free       (grp_free),
      .chan_mbr_free       (mbr_free),
      .chan_map_fire       (map_fire),
      .chan_rec_fire       (rec_fire),
      .chan_spt_fire       (spt_fire),
      .chan_grp_fire       (grp_fire),
      .chan_mbr_commit_fire(mbr_commit_fire),
      .chan_idle           (chan_idle),
      .mem_map_wr_valid    (mem_map_wr_valid),
      .mem_map_wr_ready    (mem_map_wr_ready),
      .mem_map_wr_level    (mem_map_wr_level),
      .mem_map_wr_tile     (mem_map_wr_tile),
      .mem_map_wr_engine   (mem_map_wr_engine),
      .dir_rec_wr_valid    (dir_rec_wr_valid),
      .dir_rec_wr_ready    (dir_rec_wr_ready),
      .dir_rec_wr_slot     (dir_rec_wr_slot),
      .dir_rec_wr_data     (dir_rec_wr_data),
      .spt_wr_valid        (spt_wr_valid),
      .spt_wr_ready        (spt_wr_ready),
      .spt_wr_table        (spt_wr_table),
      .spt_wr_index        (spt_wr_index),
      .spt_wr_data         (spt_wr_data),
      .ecmp_grp_wr_valid   (ecmp_grp_wr_valid),
      .ecmp_grp_wr_ready   (ecmp_grp_wr_ready),
      .ecmp_grp_wr_group   (ecmp_grp_wr_group),
      .ecmp_grp_wr_data    (ecmp_grp_wr_data),
      .ecmp_mbr_wr_valid   (ecmp_mbr_wr_valid),
      .ecmp_mbr_wr_ready   (ecmp_mbr_wr_ready),
      .ecmp_mbr_wr_word    (ecmp_mbr_wr_word),
      .ecmp_mbr_wr_data    (ecmp_mbr_wr_data),
      .ecmp_mbr_wr_commit  (ecmp_mbr_wr_commit)
  );

  om_upd_flip #(
      .BUCKET_BITS(BUCKET_BITS)
  ) u_flip (
      .clk               (clk),
      .rst_n             (rst_n),
      .flip_start        (flip_start),
      .flip_count        (d_data[OM_FLIP_N_MSB:OM_FLIP_N_LSB]),
      .flip_beat         (flip_beat),
      .flip_data         (d_data),
      .flip_resp         (d_resp),
      .flip_beat_index   (d_flip_beat),
      .flip_rem          (d_flip_rem),
      .flip_go           (flip_go),
      .flip_bad          (flip_bad),
      .flip_code         (flip_code),
      .flip_idle         (flip_idle),
      .dir_flip_wr_valid (dir_flip_wr_valid),
      .dir_flip_wr_ready (dir_flip_wr_ready),
      .dir_flip_wr_bucket(dir_flip_wr_bucket),
      .dir_flip_wr_d0    (dir_flip_wr_d0),
      .dir_flip_wr_d1    (dir_flip_wr_d1),
      .dir_flip_wr_last  (dir_flip_wr_last)
  );

  om_upd_acl u_acl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .acl_data             (d_data),
      .acl_root_load        (root_load),
      .acl_word_load        (word_load),
      .acl_word_level       (d_level),
      .acl_word_addr        (d_word),
      .acl_commit           (d_commit),
      .acl_phase            (d_phase),
      .acl_rule_addr        (d_rule_addr),
      .acl_row_hold         (row_hold),
      .acl_row_load         (row_load),
      .acl_row_bad          (row_bad),
      .acl_row_code         (row_code),
      .acl_root_free        (root_free),
      .acl_word_free        (word_free),
      .acl_rule_free        (rule_free),
      .acl_word_posted      (dec_acl_posted_valid),
      .acl_word_posted_level(dec_acl_posted_level),
      .acl_rule_posted      (dec_rule_posted),
      .acl_root_fire        (root_fire),
      .acl_word_commit_fire (word_commit_fire),
      .acl_rule_commit_fire (rule_commit_fire),
      .acl_busy             (acl_busy),
      .acl_root_wr_valid    (acl_root_wr_valid),
      .acl_root_wr_ready    (acl_root_wr_ready),
      .acl_root_wr_index    (acl_root_wr_index),
      .acl_root_wr_data     (acl_root_wr_data),
      .acl_word_wr_valid    (acl_word_wr_valid),
      .acl_word_wr_ready    (acl_word_wr_ready),
      .acl_word_wr_level    (acl_word_wr_level),
      .acl_word_wr_word     (acl_word_wr_word),
      .acl_word_wr_data     (acl_word_wr_data),
      .acl_word_wr_commit   (acl_word_wr_commit),
      .acl_rule_wr_valid    (acl_rule_wr_valid),
      .acl_rule_wr_ready    (acl_rule_wr_ready),
      .acl_rule_wr_addr     (acl_rule_wr_addr),
      .acl_rule_wr_data     (acl_rule_wr_data),
      .acl_rule_wr_commit   (acl_rule_wr_commit)
  );

  // the beat in the decode register
  wire run = state_q == ST_RUN && !dec_stop;
  wire beat = run && d_valid;
  wire beat_failed = d_resp[1];
  wire [7:0] beat_fail_code = d_resp == AXI_RESP_DECERR ? OM_ERR_DECERR : OM_ERR_SLVERR;
  wire op_node = d_opcode == OM_OP_NODE;
  wire op_flip = d_opcode == OM_OP_FLIP;
  wire op_member = d_opcode == OM_OP_MEMBER;
  wire op_words = d_opcode == OM_OP_ACL_WORDS;
  wire op_rules = d_opcode == OM_OP_RULES;

  // A header starts its command only while no failed completion is held, and its checks were
  // registered with it, so a refused command moves nothing.
  wire header = beat && d_header && !cpl_hold;
  wire header_bad = beat_failed || d_code != OM_ERR_NONE;
  wire header_ok = header && !header_bad;
  wire header_error = header && header_bad;
  wire payload = beat && !d_header;

  // single-beat commands, handed on whole in their header's cycle
  wire one_ready = seq_room && (d_opcode == OM_OP_RECORD ? rec_free :
      d_opcode == OM_OP_ENTRY ? spt_free : d_opcode == OM_OP_REASSIGN ? map_free :
      d_opcode == OM_OP_GROUP ? grp_free : d_opcode == OM_OP_ACL_ROOT ? root_free :
      d_opcode == OM_OP_FENCE ? cpl_room : flip_idle);
  wire one_go = header_ok && d_last && one_ready;
  wire fence_go = one_go && d_opcode == OM_OP_FENCE;
  assign map_load  = one_go && d_opcode == OM_OP_REASSIGN;
  assign rec_load  = one_go && d_opcode == OM_OP_RECORD;
  assign spt_load  = one_go && d_opcode == OM_OP_ENTRY;
  assign grp_load  = one_go && d_opcode == OM_OP_GROUP;
  assign root_load = one_go && d_opcode == OM_OP_ACL_ROOT;
  wire open_go = header_ok && !d_last && (!op_flip || flip_idle);
  assign flip_start = open_go && op_flip;

  // node words: posted to the level's queue, commits into the staging slots
  wire node_beat = payload && op_node && !beat_failed;
  wire [OM_LEVELS-1:0] level_bit = {{(OM_LEVELS - 1) {1'b0}}, 1'b1} << d_level;
  wire [OM_LEVELS-1:0] map_level_bit = {{(OM_LEVELS - 1) {1'b0}}, 1'b1} <<
      d_data[OM_RASG_LEVEL_LSB+:OM_LEVEL_BITS];
  wire [OM_LEVELS-1:0] beat_level_bit = d_commit ? level_bit : {OM_LEVELS{1'b0}};
  wire [OM_LEVELS-1:0] node_levels = node_levels_q | beat_level_bit;
  wire node_hand = d_last && node_levels != 0;
  wire node_go = node_beat && (d_commit ? stage_room : stage_post_ready) &&
      (!node_hand || seq_room);
  assign stage_post  = node_go && !d_commit;
  assign stage_write = node_go && d_commit;
  assign stage_hand  = node_go && node_hand;

  // member words, one lane per cycle
  wire member_beat = payload && op_member && !beat_failed;
  wire member_go = member_beat && mbr_free && (!d_commit || seq_room);
  wire lane_last = lane_q == d_lanes_m1;
  assign mbr_load = member_go;

  // ACL words and rule rows
  wire words_beat = payload && op_words && !beat_failed;
  wire words_go = words_beat && word_free && (!d_commit || seq_room);
  assign word_load = words_go;
  wire rules_beat = payload && op_rules && !beat_failed;
  assign row_hold = rules_beat && d_phase == PHASE_FIRST;
  wire row_error = rules_beat && row_bad;
  wire row_go = rules_beat && d_phase != PHASE_FIRST && !row_bad && rule_free &&
      (!d_commit || seq_room);
  assign row_load = row_go;

  // flip payload, checked whole before its entries go out
  wire flip_payload = payload && op_flip;
  assign flip_beat = flip_payload;
  wire flip_error = flip_payload && d_last && flip_bad;
  assign flip_go = flip_payload && d_last && !flip_bad && !dir_flip_busy && !seq_flip_pending &&
      seq_room;

  wire payload_error = (payload && beat_failed && !op_flip) || row_error || flip_error;
  wire error_now = header_error || payload_error;
  wire [7:0] error_code = header_error ? (beat_failed ? beat_fail_code : d_code) :
      flip_error ? flip_code : beat_failed ? beat_fail_code : row_code;
  wire [7:0] error_opcode = header_error && beat_failed ? 8'd0 : d_opcode;

  assign advance = one_go || open_go || node_go || (member_go && lane_last) || words_go ||
      row_hold || row_go || (flip_payload && !d_last) || flip_go;
  wire done = one_go || flip_go || (d_last && (node_go || (member_go && lane_last) ||
      words_go || row_go));

  // Every write passed on has been taken by its unit. The consumer index that software reads
  // moves only then, so a command behind it has had all its writes taken.
  wire caught_up = stage_quiet && chan_idle && !acl_busy && flip_idle;

  // a completion that failed to write halts the ring before the next command starts
  wire hold_halt = !dec_stop && cpl_hold &&
      (state_q == ST_RUN ? !command_q && caught_up && !cons_pending_q : 1'b1);

  // The error completion waits until no read burst is outstanding, so it is written only after
  // every beat fetched for the ring so far has arrived and been discarded.
  wire error_push = state_q == ST_ERR_PUSH && !dec_stop && !cpl_hold && seq_room && cpl_room &&
      dec_fetch_quiet;

  assign take = run && !hold_halt && (!d_valid || advance);
  assign flush = (state_q == ST_RUN && dec_stop) || error_now || hold_halt;

  // posted writes and commits for the sequencer
  assign dec_posted_valid = stage_post;
  assign dec_posted_level = d_level;
  assign dec_member_posted = member_go && !d_commit;
  assign dec_tok_push = one_go || stage_hand ||
      (member_go && d_commit) || (words_go && d_commit) || (row_go && d_commit) || flip_go ||
      error_push;
  assign dec_tok_multi = stage_hand && (node_levels & (node_levels - 1'b1)) != 0;
  always @(*) begin
    dec_tok_mask = {MASK_BITS{1'b0}};
    if (error_push) dec_tok_mask[OM_TOK_FENCE_BIT] = 1'b1;
    else if (op_node) dec_tok_mask[OM_TOK_NODE_LSB+:OM_LEVELS] = node_levels;
    else if (op_flip) dec_tok_mask[OM_TOK_FLIP_BIT] = 1'b1;
    else if (op_member) dec_tok_mask[OM_TOK_MEMBER_BIT] = 1'b1;
    else if (op_words) dec_tok_mask[OM_TOK_ACL_LEVEL_LSB+:OM_LEVELS] = level_bit;
    else if (op_rules) dec_tok_mask[OM_TOK_ACL_RULE_BIT] = 1'b1;
    else if (d_opcode == OM_OP_REASSIGN) dec_tok_mask[OM_TOK_MAP_LSB+:OM_LEVELS] = map_level_bit;
    else if (d_opcode == OM_OP_RECORD) dec_tok_mask[OM_TOK_RECORD_BIT] = 1'b1;
    else if (d_opcode == OM_OP_ENTRY)
      dec_tok_mask[d_data[OM_ENTW_TABLE_BIT] == OM_ENTW_TABLE_VDEF ? OM_TOK_VDEF_BIT :
          OM_TOK_SPT_BIT] = 1'b1;
    else if (d_opcode == OM_OP_GROUP) dec_tok_mask[OM_TOK_GROUP_BIT] = 1'b1;
    else if (d_opcode == OM_OP_ACL_ROOT) dec_tok_mask[OM_TOK_ACL_ROOT_BIT] = 1'b1;
    else dec_tok_mask[OM_TOK_FENCE_BIT] = 1'b1;
  end
  assign dec_commit_fire = {
    rule_commit_fire,
    word_commit_fire,
    root_fire,
    mbr_commit_fire,
    grp_fire,
    spt_fire,
    rec_fire,
    map_fire,
    stage_commit_fire
  };

  assign cpl_push = fence_go || error_push;
  assign cpl_cookie = error_push ? 64'd0 : d_data[OM_FENCE_COOKIE_MSB:OM_FENCE_COOKIE_LSB];
  assign cpl_index = error_push ? cons_q : d_index;
  assign cpl_code = error_push ? err_code_q : OM_ERR_NONE;
  assign cpl_opcode = error_push ? err_opcode_q : OM_OP_FENCE;
  assign cpl_void_error = hold_halt && state_q == ST_ERR_WAIT;

  // command flow
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_RUN;
      ring_mask_q      <= 20'd0;
      cons_q           <= 20'd0;
      shown_q          <= 20'd0;
      cons_pending_q   <= 1'b0;
      cons_next_q      <= 20'd0;
      command_q        <= 1'b0;
      node_levels_q    <= {OM_LEVELS{1'b0}};
      lane_q           <= 2'd0;
      err_code_q       <= OM_ERR_NONE;
      err_opcode_q     <= 8'd0;
      dec_cmd_done     <= 1'b0;
      dec_error_detect <= 1'b0;
      dec_halt         <= 1'b0;
      dec_halt_code    <= OM_ERR_NONE;
      dec_halt_opcode  <= 8'd0;
    end else begin
      ring_mask_q      <= ~({20{1'b1}} << dec_cmd_size);
      dec_cmd_done     <= done;
      dec_error_detect <= error_now;
      dec_halt         <= 1'b0;

      if (hold_halt) begin
        dec_halt        <= 1'b1;
        dec_halt_code   <= cpl_hold_code;
        dec_halt_opcode <= cpl_hold_opcode;
      end

      // the consumer index follows a command one cycle after its last beat, once its writes have
      // had a cycle to reach ready units
      cons_pending_q <= done && !dec_load;
      cons_next_q    <= (d_index + 20'd1) & ring_mask_q;
      if (cons_pending_q && !dec_load) cons_q <= cons_next_q;

      if (open_go) command_q <= 1'b1;
      else if (done || flush) command_q <= 1'b0;

      if (open_go || done || flush) node_levels_q <= {OM_LEVELS{1'b0}};
      else if (node_go) node_levels_q <= node_levels;

      if (flush || (member_go && lane_last)) lane_q <= 2'd0;
      else if (member_go) lane_q <= lane_q + 2'd1;

      if (error_now) begin
        err_code_q   <= error_code;
        err_opcode_q <= error_opcode;
      end

      if (dec_load) shown_q <= dec_load_index;
      else if (caught_up) shown_q <= cons_q;

      if (dec_load) begin
        cons_q  <= dec_load_index;
        state_q <= ST_RUN;
      end else if (hold_halt) begin
        state_q <= ST_RUN;
      end else begin
        case (state_q)
          ST_RUN:  if (error_now) state_q <= ST_ERR_PUSH;
          ST_ERR_PUSH: begin
            if (dec_stop) state_q <= ST_RUN;
            else if (error_push) state_q <= ST_ERR_WAIT;
          end
          // The error completion waits behind earlier completions and the drain of its own
          // token, and the ring halts once it is written.
          ST_ERR_WAIT: begin
            if (cpl_error_done) begin
              dec_halt        <= 1'b1;
              dec_halt_code   <= err_code_q;
              dec_halt_opcode <= err_opcode_q;
              state_q         <= ST_RUN;
            end
          end
          default: state_q <= ST_RUN;
        endcase
      end
    end
  end

  assign dec_cmd_cons = shown_q;
  assign dec_idle = state_q == ST_RUN && !d_valid && !command_q && stage_idle && chan_idle &&
      flip_idle && !acl_busy;

endmodule
