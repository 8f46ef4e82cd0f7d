// Control block checker

`include "ceu_defs.vh"

module ceu_ctrl_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [               31:0] s_apb_prdata,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic                       irq,
    input logic [ `CEU_IRQ_MSG_ERROR:0] irq_status_reg,
    input logic [ `CEU_IRQ_MSG_ERROR:0] irq_enable_reg,
    input logic                       msg_error,
    input logic [               31:0] msg_errors_reg,
    input logic [`CEU_CONTEXTS*2-1:0] ctx_state,
    input logic [  `CEU_CONTEXTS-1:0] ctx_live,
    input logic [  `CEU_CONTEXTS-1:0] enabling_reg,
    input logic [  `CEU_CONTEXTS-1:0] ifetch_ctx_busy,
    input logic [  `CEU_CONTEXTS-1:0] drain_busy,
    input logic [  `CEU_CONTEXTS-1:0] ctx_header,
    input logic [  `CEU_CONTEXTS-1:0] fault_hit,
    input logic [                1:0] cfg_mode
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam CTXS = `CEU_CONTEXTS;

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
  assert property (@(posedge clk)
      first_edge_seen && !$isunknown(rst_n) && !(s_apb_psel && s_apb_penable && !s_apb_pwrite) |->
      s_apb_prdata == 32'd0);
  // The response is decoded in the setup phase, so every access must follow one.
  // The sampled rst_n is repeated because disable iff sees the value after the edge.
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);
  // An access phase that met reset waits, so only one whose previous cycle was out of reset
  // must follow a setup
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && $past(rst_n) && $past(rst_n, 2) && s_apb_psel && s_apb_penable |->
      $past(s_apb_psel && !s_apb_penable));
  a_irq :
  assert property (@(posedge clk) disable iff (in_reset) irq == |(irq_status_reg & irq_enable_reg));
  a_msg_error_sets_irq :
  assert property (@(posedge clk) disable iff (in_reset)
      msg_error |=> irq_status_reg[`CEU_IRQ_MSG_ERROR]);
  a_msg_errors_count :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n ##1 rst_n |-> msg_errors_reg == $past(msg_errors_reg) + {31'd0, $past(msg_error)});
  a_mode_legal :
  assert property (@(posedge clk) disable iff (in_reset) cfg_mode != 2'd3);

  // Context state machine
  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx++) begin : g_ctx
      `define CHK_STATE ctx_state[ctx*2+:2]

      a_from_disabled :
      assert property (@(posedge clk) disable iff (in_reset)
          `CHK_STATE == `CEU_CTX_DISABLED |=> `CHK_STATE inside {`CEU_CTX_DISABLED, `CEU_CTX_ENABLED});
      a_from_enabled :
      assert property (@(posedge clk) disable iff (in_reset)
          `CHK_STATE == `CEU_CTX_ENABLED |=> `CHK_STATE != `CEU_CTX_HALTED);
      a_from_draining :
      assert property (@(posedge clk) disable iff (in_reset)
          `CHK_STATE == `CEU_CTX_DRAINING |=> `CHK_STATE inside {`CEU_CTX_DRAINING, `CEU_CTX_HALTED});
      a_from_halted :
      assert property (@(posedge clk) disable iff (in_reset)
          `CHK_STATE == `CEU_CTX_HALTED |=> `CHK_STATE != `CEU_CTX_DRAINING);
      a_enable_after_inval :
      assert property (@(posedge clk) disable iff (in_reset)
          `CHK_STATE != `CEU_CTX_ENABLED ##1 `CHK_STATE == `CEU_CTX_ENABLED |-> $past(
          enabling_reg[ctx]
      ));
      a_halt_when_empty :
      assert property (@(posedge clk) disable iff (in_reset)
          `CHK_STATE == `CEU_CTX_DRAINING ##1 `CHK_STATE == `CEU_CTX_HALTED |->
          $past(
          !ctx_live[ctx] && !ifetch_ctx_busy[ctx] && !drain_busy[ctx]
      ));
      a_disable_empty :
      assert property (@(posedge clk) disable iff (in_reset)
          rst_n && `CHK_STATE == `CEU_CTX_ENABLED ##1 rst_n && `CHK_STATE == `CEU_CTX_DISABLED |-> $past(
          !ctx_live[ctx]
      ));
      // The command's setup cycle saw no waiting header and no fault
      a_disable_unclaimed :
      assert property (@(posedge clk) disable iff (in_reset)
          rst_n ##1 rst_n && `CHK_STATE == `CEU_CTX_ENABLED ##1 rst_n && `CHK_STATE == `CEU_CTX_DISABLED
          |-> $past(
          !ctx_header[ctx] && !fault_hit[ctx], 2
      ));
    end
  endgenerate
  `undef CHK_STATE

endmodule

bind ceu_ctrl ceu_ctrl_chk u_ctrl_chk (
    .clk            (clk),
    .rst_n          (rst_n_reg),
    .s_apb_psel     (s_apb_psel),
    .s_apb_penable  (s_apb_penable),
    .s_apb_pwrite   (s_apb_pwrite),
    .s_apb_prdata   (s_apb_prdata),
    .s_apb_pready   (s_apb_pready),
    .s_apb_pslverr  (s_apb_pslverr),
    .irq            (irq),
    .irq_status_reg (irq_status_reg),
    .irq_enable_reg (irq_enable_reg),
    .msg_error      (msg_error),
    .msg_errors_reg (msg_errors_reg),
    .ctx_state      (ctx_state),
    .ctx_live       (ctx_live),
    .enabling_reg   (enabling_reg),
    .ifetch_ctx_busy(ifetch_ctx_busy),
    .drain_busy     (drain_busy),
    .ctx_header     (ctx_header),
    .fault_hit      (fault_hit),
    .cfg_mode       (cfg_mode)
);
