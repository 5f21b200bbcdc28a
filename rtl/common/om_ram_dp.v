module om_ram_dp #(
    parameter ADDR_BITS = 8,
    parameter DATA_BITS = 32
) (
    input                  clk,
    input                  ram_rd_en,
    input  [ADDR_BITS-1:0] ram_rd_addr,
    output [DATA_BITS-1:0] ram_rdata,
    input                  ram_wr_en,
    input  [ADDR_BITS-1:0] ram_wr_addr,
    input  [DATA_BITS-1:0] ram_wdata
);

  localparam WORDS = 1 << ADDR_BITS;

`ifdef OM_RAM_MACROS

  `include "om_ram_macros.vh"

  localparam SPLIT = macro_split(OM_DP_FIRST_KIND, OM_DP_LAST_KIND, ADDR_BITS, DATA_BITS);
  localparam MAIN_KIND = SPLIT / 16;
  localparam REST_KIND = SPLIT % 16;
  localparam MAIN_BITS = (DATA_BITS / macro_data_bits(MAIN_KIND)) * macro_data_bits(MAIN_KIND);
  localparam REST_BITS = DATA_BITS - MAIN_BITS;

  generate
    if (WORDS * DATA_BITS > OM_FLOP_RAM_MAX_BITS) begin : macros
      wire [DATA_BITS-1:0] macro_rdata;
      reg                  read_q;
      reg  [DATA_BITS-1:0] hold_q;

      if (MAIN_BITS > 0) begin : main
        om_ram_dp_bank #(
            .KIND     (MAIN_KIND),
            .ADDR_BITS(ADDR_BITS),
            .DATA_BITS(MAIN_BITS)
        ) u_bank (
            .clk         (clk),
            .bank_rd_en  (ram_rd_en),
            .bank_rd_addr(ram_rd_addr),
            .bank_rdata  (macro_rdata[MAIN_BITS-1:0]),
            .bank_wr_en  (ram_wr_en),
            .bank_wr_addr(ram_wr_addr),
            .bank_wdata  (ram_wdata[MAIN_BITS-1:0])
        );
      end

      if (REST_BITS > 0) begin : rest
        om_ram_dp_bank #(
            .KIND     (REST_KIND),
            .ADDR_BITS(ADDR_BITS),
            .DATA_BITS(REST_BITS)
        ) u_bank (
            .clk         (clk),
            .bank_rd_en  (ram_rd_en),
            .bank_rd_addr(ram_rd_addr),
            .bank_rdata  (macro_rdata[DATA_BITS-1:MAIN_BITS]),
            .bank_wr_en  (ram_wr_en),
            .bank_wr_addr(ram_wr_addr),
            .bank_wdata  (ram_wdata[DATA_BITS-1:MAIN_BITS])
        );
      end

      // The macro output is undefined after a cycle without a read, so the last word read is
      // held here.
      always @(posedge clk) begin
        read_q <= ram_rd_en;
        if (read_q) hold_q <= macro_rdata;
      end

      assign ram_rdata = read_q ? macro_rdata : hold_q;
    end else begin : flops
      reg [DATA_BITS-1:0] mem[0:WORDS-1];
      reg [DATA_BITS-1:0] rdata_q;

      always @(posedge clk) begin
        if (ram_wr_en) mem[ram_wr_addr] <= ram_wdata;
        if (ram_rd_en) rdata_q <= mem[ram_rd_addr];
      end

      assign ram_rdata = rdata_q;
    end
  endgenerate

`else

  reg [DATA_BITS-1:0] mem[0:WORDS-1];
  reg [DATA_BITS-1:0] rdata_q;

  always @(posedge clk) begin
    if (ram_wr_en) mem[ram_wr_addr] <= ram_wdata;
    if (ram_rd_en) rdata_q <= mem[ram_rd_addr];
  end

  assign ram_rdata = rdata_q;

`endif

endmodule
