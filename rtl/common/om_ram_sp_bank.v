`ifdef OM_RAM_MACROS

module om_ram_sp_bank #(
    parameter KIND = 0,
    parameter ADDR_BITS = 8,
    parameter DATA_BITS = 32
) (
    input                  clk,
    input                  bank_en,
    input                  bank_we,
    input  [ADDR_BITS-1:0] bank_addr,
    input  [DATA_BITS-1:0] bank_wdata,
    output [DATA_BITS-1:0] bank_rdata
);

  `include "om_ram_macros.vh"

  localparam MACRO_ADDR_BITS = macro_addr_bits(KIND);
  localparam MACRO_DATA_BITS = macro_data_bits(KIND);
  localparam COLUMNS = (DATA_BITS + MACRO_DATA_BITS - 1) / MACRO_DATA_BITS;
  localparam ROW_BITS = ADDR_BITS > MACRO_ADDR_BITS ? ADDR_BITS - MACRO_ADDR_BITS : 0;
  localparam ROWS = 1 << ROW_BITS;
  localparam ROW_DATA_BITS = COLUMNS * MACRO_DATA_BITS;

  wire [   MACRO_ADDR_BITS-1:0] macro_addr;
  wire [     ROW_DATA_BITS-1:0] macro_wdata;
  // the last column's bits above DATA_BITS are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROWS*ROW_DATA_BITS-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              ROWS-1:0] row_en;
  wire [              ROWS-1:0] row_we;

  genvar row;
  genvar column;
  generate
    // address and data padding
    if (ADDR_BITS >= MACRO_ADDR_BITS) begin : addr_cut
      assign macro_addr = bank_addr[MACRO_ADDR_BITS-1:0];
    end else begin : addr_pad
      assign macro_addr = {{(MACRO_ADDR_BITS - ADDR_BITS) {1'b0}}, bank_addr};
    end

    if (ROW_DATA_BITS > DATA_BITS) begin : data_pad
      assign macro_wdata = {{(ROW_DATA_BITS - DATA_BITS) {1'b0}}, bank_wdata};
    end else begin : data_full
      assign macro_wdata = bank_wdata;
    end

    // row select
    if (ROW_BITS == 0) begin : one_row
      assign row_en = bank_en;
      assign row_we = bank_we;
      assign bank_rdata = macro_rdata[DATA_BITS-1:0];
    end else begin : rows
      wire [ROW_BITS-1:0] row_addr = bank_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
      reg  [ROW_BITS-1:0] read_row_q;

      // Taken in every cycle, because the data is used only in the cycle after a read. An enable
      // from bank_we would put the write decision's fan-out to every macro of the bank on this path.
      always @(posedge clk) begin
        read_row_q <= row_addr;
      end

      // The write enable is decoded per row like the chip enable, which it only qualifies, so the
      // late write decision drives one gate per row instead of every macro of the bank.
      for (row = 0; row < ROWS; row = row + 1) begin : decode
        assign row_en[row] = bank_en & (row_addr == row);
        assign row_we[row] = bank_we & (row_addr == row);
      end

      assign bank_rdata = macro_rdata[read_row_q*ROW_DATA_BITS+:DATA_BITS];
    end

    // macro array
    for (row = 0; row < ROWS; row = row + 1) begin : row_macros
      for (column = 0; column < COLUMNS; column = column + 1) begin : column_macros
        localparam LOW = column * MACRO_DATA_BITS;
        localparam READ_LOW = row * ROW_DATA_BITS + LOW;

        if (KIND == OM_FAKERAM7_256X256) begin : macro
          fakeram7_256x256 u_macro (
              .clk   (clk),
              .ce_in (row_en[row]),
              .we_in (row_we[row]),
              .addr_in(macro_addr),
              .wd_in (macro_wdata[LOW+:MACRO_DATA_BITS]),
              .rd_out(macro_rdata[READ_LOW+:MACRO_DATA_BITS])
          );
        end else if (KIND == OM_FAKERAM7_256X32) begin : macro
          fakeram7_256x32 u_macro (
              .clk   (clk),
              .ce_in (row_en[row]),
              .we_in (row_we[row]),
              .addr_in(macro_addr),
              .wd_in (macro_wdata[LOW+:MACRO_DATA_BITS]),
              .rd_out(macro_rdata[READ_LOW+:MACRO_DATA_BITS])
          );
        end else if (KIND == OM_FAKERAM7_2048X39) begin : macro
          fakeram7_2048x39 u_macro (
              .clk   (clk),
              .ce_in (row_en[row]),
              .we_in (row_we[row]),
              .addr_in(macro_addr),
              .wd_in (macro_wdata[LOW+:MACRO_DATA_BITS]),
              .rd_out(macro_rdata[READ_LOW+:MACRO_DATA_BITS])
          );
        end else if (KIND == OM_FAKERAM7_64X256) begin : macro
          fakeram7_64x256 u_macro (
              .clk   (clk),
              .ce_in (row_en[row]),
              .we_in (row_we[row]),
              .addr_in(macro_addr),
              .wd_in (macro_wdata[LOW+:MACRO_DATA_BITS]),
              .rd_out(macro_rdata[READ_LOW+:MACRO_DATA_BITS])
          );
        end else begin : macro
          fakeram7_128x64 u_macro (
              .clk   (clk),
              .ce_in (row_en[row]),
              .we_in (row_we[row]),
              .addr_in(macro_addr),
              .wd_in (macro_wdata[LOW+:MACRO_DATA_BITS]),
              .rd_out(macro_rdata[READ_LOW+:MACRO_DATA_BITS])
          );
        end
      end
    end
  endgenerate

endmodule

`endif
