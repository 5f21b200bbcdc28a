module om_dir_sva #(
    parameter RECORD_BITS = 14,
    parameter BUCKET_BITS = 12
) (
    input logic         clk,
    input logic         rst_n,
    input logic         dir_init_done,
    input logic         dir_valid_s1,
    input logic         dir_valid_s2,
    input logic         dir_valid_s5,
    input logic         dir_tok_flip_s2,
    input logic         dir_tok_record_s5,
    input logic         dir_head_valid_q,
    input logic         dir_rec_wr_valid,
    input logic         dir_rec_wr_ready,
    input logic [ 13:0] dir_rec_wr_slot,
    input logic [191:0] dir_rec_wr_data,
    input logic         dir_flip_wr_valid,
    input logic         dir_flip_wr_ready,
    input logic [ 11:0] dir_flip_wr_bucket,
    input logic [ 13:0] dir_flip_wr_d0,
    input logic [ 13:0] dir_flip_wr_d1,
    input logic         dir_flip_wr_last,
    input logic         dir_flip_staged,
    input logic         dir_flip_busy,
    input logic [  5:0] dir_flip_count,
    input logic         dir_active_bank,
    input logic         dir_hit_s8,
    input logic         dir_poison_s8,
    input logic         dir_def_valid_s8,
    input logic [ 91:0] dir_roots_s8,
    input logic [  1:0] dir_err_valid,
    input logic         dir_running_q,
    input logic         dir_commit_full,
    input logic         dir_commit_write,
    input logic         dir_dscrub_grant,
    input logic         dir_dscrub_write,
    input logic         dir_rscrub_req,
    input logic         dir_rscrub_grant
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
  a_record_token_has_commit :
  assert property (dir_tok_record_s5 |-> dir_head_valid_q)
  else $error("record token with an empty commit queue");

  a_record_token_slot_free :
  assert property (dir_tok_record_s5 |-> !dir_valid_s5)
  else $error("record token shares stage 5 with a lookup");

  a_flip_token_slot_free :
  assert property (dir_tok_flip_s2 |-> !dir_valid_s2)
  else $error("flip token shares stage 2 with a lookup");

  a_flip_token_staged :
  assert property (dir_tok_flip_s2 |-> dir_flip_staged)
  else $error("flip token before the flip is staged");

  a_no_traffic_in_sweep :
  assert property ((dir_valid_s1 || dir_tok_flip_s2 || dir_tok_record_s5) |-> dir_init_done)
  else $error("lookup or token during the clearing sweep");

  // bank select moves only on a flip token
  a_bank_toggle_by_token :
  assert property ((dir_active_bank != $past(dir_active_bank)) |-> $past(dir_tok_flip_s2))
  else $error("active bank changed without a flip token");

  // write handshakes hold until taken
  a_record_write_held :
  assert property (dir_rec_wr_valid && !dir_rec_wr_ready |=> dir_rec_wr_valid && $stable(
      dir_rec_wr_slot
  ) && $stable(
      dir_rec_wr_data
  ))
  else $error("record commit dropped or changed while stalled");

  a_flip_write_held :
  assert property (dir_flip_wr_valid && !dir_flip_wr_ready |=> dir_flip_wr_valid && $stable(
      dir_flip_wr_bucket
  ) && $stable(
      dir_flip_wr_d0
  ) && $stable(
      dir_flip_wr_d1
  ) && $stable(
      dir_flip_wr_last
  ))
  else $error("flip entry dropped or changed while stalled");

  a_flip_entry_limit :
  assert property (dir_flip_wr_valid && dir_flip_wr_ready |->
      (dir_flip_count < OM_FLIP_MAX_ENTRIES) &&
      (dir_flip_wr_last || (dir_flip_count < OM_FLIP_MAX_ENTRIES - 1)))
  else $error("flip longer than the entry limit");

  a_flip_bucket_range :
  assert property (dir_flip_wr_valid |-> ((dir_flip_wr_bucket >> BUCKET_BITS) == 0))
  else $error("flip bucket beyond the geometry");

  a_record_slot_range :
  assert property (dir_rec_wr_valid |-> ((dir_rec_wr_slot >> RECORD_BITS) == 0))
  else $error("record slot beyond the geometry");

  // flip state
  a_staged_is_busy :
  assert property (dir_flip_staged |-> dir_flip_busy && !dir_flip_wr_ready)
  else $error("staged flip not busy or still taking entries");

  a_busy_after_entry :
  assert property (dir_flip_wr_valid && dir_flip_wr_ready |=> dir_flip_busy)
  else $error("flip entry taken without busy");

  a_copy_bounded :
  assert property (dir_tok_flip_s2 |-> ##[1:OM_FLIP_MAX_ENTRIES+4] !dir_flip_busy)
  else $error("flip copy did not finish in time");

  // scrubber accesses only in slots that lookups and commits leave free
  a_record_scrub_slot :
  assert property (dir_rscrub_grant |-> !dir_valid_s5 && !dir_commit_write)
  else $error("record scrub access beside a lookup or commit");

  // A waiting record scrub access lets OM_SCRUB_AGE commits take its free cycles, then the record
  // write port stays closed until the access is made, so at most the 9 commits already held in
  // the queue and its head register pass it after that. An access that stops being due, because
  // scrubbing was turned off, starts the count again.
  localparam RECORD_COMMITS_HELD = 9;

  logic [7:0] rscrub_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rscrub_passed <= '0;
    else if (dir_rscrub_grant || !dir_rscrub_req) rscrub_passed <= '0;
    else if (dir_rscrub_req && !dir_valid_s5 && dir_commit_write && rscrub_passed != 8'hff)
      rscrub_passed <= rscrub_passed + 8'd1;
  end

  a_record_port_held_when_aged :
  assert property (rscrub_passed >= 8'(OM_SCRUB_AGE) && dir_rscrub_req |-> !dir_rec_wr_ready)
  else $error("record write taken while an aged scrub access waits");

  a_record_port_open_without_scrub :
  assert property (dir_running_q && !dir_commit_full && !dir_rscrub_req |-> dir_rec_wr_ready)
  else $error("record port closed with room in the queue and no scrub access waiting");

  a_record_scrub_passed_bounded :
  assert property (rscrub_passed <= 8'(OM_SCRUB_AGE + RECORD_COMMITS_HELD))
  else $error("record scrub access passed over by more commits than the queue held");

  c_record_scrub_aged :
  cover property (rscrub_passed >= 8'(OM_SCRUB_AGE) && dir_rscrub_grant);

  a_disp_scrub_read_slot :
  assert property (dir_dscrub_grant && !dir_dscrub_write |-> !dir_valid_s2)
  else $error("displacement scrub read beside a lookup");

  // results
  a_hit_not_poison :
  assert property (!(dir_hit_s8 && dir_poison_s8))
  else $error("hit and poison together");

  a_default_needs_hit :
  assert property (dir_def_valid_s8 |-> dir_hit_s8)
  else $error("bin default without a bin hit");

  a_roots_empty_on_miss :
  assert property (!dir_hit_s8 |-> (dir_roots_s8 == '0))
  else $error("roots not empty on a miss or poison");

  a_outputs_known :
  assert property (!$isunknown(
      {
        dir_hit_s8,
        dir_poison_s8,
        dir_def_valid_s8,
        dir_err_valid,
        dir_flip_wr_ready,
        dir_rec_wr_ready,
        dir_flip_staged,
        dir_flip_busy,
        dir_init_done
      }
  ))
  else $error("control output unknown");

endmodule

bind om_dir om_dir_sva #(
    .RECORD_BITS(RECORD_BITS),
    .BUCKET_BITS(BUCKET_BITS)
) u_om_dir_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .dir_init_done     (dir_init_done),
    .dir_valid_s1      (dir_valid_s1),
    .dir_valid_s2      (dir_valid_s2),
    .dir_valid_s5      (dir_valid_s5),
    .dir_tok_flip_s2   (dir_tok_flip_s2),
    .dir_tok_record_s5 (dir_tok_record_s5),
    .dir_head_valid_q  (dir_head_valid_q),
    .dir_rec_wr_valid  (dir_rec_wr_valid),
    .dir_rec_wr_ready  (dir_rec_wr_ready),
    .dir_rec_wr_slot   (dir_rec_wr_slot),
    .dir_rec_wr_data   (dir_rec_wr_data),
    .dir_flip_wr_valid (dir_flip_wr_valid),
    .dir_flip_wr_ready (dir_flip_wr_ready),
    .dir_flip_wr_bucket(dir_flip_wr_bucket),
    .dir_flip_wr_d0    (dir_flip_wr_d0),
    .dir_flip_wr_d1    (dir_flip_wr_d1),
    .dir_flip_wr_last  (dir_flip_wr_last),
    .dir_flip_staged   (dir_flip_staged),
    .dir_flip_busy     (dir_flip_busy),
    .dir_flip_count    (dir_flip_count),
    .dir_active_bank   (dir_active_bank),
    .dir_hit_s8        (dir_hit_s8),
    .dir_poison_s8     (dir_poison_s8),
    .dir_def_valid_s8  (dir_def_valid_s8),
    .dir_roots_s8      (dir_roots_s8),
    .dir_err_valid     (dir_err_valid),
    .dir_running_q     (dir_running_q),
    .dir_commit_full   (dir_commit_full),
    .dir_commit_write  (dir_commit_write),
    .dir_dscrub_grant  (dir_dscrub_grant),
    .dir_dscrub_write  (dir_dscrub_write),
    .dir_rscrub_req    (dir_rscrub_req),
    .dir_rscrub_grant  (dir_rscrub_grant)
);
