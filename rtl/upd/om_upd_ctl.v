module om_upd_ctl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        upd_init_done,
    input  wire        upd_ring_en,
    input  wire        upd_ring_reset,
    input  wire        upd_restart,
    input  wire        upd_cmd_cons_wr,
    input  wire [19:0] upd_cmd_cons_wdata,
    input  wire        dec_error_detect,
    input  wire        dec_halt,
    input  wire [ 7:0] dec_halt_code,
    input  wire [ 7:0] dec_halt_opcode,
    input  wire        dec_idle,
    input  wire [19:0] dec_cmd_cons,
    input  wire        fetch_quiet,
    input  wire        fetch_empty,
    input  wire        fetch_pending,
    input  wire        seq_idle,
    input  wire        seq_posted_idle,
    input  wire        cpl_idle,
    input  wire        dir_flip_busy,
    output wire        ctl_fetch_run,
    output wire        ctl_fetch_flush,
    output wire        ctl_load,
    output wire [19:0] ctl_load_index,
    output wire        ctl_dec_stop,
    output wire        ctl_cpl_clear,
    output wire        ctl_cpl_retry,
    output wire        ctl_cpl_discard,
    output wire        upd_halted,
    output wire [ 7:0] upd_halt_code,
    output wire [ 7:0] upd_halt_opcode,
    output wire        upd_halt_event,
    output wire        upd_reset_done,
    output wire        upd_reset_done_event,
    output wire        upd_idle,
    output wire [19:0] upd_cmd_cons
);

  `include "om_cmd.vh"

  reg halted_q;
  reg [7:0] halt_code_q;
  reg [7:0] halt_opcode_q;
  reg halt_event_q;
  reg err_active_q;
  reg reset_active_q;
  reg reset_finish_q;
  reg reset_done_q;
  reg reset_event_q;
  reg load_pending_q;
  reg [19:0] load_value_q;
  reg load_q;
  reg [19:0] load_index_q;
  reg flush_q;
  reg cpl_clear_q;
  reg idle_q;

  wire reset_start = upd_ring_reset && !reset_active_q;
  wire reset_drained = reset_active_q && !reset_finish_q && !load_q && !dec_halt && dec_idle &&
      fetch_quiet && seq_idle && cpl_idle;
  // a restart that meets a CMD_CONS load waits for it, so the restart fetches from the new index
  reg restart_pending_q;
  wire restart_request = (upd_restart || restart_pending_q) && halted_q && !reset_active_q;
  wire restart = restart_request && !load_q && !load_pending_q;
  wire load_apply = load_pending_q && dec_idle && !load_q && !reset_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q          <= 1'b0;
      halt_code_q       <= OM_ERR_NONE;
      halt_opcode_q     <= 8'd0;
      halt_event_q      <= 1'b0;
      err_active_q      <= 1'b0;
      reset_active_q    <= 1'b0;
      reset_finish_q    <= 1'b0;
      reset_done_q      <= 1'b1;
      reset_event_q     <= 1'b0;
      load_pending_q    <= 1'b0;
      restart_pending_q <= 1'b0;
      load_value_q      <= 20'd0;
      load_q            <= 1'b0;
      load_index_q      <= 20'd0;
      flush_q           <= 1'b0;
      cpl_clear_q       <= 1'b0;
      idle_q            <= 1'b0;
    end else begin
      halt_event_q <= dec_halt;
      reset_event_q <= reset_finish_q;
      reset_finish_q <= reset_drained;
      cpl_clear_q <= reset_drained;
      load_q <= reset_drained || restart || load_apply;
      restart_pending_q <= restart_request && !restart;
      flush_q        <= dec_error_detect || dec_halt || reset_start || reset_drained || restart ||
          load_apply;

      if (reset_drained) load_index_q <= 20'd0;
      else if (restart) load_index_q <= dec_cmd_cons;
      else if (load_apply) load_index_q <= load_value_q;

      // halt and its report
      if (dec_halt) begin
        halted_q      <= 1'b1;
        halt_code_q   <= dec_halt_code;
        halt_opcode_q <= dec_halt_opcode;
      end else if (restart || reset_drained) begin
        halted_q      <= 1'b0;
        halt_code_q   <= OM_ERR_NONE;
        halt_opcode_q <= 8'd0;
      end

      if (dec_error_detect) err_active_q <= 1'b1;
      else if (restart || reset_drained || load_apply) err_active_q <= 1'b0;

      // soft ring reset
      if (reset_start) begin
        reset_active_q <= 1'b1;
        reset_done_q   <= 1'b0;
      end else if (reset_finish_q) begin
        reset_active_q <= 1'b0;
        reset_done_q   <= 1'b1;
      end

      // consumer index written by software
      if (reset_start || load_apply) begin
        load_pending_q <= 1'b0;
      end else if (upd_cmd_cons_wr && !reset_active_q) begin
        load_pending_q <= 1'b1;
        load_value_q   <= upd_cmd_cons_wdata;
      end

      // a started flip's copy-back runs on past a ring reset, and the ring is not idle until it is done
      idle_q <= fetch_empty && fetch_quiet && !fetch_pending && dec_idle && seq_idle &&
          seq_posted_idle && cpl_idle && !dir_flip_busy && !reset_active_q && !load_pending_q && !load_q;
    end
  end

  assign ctl_fetch_run = upd_init_done && upd_ring_en && !halted_q && !err_active_q &&
      !reset_active_q && !load_pending_q && !load_q;
  assign ctl_fetch_flush = flush_q;
  assign ctl_load = load_q;
  assign ctl_load_index = load_index_q;
  // A ring reset or a consumer write stops commands from starting at the edge after the one
  // that accepted it in the register file, so the decoder sees the write strobes themselves.
  assign ctl_dec_stop = halted_q || dec_halt || reset_active_q || load_pending_q || load_q ||
      upd_ring_reset || upd_cmd_cons_wr;
  assign ctl_cpl_clear = cpl_clear_q;
  assign ctl_cpl_retry = restart;
  assign ctl_cpl_discard = reset_active_q;

  assign upd_halted = halted_q;
  assign upd_halt_code = halt_code_q;
  assign upd_halt_opcode = halt_opcode_q;
  assign upd_halt_event = halt_event_q;
  assign upd_reset_done = reset_done_q;
  assign upd_reset_done_event = reset_event_q;
  assign upd_idle = idle_q;

  // a written index reads back from the edge it lands, while the commands under execution finish
  assign upd_cmd_cons = load_q ? load_index_q : load_pending_q ? load_value_q : dec_cmd_cons;

endmodule
