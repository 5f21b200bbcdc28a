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
    input  wire [32:0] seq_push_mask,
    input  wire        seq_push_multi,
    input  wire [ 8:0] seq_commit_fire,
    output wire        seq_room,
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
  localparam MASK_BITS = OM_TOK_MASK_BITS;
  localparam CHANNELS = 9;
  localparam TALLY_BITS = 3;
  localparam TALLIES = 1 << TALLY_BITS;
  localparam NODE_CHANNEL = 0;
  // A channel's commits can run ahead of the head entry by as many as its unit's commit queues
  // hold (128 node words over eight levels), and behind it by the staging slots.
  localparam HAND_BITS = 9;
  localparam ENTRY_BITS = MASK_BITS + 1 + HAND_BITS + SNAP_BITS;

  // The short-prefix and VRF-default entries share one commit queue in om_spt, which retires one
  // entry per token, so a group holds at most one of either.
  localparam [MASK_BITS-1:0] SHARED_MASK = (1 << OM_TOK_SPT_BIT) | (1 << OM_TOK_VDEF_BIT);

  // posted writes per memory level, to the member table, per ACL level and to the rule RAM,
  // counted when sequenced and when landed
  reg     [ SNAP_BITS-1:0] issued_q;
  reg     [ SNAP_BITS-1:0] landed_q;

  // commits handed to each unit channel and taken by its unit
  reg     [ HAND_BITS-1:0] handed_q        [   0:CHANNELS-1];
  reg     [ HAND_BITS-1:0] delivered_q     [   0:CHANNELS-1];

  // entries waiting with the posted counts and the channel count they need
  reg     [ENTRY_BITS-1:0] queue_q         [0:QUEUE_DEPTH-1];
  reg     [QUEUE_BITS-1:0] queue_wr_q;
  reg     [QUEUE_BITS-1:0] queue_rd_q;
  reg     [  QUEUE_BITS:0] queue_count_q;

  // member under test and the open group
  reg                      head_valid_q;
  reg     [ MASK_BITS-1:0] head_mask_q;
  reg                      head_multi_q;
  reg     [ HAND_BITS-1:0] head_need_q;
  reg     [ SNAP_BITS-1:0] head_snap_q;
  reg     [ MASK_BITS-1:0] group_q;
  reg                      closed_q;
  reg                      flip_pending_q;
  reg                      copy_q;

  integer                  level;

  // The count of posted writes issued includes those of this cycle, so an entry pushed with the
  // last posted word of its command waits for that word too.
  reg     [ SNAP_BITS-1:0] issued_next;
  reg     [ SNAP_BITS-1:0] issued_plus_one;
  reg     [  COUNTERS-1:0] issue_now;
  always @(*) begin
    for (level = 0; level < OM_LEVELS; level = level + 1) begin
      issue_now[level] = seq_posted_valid && {29'd0, seq_posted_level} == level;
      issue_now[ACL_COUNTER+level] = seq_acl_posted_valid && {29'd0, seq_acl_posted_level} == level;
    end
    issue_now[MEMBER_COUNTER] = seq_member_posted;
    issue_now[RULE_COUNTER]   = seq_rule_posted;
    for (level = 0; level < COUNTERS; level = level + 1) begin
      issued_plus_one[level*COUNT_BITS+:COUNT_BITS] = issued_q[level*COUNT_BITS+:COUNT_BITS] + 1'b1;
      issued_next[level*COUNT_BITS+:COUNT_BITS] = issue_now[level] ?
          issued_plus_one[level*COUNT_BITS+:COUNT_BITS] : issued_q[level*COUNT_BITS+:COUNT_BITS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= {SNAP_BITS{1'b0}};
      landed_q <= {SNAP_BITS{1'b0}};
    end else begin
      issued_q <= issued_next;
      for (level = 0; level < OM_LEVELS; level = level + 1) begin
        if (mem_posted_landed[level])
          landed_q[level*COUNT_BITS+:COUNT_BITS] <= landed_q[level*COUNT_BITS+:COUNT_BITS] + 1'b1;
      end
      if (ecmp_posted_landed)
        landed_q[MEMBER_COUNTER*COUNT_BITS+:COUNT_BITS] <=
            landed_q[MEMBER_COUNTER*COUNT_BITS+:COUNT_BITS] + 1'b1;
      for (level = 0; level <= OM_LEVELS; level = level + 1) begin
        if (acl_posted_landed[level])
          landed_q[(ACL_COUNTER+level)*COUNT_BITS+:COUNT_BITS] <=
              landed_q[(ACL_COUNTER+level)*COUNT_BITS+:COUNT_BITS] + 1'b1;
      end
    end
  end

  // channel of a mask and how many of its commits the mask holds: node words, tile map, record,
  // short-prefix or VRF default, group entry, member word, ACL root, ACL word, rule row
  function automatic [CHANNELS*TALLY_BITS-1:0] channel_counts;
    input [MASK_BITS-1:0] mask;
    integer bit_index;
    reg [TALLY_BITS-1:0] node_count;
    begin
      node_count = {TALLY_BITS{1'b0}};
      for (bit_index = 0; bit_index < OM_LEVELS; bit_index = bit_index + 1) begin
        node_count = node_count + {{(TALLY_BITS - 1) {1'b0}}, mask[OM_TOK_NODE_LSB+bit_index]};
      end
      channel_counts = {
        {{(TALLY_BITS - 1) {1'b0}}, mask[OM_TOK_ACL_RULE_BIT]},
        {{(TALLY_BITS - 1) {1'b0}}, mask[OM_TOK_ACL_LEVEL_LSB+:OM_LEVELS] != 0},
        {{(TALLY_BITS - 1) {1'b0}}, mask[OM_TOK_ACL_ROOT_BIT]},
        {{(TALLY_BITS - 1) {1'b0}}, mask[OM_TOK_MEMBER_BIT]},
        {{(TALLY_BITS - 1) {1'b0}}, mask[OM_TOK_GROUP_BIT]},
        {{(TALLY_BITS - 1) {1'b0}}, mask[OM_TOK_SPT_BIT] || mask[OM_TOK_VDEF_BIT]},
        {{(TALLY_BITS - 1) {1'b0}}, mask[OM_TOK_RECORD_BIT]},
        {{(TALLY_BITS - 1) {1'b0}}, mask[OM_TOK_MAP_LSB+:OM_LEVELS] != 0},
        node_count
      };
    end
  endfunction

  wire [CHANNELS*TALLY_BITS-1:0] push_counts = channel_counts(seq_push_mask);
  wire [CHANNELS*TALLY_BITS-1:0] head_counts = channel_counts(head_mask_q);
  integer channel;

  // handed counts for every count a push can bring, so the late mask only selects
  reg [HAND_BITS-1:0] node_hand[0:TALLIES-1];
  reg [HAND_BITS-1:0] hand_plus_one[0:CHANNELS-1];
  integer tally;
  always @(*) begin
    for (tally = 0; tally < TALLIES; tally = tally + 1) begin
      node_hand[tally] = handed_q[NODE_CHANNEL] + tally[HAND_BITS-1:0];
    end
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      hand_plus_one[channel] = handed_q[channel] + 1'b1;
    end
  end

  // The last channel of the mask gives the entry's need. The node channel comes last in the
  // choice, because its count of node words settles last.
  reg [HAND_BITS-1:0] push_hand  [0:CHANNELS-1];
  reg [HAND_BITS-1:0] push_need;
  reg [HAND_BITS-1:0] other_need;
  reg                 other_push;
  always @(*) begin
    other_need = {HAND_BITS{1'b0}};
    other_push = 1'b0;
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      if (channel == NODE_CHANNEL) begin
        push_hand[channel] = node_hand[push_counts[channel*TALLY_BITS+:TALLY_BITS]];
      end else begin
        push_hand[channel] = push_counts[channel*TALLY_BITS] ? hand_plus_one[channel] :
            handed_q[channel];
        if (push_counts[channel*TALLY_BITS]) begin
          other_need = hand_plus_one[channel];
          other_push = 1'b1;
        end
      end
    end
    push_need = other_push ? other_need :
        push_counts[NODE_CHANNEL*TALLY_BITS+:TALLY_BITS] != 0 ? push_hand[NODE_CHANNEL] :
        {HAND_BITS{1'b0}};
  end

  reg [HAND_BITS-1:0] head_gap_hand;
  reg                 head_delivered;
  always @(*) begin
    head_delivered = 1'b1;
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      head_gap_hand = delivered_q[channel] - head_need_q;
      if (head_counts[channel*TALLY_BITS+:TALLY_BITS] != 0 && head_gap_hand[HAND_BITS-1])
        head_delivered = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        handed_q[channel]    <= {HAND_BITS{1'b0}};
        delivered_q[channel] <= {HAND_BITS{1'b0}};
      end
    end else begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        if (seq_push) handed_q[channel] <= push_hand[channel];
        delivered_q[channel] <= delivered_q[channel] +
            {{(HAND_BITS - 1) {1'b0}}, seq_commit_fire[channel]};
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

  // group forming, one command's commits per cycle
  wire [MASK_BITS-1:0] head_mask = head_mask_q;
  wire [MASK_BITS-1:0] head_ram = (head_mask & SHARED_MASK) != 0 ? head_mask | SHARED_MASK :
      head_mask;
  wire head_flip = head_mask_q[OM_TOK_FLIP_BIT];
  wire head_fence = head_mask_q[OM_TOK_FENCE_BIT];
  // A fence waits for the copy-back of an earlier flip, not for a later flip that may already
  // be staging its entries, so it never waits on a command behind it.
  wire fence_ok = !copy_q && !group_q[OM_TOK_FLIP_BIT];
  wire head_kind_ok = head_flip ? dir_flip_staged : head_fence ? fence_ok : 1'b1;
  wire head_ready = head_valid_q && head_landed && head_delivered && head_kind_ok;
  wire group_open = group_q != 0;
  wire offer = group_open;
  wire take = offer && upd_tok_ready;

  // The token ready arrives late in the cycle through intake, so every next state that a take
  // changes is computed from registers twice, for the group held and for it taken, and take only
  // selects between the two at the end.

  // The commits of a node command with two or more start a fresh group.
  wire head_clash = (group_q & head_ram) != 0 || (head_multi_q && group_open);
  wire join_held = head_ready && !closed_q && !head_clash;
  // A commit that joins in the cycle the group is taken starts the next group, so neither the
  // group leaving nor its close holds it.
  wire join_taken = head_ready;

  // queue pop and count
  wire queue_any = queue_count_q != 0;
  wire pop_held = queue_any && (!head_valid_q || join_held);
  wire pop_taken = queue_any && (!head_valid_q || join_taken);
  wire queue_pop = take ? pop_taken : pop_held;
  wire [QUEUE_BITS:0] count_up = queue_count_q + 1'b1;
  wire [QUEUE_BITS:0] count_down = queue_count_q - 1'b1;
  wire [QUEUE_BITS:0] count_held = seq_push == pop_held ? queue_count_q :
      seq_push ? count_up : count_down;
  wire [QUEUE_BITS:0] count_taken = seq_push == pop_taken ? queue_count_q :
      seq_push ? count_up : count_down;
  wire [ENTRY_BITS-1:0] queue_head = queue_q[queue_rd_q];

  // head, group and flip state
  wire valid_held = pop_held || (head_valid_q && !join_held);
  wire valid_taken = pop_taken || (head_valid_q && !join_taken);
  // A member that joins in the cycle the group is taken starts the next group, because the mask
  // on the port is the register before the join.
  wire [MASK_BITS-1:0] group_held = group_q | (join_held ? head_mask : {MASK_BITS{1'b0}});
  wire [MASK_BITS-1:0] group_taken = join_taken ? head_mask : {MASK_BITS{1'b0}};
  // A commit on its way to its unit's commit queue is not yet on offer, so it does not close the
  // group.
  wire closed_held = closed_q || (join_held && head_fence) ||
      (group_open && head_valid_q && head_delivered && !join_held);
  wire closed_taken = join_taken && head_fence;
  wire flip_push = seq_push && seq_push_mask[OM_TOK_FLIP_BIT];
  wire flip_pending_held = flip_push || flip_pending_q;
  wire flip_pending_taken = flip_push || (flip_pending_q && !group_q[OM_TOK_FLIP_BIT]);
  wire copy_held = copy_q && dir_flip_busy;
  wire copy_taken = group_q[OM_TOK_FLIP_BIT] || copy_held;

  always @(posedge clk) begin
    if (seq_push) queue_q[queue_wr_q] <= {seq_push_mask, seq_push_multi, push_need, issued_next};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q     <= {QUEUE_BITS{1'b0}};
      queue_rd_q     <= {QUEUE_BITS{1'b0}};
      queue_count_q  <= {(QUEUE_BITS + 1) {1'b0}};
      head_valid_q   <= 1'b0;
      head_mask_q    <= {MASK_BITS{1'b0}};
      head_multi_q   <= 1'b0;
      head_need_q    <= {HAND_BITS{1'b0}};
      head_snap_q    <= {SNAP_BITS{1'b0}};
      group_q        <= {MASK_BITS{1'b0}};
      closed_q       <= 1'b0;
      flip_pending_q <= 1'b0;
      copy_q         <= 1'b0;
    end else begin
      if (seq_push) queue_wr_q <= queue_wr_q + 1'b1;
      if (queue_pop) queue_rd_q <= queue_rd_q + 1'b1;
      queue_count_q <= take ? count_taken : count_held;

      head_valid_q  <= take ? valid_taken : valid_held;
      if (queue_pop) {head_mask_q, head_multi_q, head_need_q, head_snap_q} <= queue_head;

      group_q <= take ? group_taken : group_held;
      closed_q <= take ? closed_taken : closed_held;
      flip_pending_q <= take ? flip_pending_taken : flip_pending_held;
      copy_q <= take ? copy_taken : copy_held;
    end
  end

  assign seq_room = queue_count_q < QUEUE_DEPTH;
  assign upd_tok_valid = offer;
  assign upd_tok_mask = offer ? group_q : {MASK_BITS{1'b0}};
  assign seq_idle = queue_count_q == 0 && !head_valid_q && !group_open;
  assign seq_flip_pending = flip_pending_q;
  assign seq_posted_idle = issued_q == landed_q;

endmodule
