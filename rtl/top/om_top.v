module om_top #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10,
    parameter RECORD_BITS = 14,
    parameter BUCKET_BITS = 12,
    parameter GROUP_BITS = 12,
    parameter SLOT_BITS = 14,
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS = 10
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_key_tvalid,
    output wire         s_key_tready,
    input  wire [351:0] s_key_tdata,
    output wire         m_res_tvalid,
    input  wire         m_res_tready,
    output wire [111:0] m_res_tdata,
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 11:0] s_axil_awaddr,
    input  wire [  2:0] s_axil_awprot,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    output wire [  1:0] s_axil_bresp,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    input  wire [ 11:0] s_axil_araddr,
    input  wire [  2:0] s_axil_arprot,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    output wire         irq
);

  `include "om_defs.vh"
  `include "om_regs.vh"
  `include "om_acl_defs.vh"

  localparam CTX_LAST = OM_STAGE_WALK_DONE;
  localparam HASH_LAST = OM_STAGE_GROUP_CHECK;
  localparam TOK_LAST = OM_STAGE_LAST_READ + 1;
  localparam KEY_LAST = OM_STAGE_ACL_COMPARE - 1;
  localparam ACL_LAST = OM_STAGE_ACL_MERGE;
  // an ACL level decodes its word three stages after it reads it, and takes the key there
  localparam ACL_CUT_DELAY = 3;
  localparam DIR_TO_RES = OM_STAGE_WALK_DONE - OM_STAGE_ROOT;
  localparam DIR_RES_BITS = 31;
  localparam SPT_RES_BITS = 51;

  genvar l;
  genvar e;
  integer n;
  integer m;

  // reset
  wire rst_sync_n;

  om_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // control from the register block
  wire         csr_lookup_en;
  wire         csr_ring_en;
  wire         csr_ring_reset;
  wire         csr_restart;
  wire         csr_doorbell;
  wire [ 63:0] csr_cmd_base;
  wire [  4:0] csr_cmd_size;
  wire [ 19:0] csr_cmd_prod;
  wire         csr_cmd_cons_wr;
  wire [ 19:0] csr_cmd_cons_wdata;
  wire [ 63:0] csr_cpl_base;
  wire [  4:0] csr_cpl_size;
  wire [ 19:0] csr_cpl_cons;
  wire [  4:0] csr_w_ipv4;
  wire [  4:0] csr_w_ipv6;
  wire [  5:0] csr_bubble_limit;
  wire [ 15:0] csr_scrub_interval;
  wire [ 19:0] csr_discard_lo;
  wire [ 19:0] csr_discard_hi;
  wire         csr_ecmp_enable;
  wire [  7:0] csr_ecmp_base;
  wire [ 15:0] csr_ecmp_seed;
  wire         csr_acl_enable;

  // intake
  wire         kin_tok_valid;
  wire [ 32:0] kin_tok_mask;
  wire         kin_tok_ready;
  wire         kin_credit_return;
  wire         kin_valid_s1;
  wire [ 32:0] kin_tok_mask_s1;
  wire [127:0] kin_key_s1;
  wire [ 15:0] kin_tag_s1;
  wire [ 15:0] kin_hash_s1;
  wire [ 11:0] kin_vrf_s1;
  wire         kin_family_s1;
  wire [ 23:0] kin_bin_s1;
  wire         kin_urpf_s1;
  wire         kin_source_s1;
  wire         kin_allow_default_s1;
  wire         kin_classify_s1;
  wire [  5:0] kin_acl_number_s1;
  wire [127:0] kin_acl_src_s1;
  wire [  7:0] kin_acl_proto_s1;
  wire [ 15:0] kin_acl_sport_s1;
  wire [ 15:0] kin_acl_dport_s1;
  wire         kin_stall_second;
  wire         kin_stall_credit;
  wire         kin_stall_bubble;
  wire         kin_stall_disabled;
  wire         kin_busy;
  wire         top_write_waiting;
  wire         top_init_done;

  // Context pipeline, stages 2 to CTX_LAST; stage 1 is the intake's own register. Tokens travel
  // on to the stage after the last memory read and the mixed flow hash to the member request.
  reg          ctx_valid            [ 2:CTX_LAST];
  reg  [ 32:0] ctx_tok_mask         [ 2:TOK_LAST];
  reg  [127:0] ctx_key              [ 2:KEY_LAST];
  reg  [ 15:0] ctx_tag              [ 2:CTX_LAST];
  reg          ctx_urpf             [ 2:CTX_LAST];
  reg          ctx_source           [ 2:CTX_LAST];
  reg          ctx_allow_default    [ 2:CTX_LAST];
  reg  [ 15:0] ctx_hash             [2:HASH_LAST];

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (n = 2; n <= CTX_LAST; n = n + 1) begin
        ctx_valid[n] <= 1'b0;
      end
      for (n = 2; n <= TOK_LAST; n = n + 1) begin
        ctx_tok_mask[n] <= {OM_TOK_MASK_BITS{1'b0}};
      end
    end else begin
      ctx_valid[2] <= kin_valid_s1;
      ctx_tok_mask[2] <= kin_tok_mask_s1;
      for (n = 3; n <= CTX_LAST; n = n + 1) begin
        ctx_valid[n] <= ctx_valid[n-1];
      end
      for (n = 3; n <= TOK_LAST; n = n + 1) begin
        ctx_tok_mask[n] <= ctx_tok_mask[n-1];
      end
    end
  end

  // The seed is taken from the cycle after the key's transfer, so a key accepted at the edge that
  // takes a seed write uses the new seed and a write one edge later does not reach it.
  reg  [15:0] ctx_seed_s1;
  wire [15:0] ctx_mixed_s1;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ctx_seed_s1 <= {OM_FLOW_HASH_BITS{1'b0}};
    end else begin
      ctx_seed_s1 <= csr_ecmp_seed;
    end
  end

  om_ecmp_mix u_mix (
      .mix_hash (kin_hash_s1),
      .mix_seed (ctx_seed_s1),
      .mix_value(ctx_mixed_s1)
  );

  always @(posedge clk) begin
    ctx_hash[2] <= ctx_mixed_s1;
    for (n = 3; n <= HASH_LAST; n = n + 1) begin
      ctx_hash[n] <= ctx_hash[n-1];
    end
  end

  always @(posedge clk) begin
    ctx_key[2] <= kin_key_s1;
    ctx_tag[2] <= kin_tag_s1;
    ctx_urpf[2] <= kin_urpf_s1;
    ctx_source[2] <= kin_source_s1;
    ctx_allow_default[2] <= kin_allow_default_s1;
    for (n = 3; n <= KEY_LAST; n = n + 1) begin
      ctx_key[n] <= ctx_key[n-1];
    end
    for (n = 3; n <= CTX_LAST; n = n + 1) begin
      ctx_tag[n] <= ctx_tag[n-1];
      ctx_urpf[n] <= ctx_urpf[n-1];
      ctx_source[n] <= ctx_source[n-1];
      ctx_allow_default[n] <= ctx_allow_default[n-1];
    end
  end

  // Classification context of its own, stages 2 to 49, for every classified key, which om_acl
  // registers into the compare stage. The destination rides ctx_key. Data stages load only behind a
  // classified key, to keep the wide pipeline from toggling for keys that leave the ACL RAMs idle.
  reg         ctx_classify [2:ACL_LAST];
  reg [127:0] ctx_acl_src  [2:KEY_LAST];
  reg [  7:0] ctx_acl_proto[2:KEY_LAST];
  reg [ 15:0] ctx_acl_sport[2:KEY_LAST];
  reg [ 15:0] ctx_acl_dport[2:KEY_LAST];

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (n = 2; n <= ACL_LAST; n = n + 1) begin
        ctx_classify[n] <= 1'b0;
      end
    end else begin
      ctx_classify[2] <= kin_classify_s1;
      for (n = 3; n <= ACL_LAST; n = n + 1) begin
        ctx_classify[n] <= ctx_classify[n-1];
      end
    end
  end

  always @(posedge clk) begin
    if (kin_classify_s1) begin
      ctx_acl_src[2]   <= kin_acl_src_s1;
      ctx_acl_proto[2] <= kin_acl_proto_s1;
      ctx_acl_sport[2] <= kin_acl_sport_s1;
      ctx_acl_dport[2] <= kin_acl_dport_s1;
    end
    for (n = 3; n <= KEY_LAST; n = n + 1) begin
      if (ctx_classify[n-1]) begin
        ctx_acl_src[n]   <= ctx_acl_src[n-1];
        ctx_acl_proto[n] <= ctx_acl_proto[n-1];
        ctx_acl_sport[n] <= ctx_acl_sport[n-1];
        ctx_acl_dport[n] <= ctx_acl_dport[n-1];
      end
    end
  end

  // per-level taps of the context at each ACL level's decode stage
  wire [1023:0] acl_src_cut;
  wire [1023:0] acl_dst_cut;
  wire [ 127:0] acl_sport_cut;
  wire [ 127:0] acl_dport_cut;
  wire [  63:0] acl_proto_cut;

  generate
    for (l = 0; l < OM_ACL_LEVELS; l = l + 1) begin : g_acl_cut
      localparam STAGE = OM_STAGE_ACL_LEVEL0 + OM_ACL_LEVEL_CYCLES * l + ACL_CUT_DELAY;
      assign acl_src_cut[OM_KEY_BITS*l+:OM_KEY_BITS] = ctx_acl_src[STAGE];
      assign acl_dst_cut[OM_KEY_BITS*l+:OM_KEY_BITS] = ctx_key[STAGE];
      assign acl_sport_cut[OM_ACL_PORT_BITS*l+:OM_ACL_PORT_BITS] = ctx_acl_sport[STAGE];
      assign acl_dport_cut[OM_ACL_PORT_BITS*l+:OM_ACL_PORT_BITS] = ctx_acl_dport[STAGE];
      assign acl_proto_cut[OM_ACL_PROTO_BITS*l+:OM_ACL_PROTO_BITS] = ctx_acl_proto[STAGE];
    end
  endgenerate

  // token strobes at the stage of each RAM
  wire       tok_flip_s2 = ctx_tok_mask[OM_STAGE_DISP_READ][OM_TOK_FLIP_BIT];
  wire       tok_record_s5 = ctx_tok_mask[OM_STAGE_RECORD_READ][OM_TOK_RECORD_BIT];
  wire       tok_spt_s5 = ctx_tok_mask[OM_STAGE_RECORD_READ][OM_TOK_SPT_BIT];
  wire       tok_vdef_s5 = ctx_tok_mask[OM_STAGE_RECORD_READ][OM_TOK_VDEF_BIT];
  wire       tok_group_s49 = ctx_tok_mask[OM_STAGE_GROUP_READ][OM_TOK_GROUP_BIT];
  wire       tok_member_s52 = ctx_tok_mask[OM_STAGE_MEMBER_READ][OM_TOK_MEMBER_BIT];
  wire       tok_fence_done = ctx_tok_mask[OM_STAGE_LAST_READ+1][OM_TOK_FENCE_BIT];
  wire [7:0] tok_node;
  wire [7:0] tok_map;

  // om_acl takes its strobes a stage ahead of each RAM's stage and registers them into it
  wire       tok_acl_root_s1 = kin_tok_mask_s1[OM_TOK_ACL_ROOT_BIT];
  wire       tok_acl_rule_s46 = ctx_tok_mask[OM_STAGE_ACL_RULE_READ-1][OM_TOK_ACL_RULE_BIT];
  wire [7:0] tok_acl_level_early;

  generate
    for (l = 0; l < OM_LEVELS; l = l + 1) begin : g_tok
      localparam STAGE = OM_STAGE_LEVEL0 + OM_LEVEL_CYCLES * l;
      assign tok_node[l] = ctx_tok_mask[STAGE][OM_TOK_NODE_LSB+l];
      assign tok_map[l]  = ctx_tok_mask[STAGE][OM_TOK_MAP_LSB+l];
    end
    for (l = 0; l < OM_ACL_LEVELS; l = l + 1) begin : g_tok_acl
      localparam STAGE = OM_STAGE_ACL_LEVEL0 + OM_ACL_LEVEL_CYCLES * l;
      assign tok_acl_level_early[l] = ctx_tok_mask[STAGE-1][OM_TOK_ACL_LEVEL_LSB+l];
    end
  endgenerate

  // pipeline empty
  reg ctx_busy;

  always @(*) begin
    ctx_busy = kin_busy;
    for (n = 2; n <= CTX_LAST; n = n + 1) begin
      ctx_busy = ctx_busy || ctx_valid[n];
    end
    for (n = 2; n <= TOK_LAST; n = n + 1) begin
      ctx_busy = ctx_busy || (ctx_tok_mask[n] != {OM_TOK_MASK_BITS{1'b0}});
    end
  end

  om_kin u_kin (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_key_tvalid        (s_key_tvalid),
      .s_key_tready        (s_key_tready),
      .s_key_tdata         (s_key_tdata),
      .kin_lookup_en       (csr_lookup_en),
      .kin_acl_enable      (csr_acl_enable),
      .kin_init_done       (top_init_done),
      .kin_bubble_limit    (csr_bubble_limit),
      .kin_w_ipv4          (csr_w_ipv4),
      .kin_w_ipv6          (csr_w_ipv6),
      .kin_write_waiting   (top_write_waiting),
      .kin_tok_valid       (kin_tok_valid),
      .kin_tok_mask        (kin_tok_mask),
      .kin_tok_ready       (kin_tok_ready),
      .kin_credit_return   (kin_credit_return),
      .kin_valid_s1        (kin_valid_s1),
      .kin_tok_mask_s1     (kin_tok_mask_s1),
      .kin_key_s1          (kin_key_s1),
      .kin_tag_s1          (kin_tag_s1),
      .kin_hash_s1         (kin_hash_s1),
      .kin_vrf_s1          (kin_vrf_s1),
      .kin_family_s1       (kin_family_s1),
      .kin_bin_s1          (kin_bin_s1),
      .kin_urpf_s1         (kin_urpf_s1),
      .kin_source_s1       (kin_source_s1),
      .kin_allow_default_s1(kin_allow_default_s1),
      .kin_classify_s1     (kin_classify_s1),
      .kin_acl_number_s1   (kin_acl_number_s1),
      .kin_acl_src_s1      (kin_acl_src_s1),
      .kin_acl_proto_s1    (kin_acl_proto_s1),
      .kin_acl_sport_s1    (kin_acl_sport_s1),
      .kin_acl_dport_s1    (kin_acl_dport_s1),
      .kin_stall_second    (kin_stall_second),
      .kin_stall_credit    (kin_stall_credit),
      .kin_stall_bubble    (kin_stall_bubble),
      .kin_stall_disabled  (kin_stall_disabled),
      .kin_busy            (kin_busy)
  );

  // directory
  wire         dir_hit_s8;
  wire         dir_poison_s8;
  wire         dir_def_valid_s8;
  wire [  7:0] dir_def_len_s8;
  wire [ 19:0] dir_def_result_s8;
  wire [ 91:0] dir_roots_s8;
  wire         dir_rec_wr_valid;
  wire         dir_rec_wr_ready;
  wire [ 13:0] dir_rec_wr_slot;
  wire [191:0] dir_rec_wr_data;
  wire         dir_flip_wr_valid;
  wire         dir_flip_wr_ready;
  wire [ 11:0] dir_flip_wr_bucket;
  wire [ 13:0] dir_flip_wr_d0;
  wire [ 13:0] dir_flip_wr_d1;
  wire         dir_flip_wr_last;
  wire         dir_flip_staged;
  wire         dir_flip_busy;
  wire         dir_init_done;
  wire         dir_write_waiting;
  wire [  1:0] dir_scrub_pass;
  wire [  1:0] dir_err_valid;
  wire [ 67:0] dir_err_info;

  om_dir #(
      .RECORD_BITS(RECORD_BITS),
      .BUCKET_BITS(BUCKET_BITS)
  ) u_dir (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .dir_valid_s1      (kin_valid_s1),
      .dir_vrf_s1        (kin_vrf_s1),
      .dir_family_s1     (kin_family_s1),
      .dir_bin_s1        (kin_bin_s1),
      .dir_tok_flip_s2   (tok_flip_s2),
      .dir_tok_record_s5 (tok_record_s5),
      .dir_hit_s8        (dir_hit_s8),
      .dir_poison_s8     (dir_poison_s8),
      .dir_def_valid_s8  (dir_def_valid_s8),
      .dir_def_len_s8    (dir_def_len_s8),
      .dir_def_result_s8 (dir_def_result_s8),
      .dir_roots_s8      (dir_roots_s8),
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
      .dir_scrub_interval(csr_scrub_interval),
      .dir_init_done     (dir_init_done),
      .dir_write_waiting (dir_write_waiting),
      .dir_scrub_pass    (dir_scrub_pass),
      .dir_err_valid     (dir_err_valid),
      .dir_err_info      (dir_err_info)
  );

  // short-prefix table and VRF defaults
  wire        spt_hit_s8;
  wire [ 7:0] spt_len_s8;
  wire [19:0] spt_result_s8;
  wire        spt_vdef_valid_s8;
  wire [19:0] spt_vdef_result_s8;
  wire        spt_vdef_poison_s8;
  wire        spt_wr_valid;
  wire        spt_wr_ready;
  wire        spt_wr_table;
  wire [12:0] spt_wr_index;
  wire [63:0] spt_wr_data;
  wire        spt_init_done;
  wire        spt_write_waiting;
  wire        spt_scrub_pass;
  wire        spt_err_valid;
  wire [33:0] spt_err_info;

  om_spt u_spt (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .spt_valid_s1      (kin_valid_s1),
      .spt_vrf_s1        (kin_vrf_s1),
      .spt_family_s1     (kin_family_s1),
      .spt_key_s1        (kin_key_s1[OM_KEY_BITS-1-:OM_BIN_BITS]),
      .spt_tok_spt_s5    (tok_spt_s5),
      .spt_tok_vdef_s5   (tok_vdef_s5),
      .spt_hit_s8        (spt_hit_s8),
      .spt_len_s8        (spt_len_s8),
      .spt_result_s8     (spt_result_s8),
      .spt_vdef_valid_s8 (spt_vdef_valid_s8),
      .spt_vdef_result_s8(spt_vdef_result_s8),
      .spt_vdef_poison_s8(spt_vdef_poison_s8),
      .spt_wr_valid      (spt_wr_valid),
      .spt_wr_ready      (spt_wr_ready),
      .spt_wr_table      (spt_wr_table),
      .spt_wr_index      (spt_wr_index),
      .spt_wr_data       (spt_wr_data),
      .spt_scrub_interval(csr_scrub_interval),
      .spt_init_done     (spt_init_done),
      .spt_write_waiting (spt_write_waiting),
      .spt_scrub_pass    (spt_scrub_pass),
      .spt_err_valid     (spt_err_valid),
      .spt_err_info      (spt_err_info)
  );

  // engines and memory
  wire [1023:0] eng_key;
  wire [  31:0] mem_req_valid;
  wire [ 447:0] mem_req_ptr;
  wire [8191:0] mem_resp_data;
  wire [  31:0] mem_resp_ue;
  wire [  31:0] mem_resp_fault;
  wire [   3:0] eng_hit_s48;
  wire [  31:0] eng_len_s48;
  wire [  79:0] eng_result_s48;
  wire [   3:0] eng_poison_s48;
  wire [  31:0] eng_fmt_err;
  wire [ 447:0] eng_fmt_err_ptr;

  generate
    for (l = 0; l < OM_LEVELS; l = l + 1) begin : g_key
      assign eng_key[OM_KEY_BITS*l+:OM_KEY_BITS] =
          ctx_key[OM_STAGE_LEVEL0 + OM_LEVEL_CYCLES * l + OM_MEM_RESP_DELAY];
    end
  endgenerate

  generate
    for (e = 0; e < OM_ENGINES; e = e + 1) begin : g_eng
      wire [   7:0] req_valid;
      wire [ 111:0] req_ptr;
      wire [2047:0] resp_data;
      wire [   7:0] resp_ue;
      wire [   7:0] resp_fault;
      wire [   7:0] fmt_err;
      wire [ 111:0] fmt_err_ptr;

      assign eng_fmt_err[OM_LEVELS*e+:OM_LEVELS] = fmt_err;
      assign eng_fmt_err_ptr[OM_PTR_BITS*OM_LEVELS*e+:OM_PTR_BITS*OM_LEVELS] = fmt_err_ptr;

      for (l = 0; l < OM_LEVELS; l = l + 1) begin : g_port
        assign mem_req_valid[OM_LEVELS*e+l] = req_valid[l];
        assign mem_req_ptr[OM_PTR_BITS*(OM_LEVELS*e+l)+:OM_PTR_BITS] = req_ptr[OM_PTR_BITS*l+:OM_PTR_BITS];
        assign resp_data[OM_WORD_BITS*l+:OM_WORD_BITS] =
            mem_resp_data[OM_WORD_BITS*(OM_LEVELS*e+l)+:OM_WORD_BITS];
        assign resp_ue[l] = mem_resp_ue[OM_LEVELS*e+l];
        assign resp_fault[l] = mem_resp_fault[OM_LEVELS*e+l];
      end

      om_eng #(
          .TILE_BITS(TILE_BITS),
          .WORD_BITS(WORD_BITS)
      ) u_eng (
          .clk            (clk),
          .rst_n          (rst_sync_n),
          .eng_valid_s8   (ctx_valid[OM_STAGE_ROOT]),
          .eng_root_s8    (dir_roots_s8[OM_REC_ROOT_BITS*e+:OM_REC_ROOT_BITS]),
          .eng_key        (eng_key),
          .eng_req_valid  (req_valid),
          .eng_req_ptr    (req_ptr),
          .eng_resp_data  (resp_data),
          .eng_resp_ue    (resp_ue),
          .eng_resp_fault (resp_fault),
          .eng_hit_s48    (eng_hit_s48[e]),
          .eng_len_s48    (eng_len_s48[OM_LEN_BITS*e+:OM_LEN_BITS]),
          .eng_result_s48 (eng_result_s48[OM_RESULT_BITS*e+:OM_RESULT_BITS]),
          .eng_poison_s48 (eng_poison_s48[e]),
          .eng_fmt_err    (fmt_err),
          .eng_fmt_err_ptr(fmt_err_ptr)
      );
    end
  endgenerate

  wire         mem_wr_valid;
  wire         mem_wr_ready;
  wire [  2:0] mem_wr_level;
  wire [  3:0] mem_wr_tile;
  wire [  9:0] mem_wr_word;
  wire [255:0] mem_wr_data;
  wire         mem_wr_commit;
  wire [  7:0] mem_posted_landed;
  wire         mem_map_wr_valid;
  wire         mem_map_wr_ready;
  wire [  2:0] mem_map_wr_level;
  wire [  3:0] mem_map_wr_tile;
  wire [  1:0] mem_map_wr_engine;
  wire         mem_init_done;
  wire         mem_write_waiting;
  wire [  7:0] mem_scrub_pass;
  wire [  7:0] mem_err_valid;
  wire [271:0] mem_err_info;
  wire         mem_cnt_node_word;

  om_mem #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS)
  ) u_mem (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .mem_req_valid     (mem_req_valid),
      .mem_req_ptr       (mem_req_ptr),
      .mem_resp_data     (mem_resp_data),
      .mem_resp_ue       (mem_resp_ue),
      .mem_resp_fault    (mem_resp_fault),
      .mem_tok_node      (tok_node),
      .mem_tok_map       (tok_map),
      .mem_wr_valid      (mem_wr_valid),
      .mem_wr_ready      (mem_wr_ready),
      .mem_wr_level      (mem_wr_level),
      .mem_wr_tile       (mem_wr_tile),
      .mem_wr_word       (mem_wr_word),
      .mem_wr_data       (mem_wr_data),
      .mem_wr_commit     (mem_wr_commit),
      .mem_posted_landed (mem_posted_landed),
      .mem_map_wr_valid  (mem_map_wr_valid),
      .mem_map_wr_ready  (mem_map_wr_ready),
      .mem_map_wr_level  (mem_map_wr_level),
      .mem_map_wr_tile   (mem_map_wr_tile),
      .mem_map_wr_engine (mem_map_wr_engine),
      .mem_scrub_interval(csr_scrub_interval),
      .mem_init_done     (mem_init_done),
      .mem_write_waiting (mem_write_waiting),
      .mem_scrub_pass    (mem_scrub_pass),
      .mem_err_valid     (mem_err_valid),
      .mem_err_info      (mem_err_info),
      .mem_cnt_node_word (mem_cnt_node_word)
  );

  // directory and short-prefix answers wait for the engines
  wire [DIR_RES_BITS-1:0] dir_res_s48;
  wire [SPT_RES_BITS-1:0] spt_res_s48;
  wire dir_hit_s48;
  wire dir_poison_s48;
  wire dir_def_valid_s48;
  wire [OM_LEN_BITS-1:0] dir_def_len_s48;
  wire [OM_RESULT_BITS-1:0] dir_def_result_s48;
  wire spt_hit_s48;
  wire [OM_LEN_BITS-1:0] spt_len_s48;
  wire [OM_RESULT_BITS-1:0] spt_result_s48;
  wire spt_vdef_valid_s48;
  wire [OM_RESULT_BITS-1:0] spt_vdef_result_s48;
  wire spt_vdef_poison_s48;

  assign {dir_hit_s48, dir_poison_s48, dir_def_valid_s48, dir_def_len_s48, dir_def_result_s48} = dir_res_s48;
  assign {spt_hit_s48, spt_len_s48, spt_result_s48, spt_vdef_valid_s48, spt_vdef_result_s48,
          spt_vdef_poison_s48} = spt_res_s48;

  om_delay #(
      .WIDTH(DIR_RES_BITS),
      .DEPTH(DIR_TO_RES),
      .RESET(0)
  ) u_dir_delay (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .delay_in ({dir_hit_s8, dir_poison_s8, dir_def_valid_s8, dir_def_len_s8, dir_def_result_s8}),
      .delay_out(dir_res_s48)
  );

  om_delay #(
      .WIDTH(SPT_RES_BITS),
      .DEPTH(DIR_TO_RES),
      .RESET(0)
  ) u_spt_delay (
      .clk(clk),
      .rst_n(rst_sync_n),
      .delay_in({
        spt_hit_s8,
        spt_len_s8,
        spt_result_s8,
        spt_vdef_valid_s8,
        spt_vdef_result_s8,
        spt_vdef_poison_s8
      }),
      .delay_out(spt_res_s48)
  );

  // resolution
  wire res_empty;
  wire res_cnt_lookup;
  wire res_cnt_hit;
  wire res_cnt_miss;
  wire res_cnt_poison;
  wire res_cnt_spt;
  wire res_cnt_urpf_checked;
  wire res_cnt_urpf_fail;
  wire res_cnt_urpf_unknown;
  wire res_cnt_resolved;
  wire res_cnt_empty;
  wire res_cnt_acl_classified;
  wire res_cnt_acl_match;
  wire res_cnt_acl_no_match;
  wire res_cnt_acl_poison;
  wire [1:0] acl_status_s54;
  wire [15:0] acl_rule_s54;
  wire ecmp_lookup_s49;
  wire [11:0] ecmp_group_s49;
  wire ecmp_valid_s54;
  wire ecmp_poison_s54;
  wire ecmp_empty_s54;
  wire [19:0] ecmp_member_s54;

  om_res u_res (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .res_valid_s48         (ctx_valid[OM_STAGE_WALK_DONE]),
      .res_tag_s48           (ctx_tag[OM_STAGE_WALK_DONE]),
      .res_eng_hit_s48       (eng_hit_s48),
      .res_eng_len_s48       (eng_len_s48),
      .res_eng_result_s48    (eng_result_s48),
      .res_eng_poison_s48    (eng_poison_s48),
      .res_bin_hit_s48       (dir_hit_s48),
      .res_dir_poison_s48    (dir_poison_s48),
      .res_def_valid_s48     (dir_def_valid_s48),
      .res_def_len_s48       (dir_def_len_s48),
      .res_def_result_s48    (dir_def_result_s48),
      .res_spt_hit_s48       (spt_hit_s48),
      .res_spt_len_s48       (spt_len_s48),
      .res_spt_result_s48    (spt_result_s48),
      .res_vdef_valid_s48    (spt_vdef_valid_s48),
      .res_vdef_result_s48   (spt_vdef_result_s48),
      .res_vdef_poison_s48   (spt_vdef_poison_s48),
      .res_urpf_s48          (ctx_urpf[OM_STAGE_WALK_DONE]),
      .res_source_s48        (ctx_source[OM_STAGE_WALK_DONE]),
      .res_allow_default_s48 (ctx_allow_default[OM_STAGE_WALK_DONE]),
      .res_discard_lo        (csr_discard_lo),
      .res_discard_hi        (csr_discard_hi),
      .res_ecmp_enable       (csr_ecmp_enable),
      .res_ecmp_base         (csr_ecmp_base),
      .res_ecmp_lookup_s49   (ecmp_lookup_s49),
      .res_ecmp_group_s49    (ecmp_group_s49),
      .res_ecmp_valid_s54    (ecmp_valid_s54),
      .res_ecmp_poison_s54   (ecmp_poison_s54),
      .res_ecmp_empty_s54    (ecmp_empty_s54),
      .res_ecmp_member_s54   (ecmp_member_s54),
      .res_acl_classify_s54  (ctx_classify[OM_STAGE_ACL_MERGE]),
      .res_acl_status_s54    (acl_status_s54),
      .res_acl_rule_s54      (acl_rule_s54),
      .m_res_tvalid          (m_res_tvalid),
      .m_res_tready          (m_res_tready),
      .m_res_tdata           (m_res_tdata),
      .res_credit_return     (kin_credit_return),
      .res_empty             (res_empty),
      .res_cnt_lookup        (res_cnt_lookup),
      .res_cnt_hit           (res_cnt_hit),
      .res_cnt_miss          (res_cnt_miss),
      .res_cnt_poison        (res_cnt_poison),
      .res_cnt_spt           (res_cnt_spt),
      .res_cnt_urpf_checked  (res_cnt_urpf_checked),
      .res_cnt_urpf_fail     (res_cnt_urpf_fail),
      .res_cnt_urpf_unknown  (res_cnt_urpf_unknown),
      .res_cnt_resolved      (res_cnt_resolved),
      .res_cnt_empty         (res_cnt_empty),
      .res_cnt_acl_classified(res_cnt_acl_classified),
      .res_cnt_acl_match     (res_cnt_acl_match),
      .res_cnt_acl_no_match  (res_cnt_acl_no_match),
      .res_cnt_acl_poison    (res_cnt_acl_poison)
  );

  // ECMP group and member tables
  wire        ecmp_grp_wr_valid;
  wire        ecmp_grp_wr_ready;
  wire [11:0] ecmp_grp_wr_group;
  wire [63:0] ecmp_grp_wr_data;
  wire        ecmp_mbr_wr_valid;
  wire        ecmp_mbr_wr_ready;
  wire [12:0] ecmp_mbr_wr_word;
  wire [63:0] ecmp_mbr_wr_data;
  wire        ecmp_mbr_wr_commit;
  wire        ecmp_posted_landed;
  wire        ecmp_init_done;
  wire        ecmp_write_waiting;
  wire [ 1:0] ecmp_scrub_pass;
  wire [ 1:0] ecmp_err_valid;
  wire [67:0] ecmp_err_info;

  om_ecmp #(
      .GROUP_BITS(GROUP_BITS),
      .SLOT_BITS (SLOT_BITS)
  ) u_ecmp (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ecmp_lookup_s49    (ecmp_lookup_s49),
      .ecmp_group_s49     (ecmp_group_s49),
      .ecmp_hash_s51      (ctx_hash[OM_STAGE_GROUP_CHECK]),
      .ecmp_tok_group_s49 (tok_group_s49),
      .ecmp_tok_member_s52(tok_member_s52),
      .ecmp_valid_s54     (ecmp_valid_s54),
      .ecmp_poison_s54    (ecmp_poison_s54),
      .ecmp_empty_s54     (ecmp_empty_s54),
      .ecmp_member_s54    (ecmp_member_s54),
      .ecmp_grp_wr_valid  (ecmp_grp_wr_valid),
      .ecmp_grp_wr_ready  (ecmp_grp_wr_ready),
      .ecmp_grp_wr_group  (ecmp_grp_wr_group),
      .ecmp_grp_wr_data   (ecmp_grp_wr_data),
      .ecmp_mbr_wr_valid  (ecmp_mbr_wr_valid),
      .ecmp_mbr_wr_ready  (ecmp_mbr_wr_ready),
      .ecmp_mbr_wr_word   (ecmp_mbr_wr_word),
      .ecmp_mbr_wr_data   (ecmp_mbr_wr_data),
      .ecmp_mbr_wr_commit (ecmp_mbr_wr_commit),
      .ecmp_posted_landed (ecmp_posted_landed),
      .ecmp_scrub_interval(csr_scrub_interval),
      .ecmp_init_done     (ecmp_init_done),
      .ecmp_write_waiting (ecmp_write_waiting),
      .ecmp_scrub_pass    (ecmp_scrub_pass),
      .ecmp_err_valid     (ecmp_err_valid),
      .ecmp_err_info      (ecmp_err_info)
  );

  // ACL classification
  wire         acl_root_wr_valid;
  wire         acl_root_wr_ready;
  wire [  6:0] acl_root_wr_index;
  wire [ 63:0] acl_root_wr_data;
  wire         acl_word_wr_valid;
  wire         acl_word_wr_ready;
  wire [  2:0] acl_word_wr_level;
  wire [  9:0] acl_word_wr_word;
  wire [255:0] acl_word_wr_data;
  wire         acl_word_wr_commit;
  wire         acl_rule_wr_valid;
  wire         acl_rule_wr_ready;
  wire [ 13:0] acl_rule_wr_addr;
  wire [383:0] acl_rule_wr_data;
  wire         acl_rule_wr_commit;
  wire [  8:0] acl_posted_landed;
  wire         acl_init_done;
  wire         acl_write_waiting;
  wire [  9:0] acl_scrub_pass;
  wire [  9:0] acl_err_valid;
  wire [339:0] acl_err_info;

  om_acl #(
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS (ACL_ROW_BITS)
  ) u_acl (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .acl_classify_s1    (kin_classify_s1),
      .acl_family_s1      (kin_family_s1),
      .acl_number_s1      (kin_acl_number_s1),
      .acl_tok_root_s1    (tok_acl_root_s1),
      .acl_tok_level_early(tok_acl_level_early),
      .acl_tok_rule_s46   (tok_acl_rule_s46),
      .acl_src_cut        (acl_src_cut),
      .acl_dst_cut        (acl_dst_cut),
      .acl_sport_cut      (acl_sport_cut),
      .acl_dport_cut      (acl_dport_cut),
      .acl_proto_cut      (acl_proto_cut),
      .acl_src_s49        (ctx_acl_src[KEY_LAST]),
      .acl_dst_s49        (ctx_key[KEY_LAST]),
      .acl_sport_s49      (ctx_acl_sport[KEY_LAST]),
      .acl_dport_s49      (ctx_acl_dport[KEY_LAST]),
      .acl_proto_s49      (ctx_acl_proto[KEY_LAST]),
      .acl_status_s54     (acl_status_s54),
      .acl_rule_s54       (acl_rule_s54),
      .acl_root_wr_valid  (acl_root_wr_valid),
      .acl_root_wr_ready  (acl_root_wr_ready),
      .acl_root_wr_index  (acl_root_wr_index),
      .acl_root_wr_data   (acl_root_wr_data),
      .acl_word_wr_valid  (acl_word_wr_valid),
      .acl_word_wr_ready  (acl_word_wr_ready),
      .acl_word_wr_level  (acl_word_wr_level),
      .acl_word_wr_word   (acl_word_wr_word),
      .acl_word_wr_data   (acl_word_wr_data),
      .acl_word_wr_commit (acl_word_wr_commit),
      .acl_rule_wr_valid  (acl_rule_wr_valid),
      .acl_rule_wr_ready  (acl_rule_wr_ready),
      .acl_rule_wr_addr   (acl_rule_wr_addr),
      .acl_rule_wr_data   (acl_rule_wr_data),
      .acl_rule_wr_commit (acl_rule_wr_commit),
      .acl_posted_landed  (acl_posted_landed),
      .acl_scrub_interval (csr_scrub_interval),
      .acl_init_done      (acl_init_done),
      .acl_write_waiting  (acl_write_waiting),
      .acl_scrub_pass     (acl_scrub_pass),
      .acl_err_valid      (acl_err_valid),
      .acl_err_info       (acl_err_info)
  );

  // update engine
  wire        upd_ring_idle;
  wire [19:0] upd_cmd_cons;
  wire [19:0] upd_cpl_prod;
  wire        upd_halted;
  wire [ 7:0] upd_halt_code;
  wire [ 7:0] upd_halt_opcode;
  wire        upd_reset_done;
  wire        upd_cpl_event;
  wire        upd_halt_event;
  wire        upd_cpl_wr_error_event;
  wire        upd_reset_done_event;
  wire        upd_write_waiting;
  wire        upd_cnt_command;

  assign top_init_done = mem_init_done && dir_init_done && spt_init_done && ecmp_init_done && acl_init_done;
  assign top_write_waiting = upd_write_waiting || mem_write_waiting || dir_write_waiting || spt_write_waiting ||
      ecmp_write_waiting || acl_write_waiting;

  om_upd #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS),
      .RECORD_BITS(RECORD_BITS),
      .BUCKET_BITS(BUCKET_BITS),
      .GROUP_BITS(GROUP_BITS),
      .SLOT_BITS(SLOT_BITS),
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS(ACL_ROW_BITS)
  ) u_upd (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .m_axi_arvalid         (m_axi_arvalid),
      .m_axi_arready         (m_axi_arready),
      .m_axi_arid            (m_axi_arid),
      .m_axi_araddr          (m_axi_araddr),
      .m_axi_arlen           (m_axi_arlen),
      .m_axi_arsize          (m_axi_arsize),
      .m_axi_arburst         (m_axi_arburst),
      .m_axi_rvalid          (m_axi_rvalid),
      .m_axi_rready          (m_axi_rready),
      .m_axi_rid             (m_axi_rid),
      .m_axi_rdata           (m_axi_rdata),
      .m_axi_rresp           (m_axi_rresp),
      .m_axi_rlast           (m_axi_rlast),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .upd_init_done         (top_init_done),
      .upd_ring_en           (csr_ring_en),
      .upd_ring_reset        (csr_ring_reset),
      .upd_restart           (csr_restart),
      .upd_doorbell          (csr_doorbell),
      .upd_cmd_base          (csr_cmd_base),
      .upd_cmd_size          (csr_cmd_size),
      .upd_cmd_prod          (csr_cmd_prod),
      .upd_cmd_cons_wr       (csr_cmd_cons_wr),
      .upd_cmd_cons_wdata    (csr_cmd_cons_wdata),
      .upd_cpl_base          (csr_cpl_base),
      .upd_cpl_size          (csr_cpl_size),
      .upd_cpl_cons          (csr_cpl_cons),
      .upd_cmd_cons          (upd_cmd_cons),
      .upd_cpl_prod          (upd_cpl_prod),
      .upd_halted            (upd_halted),
      .upd_halt_code         (upd_halt_code),
      .upd_halt_opcode       (upd_halt_opcode),
      .upd_reset_done        (upd_reset_done),
      .upd_idle              (upd_ring_idle),
      .upd_cpl_event         (upd_cpl_event),
      .upd_halt_event        (upd_halt_event),
      .upd_cpl_wr_error_event(upd_cpl_wr_error_event),
      .upd_reset_done_event  (upd_reset_done_event),
      .upd_tok_valid         (kin_tok_valid),
      .upd_tok_mask          (kin_tok_mask),
      .upd_tok_ready         (kin_tok_ready),
      .upd_fence_drained     (tok_fence_done),
      .mem_wr_valid          (mem_wr_valid),
      .mem_wr_ready          (mem_wr_ready),
      .mem_wr_level          (mem_wr_level),
      .mem_wr_tile           (mem_wr_tile),
      .mem_wr_word           (mem_wr_word),
      .mem_wr_data           (mem_wr_data),
      .mem_wr_commit         (mem_wr_commit),
      .mem_posted_landed     (mem_posted_landed),
      .mem_map_wr_valid      (mem_map_wr_valid),
      .mem_map_wr_ready      (mem_map_wr_ready),
      .mem_map_wr_level      (mem_map_wr_level),
      .mem_map_wr_tile       (mem_map_wr_tile),
      .mem_map_wr_engine     (mem_map_wr_engine),
      .dir_rec_wr_valid      (dir_rec_wr_valid),
      .dir_rec_wr_ready      (dir_rec_wr_ready),
      .dir_rec_wr_slot       (dir_rec_wr_slot),
      .dir_rec_wr_data       (dir_rec_wr_data),
      .dir_flip_wr_valid     (dir_flip_wr_valid),
      .dir_flip_wr_ready     (dir_flip_wr_ready),
      .dir_flip_wr_bucket    (dir_flip_wr_bucket),
      .dir_flip_wr_d0        (dir_flip_wr_d0),
      .dir_flip_wr_d1        (dir_flip_wr_d1),
      .dir_flip_wr_last      (dir_flip_wr_last),
      .dir_flip_staged       (dir_flip_staged),
      .dir_flip_busy         (dir_flip_busy),
      .spt_wr_valid          (spt_wr_valid),
      .spt_wr_ready          (spt_wr_ready),
      .spt_wr_table          (spt_wr_table),
      .spt_wr_index          (spt_wr_index),
      .spt_wr_data           (spt_wr_data),
      .ecmp_grp_wr_valid     (ecmp_grp_wr_valid),
      .ecmp_grp_wr_ready     (ecmp_grp_wr_ready),
      .ecmp_grp_wr_group     (ecmp_grp_wr_group),
      .ecmp_grp_wr_data      (ecmp_grp_wr_data),
      .ecmp_mbr_wr_valid     (ecmp_mbr_wr_valid),
      .ecmp_mbr_wr_ready     (ecmp_mbr_wr_ready),
      .ecmp_mbr_wr_word      (ecmp_mbr_wr_word),
      .ecmp_mbr_wr_data      (ecmp_mbr_wr_data),
      .ecmp_mbr_wr_commit    (ecmp_mbr_wr_commit),
      .ecmp_posted_landed    (ecmp_posted_landed),
      .acl_root_wr_valid     (acl_root_wr_valid),
      .acl_root_wr_ready     (acl_root_wr_ready),
      .acl_root_wr_index     (acl_root_wr_index),
      .acl_root_wr_data      (acl_root_wr_data),
      .acl_word_wr_valid     (acl_word_wr_valid),
      .acl_word_wr_ready     (acl_word_wr_ready),
      .acl_word_wr_level     (acl_word_wr_level),
      .acl_word_wr_word      (acl_word_wr_word),
      .acl_word_wr_data      (acl_word_wr_data),
      .acl_word_wr_commit    (acl_word_wr_commit),
      .acl_rule_wr_valid     (acl_rule_wr_valid),
      .acl_rule_wr_ready     (acl_rule_wr_ready),
      .acl_rule_wr_addr      (acl_rule_wr_addr),
      .acl_rule_wr_data      (acl_rule_wr_data),
      .acl_rule_wr_commit    (acl_rule_wr_commit),
      .acl_posted_landed     (acl_posted_landed),
      .upd_write_waiting     (upd_write_waiting),
      .upd_cnt_command       (upd_cnt_command)
  );

  // registers
  // a level's memory error goes first; otherwise the lowest engine's format error at that level
  reg [  7:0] lvl_err_valid;
  reg [271:0] lvl_err_info;

  always @(*) begin
    for (n = 0; n < OM_LEVELS; n = n + 1) begin
      lvl_err_valid[n] = mem_err_valid[n];
      lvl_err_info[OM_ERR_INFO_BITS*n+:OM_ERR_INFO_BITS] = mem_err_info[OM_ERR_INFO_BITS*n+:OM_ERR_INFO_BITS];
      if (!mem_err_valid[n]) begin
        for (m = OM_ENGINES - 1; m >= 0; m = m - 1) begin
          if (eng_fmt_err[OM_LEVELS*m+n]) begin
            lvl_err_valid[n] = 1'b1;
            lvl_err_info[OM_ERR_INFO_BITS*n+:OM_ERR_INFO_BITS] = {
              OM_ERRK_FORMAT,
              1'b0,
              3'd0,
              8'd0,
              6'd0,
              eng_fmt_err_ptr[OM_PTR_BITS*(OM_LEVELS*m+n)+:OM_PTR_BITS]
            };
          end
        end
      end
    end
  end

  wire [22:0] csr_err_valid = {
    acl_err_valid, ecmp_err_valid, spt_err_valid, dir_err_valid, lvl_err_valid
  };
  wire [781:0] csr_err_info = {
    acl_err_info, ecmp_err_info, spt_err_info, dir_err_info, lvl_err_info
  };
  wire [OM_COUNTERS-1:0] csr_cnt_inc;
  wire [22:0] csr_scrub_pass = {
    acl_scrub_pass, ecmp_scrub_pass, spt_scrub_pass, dir_scrub_pass, mem_scrub_pass
  };

  assign csr_cnt_inc[OM_CNT_LOOKUPS] = res_cnt_lookup;
  assign csr_cnt_inc[OM_CNT_HITS] = res_cnt_hit;
  assign csr_cnt_inc[OM_CNT_MISSES] = res_cnt_miss;
  assign csr_cnt_inc[OM_CNT_POISONED] = res_cnt_poison;
  assign csr_cnt_inc[OM_CNT_SPT_ANSWERS] = res_cnt_spt;
  assign csr_cnt_inc[OM_CNT_STALL_CREDIT] = kin_stall_credit;
  assign csr_cnt_inc[OM_CNT_STALL_BUBBLE] = kin_stall_bubble;
  assign csr_cnt_inc[OM_CNT_STALL_DISABLED] = kin_stall_disabled;
  assign csr_cnt_inc[OM_CNT_COMMANDS] = upd_cnt_command;
  assign csr_cnt_inc[OM_CNT_NODE_WORDS] = mem_cnt_node_word;
  // counted in the register block from the error events and csr_scrub_pass
  assign csr_cnt_inc[OM_CNT_CORRECTED] = 1'b0;
  assign csr_cnt_inc[OM_CNT_UNCORRECTABLE] = 1'b0;
  assign csr_cnt_inc[OM_CNT_SCRUB_PASSES] = 1'b0;
  assign csr_cnt_inc[OM_CNT_URPF_CHECKED] = res_cnt_urpf_checked;
  assign csr_cnt_inc[OM_CNT_URPF_FAILS] = res_cnt_urpf_fail;
  assign csr_cnt_inc[OM_CNT_URPF_UNKNOWN] = res_cnt_urpf_unknown;
  assign csr_cnt_inc[OM_CNT_STALL_SECOND_SLOT] = kin_stall_second;
  assign csr_cnt_inc[OM_CNT_ECMP_RESOLVED] = res_cnt_resolved;
  assign csr_cnt_inc[OM_CNT_ECMP_EMPTY] = res_cnt_empty;
  assign csr_cnt_inc[OM_CNT_ACL_CLASSIFIED] = res_cnt_acl_classified;
  assign csr_cnt_inc[OM_CNT_ACL_MATCHES] = res_cnt_acl_match;
  assign csr_cnt_inc[OM_CNT_ACL_NO_MATCH] = res_cnt_acl_no_match;
  assign csr_cnt_inc[OM_CNT_ACL_POISONED] = res_cnt_acl_poison;

  om_csr #(
      .TILE_BITS  (TILE_BITS),
      .WORD_BITS  (WORD_BITS),
      .RECORD_BITS(RECORD_BITS),
      .BUCKET_BITS(BUCKET_BITS),
      .GROUP_BITS (GROUP_BITS),
      .SLOT_BITS  (SLOT_BITS),
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS (ACL_ROW_BITS),
      .COUNTERS   (OM_COUNTERS)
  ) u_csr (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .irq                   (irq),
      .csr_lookup_en         (csr_lookup_en),
      .csr_ring_en           (csr_ring_en),
      .csr_ring_reset        (csr_ring_reset),
      .csr_restart           (csr_restart),
      .csr_doorbell          (csr_doorbell),
      .csr_cmd_base          (csr_cmd_base),
      .csr_cmd_size          (csr_cmd_size),
      .csr_cmd_prod          (csr_cmd_prod),
      .csr_cmd_cons_wr       (csr_cmd_cons_wr),
      .csr_cmd_cons_wdata    (csr_cmd_cons_wdata),
      .csr_cpl_base          (csr_cpl_base),
      .csr_cpl_size          (csr_cpl_size),
      .csr_cpl_cons          (csr_cpl_cons),
      .csr_w_ipv4            (csr_w_ipv4),
      .csr_w_ipv6            (csr_w_ipv6),
      .csr_bubble_limit      (csr_bubble_limit),
      .csr_scrub_interval    (csr_scrub_interval),
      .csr_discard_lo        (csr_discard_lo),
      .csr_discard_hi        (csr_discard_hi),
      .csr_ecmp_enable       (csr_ecmp_enable),
      .csr_ecmp_base         (csr_ecmp_base),
      .csr_ecmp_seed         (csr_ecmp_seed),
      .csr_acl_enable        (csr_acl_enable),
      .csr_init_done         (top_init_done),
      .csr_pipe_empty        (!ctx_busy && res_empty),
      .csr_halted            (upd_halted),
      .csr_halt_code         (upd_halt_code),
      .csr_halt_opcode       (upd_halt_opcode),
      .csr_reset_done        (upd_reset_done),
      .csr_ring_idle         (upd_ring_idle),
      .csr_cmd_cons          (upd_cmd_cons),
      .csr_cpl_prod          (upd_cpl_prod),
      .csr_cpl_event         (upd_cpl_event),
      .csr_halt_event        (upd_halt_event),
      .csr_cpl_wr_error_event(upd_cpl_wr_error_event),
      .csr_reset_done_event  (upd_reset_done_event),
      .csr_err_valid         (csr_err_valid),
      .csr_err_info          (csr_err_info),
      .csr_cnt_inc           (csr_cnt_inc),
      .csr_scrub_pass        (csr_scrub_pass)
  );

endmodule
