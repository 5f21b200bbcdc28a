module om_ram_sp #(
    parameter ADDR_BITS = 8,
    parameter DATA_BITS = 32,
    // only the macro build holds its read data
    /* verilator lint_off UNUSEDPARAM */
    parameter HOLD = 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input                  clk,
    input                  ram_en,
    input                  ram_we,
    input  [ADDR_BITS-1:0] ram_addr,
    input  [DATA_BITS-1:0] ram_wdata,
    output [DATA_BITS-1:0] ram_rdata
);

  localparam WORDS = 1 << ADDR_BITS;

`ifdef OM_RAM_MACROS

  `include "om_ram_macros.vh"

  localparam SPLIT = macro_split(OM_SP_FIRST_KIND, OM_SP_LAST_KIND, ADDR_BITS, DATA_BITS);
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
        om_ram_sp_bank #(
            .KIND     (MAIN_KIND),
            .ADDR_BITS(ADDR_BITS),
            .DATA_BITS(MAIN_BITS)
        ) u_bank (
            .clk       (clk),
            .bank_en   (ram_en),
            .bank_we   (ram_we),
            .bank_addr (ram_addr),
            .bank_wdata(ram_wdata[MAIN_BITS-1:0]),
            .bank_rdata(macro_rdata[MAIN_BITS-1:0])
        );
      end

      if (REST_BITS > 0) begin : rest
        om_ram_sp_bank #(
            .KIND     (REST_KIND),
            .ADDR_BITS(ADDR_BITS),
            .DATA_BITS(REST_BITS)
        ) u_bank (
            .clk       (clk),
            .bank_en   (ram_en),
            .bank_we   (ram_we),
            .bank_addr (ram_addr),
            .bank_wdata(ram_wdata[DATA_BITS-1:MAIN_BITS]),
            .bank_rdata(macro_rdata[DATA_BITS-1:MAIN_BITS])
        );
      end

      // The macro output is undefined after a write or an idle cycle, so the last word read
      // is held here. A user that takes the data only in the cycle after its read sets HOLD to 0
      // and keeps the hold's choice off its read path.
      always @(posedge clk) begin
        read_q <= ram_en & ~ram_we;
        if (read_q) hold_q <= macro_rdata;
      end

      assign ram_rdata = (HOLD == 0 || read_q) ? macro_rdata : hold_q;
    end else begin : flops
      reg [DATA_BITS-1:0] mem[0:WORDS-1];
      reg [DATA_BITS-1:0] rdata_q;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) mem[ram_addr] <= ram_wdata;
          else rdata_q <= mem[ram_addr];
        end
      end

      assign ram_rdata = rdata_q;
    end
  endgenerate

`else

  reg [DATA_BITS-1:0] mem[0:WORDS-1];
  reg [DATA_BITS-1:0] rdata_q;

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) mem[ram_addr] <= ram_wdata;
      else rdata_q <= mem[ram_addr];
    end
  end

  assign ram_rdata = rdata_q;

`endif

endmodule
