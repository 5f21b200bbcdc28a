module om_ecmp_formal #(
    parameter GROUP_BITS = 2,
    parameter SLOT_BITS  = 3
) (
    input logic        clk,
    input logic        rst_n,
    input logic        lookup_s49,
    input logic [11:0] group_s49,
    input logic [15:0] hash_s51,
    input logic        tok_group_s49,
    input logic        tok_member_s49,
    input logic        grp_wr_valid,
    input logic [11:0] grp_wr_group,
    input logic [63:0] grp_wr_data,
    input logic        mbr_wr_valid,
    input logic [12:0] mbr_wr_word,
    input logic [63:0] mbr_wr_data,
    input logic        mbr_wr_commit,
    input logic [15:0] scrub_interval
);

  `include "om_defs.vh"

  localparam COUNT_BITS = 4;

  logic        valid_s54;
  logic        poison_s54;
  logic        empty_s54;
  logic [19:0] member_s54;
  logic        grp_wr_ready;
  logic        mbr_wr_ready;
  logic        posted_landed;
  logic        init_done;
  logic        write_waiting;
  logic [ 1:0] scrub_pass;
  logic [ 1:0] err_valid;
  logic [65:0] err_info;
  logic        tok_member_s52;

  om_ecmp #(
      .GROUP_BITS(GROUP_BITS),
      .SLOT_BITS (SLOT_BITS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ecmp_lookup_s49    (lookup_s49),
      .ecmp_group_s49     (group_s49),
      .ecmp_hash_s51      (hash_s51),
      .ecmp_tok_group_s49 (tok_group_s49),
      .ecmp_tok_member_s52(tok_member_s52),
      .ecmp_valid_s54     (valid_s54),
      .ecmp_poison_s54    (poison_s54),
      .ecmp_empty_s54     (empty_s54),
      .ecmp_member_s54    (member_s54),
      .ecmp_grp_wr_valid  (grp_wr_valid),
      .ecmp_grp_wr_ready  (grp_wr_ready),
      .ecmp_grp_wr_group  (grp_wr_group),
      .ecmp_grp_wr_data   (grp_wr_data),
      .ecmp_mbr_wr_valid  (mbr_wr_valid),
      .ecmp_mbr_wr_ready  (mbr_wr_ready),
      .ecmp_mbr_wr_word   (mbr_wr_word),
      .ecmp_mbr_wr_data   (mbr_wr_data),
      .ecmp_mbr_wr_commit (mbr_wr_commit),
      .ecmp_posted_landed (posted_landed),
      .ecmp_scrub_interval(scrub_interval),
      .ecmp_init_done     (init_done),
      .ecmp_write_waiting (write_waiting),
      .ecmp_scrub_pass    (scrub_pass),
      .ecmp_err_valid     (err_valid),
      .ecmp_err_info      (err_info)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // the member token's slot, three cycles up the pipeline
  logic [2:0] member_slots;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) member_slots <= '0;
    else member_slots <= {member_slots[1:0], tok_member_s49};
  end

  assign tok_member_s52 = member_slots[2];

  // commits handed over and not yet claimed by a token
  logic [COUNT_BITS-1:0] group_unclaimed;
  logic [COUNT_BITS-1:0] member_unclaimed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_unclaimed  <= '0;
      member_unclaimed <= '0;
    end else begin
      group_unclaimed <= group_unclaimed + COUNT_BITS'(grp_wr_valid && grp_wr_ready) -
          COUNT_BITS'(tok_group_s49);
      member_unclaimed <= member_unclaimed +
          COUNT_BITS'(mbr_wr_valid && mbr_wr_ready && mbr_wr_commit) - COUNT_BITS'(tok_member_s49);
    end
  end

  logic       grp_stalled;
  logic       mbr_stalled;
  logic [11:0] grp_held_group;
  logic [63:0] grp_held_data;
  logic [12:0] mbr_held_word;
  logic [63:0] mbr_held_data;
  logic        mbr_held_commit;

  always_ff @(posedge clk) begin
    grp_stalled <= rst_n && grp_wr_valid && !grp_wr_ready;
    mbr_stalled <= rst_n && mbr_wr_valid && !mbr_wr_ready;
    grp_held_group <= grp_wr_group;
    grp_held_data <= grp_wr_data;
    mbr_held_word <= mbr_wr_word;
    mbr_held_data <= mbr_wr_data;
    mbr_held_commit <= mbr_wr_commit;
  end

  // The pipeline and the update engine are free inputs under the contract that they keep. The
  // RAMs are a stand-in with free read data, so the proof holds for any stored word.
  always @(*) begin
    if (!started) assume (!rst_n);

    // traffic only after the sweep, and a token owns its slot
    if (!rst_n || !init_done) assume (!lookup_s49 && !tok_group_s49 && !tok_member_s49);
    assume (!(lookup_s49 && (tok_group_s49 || tok_member_s49)));

    // a token follows its commit into the queue
    if (tok_group_s49) assume (group_unclaimed != 0);
    if (tok_member_s49) assume (member_unclaimed != 0);

    // a stalled write holds
    if (grp_stalled && rst_n) begin
      assume (grp_wr_valid && grp_wr_group == grp_held_group && grp_wr_data == grp_held_data);
    end
    if (mbr_stalled && rst_n) begin
      assume (mbr_wr_valid && mbr_wr_word == mbr_held_word && mbr_wr_data == mbr_held_data &&
              mbr_wr_commit == mbr_held_commit);
    end

    // group numbers and words inside the geometry, as the command checks leave them
    assume ((grp_wr_group >> GROUP_BITS) == 0 && (mbr_wr_word >> (SLOT_BITS - 1)) == 0);
    assume (scrub_interval < 16'd4);
  end

  // results five cycles after their lookup
  logic [4:0] lookups;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookups <= '0;
    else lookups <= {lookups[3:0], lookup_s49};
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      assert (valid_s54 == lookups[4]);
      assert (!(poison_s54 && empty_s54));
      if (!valid_s54) assert (!poison_s54 && !empty_s54 && member_s54 == '0);
      assert (group_unclaimed <= COUNT_BITS'(OM_ECMP_COMMIT_QUEUE));
    end
  end

endmodule

// Checks of one table, bound into each instance.
module om_ecmp_table_formal #(
    parameter ADDR_BITS = 2,
    parameter POSTED    = 0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 table_sweep_en,
    input logic                 table_read,
    input logic                 table_scrub_hold,
    input logic                 table_tok,
    input logic                 table_wr_valid,
    input logic                 table_wr_ready,
    input logic                 table_wr_commit,
    input logic [ADDR_BITS-1:0] table_wr_addr,
    input logic                 table_posted_landed,
    input logic                 table_commit_empty,
    input logic                 table_commit_write,
    input logic [ADDR_BITS-1:0] table_commit_addr,
    input logic                 table_posted_valid,
    input logic                 table_posted_land,
    input logic [ADDR_BITS-1:0] table_posted_addr,
    input logic                 table_scrub_req,
    input logic                 table_scrub_write,
    input logic                 table_scrub_grant,
    input logic [ADDR_BITS-1:0] table_scrub_req_addr,
    input logic                 table_scrub_aged,
    input logic                 table_ram_en,
    input logic                 table_ram_we,
    input logic [ADDR_BITS-1:0] table_ram_addr
);

  `include "om_defs.vh"

  localparam COUNT_BITS = 5;
  localparam POSTED_DEPTH = 8;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  wire commit_accept = table_wr_valid && table_wr_ready && table_wr_commit;
  wire posted_accept = table_wr_valid && table_wr_ready && !table_wr_commit;
  wire scrub_read = table_scrub_grant && !table_scrub_write;
  wire scrub_write_back = table_scrub_grant && table_scrub_write;

  // words accepted and not yet written
  logic [COUNT_BITS-1:0] posted_held;
  logic [COUNT_BITS-1:0] commits_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_held  <= '0;
      commits_held <= '0;
    end else begin
      posted_held  <= posted_held + COUNT_BITS'(posted_accept) - COUNT_BITS'(table_posted_land);
      commits_held <= commits_held + COUNT_BITS'(commit_accept) - COUNT_BITS'(table_commit_write);
    end
  end

  // One accepted word, chosen freely, is followed through its queue: the words ahead of it are
  // counted down as they are written, and it must be written next, to its own word, once.
  logic choose_posted;
  logic choose_commit;

  logic                  posted_tracking;
  logic [COUNT_BITS-1:0] posted_ahead;
  logic [ ADDR_BITS-1:0] posted_addr;
  logic                  commit_tracking;
  logic [COUNT_BITS-1:0] commit_ahead;
  logic [ ADDR_BITS-1:0] commit_addr;

  wire posted_start = !posted_tracking && posted_accept && choose_posted;
  wire commit_start = !commit_tracking && commit_accept && choose_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_tracking <= 1'b0;
      commit_tracking <= 1'b0;
    end else begin
      if (posted_start) posted_tracking <= 1'b1;
      else if (posted_tracking && table_posted_land && posted_ahead == 0) posted_tracking <= 1'b0;
      if (commit_start) commit_tracking <= 1'b1;
      else if (commit_tracking && table_commit_write && commit_ahead == 0) commit_tracking <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (posted_start) begin
      posted_ahead <= posted_held - COUNT_BITS'(table_posted_land);
      posted_addr  <= table_wr_addr;
    end else if (table_posted_land) begin
      posted_ahead <= posted_ahead - 1'b1;
    end
    if (commit_start) begin
      commit_ahead <= commits_held - COUNT_BITS'(table_commit_write);
      commit_addr  <= table_wr_addr;
    end else if (table_commit_write) begin
      commit_ahead <= commit_ahead - 1'b1;
    end
  end

  // the word read by the scrubber, and whether it was written since
  logic [ADDR_BITS-1:0] scrubbed_addr;
  logic                 scrubbed_stale;
  logic                 scrubbed_valid;

  wire written_now = (table_commit_write && table_commit_addr == scrubbed_addr) ||
      (table_posted_valid && table_posted_addr == scrubbed_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrubbed_valid <= 1'b0;
      scrubbed_stale <= 1'b0;
    end else if (scrub_read) begin
      scrubbed_valid <= 1'b1;
      scrubbed_stale <= 1'b0;
    end else if (written_now) begin
      scrubbed_stale <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read) scrubbed_addr <= table_scrub_req_addr;
  end

  // free cycles that updates took from a waiting scrub access
  logic [COUNT_BITS-1:0] scrub_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_passed <= '0;
    else if (table_scrub_grant || !table_scrub_req) scrub_passed <= '0;
    else if (table_scrub_req && (table_posted_land || (table_commit_write && !table_read)) &&
             !(&scrub_passed))
      scrub_passed <= scrub_passed + 1'b1;
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // a lookup read is a read, and nothing else uses the table in its cycle
      if (table_read) assert (table_ram_en && !table_ram_we);
      if (table_read) assert (!table_posted_land && !table_scrub_grant);
      assert (table_ram_we == (table_sweep_en || table_commit_write || table_posted_land ||
                               scrub_write_back));
      assert (table_ram_en == (table_ram_we || table_read || scrub_read));
      assert (32'(table_sweep_en) + 32'(table_commit_write) + 32'(table_posted_land) +
              32'(table_scrub_grant) <= 1);

      // commits: written in the token's cycle, never from an empty queue, never more than held
      assert (table_commit_write == table_tok);
      if (table_tok) assert (!table_commit_empty);
      assert (commits_held <= COUNT_BITS'(OM_ECMP_COMMIT_QUEUE));
      assert (table_commit_empty == (commits_held == 0));
      if (table_commit_write) assert (table_ram_addr == table_commit_addr);
      if (commit_tracking) begin
        assert (commits_held > commit_ahead);
        if (table_commit_write && commit_ahead == 0) assert (table_commit_addr == commit_addr);
      end

      // posted words: one landing pulse per write, each write the oldest word, none lost
      assert (table_posted_landed == table_posted_land);
      assert (posted_held <= COUNT_BITS'(POSTED_DEPTH));
      assert (table_posted_valid == (posted_held != 0));
      if (table_posted_land) assert (table_ram_addr == table_posted_addr);
      if (posted_tracking) begin
        assert (posted_held > posted_ahead);
        if (table_posted_land && posted_ahead == 0) assert (table_posted_addr == posted_addr);
      end
      if (POSTED == 0) assert (!table_posted_valid && !posted_tracking);

      // scrub accesses: their own free cycles, and no write-back over a newer write
      if (table_scrub_grant) assert (table_ram_addr == table_scrub_req_addr);
      if (scrub_write_back) begin
        assert (scrubbed_valid && table_scrub_req_addr == scrubbed_addr);
        assert (!scrubbed_stale && !written_now);
      end
      if (table_posted_land) assert (!(table_scrub_req && table_scrub_aged));
      if (table_scrub_grant) assert (table_scrub_aged || !table_posted_valid);
      if (scrub_read) assert (!table_scrub_hold);

      // A free cycle goes to the posted head or to a scrub access that can be made. It holds
      // because only the group table holds scrub reads back, and it has no posted queue.
      if (!table_read && !table_sweep_en && !table_commit_write &&
          (table_posted_valid || (table_scrub_req && (table_scrub_write || !table_scrub_hold)))) begin
        assert (table_posted_land || table_scrub_grant);
      end

      // an aged access holds commits back, so few updates pass it
      if (scrub_passed >= COUNT_BITS'(OM_SCRUB_AGE) && table_scrub_req) begin
        assert (table_scrub_aged);
        if (table_wr_commit) assert (!table_wr_ready);
      end
      assert (scrub_passed <= COUNT_BITS'(OM_SCRUB_AGE + OM_ECMP_COMMIT_QUEUE));
    end
  end

endmodule

bind om_ecmp_table om_ecmp_table_formal #(
    .ADDR_BITS(ADDR_BITS),
    .POSTED   (POSTED)
) u_om_ecmp_table_formal (
    .clk                 (clk),
    .rst_n               (rst_n),
    .table_sweep_en      (table_sweep_en),
    .table_read          (table_read),
    .table_scrub_hold    (table_scrub_hold),
    .table_tok           (table_tok),
    .table_wr_valid      (table_wr_valid),
    .table_wr_ready      (table_wr_ready),
    .table_wr_commit     (table_wr_commit),
    .table_wr_addr       (table_wr_addr),
    .table_posted_landed (table_posted_landed),
    .table_commit_empty  (table_commit_empty),
    .table_commit_write  (table_commit_write),
    .table_commit_addr   (table_commit_addr),
    .table_posted_valid  (table_posted_valid),
    .table_posted_land   (table_posted_land),
    .table_posted_addr   (table_posted_addr),
    .table_scrub_req     (table_scrub_req),
    .table_scrub_write   (table_scrub_write),
    .table_scrub_grant   (table_scrub_grant),
    .table_scrub_req_addr(table_scrub_req_addr),
    .table_scrub_aged    (table_scrub_aged),
    .table_ram_en        (table_ram_en),
    .table_ram_we        (table_ram_we),
    .table_ram_addr      (table_ram_addr)
);

// RAM stand-in: the read data is left undriven, and the proof script makes it free in every cycle.
module om_ram_sp #(
    parameter ADDR_BITS = 8,
    parameter DATA_BITS = 32,
    parameter HOLD      = 1
) (
    input                  clk,
    input                  ram_en,
    input                  ram_we,
    input  [ADDR_BITS-1:0] ram_addr,
    input  [DATA_BITS-1:0] ram_wdata,
    output [DATA_BITS-1:0] ram_rdata
);

  logic [DATA_BITS-1:0] free_data;

  assign ram_rdata = free_data;

endmodule
