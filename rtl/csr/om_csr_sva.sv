module om_csr_sva #(
    parameter GROUP_BITS    = 12,
    parameter SLOT_BITS     = 14,
    parameter ACL_WORD_BITS = 10,
    parameter ACL_ROW_BITS  = 10
) (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 11:0] s_axil_awaddr,
    input logic [  2:0] s_axil_awprot,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 11:0] s_axil_araddr,
    input logic [  2:0] s_axil_arprot,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         irq,
    input logic         csr_lookup_en,
    input logic         csr_ring_en,
    input logic         csr_ring_reset,
    input logic         csr_restart,
    input logic         csr_doorbell,
    input logic [  4:0] csr_cmd_size,
    input logic         csr_cmd_cons_wr,
    input logic [  4:0] csr_cpl_size,
    input logic [  4:0] csr_w_ipv4,
    input logic [  4:0] csr_w_ipv6,
    input logic [  5:0] csr_bubble_limit,
    input logic [ 19:0] csr_discard_lo,
    input logic [ 19:0] csr_discard_hi,
    input logic         csr_ecmp_enable,
    input logic [  7:0] csr_ecmp_base,
    input logic [ 15:0] csr_ecmp_seed,
    input logic         csr_acl_enable,
    input logic         csr_pipe_empty,
    input logic         csr_halted,
    input logic         csr_halt_event,
    input logic         csr_cpl_wr_error_event,
    input logic         csr_reset_done_event,
    input logic [ 22:0] csr_err_valid,
    input logic [781:0] csr_err_info,
    input logic [ 22:0] csr_scrub_pass,
    input logic [  7:0] csr_int_status_q,
    input logic [  7:0] csr_int_enable_q,
    input logic [  7:0] int_set,
    input logic [  4:0] log_count_q,
    input logic         log_pop_q,
    input logic [  7:0] log_overflow_q,
    input logic [ 22:0] ue_pending_q,
    input logic [459:0] ue_addr,
    input logic [ 22:0] stage_valid_q,
    input logic         ev_valid_c,
    input logic [  4:0] ev_ram_c,
    input logic [  4:0] ev_corr_c,
    input logic [  4:0] ev_unc_c,
    input logic [  4:0] scrub_pass_c
);

  `include "om_defs.vh"
  `include "om_regs.vh"
  `include "om_cmd.vh"
  `include "om_acl_defs.vh"

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;
  localparam LOG_DEPTH = 16;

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

  // register map of the specification
  function automatic logic mapped(input logic [11:2] address);
    logic [11:0] word;
    word = {address, 2'b00};
    case (word)
      OM_REG_ID, OM_REG_VERSION, OM_REG_GEOMETRY, OM_REG_CTRL, OM_REG_STATUS, OM_REG_SHAPE, OM_REG_BUBBLE,
      OM_REG_SCRUB, OM_REG_CMD_BASE_LO, OM_REG_CMD_BASE_HI, OM_REG_CMD_SIZE, OM_REG_CMD_PROD, OM_REG_CMD_CONS,
      OM_REG_HALT_INFO, OM_REG_CPL_BASE_LO, OM_REG_CPL_BASE_HI, OM_REG_CPL_SIZE, OM_REG_CPL_PROD, OM_REG_CPL_CONS,
      OM_REG_INT_STATUS, OM_REG_INT_ENABLE, OM_REG_INT_COALESCE, OM_REG_ERRLOG_STATUS, OM_REG_ERRLOG_DATA0,
      OM_REG_ERRLOG_DATA1, OM_REG_ERRLOG_POP, OM_REG_UELOG_PENDING, OM_REG_URPF_DISCARD_LO,
      OM_REG_URPF_DISCARD_HI, OM_REG_ECMP_WINDOW, OM_REG_ECMP_SEED, OM_REG_ECMP_GEOMETRY, OM_REG_ACL_CTRL,
      OM_REG_ACL_GEOMETRY:
      mapped = 1'b1;
      default:
      mapped = (word >= OM_REG_COUNTER_BASE && word < OM_REG_COUNTER_BASE + 12'(8 * OM_COUNTERS)) ||
               (word >= OM_REG_UELOG_BASE && word < OM_REG_UELOG_BASE + 12'(4 * OM_RAMS));
    endcase
  endfunction

  function automatic logic read_only(input logic [11:2] address);
    logic [11:0] word;
    word = {address, 2'b00};
    case (word)
      OM_REG_ID, OM_REG_VERSION, OM_REG_GEOMETRY, OM_REG_STATUS, OM_REG_HALT_INFO, OM_REG_CPL_PROD,
      OM_REG_ECMP_GEOMETRY, OM_REG_ACL_GEOMETRY, OM_REG_ERRLOG_STATUS, OM_REG_ERRLOG_DATA0,
      OM_REG_ERRLOG_DATA1:
      read_only = 1'b1;
      default:
      read_only = (word >= OM_REG_COUNTER_BASE && word < OM_REG_COUNTER_BASE + 12'(8 * OM_COUNTERS)) ||
                  (word >= OM_REG_UELOG_BASE && word < OM_REG_UELOG_BASE + 12'(4 * OM_RAMS));
    endcase
  endfunction

  logic        live_q;
  logic        aw_fire;
  logic        w_fire;
  logic        b_fire;
  logic        ar_fire;
  logic        r_fire;
  logic [11:0] write_word;
  logic        write_to;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire = s_axil_rvalid && s_axil_rready;
  assign write_word = {s_axil_awaddr[11:2], 2'b00};
  assign write_to = aw_fire && w_fire;

  // only the kind and address of an error event are checked here
  wire unused_info = &{1'b0, csr_err_info};

  // requests and responses outstanding
  logic [3:0] aw_open;
  logic [3:0] w_open;
  logic [3:0] ar_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= 1'b0;
      aw_open <= 4'd0;
      w_open  <= 4'd0;
      ar_open <= 4'd0;
    end else begin
      live_q  <= 1'b1;
      aw_open <= aw_open + 4'(aw_fire) - 4'(b_fire);
      w_open  <= w_open + 4'(w_fire) - 4'(b_fire);
      ar_open <= ar_open + 4'(ar_fire) - 4'(r_fire);
    end
  end

  // master side of the handshakes
  a_aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ) && $stable(
      s_axil_awprot
  ))
  else $error("AWVALID dropped or AWADDR changed before AWREADY");

  a_w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("WVALID dropped or WDATA changed before WREADY");

  a_ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ) && $stable(
      s_axil_arprot
  ))
  else $error("ARVALID dropped or ARADDR changed before ARREADY");

  // slave side of the handshakes
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("BVALID dropped or BRESP changed before BREADY");

  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("RVALID dropped or RDATA changed before RREADY");

  a_b_answers_request :
  assert property (s_axil_bvalid |-> aw_open != 4'd0 && w_open != 4'd0)
  else $error("write response without an address and data accepted");

  a_r_answers_request :
  assert property (s_axil_rvalid |-> ar_open != 4'd0)
  else $error("read response without an address accepted");

  a_one_write_open :
  assert property (aw_open <= 4'd1 && w_open <= 4'd1 && ar_open <= 4'd1)
  else $error("more requests accepted than responses given");

  a_b_in_time :
  assert property (aw_fire |-> ##[1:4] s_axil_bvalid)
  else $error("no write response within 4 cycles");

  a_r_in_time :
  assert property (ar_fire |-> ##[1:4] s_axil_rvalid)
  else $error("no read response within 4 cycles");

  a_resp_legal :
  assert property ((!s_axil_bvalid || s_axil_bresp == OKAY || s_axil_bresp == SLVERR) &&
                   (!s_axil_rvalid || s_axil_rresp == OKAY || s_axil_rresp == SLVERR))
  else $error("response neither OKAY nor SLVERR");

  a_known :
  assert property (!$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}
  ) && (!s_axil_bvalid || !$isunknown(
      s_axil_bresp
  )) && (!s_axil_rvalid || !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  )))
  else $error("AXI4-Lite control or response unknown");

  // from the second clock edge on: a random start state has no falling reset edge, so the
  // asynchronous reset takes hold in simulation only at the first clock edge
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n && edge_seen |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("AXI4-Lite ready or valid, or irq, high in reset");

  // responses by address
  a_unmapped_write :
  assert property (write_to && !mapped(
      s_axil_awaddr[11:2]
  ) |=> s_axil_bvalid && s_axil_bresp == SLVERR)
  else $error("write to unmapped %h not refused", $past(s_axil_awaddr));

  a_read_only_write :
  assert property (write_to && read_only(s_axil_awaddr[11:2]) |=> s_axil_bresp == OKAY)
  else $error("write to read-only %h refused", $past(s_axil_awaddr));

  a_unmapped_read :
  assert property (ar_fire && !mapped(
      s_axil_araddr[11:2]
  ) |=> s_axil_rvalid && s_axil_rresp == SLVERR && s_axil_rdata == 32'd0)
  else $error("read of unmapped %h not refused with 0", $past(s_axil_araddr));

  a_mapped_read :
  assert property (ar_fire && mapped(s_axil_araddr[11:2]) |=> s_axil_rvalid && s_axil_rresp == OKAY)
  else $error("read of %h refused", $past(s_axil_araddr));

  // shape changes only while idle
  a_shape_refused :
  assert property (write_to && write_word == OM_REG_SHAPE && (csr_lookup_en || !csr_pipe_empty) |=>
      s_axil_bresp == SLVERR && $stable(
      csr_w_ipv4
  ) && $stable(
      csr_w_ipv6
  ) && csr_int_status_q[OM_INT_SHAPE_REFUSED])
  else $error("shape write with lookups on or the pipeline busy not refused");

  a_shape_change_idle :
  assert property ($changed(
      csr_w_ipv4
  ) || $changed(
      csr_w_ipv6
  ) |-> $past(
      write_to && write_word == OM_REG_SHAPE && !csr_lookup_en && csr_pipe_empty
  ) && s_axil_bresp == OKAY)
  else $error("shape changed without an accepted write while idle");

  a_shape_cause :
  assert property (int_set[OM_INT_SHAPE_REFUSED] == (write_to && write_word == OM_REG_SHAPE && (csr_lookup_en || !csr_pipe_empty ||
      ((s_axil_wstrb[0] ? s_axil_wdata[4:0] : csr_w_ipv4) < 5'(OM_W_MIN)) ||
      ((s_axil_wstrb[0] ? s_axil_wdata[4:0] : csr_w_ipv4) > 5'(OM_W_MAX)) ||
      ((s_axil_wstrb[1] ? s_axil_wdata[12:8] : csr_w_ipv6) < 5'(OM_W_MIN)) ||
      ((s_axil_wstrb[1] ? s_axil_wdata[12:8] : csr_w_ipv6) > 5'(OM_W_MAX)))))
  else $error("SHAPE_REFUSED cause differs from a refused shape write");

  a_values_legal :
  assert property (csr_w_ipv4 >= 5'(OM_W_MIN) && csr_w_ipv4 <= 5'(OM_W_MAX) && csr_w_ipv6 >= 5'(OM_W_MIN) &&
                   csr_w_ipv6 <= 5'(OM_W_MAX) && csr_bubble_limit != 6'd0 &&
                   csr_cmd_size >= 5'(OM_RING_SIZE_MIN) && csr_cmd_size <= 5'(OM_RING_SIZE_MAX) &&
                   csr_cpl_size >= 5'(OM_CPL_SIZE_MIN) && csr_cpl_size <= 5'(OM_CPL_SIZE_MAX))
  else $error("a register holds a value its write would refuse");

  // discard range
  function automatic logic [19:0] merged(input logic [19:0] old_value, input logic [31:0] data,
                                         input logic [3:0] strobes);
    logic [31:0] mask;
    mask   = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
    merged = 20'((32'(old_value) & ~mask) | (data & mask));
  endfunction

  logic [11:0] read_word;

  assign read_word = {s_axil_araddr[11:2], 2'b00};

  a_discard_reset :
  assert property (disable iff (1'b0) !rst_n && edge_seen |->
      csr_discard_lo == OM_DISCARD_LO_RESET && csr_discard_hi == OM_DISCARD_HI_RESET)
  else $error("discard range not empty in reset");

  a_discard_lo_write :
  assert property (write_to && write_word == OM_REG_URPF_DISCARD_LO |=> s_axil_bresp == OKAY &&
      csr_discard_lo == $past(
      merged(csr_discard_lo, s_axil_wdata, s_axil_wstrb)
  ))
  else $error("URPF_DISCARD_LO write not taken at its accepting edge");

  a_discard_hi_write :
  assert property (write_to && write_word == OM_REG_URPF_DISCARD_HI |=> s_axil_bresp == OKAY &&
      csr_discard_hi == $past(
      merged(csr_discard_hi, s_axil_wdata, s_axil_wstrb)
  ))
  else $error("URPF_DISCARD_HI write not taken at its accepting edge");

  a_discard_lo_held :
  assert property (!(write_to && write_word == OM_REG_URPF_DISCARD_LO) |=> $stable(csr_discard_lo))
  else $error("URPF_DISCARD_LO changed without a write");

  a_discard_hi_held :
  assert property (!(write_to && write_word == OM_REG_URPF_DISCARD_HI) |=> $stable(csr_discard_hi))
  else $error("URPF_DISCARD_HI changed without a write");

  a_discard_lo_read :
  assert property (ar_fire && read_word == OM_REG_URPF_DISCARD_LO |=> s_axil_rdata == {12'd0, $past(
      csr_discard_lo
  )})
  else $error("URPF_DISCARD_LO read differs from the register");

  a_discard_hi_read :
  assert property (ar_fire && read_word == OM_REG_URPF_DISCARD_HI |=> s_axil_rdata == {12'd0, $past(
      csr_discard_hi
  )})
  else $error("URPF_DISCARD_HI read differs from the register");

  a_version_read :
  assert property (ar_fire && read_word == OM_REG_VERSION |=> s_axil_rdata == OM_VERSION_VALUE)
  else $error("VERSION read differs from the release");

  // ECMP window, seed and table sizes
  logic [31:0] ecmp_window;
  logic [31:0] ecmp_window_merged;
  logic [15:0] ecmp_seed_merged;
  logic [31:0] write_mask;

  assign ecmp_window = 32'({csr_ecmp_base, 12'd0}) | 32'(csr_ecmp_enable);
  assign write_mask = {
    {8{s_axil_wstrb[3]}}, {8{s_axil_wstrb[2]}}, {8{s_axil_wstrb[1]}}, {8{s_axil_wstrb[0]}}
  };
  assign ecmp_window_merged = (ecmp_window & ~write_mask) | (s_axil_wdata & write_mask);
  assign ecmp_seed_merged = (csr_ecmp_seed & ~write_mask[15:0]) | (s_axil_wdata[15:0] & write_mask[15:0]);

  a_ecmp_reset :
  assert property (disable iff (1'b0) !rst_n && edge_seen |->
      !csr_ecmp_enable && csr_ecmp_base == 8'd0 && csr_ecmp_seed == 16'd0)
  else $error("ECMP window or seed not zero in reset");

  a_ecmp_window_write :
  assert property (write_to && write_word == OM_REG_ECMP_WINDOW |=> s_axil_bresp == OKAY &&
      csr_ecmp_enable == $past(
      ecmp_window_merged[OM_ECMP_WINDOW_ENABLE]
  ) && csr_ecmp_base == $past(
      ecmp_window_merged[OM_ECMP_WINDOW_BASE_MSB:OM_ECMP_WINDOW_BASE_LSB]
  ))
  else $error("ECMP_WINDOW write not taken at its accepting edge");

  a_ecmp_seed_write :
  assert property (write_to && write_word == OM_REG_ECMP_SEED |=> s_axil_bresp == OKAY &&
      csr_ecmp_seed == $past(
      ecmp_seed_merged
  ))
  else $error("ECMP_SEED write not taken at its accepting edge");

  a_ecmp_window_held :
  assert property (!(write_to && write_word == OM_REG_ECMP_WINDOW) |=> $stable(
      csr_ecmp_enable
  ) && $stable(
      csr_ecmp_base
  ))
  else $error("ECMP_WINDOW changed without a write");

  a_ecmp_seed_held :
  assert property (!(write_to && write_word == OM_REG_ECMP_SEED) |=> $stable(csr_ecmp_seed))
  else $error("ECMP_SEED changed without a write");

  a_ecmp_window_read :
  assert property (ar_fire && read_word == OM_REG_ECMP_WINDOW |=> s_axil_rdata == $past(
      ecmp_window
  ))
  else $error("ECMP_WINDOW read differs from the register");

  a_ecmp_seed_read :
  assert property (ar_fire && read_word == OM_REG_ECMP_SEED |=> s_axil_rdata == {16'd0, $past(
      csr_ecmp_seed
  )})
  else $error("ECMP_SEED read differs from the register");

  a_ecmp_geometry_read :
  assert property (ar_fire && read_word == OM_REG_ECMP_GEOMETRY |=>
      s_axil_rdata == {24'd0, 4'(SLOT_BITS), 4'(GROUP_BITS)})
  else $error("ECMP_GEOMETRY read differs from the build");

  // classification enable and ACL geometry
  logic [31:0] acl_ctrl_merged;

  assign acl_ctrl_merged = ({31'd0, csr_acl_enable} & ~write_mask) | (s_axil_wdata & write_mask);

  a_acl_reset :
  assert property (disable iff (1'b0) !rst_n && edge_seen |-> !csr_acl_enable)
  else $error("ACL_CTRL.ENABLE not zero in reset");

  a_acl_ctrl_write :
  assert property (write_to && write_word == OM_REG_ACL_CTRL |=> s_axil_bresp == OKAY &&
      csr_acl_enable == $past(
      acl_ctrl_merged[OM_ACL_CTRL_ENABLE]
  ))
  else $error("ACL_CTRL write not taken at its accepting edge");

  a_acl_ctrl_held :
  assert property (!(write_to && write_word == OM_REG_ACL_CTRL) |=> $stable(csr_acl_enable))
  else $error("ACL_CTRL changed without a write");

  a_acl_ctrl_read :
  assert property (ar_fire && read_word == OM_REG_ACL_CTRL |=> s_axil_rdata == {31'd0, $past(
      csr_acl_enable
  )})
  else $error("ACL_CTRL read differs from the register");

  a_acl_geometry_read :
  assert property (ar_fire && read_word == OM_REG_ACL_GEOMETRY |=> s_axil_rdata == {
      12'd0, 4'(ACL_ROW_BITS), 8'(OM_ACL_BANKS), 4'(ACL_WORD_BITS), 4'(OM_ACL_LEVELS)})
  else $error("ACL_GEOMETRY read differs from the build");

  // the low RAM field of an error log entry keeps the earlier codes and reads 15 for an ACL RAM
  a_errlog_ram_fields :
  assert property (ar_fire && read_word == OM_REG_ERRLOG_DATA1 && log_count_q != 0 |=>
      s_axil_rdata[3:0] == ((s_axil_rdata[12:8] < 5'(OM_ERRLOG_RAM_OLD_ACL)) ? s_axil_rdata[11:8] :
                            OM_ERRLOG_RAM_OLD_ACL) && s_axil_rdata[12:8] < 5'(OM_RAMS) &&
      s_axil_rdata[30:13] == '0 && s_axil_rdata[7] == 1'b0)
  else $error("ERRLOG_DATA1 RAM fields %h disagree", s_axil_rdata);

  // consumer index writes and control pulses
  a_cons_refused :
  assert property (write_to && write_word == OM_REG_CMD_CONS && csr_ring_en && !csr_halted |=>
      s_axil_bresp == SLVERR && !csr_cmd_cons_wr)
  else $error("CMD_CONS written while the ring runs");

  a_cons_pulse :
  assert property (csr_cmd_cons_wr |-> $past(
      write_to && write_word == OM_REG_CMD_CONS && (csr_halted || !csr_ring_en)
  ))
  else $error("CMD_CONS write pulse without an allowed write");

  a_doorbell :
  assert property (live_q |-> csr_doorbell == $past(write_to && write_word == OM_REG_CMD_PROD))
  else $error("doorbell pulse differs from a CMD_PROD write");

  a_ring_reset_pulse :
  assert property (live_q |-> csr_ring_reset == $past(
      write_to && write_word == OM_REG_CTRL && s_axil_wstrb[0] && s_axil_wdata[OM_CTRL_RING_RESET]
  ))
  else $error("ring reset pulse differs from a CTRL write");

  a_restart_pulse :
  assert property (live_q |-> csr_restart == $past(
      write_to && write_word == OM_REG_CTRL && s_axil_wstrb[0] && s_axil_wdata[OM_CTRL_RING_RESTART]
  ))
  else $error("restart pulse differs from a CTRL write");

  // interrupt causes
  logic [7:0] clear_mask;

  assign clear_mask = (write_to && write_word == OM_REG_INT_STATUS && s_axil_wstrb[0]) ? s_axil_wdata[7:0] :
      8'd0;

  a_irq_level :
  assert property (irq == |(csr_int_status_q & csr_int_enable_q))
  else $error("irq differs from INT_STATUS & INT_ENABLE");

  a_event_causes :
  assert property (int_set[OM_INT_RING_HALT] == csr_halt_event &&
                   int_set[OM_INT_CPL_WRITE_ERROR] == csr_cpl_wr_error_event &&
                   int_set[OM_INT_RING_RESET_DONE] == csr_reset_done_event)
  else $error("ring event not raised as its interrupt cause");

  genvar cause;
  generate
    for (cause = 0; cause < OM_INT_CAUSES; cause++) begin : g_cause
      a_cause_set :
      assert property (int_set[cause] |=> csr_int_status_q[cause])
      else $error("interrupt cause %0d not set by its event", cause);

      a_cause_w1c :
      assert property (clear_mask[cause] && !int_set[cause] |=> !csr_int_status_q[cause])
      else $error("interrupt cause %0d not cleared by writing 1", cause);

      a_cause_sticky :
      assert property (csr_int_status_q[cause] && !clear_mask[cause] |=> csr_int_status_q[cause])
      else $error("interrupt cause %0d cleared without a write", cause);

      a_cause_no_event :
      assert property (!csr_int_status_q[cause] && !int_set[cause] |=> !csr_int_status_q[cause])
      else $error("interrupt cause %0d set without its event", cause);
    end
  endgenerate

  // error log
  a_log_depth :
  assert property (log_count_q <= 5'(LOG_DEPTH))
  else $error("error log holds %0d entries", log_count_q);

  a_pop_registered :
  assert property (live_q |-> log_pop_q == $past(
      write_to && write_word == OM_REG_ERRLOG_POP && s_axil_wstrb[0] && s_axil_wdata[0] && log_count_q != 5'd0
  ))
  else $error("error log pop differs from an accepted ERRLOG_POP write");

  a_pop_has_entry :
  assert property (log_pop_q |-> log_count_q != 5'd0)
  else $error("error log popped while empty");

  a_pop_before_read :
  assert property (log_pop_q |-> !s_axil_arready)
  else $error("read accepted before the error log pop acted");

  a_cons_before_read :
  assert property (csr_cmd_cons_wr |-> !s_axil_arready)
  else $error("read accepted before the CMD_CONS write reached the update engine");

  a_overflow_saturates :
  assert property (1'b1 |=> log_overflow_q >= $past(log_overflow_q))
  else $error("overflow count went down without a reset");

  // per-RAM terms sit at module level, because Verilator mixed up nets declared inside the loop
  // below when its properties used them
  logic [OM_RAMS-1:0] ue_clear;
  logic [OM_RAMS-1:0] ue_event;
  logic [OM_RAMS-1:0] ce_event;
  logic [      459:0] ue_addr_before;

  always_comb begin
    for (int r = 0; r < OM_RAMS; r++) begin
      ue_clear[r] = write_to && write_word == OM_REG_UELOG_PENDING && s_axil_wstrb[r/8] && s_axil_wdata[r];
      ue_event[r] = csr_err_valid[r] &&
          csr_err_info[OM_ERR_INFO_BITS*r+OM_ERRI_KIND_LSB+:2] == OM_ERRK_UNCORRECTABLE;
      ce_event[r] = csr_err_valid[r] &&
          csr_err_info[OM_ERR_INFO_BITS*r+OM_ERRI_KIND_LSB+:2] == OM_ERRK_CORRECTED;
    end
  end

  always_ff @(posedge clk) ue_addr_before <= ue_addr;

  a_ue_cause :
  assert property (|ue_event |-> int_set[OM_INT_ECC_UNCORRECTABLE])
  else $error("uncorrectable error raised no interrupt cause");

  a_ce_cause :
  assert property (|ce_event |-> int_set[OM_INT_ECC_CORRECTED])
  else $error("corrected error raised no interrupt cause");

  // counter steps of the error and scrub counters, one per RAM
  a_error_steps :
  assert property (ev_corr_c == 5'($countones(ce_event)) && ev_unc_c == 5'($countones(ue_event)))
  else $error("error counter steps differ from the events of the cycle");

  a_scrub_steps :
  assert property (scrub_pass_c == 5'($countones(csr_scrub_pass)))
  else $error("scrub pass step differs from the passes ended in the cycle");

  // the lowest staged RAM goes to the FIFO
  logic [OM_RAMS-1:0] staged_below;

  assign staged_below = stage_valid_q & ((OM_RAMS'(1) << ev_ram_c) - OM_RAMS'(1));

  a_lowest_first :
  assert property (ev_valid_c == |stage_valid_q && (!ev_valid_c || (ev_ram_c < 5'(OM_RAMS) &&
      stage_valid_q[ev_ram_c] && staged_below == '0)))
  else $error("error log offered RAM %0d with a lower RAM staged", ev_ram_c);

  genvar ram;
  generate
    for (ram = 0; ram < OM_RAMS; ram++) begin : g_ram
      localparam AT = 20 * (OM_RAMS - 1 - ram);

      a_ue_capture :
      assert property (!ue_pending_q[ram] && ue_event[ram] && !ue_clear[ram] |=> ue_pending_q[ram] &&
          ue_addr[AT+:20] == $past(
          csr_err_info[OM_ERR_INFO_BITS*ram+OM_ERRI_ADDR_LSB+:20]
      ))
      else $error("uncorrectable address of RAM %0d not captured", ram);

      a_ue_held :
      assert property (ue_pending_q[ram] && !ue_clear[ram] |=> ue_pending_q[ram] &&
          ue_addr[AT+:20] == ue_addr_before[AT+:20])
      else $error("held uncorrectable address of RAM %0d lost or replaced", ram);

      a_ue_cleared :
      assert property (ue_clear[ram] |=> !ue_pending_q[ram])
      else $error("pending bit of RAM %0d not cleared by writing 1", ram);

      a_event_staged :
      assert property (csr_err_valid[ram] |=> stage_valid_q[ram])
      else $error("error event of RAM %0d not staged", ram);
    end
  endgenerate

endmodule

bind om_csr om_csr_sva #(
    .GROUP_BITS   (GROUP_BITS),
    .SLOT_BITS    (SLOT_BITS),
    .ACL_WORD_BITS(ACL_WORD_BITS),
    .ACL_ROW_BITS (ACL_ROW_BITS)
) u_om_csr_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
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
    .csr_cmd_size          (csr_cmd_size),
    .csr_cmd_cons_wr       (csr_cmd_cons_wr),
    .csr_cpl_size          (csr_cpl_size),
    .csr_w_ipv4            (csr_w_ipv4),
    .csr_w_ipv6            (csr_w_ipv6),
    .csr_bubble_limit      (csr_bubble_limit),
    .csr_discard_lo        (csr_discard_lo),
    .csr_discard_hi        (csr_discard_hi),
    .csr_ecmp_enable       (csr_ecmp_enable),
    .csr_ecmp_base         (csr_ecmp_base),
    .csr_ecmp_seed         (csr_ecmp_seed),
    .csr_acl_enable        (csr_acl_enable),
    .csr_pipe_empty        (csr_pipe_empty),
    .csr_halted            (csr_halted),
    .csr_halt_event        (csr_halt_event),
    .csr_cpl_wr_error_event(csr_cpl_wr_error_event),
    .csr_reset_done_event  (csr_reset_done_event),
    .csr_err_valid         (csr_err_valid),
    .csr_err_info          (csr_err_info),
    .csr_scrub_pass        (csr_scrub_pass),
    .csr_int_status_q      (csr_int_status_q),
    .csr_int_enable_q      (csr_int_enable_q),
    .int_set               (int_set),
    .log_count_q           (log_count_q),
    .log_pop_q             (log_pop_q),
    .log_overflow_q        (log_overflow_q),
    .ue_pending_q          (ue_pending_q),
    .ue_addr               ({>>{ue_addr_q}}),
    .stage_valid_q         (stage_valid_q),
    .ev_valid_c            (ev_valid_c),
    .ev_ram_c              (ev_ram_c),
    .ev_corr_c             (ev_corr_c),
    .ev_unc_c              (ev_unc_c),
    .scrub_pass_c          (scrub_pass_c)
);
