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
    input  wire         cpl_start,
    input  wire [ 63:0] cpl_cookie,
    input  wire [ 19:0] cpl_index,
    input  wire [  7:0] cpl_code,
    input  wire [  7:0] cpl_opcode,
    output wire         cpl_space,
    output wire         cpl_busy,
    output reg          cpl_done,
    output reg          cpl_done_error,
    output reg  [  1:0] cpl_done_resp,
    output wire [ 19:0] cpl_prod,
    output wire         cpl_event,
    output wire         cpl_wr_error_event
);

  `include "om_cmd.vh"

  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [2:0] AXI_SIZE_BEAT = 3'd5;

  reg  [ 19:0] ring_mask_q;
  reg  [ 19:0] prod_q;
  reg          phase_q;
  reg          space_q;
  reg  [ 63:0] base_q;
  reg  [ 38:0] base_next_q;
  reg  [ 63:0] slot_addr_q;

  reg          busy_q;
  reg          aw_valid_q;
  reg          w_valid_q;
  reg  [ 63:0] aw_addr_q;
  reg  [255:0] w_data_q;
  reg          event_q;
  reg          error_event_q;

  wire [ 19:0] prod_next = (prod_q + 20'd1) & ring_mask_q;
  wire         b_fire = busy_q && !aw_valid_q && !w_valid_q && m_axi_bvalid;
  wire         b_okay = !m_axi_bresp[1];

  // completion record
  reg  [255:0] record;
  always @(*) begin
    record = {OM_BEAT_BITS{1'b0}};
    record[OM_CPL_COOKIE_MSB:OM_CPL_COOKIE_LSB] = cpl_cookie;
    record[OM_CPL_INDEX_MSB:OM_CPL_INDEX_LSB] = {12'd0, cpl_index};
    record[OM_CPL_CODE_MSB:OM_CPL_CODE_LSB] = cpl_code;
    record[OM_CPL_OPCODE_MSB:OM_CPL_OPCODE_LSB] = cpl_opcode;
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

  // one record write at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      aw_valid_q     <= 1'b0;
      w_valid_q      <= 1'b0;
      aw_addr_q      <= 64'd0;
      w_data_q       <= {OM_BEAT_BITS{1'b0}};
      cpl_done       <= 1'b0;
      cpl_done_error <= 1'b0;
      cpl_done_resp  <= 2'b00;
      event_q        <= 1'b0;
      error_event_q  <= 1'b0;
    end else begin
      cpl_done      <= b_fire;
      event_q       <= b_fire && b_okay;
      error_event_q <= b_fire && !b_okay;
      if (b_fire) begin
        cpl_done_error <= !b_okay;
        cpl_done_resp  <= m_axi_bresp;
      end

      if (cpl_start && !busy_q) begin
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

  assign cpl_space = space_q;
  assign cpl_busy = busy_q;
  assign cpl_prod = prod_q;
  assign cpl_event = event_q;
  assign cpl_wr_error_event = error_event_q;

endmodule
