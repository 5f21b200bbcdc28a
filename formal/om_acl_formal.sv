module om_acl_formal #(
    parameter ACL_WORD_BITS = 2,
    parameter ACL_ROW_BITS  = 1
) (
    input logic          clk,
    input logic          rst_n,
    input logic          classify_s1,
    input logic          family_s1,
    input logic [   5:0] number_s1,
    input logic [   9:0] tok,
    input logic [1023:0] src_cut,
    input logic [1023:0] dst_cut,
    input logic [ 127:0] sport_cut,
    input logic [ 127:0] dport_cut,
    input logic [  63:0] proto_cut,
    input logic [ 127:0] src_s49,
    input logic [ 127:0] dst_s49,
    input logic [  15:0] sport_s49,
    input logic [  15:0] dport_s49,
    input logic [   7:0] proto_s49,
    input logic          root_wr_valid,
    input logic [   6:0] root_wr_index,
    input logic [  63:0] root_wr_data,
    input logic          word_wr_valid,
    input logic [   2:0] word_wr_level,
    input logic [   9:0] word_wr_word,
    input logic [ 255:0] word_wr_data,
    input logic          word_wr_commit,
    input logic          rule_wr_valid,
    input logic [  13:0] rule_wr_addr,
    input logic [ 383:0] rule_wr_data,
    input logic          rule_wr_commit,
    input logic [  15:0] scrub_interval
);

  `include "om_acl_defs.vh"

  localparam LEVELS = OM_ACL_LEVELS;
  localparam RULE_RAM = LEVELS + 1;

  logic [  1:0] status_s54;
  logic [ 15:0] rule_s54;
  logic         root_wr_ready;
  logic         word_wr_ready;
  logic         rule_wr_ready;
  logic [  8:0] posted_landed;
  logic         init_done;
  logic         write_waiting;
  logic [  9:0] scrub_pass;
  logic [  9:0] err_valid;
  logic [339:0] err_info;
  logic         tok_root_s1;
  logic [  7:0] tok_level_early;
  logic         tok_rule_s46;

  om_acl #(
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS (ACL_ROW_BITS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .acl_classify_s1    (classify_s1),
      .acl_family_s1      (family_s1),
      .acl_number_s1      (number_s1),
      .acl_tok_root_s1    (tok_root_s1),
      .acl_tok_level_early(tok_level_early),
      .acl_tok_rule_s46   (tok_rule_s46),
      .acl_src_cut        (src_cut),
      .acl_dst_cut        (dst_cut),
      .acl_sport_cut      (sport_cut),
      .acl_dport_cut      (dport_cut),
      .acl_proto_cut      (proto_cut),
      .acl_src_s49        (src_s49),
      .acl_dst_s49        (dst_s49),
      .acl_sport_s49      (sport_s49),
      .acl_dport_s49      (dport_s49),
      .acl_proto_s49      (proto_s49),
      .acl_status_s54     (status_s54),
      .acl_rule_s54       (rule_s54),
      .acl_root_wr_valid  (root_wr_valid),
      .acl_root_wr_ready  (root_wr_ready),
      .acl_root_wr_index  (root_wr_index),
      .acl_root_wr_data   (root_wr_data),
      .acl_word_wr_valid  (word_wr_valid),
      .acl_word_wr_ready  (word_wr_ready),
      .acl_word_wr_level  (word_wr_level),
      .acl_word_wr_word   (word_wr_word),
      .acl_word_wr_data   (word_wr_data),
      .acl_word_wr_commit (word_wr_commit),
      .acl_rule_wr_valid  (rule_wr_valid),
      .acl_rule_wr_ready  (rule_wr_ready),
      .acl_rule_wr_addr   (rule_wr_addr),
      .acl_rule_wr_data   (rule_wr_data),
      .acl_rule_wr_commit (rule_wr_commit),
      .acl_posted_landed  (posted_landed),
      .acl_scrub_interval (scrub_interval),
      .acl_init_done      (init_done),
      .acl_write_waiting  (write_waiting),
      .acl_scrub_pass     (scrub_pass),
      .acl_err_valid      (err_valid),
      .acl_err_info       (err_info)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign tok_root_s1     = tok[0];
  assign tok_level_early = tok[LEVELS:1];
  assign tok_rule_s46    = tok[RULE_RAM];

  // The key port, the update engine and the tokens are free inputs. The RAMs are a stand-in with
  // free read data, and the proof script makes the walk state that the root table and each level
  // pass on free, so every walk is covered.
  always @(*) begin
    if (!started) assume (!rst_n);

    // traffic only after the sweep
    if (!rst_n || !init_done) assume (!classify_s1 && tok == '0);
  end

endmodule

// A token takes a slot in which no key entered at the key port, and reaches each RAM at that
// RAM's read stage. The read slots of every RAM are the slots of the classified keys, so a token
// never meets a read.
module om_acl_slots (
    input logic       clk,
    input logic       rst_n,
    input logic       acl_classify_s1,
    input logic       acl_init_done,
    input logic       acl_sweep_root,
    input logic       acl_sweep_words,
    input logic       acl_sweep_rows,
    input logic       acl_scrub_on,
    input logic       acl_valid_s2,
    input logic [8:0] walk_valid,
    input logic       acl_tok_root_s2,
    input logic [7:0] acl_tok_level,
    input logic       acl_tok_rule_s47
);

  `include "om_acl_defs.vh"

  localparam LEVELS = OM_ACL_LEVELS;

  logic started = 1'b0;
  logic init_seen;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_seen <= 1'b0;
    else init_seen <= acl_init_done;
  end

  // classified keys by stage, bit n - 1 for the key that was in stage 1 n cycles ago
  logic [OM_STAGE_ACL_RULE_READ-2:0] classified;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) classified <= '0;
    else classified <= {classified[OM_STAGE_ACL_RULE_READ-3:0], acl_classify_s1};
  end

  always @(*) begin
    if (acl_tok_root_s2) assume (!classified[OM_STAGE_ACL_ROOT_READ-2]);
    for (int level = 0; level < LEVELS; level++) begin
      if (acl_tok_level[level]) begin
        assume (!classified[OM_STAGE_ACL_LEVEL0+OM_ACL_LEVEL_CYCLES*level-2]);
      end
    end
    if (acl_tok_rule_s47) assume (!classified[OM_STAGE_ACL_RULE_READ-2]);
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // the sweep ends once, before keys and scrubbing
      if (init_seen) assert (acl_init_done);
      if (acl_init_done) assert (!acl_sweep_root && !acl_sweep_words && !acl_sweep_rows);
      if (acl_scrub_on || classified != '0) assert (acl_init_done);

      // every RAM is read in its key's slot
      assert (acl_valid_s2 == classified[OM_STAGE_ACL_ROOT_READ-2]);
      for (int level = 0; level < LEVELS; level++) begin
        assert (walk_valid[level] == classified[OM_STAGE_ACL_LEVEL0+OM_ACL_LEVEL_CYCLES*level-2]);
      end
      assert (walk_valid[LEVELS] == classified[OM_STAGE_ACL_RULE_READ-2]);
    end
  end

endmodule

bind om_acl om_acl_slots u_om_acl_slots (
    .clk             (clk),
    .rst_n           (rst_n),
    .acl_classify_s1 (acl_classify_s1),
    .acl_init_done   (acl_init_done),
    .acl_sweep_root  (acl_sweep_root),
    .acl_sweep_words (acl_sweep_words),
    .acl_sweep_rows  (acl_sweep_rows),
    .acl_scrub_on    (acl_scrub_on),
    .acl_valid_s2    (acl_valid_s2),
    .walk_valid      (walk_valid),
    .acl_tok_root_s2 (acl_tok_root_s2),
    .acl_tok_level   (acl_tok_level),
    .acl_tok_rule_s47(acl_tok_rule_s47)
);

// Each table: a read or a token never meets the clearing sweep, and a token never meets a read.
module om_acl_table_slots #(
    parameter BANK_BITS = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      table_sweep_en,
    input logic [(1<<BANK_BITS)-1:0] table_read,
    input logic                      table_tok
);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always @(posedge clk) begin
    if (started && rst_n) begin
      if (table_read != '0) assert (!table_sweep_en);
      if (table_tok) assert (table_read == '0 && !table_sweep_en);
    end
  end

endmodule

bind om_acl_table om_acl_table_slots #(
    .BANK_BITS(BANK_BITS)
) u_om_acl_table_slots (
    .clk           (clk),
    .rst_n         (rst_n),
    .table_sweep_en(table_sweep_en),
    .table_read    (table_read),
    .table_tok     (table_tok)
);

// The word port reaches the addressed level alone, and its ready is that level's.
module om_acl_word_port (
    input logic       clk,
    input logic       rst_n,
    input logic       acl_word_wr_valid,
    input logic       acl_word_wr_ready,
    input logic [2:0] acl_word_wr_level,
    input logic [7:0] level_wr_valid,
    input logic [7:0] level_wr_ready
);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always @(posedge clk) begin
    if (started && rst_n) begin
      for (int level = 0; level < 8; level++) begin
        assert (level_wr_valid[level] == (acl_word_wr_valid && acl_word_wr_level == 3'(level)));
      end
      assert (acl_word_wr_ready == level_wr_ready[acl_word_wr_level]);
    end
  end

endmodule

bind om_acl om_acl_word_port u_om_acl_word_port (
    .clk(clk),
    .rst_n(rst_n),
    .acl_word_wr_valid(acl_word_wr_valid),
    .acl_word_wr_ready(acl_word_wr_ready),
    .acl_word_wr_level(acl_word_wr_level),
    .level_wr_valid({
      g_level[7].u_level.level_wr_valid,
      g_level[6].u_level.level_wr_valid,
      g_level[5].u_level.level_wr_valid,
      g_level[4].u_level.level_wr_valid,
      g_level[3].u_level.level_wr_valid,
      g_level[2].u_level.level_wr_valid,
      g_level[1].u_level.level_wr_valid,
      g_level[0].u_level.level_wr_valid
    }),
    .level_wr_ready(level_wr_ready)
);
