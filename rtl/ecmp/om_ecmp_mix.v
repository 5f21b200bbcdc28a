module om_ecmp_mix (
    input  wire [15:0] mix_hash,
    input  wire [15:0] mix_seed,
    output wire [15:0] mix_value
);

  `include "om_defs.vh"

  localparam HASH_BITS = OM_FLOW_HASH_BITS;

  // linear step, a bijection of the hash values
  function [HASH_BITS-1:0] mix_linear;
    input [HASH_BITS-1:0] value;
    reg [HASH_BITS-1:0] step1;
    reg [HASH_BITS-1:0] step2;
    begin
      step1      = value ^ (value << OM_MIX_S1);
      step2      = step1 ^ (step1 >> OM_MIX_S2);
      mix_linear = step2 ^ (step2 << OM_MIX_S3);
    end
  endfunction

  wire [HASH_BITS-1:0] mix_first;
  wire [HASH_BITS-1:0] mix_seeded;

  assign mix_first  = mix_linear(mix_hash);
  assign mix_seeded = mix_first + mix_seed;
  assign mix_value  = mix_linear(mix_seeded);

endmodule
