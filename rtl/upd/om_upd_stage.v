module om_upd_stage (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         stage_post,
    input  wire         stage_write,
    input  wire         stage_hand,
    input  wire         stage_cut,
    input  wire [  2:0] stage_level,
    input  wire [  3:0] stage_tile,
    input  wire [  9:0] stage_word,
    input  wire [255:0] stage_data,
    output wire         stage_post_ready,
    output wire         stage_room,
    output wire         stage_commit_fire,
    output wire         stage_idle,
    output wire         stage_quiet,
    output wire         mem_wr_valid,
    input  wire         mem_wr_ready,
    output wire [  2:0] mem_wr_level,
    output wire [  3:0] mem_wr_tile,
    output wire [  9:0] mem_wr_word,
    output wire [255:0] mem_wr_data,
    output wire         mem_wr_commit
);

  `include "om_cmd.vh"

  localparam SLOT_BITS = 3;
  localparam SLOTS = 1 << SLOT_BITS;
  localparam POST_BITS = 2;
  localparam POSTS = 1 << POST_BITS;
  localparam EPOCH_BITS = 5;
  localparam ADDR_BITS = 3 + 4 + 10;
  localparam WORD_BITS = ADDR_BITS + OM_BEAT_BITS;
  localparam ENTRY_BITS = EPOCH_BITS + WORD_BITS;
  localparam [SLOT_BITS:0] SLOTS_FULL = SLOTS;
  localparam [POST_BITS:0] POSTS_FULL = POSTS;

  // Each word carries the number of commands handed on before it. A command's posted words and
  // its commit targets share that number, and the memory takes a word of an earlier command
  // first, so it sees each command's posted words, then its commits, in ring order.
  reg [EPOCH_BITS-1:0] epoch_q;

  // Commit targets wait here from their beat to the memory's commit queue. Those behind the
  // handed pointer belong to the command being decoded and are dropped when it is cut.
  reg [ENTRY_BITS-1:0] slot_q[0:SLOTS-1];
  reg [SLOT_BITS:0] write_q;
  reg [SLOT_BITS:0] handed_q;
  reg [SLOT_BITS:0] read_q;

  // posted words on their way to the memory
  reg [ENTRY_BITS-1:0] post_q[0:POSTS-1];
  reg [POST_BITS:0] post_write_q;
  reg [POST_BITS:0] post_read_q;

  // channel to om_mem
  reg valid_q;
  reg [2:0] level_q;
  reg [3:0] tile_q;
  reg [9:0] word_q;
  reg [OM_BEAT_BITS-1:0] data_q;
  reg commit_q;

  wire free = !valid_q || mem_wr_ready;
  wire [SLOT_BITS:0] used = write_q - read_q;
  wire [ENTRY_BITS-1:0] slot_head = slot_q[read_q[SLOT_BITS-1:0]];
  wire [ENTRY_BITS-1:0] post_head = post_q[post_read_q[POST_BITS-1:0]];
  wire handed_waiting = read_q != handed_q;
  wire post_waiting = post_read_q != post_write_q;
  wire [EPOCH_BITS-1:0] epoch_gap = post_head[ENTRY_BITS-1-:EPOCH_BITS] -
      slot_head[ENTRY_BITS-1-:EPOCH_BITS];
  wire commit_older = epoch_gap != 0 && !epoch_gap[EPOCH_BITS-1];
  wire send_commit = free && handed_waiting && (!post_waiting || commit_older);
  wire send_post = free && post_waiting && !send_commit;
  wire [ENTRY_BITS-1:0] entry_in = {epoch_q, stage_level, stage_tile, stage_word, stage_data};

  always @(posedge clk) begin
    if (stage_write) slot_q[write_q[SLOT_BITS-1:0]] <= entry_in;
    if (stage_post) post_q[post_write_q[POST_BITS-1:0]] <= entry_in;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q      <= {EPOCH_BITS{1'b0}};
      write_q      <= {(SLOT_BITS + 1) {1'b0}};
      handed_q     <= {(SLOT_BITS + 1) {1'b0}};
      read_q       <= {(SLOT_BITS + 1) {1'b0}};
      post_write_q <= {(POST_BITS + 1) {1'b0}};
      post_read_q  <= {(POST_BITS + 1) {1'b0}};
    end else begin
      if (stage_cut) write_q <= handed_q;
      else if (stage_write) write_q <= write_q + 1'b1;
      if (stage_hand) begin
        handed_q <= write_q + {{SLOT_BITS{1'b0}}, stage_write};
        epoch_q  <= epoch_q + 1'b1;
      end
      if (send_commit) read_q <= read_q + 1'b1;
      if (stage_post) post_write_q <= post_write_q + 1'b1;
      if (send_post) post_read_q <= post_read_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      level_q  <= 3'd0;
      tile_q   <= 4'd0;
      word_q   <= 10'd0;
      data_q   <= {OM_BEAT_BITS{1'b0}};
      commit_q <= 1'b0;
    end else if (send_commit) begin
      valid_q <= 1'b1;
      {level_q, tile_q, word_q, data_q} <= slot_head[WORD_BITS-1:0];
      commit_q <= 1'b1;
    end else if (send_post) begin
      valid_q <= 1'b1;
      {level_q, tile_q, word_q, data_q} <= post_head[WORD_BITS-1:0];
      commit_q <= 1'b0;
    end else if (mem_wr_ready) begin
      valid_q <= 1'b0;
    end
  end

  assign stage_post_ready = post_write_q - post_read_q != POSTS_FULL;
  assign stage_room = used != SLOTS_FULL;
  assign stage_commit_fire = valid_q && commit_q && mem_wr_ready;
  assign stage_idle = !valid_q && read_q == write_q && !post_waiting;
  assign stage_quiet = !valid_q && !handed_waiting && !post_waiting;

  assign mem_wr_valid = valid_q;
  assign mem_wr_level = level_q;
  assign mem_wr_tile = tile_q;
  assign mem_wr_word = word_q;
  assign mem_wr_data = data_q;
  assign mem_wr_commit = commit_q;

endmodule
