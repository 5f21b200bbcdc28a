module om_upd_seq (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       seq_posted_valid,
    input  wire [2:0] seq_posted_level,
    input  wire [7:0] mem_posted_landed,
    input  wire       seq_push,
    input  wire [2:0] seq_push_kind,
    input  wire [2:0] seq_push_level,
    output wire       seq_room,
    output wire       upd_tok_valid,
    output wire [20:0] upd_tok_mask,
    input  wire       upd_tok_ready,
    input  wire       upd_fence_drained,
    input  wire       dir_flip_staged,
    input  wire       dir_flip_busy,
    output wire       seq_fence_idle,
    output wire       seq_flip_pending,
    output wire       seq_tok_pending,
    output wire       seq_posted_idle
);

  `include "om_defs.vh"

  `include "om_cmd.vh"

  localparam COUNT_BITS = 12;
  localparam SNAP_BITS = OM_LEVELS * COUNT_BITS;
  localparam QUEUE_BITS = 3;
  localparam QUEUE_DEPTH = 1 << QUEUE_BITS;
  localparam ENTRY_BITS = 2 * OM_TOK_KIND_BITS + SNAP_BITS;

  // posted writes per level, counted when sequenced and when landed
  reg     [ SNAP_BITS-1:0] issued_q;
  reg     [ SNAP_BITS-1:0] landed_q;

  // pending tokens with the posted counts they wait for
  reg     [ENTRY_BITS-1:0] queue_q        [0:QUEUE_DEPTH-1];
  reg     [QUEUE_BITS-1:0] queue_wr_q;
  reg     [QUEUE_BITS-1:0] queue_rd_q;
  reg     [  QUEUE_BITS:0] queue_count_q;

  // head under test and the token on the port
  reg                      head_valid_q;
  reg     [           2:0] head_kind_q;
  reg     [           2:0] head_level_q;
  reg     [ SNAP_BITS-1:0] head_snap_q;
  reg                      tok_valid_q;
  reg     [           2:0] tok_kind_q;
  reg     [           2:0] tok_level_q;
  reg                      fence_wait_q;
  reg                      flip_pending_q;

  integer                  level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= {SNAP_BITS{1'b0}};
      landed_q <= {SNAP_BITS{1'b0}};
    end else begin
      for (level = 0; level < OM_LEVELS; level = level + 1) begin
        if (seq_posted_valid && {29'd0, seq_posted_level} == level)
          issued_q[level*COUNT_BITS+:COUNT_BITS] <= issued_q[level*COUNT_BITS+:COUNT_BITS] + 1'b1;
        if (mem_posted_landed[level])
          landed_q[level*COUNT_BITS+:COUNT_BITS] <= landed_q[level*COUNT_BITS+:COUNT_BITS] + 1'b1;
      end
    end
  end

  // landed counts at or past the snapshot, compared modulo the counter width
  reg [COUNT_BITS-1:0] head_gap;
  reg                  head_landed;
  always @(*) begin
    head_landed = 1'b1;
    for (level = 0; level < OM_LEVELS; level = level + 1) begin
      head_gap = landed_q[level*COUNT_BITS+:COUNT_BITS] - head_snap_q[level*COUNT_BITS+:COUNT_BITS];
      if (head_gap[COUNT_BITS-1]) head_landed = 1'b0;
    end
  end

  wire head_kind_ok = head_kind_q == OM_TOK_FLIP ? dir_flip_staged :
      head_kind_q == OM_TOK_FENCE ? !dir_flip_busy : 1'b1;
  wire tok_free = !tok_valid_q || upd_tok_ready;
  wire head_send = head_valid_q && head_landed && head_kind_ok && tok_free;
  wire queue_pop = queue_count_q != 0 && (!head_valid_q || head_send);
  wire [ENTRY_BITS-1:0] queue_head = queue_q[queue_rd_q];

  always @(posedge clk) begin
    if (seq_push) queue_q[queue_wr_q] <= {seq_push_kind, seq_push_level, issued_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q     <= {QUEUE_BITS{1'b0}};
      queue_rd_q     <= {QUEUE_BITS{1'b0}};
      queue_count_q  <= {(QUEUE_BITS + 1) {1'b0}};
      head_valid_q   <= 1'b0;
      head_kind_q    <= OM_TOK_NONE;
      head_level_q   <= 3'd0;
      head_snap_q    <= {SNAP_BITS{1'b0}};
      tok_valid_q    <= 1'b0;
      tok_kind_q     <= OM_TOK_NONE;
      tok_level_q    <= 3'd0;
      fence_wait_q   <= 1'b0;
      flip_pending_q <= 1'b0;
    end else begin
      if (seq_push) queue_wr_q <= queue_wr_q + 1'b1;
      if (queue_pop) queue_rd_q <= queue_rd_q + 1'b1;
      queue_count_q <= queue_count_q + {{QUEUE_BITS{1'b0}}, seq_push} -
          {{QUEUE_BITS{1'b0}}, queue_pop};

      if (queue_pop) begin
        head_valid_q <= 1'b1;
        {head_kind_q, head_level_q, head_snap_q} <= queue_head;
      end else if (head_send) begin
        head_valid_q <= 1'b0;
      end

      if (head_send) begin
        tok_valid_q <= 1'b1;
        tok_kind_q  <= head_kind_q;
        tok_level_q <= head_level_q;
      end else if (upd_tok_ready) begin
        tok_valid_q <= 1'b0;
      end

      if (tok_valid_q && upd_tok_ready && tok_kind_q == OM_TOK_FENCE) fence_wait_q <= 1'b1;
      else if (upd_fence_drained) fence_wait_q <= 1'b0;

      if (seq_push && seq_push_kind == OM_TOK_FLIP) flip_pending_q <= 1'b1;
      else if (tok_valid_q && upd_tok_ready && tok_kind_q == OM_TOK_FLIP) flip_pending_q <= 1'b0;
    end
  end

  assign seq_room = queue_count_q < QUEUE_DEPTH;
  assign upd_tok_valid = tok_valid_q;
  reg [OM_TOK_MASK_BITS-1:0] tok_mask;
  always @(*) begin
    tok_mask = {OM_TOK_MASK_BITS{1'b0}};
    case (tok_kind_q)
      OM_TOK_NODE: tok_mask[OM_TOK_NODE_LSB+tok_level_q] = 1'b1;
      OM_TOK_MAP: tok_mask[OM_TOK_MAP_LSB+tok_level_q] = 1'b1;
      OM_TOK_RECORD: tok_mask[OM_TOK_RECORD_BIT] = 1'b1;
      OM_TOK_SPT: tok_mask[OM_TOK_SPT_BIT] = 1'b1;
      OM_TOK_VDEF: tok_mask[OM_TOK_VDEF_BIT] = 1'b1;
      OM_TOK_FLIP: tok_mask[OM_TOK_FLIP_BIT] = 1'b1;
      OM_TOK_FENCE: tok_mask[OM_TOK_FENCE_BIT] = 1'b1;
      default: tok_mask = {OM_TOK_MASK_BITS{1'b0}};
    endcase
  end
  assign upd_tok_mask = tok_mask;
  assign seq_fence_idle = queue_count_q == 0 && !head_valid_q && !tok_valid_q && !fence_wait_q;
  assign seq_flip_pending = flip_pending_q;
  assign seq_tok_pending = queue_count_q != 0 || head_valid_q || tok_valid_q;
  assign seq_posted_idle = issued_q == landed_q;

endmodule
