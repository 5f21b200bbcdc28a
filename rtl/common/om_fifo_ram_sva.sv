module om_fifo_ram_sva #(
    parameter DEPTH_BITS = 4
) (
    input                  clk,
    input                  rst_n,
    input                  push,
    input                  full,
    input                  pop,
    input                  empty,
    input [  DEPTH_BITS:0] count,
    input                  ram_read,
    input                  ram_write,
    input [DEPTH_BITS-1:0] ram_read_ptr_q,
    input [DEPTH_BITS-1:0] ram_write_ptr_q,
    input [           1:0] out_count_q,
    input                  read_pending_q
);

  localparam DEPTH = 1 << DEPTH_BITS;

  initial begin
    if (DEPTH_BITS < 1) $error("om_fifo_ram needs DEPTH_BITS of at least 1");
  end

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire                  in_reset;
  wire [  DEPTH_BITS:0] next_count;
  wire [DEPTH_BITS-1:0] ram_words;
  wire [  DEPTH_BITS:0] held_words;
  wire [           1:0] out_words;

  assign in_reset = !rst_n || !reset_seen;
  assign ram_words = ram_write_ptr_q - ram_read_ptr_q;
  assign out_words = out_count_q + {1'b0, read_pending_q};
  assign held_words = {1'b0, ram_words} + {{(DEPTH_BITS - 1) {1'b0}}, out_words};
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

  // ram and output registers
  stored_words_add_up :
  assert property (count == held_words)
  else $error("count differs from the words held");

  head_filled_behind_ram :
  assert property (ram_words != 0 |-> out_words == 2'd2)
  else $error("output registers not full while the ram holds words");

  no_read_of_written_word :
  assert property (ram_read && ram_write |-> ram_read_ptr_q != ram_write_ptr_q)
  else $error("ram read and write of one address in a cycle");

  no_read_of_empty_ram :
  assert property (ram_read |-> ram_words != 0)
  else $error("ram read with no word stored");

endmodule

bind om_fifo_ram om_fifo_ram_sva #(
    .DEPTH_BITS(DEPTH_BITS)
) u_om_fifo_ram_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .push           (push),
    .full           (full),
    .pop            (pop),
    .empty          (empty),
    .count          (count),
    .ram_read       (ram_read),
    .ram_write      (ram_write),
    .ram_read_ptr_q (ram_read_ptr_q),
    .ram_write_ptr_q(ram_write_ptr_q),
    .out_count_q    (out_count_q),
    .read_pending_q (read_pending_q)
);
