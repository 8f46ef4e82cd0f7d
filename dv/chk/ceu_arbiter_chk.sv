// Warp arbiter checker

`include "ceu_defs.vh"

module ceu_arbiter_chk #(
    parameter int WARPS = `CEU_WARPS,
    parameter int SLOT_W = `CEU_SLOT_W,
    parameter int CTXS = `CEU_CONTEXTS,
    parameter int CTX_W = `CEU_CTX_W,
    parameter int QUANTUM_UNIT = 16,
    parameter int DEFICIT_W = 16,
    parameter int MAX_CHARGE = 31
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic        [      WARPS-1:0] req,
    input logic        [WARPS*CTX_W-1:0] warp_ctx,
    input logic        [     CTXS*8-1:0] cfg_weight,
    input logic                          port_ready,
    input logic                          grant_valid,
    input logic        [     SLOT_W-1:0] grant_slot,
    input logic signed [  DEFICIT_W-1:0] deficit    [CTXS]
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  // Wait bound of a ready warp of context c, in cycles with port_ready high.
  // No deficit exceeds its quantum Q(d) outside a move, so at most sum(Q)
  // grants fall between two quantum moves. Moves go round robin, so c is
  // moved to within CTXS moves, and it needs up to M(c) = 1 + ceil(3*(K-1)/Q(c))
  // moves to win back a positive deficit after the three charges in flight
  // (K is the largest charge). The warp is reached within WARPS grants of c.
  function automatic int quantum(int c);
    int weight = int'(cfg_weight[8*c+:8]);
    return QUANTUM_UNIT * (weight == 0 ? 1 : weight);
  endfunction

  function automatic int wait_bound(int c);
    int total = 0;
    int moves;
    for (int d = 0; d < CTXS; d++) total += quantum(d);
    moves = 1 + (3 * (MAX_CHARGE - 1) + quantum(c) - 1) / quantum(c);
    return WARPS + WARPS * moves * CTXS * (1 + total);
  endfunction

  logic [WARPS-1:0] requested_reg;
  int unsigned wait_count[WARPS];

  // Count the cycles each requester waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested_reg <= '0;
      for (int w = 0; w < WARPS; w++) wait_count[w] <= 0;
    end else begin
      requested_reg <= req & {WARPS{port_ready}};
      for (int w = 0; w < WARPS; w++) begin
        if ((grant_valid && int'(grant_slot) == w) || !req[w]) wait_count[w] <= 0;
        else if (port_ready) wait_count[w] <= wait_count[w] + 1;
      end
    end
  end

  // Grant only a warp that requested while the port was ready
  a_grant_requester :
  assert property (@(posedge clk) disable iff (in_reset) grant_valid |-> requested_reg[grant_slot]);

  // A ready warp is granted within the bound
  generate
    for (genvar w = 0; w < WARPS; w++) begin : g_warp
      a_wait_bound :
      assert property (@(posedge clk) disable iff (in_reset) wait_count[w] <= wait_bound(
          int'(warp_ctx[w*CTX_W+:CTX_W])
      ));
    end
  endgenerate

  // A deficit never falls below the three largest charges in flight, and
  // never rises above the largest quantum. The formal proof holds it to the
  // context's own quantum, with its weight fixed.
  generate
    for (genvar c = 0; c < CTXS; c++) begin : g_ctx
      a_deficit_range :
      assert property (@(posedge clk) disable iff (in_reset)
          int'(deficit[c]) >= -3 * MAX_CHARGE && int'(deficit[c]) <= 255 * QUANTUM_UNIT);
    end
  endgenerate

endmodule

bind ceu_arbiter ceu_arbiter_chk #(
    .WARPS       (WARPS),
    .SLOT_W      (SLOT_W),
    .CTXS        (CTXS),
    .CTX_W       (CTX_W),
    .QUANTUM_UNIT(QUANTUM_UNIT),
    .DEFICIT_W   (DEFICIT_W)
) u_arbiter_chk (
    .clk        (clk),
    .rst_n      (rst_n_reg),
    .req        (req),
    .warp_ctx   (warp_ctx),
    .cfg_weight (cfg_weight),
    .port_ready (port_ready),
    .grant_valid(grant_valid),
    .grant_slot (grant_slot),
    .deficit    (deficit_reg)
);
