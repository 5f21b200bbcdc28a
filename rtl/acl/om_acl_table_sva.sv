module om_acl_table_sva #(
    parameter BANK_BITS         = 0,
    parameter ROW_BITS          = 8,
    parameter CODEWORDS         = 4,
    parameter POSTED            = 1,
    parameter COMMIT_DEPTH_BITS = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   table_running_q,
    input logic                                   table_sweep_en,
    input logic [                   ROW_BITS-1:0] table_sweep_row,
    input logic [             (1<<BANK_BITS)-1:0] table_read,
    input logic [                   ROW_BITS-1:0] table_read_row,
    input logic                                   table_tok,
    input logic                                   table_wr_valid,
    input logic                                   table_wr_ready,
    input logic                                   table_wr_commit,
    input logic [         ROW_BITS+BANK_BITS-1:0] table_wr_addr,
    input logic [               CODEWORDS*64-1:0] table_wr_data,
    input logic                                   table_posted_landed,
    input logic                                   table_commit_empty,
    input logic                                   table_commit_write,
    input logic [         ROW_BITS+BANK_BITS-1:0] table_commit_addr,
    input logic [               CODEWORDS*64-1:0] table_commit_data,
    input logic [               CODEWORDS*72-1:0] table_commit_code,
    input logic [             (1<<BANK_BITS)-1:0] table_commit_here,
    input logic                                   table_posted_valid,
    input logic                                   table_posted_land,
    input logic [             (1<<BANK_BITS)-1:0] table_posted_bank_land,
    input logic [         ROW_BITS+BANK_BITS-1:0] table_posted_addr,
    input logic [               CODEWORDS*64-1:0] table_posted_data,
    input logic [               CODEWORDS*72-1:0] table_posted_code,
    input logic                                   table_scrub_req,
    input logic                                   table_scrub_write,
    input logic                                   table_scrub_take,
    input logic                                   table_scrub_grant,
    input logic [             (1<<BANK_BITS)-1:0] table_scrub_bank_grant,
    input logic [         ROW_BITS+BANK_BITS-1:0] table_scrub_req_addr,
    input logic                                   table_scrub_chosen_q,
    input logic                                   table_scrub_chosen_write_q,
    input logic [             (1<<BANK_BITS)-1:0] table_scrub_chosen_bank_q,
    input logic [             (1<<BANK_BITS)-1:0] table_scrub_write_bank_q,
    input logic [             (1<<BANK_BITS)-1:0] table_scrub_ready_bank_q,
    input logic [             (1<<BANK_BITS)-1:0] table_scrub_aged_write_bank_q,
    input logic [             (1<<BANK_BITS)-1:0] table_scrub_aged_read_bank_q,
    input logic [         ROW_BITS+BANK_BITS-1:0] table_scrub_read_addr,
    input logic                                   table_scrub_aged,
    input logic                                   table_scrub_held_q,
    input logic                                   table_scrub_result,
    input logic                                   table_scrub_single,
    input logic                                   table_scrub_double,
    input logic                                   table_scrub_event,
    input logic                                   table_event_busy,
    input logic [             (1<<BANK_BITS)-1:0] table_ram_en,
    input logic [             (1<<BANK_BITS)-1:0] table_ram_we,
    input logic [      (ROW_BITS<<BANK_BITS)-1:0] table_ram_row,
    input logic [((CODEWORDS*72)<<BANK_BITS)-1:0] table_ram_wdata,
    input logic                                   table_waiting
);

  `include "om_defs.vh"
  `include "om_secded.vh"

  `include "om_sva_reset.vh"

  // the checks sample the same reset that clears the flops
  /* verilator lint_off SYNCASYNCNET */
  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire in_reset;

  assign in_reset = !rst_n || !reset_seen;

  default disable iff (in_reset);
  /* verilator lint_on SYNCASYNCNET */

  localparam BANKS = 1 << BANK_BITS;
  localparam FULL_BITS = ROW_BITS + BANK_BITS;
  localparam STORED_BITS = CODEWORDS * 72;
  localparam POSTED_DEPTH = 8;
  localparam COMMIT_DEPTH = 1 << COMMIT_DEPTH_BITS;

  // properties that look back two cycles hold from the third cycle after reset
  logic [1:0] settled_count;
  wire        settled = settled_count == 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_count <= '0;
    else if (!settled) settled_count <= settled_count + 2'd1;
  end

  wire commit_accept = table_wr_valid && table_wr_ready && table_wr_commit;
  wire posted_accept = table_wr_valid && table_wr_ready && !table_wr_commit;
  wire scrub_read = table_scrub_grant && !table_scrub_chosen_write_q;
  wire scrub_write_back = table_scrub_grant && table_scrub_chosen_write_q;

  function automatic int bank_of(input logic [FULL_BITS-1:0] address);
    return int'(address) & ((1 << BANK_BITS) - 1);
  endfunction

  function automatic int row_of(input logic [FULL_BITS-1:0] address);
    return int'(address) >> BANK_BITS;
  endfunction

  // handshakes
  a_no_ready_in_reset :
  assert property (!table_running_q |-> !table_wr_ready)
  else $error("write port ready before the unit runs");

  a_write_held :
  assert property (table_wr_valid && !table_wr_ready |=> table_wr_valid && $stable(
      table_wr_addr
  ) && $stable(
      table_wr_data
  ) && $stable(
      table_wr_commit
  ))
  else $error("write dropped or changed while stalled");

  a_commit_only_table :
  assert property (POSTED != 0 || !table_wr_valid || table_wr_commit)
  else $error("posted write to a table without a posted queue");

  // queue heads leave encoded
  generate
    for (genvar codeword = 0; codeword < CODEWORDS; codeword++) begin : g_code
      wire [71:0] commit_code = table_commit_code[72*codeword+:72];
      wire [71:0] posted_code = table_posted_code[72*codeword+:72];

      a_commit_encoded :
      assert property (!table_commit_empty |->
          commit_code[63:0] == table_commit_data[64*codeword+:64])
      else $error("commit head codeword %0d does not hold the queued data", codeword);

      a_posted_encoded :
      assert property (table_posted_valid |->
          posted_code[63:0] == table_posted_data[64*codeword+:64])
      else $error("posted head codeword %0d does not hold the queued data", codeword);

      for (genvar row = 0; row < 8; row++) begin : g_check
        localparam logic [71:0] ROW_MASK = secded_row_mask(row);

        a_commit_check_bit :
        assert property (!table_commit_empty |-> !(^(commit_code & ROW_MASK)))
        else $error("commit head codeword %0d has a wrong check bit %0d", codeword, row);

        a_posted_check_bit :
        assert property (table_posted_valid |-> !(^(posted_code & ROW_MASK)))
        else $error("posted head codeword %0d has a wrong check bit %0d", codeword, row);
      end
    end
  endgenerate

  // tokens and lookups own their cycles
  a_token_pops_a_commit :
  assert property (table_tok |-> !table_commit_empty)
  else $error("token with an empty commit queue");

  a_commit_in_token_cycle :
  assert property (table_commit_write == table_tok)
  else $error("commit not written in its token's cycle");

  a_token_not_beside_lookup :
  assert property (table_tok |-> table_read == '0)
  else $error("token and lookup in one cycle");

  a_commit_lands :
  assert property (table_commit_here == (table_commit_write ? BANKS'(1) << bank_of(
      table_commit_addr
  ) : '0))
  else
    $error(
        "commit to %0h popped without its bank's write, or a write without a commit",
        table_commit_addr
    );

  a_no_traffic_in_sweep :
  assert property ((table_read != '0 || table_tok) |-> !table_sweep_en)
  else $error("lookup or token during the clearing sweep");

  a_one_posted_landing :
  assert property ($onehot0(
      table_posted_bank_land
  ) && table_posted_land == (table_posted_bank_land != '0))
  else $error("posted word landed in two banks");

  a_one_scrub_access :
  assert property ($onehot0(
      table_scrub_bank_grant
  ) && table_scrub_grant == (table_scrub_bank_grant != '0))
  else $error("scrub access granted in two banks");

  // one access per bank and cycle, and a lookup read is never a write
  generate
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      wire read = table_read[bank];
      wire commit = table_commit_here[bank];
      wire posted = table_posted_bank_land[bank];
      wire scrub = table_scrub_bank_grant[bank];
      wire [ROW_BITS-1:0] address = table_ram_row[ROW_BITS*bank+:ROW_BITS];
      wire [STORED_BITS-1:0] wdata = table_ram_wdata[STORED_BITS*bank+:STORED_BITS];

      a_read_is_read :
      assert property (read |-> table_ram_en[bank] && !table_ram_we[bank] && address == table_read_row)
      else $error("bank %0d: lookup read dropped, moved or turned into a write", bank);

      a_read_alone :
      assert property (read |-> !commit && !posted && !scrub)
      else $error("bank %0d written or scrubbed beside a lookup", bank);

      a_one_writer :
      assert property ($onehot0({table_sweep_en, commit, posted, scrub}))
      else $error("bank %0d: two accesses granted in one cycle", bank);

      a_write_has_writer :
      assert property (table_ram_we[bank] == (table_sweep_en || commit || posted ||
                                              (scrub && table_scrub_chosen_write_q)))
      else $error("bank %0d: write without a writer, or a writer without a write", bank);

      a_enable_has_user :
      assert property (table_ram_en[bank] == (table_ram_we[bank] || read || (scrub && !table_scrub_chosen_write_q)))
      else $error("bank %0d: enable without a reader or writer", bank);

      a_sweep_written :
      assert property (table_sweep_en |-> address == table_sweep_row && wdata == '0)
      else $error("bank %0d: sweep write at the wrong row or with data", bank);

      a_commit_written :
      assert property (commit |-> bank == bank_of(
          table_commit_addr
      ) && int'(address) == row_of(
          table_commit_addr
      ) && wdata == table_commit_code)
      else $error("bank %0d: commit written to the wrong word or with the wrong data", bank);

      a_posted_written :
      assert property (posted |-> bank == bank_of(
          table_posted_addr
      ) && int'(address) == row_of(
          table_posted_addr
      ) && wdata == table_posted_code)
      else $error("bank %0d: posted word written to the wrong word or with the wrong data", bank);

      a_scrub_address :
      assert property (scrub |-> bank == bank_of(
          table_scrub_read_addr
      ) && int'(address) == row_of(
          table_scrub_read_addr
      ))
      else $error("bank %0d: scrub access at the wrong word", bank);

      // A free bank goes to the posted head or to the chosen scrub access, whichever the age
      // picks, and to the head while an aged read waits for its event to go out. A scrub access is
      // chosen in the cycle in which it is requested and can be made from the next.
      a_free_bank_used :
      assert property (!read && !table_sweep_en && !commit && ((table_posted_valid && bank_of(
          table_posted_addr
      ) == bank) || (table_scrub_chosen_q && bank_of(
          table_scrub_read_addr
      ) == bank && (table_scrub_chosen_write_q || !table_scrub_held_q))) |-> posted || scrub)
      else $error("bank %0d left unused while a write waited", bank);
    end
  endgenerate

  a_no_posted_queue :
  assert property (POSTED != 0 || !table_posted_valid)
  else $error("posted word queued in a table without a posted queue");

  // Every accepted posted word is written exactly once. The queue keeps order and loses nothing
  // (its own checker), it is popped only by a landing, and each landing writes the head.
  a_landed_pulse :
  assert property (table_posted_landed == table_posted_land)
  else $error("landed pulse differs from the posted write");

  a_land_has_word :
  assert property (table_posted_land |-> table_posted_valid)
  else $error("posted write without a queued word");

  logic [7:0] posted_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) posted_held <= '0;
    else posted_held <= posted_held + 8'(posted_accept) - 8'(table_posted_land);
  end

  a_posted_count :
  assert property (posted_held <= 8'(POSTED_DEPTH) && (table_posted_valid == (posted_held != 0)))
  else
    $error(
        "%0d posted words accepted and not written, queue valid %b", posted_held, table_posted_valid
    );

  logic [7:0] commits_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commits_held <= '0;
    else commits_held <= commits_held + 8'(commit_accept) - 8'(table_commit_write);
  end

  a_commit_count :
  assert property (commits_held <= 8'(COMMIT_DEPTH) && (table_commit_empty == (commits_held == 0)))
  else
    $error(
        "%0d commits accepted and not written, queue empty %b", commits_held, table_commit_empty
    );

  // Shadows of both queues in acceptance order: each write takes the oldest word accepted and not
  // yet written, so none is lost, duplicated or reordered.
  logic [FULL_BITS-1:0] posted_shadow[POSTED_DEPTH];
  logic [2:0] posted_first;
  logic [2:0] posted_next;
  logic [FULL_BITS-1:0] commit_shadow[COMMIT_DEPTH];
  logic [COMMIT_DEPTH_BITS-1:0] commit_first;
  logic [COMMIT_DEPTH_BITS-1:0] commit_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_first <= '0;
      posted_next  <= '0;
      commit_first <= '0;
      commit_next  <= '0;
    end else begin
      if (posted_accept) begin
        posted_shadow[posted_next] <= table_wr_addr;
        posted_next <= posted_next + 3'd1;
      end
      if (table_posted_land) posted_first <= posted_first + 3'd1;
      if (commit_accept) begin
        commit_shadow[commit_next] <= table_wr_addr;
        commit_next <= commit_next + 1'b1;
      end
      if (table_commit_write) commit_first <= commit_first + 1'b1;
    end
  end

  a_posted_in_order :
  assert property (table_posted_land |-> table_posted_addr == posted_shadow[posted_first])
  else
    $error(
        "posted word %0h written, oldest accepted is %0h",
        table_posted_addr,
        posted_shadow[posted_first]
    );

  a_commit_in_order :
  assert property (table_commit_write |-> table_commit_addr == commit_shadow[commit_first])
  else
    $error(
        "commit to %0h written, oldest accepted is %0h",
        table_commit_addr,
        commit_shadow[commit_first]
    );

  // An aged access takes the posted head's place on its bank, unless it is a read held behind a
  // lookup's event.
  wire scrub_read_held = table_scrub_held_q && !table_scrub_chosen_write_q;

  // a chosen write-back that a write to its word drops
  wire chosen_written = (table_commit_write && table_commit_addr == table_scrub_read_addr) ||
      (table_posted_valid && table_posted_addr == table_scrub_read_addr);
  wire scrub_dropped = table_scrub_chosen_q && table_scrub_chosen_write_q && chosen_written;

  a_posted_not_over_aged :
  assert property (table_posted_land && table_scrub_chosen_q && table_scrub_aged &&
                   !scrub_read_held && !scrub_dropped |-> bank_of(
      table_posted_addr
  ) != bank_of(
      table_scrub_read_addr
  ))
  else $error("posted word landed on the bank of an aged scrub access");

  c_posted_beside_held_aged :
  cover property (table_posted_land && table_scrub_chosen_q && table_scrub_aged &&
                  scrub_read_held && bank_of(
      table_posted_addr
  ) == bank_of(
      table_scrub_read_addr
  ));

  a_scrub_not_over_posted :
  assert property (table_scrub_grant && table_posted_valid && !table_scrub_aged |-> bank_of(
      table_posted_addr
  ) != bank_of(
      table_scrub_read_addr
  ))
  else $error("scrub access took the bank of the posted head");

  // Updates take a waiting access's free cycles OM_SCRUB_AGE times. The port then holds commits
  // back, so at most the commits of a full queue pass it after that. A posted word that lands
  // while an aged read waits for its event takes no cycle that the read could use.
  logic [7:0] scrub_passed;
  wire scrub_bank_taken = (table_posted_bank_land[bank_of(
      table_scrub_read_addr
  )] && !(table_scrub_aged && scrub_read_held)) || table_commit_here[bank_of(
      table_scrub_read_addr
  )];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_passed <= '0;
    else if (table_scrub_grant || !table_scrub_chosen_q || scrub_dropped) scrub_passed <= '0;
    else if (scrub_bank_taken && scrub_passed != 8'hff) scrub_passed <= scrub_passed + 8'd1;
  end

  a_aged_holds_commits :
  assert property (scrub_passed >= 8'(OM_SCRUB_AGE) && table_scrub_chosen_q |-> table_scrub_aged &&
                   (!table_wr_commit || !table_wr_ready))
  else $error("commit taken while an aged scrub access waits");

  a_aged_passed_bounded :
  assert property (scrub_passed <= 8'(OM_SCRUB_AGE + COMMIT_DEPTH))
  else $error("scrub access passed over by %0d updates", scrub_passed);

  // Counted in the free cycles of its bank, a waiting access is made by the one after the
  // OM_SCRUB_AGE updates that age it and the commits that a full queue still holds. A cycle in
  // which its event waits behind a lookup's is not free for a scrub read.
  localparam SCRUB_LIMIT = OM_SCRUB_AGE + COMMIT_DEPTH + 1;

  logic [7:0] scrub_waited;
  wire scrub_bank_free = !table_read[bank_of(
      table_scrub_read_addr
  )] && !table_sweep_en && !scrub_read_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_waited <= '0;
    else if (table_scrub_grant || !table_scrub_chosen_q || scrub_dropped) scrub_waited <= '0;
    else if (scrub_bank_free && scrub_waited != 8'hff) scrub_waited <= scrub_waited + 8'd1;
  end

  a_scrub_made_in_time :
  assert property (table_scrub_chosen_q && !scrub_dropped && scrub_bank_free &&
                   scrub_waited == 8'(SCRUB_LIMIT - 1) |-> table_scrub_grant)
  else $error("scrub access not made in free cycle %0d of its bank", SCRUB_LIMIT);

  a_scrub_waited_bounded :
  assert property (scrub_waited < 8'(SCRUB_LIMIT))
  else $error("scrub access waited %0d free cycles", scrub_waited);

  c_scrub_aged :
  cover property (table_scrub_aged && table_scrub_grant);

  // A write-back never lands on a word written after its read. A posted word to it at the queue
  // head counts as written.
  logic [FULL_BITS-1:0] scrubbed_addr;
  logic scrubbed_stale;

  wire written_now = (table_commit_write && table_commit_addr == scrubbed_addr) ||
      (table_posted_valid && table_posted_addr == scrubbed_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrubbed_addr  <= '0;
      scrubbed_stale <= 1'b0;
    end else if (scrub_read) begin
      scrubbed_addr  <= table_scrub_read_addr;
      scrubbed_stale <= 1'b0;
    end else if (written_now) begin
      scrubbed_stale <= 1'b1;
    end
  end

  a_write_back_fresh :
  assert property (scrub_write_back |->
      table_scrub_read_addr == scrubbed_addr && !scrubbed_stale && !written_now)
  else $error("scrub write-back of word %0h after a write to it", table_scrub_read_addr);

  // A corrected word is owed one write-back, requested until it is made or a write to the word
  // drops it, and no write-back is made without one owed.
  logic write_back_owed;
  wire  scrub_corrected = table_scrub_single && !table_scrub_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_back_owed <= 1'b0;
    else if (table_scrub_result)
      write_back_owed <= scrub_corrected && !scrubbed_stale && !written_now;
    else if (scrub_write_back || written_now) write_back_owed <= 1'b0;
  end

  a_write_back_owed :
  assert property (scrub_write_back |-> write_back_owed)
  else $error("scrub write-back of word %0h without a corrected read", table_scrub_read_addr);

  a_write_back_requested :
  assert property (write_back_owed && !written_now |->
      (table_scrub_req && table_scrub_write) || (table_scrub_chosen_q && table_scrub_chosen_write_q))
  else $error("owed scrub write-back of word %0h not requested", scrubbed_addr);

  a_write_back_only_owed :
  assert property (!write_back_owed |-> !table_scrub_write && !table_scrub_chosen_write_q)
  else $error("scrub write-back requested without a corrected read");

  a_scrub_result_timing :
  assert property (settled |-> table_scrub_result == $past(scrub_read, 2))
  else $error("scrub result not two cycles after its read");

  // a scrub event that meets a lookup's waits, and no scrub read is made meanwhile
  a_held_event_waits :
  assert property (table_scrub_event && table_event_busy |=> table_scrub_held_q && table_scrub_event)
  else $error("scrub event lost behind a lookup event");

  a_no_read_while_held :
  assert property (table_scrub_held_q |-> !scrub_read && !table_scrub_result)
  else $error("scrub read while an event waits");

  // The scrubber's request is chosen at once while nothing is chosen, and the chosen access
  // keeps its word and kind until it is made or dropped.
  a_chosen_at_once :
  assert property (table_scrub_take == (table_scrub_req && !table_scrub_chosen_q))
  else $error("scrub request not chosen while nothing was");

  a_chosen_is_request :
  assert property (table_scrub_take |=> table_scrub_chosen_q && table_scrub_chosen_write_q == $past(
      table_scrub_write
  ) && table_scrub_read_addr == $past(
      table_scrub_req_addr
  ))
  else $error("chosen scrub access differs from the request");

  a_chosen_kept :
  assert property (table_scrub_chosen_q && !table_scrub_grant && !scrub_dropped |=>
                   table_scrub_chosen_q && $stable(
      table_scrub_chosen_write_q
  ) && $stable(
      table_scrub_read_addr
  ))
  else $error("chosen scrub access lost before it was made");

  a_chosen_ends :
  assert property (table_scrub_chosen_q && (table_scrub_grant || scrub_dropped) |=>
                   !table_scrub_chosen_q)
  else $error("chosen scrub access kept after it was made or dropped");

  a_made_when_chosen :
  assert property (table_scrub_grant |-> table_scrub_chosen_q && !scrub_dropped)
  else $error("scrub access made without a chosen one, or after a write dropped it");

  // The banks' copies of the chosen access follow the shared registers in every cycle.
  a_chosen_bank :
  assert property (table_scrub_chosen_bank_q == (table_scrub_chosen_q ? BANKS'(1) << bank_of(
      table_scrub_read_addr
  ) : '0))
  else $error("chosen scrub access not on the bank of its word");

  a_bank_copies :
  assert property (table_scrub_write_bank_q == (table_scrub_chosen_write_q ?
                                                table_scrub_chosen_bank_q : '0) &&
                   table_scrub_ready_bank_q == ((table_scrub_chosen_write_q || !table_scrub_held_q) ?
                                                table_scrub_chosen_bank_q : '0) &&
                   table_scrub_aged_write_bank_q == ((table_scrub_chosen_write_q && table_scrub_aged) ?
                                                     table_scrub_chosen_bank_q : '0) &&
                   table_scrub_aged_read_bank_q == ((!table_scrub_chosen_write_q &&
                                                     !table_scrub_held_q && table_scrub_aged) ?
                                                    table_scrub_chosen_bank_q : '0))
  else $error("a bank's copy of the chosen scrub access differs from the shared registers");

  a_waiting :
  assert property ((!table_commit_empty || table_posted_valid || table_scrub_req ||
                    table_scrub_chosen_q) == table_waiting)
  else $error("waiting flag disagrees with the queues");

  a_controls_known :
  assert property (!$isunknown(
      {table_ram_en, table_ram_we, table_wr_ready, table_posted_landed, table_waiting}
  ))
  else $error("RAM control or handshake unknown");

endmodule

bind om_acl_table om_acl_table_sva #(
    .BANK_BITS        (BANK_BITS),
    .ROW_BITS         (ROW_BITS),
    .CODEWORDS        (CODEWORDS),
    .POSTED           (POSTED),
    .COMMIT_DEPTH_BITS(COMMIT_DEPTH_BITS)
) u_om_acl_table_sva (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .table_running_q              (table_running_q),
    .table_sweep_en               (table_sweep_en),
    .table_sweep_row              (table_sweep_row),
    .table_read                   (table_read),
    .table_read_row               (table_read_row),
    .table_tok                    (table_tok),
    .table_wr_valid               (table_wr_valid),
    .table_wr_ready               (table_wr_ready),
    .table_wr_commit              (table_wr_commit),
    .table_wr_addr                (table_wr_addr),
    .table_wr_data                (table_wr_data),
    .table_posted_landed          (table_posted_landed),
    .table_commit_empty           (table_commit_empty),
    .table_commit_write           (table_commit_write),
    .table_commit_addr            (table_commit_addr),
    .table_commit_data            (table_commit_data),
    .table_commit_code            (table_commit_code),
    .table_commit_here            (table_commit_here),
    .table_posted_valid           (table_posted_valid),
    .table_posted_land            (table_posted_land),
    .table_posted_bank_land       (table_posted_bank_land),
    .table_posted_addr            (table_posted_addr),
    .table_posted_data            (table_posted_data),
    .table_posted_code            (table_posted_code),
    .table_scrub_req              (table_scrub_req),
    .table_scrub_write            (table_scrub_write),
    .table_scrub_take             (table_scrub_take),
    .table_scrub_grant            (table_scrub_grant),
    .table_scrub_bank_grant       (table_scrub_bank_grant),
    .table_scrub_req_addr         (table_scrub_req_addr),
    .table_scrub_chosen_q         (table_scrub_chosen_q),
    .table_scrub_chosen_write_q   (table_scrub_chosen_write_q),
    .table_scrub_chosen_bank_q    (table_scrub_chosen_bank_q),
    .table_scrub_write_bank_q     (table_scrub_write_bank_q),
    .table_scrub_ready_bank_q     (table_scrub_ready_bank_q),
    .table_scrub_aged_write_bank_q(table_scrub_aged_write_bank_q),
    .table_scrub_aged_read_bank_q (table_scrub_aged_read_bank_q),
    .table_scrub_read_addr        (table_scrub_read_addr),
    .table_scrub_aged             (table_scrub_aged),
    .table_scrub_held_q           (table_scrub_held_q),
    .table_scrub_result           (table_scrub_result),
    .table_scrub_single           (table_scrub_single),
    .table_scrub_double           (table_scrub_double),
    .table_scrub_event            (table_scrub_event),
    .table_event_busy             (table_event_busy),
    .table_ram_en                 (table_ram_en),
    .table_ram_we                 (table_ram_we),
    .table_ram_row                (table_ram_row),
    .table_ram_wdata              (table_ram_wdata),
    .table_waiting                (table_waiting)
);
