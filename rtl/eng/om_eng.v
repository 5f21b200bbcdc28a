module om_eng #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          eng_valid_s8,
    input  wire [  22:0] eng_root_s8,
    input  wire [1023:0] eng_key,
    output wire [   7:0] eng_req_valid,
    output wire [ 111:0] eng_req_ptr,
    input  wire [2047:0] eng_resp_data,
    input  wire [   7:0] eng_resp_ue,
    input  wire [   7:0] eng_resp_fault,
    output wire          eng_hit_s48,
    output wire [   7:0] eng_len_s48,
    output wire [  19:0] eng_result_s48,
    output wire          eng_poison_s48,
    output wire [   7:0] eng_fmt_err,
    output wire [ 111:0] eng_fmt_err_ptr
);

  `include "om_defs.vh"

  // what the walk reads at a level
  localparam KIND_BITS = 3;
  localparam [KIND_BITS-1:0] WALK_DONE = 3'd0;
  localparam [KIND_BITS-1:0] WALK_WORD = 3'd1;
  localparam [KIND_BITS-1:0] WALK_SLOT = 3'd2;
  localparam [KIND_BITS-1:0] WALK_CONT = 3'd3;
  localparam [KIND_BITS-1:0] WALK_ROOT_ERR = 3'd4;

  localparam WIDTH_BITS = OM_LEAF_WIDTH_BITS;
  localparam SLOT_BITS = 2;

  // valid, go, poison, kind and two decoded kinds; after the response, two read flags replace the latter
  localparam CTRL_BITS = 5 + KIND_BITS;
  localparam CHECK_BITS = 5 + KIND_BITS;

  // start level, pointer, packing, slot, width, offset, hit, length and result
  localparam DATA_BITS = OM_LEVEL_BITS + OM_PTR_BITS + 2 * SLOT_BITS + WIDTH_BITS + OM_POS_BITS + 1 +
      OM_LEN_BITS + OM_RESULT_BITS;
  localparam DECODE_DELAY = OM_LEVEL_CYCLES - OM_MEM_RESP_DELAY - 1;
  localparam LAST_LEVEL = OM_LEVELS - 1;
  localparam [OM_PTR_TILE_BITS:0] TILE_LIMIT = 1 << TILE_BITS;
  localparam [OM_PTR_WORD_BITS:0] WORD_LIMIT = 1 << WORD_BITS;

  // walk state entering each level; index OM_LEVELS is the result at s48
  wire [OM_LEVELS:0] walk_valid;
  wire [OM_LEVELS:0] walk_poison;
  wire [OM_LEVELS:0] walk_hit;
  wire [OM_LEN_BITS*OM_LEVELS+OM_LEN_BITS-1:0] walk_len;
  wire [OM_RESULT_BITS*OM_LEVELS+OM_RESULT_BITS-1:0] walk_result;
  wire [OM_LEVELS-1:0] walk_go;
  wire [KIND_BITS*OM_LEVELS-1:0] walk_kind;
  wire [OM_LEVEL_BITS*OM_LEVELS-1:0] walk_start;
  wire [OM_PTR_BITS*OM_LEVELS-1:0] walk_ptr;
  wire [2*OM_LEVELS-1:0] walk_pack;
  wire [2*OM_LEVELS-1:0] walk_slot;
  wire [WIDTH_BITS*OM_LEVELS-1:0] walk_width;
  wire [OM_POS_BITS*OM_LEVELS-1:0] walk_offset;

  // root descriptor
  wire [1:0] root_type_s8 = eng_root_s8[OM_ROOT_TYPE_MSB:OM_ROOT_TYPE_LSB];
  wire [OM_LEVEL_BITS-1:0] root_start_s8 = eng_root_s8[OM_ROOT_LEVEL_MSB:OM_ROOT_LEVEL_LSB];
  wire [1:0] root_pack_s8 = eng_root_s8[OM_ROOT_PACK_MSB:OM_ROOT_PACK_LSB];
  wire [1:0] root_slot_s8 = eng_root_s8[OM_ROOT_SLOT_MSB:OM_ROOT_SLOT_LSB];
  wire [OM_PTR_BITS-1:0] root_ptr_s8 = eng_root_s8[OM_ROOT_PTR_MSB:OM_ROOT_PTR_LSB];
  wire root_range_err_s8 = ({1'b0, root_ptr_s8[OM_PTR_BITS-1-:OM_PTR_TILE_BITS]} >= TILE_LIMIT) ||
                           ({1'b0, root_ptr_s8[OM_PTR_WORD_BITS-1:0]} >= WORD_LIMIT);
  reg [KIND_BITS-1:0] root_kind_s8;

  always @* begin
    case (root_type_s8)
      OM_ROOT_EMPTY: root_kind_s8 = WALK_DONE;
      OM_ROOT_NODE: root_kind_s8 = root_range_err_s8 ? WALK_ROOT_ERR : WALK_WORD;
      OM_ROOT_LEAF: begin
        case (root_pack_s8)
          OM_PACK_1: root_kind_s8 = WALK_WORD;
          OM_PACK_2: root_kind_s8 = root_slot_s8[1] ? WALK_ROOT_ERR : WALK_SLOT;
          OM_PACK_4: root_kind_s8 = WALK_SLOT;
          default:   root_kind_s8 = WALK_ROOT_ERR;
        endcase
        if (root_range_err_s8) root_kind_s8 = WALK_ROOT_ERR;
      end
      default: root_kind_s8 = WALK_ROOT_ERR;
    endcase
  end

  assign walk_valid[0] = eng_valid_s8;
  assign walk_poison[0] = 1'b0;
  assign walk_hit[0] = 1'b0;
  assign walk_len[OM_LEN_BITS-1:0] = {OM_LEN_BITS{1'b0}};
  assign walk_result[OM_RESULT_BITS-1:0] = {OM_RESULT_BITS{1'b0}};
  assign walk_go[0] = eng_valid_s8 && (root_start_s8 == 0) &&
                      (root_kind_s8 == WALK_WORD || root_kind_s8 == WALK_SLOT);
  assign walk_kind[KIND_BITS-1:0] = root_kind_s8;
  assign walk_start[OM_LEVEL_BITS-1:0] = root_start_s8;
  assign walk_ptr[OM_PTR_BITS-1:0] = root_ptr_s8;
  assign walk_pack[1:0] = root_pack_s8;
  assign walk_slot[1:0] = root_slot_s8;
  assign walk_width[WIDTH_BITS-1:0] = {WIDTH_BITS{1'b0}};
  assign walk_offset[OM_POS_BITS-1:0] = {OM_POS_BITS{1'b0}};

  // memory requests come straight from the walk state
  assign eng_req_valid = walk_go;
  assign eng_req_ptr = walk_ptr;

  genvar level;
  generate
    for (level = 0; level < OM_LEVELS; level = level + 1) begin : step
      // Inside a level, suffix _rN marks stage 8 + 5 level + N: the request at _r0, the response at _r2,
      // the decoder outputs at _r4 and the next walk state at _r5.
      // bit s is set when a walk that starts at level s has reached this level
      localparam [OM_LEVELS-1:0] REACHED = (2 << level) - 1;

      // walk state to the response stage; the leaf word selects are decoded here, ahead of their fan-out
      wire [KIND_BITS-1:0] kind_r0 = walk_kind[KIND_BITS*level+:KIND_BITS];
      wire [CTRL_BITS-1:0] ctrl_r0 = {
        walk_valid[level],
        walk_go[level],
        walk_poison[level],
        kind_r0,
        kind_r0 == WALK_CONT,
        kind_r0 == WALK_SLOT
      };
      wire [DATA_BITS-1:0] data_r0 = {
        walk_start[OM_LEVEL_BITS*level+:OM_LEVEL_BITS],
        walk_ptr[OM_PTR_BITS*level+:OM_PTR_BITS],
        walk_pack[2*level+:2],
        walk_slot[2*level+:2],
        walk_width[WIDTH_BITS*level+:WIDTH_BITS],
        walk_offset[OM_POS_BITS*level+:OM_POS_BITS],
        walk_hit[level],
        walk_len[OM_LEN_BITS*level+:OM_LEN_BITS],
        walk_result[OM_RESULT_BITS*level+:OM_RESULT_BITS]
      };
      wire [CTRL_BITS-1:0] ctrl_r2;
      wire [DATA_BITS-1:0] data_r2;

      om_delay #(
          .WIDTH(CTRL_BITS),
          .DEPTH(OM_MEM_RESP_DELAY),
          .RESET(1)
      ) u_ctrl_r2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (ctrl_r0),
          .delay_out(ctrl_r2)
      );

      om_delay #(
          .WIDTH(DATA_BITS),
          .DEPTH(OM_MEM_RESP_DELAY),
          .RESET(0)
      ) u_data_r2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (data_r0),
          .delay_out(data_r2)
      );

      wire go_r2;
      wire [KIND_BITS-1:0] kind_r2;
      wire cont_r2;
      wire packed_r2;
      wire [1:0] pack_r2;
      wire [1:0] slot_r2;
      wire [WIDTH_BITS-1:0] width_r2;
      wire [OM_POS_BITS-1:0] offset_r2;
      wire hit_r2;
      wire [OM_LEN_BITS-1:0] len_r2;
      wire [OM_RESULT_BITS-1:0] result_r2;

      wire valid_r2;
      wire poison_r2;

      // the walk's start level and pointer are needed again only after the decode
      /* verilator lint_off UNUSEDSIGNAL */
      wire [OM_LEVEL_BITS-1:0] start_r2;
      wire [OM_PTR_BITS-1:0] ptr_r2;
      /* verilator lint_on UNUSEDSIGNAL */

      assign {valid_r2, go_r2, poison_r2, kind_r2, cont_r2, packed_r2} = ctrl_r2;
      assign {start_r2, ptr_r2, pack_r2, slot_r2, width_r2, offset_r2, hit_r2, len_r2, result_r2} = data_r2;

      // response
      wire [OM_WORD_BITS-1:0] word_r2 = eng_resp_data[OM_WORD_BITS*level+:OM_WORD_BITS];
      wire [1:0] type_r2 = word_r2[OM_NODE_TYPE_MSB:OM_NODE_TYPE_LSB];
      wire node_r2 = go_r2 && (kind_r2 == WALK_WORD) && (type_r2 == OM_TYPE_NODE);
      wire leaf_r2 = go_r2 && (packed_r2 || cont_r2 || ((kind_r2 == WALK_WORD) && (type_r2 == OM_TYPE_LEAF)));
      wire type_err_r2 = go_r2 && (kind_r2 == WALK_WORD) &&
                         (type_r2 != OM_TYPE_NODE) && (type_r2 != OM_TYPE_LEAF);
      wire read_bad_r2 = go_r2 && (eng_resp_ue[level] || eng_resp_fault[level]);

      // child and continuation fields are not used at the last level
      /* verilator lint_off UNUSEDSIGNAL */
      wire tnode_out_valid;
      wire [OM_PTR_BITS-1:0] tnode_child_ptr;
      wire [1:0] tnode_child_pack;
      wire [1:0] tnode_child_slot;
      wire tnode_fmt_err;

      om_tnode #(
          .TILE_BITS(TILE_BITS),
          .WORD_BITS(WORD_BITS)
      ) u_tnode (
          .clk             (clk),
          .rst_n           (rst_n),
          .tnode_valid     (node_r2),
          .tnode_word      (word_r2),
          .tnode_key       (eng_key[OM_KEY_BITS*level+:OM_KEY_BITS]),
          .tnode_last_level(level == LAST_LEVEL),
          .tnode_out_valid (tnode_out_valid),
          .tnode_child_ptr (tnode_child_ptr),
          .tnode_child_pack(tnode_child_pack),
          .tnode_child_slot(tnode_child_slot),
          .tnode_fmt_err   (tnode_fmt_err)
      );

      wire leaf_out_valid;
      wire leaf_hit;
      wire [OM_LEN_BITS-1:0] leaf_len;
      wire [OM_RESULT_BITS-1:0] leaf_result;
      wire leaf_cont;
      wire [OM_PTR_BITS-1:0] leaf_cont_ptr;
      wire [WIDTH_BITS-1:0] leaf_width;
      wire [OM_POS_BITS-1:0] leaf_offset;
      wire leaf_fmt_err;
      /* verilator lint_on UNUSEDSIGNAL */

      om_leaf #(
          .TILE_BITS(TILE_BITS),
          .WORD_BITS(WORD_BITS)
      ) u_leaf (
          .clk              (clk),
          .rst_n            (rst_n),
          .leaf_valid       (leaf_r2),
          .leaf_word        (word_r2),
          .leaf_key         (eng_key[OM_KEY_BITS*level+:OM_KEY_BITS]),
          .leaf_continuation(cont_r2),
          .leaf_packed      (packed_r2),
          .leaf_pack        (pack_r2),
          .leaf_slot        (slot_r2),
          .leaf_width_in    (width_r2),
          .leaf_offset_in   (offset_r2),
          .leaf_last_level  (level == LAST_LEVEL),
          .leaf_prior_hit   (hit_r2),
          .leaf_prior_len   (len_r2),
          .leaf_prior_result(result_r2),
          .leaf_out_valid   (leaf_out_valid),
          .leaf_hit         (leaf_hit),
          .leaf_len         (leaf_len),
          .leaf_result      (leaf_result),
          .leaf_cont        (leaf_cont),
          .leaf_cont_ptr    (leaf_cont_ptr),
          .leaf_width       (leaf_width),
          .leaf_offset      (leaf_offset),
          .leaf_fmt_err     (leaf_fmt_err)
      );

      // walk state beside the decoders
      wire [CHECK_BITS-1:0] ctrl_r4;
      wire [ DATA_BITS-1:0] data_r4;

      om_delay #(
          .WIDTH(CHECK_BITS),
          .DEPTH(DECODE_DELAY),
          .RESET(1)
      ) u_ctrl_r4 (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in ({valid_r2, go_r2, poison_r2, kind_r2, type_err_r2, read_bad_r2}),
          .delay_out(ctrl_r4)
      );

      om_delay #(
          .WIDTH(DATA_BITS),
          .DEPTH(DECODE_DELAY),
          .RESET(0)
      ) u_data_r4 (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (data_r2),
          .delay_out(data_r4)
      );

      wire valid_r4;
      wire go_r4;
      wire poison_r4;
      wire [KIND_BITS-1:0] kind_r4;
      wire type_err_r4;
      wire read_bad_r4;
      wire [OM_LEVEL_BITS-1:0] start_r4;
      wire [OM_PTR_BITS-1:0] ptr_r4;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [1:0] pack_r4;
      wire [1:0] slot_r4;
      wire [WIDTH_BITS-1:0] width_r4;
      wire [OM_POS_BITS-1:0] offset_r4;
      /* verilator lint_on UNUSEDSIGNAL */
      wire hit_r4;
      wire [OM_LEN_BITS-1:0] len_r4;
      wire [OM_RESULT_BITS-1:0] result_r4;

      assign {valid_r4, go_r4, poison_r4, kind_r4, type_err_r4, read_bad_r4} = ctrl_r4;
      assign {start_r4, ptr_r4, pack_r4, slot_r4, width_r4, offset_r4, hit_r4, len_r4, result_r4} = data_r4;

      // next walk state
      wire active_r4 = valid_r4 && (kind_r4 != WALK_DONE) && REACHED[start_r4];
      wire fmt_err_r4 = (active_r4 && (kind_r4 == WALK_ROOT_ERR)) ||
                        (go_r4 && !read_bad_r4 && (type_err_r4 || tnode_fmt_err || leaf_fmt_err));
      wire poison_next_r4 = poison_r4 || read_bad_r4 || fmt_err_r4;
      /* verilator lint_off UNUSEDSIGNAL */
      reg [KIND_BITS-1:0] kind_next_r4;
      /* verilator lint_on UNUSEDSIGNAL */

      always @* begin
        if (!active_r4) begin
          kind_next_r4 = kind_r4;
        end else if (poison_next_r4) begin
          kind_next_r4 = WALK_DONE;
        end else if (tnode_out_valid) begin
          kind_next_r4 = (tnode_child_pack == OM_PACK_1) ? WALK_WORD : WALK_SLOT;
        end else if (leaf_out_valid && leaf_cont) begin
          kind_next_r4 = WALK_CONT;
        end else begin
          kind_next_r4 = WALK_DONE;
        end
      end

      reg valid_r5;
      reg poison_r5;
      reg hit_r5;
      reg [OM_LEN_BITS-1:0] len_r5;
      reg [OM_RESULT_BITS-1:0] result_r5;
      reg fmt_err_r5;
      reg [OM_PTR_BITS-1:0] fmt_err_ptr_r5;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_r5   <= 1'b0;
          poison_r5  <= 1'b0;
          fmt_err_r5 <= 1'b0;
        end else begin
          valid_r5   <= valid_r4;
          poison_r5  <= valid_r4 && poison_next_r4;
          fmt_err_r5 <= valid_r4 && fmt_err_r4;
        end
      end

      // The last level hands over its answer already cleared for a poisoned or missing walk, which
      // keeps those gates out of the resolution stage's cycle.
      wire hit_next_r4 = leaf_out_valid ? leaf_hit : hit_r4;
      wire answer_kept_r4 = (level < LAST_LEVEL) || (valid_r4 && !poison_next_r4 && hit_next_r4);

      always @(posedge clk) begin
        hit_r5 <= answer_kept_r4 && hit_next_r4;
        len_r5 <= !answer_kept_r4 ? {OM_LEN_BITS{1'b0}} : leaf_out_valid ? leaf_len : len_r4;
        result_r5 <= !answer_kept_r4 ? {OM_RESULT_BITS{1'b0}} : leaf_out_valid ? leaf_result : result_r4;
        fmt_err_ptr_r5 <= ptr_r4;
      end

      assign walk_valid[level+1] = valid_r5;
      assign walk_poison[level+1] = poison_r5;
      assign walk_hit[level+1] = hit_r5;
      assign walk_len[OM_LEN_BITS*(level+1)+:OM_LEN_BITS] = len_r5;
      assign walk_result[OM_RESULT_BITS*(level+1)+:OM_RESULT_BITS] = result_r5;
      assign eng_fmt_err[level] = fmt_err_r5;
      assign eng_fmt_err_ptr[OM_PTR_BITS*level+:OM_PTR_BITS] = fmt_err_ptr_r5;

      // the walk continues only below the last level
      if (level < LAST_LEVEL) begin : more
        localparam [OM_LEVELS-1:0] REACHED_NEXT = (4 << level) - 1;

        wire go_next_r4 = valid_r4 && !poison_next_r4 && REACHED_NEXT[start_r4] &&
                          ((kind_next_r4 == WALK_WORD) || (kind_next_r4 == WALK_SLOT) ||
                           (kind_next_r4 == WALK_CONT));

        reg go_r5;
        reg [KIND_BITS-1:0] kind_r5;
        reg [OM_LEVEL_BITS-1:0] start_r5;
        reg [OM_PTR_BITS-1:0] ptr_r5;
        reg [1:0] pack_r5;
        reg [1:0] slot_r5;
        reg [WIDTH_BITS-1:0] width_r5;
        reg [OM_POS_BITS-1:0] offset_r5;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            go_r5   <= 1'b0;
            kind_r5 <= WALK_DONE;
          end else begin
            go_r5   <= go_next_r4;
            kind_r5 <= kind_next_r4;
          end
        end

        always @(posedge clk) begin
          start_r5 <= start_r4;
          ptr_r5 <= tnode_out_valid ? tnode_child_ptr : leaf_out_valid ? leaf_cont_ptr : ptr_r4;
          pack_r5 <= tnode_out_valid ? tnode_child_pack : pack_r4;
          slot_r5 <= tnode_out_valid ? tnode_child_slot : slot_r4;
          width_r5 <= leaf_out_valid ? leaf_width : width_r4;
          offset_r5 <= leaf_out_valid ? leaf_offset : offset_r4;
        end

        assign walk_go[level+1] = go_r5;
        assign walk_kind[KIND_BITS*(level+1)+:KIND_BITS] = kind_r5;
        assign walk_start[OM_LEVEL_BITS*(level+1)+:OM_LEVEL_BITS] = start_r5;
        assign walk_ptr[OM_PTR_BITS*(level+1)+:OM_PTR_BITS] = ptr_r5;
        assign walk_pack[2*(level+1)+:2] = pack_r5;
        assign walk_slot[2*(level+1)+:2] = slot_r5;
        assign walk_width[WIDTH_BITS*(level+1)+:WIDTH_BITS] = width_r5;
        assign walk_offset[OM_POS_BITS*(level+1)+:OM_POS_BITS] = offset_r5;
      end
    end
  endgenerate

  // results at s48
  assign eng_hit_s48 = walk_valid[OM_LEVELS] && walk_hit[OM_LEVELS];
  assign eng_len_s48 = walk_len[OM_LEN_BITS*OM_LEVELS+:OM_LEN_BITS];
  assign eng_result_s48 = walk_result[OM_RESULT_BITS*OM_LEVELS+:OM_RESULT_BITS];
  assign eng_poison_s48 = walk_valid[OM_LEVELS] && walk_poison[OM_LEVELS];

endmodule
