module om_tnode_formal #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         tnode_valid,
    input logic [255:0] tnode_word,
    input logic [127:0] tnode_key,
    input logic         tnode_last_level
);

  `include "om_tnode_ref.vh"

  logic        out_valid;
  logic [13:0] child_ptr;
  logic [ 1:0] child_pack;
  logic [ 1:0] child_slot;
  logic        fmt_err;

  om_tnode #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .tnode_valid     (tnode_valid),
      .tnode_word      (tnode_word),
      .tnode_key       (tnode_key),
      .tnode_last_level(tnode_last_level),
      .tnode_out_valid (out_valid),
      .tnode_child_ptr (child_ptr),
      .tnode_child_pack(child_pack),
      .tnode_child_slot(child_slot),
      .tnode_fmt_err   (fmt_err)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always @(posedge clk) if (!started) assume (!rst_n);

  // reference of the word and key two cycles ago
  integer index_ref;
  integer packing;
  integer word_ref;
  logic field_ref;
  logic [1:0] pack_q;
  logic [13:0] base_q;

  integer index_d1;
  logic field_d1;
  logic [1:0] pack_d1;
  logic [13:0] base_d1;

  always_ff @(posedge clk) begin
    index_d1 <= tnode_ref_index(tnode_word, tnode_key);
    field_d1 <= tnode_ref_field_error(tnode_word[253:235], tnode_last_level);
    pack_d1 <= tnode_word[236:235];
    base_d1 <= tnode_word[234:221];
    index_ref <= index_d1;
    field_ref <= field_d1;
    pack_q <= pack_d1;
    base_q <= base_d1;
  end

  always_comb begin
    packing = pack_q == 2'd1 ? 2 : pack_q == 2'd2 ? 4 : 1;
    word_ref = base_q[9:0] + (index_ref >= 0 ? index_ref / packing : 0);
  end

  wire error_ref = field_ref || index_ref < 0 || word_ref >= (1 << WORD_BITS) ||
      base_q[13:10] >= (1 << TILE_BITS);

  always @(posedge clk) begin
    if (started && rst_n && out_valid) begin
      assert (fmt_err == error_ref);
      if (!error_ref) begin
        assert (child_ptr == {base_q[13:10], 10'(word_ref)});
        assert (child_slot == 2'(index_ref % packing));
        assert (child_pack == pack_q);
      end
    end
  end

endmodule
