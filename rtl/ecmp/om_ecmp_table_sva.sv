module om_ecmp_table_sva #(
    parameter ADDR_BITS = 12,
    parameter POSTED    = 0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 table_running_q,
    input logic                 table_sweep_en,
    input logic                 table_read,
    input logic                 table_scrub_hold,
    input logic                 table_tok,
    input logic                 table_wr_valid,
    input logic                 table_wr_ready,
    input logic                 table_wr_commit,
    input logic [ADDR_BITS-1:0] table_wr_addr,
    input logic [         63:0] table_wr_data,
    input logic [         63:0] table_wr_code_data,
    input logic                 table_posted_landed,
    input logic                 table_commit_empty,
    input logic                 table_commit_write,
    input logic [ADDR_BITS-1:0] table_commit_addr,
    input logic [         71:0] table_commit_code,
    input logic                 table_posted_valid,
    input logic                 table_posted_land,
    input logic [ADDR_BITS-1:0] table_posted_addr,
    input logic [         71:0] table_posted_code,
    input logic                 table_scrub_req,
    input logic                 table_scrub_write,
    input logic                 table_scrub_grant,
    input logic [ADDR_BITS-1:0] table_scrub_req_addr,
    input logic                 table_scrub_aged,
    input logic                 table_scrub_result,
    input logic                 table_ram_en,
    input logic                 table_ram_we,
    input logic [ADDR_BITS-1:0] table_ram_addr,
    input logic [         71:0] table_cand_code,
    input logic                 table_waiting
);

  `include "om_defs.vh"

  `include "om_sva_reset.vh"

  `OM_SVA_RESET_SEEN(clk, rst_n)

  default clocking @(posedge clk);
  endclocking

  wire in_reset;

  assign in_reset = !rst_n || !reset_seen;

  default disable iff (in_reset);

  localparam POSTED_DEPTH = 8;

  // properties that look back two cycles hold from the third cycle after reset
  logic [1:0] settled_count;
  wire        settled = settled_count == 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_count <= '0;
    else if (!settled) settled_count <= settled_count + 2'd1;
  end

  wire commit_accept = table_wr_valid && table_wr_ready && table_wr_commit;
  wire posted_accept = table_wr_valid && table_wr_ready && !table_wr_commit;
  wire scrub_read = table_scrub_grant && !table_scrub_write;
  wire scrub_write_back = table_scrub_grant && table_scrub_write;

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

  a_encoded_on_entry :
  assert property (table_wr_code_data == table_wr_data)
  else $error("queued codeword does not hold the written data");

  // tokens and lookups own their cycles
  a_token_pops_a_commit :
  assert property (table_tok |-> !table_commit_empty)
  else $error("token with an empty commit queue");

  a_commit_in_token_cycle :
  assert property (table_commit_write == table_tok)
  else $error("commit not written in its token's cycle");

  a_token_not_beside_lookup :
  assert property (table_tok |-> !table_read)
  else $error("token and lookup in one cycle");

  a_no_traffic_in_sweep :
  assert property ((table_read || table_tok) |-> !table_sweep_en)
  else $error("lookup or token during the clearing sweep");

  // one access per cycle, and a lookup read is never a write
  a_read_is_read :
  assert property (table_read |-> table_ram_en && !table_ram_we)
  else $error("lookup read dropped or turned into a write");

  a_read_alone :
  assert property (table_read |-> !table_ram_we && !table_posted_land && !table_scrub_grant)
  else $error("table written or scrubbed beside a lookup");

  a_one_writer :
  assert property ($onehot0(
      {table_sweep_en, table_commit_write, table_posted_land, table_scrub_grant}
  ))
  else $error("two accesses granted in one cycle");

  a_write_has_writer :
  assert property (table_ram_we == (table_sweep_en || table_commit_write || table_posted_land ||
                                    scrub_write_back))
  else $error("RAM write without a writer, or a writer without a write");

  a_enable_has_user :
  assert property (table_ram_en == (table_ram_we || table_read || scrub_read))
  else $error("RAM enable without a reader or writer");

  // writes carry their own word
  a_commit_written :
  assert property (table_commit_write |-> table_ram_addr == table_commit_addr &&
                   table_cand_code == table_commit_code)
  else $error("commit written to the wrong word or with the wrong data");

  a_posted_written :
  assert property (table_posted_land |-> table_ram_addr == table_posted_addr &&
                   table_cand_code == table_posted_code)
  else $error("posted word written to the wrong word or with the wrong data");

  a_scrub_address :
  assert property (table_scrub_grant |-> table_ram_addr == table_scrub_req_addr)
  else $error("scrub access at the wrong word");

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
  assert property (commits_held <= 8'(OM_ECMP_COMMIT_QUEUE) &&
                   (table_commit_empty == (commits_held == 0)))
  else
    $error(
        "%0d commits accepted and not written, queue empty %b", commits_held, table_commit_empty
    );

  // Shadows of both queues in acceptance order: each write takes the oldest word accepted and not
  // yet written, so none is lost, duplicated or reordered.
  logic [ADDR_BITS-1:0] posted_shadow[        0:POSTED_DEPTH-1];
  logic [          2:0] posted_first;
  logic [          2:0] posted_next;
  logic [ADDR_BITS-1:0] commit_shadow[0:OM_ECMP_COMMIT_QUEUE-1];
  logic [          1:0] commit_first;
  logic [          1:0] commit_next;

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
        commit_next <= commit_next + 2'd1;
      end
      if (table_commit_write) commit_first <= commit_first + 2'd1;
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

  // write slots: a free cycle goes to the posted head, else to the scrubber, unless it has aged
  a_posted_in_free_cycle :
  assert property (table_posted_land |->
      !table_read && !table_sweep_en && !table_commit_write && !(table_scrub_req && table_scrub_aged))
  else $error("posted word written in a cycle that was not its own");

  a_scrub_in_free_cycle :
  assert property (table_scrub_grant |->
      table_scrub_req && !table_read && !table_sweep_en && !table_commit_write &&
      (table_scrub_aged || !table_posted_valid) && (table_scrub_write || !table_scrub_hold))
  else $error("scrub access in a cycle that was not its own");

  a_free_cycle_used :
  assert property (!table_read && !table_sweep_en && !table_commit_write &&
                   (table_posted_valid || (table_scrub_req &&
                                           (table_scrub_write || !table_scrub_hold))) |->
                   table_posted_land || table_scrub_grant)
  else $error("free cycle left unused while a write waited");

  // Updates take a waiting access's free cycles OM_SCRUB_AGE times. The port then holds commits
  // back, so at most the commits of a full queue pass it after that. An access that stops being
  // due, because scrubbing was turned off, starts the count again.
  logic [7:0] scrub_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_passed <= '0;
    else if (table_scrub_grant || !table_scrub_req) scrub_passed <= '0;
    else if (table_scrub_req && (table_posted_land || (table_commit_write && !table_read)) &&
             scrub_passed != 8'hff)
      scrub_passed <= scrub_passed + 8'd1;
  end

  a_aged_holds_commits :
  assert property (scrub_passed >= 8'(OM_SCRUB_AGE) && table_scrub_req |-> table_scrub_aged &&
                   (!table_wr_commit || !table_wr_ready))
  else $error("commit taken while an aged scrub access waits");

  a_commit_port_open_without_scrub :
  assert property (table_running_q && table_wr_commit &&
                   commits_held < 8'(OM_ECMP_COMMIT_QUEUE) && !table_scrub_req |-> table_wr_ready)
  else $error("commit port closed with room in the queue and no scrub access waiting");

  a_aged_passed_bounded :
  assert property (scrub_passed <= 8'(OM_SCRUB_AGE + OM_ECMP_COMMIT_QUEUE))
  else $error("scrub access passed over by %0d updates", scrub_passed);

  c_scrub_aged :
  cover property (table_scrub_aged && table_scrub_grant);

  // A write-back never lands on a word written after its read. A posted word to it at the queue
  // head counts as written.
  logic [ADDR_BITS-1:0] scrubbed_addr;
  logic scrubbed_stale;

  wire written_now = (table_commit_write && table_commit_addr == scrubbed_addr) ||
      (table_posted_valid && table_posted_addr == scrubbed_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrubbed_addr  <= '0;
      scrubbed_stale <= 1'b0;
    end else if (scrub_read) begin
      scrubbed_addr  <= table_scrub_req_addr;
      scrubbed_stale <= 1'b0;
    end else if (written_now) begin
      scrubbed_stale <= 1'b1;
    end
  end

  a_write_back_fresh :
  assert property (scrub_write_back |->
      table_scrub_req_addr == scrubbed_addr && !scrubbed_stale && !written_now)
  else $error("scrub write-back of word %0h after a write to it", table_scrub_req_addr);

  a_scrub_result_timing :
  assert property (settled |-> table_scrub_result == $past(scrub_read, 2))
  else $error("scrub result not two cycles after its read");

  a_waiting :
  assert property ((!table_commit_empty || table_posted_valid || table_scrub_req) == table_waiting)
  else $error("waiting flag disagrees with the queues");

  a_controls_known :
  assert property (!$isunknown(
      {table_ram_en, table_ram_we, table_wr_ready, table_posted_landed, table_waiting}
  ))
  else $error("RAM control or handshake unknown");

endmodule

bind om_ecmp_table om_ecmp_table_sva #(
    .ADDR_BITS(ADDR_BITS),
    .POSTED   (POSTED)
) u_om_ecmp_table_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .table_running_q     (table_running_q),
    .table_sweep_en      (table_sweep_en),
    .table_read          (table_read),
    .table_scrub_hold    (table_scrub_hold),
    .table_tok           (table_tok),
    .table_wr_valid      (table_wr_valid),
    .table_wr_ready      (table_wr_ready),
    .table_wr_commit     (table_wr_commit),
    .table_wr_addr       (table_wr_addr),
    .table_wr_data       (table_wr_data),
    .table_wr_code_data  (table_wr_code[63:0]),
    .table_posted_landed (table_posted_landed),
    .table_commit_empty  (table_commit_empty),
    .table_commit_write  (table_commit_write),
    .table_commit_addr   (table_commit_addr),
    .table_commit_code   (table_commit_code),
    .table_posted_valid  (table_posted_valid),
    .table_posted_land   (table_posted_land),
    .table_posted_addr   (table_posted_addr),
    .table_posted_code   (table_posted_code),
    .table_scrub_req     (table_scrub_req),
    .table_scrub_write   (table_scrub_write),
    .table_scrub_grant   (table_scrub_grant),
    .table_scrub_req_addr(table_scrub_req_addr),
    .table_scrub_aged    (table_scrub_aged),
    .table_scrub_result  (table_scrub_result),
    .table_ram_en        (table_ram_en),
    .table_ram_we        (table_ram_we),
    .table_ram_addr      (table_ram_addr),
    .table_cand_code     (table_cand_code),
    .table_waiting       (table_waiting)
);
