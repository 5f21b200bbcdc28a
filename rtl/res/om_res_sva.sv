module om_res_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        res_valid_s48,
    input logic [15:0] res_tag_s48,
    input logic [ 3:0] res_eng_hit_s48,
    input logic [31:0] res_eng_len_s48,
    input logic [79:0] res_eng_result_s48,
    input logic [ 3:0] res_eng_poison_s48,
    input logic        res_bin_hit_s48,
    input logic        res_dir_poison_s48,
    input logic        res_def_valid_s48,
    input logic [ 7:0] res_def_len_s48,
    input logic [19:0] res_def_result_s48,
    input logic        res_spt_hit_s48,
    input logic [ 7:0] res_spt_len_s48,
    input logic [19:0] res_spt_result_s48,
    input logic        res_vdef_valid_s48,
    input logic [19:0] res_vdef_result_s48,
    input logic        res_vdef_poison_s48,
    input logic        res_valid_s49,
    input logic        res_valid_s50,
    input logic [47:0] res_tdata_s50,
    input logic        res_fifo_push,
    input logic        res_fifo_full,
    input logic        res_fifo_empty,
    input logic        m_res_tvalid,
    input logic        m_res_tready,
    input logic [47:0] m_res_tdata,
    input logic        res_credit_return,
    input logic        res_empty,
    input logic        res_cnt_lookup,
    input logic        res_cnt_hit,
    input logic        res_cnt_miss,
    input logic        res_cnt_poison,
    input logic        res_cnt_spt
);

  `include "om_defs.vh"

  localparam BOARD_BITS = 7;
  localparam BOARD_DEPTH = 1 << BOARD_BITS;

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

  // resolution as the specification orders it
  typedef struct packed {
    logic        from_spt;
    logic [1:0]  status;
    logic [7:0]  len;
    logic [19:0] result;
  } answer_t;

  answer_t expected_s48;
  answer_t expected_s49;
  answer_t expected_s50;
  logic [15:0] tag_s49;
  logic [15:0] tag_s50;
  logic valid_s49;
  logic valid_s50;

  always_comb begin
    logic        found;
    logic [ 7:0] best_len;
    logic [19:0] best_result;

    found = 1'b0;
    best_len = 8'd0;
    best_result = 20'd0;
    expected_s48 = '0;
    if (res_bin_hit_s48) begin
      for (int e = 0; e < OM_ENGINES; e++) begin
        if (res_eng_hit_s48[e] && (!found || res_eng_len_s48[8*e+:8] > best_len)) begin
          found = 1'b1;
          best_len = res_eng_len_s48[8*e+:8];
          best_result = res_eng_result_s48[20*e+:20];
        end
      end
      if (res_def_valid_s48 && (!found || res_def_len_s48 > best_len)) begin
        found = 1'b1;
        best_len = res_def_len_s48;
        best_result = res_def_result_s48;
      end
    end else if (res_spt_hit_s48) begin
      found = 1'b1;
      best_len = res_spt_len_s48;
      best_result = res_spt_result_s48;
      expected_s48.from_spt = 1'b1;
    end
    if (!found && res_vdef_valid_s48) begin
      found = 1'b1;
      best_len = 8'd0;
      best_result = res_vdef_result_s48;
    end
    if (res_dir_poison_s48 || res_vdef_poison_s48 || (|res_eng_poison_s48)) begin
      expected_s48.status   = OM_STATUS_POISON;
      expected_s48.from_spt = 1'b0;
    end else if (found) begin
      expected_s48.status = OM_STATUS_HIT;
      expected_s48.len = best_len;
      expected_s48.result = best_result;
    end else begin
      expected_s48.status = OM_STATUS_MISS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s49 <= 1'b0;
      valid_s50 <= 1'b0;
    end else begin
      valid_s49 <= res_valid_s48;
      valid_s50 <= valid_s49;
    end
  end

  always_ff @(posedge clk) begin
    expected_s49 <= expected_s48;
    expected_s50 <= expected_s49;
    tag_s49 <= res_tag_s48;
    tag_s50 <= tag_s49;
  end

  a_pipeline_valid :
  assert property (res_valid_s49 == valid_s49 && res_valid_s50 == valid_s50)
  else $error("result stage valid lost or invented");

  a_resolution :
  assert property (res_valid_s50 |-> res_tdata_s50 == {
    tag_s50, 2'b00, expected_s50.status, expected_s50.len, expected_s50.result
  })
  else
    $error(
        "result %h, expected status %0d length %0d result %h",
        res_tdata_s50,
        expected_s50.status,
        expected_s50.len,
        expected_s50.result
    );

  // counter strobes
  a_count_lookup :
  assert property (res_cnt_lookup == res_valid_s50)
  else $error("lookup count strobe differs from a result");

  a_count_status :
  assert property (res_cnt_lookup ? $onehot(
      {res_cnt_hit, res_cnt_miss, res_cnt_poison}
  ) : !(res_cnt_hit || res_cnt_miss || res_cnt_poison || res_cnt_spt))
  else $error("status count strobes wrong");

  a_count_spt :
  assert property (res_valid_s50 |-> res_cnt_spt == expected_s50.from_spt)
  else $error("short-prefix answer count strobe wrong");

  // results leave in the order they were resolved, each once
  logic [          47:0] board       [0:BOARD_DEPTH-1];
  logic [BOARD_BITS-1:0] board_head;
  logic [BOARD_BITS-1:0] board_tail;
  logic [  BOARD_BITS:0] board_count;
  logic                  transfer;

  assign transfer = m_res_tvalid && m_res_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      board_head  <= '0;
      board_tail  <= '0;
      board_count <= '0;
    end else begin
      if (res_valid_s50) board_tail <= board_tail + 1'b1;
      if (transfer) board_head <= board_head + 1'b1;
      board_count <= board_count + (BOARD_BITS + 1)'(res_valid_s50) - (BOARD_BITS + 1)'(transfer);
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid_s50) board[board_tail] <= res_tdata_s50;
  end

  a_transfer_has_result :
  assert property (transfer |-> board_count != 0)
  else $error("result transferred with none resolved");

  a_transfer_in_order :
  assert property (transfer |-> m_res_tdata == board[board_head])
  else $error("result %h leaves out of order, expected %h", m_res_tdata, board[board_head]);

  a_within_credits :
  assert property (board_count + (BOARD_BITS + 1)'(res_valid_s50) + (BOARD_BITS + 1)'(res_valid_s49) <=
                   (BOARD_BITS + 1)'(OM_RESULT_CREDITS))
  else $error("more results in flight than result credits");

  a_fifo_no_overflow :
  assert property (res_fifo_push |-> !res_fifo_full)
  else $error("result pushed into a full FIFO");

  a_bypass :
  assert property (res_valid_s50 && res_fifo_empty && (!m_res_tvalid || m_res_tready) |=>
      m_res_tvalid && m_res_tdata == $past(
      res_tdata_s50
  ))
  else $error("result not presented the cycle after stage 50 with the path free");

  // stream rules
  a_tvalid_held :
  assert property (m_res_tvalid && !m_res_tready |=> m_res_tvalid && $stable(m_res_tdata))
  else $error("result tvalid dropped or tdata changed before the transfer");

  a_credit_on_transfer :
  assert property (res_credit_return == transfer)
  else $error("credit return differs from a result transfer");

  a_result_format :
  assert property (m_res_tvalid |-> m_res_tdata[31:30] == 2'b00 && m_res_tdata[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB] != 2'd3 &&
      (m_res_tdata[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB] == OM_STATUS_HIT ||
       m_res_tdata[OM_RES_LEN_MSB:OM_RES_RESULT_LSB] == '0))
  else $error("result word %h malformed", m_res_tdata);

  a_empty :
  assert property (res_empty == (!res_valid_s49 && !res_valid_s50 && board_count == 0))
  else $error("empty flag wrong with %0d results held", board_count);

  a_known :
  assert property (!$isunknown(
      {m_res_tvalid, res_credit_return, res_empty, res_cnt_lookup}
  ) && (!m_res_tvalid || !$isunknown(
      m_res_tdata
  )))
  else $error("result control or data unknown");

  // from the second clock edge on: a random start state has no falling reset edge, so the
  // asynchronous reset takes hold in simulation only at the first clock edge
  a_no_result_in_reset :
  assert property (disable iff (1'b0) !rst_n && edge_seen |-> !m_res_tvalid && !res_credit_return)
  else $error("result valid in reset");

endmodule

bind om_res om_res_sva u_om_res_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .res_valid_s48      (res_valid_s48),
    .res_tag_s48        (res_tag_s48),
    .res_eng_hit_s48    (res_eng_hit_s48),
    .res_eng_len_s48    (res_eng_len_s48),
    .res_eng_result_s48 (res_eng_result_s48),
    .res_eng_poison_s48 (res_eng_poison_s48),
    .res_bin_hit_s48    (res_bin_hit_s48),
    .res_dir_poison_s48 (res_dir_poison_s48),
    .res_def_valid_s48  (res_def_valid_s48),
    .res_def_len_s48    (res_def_len_s48),
    .res_def_result_s48 (res_def_result_s48),
    .res_spt_hit_s48    (res_spt_hit_s48),
    .res_spt_len_s48    (res_spt_len_s48),
    .res_spt_result_s48 (res_spt_result_s48),
    .res_vdef_valid_s48 (res_vdef_valid_s48),
    .res_vdef_result_s48(res_vdef_result_s48),
    .res_vdef_poison_s48(res_vdef_poison_s48),
    .res_valid_s49      (res_valid_s49),
    .res_valid_s50      (res_valid_s50),
    .res_tdata_s50      (res_tdata_s50),
    .res_fifo_push      (res_fifo_push),
    .res_fifo_full      (res_fifo_full),
    .res_fifo_empty     (res_fifo_empty),
    .m_res_tvalid       (m_res_tvalid),
    .m_res_tready       (m_res_tready),
    .m_res_tdata        (m_res_tdata),
    .res_credit_return  (res_credit_return),
    .res_empty          (res_empty),
    .res_cnt_lookup     (res_cnt_lookup),
    .res_cnt_hit        (res_cnt_hit),
    .res_cnt_miss       (res_cnt_miss),
    .res_cnt_poison     (res_cnt_poison),
    .res_cnt_spt        (res_cnt_spt)
);
