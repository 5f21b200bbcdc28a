module om_upd_fetch (
    input  wire         clk,
    input  wire         rst_n,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire [ 63:0] fetch_cmd_base,
    input  wire [  4:0] fetch_cmd_size,
    input  wire [ 19:0] fetch_cmd_prod,
    input  wire         fetch_run,
    input  wire         fetch_flush,
    input  wire         fetch_load,
    input  wire [ 19:0] fetch_load_index,
    output wire         fetch_beat_valid,
    output wire [255:0] fetch_beat_data,
    output wire [  1:0] fetch_beat_resp,
    input  wire         fetch_beat_pop,
    output wire         fetch_quiet,
    output wire         fetch_empty,
    output wire         fetch_pending
);

  `include "om_cmd.vh"

  localparam FIFO_BITS = OM_CMD_FIFO_BITS;
  localparam FIFO_DEPTH = 1 << FIFO_BITS;
  localparam ENTRY_BITS = OM_BEAT_BITS + 2;
  localparam BURST_BITS = 5;
  localparam BLOCK_BITS = 4;
  localparam COUNT_BITS = 5;
  localparam OUT_DEPTH = 3;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam [FIFO_BITS:0] FIFO_FREE = FIFO_DEPTH;
  localparam [BURST_BITS-1:0] BLOCK_BEATS = OM_FETCH_BURST_MAX;

  // ring position
  reg [19:0] ring_mask_q;
  reg [19:0] prod_q;
  reg [19:0] fetch_ptr_q;
  reg [19:0] avail_q;
  reg [BURST_BITS-1:0] to_block_q;
  reg [63:0] base_q;
  reg [38:0] base_next_q;
  reg [63:0] next_addr_q;
  reg load_hold_q;

  // requests and space
  reg ar_valid_q;
  reg [63:0] ar_addr_q;
  reg [7:0] ar_len_q;
  reg [COUNT_BITS-1:0] bursts_q;
  reg [FIFO_BITS : 0] reserved_q;
  reg [FIFO_BITS : 0] space_q;
  reg discard_q;
  reg r_ready_q;

  // RAM queue and its output buffer
  reg [FIFO_BITS : 0] write_ptr_q;
  reg [FIFO_BITS : 0] read_ptr_q;
  reg read_busy_q;
  reg [ENTRY_BITS-1:0] out_entry_q[0:OUT_DEPTH-1];
  reg [1:0] out_head_q;
  reg [1:0] out_tail_q;
  reg [1:0] out_count_q;

  wire [ENTRY_BITS-1:0] ram_rdata;

  // bursts stay inside aligned 16-beat blocks, so they never cross 4 KiB or the ring end
  wire [BURST_BITS-1:0] burst_len = avail_q < {15'd0, to_block_q} ? avail_q[BURST_BITS-1:0] :
      to_block_q;
  wire [FIFO_BITS:0] burst_beats = {{(FIFO_BITS + 1 - BURST_BITS) {1'b0}}, burst_len};
  wire issue = fetch_run && !fetch_flush && !discard_q && !load_hold_q && !ar_valid_q &&
      avail_q != 20'd0 && bursts_q < OM_FETCH_BURSTS_MAX && space_q >= burst_beats;

  wire r_beat = m_axi_rvalid && r_ready_q;
  wire r_burst_end = r_beat && m_axi_rlast;
  wire push = r_beat && !discard_q && !fetch_flush;

  wire [FIFO_BITS:0] ram_count = write_ptr_q - read_ptr_q;
  wire [2:0] out_claimed = {1'b0, out_count_q} + {2'b0, read_busy_q};
  wire ram_read = !fetch_flush && ram_count != 0 && out_claimed < OUT_DEPTH;
  wire pop = fetch_beat_pop && out_count_q != 2'd0;

  // A ring spans at most 2^25 bytes, so only the low 25 bits of the base take a carry chain.
  // The upper bits pick the base or the base plus one, both held in registers.
  wire [25:0] ring_offset = {1'b0, base_q[24:0]} + {1'b0, fetch_ptr_q, 5'd0};

  // ring position and burst address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mask_q <= 20'd0;
      prod_q      <= 20'd0;
      fetch_ptr_q <= 20'd0;
      avail_q     <= 20'd0;
      to_block_q  <= {BURST_BITS{1'b0}};
      base_q      <= 64'd0;
      base_next_q <= 39'd0;
      next_addr_q <= 64'd0;
      load_hold_q <= 1'b0;
    end else begin
      ring_mask_q <= ~({20{1'b1}} << fetch_cmd_size);
      prod_q      <= fetch_cmd_prod & ring_mask_q;
      avail_q     <= (prod_q - fetch_ptr_q) & ring_mask_q;
      to_block_q  <= BLOCK_BEATS - {1'b0, fetch_ptr_q[BLOCK_BITS-1:0]};
      base_q      <= fetch_cmd_base;
      base_next_q <= base_q[63:25] + 39'd1;
      next_addr_q <= {ring_offset[25] ? base_next_q : base_q[63:25], ring_offset[24:0]};
      load_hold_q <= fetch_load;
      if (fetch_load) fetch_ptr_q <= fetch_load_index;
      else if (issue) fetch_ptr_q <= (fetch_ptr_q + {15'd0, burst_len}) & ring_mask_q;
    end
  end

  // read requests, space held for every beat in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= 64'd0;
      ar_len_q   <= 8'd0;
      bursts_q   <= {COUNT_BITS{1'b0}};
      reserved_q <= {(FIFO_BITS + 1) {1'b0}};
      space_q    <= FIFO_FREE;
      discard_q  <= 1'b0;
      r_ready_q  <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= next_addr_q;
        ar_len_q   <= {3'd0, burst_len - 1'b1};
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end

      bursts_q <= bursts_q + {{(COUNT_BITS - 1) {1'b0}}, issue} -
          {{(COUNT_BITS - 1) {1'b0}}, r_burst_end};
      reserved_q <= reserved_q + (issue ? burst_beats : {(FIFO_BITS + 1) {1'b0}}) -
          {{FIFO_BITS{1'b0}}, r_beat};
      space_q <= FIFO_FREE - ram_count - reserved_q;

      // beats of bursts issued before a flush are dropped up to the last RLAST
      if (fetch_flush) discard_q <= 1'b1;
      else if (bursts_q == 0 || (bursts_q == 1 && r_burst_end)) discard_q <= 1'b0;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = {OM_AXI_ID_BITS{1'b0}};
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = ar_len_q;
  assign m_axi_arsize = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_rready = r_ready_q;

  // command queue
  om_ram_dp #(
      .ADDR_BITS(FIFO_BITS),
      .DATA_BITS(ENTRY_BITS)
  ) u_queue (
      .clk        (clk),
      .ram_rd_en  (ram_read),
      .ram_rd_addr(read_ptr_q[FIFO_BITS-1:0]),
      .ram_rdata  (ram_rdata),
      .ram_wr_en  (push),
      .ram_wr_addr(write_ptr_q[FIFO_BITS-1:0]),
      .ram_wdata  ({m_axi_rresp, m_axi_rdata})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {(FIFO_BITS + 1) {1'b0}};
      read_ptr_q  <= {(FIFO_BITS + 1) {1'b0}};
      read_busy_q <= 1'b0;
      out_head_q  <= 2'd0;
      out_tail_q  <= 2'd0;
      out_count_q <= 2'd0;
    end else if (fetch_flush) begin
      read_ptr_q  <= write_ptr_q;
      read_busy_q <= 1'b0;
      out_head_q  <= 2'd0;
      out_tail_q  <= 2'd0;
      out_count_q <= 2'd0;
    end else begin
      if (push) write_ptr_q <= write_ptr_q + 1'b1;
      if (ram_read) read_ptr_q <= read_ptr_q + 1'b1;
      read_busy_q <= ram_read;
      if (read_busy_q) out_tail_q <= out_tail_q == OUT_DEPTH - 1 ? 2'd0 : out_tail_q + 2'd1;
      if (pop) out_head_q <= out_head_q == OUT_DEPTH - 1 ? 2'd0 : out_head_q + 2'd1;
      out_count_q <= out_count_q + {1'b0, read_busy_q} - {1'b0, pop};
    end
  end

  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin
      if (read_busy_q && !fetch_flush && {30'd0, out_tail_q} == slot)
        out_entry_q[slot] <= ram_rdata;
    end
  end

  reg [ENTRY_BITS-1:0] out_head_entry;
  always @(*) begin
    case (out_head_q)
      2'd0: out_head_entry = out_entry_q[0];
      2'd1: out_head_entry = out_entry_q[1];
      default: out_head_entry = out_entry_q[2];
    endcase
  end

  assign fetch_beat_valid = out_count_q != 2'd0;
  assign fetch_beat_data = out_head_entry[OM_BEAT_BITS-1:0];
  assign fetch_beat_resp = out_head_entry[ENTRY_BITS-1:OM_BEAT_BITS];

  assign fetch_quiet = bursts_q == 0 && !ar_valid_q;
  assign fetch_empty = ram_count == 0 && !read_busy_q && out_count_q == 2'd0;
  assign fetch_pending = fetch_run && avail_q != 20'd0;

endmodule
