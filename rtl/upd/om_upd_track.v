module om_upd_track #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10,
    parameter RECORD_BITS = 14,
    parameter GROUP_BITS = 12,
    parameter SLOT_BITS = 14,
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS = 9
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         track_beat_valid,
    input  wire [255:0] track_beat_data,
    input  wire [  1:0] track_beat_resp,
    output wire         track_beat_pop,
    input  wire         track_take,
    input  wire         track_flush,
    input  wire [  4:0] track_cmd_size,
    input  wire         track_load,
    input  wire [ 19:0] track_load_index,
    input  wire         track_advance,
    output reg          d_valid,
    output reg  [255:0] d_data,
    output reg  [  1:0] d_resp,
    output reg  [ 19:0] d_index,
    output reg          d_header,
    output reg  [  7:0] d_opcode,
    output reg  [  7:0] d_code,
    output reg          d_last,
    output reg  [  2:0] d_level,
    output reg  [  3:0] d_tile,
    output reg  [  9:0] d_word,
    output reg          d_commit,
    output reg  [  1:0] d_lanes_m1,
    output reg  [ 12:0] d_member_word,
    output reg  [  1:0] d_phase,
    output reg  [ 13:0] d_rule_addr,
    output reg  [  2:0] d_flip_beat,
    output reg  [  5:0] d_flip_rem
);

  `include "om_defs.vh"
  `include "om_cmd.vh"

  localparam TGT_BITS = OM_NODE_TGT_BITS;
  localparam REST_BITS = (OM_NODE_TGT_MAX - 1) * TGT_BITS;
  localparam [5:0] FLIP_PER_BEAT = OM_FLIP_PER_BEAT;
  localparam [1:0] PHASE_FIRST = 2'd0;
  localparam [1:0] PHASE_SECOND = 2'd1;
  localparam [1:0] PHASE_THIRD = 2'd2;

  // command being popped
  reg [19:0] ring_mask_q;
  reg [19:0] index_q;
  reg in_command_q;
  reg [7:0] opcode_q;
  reg commit_q;

  // node targets
  reg [2:0] level_q;
  reg [3:0] tile_q;
  reg [9:0] word_q;
  reg [9:0] left_m1_q;
  reg target_commit_q;
  reg [3:0] targets_left_q;
  reg [REST_BITS-1:0] targets_rest_q;

  // member words, ACL words, rule rows and flip entries
  reg [12:0] member_next_q;
  reg [9:0] member_left_m1_q;
  reg [13:0] rule_next_q;
  reg [12:0] rule_left_m1_q;
  reg [1:0] phase_q;
  reg [2:0] flip_beat_q;
  reg [5:0] flip_rem_q;

  wire [7:0] check_code;

  om_upd_check #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS),
      .RECORD_BITS(RECORD_BITS),
      .GROUP_BITS(GROUP_BITS),
      .SLOT_BITS(SLOT_BITS),
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS(ACL_ROW_BITS)
  ) u_check (
      .check_beat(track_beat_data),
      .check_code(check_code)
  );

  // header decode
  wire [7:0] beat_opcode = track_beat_data[OM_OPCODE_MSB:OM_OPCODE_LSB];
  wire beat_node = beat_opcode == OM_OP_NODE;
  wire beat_flip = beat_opcode == OM_OP_FLIP;
  wire beat_member = beat_opcode == OM_OP_MEMBER;
  wire beat_acl_words = beat_opcode == OM_OP_ACL_WORDS;
  wire beat_rules = beat_opcode == OM_OP_RULES;
  wire beat_payload = beat_node || beat_flip || beat_member || beat_acl_words || beat_rules;
  wire [TGT_BITS-1:0] first_target = track_beat_data[OM_NODE_TGT_BASE+:TGT_BITS];
  wire [TGT_BITS-1:0] next_target = targets_rest_q[TGT_BITS-1:0];

  // payload position
  wire node_last_word = left_m1_q == 10'd0;
  wire node_last = node_last_word && targets_left_q == 4'd1;
  wire member_last = member_left_m1_q < 10'd4;
  wire [1:0] member_lanes_m1 = member_last ? member_left_m1_q[1:0] : 2'd3;
  wire word_last = left_m1_q == 10'd0;
  wire rule_last = phase_q != PHASE_FIRST && rule_left_m1_q == 13'd0;
  wire flip_last = flip_rem_q <= FLIP_PER_BEAT;

  reg payload_last;
  always @(*) begin
    case (opcode_q)
      OM_OP_NODE: payload_last = node_last;
      OM_OP_MEMBER: payload_last = member_last;
      OM_OP_ACL_WORDS: payload_last = word_last;
      OM_OP_RULES: payload_last = rule_last;
      default: payload_last = flip_last;
    endcase
  end

  wire pop = track_beat_valid && track_take;
  assign track_beat_pop = pop;

  // command position, one beat per pop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mask_q      <= 20'd0;
      index_q          <= 20'd0;
      in_command_q     <= 1'b0;
      opcode_q         <= 8'd0;
      commit_q         <= 1'b0;
      level_q          <= 3'd0;
      tile_q           <= 4'd0;
      word_q           <= 10'd0;
      left_m1_q        <= 10'd0;
      target_commit_q  <= 1'b0;
      targets_left_q   <= 4'd0;
      targets_rest_q   <= {REST_BITS{1'b0}};
      member_next_q    <= 13'd0;
      member_left_m1_q <= 10'd0;
      rule_next_q      <= 14'd0;
      rule_left_m1_q   <= 13'd0;
      phase_q          <= PHASE_FIRST;
      flip_beat_q      <= 3'd0;
      flip_rem_q       <= 6'd0;
    end else begin
      ring_mask_q <= ~({20{1'b1}} << track_cmd_size);
      if (track_load) begin
        index_q      <= track_load_index;
        in_command_q <= 1'b0;
      end else if (track_flush) begin
        in_command_q <= 1'b0;
      end else if (pop) begin
        index_q <= (index_q + 20'd1) & ring_mask_q;
        if (!in_command_q) begin
          in_command_q <= beat_payload;
          opcode_q <= beat_opcode;
          commit_q <= beat_member ? track_beat_data[OM_MBRW_COMMIT_BIT] :
              beat_rules ? track_beat_data[OM_RULEW_COMMIT_BIT] :
              track_beat_data[OM_ACLW_COMMIT_BIT];
          if (beat_node) begin
            level_q         <= first_target[OM_TGT_LEVEL_LSB+:OM_LEVEL_BITS];
            tile_q          <= first_target[OM_TGT_TILE_MSB:OM_TGT_TILE_LSB];
            word_q          <= first_target[OM_TGT_WORD_MSB:OM_TGT_WORD_LSB];
            left_m1_q       <= first_target[OM_TGT_CNTM1_MSB:OM_TGT_CNTM1_LSB];
            target_commit_q <= first_target[OM_TGT_COMMIT_BIT];
            targets_left_q  <= track_beat_data[OM_NODE_NTGT_MSB:OM_NODE_NTGT_LSB];
            targets_rest_q  <= track_beat_data[OM_BEAT_BITS-1:OM_NODE_TGT_BASE+TGT_BITS];
          end else begin
            level_q   <= track_beat_data[OM_ACLW_LEVEL_LSB+:OM_LEVEL_BITS];
            word_q    <= track_beat_data[OM_ACLW_WORD_MSB:OM_ACLW_WORD_LSB];
            left_m1_q <= track_beat_data[OM_ACLW_CNTM1_MSB:OM_ACLW_CNTM1_LSB];
          end
          member_next_q <= track_beat_data[OM_MBRW_WORD_MSB:OM_MBRW_WORD_LSB];
          member_left_m1_q <= {1'b0, track_beat_data[OM_MBRW_CNTM1_MSB:OM_MBRW_CNTM1_LSB]};
          rule_next_q <= {
            track_beat_data[OM_RULEW_ROW_MSB:OM_RULEW_ROW_LSB],
            track_beat_data[OM_RULEW_BANK_MSB:OM_RULEW_BANK_LSB]
          };
          rule_left_m1_q <= track_beat_data[OM_RULEW_CNTM1_MSB:OM_RULEW_CNTM1_LSB];
          phase_q <= PHASE_FIRST;
          flip_beat_q <= 3'd0;
          flip_rem_q <= track_beat_data[OM_FLIP_N_MSB:OM_FLIP_N_LSB];
        end else begin
          if (payload_last) in_command_q <= 1'b0;

          // node targets in order, ACL words in address order
          if (opcode_q == OM_OP_NODE && node_last_word) begin
            level_q         <= next_target[OM_TGT_LEVEL_LSB+:OM_LEVEL_BITS];
            tile_q          <= next_target[OM_TGT_TILE_MSB:OM_TGT_TILE_LSB];
            word_q          <= next_target[OM_TGT_WORD_MSB:OM_TGT_WORD_LSB];
            left_m1_q       <= next_target[OM_TGT_CNTM1_MSB:OM_TGT_CNTM1_LSB];
            target_commit_q <= next_target[OM_TGT_COMMIT_BIT];
            targets_left_q  <= targets_left_q - 4'd1;
            targets_rest_q  <= targets_rest_q >> TGT_BITS;
          end else begin
            word_q    <= word_q + 10'd1;
            left_m1_q <= left_m1_q - 10'd1;
          end

          member_next_q    <= member_next_q + 13'd4;
          member_left_m1_q <= member_left_m1_q - 10'd4;

          // a row takes the first beat and half the second, or half the second and the third
          if (phase_q == PHASE_FIRST) begin
            phase_q <= PHASE_SECOND;
          end else begin
            phase_q        <= phase_q == PHASE_SECOND ? PHASE_THIRD : PHASE_FIRST;
            rule_next_q    <= rule_next_q + 14'd1;
            rule_left_m1_q <= rule_left_m1_q - 13'd1;
          end

          flip_beat_q <= flip_beat_q + 3'd1;
          flip_rem_q  <= flip_rem_q - FLIP_PER_BEAT;
        end
      end
    end
  end

  // decode register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else if (track_flush || track_load) begin
      d_valid <= 1'b0;
    end else if (pop) begin
      d_valid <= 1'b1;
    end else if (track_advance) begin
      d_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_data        <= {OM_BEAT_BITS{1'b0}};
      d_resp        <= 2'b00;
      d_index       <= 20'd0;
      d_header      <= 1'b0;
      d_opcode      <= 8'd0;
      d_code        <= OM_ERR_NONE;
      d_last        <= 1'b0;
      d_level       <= 3'd0;
      d_tile        <= 4'd0;
      d_word        <= 10'd0;
      d_commit      <= 1'b0;
      d_lanes_m1    <= 2'd0;
      d_member_word <= 13'd0;
      d_phase       <= PHASE_FIRST;
      d_rule_addr   <= 14'd0;
      d_flip_beat   <= 3'd0;
      d_flip_rem    <= 6'd0;
    end else if (pop) begin
      d_data        <= track_beat_data;
      d_resp        <= track_beat_resp;
      d_index       <= index_q;
      d_header      <= !in_command_q;
      d_opcode      <= in_command_q ? opcode_q : beat_opcode;
      d_code        <= check_code;
      d_last        <= in_command_q ? payload_last : !beat_payload;
      d_level       <= level_q;
      d_tile        <= tile_q;
      d_word        <= word_q;
      d_commit      <= opcode_q == OM_OP_NODE ? target_commit_q : commit_q;
      d_lanes_m1    <= member_lanes_m1;
      d_member_word <= member_next_q;
      d_phase       <= phase_q;
      d_rule_addr   <= rule_next_q;
      d_flip_beat   <= flip_beat_q;
      d_flip_rem    <= flip_rem_q;
    end
  end

endmodule
