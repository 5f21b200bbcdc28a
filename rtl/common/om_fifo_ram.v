module om_fifo_ram #(
    parameter WIDTH = 32,
    parameter DEPTH_BITS = 4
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

  localparam [1:0] OUT_ENTRIES = 2'd2;

  // The two output registers and a RAM read in flight are one reservation of two entries.
  // While the RAM holds words this reservation is full, so the head register is never empty
  // behind a nonempty RAM, and the RAM never holds more than DEPTH - 2 words.

  reg  [     WIDTH-1:0] out_data_q      [0:OUT_ENTRIES-1];
  reg                   out_read_q;
  reg                   out_write_q;
  reg  [           1:0] out_count_q;
  reg                   read_pending_q;
  reg  [DEPTH_BITS-1:0] ram_write_ptr_q;
  reg  [DEPTH_BITS-1:0] ram_read_ptr_q;
  reg  [  DEPTH_BITS:0] count_q;

  wire [     WIDTH-1:0] ram_rdata;
  wire                  push_fire;
  wire                  pop_fire;
  wire                  ram_has_data;
  wire [           1:0] out_reserved;
  wire                  out_room;
  wire                  bypass;
  wire                  ram_write;
  wire                  ram_read;
  wire                  bypass_slot;

  assign push_fire = push & ~full;
  assign pop_fire = pop & ~empty;
  assign ram_has_data = ram_write_ptr_q != ram_read_ptr_q;
  assign out_reserved = out_count_q + {1'b0, read_pending_q};
  assign out_room = (out_reserved != OUT_ENTRIES) | pop_fire;
  assign bypass = push_fire & ~ram_has_data & out_room;
  assign ram_write = push_fire & ~bypass;
  assign ram_read = ram_has_data & out_room;

  // the word in flight lands first, a bypassed word behind it
  assign bypass_slot = out_write_q ^ read_pending_q;

  om_ram_dp #(
      .ADDR_BITS(DEPTH_BITS),
      .DATA_BITS(WIDTH)
  ) u_ram (
      .clk        (clk),
      .ram_rd_en  (ram_read),
      .ram_rd_addr(ram_read_ptr_q),
      .ram_rdata  (ram_rdata),
      .ram_wr_en  (ram_write),
      .ram_wr_addr(ram_write_ptr_q),
      .ram_wdata  (push_data)
  );

  // output registers
  always @(posedge clk) begin
    if (read_pending_q) out_data_q[out_write_q] <= ram_rdata;
    if (bypass) out_data_q[bypass_slot] <= push_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_q      <= 1'b0;
      out_write_q     <= 1'b0;
      out_count_q     <= 2'd0;
      read_pending_q  <= 1'b0;
      ram_write_ptr_q <= {DEPTH_BITS{1'b0}};
      ram_read_ptr_q  <= {DEPTH_BITS{1'b0}};
      count_q         <= {(DEPTH_BITS + 1) {1'b0}};
    end else begin
      out_read_q     <= out_read_q ^ pop_fire;
      out_write_q    <= out_write_q ^ read_pending_q ^ bypass;
      out_count_q    <= out_count_q + {1'b0, read_pending_q} + {1'b0, bypass} - {1'b0, pop_fire};
      read_pending_q <= ram_read;
      if (ram_write) ram_write_ptr_q <= ram_write_ptr_q + 1'b1;
      if (ram_read) ram_read_ptr_q <= ram_read_ptr_q + 1'b1;
      if (push_fire != pop_fire) count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign pop_data = out_data_q[out_read_q];
  assign empty = out_count_q == 2'd0;
  assign full = count_q[DEPTH_BITS];
  assign count = count_q;

endmodule
