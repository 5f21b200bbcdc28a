module om_tnode #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         tnode_valid,
    input  wire [255:0] tnode_word,
    input  wire [127:0] tnode_key,
    input  wire         tnode_last_level,
    output wire         tnode_out_valid,
    output wire [ 13:0] tnode_child_ptr,
    output wire [  1:0] tnode_child_pack,
    output wire [  1:0] tnode_child_slot,
    output wire         tnode_fmt_err
);

  `include "om_defs.vh"

  // Suffixes _d0, _d1 and _d2 name the three decode cycles. The outputs come straight from the
  // registers of the third.

  localparam INDEX_BITS = 12;
  localparam STRIDE_BITS = OM_NODE_STRIDE_MSB - OM_NODE_STRIDE_LSB + 1;
  localparam COUNT_BITS = OM_NODE_NL_MSB - OM_NODE_NL_LSB + 1;
  localparam [INDEX_BITS-1:0] WORD_LIMIT = 1 << WORD_BITS;
  localparam [STRIDE_BITS-1:0] STRIDE_LIMIT = OM_STRIDE_MAX;

  // node fields
  wire [STRIDE_BITS-1:0] stride_d0 = tnode_word[OM_NODE_STRIDE_MSB:OM_NODE_STRIDE_LSB];
  wire [OM_POS_BITS-1:0] offset_d0 = tnode_word[OM_NODE_OFFSET_MSB:OM_NODE_OFFSET_LSB];
  wire [COUNT_BITS-1:0] low_count_d0 = tnode_word[OM_NODE_NL_MSB:OM_NODE_NL_LSB];
  wire [COUNT_BITS-1:0] high_count_d0 = tnode_word[OM_NODE_NH_MSB:OM_NODE_NH_LSB];
  wire [1:0] pack_d0 = tnode_word[OM_NODE_PACK_MSB:OM_NODE_PACK_LSB];
  wire [OM_PTR_BITS-1:0] base_d0 = tnode_word[OM_NODE_BASE_MSB:OM_NODE_BASE_LSB];

  // stride value, key position o is its top bit
  wire [OM_KEY_BITS+OM_STRIDE_MAX-1:0] key_padded_d0 = {tnode_key, {OM_STRIDE_MAX{1'b0}}};
  wire [OM_STRIDE_MAX-1:0] key_window_d0 = key_padded_d0[OM_KEY_BITS+OM_STRIDE_MAX-1-offset_d0-:OM_STRIDE_MAX];
  wire [STRIDE_BITS-1:0] window_shift_d0 = STRIDE_LIMIT - stride_d0;
  wire [OM_STRIDE_MAX-1:0] stride_value_d0 = key_window_d0 >> window_shift_d0;

  // compare the stride value with the merge tables
  reg [OM_SNM_MAX-1:0] low_below_d0;
  reg [OM_SNM_MAX-1:0] high_at_or_below_d0;
  reg [OM_SNM_ENTRY_BITS-1:0] low_entry;
  reg [OM_SNM_ENTRY_BITS-1:0] high_entry;
  integer j;

  always @* begin
    for (j = 0; j < OM_SNM_MAX; j = j + 1) begin
      low_entry = tnode_word[OM_NODE_LTOH0_MSB-j*OM_SNM_ENTRY_BITS-:OM_SNM_ENTRY_BITS];
      high_entry = tnode_word[OM_NODE_HTOL0_MSB-j*OM_SNM_ENTRY_BITS-:OM_SNM_ENTRY_BITS];
      low_below_d0[j] = (j < low_count_d0) && (low_entry < stride_value_d0);
      high_at_or_below_d0[j] = (j < high_count_d0) && (high_entry <= stride_value_d0);
    end
  end

  // region counts and last low-merge bound, -1 with no low merges
  reg     [COUNT_BITS-1:0] low_hits_d0;
  reg     [COUNT_BITS-1:0] high_hits_d0;
  reg     [INDEX_BITS-1:0] low_last_d0;
  reg                      in_low_d0;
  integer                  k;

  always @* begin
    low_hits_d0  = {COUNT_BITS{1'b0}};
    high_hits_d0 = {COUNT_BITS{1'b0}};
    for (k = 0; k < OM_SNM_MAX; k = k + 1) begin
      low_hits_d0  = low_hits_d0 + {{(COUNT_BITS - 1) {1'b0}}, low_below_d0[k]};
      high_hits_d0 = high_hits_d0 + {{(COUNT_BITS - 1) {1'b0}}, high_at_or_below_d0[k]};
    end

    low_last_d0 = {INDEX_BITS{1'b1}};
    in_low_d0   = 1'b0;
    for (k = 0; k < OM_SNM_MAX; k = k + 1) begin
      if ({{(32 - COUNT_BITS) {1'b0}}, low_count_d0} == k + 1) begin
        low_last_d0 = {
          {(INDEX_BITS - OM_SNM_ENTRY_BITS) {1'b0}},
          tnode_word[OM_NODE_LTOH0_MSB-k*OM_SNM_ENTRY_BITS-:OM_SNM_ENTRY_BITS]
        };
        in_low_d0 = !low_below_d0[k];
      end
    end
  end

  wire in_high_d0 = (high_count_d0 != 0) &&
                    (tnode_word[OM_NODE_HTOL0_MSB-:OM_SNM_ENTRY_BITS] <= stride_value_d0);

  // index offsets of the middle and high ranges, in two's complement
  wire [INDEX_BITS-1:0] count_ext_d0 = {{(INDEX_BITS - COUNT_BITS) {1'b0}}, low_count_d0};
  wire [INDEX_BITS-1:0] high_first_d0 = {
    {(INDEX_BITS - OM_SNM_ENTRY_BITS) {1'b0}}, tnode_word[OM_NODE_HTOL0_MSB-:OM_SNM_ENTRY_BITS]
  };
  wire [INDEX_BITS-1:0] middle_bias_d0 = count_ext_d0 - low_last_d0 - 1'b1;
  wire [INDEX_BITS-1:0] high_bias_d0 = high_first_d0 + middle_bias_d0 - 1'b1;

  // format checks of the first cycle
  wire [OM_LEN_BITS-1:0] stride_end_d0 = {1'b0, offset_d0} + {{(OM_LEN_BITS - STRIDE_BITS) {1'b0}}, stride_d0};
  wire field_err_d0 = (stride_d0 == 0) || (stride_d0 > OM_STRIDE_MAX) ||
                      (stride_end_d0 > OM_KEY_BITS) || (low_count_d0 > OM_SNM_MAX) ||
                      (high_count_d0 > OM_SNM_MAX) || (pack_d0 == OM_PACK_RSVD) || tnode_last_level;

  // decode register
  wire valid_d2;
  reg [OM_STRIDE_MAX-1:0] stride_value_d1;
  reg [COUNT_BITS-1:0] low_hits_d1;
  reg [COUNT_BITS-1:0] high_hits_d1;
  reg in_low_d1;
  reg in_high_d1;
  reg [INDEX_BITS-1:0] middle_bias_d1;
  reg [INDEX_BITS-1:0] high_bias_d1;
  reg [1:0] pack_d1;
  reg [OM_PTR_BITS-1:0] base_d1;
  reg field_err_d1;

  om_delay #(
      .WIDTH(1),
      .DEPTH(2),
      .RESET(1)
  ) u_valid (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in (tnode_valid),
      .delay_out(valid_d2)
  );

  always @(posedge clk) begin
    stride_value_d1 <= stride_value_d0;
    low_hits_d1 <= low_hits_d0;
    high_hits_d1 <= high_hits_d0;
    in_low_d1 <= in_low_d0;
    in_high_d1 <= in_high_d0;
    middle_bias_d1 <= middle_bias_d0;
    high_bias_d1 <= high_bias_d0;
    pack_d1 <= pack_d0;
    base_d1 <= base_d0;
    field_err_d1 <= field_err_d0;
  end

  // child index
  wire [INDEX_BITS-1:0] middle_index_d1 = {{(INDEX_BITS - OM_STRIDE_MAX) {1'b0}}, stride_value_d1} +
                                          middle_bias_d1;
  wire [INDEX_BITS-1:0] high_index_d1 = {{(INDEX_BITS - COUNT_BITS) {1'b0}}, high_hits_d1} + high_bias_d1;
  wire [INDEX_BITS-1:0] index_d1 = in_low_d1 ? {{(INDEX_BITS - COUNT_BITS) {1'b0}}, low_hits_d1} :
                                   in_high_d1 ? high_index_d1 : middle_index_d1;
  wire negative_d1 = index_d1[INDEX_BITS-1];

  // child word and slot
  reg [INDEX_BITS-1:0] word_step_d1;
  reg [1:0] slot_d1;

  always @* begin
    case (pack_d1)
      OM_PACK_2: begin
        word_step_d1 = index_d1 >> 1;
        slot_d1 = {1'b0, index_d1[0]};
      end
      OM_PACK_4: begin
        word_step_d1 = index_d1 >> 2;
        slot_d1 = index_d1[1:0];
      end
      default: begin
        word_step_d1 = index_d1;
        slot_d1 = 2'd0;
      end
    endcase
  end

  wire [OM_PTR_TILE_BITS-1:0] base_tile_d1 = base_d1[OM_PTR_BITS-1-:OM_PTR_TILE_BITS];
  wire [OM_PTR_WORD_BITS-1:0] base_word_d1 = base_d1[OM_PTR_WORD_BITS-1:0];
  wire [      INDEX_BITS-1:0] child_word_d1 = {{(INDEX_BITS - OM_PTR_WORD_BITS) {1'b0}}, base_word_d1} +
                                               word_step_d1;
  wire word_err_d1 = child_word_d1 >= WORD_LIMIT;
  wire tile_err_d1 = ({1'b0, base_tile_d1} >> TILE_BITS) != 0;

  wire child_err_d1 = field_err_d1 || negative_d1 || word_err_d1 || tile_err_d1;

  // output register
  reg [OM_PTR_BITS-1:0] child_ptr_d2;
  reg [1:0] pack_d2;
  reg [1:0] slot_d2;
  reg child_err_d2;

  always @(posedge clk) begin
    child_ptr_d2 <= {base_tile_d1, child_word_d1[OM_PTR_WORD_BITS-1:0]};
    pack_d2 <= pack_d1;
    slot_d2 <= slot_d1;
    child_err_d2 <= child_err_d1;
  end

  // outputs
  assign tnode_out_valid = valid_d2;
  assign tnode_child_ptr = child_ptr_d2;
  assign tnode_child_pack = pack_d2;
  assign tnode_child_slot = slot_d2;
  assign tnode_fmt_err = valid_d2 && child_err_d2;

endmodule
