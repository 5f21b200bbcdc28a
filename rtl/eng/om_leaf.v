module om_leaf #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         leaf_valid,
    input  wire [255:0] leaf_word,
    input  wire [127:0] leaf_key,
    input  wire         leaf_continuation,
    input  wire         leaf_packed,
    input  wire [  1:0] leaf_pack,
    input  wire [  1:0] leaf_slot,
    input  wire [  6:0] leaf_width_in,
    input  wire [  6:0] leaf_offset_in,
    input  wire         leaf_last_level,
    input  wire         leaf_prior_hit,
    input  wire [  7:0] leaf_prior_len,
    input  wire [ 19:0] leaf_prior_result,
    output wire         leaf_out_valid,
    output wire         leaf_hit,
    output wire [  7:0] leaf_len,
    output wire [ 19:0] leaf_result,
    output wire         leaf_cont,
    output wire [ 13:0] leaf_cont_ptr,
    output wire [  6:0] leaf_width,
    output wire [  6:0] leaf_offset,
    output wire         leaf_fmt_err
);

  `include "om_defs.vh"

  // Suffixes _d0 and _d1 name the two decode cycles. One register stage lies between them, and the
  // outputs are combinational in the second.
  localparam LEAF_STAGES = 1;

  localparam SPACE = OM_CONT_ENTRY_SPACE;
  localparam LANES = SPACE / OM_ENTRY_FIXED_BITS;
  localparam SPACE_BITS = 9;
  localparam PRODUCT_BITS = 12;
  localparam SKIP_BITS = 10;
  localparam FIRST_BITS = 7;
  localparam WIDTH_BITS = OM_LEAF_WIDTH_BITS;
  localparam COUNT_BITS = OM_LEAF_COUNT_BITS;
  localparam HDR_LSB = OM_WORD_BITS - OM_LEAF_HDR_BITS;
  localparam SLOT2_BITS = OM_WORD_BITS / 2;
  localparam SLOT4_BITS = OM_WORD_BITS / 4;
  localparam SLOT_ENTRY_MSB = HDR_LSB - 1;
  localparam [OM_LEN_BITS:0] KEY_LIMIT = OM_KEY_BITS;
  localparam [OM_LEN_BITS-1:0] FIXED_BITS = OM_ENTRY_FIXED_BITS;

  // header and entry space of the word, the continuation word or the packed slot
  reg [OM_LEAF_HDR_BITS-1:0] header_d0;
  reg [           SPACE-1:0] entries_d0;
  reg [      SPACE_BITS-1:0] space_d0;
  reg                        cont_d0;
  reg [     OM_PTR_BITS-1:0] cont_ptr_d0;

  always @* begin
    header_d0 = leaf_word[OM_WORD_BITS-1-:OM_LEAF_HDR_BITS];
    entries_d0 = {leaf_word[OM_LEAF_ENTRY_MSB:0], {(SPACE - OM_LEAF_ENTRY_SPACE) {1'b0}}};
    space_d0 = OM_LEAF_ENTRY_SPACE;
    cont_d0 = leaf_word[OM_LEAF_CONT_BIT];
    cont_ptr_d0 = leaf_word[OM_LEAF_CPTR_MSB:OM_LEAF_CPTR_LSB];
    if (leaf_packed) begin
      cont_d0 = 1'b0;
      if (leaf_pack == OM_PACK_2) begin
        header_d0 = leaf_word[OM_WORD_BITS-1-leaf_slot[0]*SLOT2_BITS-:OM_LEAF_HDR_BITS];
        entries_d0 = {
          leaf_word[SLOT_ENTRY_MSB-leaf_slot[0]*SLOT2_BITS-:OM_SLOT2_ENTRY_SPACE],
          {(SPACE - OM_SLOT2_ENTRY_SPACE) {1'b0}}
        };
        space_d0 = OM_SLOT2_ENTRY_SPACE;
      end else begin
        header_d0 = leaf_word[OM_WORD_BITS-1-leaf_slot*SLOT4_BITS-:OM_LEAF_HDR_BITS];
        entries_d0 = {
          leaf_word[SLOT_ENTRY_MSB-leaf_slot*SLOT4_BITS-:OM_SLOT4_ENTRY_SPACE],
          {(SPACE - OM_SLOT4_ENTRY_SPACE) {1'b0}}
        };
        space_d0 = OM_SLOT4_ENTRY_SPACE;
      end
    end else if (leaf_continuation) begin
      entries_d0 = leaf_word[OM_CONT_ENTRY_MSB:0];
      space_d0 = OM_CONT_ENTRY_SPACE;
      cont_d0 = leaf_word[OM_CONT_CONT_BIT];
      cont_ptr_d0 = leaf_word[OM_CONT_CPTR_MSB:OM_CONT_CPTR_LSB];
    end
  end

  wire [1:0] type_d0 = header_d0[OM_LEAF_TYPE_MSB-HDR_LSB:OM_LEAF_TYPE_LSB-HDR_LSB];
  wire [COUNT_BITS-1:0] count_d0 = header_d0[OM_LEAF_COUNT_MSB-HDR_LSB:OM_LEAF_COUNT_LSB-HDR_LSB];
  wire [WIDTH_BITS-1:0] width_d0 = leaf_continuation ? leaf_width_in :
                                   header_d0[OM_LEAF_WIDTH_MSB-HDR_LSB:OM_LEAF_WIDTH_LSB-HDR_LSB];
  wire [OM_POS_BITS-1:0] offset_d0 = leaf_continuation ? leaf_offset_in :
                                     header_d0[OM_LEAF_OFFSET_MSB-HDR_LSB:OM_LEAF_OFFSET_LSB-HDR_LSB];

  // word-level format checks
  wire [OM_LEN_BITS-1:0] entry_bits_d0 = {1'b0, width_d0} + FIXED_BITS;
  wire [PRODUCT_BITS-1:0] used_bits_d0 = {{(PRODUCT_BITS - COUNT_BITS) {1'b0}}, count_d0} *
                                         {{(PRODUCT_BITS - OM_LEN_BITS) {1'b0}}, entry_bits_d0};
  wire [OM_LEN_BITS:0] reach_d0 = {2'b0, offset_d0} + {2'b0, width_d0};
  wire cont_range_err_d0 = ({1'b0, cont_ptr_d0[OM_PTR_BITS-1-:OM_PTR_TILE_BITS]} >> TILE_BITS) != 0 ||
                           ({1'b0, cont_ptr_d0[OM_PTR_WORD_BITS-1:0]} >> WORD_BITS) != 0;
  wire word_err_d0 = (type_d0 != OM_TYPE_LEAF) ||
                     (used_bits_d0 > {{(PRODUCT_BITS - SPACE_BITS) {1'b0}}, space_d0}) ||
                     (reach_d0 > KEY_LIMIT) || (cont_d0 && (leaf_last_level || cont_range_err_d0));

  // key aligned so that position o is its top bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OM_KEY_BITS-1:0] key_aligned_d0 = leaf_key << offset_d0;
  /* verilator lint_on UNUSEDSIGNAL */

  // entry lanes: lane j holds entry j, which fits only while (j + 1) (w + 28) <= SPACE
  wire [FIRST_BITS*LANES-1:0] lane_first_d0;
  wire [OM_LEN_BITS*LANES-1:0] lane_len_d0;
  wire [OM_RESULT_BITS*LANES-1:0] lane_result_d0;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : entry
      localparam SPAN = SPACE / (lane + 1) - OM_ENTRY_FIXED_BITS;
      localparam SUFFIX_MAX = SPAN < OM_KEY_BITS - 1 ? SPAN : OM_KEY_BITS - 1;
      localparam LANE_BITS = SUFFIX_MAX + OM_ENTRY_FIXED_BITS;
      localparam LANE_WIDTH_BITS = $clog2(SUFFIX_MAX + 1);
      localparam [SKIP_BITS-1:0] LANE_INDEX = lane;
      localparam [FIRST_BITS-1:0] NO_DIFF = SUFFIX_MAX[FIRST_BITS-1:0];

      // A width above SUFFIX_MAX means that entry j cannot fit, so the word is either short of
      // entry j or overruns its space. The lane keeps only the width bits it can use.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LANE_WIDTH_BITS-1:0] lane_width = width_d0[LANE_WIDTH_BITS-1:0];
      wire [SPACE-1:0] fixed_skip = entries_d0 << (lane * OM_ENTRY_FIXED_BITS);
      wire [SKIP_BITS-1:0] width_skip = {{(SKIP_BITS - LANE_WIDTH_BITS) {1'b0}}, lane_width} * LANE_INDEX;
      wire [SPACE-1:0] shifted = fixed_skip << width_skip;
      wire [LANE_BITS-1:0] bits = shifted[SPACE-1-:LANE_BITS];
      wire [LANE_BITS-1:0] tail = bits << lane_width;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [     SUFFIX_MAX-1:0] diff = bits[LANE_BITS-1-:SUFFIX_MAX] ^
                                        key_aligned_d0[OM_KEY_BITS-1-:SUFFIX_MAX];
      reg [FIRST_BITS-1:0] first;
      integer t;

      // first differing suffix bit, SUFFIX_MAX when none
      always @* begin
        first = NO_DIFF;
        for (t = SUFFIX_MAX - 1; t >= 0; t = t - 1) begin
          if (diff[SUFFIX_MAX-1-t]) first = t[FIRST_BITS-1:0];
        end
      end

      assign lane_first_d0[FIRST_BITS*lane+:FIRST_BITS] = first;
      assign lane_len_d0[OM_LEN_BITS*lane+:OM_LEN_BITS] = tail[LANE_BITS-1-:OM_LEN_BITS];
      assign lane_result_d0[OM_RESULT_BITS*lane+:OM_RESULT_BITS] = tail[LANE_BITS-1-OM_LEN_BITS-:OM_RESULT_BITS];
    end
  endgenerate

  // decode register
  wire                            valid_d1;
  reg  [          COUNT_BITS-1:0] count_d1;
  reg  [          WIDTH_BITS-1:0] width_d1;
  reg  [         OM_POS_BITS-1:0] offset_d1;
  reg                             cont_d1;
  reg  [         OM_PTR_BITS-1:0] cont_ptr_d1;
  reg                             word_err_d1;
  reg                             prior_hit_d1;
  reg  [         OM_LEN_BITS-1:0] prior_len_d1;
  reg  [      OM_RESULT_BITS-1:0] prior_result_d1;
  reg  [    FIRST_BITS*LANES-1:0] lane_first_d1;
  reg  [   OM_LEN_BITS*LANES-1:0] lane_len_d1;
  reg  [OM_RESULT_BITS*LANES-1:0] lane_result_d1;

  om_delay #(
      .WIDTH(1),
      .DEPTH(LEAF_STAGES),
      .RESET(1)
  ) u_valid (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in (leaf_valid),
      .delay_out(valid_d1)
  );

  always @(posedge clk) begin
    count_d1 <= count_d0;
    width_d1 <= width_d0;
    offset_d1 <= offset_d0;
    cont_d1 <= cont_d0;
    cont_ptr_d1 <= cont_ptr_d0;
    word_err_d1 <= word_err_d0;
    prior_hit_d1 <= leaf_prior_hit;
    prior_len_d1 <= leaf_prior_len;
    prior_result_d1 <= leaf_prior_result;
    lane_first_d1 <= lane_first_d0;
    lane_len_d1 <= lane_len_d0;
    lane_result_d1 <= lane_result_d0;
  end

  // per-entry match and length checks
  reg     [      LANES-1:0] match_d1;
  reg     [      LANES-1:0] entry_err_d1;
  reg     [OM_LEN_BITS-1:0] len_j;
  reg     [ FIRST_BITS-1:0] first_j;
  integer                   j;

  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      len_j = lane_len_d1[OM_LEN_BITS*j+:OM_LEN_BITS];
      first_j = lane_first_d1[FIRST_BITS*j+:FIRST_BITS];
      match_d1[j] = (j < count_d1) &&
                    ({1'b0, len_j} <= {2'b0, offset_d1} + {{(OM_LEN_BITS + 1 - FIRST_BITS) {1'b0}}, first_j});
      entry_err_d1[j] = (j < count_d1) &&
                        (({1'b0, len_j} > KEY_LIMIT) || ({1'b0, len_j} > {2'b0, offset_d1} + {2'b0, width_d1}));
    end
  end

  // longest match; the prior answer and then lower lanes win equal lengths
  reg     [      LANES-1:0] win_d1;
  reg                       prior_win_d1;
  reg                       beaten;
  reg     [OM_LEN_BITS-1:0] len_i;
  reg     [OM_LEN_BITS-1:0] len_k;
  integer                   i;
  integer                   k;

  always @* begin
    prior_win_d1 = prior_hit_d1;
    for (i = 0; i < LANES; i = i + 1) begin
      len_i  = lane_len_d1[OM_LEN_BITS*i+:OM_LEN_BITS];
      beaten = prior_hit_d1 && (prior_len_d1 >= len_i);
      for (k = 0; k < LANES; k = k + 1) begin
        len_k = lane_len_d1[OM_LEN_BITS*k+:OM_LEN_BITS];
        if (k < i && match_d1[k] && len_k >= len_i) beaten = 1'b1;
        if (k > i && match_d1[k] && len_k > len_i) beaten = 1'b1;
      end
      win_d1[i] = match_d1[i] && !beaten;
      if (match_d1[i] && len_i > prior_len_d1) prior_win_d1 = 1'b0;
    end
  end

  reg [   OM_LEN_BITS-1:0] best_len_d1;
  reg [OM_RESULT_BITS-1:0] best_result_d1;
  integer m;

  always @* begin
    best_len_d1 = prior_win_d1 ? prior_len_d1 : {OM_LEN_BITS{1'b0}};
    best_result_d1 = prior_win_d1 ? prior_result_d1 : {OM_RESULT_BITS{1'b0}};
    for (m = 0; m < LANES; m = m + 1) begin
      if (win_d1[m]) begin
        best_len_d1 = best_len_d1 | lane_len_d1[OM_LEN_BITS*m+:OM_LEN_BITS];
        best_result_d1 = best_result_d1 | lane_result_d1[OM_RESULT_BITS*m+:OM_RESULT_BITS];
      end
    end
  end

  // outputs
  assign leaf_out_valid = valid_d1;
  assign leaf_hit = prior_hit_d1 || (|match_d1);
  assign leaf_len = best_len_d1;
  assign leaf_result = best_result_d1;
  assign leaf_cont = cont_d1;
  assign leaf_cont_ptr = cont_ptr_d1;
  assign leaf_width = width_d1;
  assign leaf_offset = offset_d1;
  assign leaf_fmt_err = valid_d1 && (word_err_d1 || (|entry_err_d1));

endmodule
