// Save engine checker

`include "ceu_defs.vh"

module ceu_ctxsave_chk #(
    parameter int Ctxs = `CEU_CONTEXTS,
    // Cycles from a context leaving PREEMPTING or RESUMING to the end of
    // its active job, with every request answered within the memory model's
    // latency
    parameter int AbortBound = 2048
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [Ctxs*`CEU_PST_W-1:0] ctx_pstate,
    input logic [           Ctxs-1:0] cs_preempt_req,
    input logic [           Ctxs-1:0] cs_resume_req,
    input logic [           Ctxs-1:0] cs_save_done,
    input logic [           Ctxs-1:0] cs_ctx_busy,
    input logic [           Ctxs-1:0] bar_withdraw,
    input logic [           Ctxs-1:0] pending,
    input logic [           Ctxs-1:0] head,
    input logic [           Ctxs-1:0] quiescent,
    input logic                       active,
    input logic [     `CEU_CTX_W-1:0] active_ctx,
    input logic [                1:0] active_kind,
    input logic                       begin_job,
    input logic                       finish,
    input logic                       save_start,
    input logic                       header_start,
    input logic                       records_start,
    input logic                       fault_valid,
    input logic                       save_fault_valid,
    input logic                       restore_fault_valid,
    input logic                       memory_waited,
    input logic                       restore_stop,
    input logic                       restore_abort,
    input logic                       rs_resv_valid,
    input logic                       rs_resv_ready,
    input logic                       rs_place_valid,
    input logic                       rs_place_ready,
    input logic                       rs_reg_valid,
    input logic                       rs_reg_ready,
    input logic                       rs_launch_valid,
    input logic                       rs_launch_ready,
    input logic                       st_ld_valid,
    input logic                       st_ld_ready,
    input logic                       cs_rd_cmd_valid,
    input logic                       cs_rd_cmd_ready,
    input logic [ `CEU_AXI_TAG_W-1:0] cs_rd_cmd_tag,
    input logic [`CEU_AXI_ADDR_W-1:0] cs_rd_cmd_addr
);

  localparam logic [1:0] JobSave = 2'd0;
  localparam logic [1:0] JobHeader = 2'd1;

  // Check only once a reset has been seen, because the block can start
  // from any state before its first reset
  logic rst_n_prev;
  logic reset_seen = 1'b0;
  wire  in_reset = !rst_n || !rst_n_prev || !reset_seen;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  always @(posedge clk) rst_n_prev <= rst_n;

  wire [Ctxs-1:0] preempting;
  wire [Ctxs-1:0] resuming;

  for (genvar c = 0; c < Ctxs; c++) begin : g_state
    assign preempting[c] = ctx_pstate[`CEU_PST_W*c+:`CEU_PST_W] == `CEU_PST_PREEMPTING;
    assign resuming[c]   = ctx_pstate[`CEU_PST_W*c+:`CEU_PST_W] == `CEU_PST_RESUMING;
  end

  // Count the cycles of a job whose context has left its state, leaving out
  // those in which a request waits for the memory's answer, whose latency is
  // the memory's and not the engine's
  logic [31:0] abort_wait;
  wire abandoned = active && (active_kind == JobSave ? !preempting[active_ctx] :
      !resuming[active_ctx]);

  always @(posedge clk) begin
    if (in_reset || !abandoned) abort_wait <= '0;
    else if (!memory_waited) abort_wait <= abort_wait + 1'b1;
  end

`ifndef FORMAL
  // ---------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------

  // The control block sends a command only in the state it starts, and
  // never for a context that still has a job, so one entry per context
  // never overflows
  a_preempt_state :
  assert property (@(posedge clk) disable iff (in_reset) (cs_preempt_req & ~preempting) == '0);

  a_resume_state :
  assert property (@(posedge clk) disable iff (in_reset) (cs_resume_req & ~resuming) == '0);

  a_queue_room :
  assert property (@(posedge clk) disable iff (in_reset)
      ((cs_preempt_req | cs_resume_req) & pending) == '0);

  a_one_command :
  assert property (@(posedge clk) disable iff (in_reset) (cs_preempt_req & cs_resume_req) == '0);

  // ---------------------------------------------------------------------
  // Queue order
  // ---------------------------------------------------------------------

  a_one_head :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(head));

  a_head_pending :
  assert property (@(posedge clk) disable iff (in_reset) (pending != '0) == (head != '0));

  // The active job is the oldest
  a_active_head :
  assert property (@(posedge clk) disable iff (in_reset) active |-> head[active_ctx]);

  a_begin_idle :
  assert property (@(posedge clk) disable iff (in_reset) begin_job |-> !active);

  // A save starts only on a quiescent context, with its barrier withdrawal
  a_save_quiescent :
  assert property (@(posedge clk) disable iff (in_reset)
      save_start |-> bar_withdraw == (Ctxs'(1) << active_ctx) && active_kind == JobSave);

  logic [Ctxs-1:0] quiescent_prev;

  always @(posedge clk) quiescent_prev <= quiescent;

  a_save_after_quiet :
  assert property (@(posedge clk) disable iff (in_reset) save_start |-> quiescent_prev[active_ctx]);

  a_withdraw_start :
  assert property (@(posedge clk) disable iff (in_reset) bar_withdraw != '0 |-> save_start);

  a_one_start :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {save_start, header_start, records_start}
  ));

  a_done_save :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(cs_save_done));

  a_busy_pending :
  assert property (@(posedge clk) disable iff (in_reset) (pending & ~cs_ctx_busy) == '0);

  // ---------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------

  // A job whose context has left its state ends within the bound
  a_abort_bound :
  assert property (@(posedge clk) disable iff (in_reset) abort_wait < AbortBound);

  // A context outside PREEMPTING and RESUMING leaves the engine within the
  // same bound, counted the same way
  logic [31:0] idle_wait[Ctxs];

  for (genvar c = 0; c < Ctxs; c++) begin : g_idle
    always @(posedge clk) begin
      if (in_reset || !cs_ctx_busy[c] || preempting[c] || resuming[c]) idle_wait[c] <= '0;
      else if (!memory_waited) idle_wait[c] <= idle_wait[c] + 1'b1;
    end

    a_abort_idle :
    assert property (@(posedge clk) disable iff (in_reset) idle_wait[c] < AbortBound);
  end

  // ---------------------------------------------------------------------
  // Restore handshakes held stable
  // ---------------------------------------------------------------------

  // The restore stream withdraws its requests to dispatch and SIMT control
  // only when it stops, and a waiting reservation only when it aborts
  a_resv_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_resv_valid && !rs_resv_ready |=> rs_resv_valid || restore_abort);

  a_place_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_place_valid && !rs_place_ready |=> rs_place_valid || restore_stop);

  a_reg_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_reg_valid && !rs_reg_ready |=> rs_reg_valid || restore_stop);

  a_launch_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_launch_valid && !rs_launch_ready |=> rs_launch_valid || restore_stop);

  a_st_ld_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      st_ld_valid && !st_ld_ready |=> st_ld_valid || restore_stop);

  a_rd_cmd_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      cs_rd_cmd_valid && !cs_rd_cmd_ready |=> cs_rd_cmd_valid && $stable(
      cs_rd_cmd_tag
  ) && $stable(
      cs_rd_cmd_addr
  ));

  // ---------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------

  // The streams never report in the same cycle, so the merge loses none
  a_fault_apart :
  assert property (@(posedge clk) disable iff (in_reset) !(save_fault_valid && restore_fault_valid));

  a_fault_registered :
  assert property (@(posedge clk) disable iff (in_reset)
      save_fault_valid || restore_fault_valid |=> fault_valid);

`endif

  // The same properties in the form that the proofs take
  always @(posedge clk) begin
    if (!in_reset) begin
      assert (((cs_preempt_req | cs_resume_req) & pending) == '0);
      assert (!active || head[active_ctx]);
      assert (abort_wait < AbortBound);
    end
  end

endmodule

bind ceu_ctxsave ceu_ctxsave_chk u_ctxsave_chk (
    .clk                (clk),
    .rst_n              (rst_n_reg),
    .ctx_pstate         (ctx_pstate),
    .cs_preempt_req     (cs_preempt_req),
    .cs_resume_req      (cs_resume_req),
    .cs_save_done       (cs_save_done),
    .cs_ctx_busy        (cs_ctx_busy),
    .bar_withdraw       (bar_withdraw),
    .pending            (pending_reg),
    .head               (head),
    .quiescent          (quiescent),
    .active             (active_reg),
    .active_ctx         (active_ctx_reg),
    .active_kind        (active_kind_reg),
    .begin_job          (begin_job),
    .finish             (finish),
    .save_start         (save_start_reg),
    .header_start       (header_start_reg),
    .records_start      (records_start_reg),
    .fault_valid        (fault_valid),
    .save_fault_valid   (save_fault_valid),
    .restore_fault_valid(restore_fault_valid),
    .rs_resv_valid      (rs_resv_valid),
    .rs_resv_ready      (rs_resv_ready),
    .memory_waited      (u_save.inflight_reg != 0 || u_restore.outstanding_reg != 0),
    .restore_stop       (u_restore.stop_reg),
    .restore_abort      (u_restore.abort_reg),
    .rs_place_valid     (rs_place_valid),
    .rs_place_ready     (rs_place_ready),
    .rs_reg_valid       (rs_reg_valid),
    .rs_reg_ready       (rs_reg_ready),
    .rs_launch_valid    (rs_launch_valid),
    .rs_launch_ready    (rs_launch_ready),
    .st_ld_valid        (st_ld_valid),
    .st_ld_ready        (st_ld_ready),
    .cs_rd_cmd_valid    (cs_rd_cmd_valid),
    .cs_rd_cmd_ready    (cs_rd_cmd_ready),
    .cs_rd_cmd_tag      (cs_rd_cmd_tag),
    .cs_rd_cmd_addr     (cs_rd_cmd_addr)
);
