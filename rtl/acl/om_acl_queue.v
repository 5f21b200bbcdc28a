module om_acl_queue #(
    parameter WIDTH = 8,
    parameter DEPTH_BITS = 2
) (
    input                   clk,
    input                   rst_n,
    input                   push,
    input  [     WIDTH-1:0] push_data,
    output                  full,
    input                   pop,
    output [     WIDTH-1:0] pop_data,
    output                  empty,
    output [DEPTH_BITS : 0] count
);

  localparam DEPTH = 1 << DEPTH_BITS;

  reg  [     WIDTH-1:0] entry_q     [0:DEPTH-1];
  reg  [     WIDTH-1:0] head_q;
  reg  [DEPTH_BITS-1:0] write_ptr_q;
  reg  [DEPTH_BITS-1:0] read_ptr_q;
  reg  [  DEPTH_BITS:0] count_q;

  wire                  push_fire;
  wire                  pop_fire;
  wire [DEPTH_BITS-1:0] after_ptr;
  wire [     WIDTH-1:0] stay_data;
  wire [     WIDTH-1:0] after_data;

  assign push_fire = push & ~full;
  assign pop_fire  = pop & ~empty;

  // The free entry at the write pointer takes the push data in every cycle, pushed or not, so
  // that the storage enables and the head's selects follow the pointers alone. The push comes
  // late in the cycle, from a register taken at the falling edge, and drove over 260 selects.
  always @(posedge clk) begin
    if (!full) entry_q[write_ptr_q] <= push_data;
  end

  // The oldest entry is copied into its own register as it becomes the oldest, so the reader's
  // decode of it starts at a flop rather than behind the entry multiplexer, which missed the
  // clock on the way to the RAM address. An empty queue's head is a don't-care, so it may take
  // data that is not pushed.
  assign after_ptr  = read_ptr_q + 1'b1;
  assign stay_data  = empty ? push_data : entry_q[read_ptr_q];
  assign after_data = (write_ptr_q == after_ptr) ? push_data : entry_q[after_ptr];

  always @(posedge clk) begin
    head_q <= pop_fire ? after_data : stay_data;
  end

  // pointers and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {DEPTH_BITS{1'b0}};
      read_ptr_q  <= {DEPTH_BITS{1'b0}};
      count_q     <= {(DEPTH_BITS + 1) {1'b0}};
    end else begin
      if (push_fire) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop_fire) read_ptr_q <= after_ptr;
      if (push_fire != pop_fire) count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign pop_data = head_q;
  assign empty = count_q == {(DEPTH_BITS + 1) {1'b0}};
  assign full = count_q[DEPTH_BITS];
  assign count = count_q;

endmodule
