`timescale 1ns / 1ps

module om_top_gate_tb;

  localparam RESET_CYCLES = 16;
  localparam SWEEP_CYCLES = 8300;
  localparam CONTROL_BITS = 13;

  reg          clk = 1'b0;
  reg          rst_n = 1'b0;

  // idle inputs
  reg          s_key_tvalid = 1'b0;
  reg  [303:0] s_key_tdata = 304'd0;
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
  wire [ 95:0] m_res_tdata;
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

  `include "om_regs.vh"

  // outputs that the specification holds low in reset
  wire [CONTROL_BITS-1:0] low_in_reset = {
    s_key_tready,
    m_res_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    1'b0,
    m_axi_awvalid,
    m_axi_wvalid,
    1'b0,
    irq
  };

  integer cycle;
  integer unknown_cycles;
  integer wait_cycles;

  task check_known(input integer at_cycle, input reg in_reset);
    begin
      if (^control === 1'bx) begin
        $error("cycle %0d %s reset: control outputs %b", at_cycle, in_reset ? "in" : "after", control);
        unknown_cycles = unknown_cycles + 1;
      end
    end
  endtask

  task register_write(input [11:0] address, input [31:0] data);
    reg address_done;
    reg data_done;
    begin
      @(negedge clk);
      s_axil_awaddr = address;
      s_axil_awvalid = 1'b1;
      s_axil_wdata = data;
      s_axil_wstrb = 4'hf;
      s_axil_wvalid = 1'b1;
      address_done = 1'b0;
      data_done = 1'b0;
      wait_cycles = 0;
      while (!(address_done && data_done) && wait_cycles < 64) begin
        @(posedge clk);
        if (s_axil_awready === 1'b1) address_done = 1'b1;
        if (s_axil_wready === 1'b1) data_done = 1'b1;
        @(negedge clk);
        if (address_done) s_axil_awvalid = 1'b0;
        if (data_done) s_axil_wvalid = 1'b0;
        wait_cycles = wait_cycles + 1;
      end
      wait_cycles = 0;
      while (s_axil_bvalid !== 1'b1 && wait_cycles < 64) begin
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (!(address_done && data_done) || s_axil_bvalid !== 1'b1 || s_axil_bresp !== 2'b00)
        $error("write of %h to %h was not taken (bvalid %b, bresp %b)", data, address, s_axil_bvalid, s_axil_bresp);
      @(negedge clk);
    end
  endtask

  task register_read(input [11:0] address, output [31:0] data);
    reg address_done;
    begin
      @(negedge clk);
      s_axil_araddr = address;
      s_axil_arvalid = 1'b1;
      address_done = 1'b0;
      wait_cycles = 0;
      while (!address_done && wait_cycles < 64) begin
        @(posedge clk);
        if (s_axil_arready === 1'b1) address_done = 1'b1;
        @(negedge clk);
        if (address_done) s_axil_arvalid = 1'b0;
        wait_cycles = wait_cycles + 1;
      end
      wait_cycles = 0;
      while (s_axil_rvalid !== 1'b1 && wait_cycles < 64) begin
        @(negedge clk);
        wait_cycles = wait_cycles + 1;
      end
      data = s_axil_rdata;
      if (!address_done || s_axil_rvalid !== 1'b1 || s_axil_rresp !== 2'b00)
        $error("read of %h was not answered (rvalid %b, rresp %b)", address, s_axil_rvalid, s_axil_rresp);
      @(negedge clk);
    end
  endtask

  reg [31:0] status;

  // The reset is asserted from time 0. The clearing sweep takes at most 8,192
  // cycles, after which lookups are enabled and the key port must open.
  initial begin
    unknown_cycles = 0;
    repeat (2) @(posedge clk);
    for (cycle = 2; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known(cycle, 1'b1);
      if (low_in_reset !== {CONTROL_BITS{1'b0}})
        $error("cycle %0d in reset: an output that must be low is not (%b)", cycle, low_in_reset);
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < SWEEP_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known(cycle, 1'b0);
      if (s_key_tready !== 1'b0) $error("cycle %0d after reset: key port open before lookups are enabled", cycle);
    end

    register_read(OM_REG_STATUS, status);
    if (status[OM_STATUS_INIT_DONE] !== 1'b1) $error("clearing sweep not done: STATUS %h", status);
    register_write(OM_REG_CTRL, 32'd1 << OM_CTRL_LOOKUP_EN);
    wait_cycles = 0;
    while (s_key_tready !== 1'b1 && wait_cycles < 16) begin
      @(negedge clk);
      check_known(SWEEP_CYCLES + wait_cycles, 1'b0);
      wait_cycles = wait_cycles + 1;
    end
    if (s_key_tready !== 1'b1) $error("key port still closed 16 cycles after lookups were enabled");

    if (unknown_cycles != 0) $error("%0d cycles with unknown control outputs", unknown_cycles);
    $display("gate reset: control outputs known over %0d cycles in and %0d after reset; STATUS %h; key port open %0d cycles after CTRL.LOOKUP_EN",
             RESET_CYCLES - 2, SWEEP_CYCLES, status, wait_cycles);
    $finish;
  end

endmodule
