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

  // Suffixes _d0, _d1 and _d2 name the three decode cycles: the header and the key alignment, the
  // entry shifts and compares, and the longest match. The outputs are combinational in the third.

  localparam SPACE = OM_CONT_ENTRY_SPACE;
  localparam LANES = SPACE / OM_ENTRY_FIXED_BITS;
  localparam FIRST_BITS = 7;
  localparam WIDTH_BITS = OM_LEAF_WIDTH_BITS;
  localparam COUNT_BITS = OM_LEAF_COUNT_BITS;
  localparam COUNTS = 1 << COUNT_BITS;
  localparam HDR_LSB = OM_WORD_BITS - OM_LEAF_HDR_BITS;
  localparam SLOT2_BITS = OM_WORD_BITS / 2;
  localparam SLOT4_BITS = OM_WORD_BITS / 4;
  localparam SLOT_ENTRY_MSB = HDR_LSB - 1;
  localparam KEY_WINDOW = OM_KEY_BITS - 1;
  localparam [OM_LEN_BITS:0] KEY_LIMIT = OM_KEY_BITS;

  // layout selects
  wire slot2_d0 = leaf_packed && (leaf_pack == OM_PACK_2);
  wire slot4_d0 = leaf_packed && (leaf_pack != OM_PACK_2);
  wire first_sel_d0 = !leaf_packed && !leaf_continuation;
  wire cont_sel_d0 = !leaf_packed && leaf_continuation;
  wire [1:0] slot2_sel_d0 = {slot2_d0 && leaf_slot[0], slot2_d0 && !leaf_slot[0]};
  wire [3:0] slot4_sel_d0 = {4{slot4_d0}} & (4'b0001 << leaf_slot);

  // A packed word has a header every 64 bits, at the slot number of a four-slot word or at twice
  // that of a two-slot word.
  wire [1:0] header_pos_d0 = !leaf_packed ? 2'd0 :
                             (leaf_pack == OM_PACK_2) ? {leaf_slot[0], 1'b0} : leaf_slot;

  // header and entry space of the word, the continuation word or the packed slot
  reg [OM_LEAF_HDR_BITS-1:0] header_d0;
  reg [SPACE-1:0] entries_d0;
  reg cont_d0;
  reg [OM_PTR_BITS-1:0] cont_ptr_d0;
  integer slot;

  always @* begin
    header_d0 = leaf_word[OM_WORD_BITS-1-header_pos_d0*SLOT4_BITS-:OM_LEAF_HDR_BITS];

    entries_d0 = ({SPACE{first_sel_d0}} &
                  {leaf_word[OM_LEAF_ENTRY_MSB:0], {(SPACE - OM_LEAF_ENTRY_SPACE) {1'b0}}}) |
                 ({SPACE{cont_sel_d0}} & leaf_word[OM_CONT_ENTRY_MSB:0]);
    for (slot = 0; slot < 2; slot = slot + 1) begin
      entries_d0 = entries_d0 | ({SPACE{slot2_sel_d0[slot]}} & {
        leaf_word[SLOT_ENTRY_MSB-slot*SLOT2_BITS-:OM_SLOT2_ENTRY_SPACE],
        {(SPACE - OM_SLOT2_ENTRY_SPACE) {1'b0}}
      });
    end
    for (slot = 0; slot < 4; slot = slot + 1) begin
      entries_d0 = entries_d0 | ({SPACE{slot4_sel_d0[slot]}} & {
        leaf_word[SLOT_ENTRY_MSB-slot*SLOT4_BITS-:OM_SLOT4_ENTRY_SPACE],
        {(SPACE - OM_SLOT4_ENTRY_SPACE) {1'b0}}
      });
    end

    cont_d0 = !leaf_packed &&
              (leaf_continuation ? leaf_word[OM_CONT_CONT_BIT] : leaf_word[OM_LEAF_CONT_BIT]);
    cont_ptr_d0 = cont_sel_d0 ? leaf_word[OM_CONT_CPTR_MSB:OM_CONT_CPTR_LSB] :
                                leaf_word[OM_LEAF_CPTR_MSB:OM_LEAF_CPTR_LSB];
  end

  wire [1:0] type_d0 = header_d0[OM_LEAF_TYPE_MSB-HDR_LSB:OM_LEAF_TYPE_LSB-HDR_LSB];
  wire [COUNT_BITS-1:0] count_d0 = header_d0[OM_LEAF_COUNT_MSB-HDR_LSB:OM_LEAF_COUNT_LSB-HDR_LSB];
  wire [WIDTH_BITS-1:0] width_d0 = leaf_continuation ? leaf_width_in :
                                   header_d0[OM_LEAF_WIDTH_MSB-HDR_LSB:OM_LEAF_WIDTH_LSB-HDR_LSB];
  wire [OM_POS_BITS-1:0] offset_d0 = leaf_continuation ? leaf_offset_in :
                                     header_d0[OM_LEAF_OFFSET_MSB-HDR_LSB:OM_LEAF_OFFSET_LSB-HDR_LSB];

  // word-level format checks
  wire [OM_LEN_BITS:0] reach_d0 = {2'b0, offset_d0} + {2'b0, width_d0};
  wire cont_range_err_d0 = ({1'b0, cont_ptr_d0[OM_PTR_BITS-1-:OM_PTR_TILE_BITS]} >> TILE_BITS) != 0 ||
                           ({1'b0, cont_ptr_d0[OM_PTR_WORD_BITS-1:0]} >> WORD_BITS) != 0;

  // The entries overrun their space when count (w + 28) > space, that is when w reaches
  // space / count - 27. The bound depends only on the layout and the count, so it is read from a
  // table while the width is still being selected, instead of a product that waits for the width.
  localparam LAYOUTS = 4;

  wire [LAYOUTS-1:0] layout_d0 = {slot4_d0, slot2_d0, cont_sel_d0, first_sel_d0};
  wire [OM_LEN_BITS*LAYOUTS*COUNTS-1:0] fit_table;
  reg [OM_LEN_BITS-1:0] fit_bound_d0;
  integer layout;
  integer count;

  genvar table_layout;
  genvar table_count;
  generate
    for (table_layout = 0; table_layout < LAYOUTS; table_layout = table_layout + 1) begin : fit
      localparam LAYOUT_SPACE = table_layout == 0 ? OM_LEAF_ENTRY_SPACE :
                                table_layout == 1 ? OM_CONT_ENTRY_SPACE :
                                table_layout == 2 ? OM_SLOT2_ENTRY_SPACE : OM_SLOT4_ENTRY_SPACE;
      for (table_count = 0; table_count < COUNTS; table_count = table_count + 1) begin : bound
        localparam integer BOUND = table_count == 0 ? OM_KEY_BITS :
            LAYOUT_SPACE / (table_count > 0 ? table_count : 1) - OM_ENTRY_FIXED_BITS + 1;
        localparam [OM_LEN_BITS-1:0] CLIPPED = BOUND > 0 ? BOUND[OM_LEN_BITS-1:0] : {OM_LEN_BITS{1'b0}};
        assign fit_table[OM_LEN_BITS*(COUNTS*table_layout+table_count)+:OM_LEN_BITS] = CLIPPED;
      end
    end
  endgenerate

  always @* begin
    fit_bound_d0 = {OM_LEN_BITS{1'b0}};
    for (layout = 0; layout < LAYOUTS; layout = layout + 1) begin
      for (count = 0; count < COUNTS; count = count + 1) begin
        if (layout_d0[layout] && count_d0 == count[COUNT_BITS-1:0]) begin
          fit_bound_d0 = fit_bound_d0 | fit_table[OM_LEN_BITS*(COUNTS*layout+count)+:OM_LEN_BITS];
        end
      end
    end
  end

  wire overrun_d0 = {1'b0, width_d0} >= fit_bound_d0;
  wire word_err_d0 = (type_d0 != OM_TYPE_LEAF) || overrun_d0 || (reach_d0 > KEY_LIMIT) ||
                     (cont_d0 && (leaf_last_level || cont_range_err_d0));

  // key aligned so that position o is its top bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OM_KEY_BITS-1:0] key_shifted_d0 = leaf_key << offset_d0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KEY_WINDOW-1:0] key_window_d0 = key_shifted_d0[OM_KEY_BITS-1-:KEY_WINDOW];

  // header register
  wire valid_d1;
  reg [COUNT_BITS-1:0] count_d1;
  reg [WIDTH_BITS-1:0] width_d1;
  reg [OM_POS_BITS-1:0] offset_d1;
  reg cont_d1;
  reg [OM_PTR_BITS-1:0] cont_ptr_d1;
  reg word_err_d1;
  reg prior_hit_d1;
  reg [OM_LEN_BITS-1:0] prior_len_d1;
  reg [OM_RESULT_BITS-1:0] prior_result_d1;
  reg [SPACE-1:0] entries_d1;
  reg [KEY_WINDOW-1:0] key_window_d1;

  om_delay #(
      .WIDTH(1),
      .DEPTH(1),
      .RESET(1)
  ) u_valid_d1 (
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
    entries_d1 <= entries_d0;
    key_window_d1 <= key_window_d0;
  end

  // lowest set flag, by a tree of halves
  localparam TREE_LEAVES = 1 << FIRST_BITS;

  function [FIRST_BITS-1:0] first_set;
    input [TREE_LEAVES-1:0] flags;
    reg [TREE_LEAVES-1:0] found;
    reg [FIRST_BITS*TREE_LEAVES-1:0] index;
    integer level;
    integer node;
    begin
      found = flags;
      index = {(FIRST_BITS * TREE_LEAVES) {1'b0}};
      for (level = 0; level < FIRST_BITS; level = level + 1) begin
        for (node = 0; node < (TREE_LEAVES >> (level + 1)); node = node + 1) begin
          index[FIRST_BITS*node+:FIRST_BITS] = found[2*node] ?
              index[FIRST_BITS*2*node+:FIRST_BITS] :
              index[FIRST_BITS*(2*node+1)+:FIRST_BITS] | (1 << level);
          found[node] = found[2*node] | found[2*node+1];
        end
      end
      first_set = index[FIRST_BITS-1:0];
    end
  endfunction

  // Shift s (1 to LANES) moves the entry space up by (s - 1) 28 + s w bits, one stage of s 2^k
  // bits per width bit k, the largest first so that the later stages carry only the bits that
  // reach the top. Its top 28 bits are the length and result of entry s - 1, and the suffix of
  // entry s follows. Shift 0 moves by w alone, for the length and result of entry 0. Shift s uses
  // only the width bits that entry s - 1 (entry 1 for shift 1) can have, which also serve entry s
  // wherever that entry fits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OM_ENTRY_FIXED_BITS*(LANES+1)-1:0] fields_d1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SPACE*LANES-1:0] suffixes_d1;

  assign suffixes_d1[SPACE-1:0] = entries_d1;

  genvar step;
  generate
    for (step = 0; step <= LANES; step = step + 1) begin : shift
      localparam SERVED_LANE = step > 1 ? step - 1 : step;
      localparam SPAN = SPACE / (SERVED_LANE + 1) - OM_ENTRY_FIXED_BITS;
      localparam SUFFIX_MAX = SPAN < KEY_WINDOW ? SPAN : KEY_WINDOW;
      localparam STEP_WIDTH_BITS = $clog2(SUFFIX_MAX + 1);
      localparam MULTIPLE = step > 0 ? step : 1;
      localparam FIXED_SKIP = step > 1 ? (step - 1) * OM_ENTRY_FIXED_BITS : 0;

      wire [STEP_WIDTH_BITS-1:0] step_width = width_d1[STEP_WIDTH_BITS-1:0];

      /* verilator lint_off UNUSEDSIGNAL */
      reg [SPACE-1:0] shifted;
      /* verilator lint_on UNUSEDSIGNAL */
      integer stage;

      always @* begin
        shifted = entries_d1 << FIXED_SKIP;
        for (stage = STEP_WIDTH_BITS - 1; stage >= 0; stage = stage - 1) begin
          if (step_width[stage]) shifted = shifted << (MULTIPLE << stage);
        end
      end

      assign fields_d1[OM_ENTRY_FIXED_BITS*step+:OM_ENTRY_FIXED_BITS] =
          shifted[SPACE-1-:OM_ENTRY_FIXED_BITS];
      if (step > 0 && step < LANES) begin : suffix
        assign suffixes_d1[SPACE*step+:SPACE] = shifted << OM_ENTRY_FIXED_BITS;
      end
    end
  endgenerate

  // entry lanes: lane j holds entry j, which fits only while (j + 1) (w + 28) <= SPACE
  wire [FIRST_BITS*LANES-1:0] lane_first_d1;
  wire [OM_LEN_BITS*LANES-1:0] lane_len_d1;
  wire [OM_RESULT_BITS*LANES-1:0] lane_result_d1;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : entry
      localparam SPAN = SPACE / (lane + 1) - OM_ENTRY_FIXED_BITS;
      localparam SUFFIX_MAX = SPAN < KEY_WINDOW ? SPAN : KEY_WINDOW;
      localparam FIELD_STEP = lane > 0 ? lane + 1 : 0;

      /* verilator lint_off UNUSEDSIGNAL */
      wire [SPACE-1:0] suffix = suffixes_d1[SPACE*lane+:SPACE];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [OM_ENTRY_FIXED_BITS-1:0] fields =
          fields_d1[OM_ENTRY_FIXED_BITS*FIELD_STEP+:OM_ENTRY_FIXED_BITS];
      wire [SUFFIX_MAX-1:0] diff = suffix[SPACE-1-:SUFFIX_MAX] ^ key_window_d1[KEY_WINDOW-1-:SUFFIX_MAX];

      // suffix bit t differs at flag t; the flags past the suffix stand for no difference
      reg [TREE_LEAVES-1:0] differs;
      integer t;

      always @* begin
        differs = {TREE_LEAVES{1'b1}};
        for (t = 0; t < SUFFIX_MAX; t = t + 1) begin
          differs[t] = diff[SUFFIX_MAX-1-t];
        end
      end

      // first differing suffix bit, SUFFIX_MAX when none
      assign lane_first_d1[FIRST_BITS*lane+:FIRST_BITS] = first_set(differs);
      assign lane_len_d1[OM_LEN_BITS*lane+:OM_LEN_BITS] = fields[OM_ENTRY_FIXED_BITS-1-:OM_LEN_BITS];
      assign lane_result_d1[OM_RESULT_BITS*lane+:OM_RESULT_BITS] = fields[OM_RESULT_BITS-1:0];
    end
  endgenerate

  // compare register
  wire                            valid_d2;
  reg  [          COUNT_BITS-1:0] count_d2;
  reg  [          WIDTH_BITS-1:0] width_d2;
  reg  [         OM_POS_BITS-1:0] offset_d2;
  reg                             cont_d2;
  reg  [         OM_PTR_BITS-1:0] cont_ptr_d2;
  reg                             word_err_d2;
  reg                             prior_hit_d2;
  reg  [         OM_LEN_BITS-1:0] prior_len_d2;
  reg  [      OM_RESULT_BITS-1:0] prior_result_d2;
  reg  [    FIRST_BITS*LANES-1:0] lane_first_d2;
  reg  [   OM_LEN_BITS*LANES-1:0] lane_len_d2;
  reg  [OM_RESULT_BITS*LANES-1:0] lane_result_d2;

  om_delay #(
      .WIDTH(1),
      .DEPTH(1),
      .RESET(1)
  ) u_valid_d2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in (valid_d1),
      .delay_out(valid_d2)
  );

  always @(posedge clk) begin
    count_d2 <= count_d1;
    width_d2 <= width_d1;
    offset_d2 <= offset_d1;
    cont_d2 <= cont_d1;
    cont_ptr_d2 <= cont_ptr_d1;
    word_err_d2 <= word_err_d1;
    prior_hit_d2 <= prior_hit_d1;
    prior_len_d2 <= prior_len_d1;
    prior_result_d2 <= prior_result_d1;
    lane_first_d2 <= lane_first_d1;
    lane_len_d2 <= lane_len_d1;
    lane_result_d2 <= lane_result_d1;
  end

  // per-entry match and length checks
  reg     [      LANES-1:0] match_d2;
  reg     [      LANES-1:0] entry_err_d2;
  reg     [OM_LEN_BITS-1:0] len_j;
  reg     [ FIRST_BITS-1:0] first_j;
  integer                   j;

  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      len_j = lane_len_d2[OM_LEN_BITS*j+:OM_LEN_BITS];
      first_j = lane_first_d2[FIRST_BITS*j+:FIRST_BITS];
      match_d2[j] = (j < count_d2) &&
                    ({1'b0, len_j} <= {2'b0, offset_d2} + {{(OM_LEN_BITS + 1 - FIRST_BITS) {1'b0}}, first_j});
      entry_err_d2[j] = (j < count_d2) &&
                        (({1'b0, len_j} > KEY_LIMIT) || ({1'b0, len_j} > {2'b0, offset_d2} + {2'b0, width_d2}));
    end
  end

  // longest match; the prior answer and then lower lanes win equal lengths
  reg     [      LANES-1:0] win_d2;
  reg                       prior_win_d2;
  reg                       beaten;
  reg     [OM_LEN_BITS-1:0] len_i;
  reg     [OM_LEN_BITS-1:0] len_k;
  integer                   i;
  integer                   k;

  always @* begin
    prior_win_d2 = prior_hit_d2;
    for (i = 0; i < LANES; i = i + 1) begin
      len_i  = lane_len_d2[OM_LEN_BITS*i+:OM_LEN_BITS];
      beaten = prior_hit_d2 && (prior_len_d2 >= len_i);
      for (k = 0; k < LANES; k = k + 1) begin
        len_k = lane_len_d2[OM_LEN_BITS*k+:OM_LEN_BITS];
        if (k < i && match_d2[k] && len_k >= len_i) beaten = 1'b1;
        if (k > i && match_d2[k] && len_k > len_i) beaten = 1'b1;
      end
      win_d2[i] = match_d2[i] && !beaten;
      if (match_d2[i] && len_i > prior_len_d2) prior_win_d2 = 1'b0;
    end
  end

  reg [   OM_LEN_BITS-1:0] best_len_d2;
  reg [OM_RESULT_BITS-1:0] best_result_d2;
  integer m;

  always @* begin
    best_len_d2 = prior_win_d2 ? prior_len_d2 : {OM_LEN_BITS{1'b0}};
    best_result_d2 = prior_win_d2 ? prior_result_d2 : {OM_RESULT_BITS{1'b0}};
    for (m = 0; m < LANES; m = m + 1) begin
      if (win_d2[m]) begin
        best_len_d2 = best_len_d2 | lane_len_d2[OM_LEN_BITS*m+:OM_LEN_BITS];
        best_result_d2 = best_result_d2 | lane_result_d2[OM_RESULT_BITS*m+:OM_RESULT_BITS];
      end
    end
  end

  // outputs
  assign leaf_out_valid = valid_d2;
  assign leaf_hit = prior_hit_d2 || (|match_d2);
  assign leaf_len = best_len_d2;
  assign leaf_result = best_result_d2;
  assign leaf_cont = cont_d2;
  assign leaf_cont_ptr = cont_ptr_d2;
  assign leaf_width = width_d2;
  assign leaf_offset = offset_d2;
  assign leaf_fmt_err = valid_d2 && (word_err_d2 || (|entry_err_d2));

endmodule
