module om_tnode_sva #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10
) (
    input         clk,
    input         rst_n,
    input         tnode_valid,
    input [255:0] tnode_word,
    input [127:0] tnode_key,
    input         tnode_last_level,
    input         tnode_out_valid,
    input [ 13:0] tnode_child_ptr,
    input [  1:0] tnode_child_pack,
    input [  1:0] tnode_child_slot,
    input         tnode_fmt_err
);

  `include "om_tnode_ref.vh"

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire in_reset = !rst_n || !reset_seen;

  default disable iff (in_reset);

  // two registers between the word and the child address
  valid_follows_input :
  assert property (1'b1 |=> ##1 tnode_out_valid == $past(tnode_valid, 2))
  else $error("decode valid does not follow the node valid");

  error_only_when_valid :
  assert property (tnode_fmt_err |-> tnode_out_valid)
  else $error("format error without a node");

  controls_known :
  assert property (!$isunknown({tnode_valid, tnode_out_valid}))
  else $error("node valid unknown");

  // child address against the plain reference of the word and key two cycles earlier
  integer index_ref;
  integer packing;
  integer word_ref;
  logic field_ref;
  logic [1:0] pack_ref;
  logic [13:0] base_ref;
  logic error_ref;

  integer index_d1;
  logic field_d1;
  logic [1:0] pack_d1;
  logic [13:0] base_d1;

  always @(posedge clk) begin
    index_d1  <= tnode_ref_index(tnode_word, tnode_key);
    field_d1  <= tnode_ref_field_error(tnode_word[253:235], tnode_last_level);
    pack_d1   <= tnode_word[236:235];
    base_d1   <= tnode_word[234:221];
    index_ref <= index_d1;
    field_ref <= field_d1;
    pack_ref  <= pack_d1;
    base_ref  <= base_d1;
  end

  always @(*) begin
    packing = pack_ref == 2'd1 ? 2 : pack_ref == 2'd2 ? 4 : 1;
    word_ref = {22'd0, base_ref[9:0]} + (index_ref >= 0 ? index_ref / packing : 0);
    error_ref = field_ref || index_ref < 0 || word_ref >= (1 << WORD_BITS) ||
        base_ref[13:10] >= (1 << TILE_BITS);
  end

  child_error_matches_reference :
  assert property (tnode_out_valid |-> tnode_fmt_err == error_ref)
  else $error("node format error %0d, reference %0d", tnode_fmt_err, error_ref);

  child_matches_reference :
  assert property (tnode_out_valid && !error_ref |-> tnode_child_ptr == {base_ref[13:10], 10'(word_ref)} &&
                   tnode_child_slot == 2'(index_ref % packing) && tnode_child_pack == pack_ref)
  else
    $error(
        "child pointer %h slot %0d, reference index %0d",
        tnode_child_ptr,
        tnode_child_slot,
        index_ref
    );

endmodule

bind om_tnode om_tnode_sva #(
    .TILE_BITS(TILE_BITS),
    .WORD_BITS(WORD_BITS)
) u_om_tnode_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .tnode_valid     (tnode_valid),
    .tnode_word      (tnode_word),
    .tnode_key       (tnode_key),
    .tnode_last_level(tnode_last_level),
    .tnode_out_valid (tnode_out_valid),
    .tnode_child_ptr (tnode_child_ptr),
    .tnode_child_pack(tnode_child_pack),
    .tnode_child_slot(tnode_child_slot),
    .tnode_fmt_err   (tnode_fmt_err)
);
