// Load-store port hold checkers

`include "ceu_defs.vh"

module ceu_arbiter_share_chk #(
    parameter int WARPS = `CEU_WARPS,
    parameter int SLOT_W = `CEU_SLOT_W,
    parameter int CTXS = `CEU_CONTEXTS,
    parameter int CTX_W = `CEU_CTX_W,
    parameter int DONE_PORTS = 4,
    parameter int COUNT_W = 8,
    parameter int POOL = 64,
    parameter int SLM_CREDITS = 3,
    parameter int GLB_CREDITS = 8,
    parameter int HOLD_BOUND = 1 << 20
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [           WARPS-1:0] req,
    input logic [     WARPS*CTX_W-1:0] warp_ctx,
    input logic [         WARPS*2-1:0] head_kind,
    input logic [          CTXS*8-1:0] cfg_weight,
    input logic                        grant_valid,
    input logic [          SLOT_W-1:0] grant_slot,
    input logic [      DONE_PORTS-1:0] done_valid,
    input logic [      DONE_PORTS-1:0] done_part,
    input logic [DONE_PORTS*CTX_W-1:0] done_ctx,
    input logic                        issue_drop_valid,
    input logic [          SLOT_W-1:0] issue_drop_slot,
    input logic                        agu_drop_valid,
    input logic [          SLOT_W-1:0] agu_drop_slot,
    input logic                        msg_take_valid,
    input logic [          SLOT_W-1:0] msg_take_slot,
    input logic                        glb_leave,
    input logic                        slm_leave,
    input logic                        sample_room,
    input logic                        rt_room,
    input logic [           WARPS-1:0] warp_hold,
    input logic [            CTXS-1:0] hold_next
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam logic [1:0] KindGlobal = 2'd0;
  localparam logic [1:0] KindSlm = 2'd1;
  localparam logic [1:0] KindSample = 2'd2;
  localparam logic [1:0] KindRt = 2'd3;

  // Instructions in flight per context as the share rule sees them: grants
  // at once, retirements one cycle late
  int seen[CTXS];
  int granted[CTXS];
  int retired_now[CTXS];
  int retired_seen[CTXS];
  int weight[CTXS];
  logic [CTXS-1:0] waiting;
  logic [CTXS-1:0] active_seen;
  logic contended;

  int grant_ctx;
  assign grant_ctx = int'(warp_ctx[grant_slot*CTX_W+:CTX_W]);

  always_comb begin
    for (int c = 0; c < CTXS; c++) begin
      granted[c] = (grant_valid && grant_ctx == c) ? 1 : 0;
      retired_now[c] = 0;
      for (int p = 0; p < DONE_PORTS; p++) begin
        if (done_valid[p] && !done_part[p] && int'(done_ctx[p*CTX_W+:CTX_W]) == c)
          retired_now[c]++;
      end
      waiting[c] = 1'b0;
      for (int w = 0; w < WARPS; w++) begin
        if (req[w] && !(grant_valid && int'(grant_slot) == w) &&
            int'(warp_ctx[w*CTX_W+:CTX_W]) == c)
          waiting[c] = 1'b1;
      end
    end
  end

  // Take the share hold of each context as the unit registers it
  logic [CTXS-1:0] share_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) share_hold <= '0;
    else share_hold <= hold_next;
  end

  // Model the contention and the contexts taking part, made on the next counts
  logic [CTXS-1:0] part_seen;
  int hold_run[CTXS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CTXS; c++) begin
        seen[c] <= 0;
        retired_seen[c] <= 0;
        hold_run[c] <= 0;
      end
      active_seen <= '0;
      part_seen <= '0;
      contended <= 1'b0;
    end else begin
      int next[CTXS];
      int total;
      int weights;
      total = 0;
      weights = 0;
      for (int c = 0; c < CTXS; c++) begin
        next[c] = seen[c] + granted[c] - retired_seen[c];
        total += next[c];
        if (active_seen[c]) weights += weight[c];
      end
      for (int c = 0; c < CTXS; c++) begin
        logic active;
        active = waiting[c] || next[c] != 0;
        seen[c] <= next[c];
        retired_seen[c] <= retired_now[c];
        active_seen[c] <= active;
        part_seen[c] <= active && (2 * next[c] * weights >= POOL * weight[c] ||
            part_seen[c] && 4 * next[c] * weights >= POOL * weight[c]);
        hold_run[c] <= share_hold[c] ? hold_run[c] + 1 : 0;
      end
      if (total >= POOL) contended <= 1'b1;
      else if (total < POOL / 4) contended <= 1'b0;
    end
    for (int c = 0; c < CTXS; c++) begin
      weight[c] <= (cfg_weight[8*c+:8] == 0) ? 1 : int'(cfg_weight[8*c+:8]);
    end
  end

  generate
    for (genvar c = 0; c < CTXS; c++) begin : g_ctx
      // Retire only an instruction that was granted, and fit the counter
      a_retire_granted :
      assert property (@(posedge clk) disable iff (in_reset)
          retired_seen[c] <= seen[c] + granted[c]);

      a_count_fits :
      assert property (@(posedge clk) disable iff (in_reset) seen[c] < (1 << COUNT_W) - 1);

      // Hold only under contention and while another context takes part
      a_share_reason :
      assert property (@(posedge clk) disable iff (in_reset)
          share_hold[c] |-> $past(contended) && $past(|(part_seen & ~(CTXS'(1) << c))));

      // Wait bound, the property that the share proof proves at reduced size
      a_hold_bound :
      assert property (@(posedge clk) disable iff (in_reset) hold_run[c] <= HOLD_BOUND);

      c_share_hold :
      cover property (@(posedge clk) disable iff (in_reset) share_hold[c]);
    end
  endgenerate

  // Destinations of the instructions granted and not yet taken, from the heads
  logic [1:0] kind[WARPS];
  int glb_used;
  int slm_used;
  int samples;
  int rts;

  always_ff @(posedge clk) begin
    if (grant_valid) kind[grant_slot] <= head_kind[grant_slot*2+:2];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      glb_used <= 0;
      slm_used <= 0;
      samples <= 0;
      rts <= 0;
    end else begin
      int glb;
      int slm;
      int sample;
      int rt;
      glb = glb_used;
      slm = slm_used;
      sample = samples;
      rt = rts;
      if (grant_valid) begin
        case (head_kind[grant_slot*2+:2])
          KindGlobal: glb++;
          KindSlm: slm++;
          KindSample: sample++;
          KindRt: rt++;
          default: ;
        endcase
      end
      if (issue_drop_valid) begin
        case (kind[issue_drop_slot])
          KindGlobal: glb--;
          KindSlm: slm--;
          KindSample: sample--;
          KindRt: rt--;
          default: ;
        endcase
      end
      if (agu_drop_valid && kind[agu_drop_slot] == KindGlobal) glb--;
      if (agu_drop_valid && kind[agu_drop_slot] == KindSlm) slm--;
      if (msg_take_valid && kind[msg_take_slot] == KindSample) sample--;
      if (msg_take_valid && kind[msg_take_slot] == KindRt) rt--;
      if (glb_leave) glb--;
      if (slm_leave) slm--;
      glb_used <= glb;
      slm_used <= slm;
      samples <= sample;
      rts <= rt;
    end
  end

  // Destination credits: never more global instructions than the global
  // queue holds, never more SLM instructions than the queue and the SLM stage
  // hold, and at most one message per stream, sent into room
  a_glb_credits :
  assert property (@(posedge clk) disable iff (in_reset) glb_used >= 0 && glb_used <= GLB_CREDITS);

  a_slm_credits :
  assert property (@(posedge clk) disable iff (in_reset) slm_used >= 0 && slm_used <= SLM_CREDITS);

  a_one_sample :
  assert property (@(posedge clk) disable iff (in_reset) samples >= 0 && samples <= 1);

  a_one_rt :
  assert property (@(posedge clk) disable iff (in_reset) rts >= 0 && rts <= 1);

  a_sample_room :
  assert property (@(posedge clk) disable iff (in_reset)
      grant_valid && head_kind[grant_slot*2+:2] == KindSample |-> $past(sample_room, 2));

  a_rt_room :
  assert property (@(posedge clk) disable iff (in_reset)
      grant_valid && head_kind[grant_slot*2+:2] == KindRt |-> $past(rt_room, 2));

  // A global instruction is held only by the share rule or while every
  // global credit is in use. The share rule never holds an SLM instruction,
  // which waits only while every SLM credit is in use.

  generate
    for (genvar w = 0; w < WARPS; w++) begin : g_warp
      a_hold_reason :
      assert property (@(posedge clk) disable iff (in_reset)
          warp_hold[w] |-> share_hold[$past(warp_ctx[w*CTX_W+:CTX_W])] ||
              $past(head_kind[w*2+:2]) != KindGlobal || glb_used >= GLB_CREDITS);

      a_slm_hold_reason :
      assert property (@(posedge clk) disable iff (in_reset)
          warp_hold[w] && $past(head_kind[w*2+:2]) == KindSlm |-> slm_used >= SLM_CREDITS);

      c_slm_past_share_hold :
      cover property (@(posedge clk) disable iff (in_reset)
          share_hold[$past(warp_ctx[w*CTX_W+:CTX_W])] && $past(head_kind[w*2+:2]) == KindSlm &&
              !warp_hold[w]);
    end
  endgenerate

  c_glb_full :
  cover property (@(posedge clk) disable iff (in_reset) glb_used == GLB_CREDITS);

  c_slm_full :
  cover property (@(posedge clk) disable iff (in_reset) slm_used == SLM_CREDITS);

endmodule

bind ceu_arbiter_share ceu_arbiter_share_chk #(
    .WARPS      (WARPS),
    .SLOT_W     (SLOT_W),
    .CTXS       (CTXS),
    .CTX_W      (CTX_W),
    .DONE_PORTS (DONE_PORTS),
    .COUNT_W    (COUNT_W),
    .POOL       (POOL),
    .SLM_CREDITS(SLM_CREDITS),
    .GLB_CREDITS(GLB_CREDITS)
) u_arbiter_share_chk (
    .clk             (clk),
    .rst_n           (rst_n_reg),
    .req             (req),
    .warp_ctx        (warp_ctx),
    .head_kind       (head_kind),
    .cfg_weight      (cfg_weight),
    .grant_valid     (grant_valid),
    .grant_slot      (grant_slot),
    .done_valid      (done_valid),
    .done_part       (done_part),
    .done_ctx        (done_ctx),
    .issue_drop_valid(issue_drop_valid),
    .issue_drop_slot (issue_drop_slot),
    .agu_drop_valid  (agu_drop_valid),
    .agu_drop_slot   (agu_drop_slot),
    .msg_take_valid  (msg_take_valid),
    .msg_take_slot   (msg_take_slot),
    .glb_leave       (glb_leave),
    .slm_leave       (slm_leave),
    .sample_room     (sample_room),
    .rt_room         (rt_room),
    .warp_hold       (warp_hold),
    .hold_next       (hold_next)
);

// The address unit never waits for the global or SLM queue
module ceu_lsu_port_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`CEU_WARPS-1:0] req,
    input logic [`CEU_WARPS-1:0] hold,
    input logic                   port_ready,
    input logic                   glb_offer,
    input logic                   glb_taken,
    input logic                   slm_offer,
    input logic                   slm_taken
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  a_glb_never_waits :
  assert property (@(posedge clk) disable iff (in_reset) glb_offer |-> glb_taken);

  a_slm_never_waits :
  assert property (@(posedge clk) disable iff (in_reset) slm_offer |-> slm_taken);

  c_held_ready :
  cover property (@(posedge clk) disable iff (in_reset) (|(req & hold)) && port_ready);

endmodule

bind ceu_core ceu_lsu_port_chk u_lsu_port_chk (
    .clk       (clk),
    .rst_n     (u_arb_lsu.rst_n_reg),
    .req       (u_arb_lsu.req & ~u_arb_lsu.granted_reg),
    .hold      (lsu_hold),
    .port_ready(port_ready[`CEU_PORT_LSU]),
    .glb_offer (u_lsu.u_agu.pass_glb_valid),
    .glb_taken (u_lsu.u_agu.pass_glb_ready),
    .slm_offer (u_lsu.u_agu.pass_slm_valid),
    .slm_taken (u_lsu.u_agu.pass_slm_ready)
);
