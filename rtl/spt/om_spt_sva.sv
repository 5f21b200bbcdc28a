module om_spt_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        spt_init_done,
    input logic        spt_valid_s1,
    input logic        spt_valid_s5,
    input logic        spt_tok_spt_s5,
    input logic        spt_tok_vdef_s5,
    input logic        spt_running_q,
    input logic        spt_commit_full,
    input logic        spt_commit_empty,
    input logic        spt_head_table,
    input logic        spt_wr_valid,
    input logic        spt_wr_ready,
    input logic        spt_wr_table,
    input logic [12:0] spt_wr_index,
    input logic [63:0] spt_wr_data,
    input logic        spt_hit_s8,
    input logic [ 7:0] spt_len_s8,
    input logic        spt_vdef_valid_s8,
    input logic        spt_vdef_poison_s8,
    input logic        spt_err_valid,
    input logic        spt_vdef_write,
    input logic        spt_scrub_req,
    input logic        spt_scrub_grant
);

  `include "om_defs.vh"
  `include "om_cmd.vh"

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire in_reset;

  assign in_reset = !rst_n || !reset_seen;

  default disable iff (in_reset);

  // tokens
  a_token_has_commit :
  assert property ((spt_tok_spt_s5 || spt_tok_vdef_s5) |-> !spt_commit_empty)
  else $error("commit token with an empty queue");

  a_token_kind :
  assert property ((spt_tok_spt_s5 && !spt_commit_empty |-> spt_head_table == OM_ENTW_TABLE_SPT) and
      (spt_tok_vdef_s5 && !spt_commit_empty |-> spt_head_table == OM_ENTW_TABLE_VDEF))
  else $error("token kind differs from the queue head");

  a_one_token :
  assert property (!(spt_tok_spt_s5 && spt_tok_vdef_s5))
  else $error("two tokens in one slot");

  a_token_slot_free :
  assert property ((spt_tok_spt_s5 || spt_tok_vdef_s5) |-> !spt_valid_s5)
  else $error("token shares stage 5 with a lookup");

  a_no_traffic_in_sweep :
  assert property ((spt_valid_s1 || spt_tok_spt_s5 || spt_tok_vdef_s5) |-> spt_init_done)
  else $error("lookup or token during the clearing sweep");

  // commit port
  a_write_held :
  assert property (spt_wr_valid && !spt_wr_ready |=> spt_wr_valid && $stable(
      spt_wr_table
  ) && $stable(
      spt_wr_index
  ) && $stable(
      spt_wr_data
  ))
  else $error("commit dropped or changed while stalled");

  a_entry_legal :
  assert property (spt_wr_valid && (spt_wr_table == OM_ENTW_TABLE_SPT) |->
      (spt_wr_index < OM_SPT_ENTRIES) &&
      (!spt_wr_data[OM_SPT_VALID_BIT] ||
       ((spt_wr_data[OM_SPT_LEN_MSB:OM_SPT_LEN_LSB] != 0) &&
        (spt_wr_data[OM_SPT_LEN_MSB:OM_SPT_LEN_LSB] <= OM_SPT_LEN_MAX))))
  else $error("short-prefix commit out of range");

  // scrubber accesses only in slots that lookups and commits leave free
  a_scrub_slot :
  assert property (spt_scrub_grant |-> !spt_valid_s5 && !spt_vdef_write)
  else $error("scrub access beside a lookup or commit");

  // A waiting scrub access lets OM_SCRUB_AGE VRF-default commits take its free cycles, then the
  // write port stays closed until the access is made, so at most the 8 entries already queued
  // pass it after that. An access that stops being due, because scrubbing was turned off, starts
  // the count again.
  localparam ENTRIES_HELD = 8;

  logic [7:0] scrub_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_passed <= '0;
    else if (spt_scrub_grant || !spt_scrub_req) scrub_passed <= '0;
    else if (spt_scrub_req && !spt_valid_s5 && spt_vdef_write && scrub_passed != 8'hff)
      scrub_passed <= scrub_passed + 8'd1;
  end

  a_port_held_when_aged :
  assert property (scrub_passed >= 8'(OM_SCRUB_AGE) && spt_scrub_req |-> !spt_wr_ready)
  else $error("entry write taken while an aged scrub access waits");

  a_port_open_without_scrub :
  assert property (spt_running_q && !spt_commit_full && !spt_scrub_req |-> spt_wr_ready)
  else $error("write port closed with room in the queue and no scrub access waiting");

  a_scrub_passed_bounded :
  assert property (scrub_passed <= 8'(OM_SCRUB_AGE + ENTRIES_HELD))
  else $error("scrub access passed over by more commits than the queue held");

  c_scrub_aged :
  cover property (scrub_passed >= 8'(OM_SCRUB_AGE) && spt_scrub_grant);

  // results
  a_len_with_hit :
  assert property (spt_hit_s8 == (spt_len_s8 != 0) && spt_len_s8 <= OM_SPT_LEN_MAX)
  else $error("short-prefix length and hit disagree");

  a_vdef_not_poison :
  assert property (!(spt_vdef_valid_s8 && spt_vdef_poison_s8))
  else $error("VRF default valid and poisoned together");

  a_outputs_known :
  assert property (!$isunknown(
      {
        spt_hit_s8,
        spt_vdef_valid_s8,
        spt_vdef_poison_s8,
        spt_err_valid,
        spt_wr_ready,
        spt_init_done
      }
  ))
  else $error("control output unknown");

endmodule

bind om_spt om_spt_sva u_om_spt_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .spt_init_done     (spt_init_done),
    .spt_valid_s1      (spt_valid_s1),
    .spt_valid_s5      (spt_valid_s5),
    .spt_tok_spt_s5    (spt_tok_spt_s5),
    .spt_tok_vdef_s5   (spt_tok_vdef_s5),
    .spt_running_q     (spt_running_q),
    .spt_commit_full   (spt_commit_full),
    .spt_commit_empty  (spt_commit_empty),
    .spt_head_table    (spt_head_table),
    .spt_wr_valid      (spt_wr_valid),
    .spt_wr_ready      (spt_wr_ready),
    .spt_wr_table      (spt_wr_table),
    .spt_wr_index      (spt_wr_index),
    .spt_wr_data       (spt_wr_data),
    .spt_hit_s8        (spt_hit_s8),
    .spt_len_s8        (spt_len_s8),
    .spt_vdef_valid_s8 (spt_vdef_valid_s8),
    .spt_vdef_poison_s8(spt_vdef_poison_s8),
    .spt_err_valid     (spt_err_valid),
    .spt_vdef_write    (spt_vdef_write),
    .spt_scrub_req     (spt_scrub_req),
    .spt_scrub_grant   (spt_scrub_grant)
);
