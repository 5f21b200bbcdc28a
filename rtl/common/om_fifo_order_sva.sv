module om_fifo_order_sva #(
    parameter WIDTH = 8,
    parameter DEPTH_BITS = 2
) (
    input             clk,
    input             rst_n,
    input             push,
    input [WIDTH-1:0] push_data,
    input             full,
    input             pop,
    input [WIDTH-1:0] pop_data,
    input             empty
);

  localparam DEPTH = 1 << DEPTH_BITS;

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire in_reset = !rst_n || !reset_seen;

  default disable iff (in_reset);

  // shadow of the entries in push order
  logic [WIDTH-1:0] shadow[0:DEPTH-1];
  logic [DEPTH_BITS-1:0] shadow_head;
  logic [DEPTH_BITS-1:0] shadow_tail;
  logic [DEPTH_BITS:0] shadow_count;

  wire push_fire = push && !full;
  wire pop_fire = pop && !empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head  <= '0;
      shadow_tail  <= '0;
      shadow_count <= '0;
    end else begin
      if (push_fire) begin
        shadow[shadow_tail] <= push_data;
        shadow_tail <= shadow_tail + 1'b1;
      end
      if (pop_fire) shadow_head <= shadow_head + 1'b1;
      shadow_count <= shadow_count + (DEPTH_BITS + 1)'(push_fire) - (DEPTH_BITS + 1)'(pop_fire);
    end
  end

  // every pop returns the oldest entry pushed and not yet popped, so order is kept and nothing is
  // lost or duplicated
  pop_has_entry :
  assert property (pop_fire |-> shadow_count != 0)
  else $error("pop of an entry that was never pushed");

  pop_in_order :
  assert property (pop_fire |-> pop_data == shadow[shadow_head])
  else $error("popped %h, oldest entry is %h", pop_data, shadow[shadow_head]);

  accepted_within_depth :
  assert property (shadow_count <= DEPTH)
  else $error("%0d entries held, depth %0d", shadow_count, DEPTH);

endmodule

bind om_fifo om_fifo_order_sva #(
    .WIDTH     (WIDTH),
    .DEPTH_BITS(DEPTH_BITS)
) u_om_fifo_order_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty)
);

bind om_fifo_ram om_fifo_order_sva #(
    .WIDTH     (WIDTH),
    .DEPTH_BITS(DEPTH_BITS)
) u_om_fifo_order_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty)
);
