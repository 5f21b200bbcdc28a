`ifdef OM_RAM_MACROS

module om_ram_dp_bank #(
    parameter KIND = 5,
    parameter ADDR_BITS = 7,
    parameter DATA_BITS = 64
) (
    input                  clk,
    input                  bank_rd_en,
    input  [ADDR_BITS-1:0] bank_rd_addr,
    output [DATA_BITS-1:0] bank_rdata,
    input                  bank_wr_en,
    input  [ADDR_BITS-1:0] bank_wr_addr,
    input  [DATA_BITS-1:0] bank_wdata
);

  `include "om_ram_macros.vh"

  localparam MACRO_ADDR_BITS = macro_addr_bits(KIND);
  localparam MACRO_DATA_BITS = macro_data_bits(KIND);
  localparam COLUMNS = (DATA_BITS + MACRO_DATA_BITS - 1) / MACRO_DATA_BITS;
  localparam ROW_BITS = ADDR_BITS > MACRO_ADDR_BITS ? ADDR_BITS - MACRO_ADDR_BITS : 0;
  localparam ROWS = 1 << ROW_BITS;
  localparam ROW_DATA_BITS = COLUMNS * MACRO_DATA_BITS;

  wire [   MACRO_ADDR_BITS-1:0] macro_rd_addr;
  wire [   MACRO_ADDR_BITS-1:0] macro_wr_addr;
  wire [     ROW_DATA_BITS-1:0] macro_wdata;
  // the last column's bits above DATA_BITS are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROWS*ROW_DATA_BITS-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              ROWS-1:0] read_row_en;
  wire [              ROWS-1:0] write_row_en;

  genvar row;
  genvar column;
  generate
    // address and data padding
    if (ADDR_BITS >= MACRO_ADDR_BITS) begin : addr_cut
      assign macro_rd_addr = bank_rd_addr[MACRO_ADDR_BITS-1:0];
      assign macro_wr_addr = bank_wr_addr[MACRO_ADDR_BITS-1:0];
    end else begin : addr_pad
      assign macro_rd_addr = {{(MACRO_ADDR_BITS - ADDR_BITS) {1'b0}}, bank_rd_addr};
      assign macro_wr_addr = {{(MACRO_ADDR_BITS - ADDR_BITS) {1'b0}}, bank_wr_addr};
    end

    if (ROW_DATA_BITS > DATA_BITS) begin : data_pad
      assign macro_wdata = {{(ROW_DATA_BITS - DATA_BITS) {1'b0}}, bank_wdata};
    end else begin : data_full
      assign macro_wdata = bank_wdata;
    end

    // row select
    if (ROW_BITS == 0) begin : one_row
      assign read_row_en  = bank_rd_en;
      assign write_row_en = bank_wr_en;
      assign bank_rdata   = macro_rdata[DATA_BITS-1:0];
    end else begin : rows
      wire [ROW_BITS-1:0] read_row_addr = bank_rd_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
      wire [ROW_BITS-1:0] write_row_addr = bank_wr_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
      reg  [ROW_BITS-1:0] read_row_q;

      always @(posedge clk) begin
        if (bank_rd_en) read_row_q <= read_row_addr;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : decode
        assign read_row_en[row]  = bank_rd_en & (read_row_addr == row);
        assign write_row_en[row] = bank_wr_en & (write_row_addr == row);
      end

      assign bank_rdata = macro_rdata[read_row_q*ROW_DATA_BITS+:DATA_BITS];
    end

    // macro array
    for (row = 0; row < ROWS; row = row + 1) begin : row_macros
      for (column = 0; column < COLUMNS; column = column + 1) begin : column_macros
        localparam LOW = column * MACRO_DATA_BITS;
        localparam READ_LOW = row * ROW_DATA_BITS + LOW;

        if (KIND == OM_FAKEREGFILE_128X64) begin : macro
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_row_en[row]),
              .raddr_in (macro_rd_addr),
              .rdata_out(macro_rdata[READ_LOW+:MACRO_DATA_BITS]),
              .wen_in   (write_row_en[row]),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wdata[LOW+:MACRO_DATA_BITS]),
              .wmask_in ({MACRO_DATA_BITS{1'b1}})
          );
        end else if (KIND == OM_FAKEREGFILE_64X64) begin : macro
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_row_en[row]),
              .raddr_in (macro_rd_addr),
              .rdata_out(macro_rdata[READ_LOW+:MACRO_DATA_BITS]),
              .wen_in   (write_row_en[row]),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wdata[LOW+:MACRO_DATA_BITS]),
              .wmask_in ({MACRO_DATA_BITS{1'b1}})
          );
        end else begin : macro
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (read_row_en[row]),
              .raddr_in (macro_rd_addr),
              .rdata_out(macro_rdata[READ_LOW+:MACRO_DATA_BITS]),
              .wen_in   (write_row_en[row]),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wdata[LOW+:MACRO_DATA_BITS]),
              .wmask_in ({MACRO_DATA_BITS{1'b1}})
          );
        end
      end
    end
  endgenerate

endmodule

`endif
