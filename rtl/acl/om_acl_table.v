module om_acl_table #(
    parameter BANK_BITS         = 0,
    parameter ROW_BITS          = 8,
    parameter CODEWORDS         = 4,
    parameter POSTED            = 1,
    parameter COMMIT_DEPTH_BITS = 2
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   table_sweep_en,
    input  wire [                   ROW_BITS-1:0] table_sweep_row,
    input  wire [             (1<<BANK_BITS)-1:0] table_read,
    input  wire [                   ROW_BITS-1:0] table_read_row,
    input  wire                                   table_tok,
    input  wire                                   table_wr_valid,
    output wire                                   table_wr_ready,
    output wire                                   table_commit_ready,
    output wire                                   table_posted_ready,
    input  wire                                   table_wr_commit,
    input  wire [         ROW_BITS+BANK_BITS-1:0] table_wr_addr,
    input  wire [               CODEWORDS*64-1:0] table_wr_data,
    output wire                                   table_posted_landed,
    input  wire                                   table_scrub_enable,
    input  wire [                           15:0] table_scrub_interval,
    output wire [((CODEWORDS*64)<<BANK_BITS)-1:0] table_rd_data,
    output wire [             (1<<BANK_BITS)-1:0] table_rd_ue,
    output wire                                   table_rd_event,
    output wire                                   table_rd_event_ue,
    output wire [                            7:0] table_rd_event_syndrome,
    output wire [                            2:0] table_rd_event_codeword,
    output wire [         ROW_BITS+BANK_BITS-1:0] table_rd_event_addr,
    input  wire                                   table_event_busy,
    output wire                                   table_scrub_event,
    output wire                                   table_scrub_event_ue,
    output wire [                            7:0] table_scrub_event_syndrome,
    output wire [                            2:0] table_scrub_event_codeword,
    output wire [         ROW_BITS+BANK_BITS-1:0] table_scrub_event_addr,
    output wire                                   table_scrub_pass,
    output wire                                   table_waiting
);

  `include "om_defs.vh"

  localparam BANKS = 1 << BANK_BITS;
  localparam BANK_INDEX_BITS = (BANK_BITS > 0) ? BANK_BITS : 1;
  localparam ADDR_BITS = ROW_BITS + BANK_BITS;
  localparam DATA_BITS = CODEWORDS * OM_DATA64;
  localparam STORED_BITS = CODEWORDS * OM_CODE_BITS;
  localparam ENTRY_BITS = ADDR_BITS + DATA_BITS;
  localparam POSTED_DEPTH_BITS = 3;
  localparam SYND_BITS = 8;
  localparam PICK_BITS = 2 + BANK_INDEX_BITS + 3 + SYND_BITS;

  reg table_running_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_running_q <= 1'b0;
    else table_running_q <= 1'b1;
  end

  // commit queue, written in the token's own cycle
  wire                       table_commit_push;
  wire                       table_commit_full;
  wire                       table_commit_empty;
  wire                       table_commit_write;
  wire [     ENTRY_BITS-1:0] table_commit_head;
  wire [      DATA_BITS-1:0] table_commit_data;
  wire [COMMIT_DEPTH_BITS:0] table_commit_count;
  wire [      ADDR_BITS-1:0] table_commit_addr;
  wire [    STORED_BITS-1:0] table_commit_code;
  wire                       table_scrub_aged;

  assign table_commit_push = table_wr_valid && table_wr_ready && table_wr_commit;
  assign table_commit_write = table_tok && !table_commit_empty;
  assign {table_commit_addr, table_commit_data} = table_commit_head;

  om_acl_queue #(
      .WIDTH     (ENTRY_BITS),
      .DEPTH_BITS(COMMIT_DEPTH_BITS)
  ) u_commit (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (table_commit_push),
      .push_data({table_wr_addr, table_wr_data}),
      .full     (table_commit_full),
      .pop      (table_commit_write),
      .pop_data (table_commit_head),
      .empty    (table_commit_empty),
      .count    (table_commit_count)
  );

  // posted words, in free cycles of their bank in arrival order
  wire                   table_posted_valid;
  wire                   table_posted_full;
  wire [  ADDR_BITS-1:0] table_posted_addr;
  wire [  DATA_BITS-1:0] table_posted_data;
  wire [STORED_BITS-1:0] table_posted_code;
  wire                   table_posted_land;

  generate
    if (POSTED != 0) begin : g_posted
      wire                       posted_push;
      wire                       posted_empty;
      wire [     ENTRY_BITS-1:0] posted_head;
      wire [POSTED_DEPTH_BITS:0] posted_count;

      assign posted_push = table_wr_valid && table_wr_ready && !table_wr_commit;

      om_acl_queue #(
          .WIDTH     (ENTRY_BITS),
          .DEPTH_BITS(POSTED_DEPTH_BITS)
      ) u_posted (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (posted_push),
          .push_data({table_wr_addr, table_wr_data}),
          .full     (table_posted_full),
          .pop      (table_posted_land),
          .pop_data (posted_head),
          .empty    (posted_empty),
          .count    (posted_count)
      );

      assign table_posted_valid = !posted_empty;
      assign {table_posted_addr, table_posted_data} = posted_head;

      wire posted_unused = &{1'b0, posted_count};
    end else begin : g_commit_only
      assign table_posted_valid = 1'b0;
      assign table_posted_full  = 1'b1;
      assign table_posted_addr  = {ADDR_BITS{1'b0}};
      assign table_posted_data  = {DATA_BITS{1'b0}};
    end
  endgenerate

  // Words are encoded as they leave their queue, so that the write port reaches the queue's
  // registers through no logic. Encoded on the way in, the check bits missed the clock in layout
  // behind the hold buffers of the write port.
  genvar codeword;
  generate
    for (codeword = 0; codeword < CODEWORDS; codeword = codeword + 1) begin : g_encode
      om_secded_enc72 u_commit_enc (
          .data(table_commit_data[OM_DATA64*codeword+:OM_DATA64]),
          .code(table_commit_code[OM_CODE_BITS*codeword+:OM_CODE_BITS])
      );

      om_secded_enc72 u_posted_enc (
          .data(table_posted_data[OM_DATA64*codeword+:OM_DATA64]),
          .code(table_posted_code[OM_CODE_BITS*codeword+:OM_CODE_BITS])
      );
    end
  endgenerate

  // An aged scrub access closes the port to commits until it is made, so that the queue drains
  // and a free cycle without a commit soon comes.
  assign table_commit_ready = table_running_q && !table_commit_full && !table_scrub_aged;
  assign table_posted_ready = table_running_q && !table_posted_full;
  assign table_wr_ready = table_wr_commit ? table_commit_ready : table_posted_ready;
  assign table_posted_landed = table_posted_land;

  // scrubber
  wire                   table_scrub_req;
  wire                   table_scrub_write;
  wire [  ADDR_BITS-1:0] table_scrub_req_addr;
  wire [  ADDR_BITS-1:0] table_scrub_read_addr;
  wire [  DATA_BITS-1:0] table_scrub_word;
  wire [STORED_BITS-1:0] table_scrub_code;
  wire                   table_scrub_take;
  wire                   table_scrub_grant;
  wire                   table_scrub_written;
  wire                   table_scrub_seen;
  wire                   table_scrub_result;
  wire                   table_scrub_single;
  wire                   table_scrub_double;
  wire [  DATA_BITS-1:0] table_scrub_data;
  reg                    table_scrub_held_q;
  reg                    table_scrub_chosen_q;
  reg                    table_scrub_chosen_write_q;
  reg  [      BANKS-1:0] table_scrub_chosen_bank_q;

  // A commit to the word after the scrub read, or a posted word to it at the queue head, makes
  // the corrected copy stale. The head counts whether it lands or not.
  assign table_scrub_written =
      (table_commit_write && (table_commit_addr == table_scrub_read_addr)) ||
      (table_posted_valid && (table_posted_addr == table_scrub_read_addr));

  // A write to the word before a chosen read is made is read by it, so it stales nothing.
  assign table_scrub_seen = table_scrub_written &&
                            !(table_scrub_chosen_q && !table_scrub_chosen_write_q);

  om_dir_scrub #(
      .ADDR_BITS(ADDR_BITS),
      .WORD_BITS(DATA_BITS)
  ) u_scrub (
      .clk                (clk),
      .rst_n              (rst_n),
      .scrub_enable       (table_scrub_enable),
      .scrub_interval     (table_scrub_interval),
      .scrub_req          (table_scrub_req),
      .scrub_req_write    (table_scrub_write),
      .scrub_req_addr     (table_scrub_req_addr),
      .scrub_req_word     (table_scrub_word),
      .scrub_grant        (table_scrub_take),
      .scrub_read_addr    (table_scrub_read_addr),
      .scrub_result_valid (table_scrub_result),
      .scrub_result_single(table_scrub_single),
      .scrub_result_double(table_scrub_double),
      .scrub_result_word  (table_scrub_data),
      .scrub_write_seen   (table_scrub_seen),
      .scrub_write_addr   (table_scrub_read_addr),
      .scrub_pass         (table_scrub_pass)
  );

  generate
    for (codeword = 0; codeword < CODEWORDS; codeword = codeword + 1) begin : g_scrub_encode
      om_secded_enc72 u_enc (
          .data(table_scrub_word[OM_DATA64*codeword+:OM_DATA64]),
          .code(table_scrub_code[OM_CODE_BITS*codeword+:OM_CODE_BITS])
      );
    end
  endgenerate

  // An address is the row above the bank, so a scan takes every bank of a row before the next.
  wire [BANK_INDEX_BITS-1:0] table_commit_bank;
  wire [BANK_INDEX_BITS-1:0] table_posted_bank;
  wire [BANK_INDEX_BITS-1:0] table_scrub_bank;
  wire [BANK_INDEX_BITS-1:0] table_scrub_read_bank;
  wire [       ROW_BITS-1:0] table_commit_row;
  wire [       ROW_BITS-1:0] table_posted_row;
  wire [       ROW_BITS-1:0] table_scrub_read_row;

  generate
    if (BANK_BITS > 0) begin : g_banked
      assign table_commit_bank = table_commit_addr[BANK_BITS-1:0];
      assign table_posted_bank = table_posted_addr[BANK_BITS-1:0];
      assign table_scrub_bank = table_scrub_req_addr[BANK_BITS-1:0];
      assign table_scrub_read_bank = table_scrub_read_addr[BANK_BITS-1:0];
    end else begin : g_single
      assign table_commit_bank = 1'b0;
      assign table_posted_bank = 1'b0;
      assign table_scrub_bank = 1'b0;
      assign table_scrub_read_bank = 1'b0;
    end
  endgenerate

  assign table_commit_row = table_commit_addr[ADDR_BITS-1:BANK_BITS];
  assign table_posted_row = table_posted_addr[ADDR_BITS-1:BANK_BITS];
  assign table_scrub_read_row = table_scrub_read_addr[ADDR_BITS-1:BANK_BITS];

  // The scrub access is chosen a cycle before it can be made and waits in registers, so that the
  // bank's enable and write enable start at flops rather than behind the scrubber's due check,
  // which missed the clock at the rule table's 16 banks. Once chosen, the access's word is the
  // scrubber's read address and its data the scrubber's held word, neither of which moves until
  // the access is made.
  wire table_scrub_cancel;
  wire table_scrub_end;

  assign table_scrub_take = table_scrub_req && !table_scrub_chosen_q;

  // a write-back is dropped by a write to its word, or by the posted head that targets it
  assign table_scrub_cancel = table_scrub_chosen_q && table_scrub_chosen_write_q &&
                              table_scrub_written;
  assign table_scrub_end = table_scrub_grant || table_scrub_cancel;

  // Each bank has copies of the chosen access's state, registered from the next state of the
  // shared registers: a write-back waits, the access can be made (a read cannot while its event
  // is held), and the access has aged. The bank's write decision starts at these flops, because a
  // shared flag with a fan-out to every bank missed the clock on the way to the macros' enables.
  reg  [BANKS-1:0] table_scrub_write_bank_q;
  reg  [BANKS-1:0] table_scrub_ready_bank_q;
  reg  [BANKS-1:0] table_scrub_aged_write_bank_q;
  reg  [BANKS-1:0] table_scrub_aged_read_bank_q;

  // Write slots per bank: lookups first, then the sweep and the commit, then the posted head and
  // the chosen scrub access. An aged scrub access takes the posted head's place on its bank,
  // unless it is a read held behind a lookup's event, which cannot use the cycle, or a write-back
  // that the head drops, so the head keeps it.
  wire [BANKS-1:0] table_commit_here;
  wire [BANKS-1:0] table_posted_here;
  wire [BANKS-1:0] table_posted_target;
  wire [BANKS-1:0] table_posted_bank_land;
  wire [BANKS-1:0] table_scrub_pick;
  wire [BANKS-1:0] table_scrub_bank_grant;
  wire             table_scrub_write_kept;

  assign table_scrub_write_kept = !(table_posted_valid &&
                                    (table_posted_addr == table_scrub_read_addr));

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_slot
      wire aged_here = table_scrub_aged_read_bank_q[bank] ||
                       (table_scrub_aged_write_bank_q[bank] && table_scrub_write_kept);

      assign table_commit_here[bank] = table_commit_write && (table_commit_bank == bank);
      assign table_posted_here[bank] = table_posted_valid && (table_posted_bank == bank);
      assign table_posted_target[bank] = table_posted_here[bank] && !aged_here;
      assign table_posted_bank_land[bank] = !table_sweep_en && !table_commit_here[bank] &&
                                            table_posted_target[bank] && !table_read[bank];
      assign table_scrub_pick[bank] = !table_sweep_en && !table_commit_here[bank] &&
                                      table_scrub_ready_bank_q[bank] && !table_posted_target[bank];
      assign table_scrub_bank_grant[bank] = table_scrub_pick[bank] && !table_read[bank];
    end
  endgenerate

  assign table_posted_land = |table_posted_bank_land;
  assign table_scrub_grant = |table_scrub_bank_grant;

  // scrub age, free cycles of the chosen access's bank that updates took from it
  reg  [OM_SCRUB_AGE_BITS-1:0] table_scrub_age_q;
  wire                         table_scrub_bank_taken;
  wire                         table_scrub_passed;

  assign table_scrub_bank_taken = |(table_scrub_chosen_bank_q &
                                    (table_posted_bank_land | table_commit_here));
  assign table_scrub_aged = table_scrub_chosen_q &&
                            (table_scrub_age_q == OM_SCRUB_AGE[OM_SCRUB_AGE_BITS-1:0]);
  assign table_scrub_passed = table_scrub_chosen_q && !table_scrub_aged && table_scrub_bank_taken;

  // next state of the chosen access
  wire                         table_scrub_chosen_next;
  wire                         table_scrub_chosen_write_next;
  wire [            BANKS-1:0] table_scrub_chosen_bank_next;
  wire [OM_SCRUB_AGE_BITS-1:0] table_scrub_age_next;
  wire                         table_scrub_aged_next;
  wire                         table_scrub_held_next;

  assign table_scrub_chosen_next = table_scrub_take || (table_scrub_chosen_q && !table_scrub_end);
  assign table_scrub_chosen_write_next = table_scrub_take ? table_scrub_write :
                                         !table_scrub_end && table_scrub_chosen_write_q;
  assign table_scrub_chosen_bank_next = table_scrub_take ?
      {{(BANKS - 1) {1'b0}}, 1'b1} << table_scrub_bank :
      table_scrub_end ? {BANKS{1'b0}} : table_scrub_chosen_bank_q;
  assign table_scrub_age_next = table_scrub_end ? {OM_SCRUB_AGE_BITS{1'b0}} :
                                table_scrub_passed ? table_scrub_age_q + 1'b1 : table_scrub_age_q;
  assign table_scrub_aged_next = table_scrub_chosen_next &&
      (table_scrub_age_next == OM_SCRUB_AGE[OM_SCRUB_AGE_BITS-1:0]);
  assign table_scrub_held_next = table_scrub_event && table_event_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_scrub_chosen_q          <= 1'b0;
      table_scrub_chosen_write_q    <= 1'b0;
      table_scrub_chosen_bank_q     <= {BANKS{1'b0}};
      table_scrub_age_q             <= {OM_SCRUB_AGE_BITS{1'b0}};
      table_scrub_write_bank_q      <= {BANKS{1'b0}};
      table_scrub_ready_bank_q      <= {BANKS{1'b0}};
      table_scrub_aged_write_bank_q <= {BANKS{1'b0}};
      table_scrub_aged_read_bank_q  <= {BANKS{1'b0}};
    end else begin
      table_scrub_chosen_q <= table_scrub_chosen_next;
      table_scrub_chosen_write_q <= table_scrub_chosen_write_next;
      table_scrub_chosen_bank_q <= table_scrub_chosen_bank_next;
      table_scrub_age_q <= table_scrub_age_next;
      table_scrub_write_bank_q      <= table_scrub_chosen_write_next ?
                                       table_scrub_chosen_bank_next : {BANKS{1'b0}};
      table_scrub_ready_bank_q      <= (table_scrub_chosen_write_next || !table_scrub_held_next) ?
                                       table_scrub_chosen_bank_next : {BANKS{1'b0}};
      table_scrub_aged_write_bank_q <= (table_scrub_chosen_write_next && table_scrub_aged_next) ?
                                       table_scrub_chosen_bank_next : {BANKS{1'b0}};
      table_scrub_aged_read_bank_q  <= (!table_scrub_chosen_write_next && !table_scrub_held_next &&
                                        table_scrub_aged_next) ?
                                       table_scrub_chosen_bank_next : {BANKS{1'b0}};
    end
  end

  // banks
  wire [            BANKS-1:0] table_ram_en;
  wire [            BANKS-1:0] table_ram_we;
  wire [   BANKS*ROW_BITS-1:0] table_ram_row;
  wire [BANKS*STORED_BITS-1:0] table_ram_wdata;
  wire [BANKS*STORED_BITS-1:0] table_ram_rdata;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire                   cand_we;
      wire [   ROW_BITS-1:0] cand_row;
      wire [STORED_BITS-1:0] cand_code;

      // The enable and write enable follow the writers' requests rather than the grants, so that
      // they start at the bank's flops. The grants only steer the row and the code. A posted head
      // gives way in the write enable only to an aged read, as an aged write-back also writes.
      assign cand_we = table_sweep_en || table_commit_here[bank] ||
                       table_scrub_write_bank_q[bank] ||
                       (table_posted_here[bank] && !table_scrub_aged_read_bank_q[bank]);

      // The write row and code are chosen by the writers' targets alone. The lookup is the last
      // choice in front of the RAM, because its row arrives late in the cycle.
      assign cand_row = table_sweep_en ? table_sweep_row :
                        table_commit_here[bank] ? table_commit_row :
                        table_posted_target[bank] ? table_posted_row : table_scrub_read_row;
      assign cand_code = table_sweep_en ? {STORED_BITS{1'b0}} :
                         table_commit_here[bank] ? table_commit_code :
                         table_posted_target[bank] ? table_posted_code : table_scrub_code;

      assign table_ram_en[bank] = table_read[bank] || table_sweep_en || table_commit_here[bank] ||
                                  table_posted_here[bank] || table_scrub_ready_bank_q[bank];
      assign table_ram_we[bank] = !table_read[bank] && cand_we;
      assign table_ram_row[ROW_BITS*bank+:ROW_BITS] = table_read[bank] ? table_read_row : cand_row;
      assign table_ram_wdata[STORED_BITS*bank+:STORED_BITS] = cand_code;

      om_ram_sp #(
          .ADDR_BITS(ROW_BITS),
          .DATA_BITS(STORED_BITS),
          .HOLD     (0)
      ) u_ram (
          .clk      (clk),
          .ram_en   (table_ram_en[bank]),
          .ram_we   (table_ram_we[bank]),
          .ram_addr (table_ram_row[ROW_BITS*bank+:ROW_BITS]),
          .ram_wdata(table_ram_wdata[STORED_BITS*bank+:STORED_BITS]),
          .ram_rdata(table_ram_rdata[STORED_BITS*bank+:STORED_BITS])
      );
    end
  endgenerate

  // Read data: the codewords are registered as they leave the RAM and decoded in the cycle after.
  // A bank's flags count only when the bank was read, so a stale codeword raises no event.
  reg  [            BANKS-1:0] table_read_q;
  reg  [            BANKS-1:0] table_lookup_q2;
  reg  [            BANKS-1:0] table_bank_read_q2;
  reg                          table_scrub_read_q;
  reg                          table_scrub_read_q2;
  reg  [         ROW_BITS-1:0] table_read_row_q;
  reg  [         ROW_BITS-1:0] table_read_row_q2;
  reg  [BANKS*STORED_BITS-1:0] table_code_q;
  wire [            BANKS-1:0] table_bank_read_q;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_read
      assign table_bank_read_q[bank] = table_read_q[bank] ||
                                       (table_scrub_read_q && (table_scrub_read_bank == bank));

      always @(posedge clk) begin
        if (table_bank_read_q[bank]) begin
          table_code_q[STORED_BITS*bank+:STORED_BITS] <=
              table_ram_rdata[STORED_BITS*bank+:STORED_BITS];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_read_q        <= {BANKS{1'b0}};
      table_lookup_q2     <= {BANKS{1'b0}};
      table_bank_read_q2  <= {BANKS{1'b0}};
      table_scrub_read_q  <= 1'b0;
      table_scrub_read_q2 <= 1'b0;
    end else begin
      table_read_q        <= table_read;
      table_lookup_q2     <= table_read_q;
      table_bank_read_q2  <= table_bank_read_q;
      table_scrub_read_q  <= table_scrub_grant && !table_scrub_chosen_write_q;
      table_scrub_read_q2 <= table_scrub_read_q;
    end
  end

  always @(posedge clk) begin
    table_read_row_q  <= table_read_row;
    table_read_row_q2 <= table_read_row_q;
  end

  wire [BANKS*CODEWORDS-1:0] table_dec_single;
  wire [BANKS*CODEWORDS-1:0] table_dec_double;
  wire [BANKS*CODEWORDS*SYND_BITS-1:0] table_dec_syndrome;
  wire [BANKS*CODEWORDS-1:0] table_single;
  wire [BANKS*CODEWORDS-1:0] table_double;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_decode
      for (codeword = 0; codeword < CODEWORDS; codeword = codeword + 1) begin : g_codeword
        localparam INDEX = CODEWORDS * bank + codeword;

        om_secded_dec72 u_dec (
            .code    (table_code_q[OM_CODE_BITS*INDEX+:OM_CODE_BITS]),
            .data    (table_rd_data[OM_DATA64*INDEX+:OM_DATA64]),
            .single  (table_dec_single[INDEX]),
            .double  (table_dec_double[INDEX]),
            .syndrome(table_dec_syndrome[SYND_BITS*INDEX+:SYND_BITS])
        );

        assign table_single[INDEX] = table_bank_read_q2[bank] && table_dec_single[INDEX];
        assign table_double[INDEX] = table_bank_read_q2[bank] && table_dec_double[INDEX];
      end

      assign table_rd_ue[bank] = table_lookup_q2[bank] && (|table_double[CODEWORDS*bank+:CODEWORDS]);
    end
  endgenerate

  // scrub result, from the bank that the scrubber read
  assign table_scrub_result = table_scrub_read_q2;

  generate
    if (BANK_BITS > 0) begin : g_scrub_bank
      assign table_scrub_single = |table_single[CODEWORDS*table_scrub_read_bank+:CODEWORDS];
      assign table_scrub_double = |table_double[CODEWORDS*table_scrub_read_bank+:CODEWORDS];
      assign table_scrub_data   = table_rd_data[DATA_BITS*table_scrub_read_bank+:DATA_BITS];
    end else begin : g_scrub_word
      assign table_scrub_single = |table_single;
      assign table_scrub_double = |table_double;
      assign table_scrub_data   = table_rd_data;
    end
  endgenerate

  // Error pick: the lowest bank with an error, and in it the lowest uncorrectable codeword, else
  // the lowest corrected one. Each bank and codeword is tested against a mask of those below it
  // and the picked fields are or-ed, because a chain of choices over the rule table's 96
  // codewords missed the clock.
  function [PICK_BITS-1:0] pick_error;
    input [BANKS-1:0] banks;
    input [BANKS*CODEWORDS-1:0] single;
    input [BANKS*CODEWORDS-1:0] double;
    input [BANKS*CODEWORDS*SYND_BITS-1:0] syndrome;
    integer bank_index;
    integer codeword_index;
    integer first;
    reg [BANKS-1:0] bank_error;
    reg [BANKS-1:0] bank_double;
    reg [BANKS-1:0] bank_first;
    reg [BANKS*(3+SYND_BITS)-1:0] bank_fields;
    reg [CODEWORDS-1:0] wanted;
    reg [CODEWORDS-1:0] codeword_first;
    begin
      bank_fields = {(BANKS * (3 + SYND_BITS)) {1'b0}};
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
        first = CODEWORDS * bank_index;
        bank_double[bank_index] = |double[first+:CODEWORDS];
        bank_error[bank_index] = banks[bank_index] &&
            (bank_double[bank_index] || (|single[first+:CODEWORDS]));
        wanted = bank_double[bank_index] ? double[first+:CODEWORDS] : single[first+:CODEWORDS];
        for (
            codeword_index = 0; codeword_index < CODEWORDS; codeword_index = codeword_index + 1
        ) begin
          codeword_first[codeword_index] = wanted[codeword_index] &&
              !(|(wanted & ~({CODEWORDS{1'b1}} << codeword_index)));
          bank_fields[(3+SYND_BITS)*bank_index+:3+SYND_BITS] =
              bank_fields[(3+SYND_BITS)*bank_index+:3+SYND_BITS] |
              ({(3 + SYND_BITS) {codeword_first[codeword_index]}} &
               {codeword_index[2:0], syndrome[SYND_BITS*(first+codeword_index)+:SYND_BITS]});
        end
      end

      pick_error = {PICK_BITS{1'b0}};
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
        bank_first[bank_index] = bank_error[bank_index] &&
            !(|(bank_error & ~({BANKS{1'b1}} << bank_index)));
        pick_error = pick_error | ({PICK_BITS{bank_first[bank_index]}} & {
          1'b1,
          bank_double[bank_index],
          bank_index[BANK_INDEX_BITS-1:0],
          bank_fields[(3+SYND_BITS)*bank_index+:3+SYND_BITS]
        });
      end
    end
  endfunction

  wire [      PICK_BITS-1:0] table_lookup_pick;
  wire [      PICK_BITS-1:0] table_scrub_pick_now;
  wire [BANK_INDEX_BITS-1:0] table_lookup_bank;
  wire [BANK_INDEX_BITS-1:0] table_scrub_event_bank;
  wire [          BANKS-1:0] table_scrub_banks;

  assign table_scrub_banks = table_scrub_read_q2 ? table_bank_read_q2 & ~table_lookup_q2 :
                                                   {BANKS{1'b0}};
  assign table_lookup_pick = pick_error(
      table_lookup_q2, table_single, table_double, table_dec_syndrome
  );
  assign table_scrub_pick_now = pick_error(
      table_scrub_banks, table_single, table_double, table_dec_syndrome
  );

  assign table_rd_event = table_lookup_pick[PICK_BITS-1];
  assign table_rd_event_ue = table_lookup_pick[PICK_BITS-2];
  assign table_lookup_bank = table_lookup_pick[SYND_BITS+3+:BANK_INDEX_BITS];
  assign table_rd_event_codeword = table_lookup_pick[SYND_BITS+:3];
  assign table_rd_event_syndrome = table_lookup_pick[SYND_BITS-1:0];

  // A scrub event that meets a lookup's event waits in a register, holding back the next scrub
  // read until it has gone out.
  reg  [PICK_BITS-1:0] table_scrub_held_pick_q;
  reg  [ ROW_BITS-1:0] table_scrub_held_row_q;
  wire [PICK_BITS-1:0] table_scrub_out_pick;
  wire [ ROW_BITS-1:0] table_scrub_out_row;

  assign table_scrub_out_pick = table_scrub_held_q ? table_scrub_held_pick_q : table_scrub_pick_now;
  assign table_scrub_out_row = table_scrub_held_q ? table_scrub_held_row_q : table_scrub_read_row;
  assign table_scrub_event = table_scrub_out_pick[PICK_BITS-1];
  assign table_scrub_event_ue = table_scrub_out_pick[PICK_BITS-2];
  assign table_scrub_event_bank = table_scrub_out_pick[SYND_BITS+3+:BANK_INDEX_BITS];
  assign table_scrub_event_codeword = table_scrub_out_pick[SYND_BITS+:3];
  assign table_scrub_event_syndrome = table_scrub_out_pick[SYND_BITS-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_scrub_held_q <= 1'b0;
    else table_scrub_held_q <= table_scrub_event && table_event_busy;
  end

  always @(posedge clk) begin
    if (!table_scrub_held_q) begin
      table_scrub_held_pick_q <= table_scrub_pick_now;
      table_scrub_held_row_q  <= table_scrub_read_row;
    end
  end

  generate
    if (BANK_BITS > 0) begin : g_event_addr
      assign table_rd_event_addr = {table_read_row_q2, table_lookup_bank};
      assign table_scrub_event_addr = {table_scrub_out_row, table_scrub_event_bank};
    end else begin : g_event_row
      assign table_rd_event_addr = table_read_row_q2;
      assign table_scrub_event_addr = table_scrub_out_row;

      wire bank_unused = &{1'b0, table_lookup_bank, table_scrub_event_bank};
    end
  endgenerate

  assign table_waiting = !table_commit_empty || table_posted_valid || table_scrub_req ||
                         table_scrub_chosen_q;

  // occupancy that only the checker reads, and the request's row, which the chosen access holds
  wire table_unused = &{1'b0, table_commit_count, table_scrub_req_addr};

endmodule
