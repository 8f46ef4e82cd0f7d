// Control block checkers

`include "ceu_defs.vh"

module ceu_ctrl_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                s_apb_psel,
    input logic                                s_apb_penable,
    input logic                                s_apb_pwrite,
    input logic [         `CEU_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                        31:0] s_apb_pwdata,
    input logic [                         3:0] s_apb_pstrb,
    input logic [                        31:0] s_apb_prdata,
    input logic                                s_apb_pready,
    input logic                                s_apb_pslverr,
    input logic                                irq,
    input logic [              `CEU_IRQ_W-1:0] irq_status_reg,
    input logic [              `CEU_IRQ_W-1:0] irq_enable_reg,
    input logic                                msg_error,
    input logic [                        31:0] msg_errors_reg,
    input logic [`CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,
    input logic [           `CEU_CONTEXTS-1:0] ctx_busy,
    input logic [           `CEU_CONTEXTS-1:0] fault_new,
    input logic [           `CEU_CONTEXTS-1:0] kill_done,
    input logic [           `CEU_CONTEXTS-1:0] preempt_done,
    input logic [           `CEU_CONTEXTS-1:0] cmd_enable,
    input logic [           `CEU_CONTEXTS-1:0] cmd_kill,
    input logic [               `CEU_FSRC-1:0] fault_valid,
    input logic [   `CEU_FSRC*`CEU_FREP_W-1:0] fault_report,
    input logic [           `CEU_CONTEXTS-1:0] fault_recorded_reg,
    input logic [         `CEU_CONTEXTS*8-1:0] fault_code_reg,
    input logic [                         1:0] cfg_mode
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam CTXS = `CEU_CONTEXTS;
  localparam PST_W = `CEU_PST_W;

  // APB protocol
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);
  a_pready_run :
  assert property (@(posedge clk) rst_n |-> s_apb_pready);
  a_pslverr_access :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable && rst_n);
  // The reset register is unknown until the first edge after power-up, also in a run from a
  // random state, where rst_n is known from the start
  logic first_edge_seen = 1'b0;
  always @(posedge clk) first_edge_seen <= 1'b1;
  a_prdata_idle :
  assert property (@(posedge clk) first_edge_seen && !$isunknown(
      rst_n
  ) && !(s_apb_psel && s_apb_penable && !s_apb_pwrite) |-> s_apb_prdata == 32'd0);
  // The response is decoded in the setup phase, so every access must follow one.
  // The sampled rst_n is repeated because disable iff sees the value after the edge.
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);
  // An access phase that met reset waits, so only one whose previous cycle was out of reset
  // must follow a setup
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (in_reset) rst_n && $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && s_apb_psel && s_apb_penable |-> $past(
      s_apb_psel && !s_apb_penable
  ));

  // Interrupts
  a_irq :
  assert property (@(posedge clk) disable iff (in_reset) irq == |(irq_status_reg & irq_enable_reg));
  a_msg_error_sets_irq :
  assert property (@(posedge clk) disable iff (in_reset)
      msg_error |=> irq_status_reg[`CEU_IRQ_MSG_ERROR]);
  a_fault_sets_irq :
  assert property (@(posedge clk) disable iff (in_reset)
      fault_new != '0 |=> (irq_status_reg[CTXS-1:0] & $past(
      fault_new
  )) == $past(
      fault_new
  ));
  a_kill_done_sets_irq :
  assert property (@(posedge clk) disable iff (in_reset)
      kill_done != '0 |=> (irq_status_reg[2*CTXS-1:CTXS] & $past(
      kill_done
  )) == $past(
      kill_done
  ));
  a_preempt_done_sets_irq :
  assert property (@(posedge clk) disable iff (in_reset)
      preempt_done != '0 |=>
      (irq_status_reg[`CEU_IRQ_PREEMPT_DONE+:CTXS] & $past(
      preempt_done
  )) == $past(
      preempt_done
  ));
  // A status bit rises only for its event
  a_irq_rise_has_event :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n ##1 rst_n |-> (irq_status_reg & ~$past(
      irq_status_reg
  )) == (irq_status_reg & ~$past(
      irq_status_reg
  ) & $past(
      {preempt_done, msg_error, kill_done, fault_new}
  )));
  a_msg_errors_count :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n ##1 rst_n |-> msg_errors_reg == $past(
      msg_errors_reg
  ) + {31'd0, $past(
      msg_error
  )});
  a_mode_legal :
  assert property (@(posedge clk) disable iff (in_reset) cfg_mode != 2'd3);

  // Fault records
  // Pick the report of the lowest source for each context, as the record must
  logic [  CTXS-1:0] report_seen;
  logic [CTXS*8-1:0] report_code;

  always_comb begin
    report_seen = '0;
    report_code = '0;
    for (int c = 0; c < CTXS; c++) begin
      for (int src = `CEU_FSRC - 1; src >= 0; src--) begin
        if (fault_valid[src] && fault_report[src*`CEU_FREP_W+8+:2] == 2'(c)) begin
          report_seen[c] = 1'b1;
          report_code[c*8+:8] = fault_report[src*`CEU_FREP_W+:8];
        end
      end
    end
  end

  genvar rec;
  generate
    for (rec = 0; rec < CTXS; rec++) begin : g_record
      a_first_fault :
      assert property (@(posedge clk) disable iff (in_reset)
          report_seen[rec] && !fault_recorded_reg[rec] && !cmd_enable[rec] |=>
          fault_recorded_reg[rec] && (fault_code_reg[rec*8+:8] == $past(
          report_code[rec*8+:8]
      )));
      a_kill_record :
      assert property (@(posedge clk) disable iff (in_reset)
          cmd_kill[rec] && !report_seen[rec] && !fault_recorded_reg[rec] |=>
          fault_recorded_reg[rec] && (fault_code_reg[rec*8+:8] == `CEU_FAULT_KILL));
      a_record_kept :
      assert property (@(posedge clk) disable iff (in_reset)
          fault_recorded_reg[rec] && !cmd_enable[rec] |=> fault_recorded_reg[rec] &&
          $stable(
          fault_code_reg[rec*8+:8]
      ));
    end
  endgenerate

  // Decode the access phase of a transfer set up out of reset
  logic setup_prev;

  always @(posedge clk) setup_prev <= rst_n && s_apb_psel && !s_apb_penable;

  wire                   access = rst_n && s_apb_psel && s_apb_penable && setup_prev;
  wire                   in_ctx_block = s_apb_paddr[`CEU_APB_ADDR_W-1:8] == 4'h1;
  wire  [           1:0] ctx = s_apb_paddr[7:6];
  wire  [           5:0] offset = {s_apb_paddr[5:2], 2'b00};
  wire                   ctx_write = access && s_apb_pwrite && in_ctx_block;
  wire                   ctrl_write = ctx_write && (offset == `CEU_REG_C_CTRL);
  wire  [           5:0] command = s_apb_pwdata[5:0];
  wire                   command_one = $onehot(command);

  // Form the state that software reads, from the setup cycle
  logic [     PST_W-1:0] setup_state;
  logic [          31:0] state_view;
  logic [CTXS*PST_W-1:0] pstate_prev;
  logic [      CTXS-1:0] busy_prev;

  always @(posedge clk) begin
    pstate_prev <= ctx_pstate;
    busy_prev   <= ctx_busy;
  end

  always_comb begin
    setup_state = pstate_prev[ctx*PST_W+:PST_W];
    state_view  = 32'd0;
    for (int c = 0; c < CTXS; c++) begin
      state_view[4*c+:4] = {1'b0, pstate_prev[c*PST_W+:PST_W]};
    end
  end

  wire preempt_states = setup_state inside {`CEU_PST_PREEMPTING, `CEU_PST_PREEMPTED,
                                            `CEU_PST_RESUMING};

  // Register reads
  a_ctx_state_read :
  assert property (@(posedge clk) disable iff (in_reset)
      access && !s_apb_pwrite && (s_apb_paddr == `CEU_REG_CTX_STATE) |->
      !s_apb_pslverr && (s_apb_prdata == state_view));
  a_cctrl_read :
  assert property (@(posedge clk) disable iff (in_reset)
      access && !s_apb_pwrite && in_ctx_block && (offset == `CEU_REG_C_CTRL) |->
      !s_apb_pslverr && (s_apb_prdata[2:0] == setup_state) &&
      (s_apb_prdata[4] == busy_prev[ctx]) && (s_apb_prdata[31:5] == 27'd0) &&
      !s_apb_prdata[3]);
  a_save_size_read :
  assert property (@(posedge clk) disable iff (in_reset)
      access && !s_apb_pwrite && in_ctx_block && (offset == `CEU_REG_C_SAVE_SIZE) |->
      !s_apb_pslverr && (s_apb_prdata[31:`CEU_SAVE_BYTES_W] == '0));
  a_save_base_read :
  assert property (@(posedge clk) disable iff (in_reset)
      access && !s_apb_pwrite && in_ctx_block && (offset == `CEU_REG_C_SAVE_BASE) |->
      !s_apb_pslverr && (s_apb_prdata[5:0] == 6'd0));
  a_unmapped_ctx_read :
  assert property (@(posedge clk) disable iff (in_reset)
      access && in_ctx_block && (offset >= 6'h38) |-> s_apb_pslverr);

  // Refused writes
  a_save_size_read_only :
  assert property (@(posedge clk) disable iff (in_reset)
      ctx_write && (offset == `CEU_REG_C_SAVE_SIZE) |-> s_apb_pslverr);
  a_save_base_aligned :
  assert property (@(posedge clk) disable iff (in_reset)
      ctx_write && (offset == `CEU_REG_C_SAVE_BASE) && (s_apb_pwdata[5:0] != 6'd0) |->
      s_apb_pslverr);
  a_save_base_held :
  assert property (@(posedge clk) disable iff (in_reset)
      ctx_write && (offset == `CEU_REG_C_SAVE_BASE) &&
      (setup_state inside {`CEU_PST_PREEMPTING, `CEU_PST_RESUMING}) |-> s_apb_pslverr);
  a_window_held :
  assert property (@(posedge clk) disable iff (in_reset)
      ctx_write && (offset inside {`CEU_REG_C_SLM_BASE, `CEU_REG_C_SLM_LIMIT}) && preempt_states
      |-> s_apb_pslverr);
  a_command_one :
  assert property (@(posedge clk) disable iff (in_reset)
      ctrl_write && !command_one |-> s_apb_pslverr);
  a_enable_disable_held :
  assert property (@(posedge clk) disable iff (in_reset)
      ctrl_write && (command[`CEU_CCTRL_ENABLE] || command[`CEU_CCTRL_DISABLE]) &&
      preempt_states |-> s_apb_pslverr);
  a_preempt_enabled_only :
  assert property (@(posedge clk) disable iff (in_reset)
      ctrl_write && command[`CEU_CCTRL_PREEMPT] && (setup_state != `CEU_PST_ENABLED) |->
      s_apb_pslverr);
  a_resume_preempted_only :
  assert property (@(posedge clk) disable iff (in_reset)
      ctrl_write && command[`CEU_CCTRL_RESUME] && (setup_state != `CEU_PST_PREEMPTED) |->
      s_apb_pslverr);
  a_kill_states :
  assert property (@(posedge clk) disable iff (in_reset)
      ctrl_write && (command == (6'd1 << `CEU_CCTRL_KILL)) && (s_apb_pstrb == 4'hF) |->
      s_apb_pslverr == !(setup_state inside {`CEU_PST_ENABLED, `CEU_PST_PREEMPTING,
                                               `CEU_PST_PREEMPTED, `CEU_PST_RESUMING}));
  a_inval_any_state :
  assert property (@(posedge clk) disable iff (in_reset)
      ctrl_write && (command == (6'd1 << `CEU_CCTRL_INVAL)) && (s_apb_pstrb == 4'hF) |->
      !s_apb_pslverr);

endmodule

module ceu_ctrl_ctx_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cmd_enable,
    input logic                         cmd_kill,
    input logic                         cmd_inval,
    input logic                         cmd_disable,
    input logic                         cmd_preempt,
    input logic                         cmd_resume,
    input logic                         enable_ok,
    input logic                         kill_ok,
    input logic                         disable_ok,
    input logic                         preempt_ok,
    input logic                         resume_ok,
    input logic                         ctx_header,
    input logic [       `CEU_PST_W-1:0] pstate,
    input logic [                  1:0] run_state,
    input logic                         stop,
    input logic                         drain_kill,
    input logic                         enabling_reg,
    input logic                         busy,
    input logic                         ctx_live,
    input logic                         fault_hit,
    input logic                         inval_req,
    input logic                         ifetch_inval_busy,
    input logic                         lsu_inval_busy,
    input logic                         slm_zero_busy,
    input logic                         ifetch_ctx_busy,
    input logic                         drain_busy,
    input logic                         preempt_req,
    input logic                         resume_req,
    input logic                         save_done_pulse,
    input logic [`CEU_SAVE_BYTES_W-1:0] save_bytes,
    input logic                         resume_done,
    input logic                         save_busy,
    input logic [                 31:0] save_base,
    input logic [`CEU_SAVE_BYTES_W-1:0] save_size,
    input logic                         kill_done,
    input logic                         preempt_done
);

  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam [`CEU_SAVE_BYTES_W-1:0] IMAGE_MAX = 133184;

  // Name the states
  wire disabled = pstate == `CEU_PST_DISABLED;
  wire enabled = pstate == `CEU_PST_ENABLED;
  wire draining = pstate == `CEU_PST_DRAINING;
  wire halted = pstate == `CEU_PST_HALTED;
  wire preempting = pstate == `CEU_PST_PREEMPTING;
  wire preempted = pstate == `CEU_PST_PREEMPTED;
  wire resuming = pstate == `CEU_PST_RESUMING;
  wire inval_active = inval_req || ifetch_inval_busy || lsu_inval_busy;
  wire drain_empty = !ctx_live && !ifetch_ctx_busy && !drain_busy && !save_busy;

  // Track the save and resume of this context
  // The save-done flag and the image size are this checker's own record of the engine's pulse.
  logic saved;
  logic [`CEU_SAVE_BYTES_W-1:0] saved_bytes;
  logic resume_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      saved          <= 1'b0;
      saved_bytes    <= '0;
      resume_pending <= 1'b0;
    end else begin
      saved <= preempting && (saved || save_done_pulse);
      if (preempting && save_done_pulse) begin
        saved_bytes <= save_bytes;
      end
      if (cmd_resume) begin
        resume_pending <= 1'b1;
      end else if (resume_req || !resuming) begin
        resume_pending <= 1'b0;
      end
    end
  end

  // Legal states and derived outputs
  a_state_legal :
  assert property (@(posedge clk) disable iff (in_reset) pstate != 3'd7);
  a_run_state :
  assert property (@(posedge clk) disable iff (in_reset)
      run_state == (preempting || resuming ? `CEU_CTX_ENABLED :
                    preempted ? `CEU_CTX_HALTED : pstate[1:0]));
  a_stop :
  assert property (@(posedge clk) disable iff (in_reset) stop == (preempting || preempted));

  // Commands come only after a setup cycle that judged them legal
  a_enable_judged :
  assert property (@(posedge clk) disable iff (in_reset) cmd_enable |-> $past(enable_ok));
  a_kill_judged :
  assert property (@(posedge clk) disable iff (in_reset) cmd_kill |-> $past(kill_ok));
  a_disable_judged :
  assert property (@(posedge clk) disable iff (in_reset) cmd_disable |-> $past(
      disable_ok && !ctx_header && !fault_hit
  ));
  a_preempt_judged :
  assert property (@(posedge clk) disable iff (in_reset) cmd_preempt |-> $past(
      preempt_ok && enabled && !fault_hit && !enabling_reg && !inval_active
  ));
  a_resume_judged :
  assert property (@(posedge clk) disable iff (in_reset) cmd_resume |-> $past(
      resume_ok && preempted && !inval_active
  ));
  a_one_command :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {cmd_enable, cmd_kill, cmd_inval, cmd_disable, cmd_preempt, cmd_resume}
  ));

  // Transitions and their conditions
  a_from_disabled :
  assert property (@(posedge clk) disable iff (in_reset)
      disabled |=> pstate inside {`CEU_PST_DISABLED, `CEU_PST_ENABLED});
  a_from_halted :
  assert property (@(posedge clk) disable iff (in_reset)
      halted |=> pstate inside {`CEU_PST_HALTED, `CEU_PST_ENABLED, `CEU_PST_DISABLED});
  a_from_enabled :
  assert property (@(posedge clk) disable iff (in_reset)
      enabled |=> pstate inside {`CEU_PST_ENABLED, `CEU_PST_DRAINING, `CEU_PST_DISABLED,
                                 `CEU_PST_PREEMPTING});
  a_from_draining :
  assert property (@(posedge clk) disable iff (in_reset)
      draining |=> pstate inside {`CEU_PST_DRAINING, `CEU_PST_HALTED});
  a_from_preempting :
  assert property (@(posedge clk) disable iff (in_reset)
      preempting |=> pstate inside {`CEU_PST_PREEMPTING, `CEU_PST_PREEMPTED, `CEU_PST_DRAINING});
  a_from_preempted :
  assert property (@(posedge clk) disable iff (in_reset)
      preempted |=> pstate inside {`CEU_PST_PREEMPTED, `CEU_PST_RESUMING, `CEU_PST_HALTED});
  a_from_resuming :
  assert property (@(posedge clk) disable iff (in_reset)
      resuming |=> pstate inside {`CEU_PST_RESUMING, `CEU_PST_ENABLED, `CEU_PST_DRAINING});

  a_enable_after_inval :
  assert property (@(posedge clk) disable iff (in_reset) (disabled || halted) ##1 enabled |-> $past(
      enabling_reg && !ifetch_inval_busy && !lsu_inval_busy && !slm_zero_busy
  ));
  a_enable_requests :
  assert property (@(posedge clk) disable iff (in_reset) cmd_enable |=> inval_req);
  a_inval_requests :
  assert property (@(posedge clk) disable iff (in_reset) cmd_inval |=> inval_req);
  a_disable_empty :
  assert property (@(posedge clk) disable iff (in_reset) enabled ##1 disabled |-> $past(
      cmd_disable && !ctx_live && !fault_hit
  ));
  a_drain_cause :
  assert property (@(posedge clk) disable iff (in_reset)
      (enabled || preempting || resuming) ##1 draining |-> $past(
      cmd_kill || fault_hit
  ));
  a_drain_on_fault :
  assert property (@(posedge clk) disable iff (in_reset)
      (enabled || preempting || resuming) && (fault_hit || cmd_kill) |=> draining);
  a_drain_kind :
  assert property (@(posedge clk) disable iff (in_reset)
      !draining ##1 draining |-> drain_kill == $past(
      cmd_kill
  ));
  a_halt_when_empty :
  assert property (@(posedge clk) disable iff (in_reset) draining ##1 halted |-> $past(
      drain_empty
  ));
  a_halt_at_once :
  assert property (@(posedge clk) disable iff (in_reset) preempted && cmd_kill |=> halted);
  a_halt_cause :
  assert property (@(posedge clk) disable iff (in_reset) preempted ##1 halted |-> $past(cmd_kill));
  a_kill_done :
  assert property (@(posedge clk) disable iff (in_reset)
      kill_done == ((draining && drain_empty) || (preempted && cmd_kill)));

  // Kill-done and PREEMPTED come only once no beat of the context waits,
  // because dispatch keeps ctx_live high while one does
  a_kill_done_idle :
  assert property (@(posedge clk) disable iff (in_reset) kill_done |-> !ctx_live);
  a_preempted_idle :
  assert property (@(posedge clk) disable iff (in_reset) preempted |-> !ctx_live);

  // Preemption
  a_preempt_takes :
  assert property (@(posedge clk) disable iff (in_reset) enabled ##1 preempting |-> $past(
      cmd_preempt && !fault_hit
  ));
  a_preempt_req :
  assert property (@(posedge clk) disable iff (in_reset) preempt_req == (preempting && $past(
      enabled
  )));
  a_preempt_req_pulse :
  assert property (@(posedge clk) disable iff (in_reset) preempt_req |=> !preempt_req);
  a_preempted_after_save :
  assert property (@(posedge clk) disable iff (in_reset) preempting ##1 preempted |-> $past(
      saved && !ctx_live && !fault_hit && !cmd_kill
  ));
  a_preempted_waits :
  assert property (@(posedge clk) disable iff (in_reset)
      preempting && saved && !ctx_live && !fault_hit && !cmd_kill |=> preempted);
  a_preempt_done :
  assert property (@(posedge clk) disable iff (in_reset)
      preempt_done == (preempting && saved && !ctx_live && !fault_hit && !cmd_kill));
  a_save_size_set :
  assert property (@(posedge clk) disable iff (in_reset)
      preempting ##1 preempted |-> save_size == $past(
      saved_bytes
  ));
  a_save_size_kept :
  assert property (@(posedge clk) disable iff (in_reset) $changed(
      save_size
  ) |-> preempted && $past(
      preempting
  ));
  a_save_size_range :
  assert property (@(posedge clk) disable iff (in_reset)
      preempting ##1 preempted |-> (save_size[5:0] == 6'd0) && (save_size >= 18'd64) &&
      (save_size <= IMAGE_MAX));
  a_save_base_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      (preempting || resuming) ##1 (preempting || resuming) |-> $stable(
      save_base
  ));
  a_save_base_aligned :
  assert property (@(posedge clk) disable iff (in_reset) save_base[5:0] == 6'd0);

  // Resume
  a_resume_takes :
  assert property (@(posedge clk) disable iff (in_reset) preempted ##1 resuming |-> $past(
      cmd_resume
  ));
  a_resume_invalidates :
  assert property (@(posedge clk) disable iff (in_reset) cmd_resume |=> inval_req && busy);
  a_resume_busy :
  assert property (@(posedge clk) disable iff (in_reset)
      resuming && resume_pending && !resume_req |-> busy);
  a_resume_req_after_inval :
  assert property (@(posedge clk) disable iff (in_reset)
      resume_req |-> resuming && resume_pending && $past(
      resuming && !inval_active
  ));
  a_resume_req_sent :
  assert property (@(posedge clk) disable iff (in_reset)
      resuming && resume_pending && !inval_active && !resume_done && !fault_hit && !cmd_kill &&
      !resume_req |=> resume_req);
  a_resume_req_pulse :
  assert property (@(posedge clk) disable iff (in_reset) resume_req |=> !resume_req);
  a_resumed :
  assert property (@(posedge clk) disable iff (in_reset) resuming ##1 enabled |-> $past(
      resume_done && !fault_hit && !cmd_kill
  ));

  // Engine inputs outside their states
  a_save_done_state :
  assert property (@(posedge clk) disable iff (in_reset)
      save_done_pulse |-> preempting || draining);
  a_resume_done_state :
  assert property (@(posedge clk) disable iff (in_reset)
      resume_done |-> (resuming && !resume_pending) || draining);

endmodule

bind ceu_ctrl ceu_ctrl_chk u_ctrl_chk (
    .clk               (clk),
    .rst_n             (rst_n_reg),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pwrite      (s_apb_pwrite),
    .s_apb_paddr       (s_apb_paddr),
    .s_apb_pwdata      (s_apb_pwdata),
    .s_apb_pstrb       (s_apb_pstrb),
    .s_apb_prdata      (s_apb_prdata),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .irq               (irq),
    .irq_status_reg    (irq_status_reg),
    .irq_enable_reg    (irq_enable_reg),
    .msg_error         (msg_error),
    .msg_errors_reg    (msg_errors_reg),
    .ctx_pstate        (ctx_pstate),
    .ctx_busy          (ctx_busy),
    .fault_new         (fault_new),
    .kill_done         (kill_done),
    .preempt_done      (preempt_done),
    .cmd_enable        (cmd_enable),
    .cmd_kill          (cmd_kill),
    .fault_valid       (fault_valid),
    .fault_report      (fault_report),
    .fault_recorded_reg(fault_recorded_reg),
    .fault_code_reg    (fault_code_reg),
    .cfg_mode          (cfg_mode)
);

bind ceu_ctrl_ctx ceu_ctrl_ctx_chk u_ctx_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_enable       (cmd_enable),
    .cmd_kill         (cmd_kill),
    .cmd_inval        (cmd_inval),
    .cmd_disable      (cmd_disable),
    .cmd_preempt      (cmd_preempt),
    .cmd_resume       (cmd_resume),
    .enable_ok        (enable_ok),
    .kill_ok          (kill_ok),
    .disable_ok       (disable_ok),
    .preempt_ok       (preempt_ok),
    .resume_ok        (resume_ok),
    .ctx_header       (ctx_header),
    .pstate           (pstate),
    .run_state        (run_state),
    .stop             (stop),
    .drain_kill       (drain_kill),
    .enabling_reg     (enabling_reg),
    .busy             (busy),
    .ctx_live         (ctx_live),
    .fault_hit        (fault_hit),
    .inval_req        (inval_req),
    .ifetch_inval_busy(ifetch_inval_busy),
    .lsu_inval_busy   (lsu_inval_busy),
    .slm_zero_busy    (slm_zero_busy),
    .ifetch_ctx_busy  (ifetch_ctx_busy),
    .drain_busy       (drain_busy),
    .preempt_req      (preempt_req),
    .resume_req       (resume_req),
    .save_done_pulse  (save_done_pulse),
    .save_bytes       (save_bytes),
    .resume_done      (resume_done),
    .save_busy        (save_busy),
    .save_base        (save_base),
    .save_size        (save_size),
    .kill_done        (kill_done),
    .preempt_done     (preempt_done)
);
