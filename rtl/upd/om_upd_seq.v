module om_upd_seq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_posted_valid,
    input  wire [ 2:0] seq_posted_level,
    input  wire [ 7:0] mem_posted_landed,
    input  wire        seq_member_posted,
    input  wire        ecmp_posted_landed,
    input  wire        seq_acl_posted_valid,
    input  wire [ 2:0] seq_acl_posted_level,
    input  wire        seq_rule_posted,
    input  wire [ 8:0] acl_posted_landed,
    input  wire        seq_push,
    input  wire [ 5:0] seq_push_bit,
    input  wire        seq_push_first,
    input  wire        seq_push_link,
    output wire        seq_room,
    output wire        seq_room_two,
    output wire        upd_tok_valid,
    output wire [32:0] upd_tok_mask,
    input  wire        upd_tok_ready,
    input  wire        dir_flip_staged,
    input  wire        dir_flip_busy,
    output wire        seq_idle,
    output wire        seq_flip_pending,
    output wire        seq_posted_idle
);

  `include "om_defs.vh"

  localparam COUNT_BITS = 12;
  localparam MEMBER_COUNTER = OM_LEVELS;
  localparam ACL_COUNTER = OM_LEVELS + 1;
  localparam RULE_COUNTER = ACL_COUNTER + OM_LEVELS;
  localparam COUNTERS = RULE_COUNTER + 1;
  localparam SNAP_BITS = COUNTERS * COUNT_BITS;
  localparam QUEUE_BITS = 3;
  localparam QUEUE_DEPTH = 1 << QUEUE_BITS;
  localparam BIT_BITS = 6;
  localparam ENTRY_BITS = BIT_BITS + 2 + SNAP_BITS;
  localparam MASK_BITS = OM_TOK_MASK_BITS;

  // The short-prefix and VRF-default entries share one commit queue in om_spt, which retires one
  // entry per token, so a group holds at most one of either.
  localparam [MASK_BITS-1:0] SHARED_MASK = (1 << OM_TOK_SPT_BIT) | (1 << OM_TOK_VDEF_BIT);

  // posted writes per memory level, to the member table, per ACL level and to the rule RAM,
  // counted when sequenced and when landed
  reg     [ SNAP_BITS-1:0] issued_q;
  reg     [ SNAP_BITS-1:0] landed_q;

  // members waiting with the posted counts they need
  reg     [ENTRY_BITS-1:0] queue_q        [0:QUEUE_DEPTH-1];
  reg     [QUEUE_BITS-1:0] queue_wr_q;
  reg     [QUEUE_BITS-1:0] queue_rd_q;
  reg     [  QUEUE_BITS:0] queue_count_q;

  // member under test and the open group
  reg                      head_valid_q;
  reg     [  BIT_BITS-1:0] head_bit_q;
  reg                      head_first_q;
  reg                      head_link_q;
  reg     [ SNAP_BITS-1:0] head_snap_q;
  reg     [ MASK_BITS-1:0] group_q;
  reg                      closed_q;
  reg                      partial_q;
  reg                      flip_pending_q;
  reg                      copy_q;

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
      if (seq_member_posted)
        issued_q[MEMBER_COUNTER*COUNT_BITS+:COUNT_BITS] <=
            issued_q[MEMBER_COUNTER*COUNT_BITS+:COUNT_BITS] + 1'b1;
      if (ecmp_posted_landed)
        landed_q[MEMBER_COUNTER*COUNT_BITS+:COUNT_BITS] <=
            landed_q[MEMBER_COUNTER*COUNT_BITS+:COUNT_BITS] + 1'b1;
      for (level = 0; level <= OM_LEVELS; level = level + 1) begin
        if ((level < OM_LEVELS) ? seq_acl_posted_valid && {29'd0, seq_acl_posted_level} == level :
            seq_rule_posted)
          issued_q[(ACL_COUNTER+level)*COUNT_BITS+:COUNT_BITS] <=
              issued_q[(ACL_COUNTER+level)*COUNT_BITS+:COUNT_BITS] + 1'b1;
        if (acl_posted_landed[level])
          landed_q[(ACL_COUNTER+level)*COUNT_BITS+:COUNT_BITS] <=
              landed_q[(ACL_COUNTER+level)*COUNT_BITS+:COUNT_BITS] + 1'b1;
      end
    end
  end

  // landed counts at or past the snapshot, compared modulo the counter width
  reg [COUNT_BITS-1:0] head_gap;
  reg                  head_landed;
  always @(*) begin
    head_landed = 1'b1;
    for (level = 0; level < COUNTERS; level = level + 1) begin
      head_gap = landed_q[level*COUNT_BITS+:COUNT_BITS] - head_snap_q[level*COUNT_BITS+:COUNT_BITS];
      if (head_gap[COUNT_BITS-1]) head_landed = 1'b0;
    end
  end

  // group forming, one member per cycle
  wire [MASK_BITS-1:0] head_mask = {{(MASK_BITS - 1) {1'b0}}, 1'b1} << head_bit_q;
  wire [MASK_BITS-1:0] head_ram = (head_mask & SHARED_MASK) != 0 ? SHARED_MASK : head_mask;
  wire head_flip = head_bit_q == OM_TOK_FLIP_BIT;
  wire head_fence = head_bit_q == OM_TOK_FENCE_BIT;
  // A fence waits for the copy-back of an earlier flip, not for a later flip that may already
  // be staging its entries, so it never waits on a command behind it.
  wire fence_ok = !copy_q && !group_q[OM_TOK_FLIP_BIT];
  wire head_kind_ok = head_flip ? dir_flip_staged : head_fence ? fence_ok : 1'b1;
  wire head_ready = head_valid_q && head_landed && head_kind_ok;
  wire group_open = group_q != 0;
  // The commits of one node command go into force in one group: the first of two or more starts
  // a fresh group, the offer waits until the last has joined, and the group never closes between.
  wire head_conflict = (group_q & head_ram) != 0 || (head_first_q && group_open);
  wire head_join = head_ready && !closed_q && !head_conflict;
  wire close_now = group_open && head_valid_q && !head_join && !partial_q;
  wire offer = group_open && !partial_q;
  wire take = offer && upd_tok_ready;
  wire queue_pop = queue_count_q != 0 && (!head_valid_q || head_join);
  wire [ENTRY_BITS-1:0] queue_head = queue_q[queue_rd_q];

  always @(posedge clk) begin
    if (seq_push) queue_q[queue_wr_q] <= {seq_push_bit, seq_push_first, seq_push_link, issued_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q     <= {QUEUE_BITS{1'b0}};
      queue_rd_q     <= {QUEUE_BITS{1'b0}};
      queue_count_q  <= {(QUEUE_BITS + 1) {1'b0}};
      head_valid_q   <= 1'b0;
      head_bit_q     <= {BIT_BITS{1'b0}};
      head_first_q   <= 1'b0;
      head_link_q    <= 1'b0;
      head_snap_q    <= {SNAP_BITS{1'b0}};
      group_q        <= {MASK_BITS{1'b0}};
      closed_q       <= 1'b0;
      partial_q      <= 1'b0;
      flip_pending_q <= 1'b0;
      copy_q         <= 1'b0;
    end else begin
      if (seq_push) queue_wr_q <= queue_wr_q + 1'b1;
      if (queue_pop) queue_rd_q <= queue_rd_q + 1'b1;
      queue_count_q <= queue_count_q + {{QUEUE_BITS{1'b0}}, seq_push} -
          {{QUEUE_BITS{1'b0}}, queue_pop};

      if (queue_pop) begin
        head_valid_q <= 1'b1;
        {head_bit_q, head_first_q, head_link_q, head_snap_q} <= queue_head;
      end else if (head_join) begin
        head_valid_q <= 1'b0;
      end

      // A member that joins in the cycle the group is taken starts the next group, because
      // the mask on the port is the register before the join.
      group_q <= (take ? {MASK_BITS{1'b0}} : group_q) | (head_join ? head_mask : {MASK_BITS{1'b0}});
      if (take) closed_q <= head_join && head_fence;
      else closed_q <= closed_q || close_now || (head_join && head_fence);
      if (head_join) partial_q <= head_link_q;

      if (seq_push && seq_push_bit == OM_TOK_FLIP_BIT) flip_pending_q <= 1'b1;
      else if (take && group_q[OM_TOK_FLIP_BIT]) flip_pending_q <= 1'b0;

      if (take && group_q[OM_TOK_FLIP_BIT]) copy_q <= 1'b1;
      else if (!dir_flip_busy) copy_q <= 1'b0;
    end
  end

  assign seq_room = queue_count_q < QUEUE_DEPTH;
  assign seq_room_two = queue_count_q < QUEUE_DEPTH - 1;
  assign upd_tok_valid = offer;
  assign upd_tok_mask = offer ? group_q : {MASK_BITS{1'b0}};
  assign seq_idle = queue_count_q == 0 && !head_valid_q && !group_open;
  assign seq_flip_pending = flip_pending_q;
  assign seq_posted_idle = issued_q == landed_q;

endmodule
