module om_csr #(
    parameter TILE_BITS   = 4,
    parameter WORD_BITS   = 10,
    parameter RECORD_BITS = 14,
    parameter BUCKET_BITS = 12,
    parameter GROUP_BITS  = 12,
    parameter SLOT_BITS   = 14,
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS  = 10,
    parameter COUNTERS    = 23
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                s_axil_awvalid,
    output wire                s_axil_awready,
    input  wire [        11:0] s_axil_awaddr,
    input  wire [         2:0] s_axil_awprot,
    input  wire                s_axil_wvalid,
    output wire                s_axil_wready,
    input  wire [        31:0] s_axil_wdata,
    input  wire [         3:0] s_axil_wstrb,
    output wire                s_axil_bvalid,
    input  wire                s_axil_bready,
    output wire [         1:0] s_axil_bresp,
    input  wire                s_axil_arvalid,
    output wire                s_axil_arready,
    input  wire [        11:0] s_axil_araddr,
    input  wire [         2:0] s_axil_arprot,
    output wire                s_axil_rvalid,
    input  wire                s_axil_rready,
    output wire [        31:0] s_axil_rdata,
    output wire [         1:0] s_axil_rresp,
    output wire                irq,
    output wire                csr_lookup_en,
    output wire                csr_ring_en,
    output wire                csr_ring_reset,
    output wire                csr_restart,
    output wire                csr_doorbell,
    output wire [        63:0] csr_cmd_base,
    output wire [         4:0] csr_cmd_size,
    output wire [        19:0] csr_cmd_prod,
    output wire                csr_cmd_cons_wr,
    output wire [        19:0] csr_cmd_cons_wdata,
    output wire [        63:0] csr_cpl_base,
    output wire [         4:0] csr_cpl_size,
    output wire [        19:0] csr_cpl_cons,
    output wire [         4:0] csr_w_ipv4,
    output wire [         4:0] csr_w_ipv6,
    output wire [         5:0] csr_bubble_limit,
    output wire [        15:0] csr_scrub_interval,
    output wire [        19:0] csr_discard_lo,
    output wire [        19:0] csr_discard_hi,
    output wire                csr_ecmp_enable,
    output wire [         7:0] csr_ecmp_base,
    output wire [        15:0] csr_ecmp_seed,
    output wire                csr_acl_enable,
    input  wire                csr_init_done,
    input  wire                csr_pipe_empty,
    input  wire                csr_halted,
    input  wire [         7:0] csr_halt_code,
    input  wire [         7:0] csr_halt_opcode,
    input  wire                csr_reset_done,
    input  wire                csr_ring_idle,
    input  wire [        19:0] csr_cmd_cons,
    input  wire [        19:0] csr_cpl_prod,
    input  wire                csr_cpl_event,
    input  wire                csr_halt_event,
    input  wire                csr_cpl_wr_error_event,
    input  wire                csr_reset_done_event,
    input  wire [        22:0] csr_err_valid,
    input  wire [       781:0] csr_err_info,
    input  wire [COUNTERS-1:0] csr_cnt_inc,
    input  wire [        22:0] csr_scrub_pass
);

  `include "om_defs.vh"
  `include "om_regs.vh"
  `include "om_cmd.vh"
  `include "om_acl_defs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam LOG_DEPTH_BITS = 4;
  localparam LOG_DEPTH = 16;
  localparam LOG_ENTRY_BITS = OM_RAM_BITS + OM_ERR_INFO_BITS;
  localparam EVENT_BITS = 5;
  localparam [OM_RAM_BITS-1:0] RAM_OLD_LAST = {1'b0, OM_ERRLOG_RAM_OLD_ACL};

  integer i;

  // Verilog-2005 has no elaboration error, so a configuration that the counter map does not fit instantiates a
  // module that does not exist, and lint, elaboration and synthesis stop on its name. The map takes 13 to 32
  // counters in the 256-byte page at OM_REG_COUNTER_BASE. COUNTERS sizes the increment port alone, because the
  // port list cannot see the include files.
  localparam CNT_SLOTS = 32;
  localparam CNT_COUNT_FITS = OM_COUNTERS > OM_CNT_SCRUB_PASSES && OM_COUNTERS <= CNT_SLOTS;
  localparam CNT_PAGE_FITS = OM_REG_COUNTER_BASE[7:0] == 8'd0 && OM_REG_COUNTER_BASE + 256 <= OM_REG_ERRLOG_STATUS;
  localparam CNT_PORT_FITS = COUNTERS == OM_COUNTERS;
  localparam [11:0] CNT_LAST_LO = OM_REG_COUNTER_BASE + 12'd8 * (OM_COUNTERS[11:0] - 12'd1);
  localparam [11:0] CNT_SECOND = (OM_COUNTERS > 16) ? OM_REG_COUNTER_BASE + 12'h080 : CNT_LAST_LO + 12'd8;
  localparam [11:0] CNT_SECOND_PAGE = {OM_REG_COUNTER_BASE[11:8], 8'b1???_????};
  localparam [15:0] CNT_SECOND_ROWS = (OM_COUNTERS > 16) ? 16'hFFFF >> (32 - OM_COUNTERS) : 16'h0000;

  generate
    if (!CNT_COUNT_FITS) begin : g_counter_count
      om_csr_counter_count_outside_13_to_32 u_refuse ();
    end
    if (!CNT_PAGE_FITS) begin : g_counter_page
      om_csr_counters_need_a_page_of_their_own u_refuse ();
    end
    if (!CNT_PORT_FITS) begin : g_counter_port
      om_csr_counters_parameter_differs_from_om_counters u_refuse ();
    end
  endgenerate

  // write channel
  wire csr_wr_fire;
  reg csr_live_q;
  reg csr_bvalid_q;
  reg [1:0] csr_bresp_q;
  wire [11:0] csr_wr_addr = {s_axil_awaddr[11:2], 2'b00};
  wire [31:0] csr_wr_mask = {
    {8{s_axil_wstrb[3]}}, {8{s_axil_wstrb[2]}}, {8{s_axil_wstrb[1]}}, {8{s_axil_wstrb[0]}}
  };

  // requests wait for the first edge after reset, so none is taken while the block is held in reset
  assign csr_wr_fire = csr_live_q && s_axil_awvalid && s_axil_wvalid && !csr_bvalid_q;
  assign s_axil_awready = csr_wr_fire;
  assign s_axil_wready = csr_wr_fire;
  assign s_axil_bvalid = csr_bvalid_q;
  assign s_axil_bresp = csr_bresp_q;

  // register state
  reg        csr_lookup_en_q;
  reg        csr_ring_en_q;
  reg [ 4:0] csr_w_ipv4_q;
  reg [ 4:0] csr_w_ipv6_q;
  reg [ 5:0] csr_bubble_q;
  reg [15:0] csr_scrub_q;
  reg [63:0] csr_cmd_base_q;
  reg [ 4:0] csr_cmd_size_q;
  reg [19:0] csr_cmd_prod_q;
  reg [63:0] csr_cpl_base_q;
  reg [ 4:0] csr_cpl_size_q;
  reg [19:0] csr_cpl_cons_q;
  reg [ 7:0] csr_int_status_q;
  reg [ 7:0] csr_int_enable_q;
  reg [ 7:0] csr_coal_count_q;
  reg [15:0] csr_coal_timer_q;
  reg        csr_ring_reset_q;
  reg        csr_restart_q;
  reg        csr_doorbell_q;
  reg        csr_cons_wr_q;
  reg [19:0] csr_cons_wdata_q;
  reg [19:0] csr_discard_lo_q;
  reg [19:0] csr_discard_hi_q;
  reg        csr_ecmp_enable_q;
  reg [ 7:0] csr_ecmp_base_q;
  reg [15:0] csr_ecmp_seed_q;
  reg        csr_acl_enable_q;

  // merged write value of a register
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  wire [31:0] shape_now = {19'd0, csr_w_ipv6_q, 3'd0, csr_w_ipv4_q};
  wire [31:0] shape_new = merge(shape_now, s_axil_wdata, csr_wr_mask);
  wire        shape_ok = !csr_lookup_en_q && csr_pipe_empty &&
                         (shape_new[4:0] >= OM_W_MIN) && (shape_new[4:0] <= OM_W_MAX) &&
                         (shape_new[12:8] >= OM_W_MIN) && (shape_new[12:8] <= OM_W_MAX);
  wire [31:0] bubble_new = merge({26'd0, csr_bubble_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] cmd_size_new = merge({27'd0, csr_cmd_size_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] cpl_size_new = merge({27'd0, csr_cpl_size_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] cmd_cons_new = merge({12'd0, csr_cmd_cons}, s_axil_wdata, csr_wr_mask);
  wire cons_writable = csr_halted || !csr_ring_en_q;
  wire [31:0] scrub_new = merge({16'd0, csr_scrub_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] cmd_prod_new = merge({12'd0, csr_cmd_prod_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] cpl_cons_new = merge({12'd0, csr_cpl_cons_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] int_enable_new = merge({24'd0, csr_int_enable_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] coalesce_new = merge(
      {csr_coal_timer_q, 8'd0, csr_coal_count_q}, s_axil_wdata, csr_wr_mask
  );
  wire [31:0] discard_lo_new = merge({12'd0, csr_discard_lo_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] discard_hi_new = merge({12'd0, csr_discard_hi_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] ecmp_window_now = {12'd0, csr_ecmp_base_q, 11'd0, csr_ecmp_enable_q};
  wire [31:0] ecmp_window_new = merge(ecmp_window_now, s_axil_wdata, csr_wr_mask);
  wire [31:0] ecmp_seed_new = merge({16'd0, csr_ecmp_seed_q}, s_axil_wdata, csr_wr_mask);
  wire [31:0] acl_ctrl_new = merge({31'd0, csr_acl_enable_q}, s_axil_wdata, csr_wr_mask);

  // write decode
  reg wr_err_c;
  reg wr_shape_refused_c;

  always @(*) begin
    wr_err_c = 1'b0;
    wr_shape_refused_c = 1'b0;
    case (csr_wr_addr)
      OM_REG_ID, OM_REG_VERSION, OM_REG_GEOMETRY, OM_REG_STATUS, OM_REG_HALT_INFO, OM_REG_CPL_PROD,
      OM_REG_ECMP_GEOMETRY, OM_REG_ACL_GEOMETRY, OM_REG_ERRLOG_STATUS, OM_REG_ERRLOG_DATA0,
      OM_REG_ERRLOG_DATA1:
      wr_err_c = 1'b0;
      OM_REG_CTRL, OM_REG_SCRUB, OM_REG_CMD_BASE_LO, OM_REG_CMD_BASE_HI, OM_REG_CMD_PROD, OM_REG_CPL_BASE_LO,
      OM_REG_CPL_BASE_HI, OM_REG_CPL_CONS, OM_REG_INT_STATUS, OM_REG_INT_ENABLE, OM_REG_INT_COALESCE,
      OM_REG_ERRLOG_POP, OM_REG_UELOG_PENDING, OM_REG_URPF_DISCARD_LO, OM_REG_URPF_DISCARD_HI,
      OM_REG_ECMP_WINDOW, OM_REG_ECMP_SEED, OM_REG_ACL_CTRL:
      wr_err_c = 1'b0;
      OM_REG_SHAPE: begin
        wr_err_c = !shape_ok;
        wr_shape_refused_c = !shape_ok;
      end
      OM_REG_BUBBLE: wr_err_c = (bubble_new[5:0] == 6'd0) || (bubble_new[31:6] != 26'd0);
      OM_REG_CMD_SIZE:
      wr_err_c = (cmd_size_new[4:0] < OM_RING_SIZE_MIN) || (cmd_size_new[4:0] > OM_RING_SIZE_MAX);
      OM_REG_CPL_SIZE:
      wr_err_c = (cpl_size_new[4:0] < OM_CPL_SIZE_MIN) || (cpl_size_new[4:0] > OM_CPL_SIZE_MAX);
      OM_REG_CMD_CONS: wr_err_c = !cons_writable;
      default: begin
        if (csr_wr_addr >= OM_REG_COUNTER_BASE && csr_wr_addr < OM_REG_COUNTER_BASE + 8 * OM_COUNTERS) begin
          wr_err_c = 1'b0;
        end else if (csr_wr_addr >= OM_REG_UELOG_BASE && csr_wr_addr < OM_REG_UELOG_BASE + 4 * OM_RAMS) begin
          wr_err_c = 1'b0;
        end else begin
          wr_err_c = 1'b1;
        end
      end
    endcase
  end

  wire wr_ok = csr_wr_fire && !wr_err_c;
  wire wr_int_status = wr_ok && (csr_wr_addr == OM_REG_INT_STATUS);
  wire wr_uelog_pending = wr_ok && (csr_wr_addr == OM_REG_UELOG_PENDING);

  // A pop is registered and drops the head entry at the next edge, to keep the write strobes off the
  // overflow count. Only one write is accepted per two cycles, so the log cannot empty before the pop acts.
  reg log_pop_q;
  wire wr_log_pop = csr_wr_fire && (csr_wr_addr == OM_REG_ERRLOG_POP) && s_axil_wstrb[0] && s_axil_wdata[0];

  // completion coalescing
  reg [7:0] coal_pending_q;
  reg [15:0] coal_age_q;
  wire [7:0] coal_count_eff = (csr_coal_count_q == 8'd0) ? 8'd1 : csr_coal_count_q;
  wire [7:0] coal_pending_next = coal_pending_q + {7'd0, csr_cpl_event};
  wire        coal_fire = (coal_pending_next != 8'd0) &&
                          ((coal_pending_next >= coal_count_eff) ||
                           ((csr_coal_timer_q != 16'd0) && (coal_age_q >= csr_coal_timer_q)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coal_pending_q <= 8'd0;
      coal_age_q <= 16'd0;
    end else if (coal_fire) begin
      coal_pending_q <= 8'd0;
      coal_age_q <= 16'd0;
    end else begin
      coal_pending_q <= coal_pending_next;
      coal_age_q <= (coal_pending_next == 8'd0) ? 16'd0 :
                    (coal_age_q == 16'hFFFF) ? coal_age_q : coal_age_q + 16'd1;
    end
  end

  // error events: one FIFO entry per cycle, lowest RAM first
  reg [  LOG_ENTRY_BITS-1:0] log_mem        [0:LOG_DEPTH-1];
  reg [    LOG_DEPTH_BITS:0] log_count_q;
  reg [  LOG_DEPTH_BITS-1:0] log_head_q;
  reg [  LOG_DEPTH_BITS-1:0] log_tail_q;
  reg [                 7:0] log_overflow_q;
  reg [         OM_RAMS-1:0] ue_pending_q;
  reg [                19:0] ue_addr_q      [  0:OM_RAMS-1];
  reg [         OM_RAMS-1:0] stage_valid_q;
  reg [OM_ERR_INFO_BITS-1:0] stage_info_q   [  0:OM_RAMS-1];
  reg                        ev_valid_c;
  reg [     OM_RAM_BITS-1:0] ev_ram_c;
  reg [OM_ERR_INFO_BITS-1:0] ev_info_c;
  reg [      EVENT_BITS-1:0] ev_corr_c;
  reg [      EVENT_BITS-1:0] ev_unc_c;
  reg [         OM_RAMS-1:0] ev_first_c;
  reg [         OM_RAMS-1:0] ev_lost_ram_c;
  reg [      EVENT_BITS-1:0] ev_lost_c;
  reg                        ev_dup_c;
  reg [    LOG_DEPTH_BITS:0] k;

  // new events by kind, for the counters and the interrupt causes
  always @(*) begin
    ev_corr_c = {EVENT_BITS{1'b0}};
    ev_unc_c  = {EVENT_BITS{1'b0}};
    for (i = 0; i < OM_RAMS; i = i + 1) begin
      if (csr_err_valid[i] &&
          (csr_err_info[OM_ERR_INFO_BITS*i+OM_ERRI_KIND_LSB+:2] == OM_ERRK_CORRECTED)) begin
        ev_corr_c = ev_corr_c + 1'b1;
      end
      if (csr_err_valid[i] &&
          (csr_err_info[OM_ERR_INFO_BITS*i+OM_ERRI_KIND_LSB+:2] == OM_ERRK_UNCORRECTABLE)) begin
        ev_unc_c = ev_unc_c + 1'b1;
      end
    end
  end

  // Lowest staged RAM goes to the FIFO. Each RAM is tested against a mask of those below it and
  // the picked fields are or-ed, because a chain of choices over the RAMs missed the clock.
  always @(*) begin
    ev_valid_c = |stage_valid_q;
    ev_ram_c   = {OM_RAM_BITS{1'b0}};
    ev_info_c  = {OM_ERR_INFO_BITS{1'b0}};
    for (i = 0; i < OM_RAMS; i = i + 1) begin
      ev_first_c[i] = stage_valid_q[i] && !(|(stage_valid_q & ~({OM_RAMS{1'b1}} << i)));
      ev_ram_c = ev_ram_c | ({OM_RAM_BITS{ev_first_c[i]}} & i[OM_RAM_BITS-1:0]);
      ev_info_c = ev_info_c | ({OM_ERR_INFO_BITS{ev_first_c[i]}} & stage_info_q[i]);
    end
    ev_dup_c = 1'b0;
    for (i = 0; i < LOG_DEPTH; i = i + 1) begin
      k = {1'b0, log_head_q} + i[LOG_DEPTH_BITS:0];
      if ((i < log_count_q) && (log_mem[k[LOG_DEPTH_BITS-1:0]][OM_ERR_INFO_BITS+:OM_RAM_BITS] == ev_ram_c) &&
          (log_mem[k[LOG_DEPTH_BITS-1:0]][OM_ERRI_ADDR_MSB:OM_ERRI_ADDR_LSB] ==
           ev_info_c[OM_ERRI_ADDR_MSB:OM_ERRI_ADDR_LSB])) begin
        ev_dup_c = 1'b1;
      end
    end
  end

  wire ev_suppress = ev_dup_c && (ev_info_c[OM_ERRI_KIND_MSB:OM_ERRI_KIND_LSB] == OM_ERRK_CORRECTED);
  wire log_pop = log_pop_q;
  wire log_full = (log_count_q == LOG_DEPTH[LOG_DEPTH_BITS:0]);
  wire log_push = ev_valid_c && !ev_suppress && (!log_full || log_pop);
  wire ev_drain = ev_valid_c && (ev_suppress || log_push);

  // an event whose RAM still has one staged is lost
  always @(*) begin
    ev_lost_c = {EVENT_BITS{1'b0}};
    for (i = 0; i < OM_RAMS; i = i + 1) begin
      ev_lost_ram_c[i] = csr_err_valid[i] && stage_valid_q[i] && !(ev_drain && ev_first_c[i]);
      ev_lost_c = ev_lost_c + {{(EVENT_BITS - 1) {1'b0}}, ev_lost_ram_c[i]};
    end
  end

  // Lost events reach the overflow count a cycle after they are found, to keep the staging and
  // duplicate search off its adder.
  reg  [EVENT_BITS-1:0] log_lost_q;
  wire [           8:0] log_overflow_sum = {1'b0, log_overflow_q} + {4'd0, log_lost_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= {OM_RAMS{1'b0}};
    end else begin
      for (i = 0; i < OM_RAMS; i = i + 1) begin
        if (csr_err_valid[i] && (!stage_valid_q[i] || (ev_drain && ev_first_c[i]))) begin
          stage_valid_q[i] <= 1'b1;
        end else if (ev_drain && ev_first_c[i]) begin
          stage_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < OM_RAMS; i = i + 1) begin
      if (csr_err_valid[i] && (!stage_valid_q[i] || (ev_drain && ev_first_c[i]))) begin
        stage_info_q[i] <= csr_err_info[OM_ERR_INFO_BITS*i+:OM_ERR_INFO_BITS];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_count_q <= {(LOG_DEPTH_BITS + 1) {1'b0}};
      log_head_q <= {LOG_DEPTH_BITS{1'b0}};
      log_tail_q <= {LOG_DEPTH_BITS{1'b0}};
      log_overflow_q <= 8'd0;
      log_pop_q <= 1'b0;
      log_lost_q <= {EVENT_BITS{1'b0}};
    end else begin
      log_count_q <= log_count_q + {{LOG_DEPTH_BITS{1'b0}}, log_push} - {{LOG_DEPTH_BITS{1'b0}}, log_pop};
      if (log_push) log_tail_q <= log_tail_q + 1'b1;
      if (log_pop) log_head_q <= log_head_q + 1'b1;
      log_overflow_q <= log_overflow_sum[8] ? 8'hFF : log_overflow_sum[7:0];
      log_pop_q <= wr_log_pop && (log_count_q != 0);
      log_lost_q <= ev_lost_c;
    end
  end

  always @(posedge clk) begin
    if (log_push) log_mem[log_tail_q] <= {ev_ram_c, ev_info_c};
  end

  // uncorrectable addresses held per RAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_pending_q <= {OM_RAMS{1'b0}};
      for (i = 0; i < OM_RAMS; i = i + 1) ue_addr_q[i] <= 20'd0;
    end else begin
      for (i = 0; i < OM_RAMS; i = i + 1) begin
        if (wr_uelog_pending && s_axil_wdata[i] && csr_wr_mask[i]) begin
          ue_pending_q[i] <= 1'b0;
        end else if (csr_err_valid[i] && !ue_pending_q[i] &&
                     (csr_err_info[OM_ERR_INFO_BITS*i+OM_ERRI_KIND_LSB+:2] == OM_ERRK_UNCORRECTABLE)) begin
          ue_pending_q[i] <= 1'b1;
          ue_addr_q[i] <= csr_err_info[OM_ERR_INFO_BITS*i+OM_ERRI_ADDR_LSB+:20];
        end
      end
    end
  end

  // interrupt causes
  wire [7:0] int_set;

  assign int_set[OM_INT_COMPLETION] = coal_fire;
  assign int_set[OM_INT_RING_HALT] = csr_halt_event;
  assign int_set[OM_INT_CPL_WRITE_ERROR] = csr_cpl_wr_error_event;
  assign int_set[OM_INT_ECC_CORRECTED] = (ev_corr_c != {EVENT_BITS{1'b0}});
  assign int_set[OM_INT_ECC_UNCORRECTABLE] = (ev_unc_c != {EVENT_BITS{1'b0}});
  assign int_set[OM_INT_LOG_OVERFLOW] = |ev_lost_ram_c;
  assign int_set[OM_INT_SHAPE_REFUSED] = csr_wr_fire && wr_shape_refused_c;
  assign int_set[OM_INT_RING_RESET_DONE] = csr_reset_done_event;

  // passes ended this cycle, one bit per RAM
  reg     [EVENT_BITS-1:0] scrub_pass_c;
  integer                  pass_ram;

  always @(*) begin
    scrub_pass_c = {EVENT_BITS{1'b0}};
    for (pass_ram = 0; pass_ram < OM_RAMS; pass_ram = pass_ram + 1) begin
      scrub_pass_c = scrub_pass_c + {{(EVENT_BITS - 1) {1'b0}}, csr_scrub_pass[pass_ram]};
    end
  end

  // counters
  reg  [          31:0] cnt_low_q      [0:OM_COUNTERS-1];
  reg  [          31:0] cnt_high_q     [0:OM_COUNTERS-1];
  reg                   cnt_carry_q    [0:OM_COUNTERS-1];
  reg  [          31:0] cnt_hi_latch_q;
  reg                   cnt_hi_carry_q;
  wire [EVENT_BITS-1:0] cnt_step       [0:OM_COUNTERS-1];

  genvar c;
  generate
    for (c = 0; c < OM_COUNTERS; c = c + 1) begin : g_cnt_step
      if (c == OM_CNT_CORRECTED) begin : g_corr
        assign cnt_step[c] = ev_corr_c;
      end else if (c == OM_CNT_UNCORRECTABLE) begin : g_unc
        assign cnt_step[c] = ev_unc_c;
      end else if (c == OM_CNT_SCRUB_PASSES) begin : g_scrub
        assign cnt_step[c] = scrub_pass_c;
      end else begin : g_inc
        assign cnt_step[c] = {{(EVENT_BITS - 1) {1'b0}}, csr_cnt_inc[c]};
      end
    end
  endgenerate

  // Event steps are registered before the adders, because some come straight from the key port and
  // the scrubbers, and a carry out of the low half reaches the high half a cycle later, to keep each
  // adder to 32 bits. A counter therefore shows an event one cycle later. A read of LO latches the
  // high half with its pending carry, so LO and HI always form one value.
  reg [EVENT_BITS-1:0] cnt_step_q[0:OM_COUNTERS-1];
  reg [32:0] cnt_low_sum[0:OM_COUNTERS-1];

  always @(*) begin
    for (i = 0; i < OM_COUNTERS; i = i + 1) begin
      cnt_low_sum[i] = {1'b0, cnt_low_q[i]} + {{(33 - EVENT_BITS) {1'b0}}, cnt_step_q[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < OM_COUNTERS; i = i + 1) begin
        cnt_low_q[i]   <= 32'd0;
        cnt_high_q[i]  <= 32'd0;
        cnt_carry_q[i] <= 1'b0;
        cnt_step_q[i]  <= {EVENT_BITS{1'b0}};
      end
    end else begin
      for (i = 0; i < OM_COUNTERS; i = i + 1) begin
        cnt_step_q[i]  <= cnt_step[i];
        cnt_low_q[i]   <= cnt_low_sum[i][31:0];
        cnt_carry_q[i] <= cnt_low_sum[i][32];
        cnt_high_q[i]  <= cnt_high_q[i] + {31'd0, cnt_carry_q[i]};
      end
    end
  end

  // register writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_live_q <= 1'b0;
      csr_bvalid_q <= 1'b0;
      csr_bresp_q <= RESP_OKAY;
      csr_lookup_en_q <= 1'b0;
      csr_ring_en_q <= 1'b0;
      csr_w_ipv4_q <= OM_W_RESET_IPV4[4:0];
      csr_w_ipv6_q <= OM_W_RESET_IPV6[4:0];
      csr_bubble_q <= 6'd63;
      csr_scrub_q <= 16'd0;
      csr_cmd_base_q <= 64'd0;
      csr_cmd_size_q <= OM_RING_SIZE_MIN[4:0];
      csr_cmd_prod_q <= 20'd0;
      csr_cpl_base_q <= 64'd0;
      csr_cpl_size_q <= OM_CPL_SIZE_MIN[4:0];
      csr_cpl_cons_q <= 20'd0;
      csr_int_status_q <= 8'd0;
      csr_int_enable_q <= 8'd0;
      csr_coal_count_q <= 8'd1;
      csr_coal_timer_q <= 16'd0;
      csr_ring_reset_q <= 1'b0;
      csr_restart_q <= 1'b0;
      csr_doorbell_q <= 1'b0;
      csr_cons_wr_q <= 1'b0;
      csr_cons_wdata_q <= 20'd0;
      csr_discard_lo_q <= OM_DISCARD_LO_RESET;
      csr_discard_hi_q <= OM_DISCARD_HI_RESET;
      csr_ecmp_enable_q <= 1'b0;
      csr_ecmp_base_q <= 8'd0;
      csr_ecmp_seed_q <= 16'd0;
      csr_acl_enable_q <= 1'b0;
    end else begin
      csr_live_q <= 1'b1;
      csr_ring_reset_q <= 1'b0;
      csr_restart_q <= 1'b0;
      csr_doorbell_q <= 1'b0;
      csr_cons_wr_q <= 1'b0;
      if (csr_bvalid_q && s_axil_bready) csr_bvalid_q <= 1'b0;
      if (csr_wr_fire) begin
        csr_bvalid_q <= 1'b1;
        csr_bresp_q  <= wr_err_c ? RESP_SLVERR : RESP_OKAY;
      end
      csr_int_status_q <= (csr_int_status_q & ~(wr_int_status ? (s_axil_wdata[7:0] & csr_wr_mask[7:0]) : 8'd0))
                          | int_set;
      if (wr_ok) begin
        case (csr_wr_addr)
          OM_REG_CTRL: begin
            if (s_axil_wstrb[0]) begin
              csr_lookup_en_q <= s_axil_wdata[OM_CTRL_LOOKUP_EN];
              csr_ring_en_q <= s_axil_wdata[OM_CTRL_RING_EN];
              csr_ring_reset_q <= s_axil_wdata[OM_CTRL_RING_RESET];
              csr_restart_q <= s_axil_wdata[OM_CTRL_RING_RESTART];
            end
          end
          OM_REG_SHAPE: begin
            csr_w_ipv4_q <= shape_new[4:0];
            csr_w_ipv6_q <= shape_new[12:8];
          end
          OM_REG_BUBBLE: csr_bubble_q <= bubble_new[5:0];
          OM_REG_SCRUB: csr_scrub_q <= scrub_new[15:0];
          OM_REG_CMD_BASE_LO:
          csr_cmd_base_q[31:0] <= merge(
              csr_cmd_base_q[31:0], s_axil_wdata, csr_wr_mask
          ) & 32'hFFFF_F000;
          OM_REG_CMD_BASE_HI:
          csr_cmd_base_q[63:32] <= merge(csr_cmd_base_q[63:32], s_axil_wdata, csr_wr_mask);
          OM_REG_CMD_SIZE: csr_cmd_size_q <= cmd_size_new[4:0];
          OM_REG_CMD_PROD: begin
            csr_cmd_prod_q <= cmd_prod_new[19:0];
            csr_doorbell_q <= 1'b1;
          end
          OM_REG_CMD_CONS: begin
            csr_cons_wr_q <= 1'b1;
            csr_cons_wdata_q <= cmd_cons_new[19:0];
          end
          OM_REG_CPL_BASE_LO:
          csr_cpl_base_q[31:0] <= merge(
              csr_cpl_base_q[31:0], s_axil_wdata, csr_wr_mask
          ) & 32'hFFFF_FFE0;
          OM_REG_CPL_BASE_HI:
          csr_cpl_base_q[63:32] <= merge(csr_cpl_base_q[63:32], s_axil_wdata, csr_wr_mask);
          OM_REG_CPL_SIZE: csr_cpl_size_q <= cpl_size_new[4:0];
          OM_REG_CPL_CONS: csr_cpl_cons_q <= cpl_cons_new[19:0];
          OM_REG_INT_ENABLE: csr_int_enable_q <= int_enable_new[7:0];
          OM_REG_INT_COALESCE: begin
            csr_coal_count_q <= coalesce_new[7:0];
            csr_coal_timer_q <= coalesce_new[31:16];
          end
          OM_REG_URPF_DISCARD_LO: csr_discard_lo_q <= discard_lo_new[19:0];
          OM_REG_URPF_DISCARD_HI: csr_discard_hi_q <= discard_hi_new[19:0];
          OM_REG_ECMP_WINDOW: begin
            csr_ecmp_enable_q <= ecmp_window_new[OM_ECMP_WINDOW_ENABLE];
            csr_ecmp_base_q   <= ecmp_window_new[OM_ECMP_WINDOW_BASE_MSB:OM_ECMP_WINDOW_BASE_LSB];
          end
          OM_REG_ECMP_SEED: csr_ecmp_seed_q <= ecmp_seed_new[15:0];
          OM_REG_ACL_CTRL: csr_acl_enable_q <= acl_ctrl_new[OM_ACL_CTRL_ENABLE];
          default: ;
        endcase
      end
    end
  end

  // read channel
  reg csr_rvalid_q;
  reg [31:0] csr_rdata_q;
  reg [1:0] csr_rresp_q;
  reg [31:0] rd_data_c;
  reg rd_err_c;
  wire [11:0] csr_rd_addr = {s_axil_araddr[11:2], 2'b00};
  // Reads wait while a pop or a CMD_CONS write is still to land, so that a read after the write sees it.
  wire rd_hold = log_pop_q || csr_cons_wr_q;
  wire csr_rd_fire = csr_live_q && s_axil_arvalid && !csr_rvalid_q && !rd_hold;
  wire [LOG_ENTRY_BITS-1:0] log_head_entry = log_mem[log_head_q];
  wire [11:0] cnt_offset = csr_rd_addr - OM_REG_COUNTER_BASE;
  wire [11:0] ue_offset = csr_rd_addr - OM_REG_UELOG_BASE;
  wire [3:0] cnt_row = cnt_offset[6:3];
  wire [OM_RAM_BITS-1:0] log_head_ram = log_head_entry[OM_ERR_INFO_BITS+:OM_RAM_BITS];
  wire [3:0] log_head_ram_old = (log_head_ram < RAM_OLD_LAST) ? log_head_ram[3:0] : OM_ERRLOG_RAM_OLD_ACL;
  wire cnt_second_ok = CNT_SECOND_ROWS[cnt_row];

  // Counters are read in groups of 16, each through one mux on offset bits 6:3. The read mux decodes the first
  // group by its address range and the second by its half page, and the latch picks the group by offset bit 7
  // after the muxes, so a second group adds no level to the first. A slot past the last counter repeats it, or
  // the slot 16 below when there is one group, so that a group of one counter needs no mux.
  wire [31:0] cnt_low_slot[0:CNT_SLOTS-1];
  wire [31:0] cnt_high_slot[0:CNT_SLOTS-1];
  wire cnt_carry_slot[0:CNT_SLOTS-1];

  generate
    for (c = 0; c < CNT_SLOTS; c = c + 1) begin : g_cnt_slot
      localparam FOLDED = (OM_COUNTERS > 16) ? c : c % 16;
      localparam SOURCE = (FOLDED < OM_COUNTERS) ? FOLDED : OM_COUNTERS - 1;
      assign cnt_low_slot[c]   = cnt_low_q[SOURCE];
      assign cnt_high_slot[c]  = cnt_high_q[SOURCE];
      assign cnt_carry_slot[c] = cnt_carry_q[SOURCE];
    end
  endgenerate

  // held uncorrectable addresses, one slot per RAM code; a slot past the last RAM repeats it
  localparam UE_SLOTS = 1 << OM_RAM_BITS;
  wire [19:0] ue_addr_slot[0:UE_SLOTS-1];

  generate
    for (c = 0; c < UE_SLOTS; c = c + 1) begin : g_ue_slot
      localparam SOURCE = (c < OM_RAMS) ? c : OM_RAMS - 1;
      assign ue_addr_slot[c] = ue_addr_q[SOURCE];
    end
  endgenerate

  wire [31:0] cnt_high_read = cnt_offset[7] ? cnt_high_slot[{1'b1, cnt_row}] : cnt_high_slot[{1'b0, cnt_row}];
  wire cnt_carry_read = cnt_offset[7] ? cnt_carry_slot[{1'b1, cnt_row}] : cnt_carry_slot[{1'b0, cnt_row}];

  // The latched high half takes its pending carry when HI is read, so the adder works from
  // registers and not from the read address.
  wire [31:0] cnt_hi_value = cnt_hi_latch_q + {31'd0, cnt_hi_carry_q};

  always @(*) begin
    rd_data_c = 32'd0;
    rd_err_c  = 1'b0;
    casez (csr_rd_addr)
      CNT_SECOND_PAGE: begin
        rd_data_c = {32{cnt_second_ok}} & (cnt_offset[2] ? cnt_hi_value : cnt_low_slot[{1'b1, cnt_row}]);
        rd_err_c = !cnt_second_ok;
      end
      OM_REG_ID: rd_data_c = OM_ID_VALUE;
      OM_REG_VERSION: rd_data_c = OM_VERSION_VALUE;
      OM_REG_GEOMETRY:
      rd_data_c = {
        OM_LATENCY[7:0],
        BUCKET_BITS[3:0],
        RECORD_BITS[3:0],
        OM_ENGINES[3:0],
        WORD_BITS[3:0],
        TILE_BITS[3:0],
        OM_LEVELS[3:0]
      };
      OM_REG_CTRL: rd_data_c = {30'd0, csr_ring_en_q, csr_lookup_en_q};
      OM_REG_STATUS:
      rd_data_c = {27'd0, csr_pipe_empty, csr_ring_idle, csr_reset_done, csr_halted, csr_init_done};
      OM_REG_SHAPE: rd_data_c = shape_now;
      OM_REG_BUBBLE: rd_data_c = {26'd0, csr_bubble_q};
      OM_REG_SCRUB: rd_data_c = {16'd0, csr_scrub_q};
      OM_REG_CMD_BASE_LO: rd_data_c = csr_cmd_base_q[31:0];
      OM_REG_CMD_BASE_HI: rd_data_c = csr_cmd_base_q[63:32];
      OM_REG_CMD_SIZE: rd_data_c = {27'd0, csr_cmd_size_q};
      OM_REG_CMD_PROD: rd_data_c = {12'd0, csr_cmd_prod_q};
      OM_REG_CMD_CONS: rd_data_c = {12'd0, csr_cmd_cons};
      OM_REG_HALT_INFO: rd_data_c = {16'd0, csr_halt_opcode, csr_halt_code};
      OM_REG_CPL_BASE_LO: rd_data_c = csr_cpl_base_q[31:0];
      OM_REG_CPL_BASE_HI: rd_data_c = csr_cpl_base_q[63:32];
      OM_REG_CPL_SIZE: rd_data_c = {27'd0, csr_cpl_size_q};
      OM_REG_CPL_PROD: rd_data_c = {12'd0, csr_cpl_prod};
      OM_REG_CPL_CONS: rd_data_c = {12'd0, csr_cpl_cons_q};
      OM_REG_INT_STATUS: rd_data_c = {24'd0, csr_int_status_q};
      OM_REG_INT_ENABLE: rd_data_c = {24'd0, csr_int_enable_q};
      OM_REG_INT_COALESCE: rd_data_c = {csr_coal_timer_q, 8'd0, csr_coal_count_q};
      OM_REG_URPF_DISCARD_LO: rd_data_c = {12'd0, csr_discard_lo_q};
      OM_REG_URPF_DISCARD_HI: rd_data_c = {12'd0, csr_discard_hi_q};
      OM_REG_ECMP_WINDOW: rd_data_c = ecmp_window_now;
      OM_REG_ECMP_SEED: rd_data_c = {16'd0, csr_ecmp_seed_q};
      OM_REG_ECMP_GEOMETRY: rd_data_c = {24'd0, SLOT_BITS[3:0], GROUP_BITS[3:0]};
      OM_REG_ACL_CTRL: rd_data_c = {31'd0, csr_acl_enable_q};
      OM_REG_ACL_GEOMETRY:
      rd_data_c = {
        12'd0, ACL_ROW_BITS[3:0], OM_ACL_BANKS[7:0], ACL_WORD_BITS[3:0], OM_ACL_LEVELS[3:0]
      };
      OM_REG_ERRLOG_STATUS: rd_data_c = {8'd0, log_overflow_q, 8'd0, 3'd0, log_count_q};
      OM_REG_ERRLOG_DATA0:
      rd_data_c = (log_count_q != 0) ? {1'b0, log_head_entry[OM_ERRI_CW_MSB:OM_ERRI_ADDR_LSB]} : 32'd0;
      OM_REG_ERRLOG_DATA1:
      rd_data_c = (log_count_q != 0) ?
          {1'b1, 18'd0, log_head_ram, 1'b0, log_head_entry[OM_ERRI_SCRUB_BIT],
           log_head_entry[OM_ERRI_KIND_MSB:OM_ERRI_KIND_LSB], log_head_ram_old} : 32'd0;
      OM_REG_ERRLOG_POP: rd_data_c = 32'd0;
      OM_REG_UELOG_PENDING: rd_data_c = {{(32 - OM_RAMS) {1'b0}}, ue_pending_q};
      default: begin
        if (csr_rd_addr >= OM_REG_COUNTER_BASE && csr_rd_addr < CNT_SECOND) begin
          rd_data_c = cnt_offset[2] ? cnt_hi_value : cnt_low_slot[{1'b0, cnt_row}];
        end else if (csr_rd_addr >= OM_REG_UELOG_BASE && csr_rd_addr < OM_REG_UELOG_BASE + 4 * OM_RAMS) begin
          rd_data_c = {12'd0, ue_addr_slot[ue_offset[OM_RAM_BITS+1:2]]};
        end else begin
          rd_err_c = 1'b1;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rvalid_q <= 1'b0;
      csr_rdata_q <= 32'd0;
      csr_rresp_q <= RESP_OKAY;
      cnt_hi_latch_q <= 32'd0;
      cnt_hi_carry_q <= 1'b0;
    end else begin
      if (csr_rvalid_q && s_axil_rready) csr_rvalid_q <= 1'b0;
      if (csr_rd_fire) begin
        csr_rvalid_q <= 1'b1;
        csr_rdata_q  <= rd_data_c;
        csr_rresp_q  <= rd_err_c ? RESP_SLVERR : RESP_OKAY;
        if (csr_rd_addr >= OM_REG_COUNTER_BASE && csr_rd_addr <= CNT_LAST_LO && !cnt_offset[2]) begin
          cnt_hi_latch_q <= cnt_high_read;
          cnt_hi_carry_q <= cnt_carry_read;
        end
      end
    end
  end

  assign s_axil_arready = csr_rd_fire;
  assign s_axil_rvalid  = csr_rvalid_q;
  assign s_axil_rdata   = csr_rdata_q;
  assign s_axil_rresp   = csr_rresp_q;

  // fields wider than the registers they feed
  wire csr_unused = &{1'b0, s_axil_awaddr[1:0], s_axil_awprot, s_axil_araddr[1:0], s_axil_arprot,
                      csr_cnt_inc[OM_CNT_UNCORRECTABLE:OM_CNT_CORRECTED], csr_cnt_inc[OM_CNT_SCRUB_PASSES],
                      shape_new[31:13], shape_new[7:5],
                      cmd_size_new[31:5], cpl_size_new[31:5], cmd_cons_new[31:20], scrub_new[31:16],
                      cmd_prod_new[31:20], cpl_cons_new[31:20], int_enable_new[31:8], coalesce_new[15:8], k[LOG_DEPTH_BITS],
                      discard_lo_new[31:20], discard_hi_new[31:20],
                      ecmp_window_new[31:20], ecmp_window_new[11:1], ecmp_seed_new[31:16], acl_ctrl_new[31:1],
                      cnt_offset[11:8], cnt_offset[1:0], ue_offset[11:7], ue_offset[1:0]};

  // outputs
  assign irq = |(csr_int_status_q & csr_int_enable_q);
  assign csr_lookup_en = csr_lookup_en_q;
  assign csr_ring_en = csr_ring_en_q;
  assign csr_ring_reset = csr_ring_reset_q;
  assign csr_restart = csr_restart_q;
  assign csr_doorbell = csr_doorbell_q;
  assign csr_cmd_base = csr_cmd_base_q;
  assign csr_cmd_size = csr_cmd_size_q;
  assign csr_cmd_prod = csr_cmd_prod_q;
  assign csr_cmd_cons_wr = csr_cons_wr_q;
  assign csr_cmd_cons_wdata = csr_cons_wdata_q;
  assign csr_cpl_base = csr_cpl_base_q;
  assign csr_cpl_size = csr_cpl_size_q;
  assign csr_cpl_cons = csr_cpl_cons_q;
  assign csr_w_ipv4 = csr_w_ipv4_q;
  assign csr_w_ipv6 = csr_w_ipv6_q;
  assign csr_bubble_limit = csr_bubble_q;
  assign csr_scrub_interval = csr_scrub_q;
  assign csr_discard_lo = csr_discard_lo_q;
  assign csr_discard_hi = csr_discard_hi_q;
  assign csr_ecmp_enable = csr_ecmp_enable_q;
  assign csr_ecmp_base = csr_ecmp_base_q;
  assign csr_ecmp_seed = csr_ecmp_seed_q;
  assign csr_acl_enable = csr_acl_enable_q;

endmodule
