module om_kin_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_key_tvalid,
    input logic         s_key_tready,
    input logic [159:0] s_key_tdata,
    input logic         kin_lookup_en,
    input logic         kin_init_done,
    input logic [  5:0] kin_bubble_limit,
    input logic         kin_write_waiting,
    input logic         kin_tok_valid,
    input logic [ 20:0] kin_tok_mask,
    input logic         kin_tok_ready,
    input logic         kin_credit_return,
    input logic         kin_valid_s0,
    input logic [ 20:0] kin_tok_mask_s0,
    input logic [127:0] kin_addr_s0,
    input logic [ 15:0] kin_tag_s0,
    input logic [ 11:0] kin_vrf_s0,
    input logic         kin_family_s0,
    input logic         kin_valid_s1,
    input logic [ 20:0] kin_tok_mask_s1,
    input logic [  6:0] kin_credits_q,
    input logic         kin_stall_credit,
    input logic         kin_stall_bubble,
    input logic         kin_stall_disabled,
    input logic         kin_busy
);

  `include "om_defs.vh"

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

  // key bits above the family are ignored
  wire        unused_tdata = &{1'b0, s_key_tdata[OM_KEY_TDATA_BITS-1:OM_KEY_FAMILY_BIT+1]};

  // reference state built from the ports alone
  logic       live_q;
  logic [7:0] credits;
  logic [5:0] run;
  logic       admit;
  logic       token_take;
  logic [5:0] run_after;

  assign admit = s_key_tvalid && s_key_tready;
  assign token_take = kin_tok_valid && kin_tok_ready;
  assign run_after = !admit ? 6'd0 : (run == 6'd63) ? run : run + 6'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      credits <= 8'(OM_RESULT_CREDITS);
      run <= 6'd0;
    end else begin
      live_q <= 1'b1;
      credits <= credits - {7'd0, admit} + {7'd0, kin_credit_return};
      run <= run_after;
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
  assert property (live_q |-> s_key_tready == ($past(
      kin_lookup_en && kin_init_done
  ) && (credits != 8'd0) && !($past(
      kin_write_waiting
  ) && (run >= $past(
      kin_bubble_limit
  )))))
  else $error("s_key_tready disagrees with enable, credits %0d and run %0d", credits, run);

  // result credits
  a_admit_needs_credit :
  assert property (admit |-> credits != 8'd0)
  else $error("key admitted with no free result credit");

  a_credit_return_bound :
  assert property (kin_credit_return |-> credits - {7'd0, admit} < 8'(OM_RESULT_CREDITS))
  else $error("credit returned with all %0d credits free", OM_RESULT_CREDITS);

  a_credit_count :
  assert property (kin_credits_q == credits[6:0] && credits <= 8'(OM_RESULT_CREDITS))
  else $error("credit register %0d, expected %0d", kin_credits_q, credits);

  // forced bubble after BUBBLE admissions while writes wait
  a_bubble_limit_legal :
  assert property (kin_bubble_limit != 6'd0)
  else $error("bubble limit 0");

  a_bubble_forced :
  assert property (admit && kin_write_waiting && (run_after >= kin_bubble_limit) |=> !s_key_tready)
  else $error("no bubble after %0d consecutive admissions with a write waiting", run_after);

  a_bubble_not_early :
  assert property (live_q && !s_key_tready && $past(
      kin_lookup_en && kin_init_done
  ) && (credits != 8'd0) |-> $past(
      kin_write_waiting
  ) && (run >= $past(
      kin_bubble_limit
  )))
  else $error("key port closed after only %0d admissions", run);

  // tokens use the slots that keys leave
  a_token_ready_in_gap :
  assert property (kin_tok_ready == !admit)
  else $error("token slot offered beside an admission, or withheld from a gap");

  a_token_not_empty :
  assert property (kin_tok_valid |-> kin_tok_mask != '0)
  else $error("token with an empty group offered");

  a_token_to_stage0 :
  assert property (1'b1 |=> kin_tok_mask_s0 == ($past(token_take) ? $past(kin_tok_mask) : '0))
  else $error("stage 0 token differs from the token taken");

  // stage 0 and stage 1
  a_stage0_is_admission :
  assert property (1'b1 |=> kin_valid_s0 == $past(admit))
  else $error("stage 0 valid differs from the previous admission");

  a_stage0_key :
  assert property (admit |=> kin_addr_s0 == $past(
      s_key_tdata[OM_KEY_ADDR_MSB:OM_KEY_ADDR_LSB]
  ) && kin_tag_s0 == $past(
      s_key_tdata[OM_KEY_TAG_MSB:OM_KEY_TAG_LSB]
  ) && kin_vrf_s0 == $past(
      s_key_tdata[OM_KEY_VRF_MSB:OM_KEY_VRF_LSB]
  ) && kin_family_s0 == $past(
      s_key_tdata[OM_KEY_FAMILY_BIT]
  ))
  else $error("stage 0 key, tag, VRF or family differs from the key transferred");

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

  // stall causes
  a_stall_when_closed :
  assert property ((s_key_tvalid && !s_key_tready) == (kin_stall_credit || kin_stall_bubble || kin_stall_disabled))
  else $error("stall strobes disagree with the handshake");

  a_stall_one_cause :
  assert property ($onehot0({kin_stall_credit, kin_stall_bubble, kin_stall_disabled}))
  else $error("more than one stall cause");

  a_stall_credit_cause :
  assert property (kin_stall_credit |-> credits == 8'd0)
  else $error("credit stall with %0d credits free", credits);

  a_busy :
  assert property (kin_busy == (kin_valid_s0 || kin_valid_s1 || (kin_tok_mask_s0 != '0) ||
                                (kin_tok_mask_s1 != '0)))
  else $error("busy disagrees with stages 0 and 1");

  a_known :
  assert property (!$isunknown(
      {s_key_tready, kin_tok_ready, kin_valid_s0, kin_valid_s1, kin_tok_mask_s0, kin_tok_mask_s1}
  ))
  else $error("intake control unknown");

  a_inputs_known :
  assert property (!$isunknown(
      {
        s_key_tvalid,
        kin_lookup_en,
        kin_init_done,
        kin_write_waiting,
        kin_tok_valid,
        kin_credit_return
      }
  ))
  else $error("intake control input unknown");

  // closed in reset
  // from the second clock edge on: a random start state has no falling reset edge, so the
  // asynchronous reset takes hold in simulation only at the first clock edge
  a_closed_in_reset :
  assert property (disable iff (1'b0) !rst_n && edge_seen |-> !s_key_tready && !kin_valid_s0 && !kin_valid_s1)
  else $error("key port open or stage valid in reset");

endmodule

bind om_kin om_kin_sva u_om_kin_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_key_tvalid      (s_key_tvalid),
    .s_key_tready      (s_key_tready),
    .s_key_tdata       (s_key_tdata),
    .kin_lookup_en     (kin_lookup_en),
    .kin_init_done     (kin_init_done),
    .kin_bubble_limit  (kin_bubble_limit),
    .kin_write_waiting (kin_write_waiting),
    .kin_tok_valid     (kin_tok_valid),
    .kin_tok_mask      (kin_tok_mask),
    .kin_tok_ready     (kin_tok_ready),
    .kin_credit_return (kin_credit_return),
    .kin_valid_s0      (kin_valid_s0),
    .kin_tok_mask_s0   (kin_tok_mask_s0),
    .kin_addr_s0       (kin_addr_s0),
    .kin_tag_s0        (kin_tag_s0),
    .kin_vrf_s0        (kin_vrf_s0),
    .kin_family_s0     (kin_family_s0),
    .kin_valid_s1      (kin_valid_s1),
    .kin_tok_mask_s1   (kin_tok_mask_s1),
    .kin_credits_q     (kin_credits_q),
    .kin_stall_credit  (kin_stall_credit),
    .kin_stall_bubble  (kin_stall_bubble),
    .kin_stall_disabled(kin_stall_disabled),
    .kin_busy          (kin_busy)
);
