module om_ecmp_sva #(
    parameter GROUP_BITS = 12
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ecmp_init_done,
    input logic        ecmp_lookup_s49,
    input logic [11:0] ecmp_group_s49,
    input logic        ecmp_in_range_s49,
    input logic        ecmp_group_read_s49,
    input logic        ecmp_tok_group_s49,
    input logic        ecmp_tok_member_s52,
    input logic        ecmp_valid_s51,
    input logic        ecmp_in_range_s51,
    input logic        ecmp_grp_single_s51,
    input logic        ecmp_grp_double_s51,
    input logic        ecmp_gscrub_s51,
    input logic        ecmp_gscrub_err_s51,
    input logic        ecmp_grp_lookup_err_s51,
    input logic        ecmp_gscrub_held_q,
    input logic        ecmp_member_read_s51,
    input logic        ecmp_member_read_s52,
    input logic        ecmp_member_read_s54,
    input logic        ecmp_mscrub_s54,
    input logic        ecmp_valid_s54,
    input logic        ecmp_poison_s54,
    input logic        ecmp_empty_s54,
    input logic [19:0] ecmp_member_s54,
    input logic        ecmp_grp_wr_valid,
    input logic        ecmp_grp_wr_ready,
    input logic        ecmp_mbr_wr_valid,
    input logic        ecmp_mbr_wr_ready,
    input logic        ecmp_mbr_wr_commit,
    input logic        ecmp_posted_landed,
    input logic        ecmp_write_waiting,
    input logic [ 1:0] ecmp_scrub_pass,
    input logic [ 1:0] ecmp_err_valid,
    input logic [67:0] ecmp_err_info
);

  `include "om_defs.vh"
  `include "om_regs.vh"

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire in_reset;

  assign in_reset = !rst_n || !reset_seen;

  default disable iff (in_reset);

  localparam GROUP_TO_MEMBER = OM_STAGE_MEMBER_READ - OM_STAGE_GROUP_READ;
  localparam LOOKUP_CYCLES = OM_STAGE_MEMBER_DONE - OM_STAGE_GROUP_READ;

  // Properties that look back in time hold once the pipeline has run that long since reset.
  logic [3:0] settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= '0;
    else if (settled != 4'hf) settled <= settled + 4'd1;
  end

  wire history = settled > 4'(LOOKUP_CYCLES);

  wire [OM_ERR_INFO_BITS-1:0] group_info = ecmp_err_info[OM_ERR_INFO_BITS-1:0];
  wire [OM_ERR_INFO_BITS-1:0] member_info = ecmp_err_info[2*OM_ERR_INFO_BITS-1:OM_ERR_INFO_BITS];

  // traffic only after the clearing sweep, which ends once
  a_no_traffic_in_sweep :
  assert property ((ecmp_lookup_s49 || ecmp_tok_group_s49 || ecmp_tok_member_s52) |->
                   ecmp_init_done)
  else $error("lookup or token during the clearing sweep");

  a_init_done_stays :
  assert property (ecmp_init_done |=> ecmp_init_done)
  else $error("init done fell without a reset");

  // a token owns its slot at both tables
  a_group_token_alone :
  assert property (ecmp_tok_group_s49 |-> !ecmp_lookup_s49)
  else $error("group token beside a lookup");

  a_member_token_alone :
  assert property (ecmp_tok_member_s52 |-> !ecmp_member_read_s52 && (!history || $past(
      !ecmp_lookup_s49, GROUP_TO_MEMBER
  )))
  else $error("member token in the slot of a lookup");

  // Versions. Every lookup reads the member table exactly three cycles after the group table, and
  // each commit writes in its own token's slot at the table's stage, so both tables see the slots
  // in one order. A member commit that lands between a lookup's group read and its member read
  // is then always that of a token ahead of the lookup, whose group commit was written before the
  // lookup's group read, and the lookup reads one version in both tables.
  a_member_read_follows_group_read :
  assert property (history && ecmp_member_read_s52 |-> $past(ecmp_group_read_s49, GROUP_TO_MEMBER))
  else $error("member read without the group read three cycles before");

  a_member_read_decided :
  assert property (history |-> ecmp_member_read_s52 == $past(ecmp_member_read_s51))
  else $error("member read differs from the decision of stage 51");

  a_no_read_past_table :
  assert property (ecmp_lookup_s49 && !ecmp_in_range_s49 |-> !ecmp_group_read_s49)
  else $error("group number past the table read");

  a_range_check :
  assert property (ecmp_in_range_s49 == ((ecmp_group_s49 >> GROUP_BITS) == 0))
  else $error("range check wrong for group %0d", ecmp_group_s49);

  // results, a fixed number of cycles after the group read
  a_result_timing :
  assert property (history |-> ecmp_valid_s54 == $past(ecmp_lookup_s49, LOOKUP_CYCLES))
  else $error("result not five cycles after its lookup");

  a_result_shape :
  assert property (!(ecmp_poison_s54 && ecmp_empty_s54) &&
                   (ecmp_valid_s54 || !(ecmp_poison_s54 || ecmp_empty_s54)) &&
                   ((ecmp_member_s54 == '0) || (ecmp_valid_s54 && !ecmp_poison_s54 && !ecmp_empty_s54)))
  else $error("poison, empty and member disagree");

  a_out_of_range_poisoned :
  assert property (ecmp_lookup_s49 && !ecmp_in_range_s49 |-> ##LOOKUP_CYCLES ecmp_poison_s54)
  else $error("group number past the table not poisoned");

  a_member_read_hit_or_poison :
  assert property (ecmp_member_read_s54 |-> !ecmp_empty_s54)
  else $error("member read for an empty group");

  // Error events. One event per table per cycle, and a lookup's goes first. A scrub read shares
  // its stage only with a lookup that reads no entry, whose format event then goes ahead while the
  // scrubber's waits, and no new scrub read is made until it has gone out.
  a_group_scrub_alone :
  assert property (ecmp_gscrub_s51 |-> !(ecmp_valid_s51 && ecmp_in_range_s51))
  else $error("group scrub result beside a lookup's group read");

  a_group_scrub_event_kept :
  assert property (ecmp_gscrub_err_s51 || ecmp_gscrub_held_q |=>
                   (ecmp_err_valid[0] && group_info[OM_ERRI_SCRUB_BIT] &&
                    !$past(
      ecmp_grp_lookup_err_s51
  )) || ecmp_gscrub_held_q)
  else $error("group scrub event lost");

  a_group_scrub_event_once :
  assert property (ecmp_gscrub_held_q |-> !ecmp_gscrub_s51)
  else $error("new group scrub result while the last one's event waits");

  a_member_scrub_alone :
  assert property (ecmp_mscrub_s54 |-> !ecmp_member_read_s54)
  else $error("member scrub result beside a member read");

  a_format_event :
  assert property (ecmp_valid_s51 && !ecmp_in_range_s51 |=> ecmp_err_valid[0] &&
                   group_info[OM_ERRI_KIND_MSB:OM_ERRI_KIND_LSB] == OM_ERRK_FORMAT &&
                   !group_info[OM_ERRI_SCRUB_BIT])
  else $error("group number past the table not logged as a format error");

  a_group_lookup_event :
  assert property (ecmp_valid_s51 && ecmp_in_range_s51 &&
                   (ecmp_grp_single_s51 || ecmp_grp_double_s51) |=> ecmp_err_valid[0] &&
                   !group_info[OM_ERRI_SCRUB_BIT])
  else $error("group entry error of a lookup not logged");

  a_group_event_source :
  assert property (history && ecmp_err_valid[0] |-> group_info[OM_ERRI_SCRUB_BIT] == $past(
      !ecmp_grp_lookup_err_s51
  ))
  else $error("group event source flag wrong");

  a_member_event_source :
  assert property (history && ecmp_err_valid[1] |-> member_info[OM_ERRI_SCRUB_BIT] == $past(
      !ecmp_member_read_s54
  ))
  else $error("member event source flag wrong");

  a_idle_events_clear :
  assert property ((group_info == '0 || ecmp_err_valid[0]) &&
                   (member_info == '0 || ecmp_err_valid[1]))
  else $error("event fields set without a valid event");

  // write port and waiting flag
  a_mbr_write_held :
  assert property (ecmp_mbr_wr_valid && !ecmp_mbr_wr_ready |=> ecmp_mbr_wr_valid && $stable(
      ecmp_mbr_wr_commit
  ))
  else $error("member write changed from posted to commit or back while stalled");

  a_waiting_with_handshake_done :
  assert property ((ecmp_grp_wr_valid && ecmp_grp_wr_ready) ||
                   (ecmp_mbr_wr_valid && ecmp_mbr_wr_ready) |=> ecmp_write_waiting)
  else $error("write taken but nothing waits");

  a_outputs_known :
  assert property (!$isunknown(
      {
        ecmp_valid_s54,
        ecmp_poison_s54,
        ecmp_empty_s54,
        ecmp_grp_wr_ready,
        ecmp_mbr_wr_ready,
        ecmp_posted_landed,
        ecmp_write_waiting,
        ecmp_scrub_pass,
        ecmp_err_valid,
        ecmp_init_done
      }
  ))
  else $error("control output unknown");

  a_member_known :
  assert property (ecmp_valid_s54 |-> !$isunknown(ecmp_member_s54))
  else $error("member index unknown");

  c_member_commit_between_reads :
  cover property (history && ecmp_tok_member_s52 && $past(ecmp_group_read_s49, 1));

endmodule

bind om_ecmp om_ecmp_sva #(
    .GROUP_BITS(GROUP_BITS)
) u_om_ecmp_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ecmp_init_done         (ecmp_init_done),
    .ecmp_lookup_s49        (ecmp_lookup_s49),
    .ecmp_group_s49         (ecmp_group_s49),
    .ecmp_in_range_s49      (ecmp_in_range_s49),
    .ecmp_group_read_s49    (ecmp_group_read_s49),
    .ecmp_tok_group_s49     (ecmp_tok_group_s49),
    .ecmp_tok_member_s52    (ecmp_tok_member_s52),
    .ecmp_valid_s51         (ecmp_valid_s51),
    .ecmp_in_range_s51      (ecmp_in_range_s51),
    .ecmp_grp_single_s51    (ecmp_grp_single_s51),
    .ecmp_grp_double_s51    (ecmp_grp_double_s51),
    .ecmp_gscrub_s51        (ecmp_gscrub_s51),
    .ecmp_gscrub_err_s51    (ecmp_gscrub_err_s51),
    .ecmp_grp_lookup_err_s51(ecmp_grp_lookup_err_s51),
    .ecmp_gscrub_held_q     (ecmp_gscrub_held_q),
    .ecmp_member_read_s51   (ecmp_member_read_s51),
    .ecmp_member_read_s52   (ecmp_member_read_s52),
    .ecmp_member_read_s54   (ecmp_member_read_s54),
    .ecmp_mscrub_s54        (ecmp_mscrub_s54),
    .ecmp_valid_s54         (ecmp_valid_s54),
    .ecmp_poison_s54        (ecmp_poison_s54),
    .ecmp_empty_s54         (ecmp_empty_s54),
    .ecmp_member_s54        (ecmp_member_s54),
    .ecmp_grp_wr_valid      (ecmp_grp_wr_valid),
    .ecmp_grp_wr_ready      (ecmp_grp_wr_ready),
    .ecmp_mbr_wr_valid      (ecmp_mbr_wr_valid),
    .ecmp_mbr_wr_ready      (ecmp_mbr_wr_ready),
    .ecmp_mbr_wr_commit     (ecmp_mbr_wr_commit),
    .ecmp_posted_landed     (ecmp_posted_landed),
    .ecmp_write_waiting     (ecmp_write_waiting),
    .ecmp_scrub_pass        (ecmp_scrub_pass),
    .ecmp_err_valid         (ecmp_err_valid),
    .ecmp_err_info          (ecmp_err_info)
);
