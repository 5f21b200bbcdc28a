module om_mem_ecc (
    input  wire [287:0] ecc_code,
    output wire [255:0] ecc_data,
    output wire         ecc_corrected,
    output wire         ecc_ue,
    output reg  [  7:0] ecc_syndrome,
    output reg  [  1:0] ecc_codeword
);

  `include "om_defs.vh"

  wire [  OM_WORD_CODEWORDS-1:0] single;
  wire [  OM_WORD_CODEWORDS-1:0] double;
  wire [OM_WORD_CODEWORDS*8-1:0] syndrome;

  genvar k;
  generate
    for (k = 0; k < OM_WORD_CODEWORDS; k = k + 1) begin : g_codeword
      om_secded_dec72 u_dec (
          .code    (ecc_code[OM_CODE_BITS*k+:OM_CODE_BITS]),
          .data    (ecc_data[OM_DATA64*k+:OM_DATA64]),
          .single  (single[k]),
          .double  (double[k]),
          .syndrome(syndrome[8*k+:8])
      );
    end
  endgenerate

  assign ecc_ue = |double;
  assign ecc_corrected = |single;

  // report the lowest uncorrectable codeword, else the lowest corrected one
  integer index;
  always @(*) begin
    ecc_syndrome = 8'd0;
    ecc_codeword = 2'd0;
    for (index = OM_WORD_CODEWORDS - 1; index >= 0; index = index - 1) begin
      if (single[index] && !ecc_ue) begin
        ecc_syndrome = syndrome[8*index+:8];
        ecc_codeword = index[1:0];
      end
    end
    for (index = OM_WORD_CODEWORDS - 1; index >= 0; index = index - 1) begin
      if (double[index]) begin
        ecc_syndrome = syndrome[8*index+:8];
        ecc_codeword = index[1:0];
      end
    end
  end

endmodule
