module om_kin_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_key_tvalid,
    input logic         s_key_tready,
    input logic [351:0] s_key_tdata,
    input logic         kin_lookup_en,
    input logic         kin_acl_enable,
    input logic         kin_init_done,
    input logic [  5:0] kin_bubble_limit,
    input logic         kin_write_waiting,
    input logic         kin_tok_valid,
    input logic [ 32:0] kin_tok_mask,
    input logic         kin_tok_ready,
    input logic         kin_credit_return,
    input logic         kin_second_q,
    input logic         kin_valid_s0,
    input logic         kin_source_s0,
    input logic [ 32:0] kin_tok_mask_s0,
    input logic [127:0] kin_addr_s0,
    input logic [127:0] kin_src_addr_s0,
    input logic [ 15:0] kin_tag_s0,
    input logic [ 15:0] kin_hash_s0,
    input logic [ 11:0] kin_vrf_s0,
    input logic         kin_family_s0,
    input logic         kin_urpf_s0,
    input logic         kin_allow_default_s0,
    input logic         kin_classify_s0,
    input logic         kin_valid_s1,
    input logic [ 15:0] kin_hash_s1,
    input logic [ 32:0] kin_tok_mask_s1,
    input logic         kin_urpf_s1,
    input logic         kin_source_s1,
    input logic         kin_allow_default_s1,
    input logic         kin_classify_s1,
    input logic [  5:0] kin_acl_number_s1,
    input logic [127:0] kin_acl_src_s1,
    input logic [  7:0] kin_acl_proto_s1,
    input logic [ 15:0] kin_acl_sport_s1,
    input logic [ 15:0] kin_acl_dport_s1,
    input logic [  6:0] kin_credits_q,
    input logic         kin_stall_second,
    input logic         kin_stall_credit,
    input logic         kin_stall_bubble,
    input logic         kin_stall_disabled,
    input logic         kin_busy
);

  `include "om_defs.vh"
  `include "om_acl_defs.vh"

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  // set at the first clock edge of the simulation
  logic edge_seen;

  initial edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // an unknown reset counts as reset, so an edge before the bench drives it checks nothing
  wire in_reset;

  assign in_reset = (rst_n !== 1'b1) || !reset_seen;

  default disable iff (in_reset);

  // key bits 159 and 351 are ignored
  wire unused_tdata = &{1'b0, s_key_tdata[OM_KEY_ALLOW_DEFAULT_BIT+1], s_key_tdata[OM_KEY_CLASSIFY_BIT+1]};

  function automatic logic [5:0] run_limit(input logic [5:0] bubble);
    return (bubble > 6'd1) ? bubble - 6'd1 : 6'd1;
  endfunction

  // reference state built from the ports alone
  logic       admit;
  logic       pair_first;
  logic       slot;
  logic       token_take;
  logic       enabled;
  logic [7:0] credits_after;
  logic [5:0] run_after;
  logic       bubble_due;

  logic       second;
  logic       ready_expected;
  logic       enabled_q;
  logic [7:0] credits;
  logic [5:0] run;
  logic       held_urpf;
  logic       held_allow;
  logic       s0_valid;
  logic       s0_source;
  logic       s0_urpf;
  logic       s0_allow;
  logic       s1_urpf;
  logic       s1_source;
  logic       s1_allow;

  assign admit = s_key_tvalid && s_key_tready;
  assign pair_first = admit && s_key_tdata[OM_KEY_URPF_BIT];
  assign slot = admit || second;
  assign token_take = kin_tok_valid && kin_tok_ready;
  assign enabled = kin_lookup_en && kin_init_done;
  assign credits_after = credits - {7'd0, admit} + {7'd0, kin_credit_return};
  assign run_after = !slot ? 6'd0 : (run == 6'd63) ? run : run + 6'd1;
  assign bubble_due = kin_write_waiting && (run_after >= run_limit(
      kin_bubble_limit
  )) && !pair_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
      ready_expected <= 1'b0;
      enabled_q <= 1'b0;
      credits <= 8'(OM_RESULT_CREDITS);
      run <= 6'd0;
      s0_valid <= 1'b0;
      s0_source <= 1'b0;
      s0_urpf <= 1'b0;
      s0_allow <= 1'b0;
      s1_urpf <= 1'b0;
      s1_source <= 1'b0;
      s1_allow <= 1'b0;
    end else begin
      second <= pair_first;
      ready_expected <= !pair_first && enabled && (credits_after != 8'd0) && !bubble_due;
      enabled_q <= enabled;
      credits <= credits_after;
      run <= run_after;
      s0_valid <= slot;
      s0_source <= second;
      s0_urpf <= admit ? s_key_tdata[OM_KEY_URPF_BIT] : second && held_urpf;
      s0_allow <= admit ? s_key_tdata[OM_KEY_URPF_BIT] && s_key_tdata[OM_KEY_ALLOW_DEFAULT_BIT] :
          second && held_allow;
      s1_urpf <= s0_valid && s0_urpf;
      s1_source <= s0_valid && s0_source;
      s1_allow <= s0_valid && s0_allow;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      held_urpf  <= s_key_tdata[OM_KEY_URPF_BIT];
      held_allow <= s_key_tdata[OM_KEY_URPF_BIT] && s_key_tdata[OM_KEY_ALLOW_DEFAULT_BIT];
    end
  end

  // longest run of lookup slots while something waits, restarted when the limit changes
  logic [7:0] wait_run;
  logic [7:0] wait_run_now;
  logic [5:0] limit_q;
  logic [7:0] wait_run_bound;

  assign wait_run_now = !(slot && kin_write_waiting) ? 8'd0 :
      (kin_bubble_limit != limit_q) ? 8'd1 : (wait_run == 8'd255) ? wait_run : wait_run + 8'd1;
  assign wait_run_bound = (kin_bubble_limit > 6'd2) ? {2'd0, kin_bubble_limit} : 8'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_run <= 8'd0;
      limit_q  <= 6'd0;
    end else begin
      wait_run <= wait_run_now;
      limit_q  <= kin_bubble_limit;
    end
  end

  // tready never follows tvalid within a cycle
  realtime last_edge;

  // verilator lint_off BLKSEQ
  always @(posedge clk) last_edge = $realtime;
  // verilator lint_on BLKSEQ

  always @(s_key_tready) begin
    if (rst_n && $realtime != last_edge) $error("s_key_tready changed between clock edges");
  end

  // ready for this cycle decided from the previous one
  a_ready_decision :
  assert property (s_key_tready == ready_expected)
  else
    $error(
        "s_key_tready disagrees with second slot, enable, credits %0d and run %0d", credits, run
    );

  // pairs
  a_second_state :
  assert property (kin_second_q == second)
  else $error("second-slot state differs from the pair accepted in the previous cycle");

  a_second_slot_closed :
  assert property (second |-> !s_key_tready && !kin_tok_ready)
  else $error("key or token slot offered in a pair's second slot");

  a_second_half_follows :
  assert property (pair_first |=> ##1 kin_valid_s0 && kin_source_s0)
  else $error("source half not in stage 0 right after its destination half");

  a_stage0_slot :
  assert property (1'b1 |=> kin_valid_s0 == $past(slot) && kin_source_s0 == $past(second))
  else $error("stage 0 valid or source flag differs from the previous slot");

  a_source_half_key :
  assert property (kin_valid_s0 && kin_source_s0 |-> $stable(
      {kin_addr_s0, kin_src_addr_s0, kin_tag_s0, kin_vrf_s0, kin_family_s0, kin_urpf_s0, kin_allow_default_s0}
  ) && kin_urpf_s0)
  else $error("source half does not carry its destination half's key");

  // result credits, one per key with or without uRPF
  a_admit_needs_credit :
  assert property (admit |-> credits != 8'd0)
  else $error("key admitted with no free result credit");

  a_credit_return_bound :
  assert property (kin_credit_return |-> credits - {7'd0, admit} < 8'(OM_RESULT_CREDITS))
  else $error("credit returned with all %0d credits free", OM_RESULT_CREDITS);

  a_credit_count :
  assert property (kin_credits_q == credits[6:0] && credits <= 8'(OM_RESULT_CREDITS))
  else $error("credit register %0d, expected %0d", kin_credits_q, credits);

  // forced bubble after BUBBLE - 1 slots while writes wait, after a pair's second half
  a_bubble_limit_legal :
  assert property (kin_bubble_limit != 6'd0)
  else $error("bubble limit 0");

  a_bubble_forced :
  assert property (slot && kin_write_waiting && (run_after >= run_limit(
      kin_bubble_limit
  )) && !pair_first |=> !s_key_tready)
  else $error("no bubble after a run of %0d slots with a write waiting", run_after);

  a_bubble_not_early :
  assert property (!s_key_tready && !second && enabled_q && (credits != 8'd0) |-> $past(
      kin_write_waiting
  ) && (run >= run_limit(
      $past(kin_bubble_limit)
  )) && !$past(
      pair_first
  ))
  else $error("key port closed after a run of only %0d slots", run);

  a_wait_run_bound :
  assert property (wait_run_now <= wait_run_bound)
  else
    $error(
        "run of %0d lookup slots with a write waiting, limit %0d", wait_run_now, kin_bubble_limit
    );

  // tokens use the slots that keys leave
  a_token_ready_in_gap :
  assert property (kin_tok_ready == !slot)
  else $error("token slot offered beside a lookup slot, or withheld from a gap");

  a_token_not_empty :
  assert property (kin_tok_valid |-> kin_tok_mask != '0)
  else $error("token with an empty group offered");

  a_token_to_stage0 :
  assert property (1'b1 |=> kin_tok_mask_s0 == ($past(token_take) ? $past(kin_tok_mask) : '0))
  else $error("stage 0 token differs from the token taken");

  // stage 0 and stage 1
  a_stage0_key :
  assert property (admit |=> kin_addr_s0 == $past(
      s_key_tdata[OM_KEY_ADDR_MSB:OM_KEY_ADDR_LSB]
  ) && kin_tag_s0 == $past(
      s_key_tdata[OM_KEY_TAG_MSB:OM_KEY_TAG_LSB]
  ) && kin_vrf_s0 == $past(
      s_key_tdata[OM_KEY_VRF_MSB:OM_KEY_VRF_LSB]
  ) && kin_family_s0 == $past(
      s_key_tdata[OM_KEY_FAMILY_BIT]
  ) && kin_urpf_s0 == $past(
      s_key_tdata[OM_KEY_URPF_BIT]
  ) && kin_hash_s0 == $past(
      s_key_tdata[OM_KEY_HASH_MSB:OM_KEY_HASH_LSB]
  ))
  else
    $error(
        "stage 0 key, source, tag, VRF, family, uRPF flag or flow hash differs from the key transferred"
    );

  // the source bits are read for a key with uRPF or classification
  a_stage0_source :
  assert property (admit && (s_key_tdata[OM_KEY_URPF_BIT] || s_key_tdata[OM_KEY_CLASSIFY_BIT]) |=>
                   kin_src_addr_s0 == $past(
      s_key_tdata[OM_KEY_SOURCE_MSB:OM_KEY_SOURCE_LSB]
  ))
  else $error("stage 0 source differs from the key transferred");

  a_stage0_classify :
  assert property (admit |=> kin_classify_s0 == $past(s_key_tdata[OM_KEY_CLASSIFY_BIT]))
  else $error("stage 0 classify flag differs from the key transferred");

  // the flow hash of a destination half reaches stage 1; a source half's is not used
  a_stage1_hash :
  assert property (kin_valid_s0 && !kin_source_s0 |=> kin_hash_s1 == $past(kin_hash_s0))
  else $error("stage 1 flow hash differs from the key's");

  a_stage0_one_kind :
  assert property (!(kin_valid_s0 && (kin_tok_mask_s0 != '0)))
  else $error("lookup and token share stage 0");

  a_stage1_follows :
  assert property (1'b1 |=> kin_valid_s1 == $past(
      kin_valid_s0
  ) && kin_tok_mask_s1 == $past(
      kin_tok_mask_s0
  ))
  else $error("stage 1 differs from stage 0 of the previous cycle");

  a_stage1_flags :
  assert property (kin_urpf_s1 == s1_urpf && kin_source_s1 == s1_source && kin_allow_default_s1 == s1_allow)
  else
    $error(
        "stage 1 flags uRPF %0b source %0b allow %0b, expected %0b %0b %0b",
        kin_urpf_s1,
        kin_source_s1,
        kin_allow_default_s1,
        s1_urpf,
        s1_source,
        s1_allow
    );

  // Classification context of stage 1, from the key port alone: the request of a destination half,
  // with the enable of the cycle after the transfer, and the key's normalized source and five-tuple.
  logic         cls_req_s0;
  logic         cls_family_s0;
  logic [  5:0] cls_number_s0;
  logic [127:0] cls_src_s0;
  logic [  7:0] cls_proto_s0;
  logic [ 15:0] cls_sport_s0;
  logic [ 15:0] cls_dport_s0;
  logic         cls_expect_s1;
  logic [  5:0] cls_number_s1;
  logic [127:0] cls_src_s1;
  logic [  7:0] cls_proto_s1;
  logic [ 15:0] cls_sport_s1;
  logic [ 15:0] cls_dport_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_req_s0 <= 1'b0;
      cls_expect_s1 <= 1'b0;
    end else begin
      cls_req_s0 <= admit && s_key_tdata[OM_KEY_CLASSIFY_BIT];
      cls_expect_s1 <= cls_req_s0 && kin_acl_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      cls_family_s0 <= s_key_tdata[OM_KEY_FAMILY_BIT];
      cls_number_s0 <= s_key_tdata[OM_KEY_ACL_MSB:OM_KEY_ACL_LSB];
      cls_src_s0 <= s_key_tdata[OM_KEY_SOURCE_MSB:OM_KEY_SOURCE_LSB];
      cls_proto_s0 <= s_key_tdata[OM_KEY_PROTO_MSB:OM_KEY_PROTO_LSB];
      cls_sport_s0 <= s_key_tdata[OM_KEY_SPORT_MSB:OM_KEY_SPORT_LSB];
      cls_dport_s0 <= s_key_tdata[OM_KEY_DPORT_MSB:OM_KEY_DPORT_LSB];
    end
    cls_number_s1 <= cls_number_s0;
    cls_src_s1 <= (cls_family_s0 == OM_FAMILY_IPV4) ? {cls_src_s0[31:0], 96'd0} : cls_src_s0;
    cls_proto_s1 <= cls_proto_s0;
    cls_sport_s1 <= cls_sport_s0;
    cls_dport_s1 <= cls_dport_s0;
  end

  a_classify_request :
  assert property (kin_classify_s1 == cls_expect_s1)
  else $error("stage 1 classify request %0b, expected %0b", kin_classify_s1, cls_expect_s1);

  a_classify_destination_half :
  assert property (kin_classify_s1 |-> kin_valid_s1 && !kin_source_s1 && kin_tok_mask_s1 == '0)
  else $error("classify request outside a key's destination half");

  a_classify_context :
  assert property (kin_classify_s1 |-> kin_acl_number_s1 == cls_number_s1 && kin_acl_src_s1 == cls_src_s1 &&
                   kin_acl_proto_s1 == cls_proto_s1 && kin_acl_sport_s1 == cls_sport_s1 &&
                   kin_acl_dport_s1 == cls_dport_s1)
  else $error("stage 1 classification context differs from the key transferred");

  // stall causes, in order of precedence: second slot, disabled, credit, bubble
  a_stall_second :
  assert property (kin_stall_second == (s_key_tvalid && second))
  else $error("second-slot stall disagrees with the pair accepted in the previous cycle");

  a_stall_disabled :
  assert property (kin_stall_disabled == (s_key_tvalid && !s_key_tready && !second && !enabled_q))
  else $error("disabled stall disagrees with the enables of the previous cycle");

  a_stall_credit :
  assert property (kin_stall_credit == (s_key_tvalid && !s_key_tready && !second && enabled_q && credits == 8'd0))
  else $error("credit stall disagrees with %0d credits free", credits);

  a_stall_bubble :
  assert property (kin_stall_bubble == (s_key_tvalid && !s_key_tready && !second && enabled_q && credits != 8'd0))
  else $error("bubble stall disagrees with the other causes");

  a_stall_when_closed :
  assert property ((s_key_tvalid && !s_key_tready) ==
                   (kin_stall_second || kin_stall_credit || kin_stall_bubble || kin_stall_disabled))
  else $error("stall strobes disagree with the handshake");

  a_stall_one_cause :
  assert property ($onehot0(
      {kin_stall_second, kin_stall_credit, kin_stall_bubble, kin_stall_disabled}
  ))
  else $error("more than one stall cause");

  a_busy :
  assert property (kin_busy == (second || kin_valid_s0 || kin_valid_s1 || (kin_tok_mask_s0 != '0) ||
                                (kin_tok_mask_s1 != '0)))
  else $error("busy disagrees with the second slot and stages 0 and 1");

  a_known :
  assert property (!$isunknown(
      {
        s_key_tready,
        kin_tok_ready,
        kin_second_q,
        kin_valid_s0,
        kin_source_s0,
        kin_valid_s1,
        kin_tok_mask_s0,
        kin_tok_mask_s1,
        kin_urpf_s1,
        kin_source_s1,
        kin_allow_default_s1,
        kin_classify_s1,
        kin_stall_second,
        kin_stall_credit,
        kin_stall_bubble,
        kin_stall_disabled
      }
  ))
  else $error("intake control unknown");

  a_inputs_known :
  assert property (!$isunknown(
      {
        s_key_tvalid,
        kin_lookup_en,
        kin_acl_enable,
        kin_init_done,
        kin_write_waiting,
        kin_tok_valid,
        kin_credit_return,
        kin_bubble_limit
      }
  ))
  else $error("intake control input unknown");

  a_urpf_known :
  assert property (s_key_tvalid |-> !$isunknown(s_key_tdata[OM_KEY_URPF_BIT]))
  else $error("uRPF bit unknown on an offered key");

  a_classify_known :
  assert property (s_key_tvalid |-> !$isunknown(s_key_tdata[OM_KEY_CLASSIFY_BIT]))
  else $error("classify bit unknown on an offered key");

  // closed in reset
  // from the second clock edge on: a random start state has no falling reset edge, so the
  // asynchronous reset takes hold in simulation only at the first clock edge
  a_closed_in_reset :
  assert property (disable iff (1'b0) !rst_n && edge_seen |-> !s_key_tready && !kin_second_q && !kin_valid_s0 &&
                   !kin_valid_s1)
  else $error("key port open, second half pending or stage valid in reset");

endmodule

bind om_kin om_kin_sva u_om_kin_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_key_tvalid        (s_key_tvalid),
    .s_key_tready        (s_key_tready),
    .s_key_tdata         (s_key_tdata),
    .kin_lookup_en       (kin_lookup_en),
    .kin_acl_enable      (kin_acl_enable),
    .kin_init_done       (kin_init_done),
    .kin_bubble_limit    (kin_bubble_limit),
    .kin_write_waiting   (kin_write_waiting),
    .kin_tok_valid       (kin_tok_valid),
    .kin_tok_mask        (kin_tok_mask),
    .kin_tok_ready       (kin_tok_ready),
    .kin_credit_return   (kin_credit_return),
    .kin_second_q        (kin_second_q),
    .kin_valid_s0        (kin_valid_s0),
    .kin_source_s0       (kin_source_s0),
    .kin_tok_mask_s0     (kin_tok_mask_s0),
    .kin_addr_s0         (kin_addr_s0),
    .kin_src_addr_s0     (kin_src_addr_s0),
    .kin_tag_s0          (kin_tag_s0),
    .kin_hash_s0         (kin_hash_s0),
    .kin_vrf_s0          (kin_vrf_s0),
    .kin_family_s0       (kin_family_s0),
    .kin_urpf_s0         (kin_urpf_s0),
    .kin_allow_default_s0(kin_allow_default_s0),
    .kin_classify_s0     (kin_classify_s0),
    .kin_valid_s1        (kin_valid_s1),
    .kin_hash_s1         (kin_hash_s1),
    .kin_tok_mask_s1     (kin_tok_mask_s1),
    .kin_urpf_s1         (kin_urpf_s1),
    .kin_source_s1       (kin_source_s1),
    .kin_allow_default_s1(kin_allow_default_s1),
    .kin_classify_s1     (kin_classify_s1),
    .kin_acl_number_s1   (kin_acl_number_s1),
    .kin_acl_src_s1      (kin_acl_src_s1),
    .kin_acl_proto_s1    (kin_acl_proto_s1),
    .kin_acl_sport_s1    (kin_acl_sport_s1),
    .kin_acl_dport_s1    (kin_acl_dport_s1),
    .kin_credits_q       (kin_credits_q),
    .kin_stall_second    (kin_stall_second),
    .kin_stall_credit    (kin_stall_credit),
    .kin_stall_bubble    (kin_stall_bubble),
    .kin_stall_disabled  (kin_stall_disabled),
    .kin_busy            (kin_busy)
);
