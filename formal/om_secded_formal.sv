module om_secded_formal (
    input logic [63:0] data,
    input logic [ 6:0] first_bit,
    input logic [ 6:0] second_bit
);

  logic [71:0] code;
  logic [71:0] one_flip;
  logic [71:0] two_flips;
  logic [63:0] clean_data;
  logic [63:0] one_data;
  logic        clean_single;
  logic        clean_double;
  logic        one_single;
  logic        one_double;
  logic        two_single;
  logic        two_double;
  logic [63:0] two_data;
  logic [ 7:0] clean_syndrome;
  logic [ 7:0] one_syndrome;
  logic [ 7:0] two_syndrome;

  om_secded_enc72 u_enc (
      .data(data),
      .code(code)
  );

  assign one_flip  = code ^ (72'd1 << first_bit);
  assign two_flips = one_flip ^ (72'd1 << second_bit);

  om_secded_dec72 u_clean (
      .code    (code),
      .data    (clean_data),
      .single  (clean_single),
      .double  (clean_double),
      .syndrome(clean_syndrome)
  );

  om_secded_dec72 u_one (
      .code    (one_flip),
      .data    (one_data),
      .single  (one_single),
      .double  (one_double),
      .syndrome(one_syndrome)
  );

  om_secded_dec72 u_two (
      .code    (two_flips),
      .data    (two_data),
      .single  (two_single),
      .double  (two_double),
      .syndrome(two_syndrome)
  );

  always_comb begin
    assume (first_bit < 72 && second_bit < 72 && first_bit != second_bit);

    // a clean word decodes to itself with no error
    assert (clean_data == data && !clean_single && !clean_double && clean_syndrome == 8'd0);

    // every single-bit error is corrected and flagged as single
    assert (one_data == data && one_single && !one_double);

    // every double-bit error is flagged as double, never as single
    assert (two_double && !two_single);
  end

endmodule
