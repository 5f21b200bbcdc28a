module om_res (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        res_valid_s48,
    input  wire [15:0] res_tag_s48,
    input  wire [ 3:0] res_eng_hit_s48,
    input  wire [31:0] res_eng_len_s48,
    input  wire [79:0] res_eng_result_s48,
    input  wire [ 3:0] res_eng_poison_s48,
    input  wire        res_bin_hit_s48,
    input  wire        res_dir_poison_s48,
    input  wire        res_def_valid_s48,
    input  wire [ 7:0] res_def_len_s48,
    input  wire [19:0] res_def_result_s48,
    input  wire        res_spt_hit_s48,
    input  wire [ 7:0] res_spt_len_s48,
    input  wire [19:0] res_spt_result_s48,
    input  wire        res_vdef_valid_s48,
    input  wire [19:0] res_vdef_result_s48,
    input  wire        res_vdef_poison_s48,
    input  wire        res_urpf_s48,
    input  wire        res_source_s48,
    input  wire        res_allow_default_s48,
    input  wire [19:0] res_discard_lo,
    input  wire [19:0] res_discard_hi,
    output wire        m_res_tvalid,
    input  wire        m_res_tready,
    output wire [79:0] m_res_tdata,
    output wire        res_credit_return,
    output wire        res_empty,
    output wire        res_cnt_lookup,
    output wire        res_cnt_hit,
    output wire        res_cnt_miss,
    output wire        res_cnt_poison,
    output wire        res_cnt_spt,
    output wire        res_cnt_urpf_checked,
    output wire        res_cnt_urpf_fail,
    output wire        res_cnt_urpf_unknown
);

  `include "om_defs.vh"

  localparam FIFO_DEPTH_BITS = 6;
  localparam DEST_BITS = OM_RES_TAG_MSB + 1;
  localparam SOURCE_BITS = OM_RES_TDATA_BITS - DEST_BITS;

  // stage 49: best engine by pairs, then the two winners
  wire [   OM_LEN_BITS-1:0] eng_len   [0:OM_ENGINES-1];
  wire [OM_RESULT_BITS-1:0] eng_result[0:OM_ENGINES-1];

  genvar e;
  generate
    for (e = 0; e < OM_ENGINES; e = e + 1) begin : g_eng
      assign eng_len[e]    = res_eng_len_s48[OM_LEN_BITS*e+:OM_LEN_BITS];
      assign eng_result[e] = res_eng_result_s48[OM_RESULT_BITS*e+:OM_RESULT_BITS];
    end
  endgenerate

  wire                      pair_low_take_1;
  wire                      pair_low_hit;
  wire [   OM_LEN_BITS-1:0] pair_low_len;
  wire [OM_RESULT_BITS-1:0] pair_low_result;
  wire                      pair_high_take_3;
  wire                      pair_high_hit;
  wire [   OM_LEN_BITS-1:0] pair_high_len;
  wire [OM_RESULT_BITS-1:0] pair_high_result;
  wire                      best_take_high;
  wire                      res_best_hit_c;
  wire [   OM_LEN_BITS-1:0] res_best_len_c;
  wire [OM_RESULT_BITS-1:0] res_best_result_c;

  // The higher engine of a pair wins only when strictly longer, so equal lengths go to the lower
  // engine. Engine 0's answer is cleared when it misses, to leave zeros when no engine hits.
  assign pair_low_take_1 = res_eng_hit_s48[1] && (!res_eng_hit_s48[0] || (eng_len[1] > eng_len[0]));
  assign pair_low_hit = res_eng_hit_s48[0] || res_eng_hit_s48[1];
  assign pair_low_len = pair_low_take_1 ? eng_len[1] :
      res_eng_hit_s48[0] ? eng_len[0] : {OM_LEN_BITS{1'b0}};
  assign pair_low_result = pair_low_take_1 ? eng_result[1] :
      res_eng_hit_s48[0] ? eng_result[0] : {OM_RESULT_BITS{1'b0}};

  assign pair_high_take_3 = res_eng_hit_s48[3] && (!res_eng_hit_s48[2] || (eng_len[3] > eng_len[2]));
  assign pair_high_hit = res_eng_hit_s48[2] || res_eng_hit_s48[3];
  assign pair_high_len = pair_high_take_3 ? eng_len[3] : eng_len[2];
  assign pair_high_result = pair_high_take_3 ? eng_result[3] : eng_result[2];

  // winners of the two pairs
  assign best_take_high = pair_high_hit && (!pair_low_hit || (pair_high_len > pair_low_len));
  assign res_best_hit_c = pair_low_hit || pair_high_hit;
  assign res_best_len_c = best_take_high ? pair_high_len : pair_low_len;
  assign res_best_result_c = best_take_high ? pair_high_result : pair_low_result;

  reg                      res_valid_s49;
  reg [   OM_TAG_BITS-1:0] res_tag_s49;
  reg                      res_poison_s49;
  reg                      res_bin_hit_s49;
  reg                      res_eng_hit_s49;
  reg [   OM_LEN_BITS-1:0] res_eng_len_s49;
  reg [OM_RESULT_BITS-1:0] res_eng_result_s49;
  reg                      res_def_valid_s49;
  reg [   OM_LEN_BITS-1:0] res_def_len_s49;
  reg [OM_RESULT_BITS-1:0] res_def_result_s49;
  reg                      res_spt_hit_s49;
  reg [   OM_LEN_BITS-1:0] res_spt_len_s49;
  reg [OM_RESULT_BITS-1:0] res_spt_result_s49;
  reg                      res_vdef_valid_s49;
  reg [OM_RESULT_BITS-1:0] res_vdef_result_s49;
  reg                      res_urpf_s49;
  reg                      res_source_s49;
  reg                      res_allow_default_s49;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_s49 <= 1'b0;
    end else begin
      res_valid_s49 <= res_valid_s48;
    end
  end

  always @(posedge clk) begin
    res_tag_s49 <= res_tag_s48;
    res_poison_s49 <= res_dir_poison_s48 || res_vdef_poison_s48 || (|res_eng_poison_s48);
    res_bin_hit_s49 <= res_bin_hit_s48;
    res_eng_hit_s49 <= res_best_hit_c;
    res_eng_len_s49 <= res_best_len_c;
    res_eng_result_s49 <= res_best_result_c;
    res_def_valid_s49 <= res_def_valid_s48;
    res_def_len_s49 <= res_def_len_s48;
    res_def_result_s49 <= res_def_result_s48;
    res_spt_hit_s49 <= res_spt_hit_s48;
    res_spt_len_s49 <= res_spt_len_s48;
    res_spt_result_s49 <= res_spt_result_s48;
    res_vdef_valid_s49 <= res_vdef_valid_s48;
    res_vdef_result_s49 <= res_vdef_result_s48;
    res_urpf_s49 <= res_urpf_s48;
    res_source_s49 <= res_source_s48;
    res_allow_default_s49 <= res_allow_default_s48;
  end

  // loose check of each candidate, beside the selection below
  function discarded;
    input [OM_RESULT_BITS-1:0] result;
    input [OM_RESULT_BITS-1:0] first;
    input [OM_RESULT_BITS-1:0] last;
    begin
      discarded = (result >= first) && (result <= last);
    end
  endfunction

  wire eng_discard_c = discarded(res_eng_result_s49, res_discard_lo, res_discard_hi);
  wire def_discard_c = discarded(res_def_result_s49, res_discard_lo, res_discard_hi);
  wire spt_discard_c = discarded(res_spt_result_s49, res_discard_lo, res_discard_hi);
  wire vdef_discard_c = discarded(res_vdef_result_s49, res_discard_lo, res_discard_hi);
  wire eng_pass_c = !eng_discard_c && ((|res_eng_len_s49) || res_allow_default_s49);
  wire def_pass_c = !def_discard_c && ((|res_def_len_s49) || res_allow_default_s49);
  wire spt_pass_c = !spt_discard_c && ((|res_spt_len_s49) || res_allow_default_s49);
  wire vdef_pass_c = !vdef_discard_c && res_allow_default_s49;

  // stage 50: final answer
  reg res_hit_c;
  reg [OM_LEN_BITS-1:0] res_len_c;
  reg [OM_RESULT_BITS-1:0] res_result_c;
  reg [1:0] res_status_c;
  reg res_from_spt_c;
  reg res_pass_c;

  always @(*) begin
    {res_hit_c, res_len_c, res_result_c, res_from_spt_c, res_pass_c} =
        {(OM_LEN_BITS + OM_RESULT_BITS + 3) {1'b0}};
    if (res_bin_hit_s49) begin
      if (res_eng_hit_s49 && (!res_def_valid_s49 || (res_eng_len_s49 >= res_def_len_s49))) begin
        res_hit_c = 1'b1;
        res_len_c = res_eng_len_s49;
        res_result_c = res_eng_result_s49;
        res_pass_c = eng_pass_c;
      end else if (res_def_valid_s49) begin
        res_hit_c = 1'b1;
        res_len_c = res_def_len_s49;
        res_result_c = res_def_result_s49;
        res_pass_c = def_pass_c;
      end
    end else if (res_spt_hit_s49) begin
      res_hit_c = 1'b1;
      res_len_c = res_spt_len_s49;
      res_result_c = res_spt_result_s49;
      res_from_spt_c = 1'b1;
      res_pass_c = spt_pass_c;
    end
    if (!res_hit_c && res_vdef_valid_s49) begin
      res_hit_c = 1'b1;
      res_result_c = res_vdef_result_s49;
      res_pass_c = vdef_pass_c;
    end
    if (res_poison_s49) begin
      res_status_c = OM_STATUS_POISON;
      res_len_c = {OM_LEN_BITS{1'b0}};
      res_result_c = {OM_RESULT_BITS{1'b0}};
      res_from_spt_c = 1'b0;
    end else if (res_hit_c) begin
      res_status_c = OM_STATUS_HIT;
    end else begin
      res_status_c = OM_STATUS_MISS;
    end
  end

  reg                 res_valid_s50;
  reg                 res_from_spt_s50;
  reg                 res_urpf_s50;
  reg                 res_source_s50;
  reg [DEST_BITS-1:0] res_tdata_s50;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_s50 <= 1'b0;
    end else begin
      res_valid_s50 <= res_valid_s49;
    end
  end

  always @(posedge clk) begin
    res_from_spt_s50 <= res_from_spt_c;
    res_urpf_s50 <= res_urpf_s49;
    res_source_s50 <= res_source_s49;
    res_tdata_s50 <= {res_tag_s49, 2'b00, res_status_c, res_len_c, res_result_c};
  end

  // A destination half with uRPF in stage 50 has its source half in stage 49 behind it, so the
  // source answer of this cycle joins it on the way into the output register or FIFO. The source
  // half itself is never pushed.
  wire                         res_push_s50;
  wire                         res_merge_s50;
  wire [                  1:0] res_verdict_c;
  wire [      SOURCE_BITS-1:0] res_source_c;
  wire [OM_RES_TDATA_BITS-1:0] res_push_data;

  assign res_push_s50 = res_valid_s50 && !res_source_s50;
  assign res_merge_s50 = res_push_s50 && res_urpf_s50;
  assign res_verdict_c = res_poison_s49 ? OM_VERDICT_UNKNOWN :
      res_pass_c ? OM_VERDICT_PASS : OM_VERDICT_FAIL;
  assign res_source_c = res_urpf_s50 ? {res_verdict_c, res_status_c, res_len_c, res_result_c} :
      {SOURCE_BITS{1'b0}};
  assign res_push_data = {res_source_c, res_tdata_s50};

  // counters, per key
  assign res_cnt_lookup = res_push_s50;
  assign res_cnt_hit = res_push_s50 &&
      (res_tdata_s50[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB] == OM_STATUS_HIT);
  assign res_cnt_miss = res_push_s50 &&
      (res_tdata_s50[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB] == OM_STATUS_MISS);
  assign res_cnt_poison = res_push_s50 &&
      (res_tdata_s50[OM_RES_STATUS_MSB:OM_RES_STATUS_LSB] == OM_STATUS_POISON);
  assign res_cnt_spt = res_push_s50 && res_from_spt_s50;
  assign res_cnt_urpf_checked = res_merge_s50;
  assign res_cnt_urpf_fail = res_merge_s50 && !res_poison_s49 && !res_pass_c;
  assign res_cnt_urpf_unknown = res_merge_s50 && res_poison_s49;

  // output register with the FIFO behind it; an empty FIFO is bypassed
  reg                          res_out_valid_q;
  reg  [OM_RES_TDATA_BITS-1:0] res_out_data_q;
  wire                         res_out_free;
  wire                         res_fifo_push;
  wire                         res_fifo_pop;
  wire                         res_fifo_full;
  wire                         res_fifo_empty;
  wire [        DEST_BITS-1:0] res_fifo_head;
  wire [      SOURCE_BITS-1:0] res_fifo_source_head;
  wire [    FIFO_DEPTH_BITS:0] res_fifo_count;
  wire                         res_fifo_source_full;
  wire                         res_fifo_source_empty;
  wire [    FIFO_DEPTH_BITS:0] res_fifo_source_count;

  assign res_out_free  = !res_out_valid_q || m_res_tready;
  assign res_fifo_pop  = res_out_free && !res_fifo_empty;
  assign res_fifo_push = res_push_s50 && !(res_out_free && res_fifo_empty);

  // The source fields have a FIFO of their own beside the destination fields, so that neither
  // array exceeds the size that synthesis builds from flops. Both move together.
  om_fifo #(
      .WIDTH     (DEST_BITS),
      .DEPTH_BITS(FIFO_DEPTH_BITS)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (res_fifo_push),
      .push_data(res_push_data[DEST_BITS-1:0]),
      .full     (res_fifo_full),
      .pop      (res_fifo_pop),
      .pop_data (res_fifo_head),
      .empty    (res_fifo_empty),
      .count    (res_fifo_count)
  );

  om_fifo #(
      .WIDTH     (SOURCE_BITS),
      .DEPTH_BITS(FIFO_DEPTH_BITS)
  ) u_res_source_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (res_fifo_push),
      .push_data(res_push_data[OM_RES_TDATA_BITS-1:DEST_BITS]),
      .full     (res_fifo_source_full),
      .pop      (res_fifo_pop),
      .pop_data (res_fifo_source_head),
      .empty    (res_fifo_source_empty),
      .count    (res_fifo_source_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_out_valid_q <= 1'b0;
    end else if (res_out_free) begin
      res_out_valid_q <= !res_fifo_empty || res_push_s50;
    end
  end

  always @(posedge clk) begin
    if (res_out_free) begin
      res_out_data_q <= !res_fifo_empty ? {res_fifo_source_head, res_fifo_head} : res_push_data;
    end
  end

  // fullness is checked by the FIFO's own assertions
  wire res_unused = &{
    1'b0, res_fifo_full, res_fifo_count, res_fifo_source_full, res_fifo_source_empty, res_fifo_source_count
  };

  assign m_res_tvalid = res_out_valid_q;
  assign m_res_tdata = res_out_data_q;
  assign res_credit_return = res_out_valid_q && m_res_tready;
  assign res_empty = !res_valid_s49 && !res_valid_s50 && !res_out_valid_q && res_fifo_empty;

endmodule
