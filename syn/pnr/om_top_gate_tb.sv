`timescale 1ns / 1ps

module om_top_gate_tb;

  localparam RESET_CYCLES = 16;
  localparam RUN_CYCLES = 2000;
  localparam CONTROL_BITS = 13;

  reg          clk = 1'b0;
  reg          rst_n = 1'b0;

  // idle inputs
  reg          s_key_tvalid = 1'b0;
  reg  [159:0] s_key_tdata = 160'd0;
  reg          m_res_tready = 1'b1;
  reg          s_axil_awvalid = 1'b0;
  reg  [ 11:0] s_axil_awaddr = 12'd0;
  reg  [  2:0] s_axil_awprot = 3'd0;
  reg          s_axil_wvalid = 1'b0;
  reg  [ 31:0] s_axil_wdata = 32'd0;
  reg  [  3:0] s_axil_wstrb = 4'd0;
  reg          s_axil_bready = 1'b1;
  reg          s_axil_arvalid = 1'b0;
  reg  [ 11:0] s_axil_araddr = 12'd0;
  reg  [  2:0] s_axil_arprot = 3'd0;
  reg          s_axil_rready = 1'b1;
  reg          m_axi_arready = 1'b0;
  reg          m_axi_rvalid = 1'b0;
  reg  [  3:0] m_axi_rid = 4'd0;
  reg  [255:0] m_axi_rdata = 256'd0;
  reg  [  1:0] m_axi_rresp = 2'd0;
  reg          m_axi_rlast = 1'b0;
  reg          m_axi_awready = 1'b0;
  reg          m_axi_wready = 1'b0;
  reg          m_axi_bvalid = 1'b0;
  reg  [  3:0] m_axi_bid = 4'd0;
  reg  [  1:0] m_axi_bresp = 2'd0;

  wire         s_key_tready;
  wire         m_res_tvalid;
  wire [ 47:0] m_res_tdata;
  wire         s_axil_awready;
  wire         s_axil_wready;
  wire         s_axil_bvalid;
  wire [  1:0] s_axil_bresp;
  wire         s_axil_arready;
  wire         s_axil_rvalid;
  wire [ 31:0] s_axil_rdata;
  wire [  1:0] s_axil_rresp;
  wire         m_axi_arvalid;
  wire [  3:0] m_axi_arid;
  wire [ 63:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire         m_axi_rready;
  wire         m_axi_awvalid;
  wire [  3:0] m_axi_awid;
  wire [ 63:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire         m_axi_wvalid;
  wire [255:0] m_axi_wdata;
  wire [ 31:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_bready;
  wire         irq;

  om_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_key_tvalid  (s_key_tvalid),
      .s_key_tready  (s_key_tready),
      .s_key_tdata   (s_key_tdata),
      .m_res_tvalid  (m_res_tvalid),
      .m_res_tready  (m_res_tready),
      .m_res_tdata   (m_res_tdata),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq           (irq)
  );

  always #1.25 clk = ~clk;

  wire [CONTROL_BITS-1:0] control = {
    s_key_tready,
    m_res_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  integer cycle;
  integer unknown_cycles;
  integer ready_cycle;

  // The reset is asserted from time 0, so control outputs must be known
  // from the second edge on, and no input may be accepted in reset.
  initial begin
    unknown_cycles = 0;
    ready_cycle = -1;
    repeat (2) @(posedge clk);
    for (cycle = 2; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        $error("cycle %0d in reset: control outputs %b", cycle, control);
        unknown_cycles = unknown_cycles + 1;
      end else if (s_key_tready || s_axil_awready || s_axil_wready || s_axil_arready) begin
        $error("cycle %0d in reset: a ready output is asserted (%b)", cycle, control);
      end
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        $error("cycle %0d after reset: control outputs %b", cycle, control);
        unknown_cycles = unknown_cycles + 1;
      end
      if (ready_cycle < 0 && s_key_tready === 1'b1) ready_cycle = cycle;
    end

    if (unknown_cycles != 0) $error("%0d cycles with unknown control outputs", unknown_cycles);
    $display("gate reset: control outputs known over %0d cycles in and %0d after reset; s_key_tready first high %0d cycles after reset",
             RESET_CYCLES - 2, RUN_CYCLES, ready_cycle);
    $finish;
  end

endmodule
