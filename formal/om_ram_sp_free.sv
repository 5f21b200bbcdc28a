// RAM stand-in: the read data is left undriven, and the proof script makes it free in every cycle.
module om_ram_sp #(
    parameter ADDR_BITS = 8,
    parameter DATA_BITS = 32,
    parameter HOLD      = 1
) (
    input                  clk,
    input                  ram_en,
    input                  ram_we,
    input  [ADDR_BITS-1:0] ram_addr,
    input  [DATA_BITS-1:0] ram_wdata,
    output [DATA_BITS-1:0] ram_rdata
);

  logic [DATA_BITS-1:0] free_data;

  assign ram_rdata = free_data;

endmodule
