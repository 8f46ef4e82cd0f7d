// Arbiter wait monitor

`include "ceu_defs.vh"

module ceu_arb_wait_mon #(
    parameter int WARPS = `CEU_WARPS,
    parameter int SLOT_W = `CEU_SLOT_W,
    parameter int CTX_W = `CEU_CTX_W
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      WARPS-1:0] req,
    input logic [WARPS*CTX_W-1:0] warp_ctx,
    input logic                   port_ready,
    input logic                   grant_valid,
    input logic [     SLOT_W-1:0] grant_slot
);

  import ceu_tb_pkg::*;

  string name;
  int unsigned waited[WARPS];
  int unsigned waited_raw[WARPS];
  int ctx;
  bit [3:0] ready;
  bit [3:0] ready_before;
  int granted_ctx;

  initial name = $sformatf("%m");

  // Count each requester's wait as the arbiter checker does, and keep the longest per context
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_before = 0;
      foreach (waited[w]) begin
        waited[w] = 0;
        waited_raw[w] = 0;
      end
    end else begin
      if (!ceu_arb_obs::grants.exists(name)) begin
        for (int c = 0; c < 4; c++) begin
          ceu_arb_obs::grants[name][c] = 0;
          ceu_arb_obs::max_wait[name][c] = 0;
          ceu_arb_obs::max_wait_raw[name][c] = 0;
          ceu_arb_obs::ready_cycles[name][c] = 0;
          ceu_arb_obs::passed_cycles[name][c] = 0;
        end
      end
      ready = 0;
      granted_ctx = grant_valid ? int'(warp_ctx[grant_slot*CTX_W+:CTX_W]) : -1;
      for (int w = 0; w < WARPS; w++) begin
        ctx = int'(warp_ctx[w*CTX_W+:CTX_W]);
        // A warp still requests in the cycle of its grant, and the arbiter ignores that request,
        // so it does not make its context ready for the decision of this cycle
        if (req[w] && port_ready && !(grant_valid && int'(grant_slot) == w)) ready[ctx] = 1;
        if (grant_valid && int'(grant_slot) == w) begin
          ceu_arb_obs::grants[name][ctx]++;
          waited[w] = 0;
          waited_raw[w] = 0;
        end else if (!req[w]) begin
          waited[w] = 0;
          waited_raw[w] = 0;
        end else begin
          if (port_ready) waited[w]++;
          waited_raw[w]++;
        end
        if (waited[w] > ceu_arb_obs::max_wait[name][ctx]) ceu_arb_obs::max_wait[name][ctx] = waited[w];
        if (waited_raw[w] > ceu_arb_obs::max_wait_raw[name][ctx])
          ceu_arb_obs::max_wait_raw[name][ctx] = waited_raw[w];
      end
      for (int c = 0; c < 4; c++) begin
        if (ready[c]) ceu_arb_obs::ready_cycles[name][c]++;
        if (ready_before[c] && granted_ctx >= 0 && granted_ctx != c)
          ceu_arb_obs::passed_cycles[name][c]++;
      end
      ready_before = ready;
    end
  end

endmodule

bind ceu_arbiter ceu_arb_wait_mon #(
    .WARPS (WARPS),
    .SLOT_W(SLOT_W),
    .CTX_W (CTX_W)
) u_arb_wait_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .warp_ctx   (warp_ctx),
    .port_ready (port_ready),
    .grant_valid(grant_valid),
    .grant_slot (grant_slot)
);
