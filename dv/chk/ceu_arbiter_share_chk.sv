// Load-store share limit checker

`include "ceu_defs.vh"

module ceu_arbiter_share_chk #(
    parameter int WARPS = `CEU_WARPS,
    parameter int SLOT_W = `CEU_SLOT_W,
    parameter int CTXS = `CEU_CONTEXTS,
    parameter int CTX_W = `CEU_CTX_W,
    parameter int DONE_PORTS = 4,
    parameter int COUNT_W = 8,
    parameter int LINGER_W = 5
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [           WARPS-1:0] req,
    input logic [     WARPS*CTX_W-1:0] warp_ctx,
    input logic                        grant_valid,
    input logic [          SLOT_W-1:0] grant_slot,
    input logic [      DONE_PORTS-1:0] done_valid,
    input logic [DONE_PORTS*CTX_W-1:0] done_ctx,
    input logic [           WARPS-1:0] warp_hold
);

  // Cycles for which a context that was busy can still hold another: its
  // linger time and the registers in front of the hold
  localparam int HOLD_WINDOW = (1 << LINGER_W) + 6;

  int in_flight[CTXS];
  logic [CTXS-1:0] busy;
  int idle_cycles[CTXS];
  int retired[CTXS];
  int granted[CTXS];

  // Count the grants and retirements of each context
  always_comb begin
    for (int c = 0; c < CTXS; c++) begin
      granted[c] = (grant_valid && int'(warp_ctx[grant_slot*CTX_W+:CTX_W]) == c) ? 1 : 0;
      retired[c] = 0;
      for (int p = 0; p < DONE_PORTS; p++) begin
        if (done_valid[p] && int'(done_ctx[p*CTX_W+:CTX_W]) == c) retired[c]++;
      end
      busy[c] = in_flight[c] != 0;
      for (int w = 0; w < WARPS; w++) begin
        if (req[w] && int'(warp_ctx[w*CTX_W+:CTX_W]) == c) busy[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CTXS; c++) in_flight[c] <= 0;
      for (int c = 0; c < CTXS; c++) idle_cycles[c] <= HOLD_WINDOW;
    end else begin
      for (int c = 0; c < CTXS; c++) in_flight[c] <= in_flight[c] + granted[c] - retired[c];
      for (int c = 0; c < CTXS; c++) begin
        if (busy[c]) idle_cycles[c] <= 0;
        else if (idle_cycles[c] < HOLD_WINDOW) idle_cycles[c] <= idle_cycles[c] + 1;
      end
    end
  end

  // Retire only an instruction that was granted, and fit the counter
  generate
    for (genvar c = 0; c < CTXS; c++) begin : g_ctx
      a_retire_granted :
      assert property (@(posedge clk) disable iff (!rst_n) retired[c] <= in_flight[c] + granted[c]);

      a_count_fits :
      assert property (@(posedge clk) disable iff (!rst_n) in_flight[c] < (1 << COUNT_W) - 1);
    end
  endgenerate

  // Never hold a context that has had no other context busy for a while
  function automatic logic others_busy(int c);
    logic seen = 1'b0;
    for (int d = 0; d < CTXS; d++) begin
      if (d != c && (busy[d] || idle_cycles[d] < HOLD_WINDOW)) seen = 1'b1;
    end
    return seen;
  endfunction

  generate
    for (genvar w = 0; w < WARPS; w++) begin : g_warp
      a_alone_not_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          warp_hold[w] |-> others_busy(int'(warp_ctx[w*CTX_W+:CTX_W])));
    end
  endgenerate

endmodule

bind ceu_arbiter_share ceu_arbiter_share_chk #(
    .WARPS     (WARPS),
    .SLOT_W    (SLOT_W),
    .CTXS      (CTXS),
    .CTX_W     (CTX_W),
    .DONE_PORTS(DONE_PORTS),
    .COUNT_W   (COUNT_W),
    .LINGER_W  (LINGER_W)
) u_arbiter_share_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .warp_ctx   (warp_ctx),
    .grant_valid(grant_valid),
    .grant_slot (grant_slot),
    .done_valid (done_valid),
    .done_ctx   (done_ctx),
    .warp_hold  (warp_hold)
);
