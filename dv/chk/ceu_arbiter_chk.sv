// Warp arbiter checker

`include "ceu_defs.vh"

module ceu_arbiter_chk #(
    parameter int WARPS = `CEU_WARPS,
    parameter int SLOT_W = `CEU_SLOT_W,
    parameter int CTXS = `CEU_CONTEXTS,
    parameter int CTX_W = `CEU_CTX_W,
    parameter int QUANTUM_UNIT = 16,
    parameter int DEFICIT_W = 16,
    parameter int BACKLOG_CYCLES = 16,
    parameter int WAIT_SHIFT = 1,
    parameter int MAX_CHARGE = 31
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic        [      WARPS-1:0] open_req,
    input logic        [    WARPS*2-1:0] kind,
    input logic        [WARPS*CTX_W-1:0] warp_ctx,
    input logic        [     CTXS*8-1:0] cfg_weight,
    input logic        [       CTXS-1:0] ctx_live,
    input logic                          port_ready,
    input logic                          refill,
    input logic                          backlog_wait,
    input logic                          grant_valid,
    input logic        [     SLOT_W-1:0] grant_slot,
    input logic        [      CTX_W-1:0] grant_ctx,
    input logic        [      CTX_W-1:0] turn,
    input logic signed [  DEFICIT_W-1:0] deficit    [CTXS]
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  // Wait bound of an open warp of context c, in cycles with port_ready high.
  // After a grant of c, its last charges land within three cycles (K is the
  // largest charge), which leaves c at most 3(K-1) in debt, so it needs at
  // most R(c) = 1 + floor(3(K-1)/Q(c)) quanta to be positive again. Quanta
  // are added only in a cycle in which no ready context is positive, and
  // before each such cycle, and before c is granted once positive, the other
  // contexts take at most 2Q(d) grants each, because no deficit exceeds two
  // quanta and every grant costs at least one. Between two additions the
  // port waits for backlogged contexts at most W = T >> WAIT_SHIFT cycles,
  // where T is the sum of the quanta. The warp is the least recently
  // granted of c within WARPS grants of c.
  function automatic int quantum(int c);
    int weight = int'(cfg_weight[8*c+:8]);
    return QUANTUM_UNIT * (weight == 0 ? 1 : weight);
  endfunction

  function automatic int wait_bound(int c);
    int others = 0;
    int quanta;
    for (int d = 0; d < CTXS; d++) if (d != c) others += quantum(d);
    quanta = 1 + (3 * (MAX_CHARGE - 1)) / quantum(c);
    return WARPS * (3 + (quanta + 1) * (2 * others + 1 + ((others + quantum(c)) >> WAIT_SHIFT)));
  endfunction

  logic [WARPS-1:0] requested_reg;
  int unsigned wait_count[WARPS];

  // Count the cycles each open warp waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested_reg <= '0;
      for (int w = 0; w < WARPS; w++) wait_count[w] <= 0;
    end else begin
      requested_reg <= open_req & {WARPS{port_ready}};
      for (int w = 0; w < WARPS; w++) begin
        if ((grant_valid && int'(grant_slot) == w) || !open_req[w]) wait_count[w] <= 0;
        else if (port_ready) wait_count[w] <= wait_count[w] + 1;
      end
    end
  end

  // Grant only an open warp of the granted context, in a cycle with the port ready
  a_grant_requester :
  assert property (@(posedge clk) disable iff (in_reset) grant_valid |-> requested_reg[grant_slot]);

  a_grant_ctx :
  assert property (@(posedge clk) disable iff (in_reset)
      grant_valid |-> grant_ctx == warp_ctx[grant_slot*CTX_W+:CTX_W]);

  // The port idles with an open warp only in a cycle that adds the quanta
  // or that waits for a backlogged context
  a_work_conserving :
  assert property (@(posedge clk) disable iff (in_reset)
      (|open_req) && port_ready && !refill && !backlog_wait |=> grant_valid);

  // An open warp is granted within the bound, and belongs to a live
  // context, as the proof assumes
  generate
    for (genvar w = 0; w < WARPS; w++) begin : g_warp
      a_live_requester :
      assert property (@(posedge clk) disable iff (in_reset)
          open_req[w] |-> ctx_live[warp_ctx[w*CTX_W+:CTX_W]]);

      a_wait_bound :
      assert property (@(posedge clk) disable iff (in_reset) wait_count[w] <= wait_bound(
          int'(warp_ctx[w*CTX_W+:CTX_W])
      ));
    end
  endgenerate

  // A deficit never falls below the three charges still to land and never
  // rises above two quanta of the largest weight. A context with no live
  // warp has none. The formal proof holds each deficit to two of its own
  // quanta, with its weight fixed.
  generate
    for (genvar c = 0; c < CTXS; c++) begin : g_ctx
      a_deficit_range :
      assert property (@(posedge clk) disable iff (in_reset)
          int'(deficit[c]) >= -3 * (MAX_CHARGE - 1) && int'(deficit[c]) <= 2 * 255 * QUANTUM_UNIT);

      a_deficit_dead :
      assert property (@(posedge clk) disable iff (in_reset) !$past(ctx_live[c]) |-> deficit[c] == 0);
    end
  endgenerate

  c_refill :
  cover property (@(posedge clk) disable iff (in_reset) refill && open_req != '0);

  // Group the open warps by context
  logic [CTXS-1:0] ctx_open;

  always_comb begin
    for (int c = 0; c < CTXS; c++) begin
      ctx_open[c] = 1'b0;
      for (int w = 0; w < WARPS; w++) begin
        if (open_req[w] && int'(warp_ctx[w*CTX_W+:CTX_W]) == c) ctx_open[c] = 1'b1;
      end
    end
  end

  // Count the cycles since each context last had an open warp
  int unsigned since_open[CTXS];
  logic message_open;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTXS; c++) begin
      if (!rst_n) since_open[c] <= BACKLOG_CYCLES + 1;
      else if (ctx_open[c]) since_open[c] <= 1;
      else if (since_open[c] <= BACKLOG_CYCLES) since_open[c] <= since_open[c] + 1;
    end
  end

  always_comb begin
    message_open = 1'b0;
    for (int w = 0; w < WARPS; w++) if (open_req[w] && kind[2*w+:2] != 2'd0) message_open = 1'b1;
  end

  // Wait only for a context with deficit left that had an open warp in the
  // last BACKLOG_CYCLES cycles and has none now, and never with an SLM or
  // message head open
  logic backlog_reason;

  always_comb begin
    backlog_reason = 1'b0;
    for (int c = 0; c < CTXS; c++) begin
      if (!ctx_open[c] && since_open[c] <= BACKLOG_CYCLES && int'(deficit[c]) > 0)
        backlog_reason = 1'b1;
    end
  end

  a_backlog_reason :
  assert property (@(posedge clk) disable iff (in_reset)
      backlog_wait |-> backlog_reason && !message_open && !refill);

  c_backlog_wait :
  cover property (@(posedge clk) disable iff (in_reset) backlog_wait && open_req != '0);

  // Keep each decision's holder and open contexts for its grant pulse. The
  // turn a reset clears is compared one cycle later than the other state, so
  // the checks on it skip one more cycle after a reset.
  logic             rst_n_prev2;
  wire              turn_in_reset = in_reset || !rst_n_prev2;
  logic [CTX_W-1:0] turn_prev;

  always @(posedge clk) rst_n_prev2 <= rst_n_prev;
  logic             holder_decision_reg;
  logic [ CTXS-1:0] open_decision_reg;
  logic [ CTXS-1:0] deficit_left;

  always_ff @(posedge clk) begin
    turn_prev <= turn;
    if (!rst_n) begin
      holder_decision_reg <= 1'b0;
      open_decision_reg   <= '0;
    end else begin
      holder_decision_reg <= port_ready && ctx_open[turn];
      open_decision_reg   <= ctx_open & {CTXS{port_ready}};
    end
  end

  // A decision sees each deficit after the charges that land with it and the
  // quanta it adds, which is the deficit registered with its grant pulse
  always_comb begin
    for (int c = 0; c < CTXS; c++) deficit_left[c] = int'(deficit[c]) > 0;
  end

  // Grant the holder of the turn, ahead of every other context, whenever it
  // has an open warp and deficit left with the port ready
  a_holder_granted :
  assert property (@(posedge clk) disable iff (turn_in_reset)
      holder_decision_reg && deficit_left[turn_prev] |-> grant_valid && grant_ctx == turn_prev);

  // Pass the turn only to the context granted, and only when its holder has
  // no deficit left
  a_turn_passes :
  assert property (@(posedge clk) disable iff (turn_in_reset)
      turn != turn_prev |-> grant_valid && grant_ctx == turn && !deficit_left[turn_prev]);

  // See the holder granted while another open context also had deficit left
  c_holder_contested :
  cover property (@(posedge clk) disable iff (turn_in_reset)
      holder_decision_reg && deficit_left[turn_prev] &&
      (open_decision_reg & deficit_left & ~(CTXS'(1) << turn_prev)) != '0);

endmodule

bind ceu_arbiter ceu_arbiter_chk #(
    .WARPS       (WARPS),
    .SLOT_W      (SLOT_W),
    .CTXS        (CTXS),
    .CTX_W       (CTX_W),
    .QUANTUM_UNIT(QUANTUM_UNIT),
    .DEFICIT_W     (DEFICIT_W),
    .BACKLOG_CYCLES(BACKLOG_CYCLES),
    .WAIT_SHIFT    (WAIT_SHIFT)
) u_arbiter_chk (
    .clk        (clk),
    .rst_n      (rst_n_reg),
    .open_req   (open_req),
    .kind       (kind),
    .warp_ctx   (warp_ctx),
    .cfg_weight (cfg_weight),
    .ctx_live   (ctx_live),
    .port_ready (port_ready),
    .refill     (refill),
    .backlog_wait(backlog_wait),
    .grant_valid(grant_valid),
    .grant_slot (grant_slot),
    .grant_ctx  (grant_ctx),
    .turn       (turn_reg),
    .deficit    (deficit_reg)
);
