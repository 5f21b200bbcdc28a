module om_kin_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         s_key_tvalid,
    input logic [159:0] s_key_tdata,
    input logic         kin_lookup_en,
    input logic         kin_init_done,
    input logic [  5:0] kin_bubble_limit,
    input logic [  4:0] kin_w_ipv4,
    input logic [  4:0] kin_w_ipv6,
    input logic         kin_write_waiting,
    input logic         kin_tok_valid,
    input logic [ 20:0] kin_tok_mask,
    input logic         kin_credit_return
);

  `include "om_defs.vh"

  logic         s_key_tready;
  logic         kin_tok_ready;
  logic         kin_valid_s1;
  logic [ 20:0] kin_tok_mask_s1;
  logic [127:0] kin_key_s1;
  logic [ 15:0] kin_tag_s1;
  logic [ 11:0] kin_vrf_s1;
  logic         kin_family_s1;
  logic [ 23:0] kin_bin_s1;
  logic         kin_stall_credit;
  logic         kin_stall_bubble;
  logic         kin_stall_disabled;
  logic         kin_busy;

  om_kin dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_key_tvalid      (s_key_tvalid),
      .s_key_tready      (s_key_tready),
      .s_key_tdata       (s_key_tdata),
      .kin_lookup_en     (kin_lookup_en),
      .kin_init_done     (kin_init_done),
      .kin_bubble_limit  (kin_bubble_limit),
      .kin_w_ipv4        (kin_w_ipv4),
      .kin_w_ipv6        (kin_w_ipv6),
      .kin_write_waiting (kin_write_waiting),
      .kin_tok_valid     (kin_tok_valid),
      .kin_tok_mask      (kin_tok_mask),
      .kin_tok_ready     (kin_tok_ready),
      .kin_credit_return (kin_credit_return),
      .kin_valid_s1      (kin_valid_s1),
      .kin_tok_mask_s1   (kin_tok_mask_s1),
      .kin_key_s1        (kin_key_s1),
      .kin_tag_s1        (kin_tag_s1),
      .kin_vrf_s1        (kin_vrf_s1),
      .kin_family_s1     (kin_family_s1),
      .kin_bin_s1        (kin_bin_s1),
      .kin_stall_credit  (kin_stall_credit),
      .kin_stall_bubble  (kin_stall_bubble),
      .kin_stall_disabled(kin_stall_disabled),
      .kin_busy          (kin_busy)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always @(posedge clk) begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // results outstanding, as the result FIFO sees them: a credit returns only for an admitted key
  wire        admit = s_key_tvalid && s_key_tready;
  wire        token_take = kin_tok_valid && kin_tok_ready;
  logic [7:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= 8'd0;
    else outstanding <= outstanding + 8'(admit) - 8'(kin_credit_return);
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      assume (!kin_credit_return || outstanding != 0);
      if (kin_tok_valid) assume (kin_tok_mask != '0);

      // a key and a token never enter in one cycle, nor share stage 0 or stage 1
      assert (!(admit && token_take));
      assert (!(dut.kin_valid_s0 && dut.kin_tok_mask_s0 != '0));
      assert (!(kin_valid_s1 && kin_tok_mask_s1 != '0));

      // credits stay within 0 to 64, and every admitted key holds one
      assert (dut.kin_credits_q <= 7'(OM_RESULT_CREDITS));
      assert (8'(dut.kin_credits_q) + outstanding == 8'(OM_RESULT_CREDITS));

      // the port is never ready without a free credit
      if (s_key_tready) assert (dut.kin_credits_q != 0);
    end
  end

endmodule
