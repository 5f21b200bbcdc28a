module om_fifo_sva #(
    parameter DEPTH_BITS = 2
) (
    input                clk,
    input                rst_n,
    input                push,
    input                full,
    input                pop,
    input                empty,
    input [DEPTH_BITS:0] count
);

  localparam DEPTH = 1 << DEPTH_BITS;

  initial begin
    if (DEPTH_BITS < 1) $error("om_fifo needs DEPTH_BITS of at least 1");
  end

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire                in_reset;
  wire [DEPTH_BITS:0] next_count;

  assign in_reset = !rst_n || !reset_seen;
  assign next_count = count + {{DEPTH_BITS{1'b0}}, push & ~full} - {{DEPTH_BITS{1'b0}}, pop & ~empty};

  default disable iff (in_reset);

  // handshake
  no_push_when_full :
  assert property (push |-> !full)
  else $error("push while full");

  no_pop_when_empty :
  assert property (pop |-> !empty)
  else $error("pop while empty");

  controls_known :
  assert property (!$isunknown({push, pop}))
  else $error("push or pop unknown");

  // occupancy
  count_in_range :
  assert property (count <= DEPTH)
  else $error("count %0d above depth %0d", count, DEPTH);

  outputs_known :
  assert property (!$isunknown({full, empty, count}))
  else $error("full, empty or count unknown");

  flags_match_count :
  assert property (empty == (count == 0) && full == (count == DEPTH))
  else $error("full or empty disagrees with count %0d", count);

  count_follows_transfers :
  assert property (1'b1 |=> count == $past(next_count))
  else $error("count did not follow push and pop");

endmodule

bind om_fifo om_fifo_sva #(
    .DEPTH_BITS(DEPTH_BITS)
) u_om_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
