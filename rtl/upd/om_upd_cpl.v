module om_upd_cpl (
    input  wire         clk,
    input  wire         rst_n,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  1:0] m_axi_bresp,
    input  wire [ 63:0] cpl_base,
    input  wire [  4:0] cpl_size,
    input  wire [ 19:0] cpl_cons,
    input  wire         cpl_clear,
    input  wire         cpl_push,
    input  wire [ 63:0] cpl_cookie,
    input  wire [ 19:0] cpl_index,
    input  wire [  7:0] cpl_code,
    input  wire [  7:0] cpl_opcode,
    output wire         cpl_room,
    input  wire         upd_fence_drained,
    input  wire         cpl_retry,
    input  wire         cpl_discard,
    input  wire         cpl_void_error,
    output wire         cpl_hold,
    output wire [  7:0] cpl_hold_code,
    output wire [  7:0] cpl_hold_opcode,
    output reg          cpl_error_done,
    output wire         cpl_idle,
    output wire [ 19:0] cpl_prod,
    output wire         cpl_event,
    output wire         cpl_wr_error_event
);

  `include "om_cmd.vh"

  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam [1:0] AXI_RESP_DECERR = 2'b11;
  localparam PENDING_BITS = OM_CPL_PENDING_BITS;
  localparam PENDING = 1 << PENDING_BITS;
  localparam ENTRY_BITS = 64 + 20 + 8 + 8;

  reg [19:0] ring_mask_q;
  reg [19:0] prod_q;
  reg phase_q;
  reg space_q;
  reg [63:0] base_q;
  reg [38:0] base_next_q;
  reg [63:0] slot_addr_q;

  // pending completions in ring order, each waiting for the drain of its own token
  reg [ENTRY_BITS-1:0] pending_q[0:PENDING-1];
  reg [PENDING_BITS-1:0] pending_wr_q;
  reg [PENDING_BITS-1:0] pending_rd_q;
  reg [PENDING_BITS:0] pending_count_q;
  reg [PENDING_BITS:0] drained_q;
  reg hold_q;
  reg [1:0] hold_resp_q;
  reg void_q;

  reg busy_q;
  reg settle_q;
  reg aw_valid_q;
  reg w_valid_q;
  reg [63:0] aw_addr_q;
  reg [255:0] w_data_q;
  reg event_q;
  reg error_event_q;

  wire [19:0] prod_next = (prod_q + 20'd1) & ring_mask_q;
  wire b_fire = busy_q && !aw_valid_q && !w_valid_q && m_axi_bvalid;
  wire b_okay = !m_axi_bresp[1];

  // head of the pending completions
  wire [ENTRY_BITS-1:0] head = pending_q[pending_rd_q];
  wire [63:0] head_cookie = head[ENTRY_BITS-1-:64];
  wire [19:0] head_index = head[35:16];
  wire [7:0] head_code = head[15:8];
  wire [7:0] head_opcode = head[7:0];
  wire head_error = head_code != OM_ERR_NONE;
  // the slot address and the space flag take a cycle to follow CPL_PROD
  wire head_drained = pending_count_q != 0 && drained_q != 0 && !busy_q && !settle_q;
  wire head_void = head_drained && head_error && void_q;
  wire head_drop = head_drained && !head_void && cpl_discard && (hold_q || !space_q);
  wire head_start = head_drained && !head_void && !head_drop && !hold_q && space_q;
  wire b_pop = b_fire && (b_okay || head_error);
  wire pop = head_void || head_drop || b_pop;

  // completion record
  reg [255:0] record;
  always @(*) begin
    record = {OM_BEAT_BITS{1'b0}};
    record[OM_CPL_COOKIE_MSB:OM_CPL_COOKIE_LSB] = head_cookie;
    record[OM_CPL_INDEX_MSB:OM_CPL_INDEX_LSB] = {12'd0, head_index};
    record[OM_CPL_CODE_MSB:OM_CPL_CODE_LSB] = head_code;
    record[OM_CPL_OPCODE_MSB:OM_CPL_OPCODE_LSB] = head_opcode;
    record[OM_CPL_PHASE_BIT] = phase_q;
  end

  // A ring spans at most 2^25 bytes, so only the low 25 bits of the base take a carry chain.
  // The upper bits pick the base or the base plus one, both held in registers.
  wire [25:0] ring_offset = {1'b0, base_q[24:0]} + {1'b0, prod_q, 5'd0};

  // ring state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mask_q <= 20'd0;
      prod_q      <= 20'd0;
      phase_q     <= 1'b1;
      space_q     <= 1'b0;
      base_q      <= 64'd0;
      base_next_q <= 39'd0;
      slot_addr_q <= 64'd0;
    end else begin
      ring_mask_q <= ~({20{1'b1}} << cpl_size);
      space_q     <= prod_next != (cpl_cons & ring_mask_q);
      base_q      <= cpl_base;
      base_next_q <= base_q[63:25] + 39'd1;
      slot_addr_q <= {ring_offset[25] ? base_next_q : base_q[63:25], ring_offset[24:0]};
      if (cpl_clear) begin
        prod_q  <= 20'd0;
        phase_q <= 1'b1;
      end else if (b_fire && b_okay) begin
        prod_q <= prod_next;
        if (prod_next == 20'd0) phase_q <= !phase_q;
      end
    end
  end

  always @(posedge clk) begin
    if (cpl_push) pending_q[pending_wr_q] <= {cpl_cookie, cpl_index, cpl_code, cpl_opcode};
  end

  // pending completions and their drains
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_wr_q    <= {PENDING_BITS{1'b0}};
      pending_rd_q    <= {PENDING_BITS{1'b0}};
      pending_count_q <= {(PENDING_BITS + 1) {1'b0}};
      drained_q       <= {(PENDING_BITS + 1) {1'b0}};
      hold_q          <= 1'b0;
      hold_resp_q     <= 2'b00;
      void_q          <= 1'b0;
      cpl_error_done  <= 1'b0;
    end else begin
      if (cpl_push) pending_wr_q <= pending_wr_q + 1'b1;
      if (pop) pending_rd_q <= pending_rd_q + 1'b1;
      pending_count_q <= pending_count_q + {{PENDING_BITS{1'b0}}, cpl_push} -
          {{PENDING_BITS{1'b0}}, pop};
      drained_q <= drained_q + {{PENDING_BITS{1'b0}}, upd_fence_drained} -
          {{PENDING_BITS{1'b0}}, pop};

      // a fence completion answered with an error stays at the head until a restart
      if (cpl_retry || cpl_clear) hold_q <= 1'b0;
      else if (b_fire && !b_okay && !head_error) hold_q <= 1'b1;
      if (b_fire && !b_okay) hold_resp_q <= m_axi_bresp;

      // The error completion behind a held one is voided, because the restart executes its
      // command again and posts it anew.
      if (cpl_clear || head_void) void_q <= 1'b0;
      else if (cpl_void_error) void_q <= 1'b1;

      cpl_error_done <= (b_pop || head_drop) && head_error;
    end
  end

  // one record write at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      settle_q      <= 1'b0;
      aw_valid_q    <= 1'b0;
      w_valid_q     <= 1'b0;
      aw_addr_q     <= 64'd0;
      w_data_q      <= {OM_BEAT_BITS{1'b0}};
      event_q       <= 1'b0;
      error_event_q <= 1'b0;
    end else begin
      event_q       <= b_fire && b_okay;
      settle_q      <= b_fire || cpl_clear;
      error_event_q <= b_fire && !b_okay;

      if (head_start) begin
        busy_q     <= 1'b1;
        aw_valid_q <= 1'b1;
        w_valid_q  <= 1'b1;
        aw_addr_q  <= slot_addr_q;
        w_data_q   <= record;
      end else begin
        if (m_axi_awready) aw_valid_q <= 1'b0;
        if (m_axi_wready) w_valid_q <= 1'b0;
        if (b_fire) busy_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = {OM_AXI_ID_BITS{1'b0}};
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_wvalid = w_valid_q;
  assign m_axi_wdata = w_data_q;
  assign m_axi_wstrb = {OM_AXI_STRB_BITS{1'b1}};
  assign m_axi_wlast = 1'b1;
  assign m_axi_bready = busy_q && !aw_valid_q && !w_valid_q;

  assign cpl_room = pending_count_q < PENDING;
  assign cpl_hold = hold_q;
  assign cpl_hold_code = hold_resp_q == AXI_RESP_DECERR ? OM_ERR_DECERR : OM_ERR_SLVERR;
  assign cpl_hold_opcode = head_opcode;
  assign cpl_idle = pending_count_q == 0 && !busy_q;
  assign cpl_prod = prod_q;
  assign cpl_event = event_q;
  assign cpl_wr_error_event = error_event_q;

endmodule
