module om_acl_table_formal #(
    parameter BANK_BITS         = 0,
    parameter ROW_BITS          = 2,
    parameter CODEWORDS         = 4,
    parameter POSTED            = 1,
    parameter COMMIT_DEPTH_BITS = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_done,
    input logic                          sweep_en,
    input logic [          ROW_BITS-1:0] sweep_row,
    input logic [    (1<<BANK_BITS)-1:0] read,
    input logic [          ROW_BITS-1:0] read_row,
    input logic                          tok,
    input logic                          wr_valid,
    input logic                          wr_commit,
    input logic [ROW_BITS+BANK_BITS-1:0] wr_addr,
    input logic [      CODEWORDS*64-1:0] wr_data,
    input logic                          scrub_enable,
    input logic [                  15:0] scrub_interval,
    input logic                          event_busy
);

  localparam BANKS = 1 << BANK_BITS;
  localparam ADDR_BITS = ROW_BITS + BANK_BITS;
  localparam COUNT_BITS = 4;

  logic                                   wr_ready;
  logic                                   commit_ready;
  logic                                   posted_ready;
  logic                                   posted_landed;
  logic [((CODEWORDS*64)<<BANK_BITS)-1:0] rd_data;
  logic [                      BANKS-1:0] rd_ue;
  logic                                   rd_event;
  logic                                   rd_event_ue;
  logic [                            7:0] rd_event_syndrome;
  logic [                            2:0] rd_event_codeword;
  logic [                  ADDR_BITS-1:0] rd_event_addr;
  logic                                   scrub_event;
  logic                                   scrub_event_ue;
  logic [                            7:0] scrub_event_syndrome;
  logic [                            2:0] scrub_event_codeword;
  logic [                  ADDR_BITS-1:0] scrub_event_addr;
  logic                                   scrub_pass;
  logic                                   waiting;

  om_acl_table #(
      .BANK_BITS        (BANK_BITS),
      .ROW_BITS         (ROW_BITS),
      .CODEWORDS        (CODEWORDS),
      .POSTED           (POSTED),
      .COMMIT_DEPTH_BITS(COMMIT_DEPTH_BITS)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .table_sweep_en            (sweep_en),
      .table_sweep_row           (sweep_row),
      .table_read                (read),
      .table_read_row            (read_row),
      .table_tok                 (tok),
      .table_wr_valid            (wr_valid),
      .table_wr_ready            (wr_ready),
      .table_commit_ready        (commit_ready),
      .table_posted_ready        (posted_ready),
      .table_wr_commit           (wr_commit),
      .table_wr_addr             (wr_addr),
      .table_wr_data             (wr_data),
      .table_posted_landed       (posted_landed),
      .table_scrub_enable        (scrub_enable),
      .table_scrub_interval      (scrub_interval),
      .table_rd_data             (rd_data),
      .table_rd_ue               (rd_ue),
      .table_rd_event            (rd_event),
      .table_rd_event_ue         (rd_event_ue),
      .table_rd_event_syndrome   (rd_event_syndrome),
      .table_rd_event_codeword   (rd_event_codeword),
      .table_rd_event_addr       (rd_event_addr),
      .table_event_busy          (event_busy),
      .table_scrub_event         (scrub_event),
      .table_scrub_event_ue      (scrub_event_ue),
      .table_scrub_event_syndrome(scrub_event_syndrome),
      .table_scrub_event_codeword(scrub_event_codeword),
      .table_scrub_event_addr    (scrub_event_addr),
      .table_scrub_pass          (scrub_pass),
      .table_waiting             (waiting)
  );

  logic started = 1'b0;
  logic init_seen;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_seen <= 1'b0;
    else init_seen <= init_done;
  end

  // commits taken and not yet claimed by a token
  logic [COUNT_BITS-1:0] unclaimed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unclaimed <= '0;
    else unclaimed <= unclaimed + COUNT_BITS'(wr_valid && wr_ready && wr_commit) - COUNT_BITS'(tok);
  end

  // The lookups, the tokens, the clearing sweep and the update engine are free inputs under the
  // rules that om_acl and the update engine keep (the pipeline task proves the first three). The
  // RAM is a stand-in with free read data, and the proof script makes the error flags of every
  // codeword free, so the proof holds for any stored word and any error.
  always @(*) begin
    if (!started) assume (!rst_n);

    // the sweep runs once after reset, and lookups, tokens and scrubbing start after it
    if (init_seen) assume (init_done);
    if (init_done) assume (!sweep_en);
    if (!init_done) assume (read == '0 && !tok && !scrub_enable);

    // a token owns its slot and claims a commit already handed over
    if (tok) assume (read == '0 && unclaimed != 0);

    // the root table takes commits only
    if (POSTED == 0) assume (wr_commit);

    assume (scrub_interval < 16'd4);
  end

endmodule

// Checks of one ACL RAM, bound into the table.
module om_acl_table_checks #(
    parameter BANK_BITS         = 0,
    parameter ROW_BITS          = 8,
    parameter POSTED            = 1,
    parameter COMMIT_DEPTH_BITS = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             table_sweep_en,
    input logic [             ROW_BITS-1:0] table_sweep_row,
    input logic [       (1<<BANK_BITS)-1:0] table_read,
    input logic [             ROW_BITS-1:0] table_read_row,
    input logic                             table_tok,
    input logic                             table_wr_valid,
    input logic                             table_wr_ready,
    input logic                             table_wr_commit,
    input logic [   ROW_BITS+BANK_BITS-1:0] table_wr_addr,
    input logic                             table_posted_landed,
    input logic                             table_commit_empty,
    input logic                             table_commit_write,
    input logic [   ROW_BITS+BANK_BITS-1:0] table_commit_addr,
    input logic [       (1<<BANK_BITS)-1:0] table_commit_here,
    input logic                             table_posted_valid,
    input logic                             table_posted_land,
    input logic [       (1<<BANK_BITS)-1:0] table_posted_bank_land,
    input logic [   ROW_BITS+BANK_BITS-1:0] table_posted_addr,
    input logic                             table_scrub_req,
    input logic                             table_scrub_write,
    input logic                             table_scrub_take,
    input logic                             table_scrub_grant,
    input logic [       (1<<BANK_BITS)-1:0] table_scrub_bank_grant,
    input logic [   ROW_BITS+BANK_BITS-1:0] table_scrub_req_addr,
    input logic                             table_scrub_chosen_q,
    input logic                             table_scrub_chosen_write_q,
    input logic [       (1<<BANK_BITS)-1:0] table_scrub_chosen_bank_q,
    input logic [       (1<<BANK_BITS)-1:0] table_scrub_write_bank_q,
    input logic [       (1<<BANK_BITS)-1:0] table_scrub_ready_bank_q,
    input logic [       (1<<BANK_BITS)-1:0] table_scrub_aged_write_bank_q,
    input logic [       (1<<BANK_BITS)-1:0] table_scrub_aged_read_bank_q,
    input logic [   ROW_BITS+BANK_BITS-1:0] table_scrub_read_addr,
    input logic                             table_scrub_aged,
    input logic                             table_scrub_held_q,
    input logic                             table_scrub_result,
    input logic                             table_scrub_single,
    input logic                             table_scrub_double,
    input logic [       (1<<BANK_BITS)-1:0] table_ram_en,
    input logic [       (1<<BANK_BITS)-1:0] table_ram_we,
    input logic [(ROW_BITS<<BANK_BITS)-1:0] table_ram_row
);

  `include "om_defs.vh"

  localparam BANKS = 1 << BANK_BITS;
  localparam ADDR_BITS = ROW_BITS + BANK_BITS;
  localparam COUNT_BITS = 5;
  localparam POSTED_DEPTH = 8;
  localparam COMMIT_DEPTH = 1 << COMMIT_DEPTH_BITS;
  localparam SCRUB_LIMIT = OM_SCRUB_AGE + COMMIT_DEPTH + 1;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  function automatic logic [BANK_BITS:0] bank_of(input logic [ADDR_BITS-1:0] address);
    return (BANK_BITS + 1)'(address & ADDR_BITS'(BANKS - 1));
  endfunction

  function automatic logic [ROW_BITS-1:0] row_of(input logic [ADDR_BITS-1:0] address);
    return ROW_BITS'(address >> BANK_BITS);
  endfunction

  wire commit_accept = table_wr_valid && table_wr_ready && table_wr_commit;
  wire posted_accept = table_wr_valid && table_wr_ready && !table_wr_commit;
  wire scrub_read = table_scrub_grant && !table_scrub_chosen_write_q;
  wire scrub_write_back = table_scrub_grant && table_scrub_chosen_write_q;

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
  logic                  choose_posted;
  logic                  choose_commit;

  logic                  posted_tracking;
  logic [COUNT_BITS-1:0] posted_ahead;
  logic [ ADDR_BITS-1:0] posted_addr;
  logic                  commit_tracking;
  logic [COUNT_BITS-1:0] commit_ahead;
  logic [ ADDR_BITS-1:0] commit_addr;

  wire                   posted_start = !posted_tracking && posted_accept && choose_posted;
  wire                   commit_start = !commit_tracking && commit_accept && choose_commit;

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

  // the word read by the scrubber, whether it was written since, and the write-back it owes
  logic [ADDR_BITS-1:0] scrubbed_addr;
  logic scrubbed_stale;
  logic scrubbed_valid;
  logic write_back_owed;

  wire written_now = (table_commit_write && table_commit_addr == scrubbed_addr) ||
      (table_posted_valid && table_posted_addr == scrubbed_addr);
  wire correctable = table_scrub_result && table_scrub_single && !table_scrub_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrubbed_valid  <= 1'b0;
      scrubbed_stale  <= 1'b0;
      write_back_owed <= 1'b0;
    end else begin
      if (scrub_read) begin
        scrubbed_valid <= 1'b1;
        scrubbed_stale <= 1'b0;
      end else if (written_now) begin
        scrubbed_stale <= 1'b1;
      end
      if (table_scrub_result) write_back_owed <= correctable && !scrubbed_stale && !written_now;
      else if (scrub_write_back || written_now) write_back_owed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read) scrubbed_addr <= table_scrub_read_addr;
  end

  // the chosen scrub access, which a write to its word drops if it is a write-back
  wire chosen_written = (table_commit_write && table_commit_addr == table_scrub_read_addr) ||
      (table_posted_valid && table_posted_addr == table_scrub_read_addr);
  wire scrub_dropped = table_scrub_chosen_q && table_scrub_chosen_write_q && chosen_written;

  logic took_q;
  logic kept_q;
  logic ended_q;
  logic request_write_q;
  logic [ADDR_BITS-1:0] request_addr_q;
  logic chosen_write_q;
  logic [ADDR_BITS-1:0] chosen_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took_q  <= 1'b0;
      kept_q  <= 1'b0;
      ended_q <= 1'b0;
    end else begin
      took_q  <= table_scrub_take;
      kept_q  <= table_scrub_chosen_q && !table_scrub_grant && !scrub_dropped;
      ended_q <= table_scrub_chosen_q && (table_scrub_grant || scrub_dropped);
    end
  end

  always_ff @(posedge clk) begin
    request_write_q <= table_scrub_write;
    request_addr_q  <= table_scrub_req_addr;
    chosen_write_q  <= table_scrub_chosen_write_q;
    chosen_addr_q   <= table_scrub_read_addr;
  end

  // free cycles that updates took from a waiting scrub access, and the free cycles it waited
  wire [BANK_BITS:0] scrub_bank = bank_of(table_scrub_read_addr);
  wire [BANKS-1:0] scrub_bank_hot = BANKS'(1) << scrub_bank;
  wire scrub_read_held = table_scrub_held_q && !table_scrub_chosen_write_q;
  wire scrub_bank_taken = ((table_posted_bank_land & scrub_bank_hot) != '0 &&
                           !(table_scrub_aged && scrub_read_held)) ||
      (table_commit_here & scrub_bank_hot) != '0;
  wire scrub_bank_free = (table_read & scrub_bank_hot) == '0 && !table_sweep_en && !scrub_read_held;

  // banks that the posted head and the chosen scrub access wait for
  wire [BANKS-1:0] posted_hot = table_posted_valid ? BANKS'(1) << bank_of(table_posted_addr) : '0;
  wire [BANKS-1:0] scrub_hot = table_scrub_chosen_q && !scrub_read_held ? scrub_bank_hot : '0;

  logic [COUNT_BITS-1:0] scrub_passed;
  logic [COUNT_BITS-1:0] scrub_waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_passed <= '0;
      scrub_waited <= '0;
    end else if (table_scrub_grant || !table_scrub_chosen_q || scrub_dropped) begin
      scrub_passed <= '0;
      scrub_waited <= '0;
    end else begin
      if (scrub_bank_taken && !(&scrub_passed)) scrub_passed <= scrub_passed + 1'b1;
      if (scrub_bank_free && !(&scrub_waited)) scrub_waited <= scrub_waited + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // a lookup read is a read at its row, and nothing else uses the bank in its cycle
      for (int bank = 0; bank < BANKS; bank++) begin
        if (table_read[bank]) begin
          assert (table_ram_en[bank] && !table_ram_we[bank]);
          assert (table_ram_row[ROW_BITS*bank+:ROW_BITS] == table_read_row);
          assert (!table_commit_here[bank] && !table_posted_bank_land[bank] &&
                  !table_scrub_bank_grant[bank] && !table_sweep_en);
        end
        assert (table_ram_we[bank] == (table_sweep_en || table_commit_here[bank] ||
                                       table_posted_bank_land[bank] ||
                                       (table_scrub_bank_grant[bank] && table_scrub_chosen_write_q)));
        assert (table_ram_en[bank] == (table_ram_we[bank] || table_read[bank] ||
                                       (table_scrub_bank_grant[bank] && !table_scrub_chosen_write_q)));
        if (table_sweep_en) assert (table_ram_row[ROW_BITS*bank+:ROW_BITS] == table_sweep_row);
        assert (32'(table_sweep_en) + 32'(table_commit_here[bank]) +
                32'(table_posted_bank_land[bank]) + 32'(table_scrub_bank_grant[bank]) <= 1);
        if (table_commit_here[bank]) begin
          assert (bank_of(table_commit_addr) == bank);
          assert (table_ram_row[ROW_BITS*bank+:ROW_BITS] == row_of(table_commit_addr));
        end
        if (table_posted_bank_land[bank]) begin
          assert (bank_of(table_posted_addr) == bank);
          assert (table_ram_row[ROW_BITS*bank+:ROW_BITS] == row_of(table_posted_addr));
        end
        if (table_scrub_bank_grant[bank]) begin
          assert (bank_of(table_scrub_read_addr) == bank);
          assert (table_ram_row[ROW_BITS*bank+:ROW_BITS] == row_of(table_scrub_read_addr));
        end

        // a free bank goes to the posted head or to the chosen scrub access that waits for it
        if (!table_read[bank] && !table_sweep_en && !table_commit_here[bank] &&
            (posted_hot[bank] || scrub_hot[bank])) begin
          assert (table_posted_bank_land[bank] || table_scrub_bank_grant[bank]);
        end
      end
      assert (table_posted_land == (table_posted_bank_land != '0));
      assert (table_scrub_grant == (table_scrub_bank_grant != '0));
      assert ((table_posted_bank_land & (table_posted_bank_land - 1'b1)) == '0);
      assert ((table_scrub_bank_grant & (table_scrub_bank_grant - 1'b1)) == '0);

      // commits: written in the token's cycle, never from an empty queue, never more than held
      assert (table_commit_write == table_tok);
      if (table_tok) assert (!table_commit_empty && table_read == '0 && !table_sweep_en);
      assert (table_commit_here == (table_commit_write ? (BANKS)'(1) << bank_of(
          table_commit_addr
      ) : '0));
      assert (commits_held <= COUNT_BITS'(COMMIT_DEPTH));
      assert (table_commit_empty == (commits_held == 0));
      if (commit_tracking) begin
        assert (commits_held > commit_ahead);
        if (table_commit_write && commit_ahead == 0) assert (table_commit_addr == commit_addr);
      end

      // posted words: one landing pulse per write, each write the oldest word, none lost
      assert (table_posted_landed == table_posted_land);
      assert (posted_held <= COUNT_BITS'(POSTED_DEPTH));
      assert (table_posted_valid == (posted_held != 0));
      if (posted_tracking) begin
        assert (posted_held > posted_ahead);
        if (table_posted_land && posted_ahead == 0) assert (table_posted_addr == posted_addr);
      end
      if (POSTED == 0) assert (!table_posted_valid && !posted_tracking);

      // scrub write-backs: once per corrected word, to it, and never over a newer write
      if (scrub_write_back) begin
        assert (write_back_owed && !written_now);
        assert (scrubbed_valid && table_scrub_read_addr == scrubbed_addr && !scrubbed_stale);
      end
      if (write_back_owed && !written_now) begin
        assert ((table_scrub_req && table_scrub_write) ||
                (table_scrub_chosen_q && table_scrub_chosen_write_q));
      end
      if (!write_back_owed) assert (!table_scrub_write && !table_scrub_chosen_write_q);

      // A request is chosen at once while nothing is chosen, and the chosen access keeps its word
      // and kind until it is made or dropped, and is made only while chosen.
      assert (table_scrub_take == (table_scrub_req && !table_scrub_chosen_q));
      if (took_q) begin
        assert (table_scrub_chosen_q && table_scrub_chosen_write_q == request_write_q);
        assert (table_scrub_read_addr == request_addr_q);
      end
      if (kept_q) begin
        assert (table_scrub_chosen_q && table_scrub_chosen_write_q == chosen_write_q);
        assert (table_scrub_read_addr == chosen_addr_q);
      end
      if (ended_q) assert (!table_scrub_chosen_q);
      if (table_scrub_grant) assert (table_scrub_chosen_q && !scrub_dropped);

      // the banks' copies of the chosen access follow the shared registers
      assert (table_scrub_chosen_bank_q == (table_scrub_chosen_q ? scrub_bank_hot : '0));
      assert (table_scrub_write_bank_q ==
              (table_scrub_chosen_write_q ? table_scrub_chosen_bank_q : '0));
      assert (table_scrub_ready_bank_q == (!scrub_read_held ? table_scrub_chosen_bank_q : '0));
      assert (table_scrub_aged_write_bank_q ==
              (table_scrub_chosen_write_q && table_scrub_aged ? table_scrub_chosen_bank_q : '0));
      assert (table_scrub_aged_read_bank_q ==
              (!table_scrub_chosen_write_q && !table_scrub_held_q && table_scrub_aged ?
               table_scrub_chosen_bank_q : '0));

      // an aged access holds commits and the posted head back, so few updates pass it
      if (scrub_passed >= COUNT_BITS'(OM_SCRUB_AGE) && table_scrub_chosen_q) begin
        assert (table_scrub_aged);
        if (table_wr_commit) assert (!table_wr_ready);
      end
      if (table_posted_land && table_scrub_chosen_q && table_scrub_aged && !scrub_read_held &&
          !scrub_dropped) begin
        assert (bank_of(table_posted_addr) != scrub_bank);
      end
      assert (scrub_passed <= COUNT_BITS'(OM_SCRUB_AGE + COMMIT_DEPTH));

      // a waiting access is made by its bank's ninth free cycle
      assert (scrub_waited < COUNT_BITS'(SCRUB_LIMIT));
      if (table_scrub_chosen_q && !scrub_dropped && scrub_bank_free &&
          scrub_waited == COUNT_BITS'(SCRUB_LIMIT - 1)) begin
        assert (table_scrub_grant);
      end
    end
  end

endmodule

bind om_acl_table om_acl_table_checks #(
    .BANK_BITS        (BANK_BITS),
    .ROW_BITS         (ROW_BITS),
    .POSTED           (POSTED),
    .COMMIT_DEPTH_BITS(COMMIT_DEPTH_BITS)
) u_om_acl_table_checks (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .table_sweep_en               (table_sweep_en),
    .table_sweep_row              (table_sweep_row),
    .table_read                   (table_read),
    .table_read_row               (table_read_row),
    .table_tok                    (table_tok),
    .table_wr_valid               (table_wr_valid),
    .table_wr_ready               (table_wr_ready),
    .table_wr_commit              (table_wr_commit),
    .table_wr_addr                (table_wr_addr),
    .table_posted_landed          (table_posted_landed),
    .table_commit_empty           (table_commit_empty),
    .table_commit_write           (table_commit_write),
    .table_commit_addr            (table_commit_addr),
    .table_commit_here            (table_commit_here),
    .table_posted_valid           (table_posted_valid),
    .table_posted_land            (table_posted_land),
    .table_posted_bank_land       (table_posted_bank_land),
    .table_posted_addr            (table_posted_addr),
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
    .table_ram_en                 (table_ram_en),
    .table_ram_we                 (table_ram_we),
    .table_ram_row                (table_ram_row)
);

