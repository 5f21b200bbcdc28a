module om_kin (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_key_tvalid,
    output wire         s_key_tready,
    input  wire [159:0] s_key_tdata,
    input  wire         kin_lookup_en,
    input  wire         kin_init_done,
    input  wire [  5:0] kin_bubble_limit,
    input  wire [  4:0] kin_w_ipv4,
    input  wire [  4:0] kin_w_ipv6,
    input  wire         kin_write_waiting,
    input  wire         kin_tok_valid,
    input  wire [ 20:0] kin_tok_mask,
    output wire         kin_tok_ready,
    input  wire         kin_credit_return,
    output wire         kin_valid_s1,
    output wire [ 20:0] kin_tok_mask_s1,
    output wire [127:0] kin_key_s1,
    output wire [ 15:0] kin_tag_s1,
    output wire [ 11:0] kin_vrf_s1,
    output wire         kin_family_s1,
    output wire [ 23:0] kin_bin_s1,
    output wire         kin_stall_credit,
    output wire         kin_stall_bubble,
    output wire         kin_stall_disabled,
    output wire         kin_busy
);

  `include "om_defs.vh"

  localparam CREDIT_BITS = 7;

  reg                    kin_tready_q;
  reg  [CREDIT_BITS-1:0] kin_credits_q;
  reg  [            5:0] kin_run_q;
  reg                    kin_why_disabled_q;
  reg                    kin_why_credit_q;
  reg                    kin_why_bubble_q;

  wire                   kin_admit;
  wire                   kin_tok_take;
  wire [CREDIT_BITS-1:0] kin_credits_next;
  wire [            5:0] kin_run_next;
  wire                   kin_enabled;
  wire                   kin_credit_ok;
  wire                   kin_bubble_due;

  // admission and token slot
  assign kin_admit = s_key_tvalid && kin_tready_q;
  assign kin_tok_ready = !kin_admit;
  assign kin_tok_take = kin_tok_valid && !kin_admit;

  // credits and consecutive-admission count
  assign kin_credits_next = kin_credits_q
                          - {{(CREDIT_BITS - 1) {1'b0}}, kin_admit}
                          + {{(CREDIT_BITS - 1) {1'b0}}, kin_credit_return};
  assign kin_run_next = !kin_admit ? 6'd0 : (kin_run_q == 6'd63) ? kin_run_q : kin_run_q + 6'd1;

  // next-cycle ready decision
  assign kin_enabled = kin_lookup_en && kin_init_done;
  assign kin_credit_ok = (kin_credits_next != {CREDIT_BITS{1'b0}});
  assign kin_bubble_due = (kin_run_next >= kin_bubble_limit) && kin_write_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kin_tready_q <= 1'b0;
      kin_credits_q <= OM_RESULT_CREDITS[CREDIT_BITS-1:0];
      kin_run_q <= 6'd0;
      kin_why_disabled_q <= 1'b1;
      kin_why_credit_q <= 1'b0;
      kin_why_bubble_q <= 1'b0;
    end else begin
      kin_tready_q <= kin_enabled && kin_credit_ok && !kin_bubble_due;
      kin_credits_q <= kin_credits_next;
      kin_run_q <= kin_run_next;
      kin_why_disabled_q <= !kin_enabled;
      kin_why_credit_q <= kin_enabled && !kin_credit_ok;
      kin_why_bubble_q <= kin_enabled && kin_credit_ok && kin_bubble_due;
    end
  end

  assign s_key_tready = kin_tready_q;

  // stall causes
  assign kin_stall_disabled = s_key_tvalid && !kin_tready_q && kin_why_disabled_q;
  assign kin_stall_credit = s_key_tvalid && !kin_tready_q && kin_why_credit_q;
  assign kin_stall_bubble = s_key_tvalid && !kin_tready_q && kin_why_bubble_q;

  // stage 0: intake register
  reg                        kin_valid_s0;
  reg [OM_TOK_MASK_BITS-1:0] kin_tok_mask_s0;
  reg [     OM_KEY_BITS-1:0] kin_addr_s0;
  reg [     OM_TAG_BITS-1:0] kin_tag_s0;
  reg [     OM_VRF_BITS-1:0] kin_vrf_s0;
  reg                        kin_family_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kin_valid_s0 <= 1'b0;
      kin_tok_mask_s0 <= {OM_TOK_MASK_BITS{1'b0}};
    end else begin
      kin_valid_s0 <= kin_admit;
      kin_tok_mask_s0 <= kin_tok_take ? kin_tok_mask : {OM_TOK_MASK_BITS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (kin_admit) begin
      kin_addr_s0 <= s_key_tdata[OM_KEY_ADDR_MSB:OM_KEY_ADDR_LSB];
      kin_tag_s0 <= s_key_tdata[OM_KEY_TAG_MSB:OM_KEY_TAG_LSB];
      kin_vrf_s0 <= s_key_tdata[OM_KEY_VRF_MSB:OM_KEY_VRF_LSB];
      kin_family_s0 <= s_key_tdata[OM_KEY_FAMILY_BIT];
    end
  end

  // stage 1: normalization and bin bits
  wire [OM_KEY_BITS-1:0] kin_key_norm;
  wire [            4:0] kin_width;
  wire [            4:0] kin_bin_shift;
  wire [OM_BIN_BITS-1:0] kin_bin;

  assign kin_key_norm = (kin_family_s0 == OM_FAMILY_IPV4) ? {kin_addr_s0[31:0], 96'd0} : kin_addr_s0;
  assign kin_width = (kin_family_s0 == OM_FAMILY_IPV4) ? kin_w_ipv4 : kin_w_ipv6;
  assign kin_bin_shift = OM_BIN_BITS[4:0] - kin_width;
  assign kin_bin = kin_key_norm[OM_KEY_BITS-1-:OM_BIN_BITS] >> kin_bin_shift;

  reg                        kin_valid_q1;
  reg [OM_TOK_MASK_BITS-1:0] kin_tok_mask_q1;
  reg [     OM_KEY_BITS-1:0] kin_key_q1;
  reg [     OM_TAG_BITS-1:0] kin_tag_q1;
  reg [     OM_VRF_BITS-1:0] kin_vrf_q1;
  reg                        kin_family_q1;
  reg [     OM_BIN_BITS-1:0] kin_bin_q1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kin_valid_q1 <= 1'b0;
      kin_tok_mask_q1 <= {OM_TOK_MASK_BITS{1'b0}};
    end else begin
      kin_valid_q1 <= kin_valid_s0;
      kin_tok_mask_q1 <= kin_tok_mask_s0;
    end
  end

  always @(posedge clk) begin
    kin_key_q1 <= kin_key_norm;
    kin_tag_q1 <= kin_tag_s0;
    kin_vrf_q1 <= kin_vrf_s0;
    kin_family_q1 <= kin_family_s0;
    kin_bin_q1 <= kin_bin;
  end

  assign kin_valid_s1 = kin_valid_q1;
  assign kin_tok_mask_s1 = kin_tok_mask_q1;
  assign kin_key_s1 = kin_key_q1;
  assign kin_tag_s1 = kin_tag_q1;
  assign kin_vrf_s1 = kin_vrf_q1;
  assign kin_family_s1 = kin_family_q1;
  assign kin_bin_s1 = kin_bin_q1;

  assign kin_busy = kin_valid_s0 || kin_valid_q1 ||
      (kin_tok_mask_s0 != {OM_TOK_MASK_BITS{1'b0}}) || (kin_tok_mask_q1 != {OM_TOK_MASK_BITS{1'b0}});

endmodule
