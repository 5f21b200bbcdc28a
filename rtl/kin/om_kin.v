module om_kin (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_key_tvalid,
    output wire         s_key_tready,
    input  wire [351:0] s_key_tdata,
    input  wire         kin_lookup_en,
    input  wire         kin_acl_enable,
    input  wire         kin_init_done,
    input  wire [  5:0] kin_bubble_limit,
    input  wire [  4:0] kin_w_ipv4,
    input  wire [  4:0] kin_w_ipv6,
    input  wire         kin_write_waiting,
    input  wire         kin_tok_valid,
    input  wire [ 32:0] kin_tok_mask,
    output wire         kin_tok_ready,
    input  wire         kin_credit_return,
    output wire         kin_valid_s1,
    output wire [ 32:0] kin_tok_mask_s1,
    output wire [127:0] kin_key_s1,
    output wire [ 15:0] kin_tag_s1,
    output wire [ 15:0] kin_hash_s1,
    output wire [ 11:0] kin_vrf_s1,
    output wire         kin_family_s1,
    output wire [ 23:0] kin_bin_s1,
    output wire         kin_urpf_s1,
    output wire         kin_source_s1,
    output wire         kin_allow_default_s1,
    output wire         kin_classify_s1,
    output wire [  5:0] kin_acl_number_s1,
    output wire [127:0] kin_acl_src_s1,
    output wire [  7:0] kin_acl_proto_s1,
    output wire [ 15:0] kin_acl_sport_s1,
    output wire [ 15:0] kin_acl_dport_s1,
    output wire         kin_stall_second,
    output wire         kin_stall_credit,
    output wire         kin_stall_bubble,
    output wire         kin_stall_disabled,
    output wire         kin_busy
);

  `include "om_defs.vh"
  `include "om_acl_defs.vh"

  localparam CREDIT_BITS = 7;

  reg                    kin_tready_q;
  reg                    kin_second_q;
  reg  [CREDIT_BITS-1:0] kin_credits_q;
  reg  [            5:0] kin_run_q;
  reg                    kin_why_disabled_q;
  reg                    kin_why_credit_q;
  reg                    kin_why_bubble_q;

  wire                   kin_admit;
  wire                   kin_pair_first;
  wire                   kin_slot;
  wire                   kin_tok_take;
  wire [CREDIT_BITS-1:0] kin_credits_next;
  wire [            5:0] kin_run_next;
  wire [            5:0] kin_run_limit;
  wire                   kin_enabled;
  wire                   kin_credit_ok;
  wire                   kin_bubble_due;

  // admission, second slot and token slot
  assign kin_admit = s_key_tvalid && kin_tready_q;
  assign kin_pair_first = kin_admit && s_key_tdata[OM_KEY_URPF_BIT];
  assign kin_slot = kin_admit || kin_second_q;
  assign kin_tok_ready = !kin_admit && !kin_second_q;
  assign kin_tok_take = kin_tok_valid && kin_tok_ready;

  // one credit per key, pair or not
  assign kin_credits_next = kin_credits_q
                          - {{(CREDIT_BITS - 1) {1'b0}}, kin_admit}
                          + {{(CREDIT_BITS - 1) {1'b0}}, kin_credit_return};

  // consecutive lookup slots, second halves included
  assign kin_run_next = !kin_slot ? 6'd0 : (kin_run_q == 6'd63) ? kin_run_q : kin_run_q + 6'd1;

  // The bubble is due one slot early, so that a pair starting on the last slot
  // still ends within the limit. After a pair's first half the second slot
  // takes precedence, and the rule is applied again in it.
  assign kin_run_limit = (kin_bubble_limit > 6'd1) ? kin_bubble_limit - 6'd1 : 6'd1;

  // next-cycle ready decision
  assign kin_enabled = kin_lookup_en && kin_init_done;
  assign kin_credit_ok = (kin_credits_next != {CREDIT_BITS{1'b0}});
  assign kin_bubble_due = (kin_run_next >= kin_run_limit) && kin_write_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kin_tready_q <= 1'b0;
      kin_second_q <= 1'b0;
      kin_credits_q <= OM_RESULT_CREDITS[CREDIT_BITS-1:0];
      kin_run_q <= 6'd0;
      kin_why_disabled_q <= 1'b1;
      kin_why_credit_q <= 1'b0;
      kin_why_bubble_q <= 1'b0;
    end else begin
      kin_tready_q <= !kin_pair_first && kin_enabled && kin_credit_ok && !kin_bubble_due;
      kin_second_q <= kin_pair_first;
      kin_credits_q <= kin_credits_next;
      kin_run_q <= kin_run_next;
      kin_why_disabled_q <= !kin_pair_first && !kin_enabled;
      kin_why_credit_q <= !kin_pair_first && kin_enabled && !kin_credit_ok;
      kin_why_bubble_q <= !kin_pair_first && kin_enabled && kin_credit_ok && kin_bubble_due;
    end
  end

  assign s_key_tready = kin_tready_q;

  // stall causes
  assign kin_stall_second = s_key_tvalid && kin_second_q;
  assign kin_stall_disabled = s_key_tvalid && !kin_tready_q && kin_why_disabled_q;
  assign kin_stall_credit = s_key_tvalid && !kin_tready_q && kin_why_credit_q;
  assign kin_stall_bubble = s_key_tvalid && !kin_tready_q && kin_why_bubble_q;

  // stage 0: intake register
  reg                          kin_valid_s0;
  reg                          kin_source_s0;
  reg  [ OM_TOK_MASK_BITS-1:0] kin_tok_mask_s0;
  reg  [      OM_KEY_BITS-1:0] kin_addr_s0;
  reg  [      OM_KEY_BITS-1:0] kin_src_addr_s0;
  reg  [      OM_TAG_BITS-1:0] kin_tag_s0;
  reg  [OM_FLOW_HASH_BITS-1:0] kin_hash_s0;
  reg  [      OM_VRF_BITS-1:0] kin_vrf_s0;
  reg                          kin_family_s0;
  reg                          kin_urpf_s0;
  reg                          kin_allow_default_s0;
  reg                          kin_classify_s0;
  reg  [  OM_ACL_NUM_BITS-1:0] kin_acl_number_s0;
  reg  [OM_ACL_PROTO_BITS-1:0] kin_proto_s0;
  reg  [ OM_ACL_PORT_BITS-1:0] kin_sport_s0;
  reg  [ OM_ACL_PORT_BITS-1:0] kin_dport_s0;
  wire                         kin_wants_source;

  assign kin_wants_source = s_key_tdata[OM_KEY_URPF_BIT] || s_key_tdata[OM_KEY_CLASSIFY_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kin_valid_s0 <= 1'b0;
      kin_source_s0 <= 1'b0;
      kin_tok_mask_s0 <= {OM_TOK_MASK_BITS{1'b0}};
    end else begin
      kin_valid_s0 <= kin_slot;
      kin_source_s0 <= kin_second_q;
      kin_tok_mask_s0 <= kin_tok_take ? kin_tok_mask : {OM_TOK_MASK_BITS{1'b0}};
    end
  end

  // the source half reuses the key fields held since the accept
  always @(posedge clk) begin
    if (kin_admit) begin
      kin_addr_s0 <= s_key_tdata[OM_KEY_ADDR_MSB:OM_KEY_ADDR_LSB];
      kin_tag_s0 <= s_key_tdata[OM_KEY_TAG_MSB:OM_KEY_TAG_LSB];
      kin_hash_s0 <= s_key_tdata[OM_KEY_HASH_MSB:OM_KEY_HASH_LSB];
      kin_vrf_s0 <= s_key_tdata[OM_KEY_VRF_MSB:OM_KEY_VRF_LSB];
      kin_family_s0 <= s_key_tdata[OM_KEY_FAMILY_BIT];
      kin_urpf_s0 <= s_key_tdata[OM_KEY_URPF_BIT];
      kin_allow_default_s0 <= s_key_tdata[OM_KEY_URPF_BIT] && s_key_tdata[OM_KEY_ALLOW_DEFAULT_BIT];
      kin_classify_s0 <= s_key_tdata[OM_KEY_CLASSIFY_BIT];
    end
  end

  // source bits only for a key with uRPF or classification, five-tuple fields only when classified
  always @(posedge clk) begin
    if (kin_admit && kin_wants_source) begin
      kin_src_addr_s0 <= s_key_tdata[OM_KEY_SOURCE_MSB:OM_KEY_SOURCE_LSB];
    end
    if (kin_admit && s_key_tdata[OM_KEY_CLASSIFY_BIT]) begin
      kin_acl_number_s0 <= s_key_tdata[OM_KEY_ACL_MSB:OM_KEY_ACL_LSB];
      kin_proto_s0 <= s_key_tdata[OM_KEY_PROTO_MSB:OM_KEY_PROTO_LSB];
      kin_sport_s0 <= s_key_tdata[OM_KEY_SPORT_MSB:OM_KEY_SPORT_LSB];
      kin_dport_s0 <= s_key_tdata[OM_KEY_DPORT_MSB:OM_KEY_DPORT_LSB];
    end
  end

  // stage 1: normalization and bin bits
  wire [OM_KEY_BITS-1:0] kin_addr_sel;
  wire [OM_KEY_BITS-1:0] kin_key_norm;
  wire [            4:0] kin_width;
  wire [            4:0] kin_bin_shift;
  wire [OM_BIN_BITS-1:0] kin_bin;

  assign kin_addr_sel = kin_source_s0 ? kin_src_addr_s0 : kin_addr_s0;
  assign kin_key_norm = (kin_family_s0 == OM_FAMILY_IPV4) ? {kin_addr_sel[31:0], 96'd0} : kin_addr_sel;
  assign kin_width = (kin_family_s0 == OM_FAMILY_IPV4) ? kin_w_ipv4 : kin_w_ipv6;
  assign kin_bin_shift = OM_BIN_BITS[4:0] - kin_width;
  assign kin_bin = kin_key_norm[OM_KEY_BITS-1-:OM_BIN_BITS] >> kin_bin_shift;

  // classification context; the enable of the stage-0 cycle decides, and only the destination half asks
  wire                   kin_classify_c;
  wire [OM_KEY_BITS-1:0] kin_src_norm;

  assign kin_classify_c = kin_valid_s0 && !kin_source_s0 && kin_classify_s0 && kin_acl_enable;
  assign kin_src_norm = (kin_family_s0 == OM_FAMILY_IPV4) ? {kin_src_addr_s0[31:0], 96'd0} : kin_src_addr_s0;

  reg                         kin_valid_q1;
  reg                         kin_urpf_q1;
  reg                         kin_source_q1;
  reg                         kin_allow_default_q1;
  reg [ OM_TOK_MASK_BITS-1:0] kin_tok_mask_q1;
  reg [      OM_KEY_BITS-1:0] kin_key_q1;
  reg [      OM_TAG_BITS-1:0] kin_tag_q1;
  reg [OM_FLOW_HASH_BITS-1:0] kin_hash_q1;
  reg [      OM_VRF_BITS-1:0] kin_vrf_q1;
  reg                         kin_family_q1;
  reg [      OM_BIN_BITS-1:0] kin_bin_q1;
  reg                         kin_classify_q1;
  reg [  OM_ACL_NUM_BITS-1:0] kin_acl_number_q1;
  reg [      OM_KEY_BITS-1:0] kin_acl_src_q1;
  reg [OM_ACL_PROTO_BITS-1:0] kin_acl_proto_q1;
  reg [ OM_ACL_PORT_BITS-1:0] kin_acl_sport_q1;
  reg [ OM_ACL_PORT_BITS-1:0] kin_acl_dport_q1;

  // the slot flags are zero in a slot without a lookup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kin_valid_q1 <= 1'b0;
      kin_urpf_q1 <= 1'b0;
      kin_source_q1 <= 1'b0;
      kin_allow_default_q1 <= 1'b0;
      kin_tok_mask_q1 <= {OM_TOK_MASK_BITS{1'b0}};
      kin_classify_q1 <= 1'b0;
    end else begin
      kin_valid_q1 <= kin_valid_s0;
      kin_urpf_q1 <= kin_valid_s0 && kin_urpf_s0;
      kin_source_q1 <= kin_valid_s0 && kin_source_s0;
      kin_allow_default_q1 <= kin_valid_s0 && kin_allow_default_s0;
      kin_tok_mask_q1 <= kin_tok_mask_s0;
      kin_classify_q1 <= kin_classify_c;
    end
  end

  always @(posedge clk) begin
    kin_key_q1 <= kin_key_norm;
    kin_tag_q1 <= kin_tag_s0;
    kin_hash_q1 <= kin_hash_s0;
    kin_vrf_q1 <= kin_vrf_s0;
    kin_family_q1 <= kin_family_s0;
    kin_bin_q1 <= kin_bin;
  end

  always @(posedge clk) begin
    if (kin_classify_c) begin
      kin_acl_number_q1 <= kin_acl_number_s0;
      kin_acl_src_q1 <= kin_src_norm;
      kin_acl_proto_q1 <= kin_proto_s0;
      kin_acl_sport_q1 <= kin_sport_s0;
      kin_acl_dport_q1 <= kin_dport_s0;
    end
  end

  assign kin_valid_s1 = kin_valid_q1;
  assign kin_tok_mask_s1 = kin_tok_mask_q1;
  assign kin_key_s1 = kin_key_q1;
  assign kin_tag_s1 = kin_tag_q1;
  assign kin_hash_s1 = kin_hash_q1;
  assign kin_vrf_s1 = kin_vrf_q1;
  assign kin_family_s1 = kin_family_q1;
  assign kin_bin_s1 = kin_bin_q1;
  assign kin_urpf_s1 = kin_urpf_q1;
  assign kin_source_s1 = kin_source_q1;
  assign kin_allow_default_s1 = kin_allow_default_q1;
  assign kin_classify_s1 = kin_classify_q1;
  assign kin_acl_number_s1 = kin_acl_number_q1;
  assign kin_acl_src_s1 = kin_acl_src_q1;
  assign kin_acl_proto_s1 = kin_acl_proto_q1;
  assign kin_acl_sport_s1 = kin_acl_sport_q1;
  assign kin_acl_dport_s1 = kin_acl_dport_q1;

  assign kin_busy = kin_second_q || kin_valid_s0 || kin_valid_q1 ||
      (kin_tok_mask_s0 != {OM_TOK_MASK_BITS{1'b0}}) || (kin_tok_mask_q1 != {OM_TOK_MASK_BITS{1'b0}});

endmodule
