module om_upd #(
    parameter TILE_BITS = 4,
    parameter WORD_BITS = 10,
    parameter RECORD_BITS = 14,
    parameter BUCKET_BITS = 12,
    parameter GROUP_BITS = 12,
    parameter SLOT_BITS = 14,
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS = 9
) (
    input  wire         clk,
    input  wire         rst_n,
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
    input  wire         upd_init_done,
    input  wire         upd_ring_en,
    input  wire         upd_ring_reset,
    input  wire         upd_restart,
    input  wire         upd_doorbell,
    input  wire [ 63:0] upd_cmd_base,
    input  wire [  4:0] upd_cmd_size,
    input  wire [ 19:0] upd_cmd_prod,
    input  wire         upd_cmd_cons_wr,
    input  wire [ 19:0] upd_cmd_cons_wdata,
    input  wire [ 63:0] upd_cpl_base,
    input  wire [  4:0] upd_cpl_size,
    input  wire [ 19:0] upd_cpl_cons,
    output wire [ 19:0] upd_cmd_cons,
    output wire [ 19:0] upd_cpl_prod,
    output wire         upd_halted,
    output wire [  7:0] upd_halt_code,
    output wire [  7:0] upd_halt_opcode,
    output wire         upd_reset_done,
    output wire         upd_idle,
    output wire         upd_cpl_event,
    output wire         upd_halt_event,
    output wire         upd_cpl_wr_error_event,
    output wire         upd_reset_done_event,
    output wire         upd_tok_valid,
    output wire [ 32:0] upd_tok_mask,
    input  wire         upd_tok_ready,
    input  wire         upd_fence_drained,
    output wire         mem_wr_valid,
    input  wire         mem_wr_ready,
    output wire [  2:0] mem_wr_level,
    output wire [  3:0] mem_wr_tile,
    output wire [  9:0] mem_wr_word,
    output wire [255:0] mem_wr_data,
    output wire         mem_wr_commit,
    input  wire [  7:0] mem_posted_landed,
    output wire         mem_map_wr_valid,
    input  wire         mem_map_wr_ready,
    output wire [  2:0] mem_map_wr_level,
    output wire [  3:0] mem_map_wr_tile,
    output wire [  1:0] mem_map_wr_engine,
    output wire         dir_rec_wr_valid,
    input  wire         dir_rec_wr_ready,
    output wire [ 13:0] dir_rec_wr_slot,
    output wire [191:0] dir_rec_wr_data,
    output wire         dir_flip_wr_valid,
    input  wire         dir_flip_wr_ready,
    output wire [ 11:0] dir_flip_wr_bucket,
    output wire [ 13:0] dir_flip_wr_d0,
    output wire [ 13:0] dir_flip_wr_d1,
    output wire         dir_flip_wr_last,
    input  wire         dir_flip_staged,
    input  wire         dir_flip_busy,
    output wire         spt_wr_valid,
    input  wire         spt_wr_ready,
    output wire         spt_wr_table,
    output wire [ 12:0] spt_wr_index,
    output wire [ 63:0] spt_wr_data,
    output wire         ecmp_grp_wr_valid,
    input  wire         ecmp_grp_wr_ready,
    output wire [ 11:0] ecmp_grp_wr_group,
    output wire [ 63:0] ecmp_grp_wr_data,
    output wire         ecmp_mbr_wr_valid,
    input  wire         ecmp_mbr_wr_ready,
    output wire [ 12:0] ecmp_mbr_wr_word,
    output wire [ 63:0] ecmp_mbr_wr_data,
    output wire         ecmp_mbr_wr_commit,
    input  wire         ecmp_posted_landed,
    output wire         acl_root_wr_valid,
    input  wire         acl_root_wr_ready,
    output wire [  6:0] acl_root_wr_index,
    output wire [ 63:0] acl_root_wr_data,
    output wire         acl_word_wr_valid,
    input  wire         acl_word_wr_ready,
    output wire [  2:0] acl_word_wr_level,
    output wire [  9:0] acl_word_wr_word,
    output wire [255:0] acl_word_wr_data,
    output wire         acl_word_wr_commit,
    output wire         acl_rule_wr_valid,
    input  wire         acl_rule_wr_ready,
    output wire [ 13:0] acl_rule_wr_addr,
    output wire [383:0] acl_rule_wr_data,
    output wire         acl_rule_wr_commit,
    input  wire [  8:0] acl_posted_landed,
    output wire         upd_write_waiting,
    output wire         upd_cnt_command
);

  // The producer index is read as a level, so the doorbell pulse that comes with each write
  // of it is left unread, as are the read and write response IDs (always 0).
  /* verilator lint_off UNUSEDSIGNAL */
  wire         doorbell_unused = upd_doorbell;
  wire [  3:0] rid_unused = m_axi_rid;
  wire [  3:0] bid_unused = m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */

  // fetch
  wire         fetch_run;
  wire         fetch_flush;
  wire         fetch_beat_valid;
  wire [255:0] fetch_beat_data;
  wire [  1:0] fetch_beat_resp;
  wire         fetch_beat_pop;
  wire         fetch_quiet;
  wire         fetch_empty;
  wire         fetch_pending;

  // decode
  wire         dec_stop;
  wire         ring_load;
  wire [ 19:0] ring_load_index;
  wire         dec_posted_valid;
  wire [  2:0] dec_posted_level;
  wire         dec_member_posted;
  wire         dec_acl_posted_valid;
  wire [  2:0] dec_acl_posted_level;
  wire         dec_rule_posted;
  wire         dec_tok_push;
  wire [ 32:0] dec_tok_mask;
  wire         dec_tok_multi;
  wire [  8:0] dec_commit_fire;
  wire         dec_cmd_done;
  wire         dec_error_detect;
  wire         dec_halt;
  wire [  7:0] dec_halt_code;
  wire [  7:0] dec_halt_opcode;
  wire         dec_idle;
  wire [ 19:0] dec_cmd_cons;

  // sequencing
  wire         seq_room;
  wire         seq_idle;
  wire         seq_flip_pending;
  wire         seq_posted_idle;

  // completions
  wire         cpl_clear;
  wire         cpl_retry;
  wire         cpl_discard;
  wire         cpl_push;
  wire [ 63:0] cpl_cookie;
  wire [ 19:0] cpl_index;
  wire [  7:0] cpl_code;
  wire [  7:0] cpl_opcode;
  wire         cpl_room;
  wire         cpl_hold;
  wire [  7:0] cpl_hold_code;
  wire [  7:0] cpl_hold_opcode;
  wire         cpl_error_done;
  wire         cpl_void_error;
  wire         cpl_idle;

  om_upd_fetch u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .fetch_cmd_base  (upd_cmd_base),
      .fetch_cmd_size  (upd_cmd_size),
      .fetch_cmd_prod  (upd_cmd_prod),
      .fetch_run       (fetch_run),
      .fetch_flush     (fetch_flush),
      .fetch_load      (ring_load),
      .fetch_load_index(ring_load_index),
      .fetch_beat_valid(fetch_beat_valid),
      .fetch_beat_data (fetch_beat_data),
      .fetch_beat_resp (fetch_beat_resp),
      .fetch_beat_pop  (fetch_beat_pop),
      .fetch_quiet     (fetch_quiet),
      .fetch_empty     (fetch_empty),
      .fetch_pending   (fetch_pending)
  );

  om_upd_dec #(
      .TILE_BITS(TILE_BITS),
      .WORD_BITS(WORD_BITS),
      .RECORD_BITS(RECORD_BITS),
      .BUCKET_BITS(BUCKET_BITS),
      .GROUP_BITS(GROUP_BITS),
      .SLOT_BITS(SLOT_BITS),
      .ACL_WORD_BITS(ACL_WORD_BITS),
      .ACL_ROW_BITS(ACL_ROW_BITS)
  ) u_dec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dec_beat_valid      (fetch_beat_valid),
      .dec_beat_data       (fetch_beat_data),
      .dec_beat_resp       (fetch_beat_resp),
      .dec_beat_pop        (fetch_beat_pop),
      .dec_cmd_size        (upd_cmd_size),
      .dec_stop            (dec_stop),
      .dec_fetch_quiet     (fetch_quiet),
      .dec_load            (ring_load),
      .dec_load_index      (ring_load_index),
      .mem_wr_valid        (mem_wr_valid),
      .mem_wr_ready        (mem_wr_ready),
      .mem_wr_level        (mem_wr_level),
      .mem_wr_tile         (mem_wr_tile),
      .mem_wr_word         (mem_wr_word),
      .mem_wr_data         (mem_wr_data),
      .mem_wr_commit       (mem_wr_commit),
      .mem_map_wr_valid    (mem_map_wr_valid),
      .mem_map_wr_ready    (mem_map_wr_ready),
      .mem_map_wr_level    (mem_map_wr_level),
      .mem_map_wr_tile     (mem_map_wr_tile),
      .mem_map_wr_engine   (mem_map_wr_engine),
      .dir_rec_wr_valid    (dir_rec_wr_valid),
      .dir_rec_wr_ready    (dir_rec_wr_ready),
      .dir_rec_wr_slot     (dir_rec_wr_slot),
      .dir_rec_wr_data     (dir_rec_wr_data),
      .dir_flip_wr_valid   (dir_flip_wr_valid),
      .dir_flip_wr_ready   (dir_flip_wr_ready),
      .dir_flip_wr_bucket  (dir_flip_wr_bucket),
      .dir_flip_wr_d0      (dir_flip_wr_d0),
      .dir_flip_wr_d1      (dir_flip_wr_d1),
      .dir_flip_wr_last    (dir_flip_wr_last),
      .dir_flip_busy       (dir_flip_busy),
      .spt_wr_valid        (spt_wr_valid),
      .spt_wr_ready        (spt_wr_ready),
      .spt_wr_table        (spt_wr_table),
      .spt_wr_index        (spt_wr_index),
      .spt_wr_data         (spt_wr_data),
      .ecmp_grp_wr_valid   (ecmp_grp_wr_valid),
      .ecmp_grp_wr_ready   (ecmp_grp_wr_ready),
      .ecmp_grp_wr_group   (ecmp_grp_wr_group),
      .ecmp_grp_wr_data    (ecmp_grp_wr_data),
      .ecmp_mbr_wr_valid   (ecmp_mbr_wr_valid),
      .ecmp_mbr_wr_ready   (ecmp_mbr_wr_ready),
      .ecmp_mbr_wr_word    (ecmp_mbr_wr_word),
      .ecmp_mbr_wr_data    (ecmp_mbr_wr_data),
      .ecmp_mbr_wr_commit  (ecmp_mbr_wr_commit),
      .acl_root_wr_valid   (acl_root_wr_valid),
      .acl_root_wr_ready   (acl_root_wr_ready),
      .acl_root_wr_index   (acl_root_wr_index),
      .acl_root_wr_data    (acl_root_wr_data),
      .acl_word_wr_valid   (acl_word_wr_valid),
      .acl_word_wr_ready   (acl_word_wr_ready),
      .acl_word_wr_level   (acl_word_wr_level),
      .acl_word_wr_word    (acl_word_wr_word),
      .acl_word_wr_data    (acl_word_wr_data),
      .acl_word_wr_commit  (acl_word_wr_commit),
      .acl_rule_wr_valid   (acl_rule_wr_valid),
      .acl_rule_wr_ready   (acl_rule_wr_ready),
      .acl_rule_wr_addr    (acl_rule_wr_addr),
      .acl_rule_wr_data    (acl_rule_wr_data),
      .acl_rule_wr_commit  (acl_rule_wr_commit),
      .dec_posted_valid    (dec_posted_valid),
      .dec_posted_level    (dec_posted_level),
      .dec_member_posted   (dec_member_posted),
      .dec_acl_posted_valid(dec_acl_posted_valid),
      .dec_acl_posted_level(dec_acl_posted_level),
      .dec_rule_posted     (dec_rule_posted),
      .dec_tok_push        (dec_tok_push),
      .dec_tok_mask        (dec_tok_mask),
      .dec_tok_multi       (dec_tok_multi),
      .dec_commit_fire     (dec_commit_fire),
      .seq_room            (seq_room),
      .seq_flip_pending    (seq_flip_pending),
      .cpl_room            (cpl_room),
      .cpl_push            (cpl_push),
      .cpl_cookie          (cpl_cookie),
      .cpl_index           (cpl_index),
      .cpl_code            (cpl_code),
      .cpl_opcode          (cpl_opcode),
      .cpl_hold            (cpl_hold),
      .cpl_hold_code       (cpl_hold_code),
      .cpl_hold_opcode     (cpl_hold_opcode),
      .cpl_error_done      (cpl_error_done),
      .cpl_void_error      (cpl_void_error),
      .dec_cmd_cons        (dec_cmd_cons),
      .dec_cmd_done        (dec_cmd_done),
      .dec_error_detect    (dec_error_detect),
      .dec_halt            (dec_halt),
      .dec_halt_code       (dec_halt_code),
      .dec_halt_opcode     (dec_halt_opcode),
      .dec_idle            (dec_idle)
  );

  om_upd_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_posted_valid    (dec_posted_valid),
      .seq_posted_level    (dec_posted_level),
      .mem_posted_landed   (mem_posted_landed),
      .seq_member_posted   (dec_member_posted),
      .ecmp_posted_landed  (ecmp_posted_landed),
      .seq_acl_posted_valid(dec_acl_posted_valid),
      .seq_acl_posted_level(dec_acl_posted_level),
      .seq_rule_posted     (dec_rule_posted),
      .acl_posted_landed   (acl_posted_landed),
      .seq_push            (dec_tok_push),
      .seq_push_mask       (dec_tok_mask),
      .seq_push_multi      (dec_tok_multi),
      .seq_commit_fire     (dec_commit_fire),
      .seq_room            (seq_room),
      .upd_tok_valid       (upd_tok_valid),
      .upd_tok_mask        (upd_tok_mask),
      .upd_tok_ready       (upd_tok_ready),
      .dir_flip_staged     (dir_flip_staged),
      .dir_flip_busy       (dir_flip_busy),
      .seq_idle            (seq_idle),
      .seq_flip_pending    (seq_flip_pending),
      .seq_posted_idle     (seq_posted_idle)
  );

  om_upd_cpl u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bresp       (m_axi_bresp),
      .cpl_base          (upd_cpl_base),
      .cpl_size          (upd_cpl_size),
      .cpl_cons          (upd_cpl_cons),
      .cpl_clear         (cpl_clear),
      .cpl_push          (cpl_push),
      .cpl_cookie        (cpl_cookie),
      .cpl_index         (cpl_index),
      .cpl_code          (cpl_code),
      .cpl_opcode        (cpl_opcode),
      .cpl_room          (cpl_room),
      .upd_fence_drained (upd_fence_drained),
      .cpl_retry         (cpl_retry),
      .cpl_discard       (cpl_discard),
      .cpl_void_error    (cpl_void_error),
      .cpl_hold          (cpl_hold),
      .cpl_hold_code     (cpl_hold_code),
      .cpl_hold_opcode   (cpl_hold_opcode),
      .cpl_error_done    (cpl_error_done),
      .cpl_idle          (cpl_idle),
      .cpl_prod          (upd_cpl_prod),
      .cpl_event         (upd_cpl_event),
      .cpl_wr_error_event(upd_cpl_wr_error_event)
  );

  om_upd_ctl u_ctl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .upd_init_done       (upd_init_done),
      .upd_ring_en         (upd_ring_en),
      .upd_ring_reset      (upd_ring_reset),
      .upd_restart         (upd_restart),
      .upd_cmd_cons_wr     (upd_cmd_cons_wr),
      .upd_cmd_cons_wdata  (upd_cmd_cons_wdata),
      .dec_error_detect    (dec_error_detect),
      .dec_halt            (dec_halt),
      .dec_halt_code       (dec_halt_code),
      .dec_halt_opcode     (dec_halt_opcode),
      .dec_idle            (dec_idle),
      .dec_cmd_cons        (dec_cmd_cons),
      .fetch_quiet         (fetch_quiet),
      .fetch_empty         (fetch_empty),
      .fetch_pending       (fetch_pending),
      .seq_idle            (seq_idle),
      .seq_posted_idle     (seq_posted_idle),
      .cpl_idle            (cpl_idle),
      .dir_flip_busy       (dir_flip_busy),
      .ctl_fetch_run       (fetch_run),
      .ctl_fetch_flush     (fetch_flush),
      .ctl_load            (ring_load),
      .ctl_load_index      (ring_load_index),
      .ctl_dec_stop        (dec_stop),
      .ctl_cpl_clear       (cpl_clear),
      .ctl_cpl_retry       (cpl_retry),
      .ctl_cpl_discard     (cpl_discard),
      .upd_halted          (upd_halted),
      .upd_halt_code       (upd_halt_code),
      .upd_halt_opcode     (upd_halt_opcode),
      .upd_halt_event      (upd_halt_event),
      .upd_reset_done      (upd_reset_done),
      .upd_reset_done_event(upd_reset_done_event),
      .upd_idle            (upd_idle),
      .upd_cmd_cons        (upd_cmd_cons)
  );

  assign upd_write_waiting = !seq_idle || mem_wr_valid || mem_map_wr_valid ||
      dir_rec_wr_valid || spt_wr_valid || dir_flip_wr_valid || ecmp_grp_wr_valid ||
      ecmp_mbr_wr_valid || acl_root_wr_valid || acl_word_wr_valid || acl_rule_wr_valid;
  assign upd_cnt_command = dec_cmd_done;

endmodule
