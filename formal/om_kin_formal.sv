module om_kin_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         s_key_tvalid,
    input logic [351:0] s_key_tdata,
    input logic         kin_lookup_en,
    input logic         kin_acl_enable,
    input logic         kin_init_done,
    input logic [  5:0] kin_bubble_limit,
    input logic [  4:0] kin_w_ipv4,
    input logic [  4:0] kin_w_ipv6,
    input logic         kin_write_waiting,
    input logic         kin_tok_valid,
    input logic [ 32:0] kin_tok_mask,
    input logic         kin_credit_return
);

  `include "om_defs.vh"

  logic         s_key_tready;
  logic         kin_tok_ready;
  logic         kin_valid_s1;
  logic [ 32:0] kin_tok_mask_s1;
  logic [127:0] kin_key_s1;
  logic [ 15:0] kin_tag_s1;
  logic [ 15:0] kin_hash_s1;
  logic [ 11:0] kin_vrf_s1;
  logic         kin_family_s1;
  logic [ 23:0] kin_bin_s1;
  logic         kin_urpf_s1;
  logic         kin_source_s1;
  logic         kin_allow_default_s1;
  logic         kin_classify_s1;
  logic [  5:0] kin_acl_number_s1;
  logic [127:0] kin_acl_src_s1;
  logic [  7:0] kin_acl_proto_s1;
  logic [ 15:0] kin_acl_sport_s1;
  logic [ 15:0] kin_acl_dport_s1;
  logic         kin_stall_second;
  logic         kin_stall_credit;
  logic         kin_stall_bubble;
  logic         kin_stall_disabled;
  logic         kin_busy;

  om_kin dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_key_tvalid        (s_key_tvalid),
      .s_key_tready        (s_key_tready),
      .s_key_tdata         (s_key_tdata),
      .kin_lookup_en       (kin_lookup_en),
      .kin_acl_enable      (kin_acl_enable),
      .kin_init_done       (kin_init_done),
      .kin_bubble_limit    (kin_bubble_limit),
      .kin_w_ipv4          (kin_w_ipv4),
      .kin_w_ipv6          (kin_w_ipv6),
      .kin_write_waiting   (kin_write_waiting),
      .kin_tok_valid       (kin_tok_valid),
      .kin_tok_mask        (kin_tok_mask),
      .kin_tok_ready       (kin_tok_ready),
      .kin_credit_return   (kin_credit_return),
      .kin_valid_s1        (kin_valid_s1),
      .kin_tok_mask_s1     (kin_tok_mask_s1),
      .kin_key_s1          (kin_key_s1),
      .kin_tag_s1          (kin_tag_s1),
      .kin_hash_s1         (kin_hash_s1),
      .kin_vrf_s1          (kin_vrf_s1),
      .kin_family_s1       (kin_family_s1),
      .kin_bin_s1          (kin_bin_s1),
      .kin_urpf_s1         (kin_urpf_s1),
      .kin_source_s1       (kin_source_s1),
      .kin_allow_default_s1(kin_allow_default_s1),
      .kin_classify_s1     (kin_classify_s1),
      .kin_acl_number_s1   (kin_acl_number_s1),
      .kin_acl_src_s1      (kin_acl_src_s1),
      .kin_acl_proto_s1    (kin_acl_proto_s1),
      .kin_acl_sport_s1    (kin_acl_sport_s1),
      .kin_acl_dport_s1    (kin_acl_dport_s1),
      .kin_stall_second    (kin_stall_second),
      .kin_stall_credit    (kin_stall_credit),
      .kin_stall_bubble    (kin_stall_bubble),
      .kin_stall_disabled  (kin_stall_disabled),
      .kin_busy            (kin_busy)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always @(posedge clk) begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // results outstanding, as the result FIFO sees them: a credit returns only for an admitted key
  wire        admit = s_key_tvalid && s_key_tready;
  wire        pair_first = admit && s_key_tdata[OM_KEY_URPF_BIT];
  wire        token_take = kin_tok_valid && kin_tok_ready;
  logic [7:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= 8'd0;
    else outstanding <= outstanding + 8'(admit) - 8'(kin_credit_return);
  end

  // pairs, runs and causes seen from the ports
  logic       second;
  logic       second_half;
  logic       enabled_q;
  logic       ready_expected;
  logic [5:0] run;
  logic [5:0] run_after;
  logic [5:0] run_limit;
  logic       bubble_due;
  logic [5:0] limit_q;
  logic [7:0] wait_run;
  logic [7:0] wait_run_now;
  logic [7:0] wait_run_bound;
  wire        slot = admit || second;

  assign run_after = !slot ? 6'd0 : (run == 6'd63) ? run : run + 6'd1;
  assign run_limit = (kin_bubble_limit > 6'd1) ? kin_bubble_limit - 6'd1 : 6'd1;
  assign bubble_due = kin_write_waiting && (run_after >= run_limit) && !pair_first;

  assign wait_run_now = !(slot && kin_write_waiting) ? 8'd0 :
      (kin_bubble_limit != limit_q) ? 8'd1 : (wait_run == 8'd255) ? wait_run : wait_run + 8'd1;
  assign wait_run_bound = (kin_bubble_limit > 6'd2) ? {2'd0, kin_bubble_limit} : 8'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
      second_half <= 1'b0;
      enabled_q <= 1'b0;
      ready_expected <= 1'b0;
      run <= 6'd0;
      limit_q <= 6'd0;
      wait_run <= 8'd0;
    end else begin
      second <= pair_first;
      second_half <= second;
      enabled_q <= kin_lookup_en && kin_init_done;
      ready_expected <= !pair_first && kin_lookup_en && kin_init_done &&
          (8'(dut.kin_credits_q) - 8'(admit) + 8'(kin_credit_return) != 8'd0) && !bubble_due;
      run <= run_after;
      limit_q <= kin_bubble_limit;
      wait_run <= wait_run_now;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      assume (!kin_credit_return || outstanding != 0);
      if (kin_tok_valid) assume (kin_tok_mask != '0);

      // a key and a token never enter in one cycle, nor share stage 0 or stage 1
      assert (!(admit && token_take));
      assert (!(dut.kin_valid_s0 && dut.kin_tok_mask_s0 != '0));
      assert (!(kin_valid_s1 && kin_tok_mask_s1 != '0));

      // credits stay within 0 to 64, and every admitted key or pair holds exactly one
      assert (dut.kin_credits_q <= 7'(OM_RESULT_CREDITS));
      assert (8'(dut.kin_credits_q) + outstanding == 8'(OM_RESULT_CREDITS));

      // the port is never ready without a free credit
      if (s_key_tready) assert (dut.kin_credits_q != 0);

      // nothing enters in a pair's second slot, and the source half follows at once
      assert (dut.kin_second_q == second);
      if (second) assert (!s_key_tready && !kin_tok_ready);
      if (second_half) assert (dut.kin_valid_s0 && dut.kin_source_s0);
      assert (dut.kin_valid_s0 || !dut.kin_source_s0);

      // ready decided a cycle early: second slot, enables, credits and the bubble rule
      assert (s_key_tready == ready_expected);

      // no run of lookup slots longer than the limit (2 for a limit of 1) while something waits
      assert (wait_run_now <= wait_run_bound);

      // stall causes, exclusive, in order: second slot, disabled, credit, bubble
      assert (kin_stall_second == (s_key_tvalid && second));
      assert (kin_stall_disabled == (s_key_tvalid && !s_key_tready && !second && !enabled_q));
      assert (kin_stall_credit == (s_key_tvalid && !s_key_tready && !second && enabled_q &&
                                   dut.kin_credits_q == 0));
      assert (kin_stall_bubble == (s_key_tvalid && !s_key_tready && !second && enabled_q &&
                                   dut.kin_credits_q != 0));

      // a pending second half keeps the intake busy
      if (second) assert (kin_busy);
    end
  end

endmodule
