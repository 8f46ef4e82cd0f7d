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
    parameter int QUEUE_CYCLES = 8,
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
    input logic                          feed_valid,
    input logic                          feed_ready,
    input logic                          skip_valid,
    input logic        [            4:0] skip_cycles,
    input logic                          charge_valid,
    input logic        [            4:0] charge_cycles,
    input logic                          refill,
    input logic                          borrow,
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
  // A context is granted only while it is less than its quantum Q(c) in
  // debt, after the quanta of the decision. Its last charges land within
  // three cycles (K is the largest charge), which leaves c at most
  // Q(c) + 3(K-1) in debt, so it needs at most R(c) = 1 + floor(3(K-1)/Q(c))
  // quanta to be less than Q(c) in debt again. Quanta are added only in a
  // cycle in which no ready context is positive, and before each such cycle,
  // and before c is granted once less than Q(c) in debt, the other contexts
  // take at most 3Q(d) grants each: at most 2Q(d) from two quanta down to
  // none and at most Q(d) borrowed, because every grant costs at least one
  // and nothing but the quanta raises a deficit. Between two additions the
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
    return WARPS * (3 + (quanta + 1) * (3 * others + 1 + ((others + quantum(c)) >> WAIT_SHIFT)));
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
  // and leaves every open context at least its quantum in debt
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

  // A deficit never falls below a quantum and the three charges still to
  // land, and never rises above two quanta, both of the largest weight. A
  // context with no live warp has no deficit left. The formal proof holds
  // each deficit to its own quanta, with its weight fixed.
  generate
    for (genvar c = 0; c < CTXS; c++) begin : g_ctx
      a_deficit_range :
      assert property (@(posedge clk) disable iff (in_reset)
          int'(deficit[c]) >= -(255 * QUANTUM_UNIT + 3 * (MAX_CHARGE - 1)) &&
          int'(deficit[c]) <= 2 * 255 * QUANTUM_UNIT);

      a_deficit_dead :
      assert property (@(posedge clk) disable iff (in_reset) !$past(ctx_live[c]) |-> deficit[c] <= 0);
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

  always_comb begin
    message_open = 1'b0;
    for (int w = 0; w < WARPS; w++) if (open_req[w] && kind[2*w+:2] != 2'd0) message_open = 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTXS; c++) begin
      if (!rst_n) since_open[c] <= BACKLOG_CYCLES + 1;
      else if (ctx_open[c]) since_open[c] <= 1;
      else if (since_open[c] <= BACKLOG_CYCLES) since_open[c] <= since_open[c] + 1;
    end
  end

  // Wait or lend only for a context with deficit left that had an open warp
  // in the last BACKLOG_CYCLES cycles and has none now
  logic backlog_reason;

  always_comb begin
    backlog_reason = 1'b0;
    for (int c = 0; c < CTXS; c++) begin
      if (!ctx_open[c] && since_open[c] <= BACKLOG_CYCLES && int'(deficit[c]) > 0)
        backlog_reason = 1'b1;
    end
  end

  a_borrow_reason :
  assert property (@(posedge clk) disable iff (in_reset)
      borrow |-> backlog_reason && !refill && !backlog_wait && (|open_req));

  // Count the pipe cycles charged and neither taken by the pipe nor given
  // back by an instruction that retired at issue, and wait only while the
  // pipe was fed in the cycle before with at least QUEUE_CYCLES of them, or
  // with any of them when no open context can borrow (checked at the
  // decision's pulse below). A retire that gives back no cycles arms a clear
  // of the count after 15 cycles in which the pipe took nothing, until the
  // count is cleared or reaches zero.
  int unsigned queued;
  int unsigned untaken;
  logic        armed;
  logic        fed_before;

  always_ff @(posedge clk) begin
    int unsigned left;
    int unsigned next_queued;
    if (!rst_n) begin
      queued     <= 0;
      untaken    <= 0;
      armed      <= 1'b0;
      fed_before <= 1'b0;
    end else begin
      int taken;
      logic clear;
      clear = armed && untaken == 15;
      left  = (clear ? 0 : queued) + (charge_valid ? int'(charge_cycles) : 0);
      taken = (feed_valid && feed_ready ? 1 : 0) + (skip_valid ? int'(skip_cycles) : 0);
      next_queued = (left > taken) ? left - taken : 0;
      queued <= next_queued;
      untaken    <= (feed_valid && feed_ready || untaken == 15) ? 0 : untaken + 1;
      if (skip_valid && skip_cycles == 0) armed <= 1'b1;
      else if (clear || next_queued == 0) armed <= 1'b0;
      fed_before <= feed_valid;
    end
  end

  a_wait_fed :
  assert property (@(posedge clk) disable iff (in_reset)
      backlog_wait |-> backlog_reason && fed_before && queued >= 1 && !message_open);

  c_wait :
  cover property (@(posedge clk) disable iff (in_reset) backlog_wait);

  c_borrow :
  cover property (@(posedge clk) disable iff (in_reset) borrow);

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

  // The quanta of a decision come from the weights two cycles before its
  // grant pulse, so the checks that read them skip the cycles after a
  // weight change
  logic [CTXS*8-1:0] weight_prev;
  logic [CTXS*8-1:0] weight_prev2;
  logic              refill_decision_reg;
  wire               weights_settled = cfg_weight == weight_prev && weight_prev == weight_prev2;

  always_ff @(posedge clk) begin
    weight_prev  <= cfg_weight;
    weight_prev2 <= weight_prev;
    refill_decision_reg <= rst_n && refill;
  end

  // Grant only a context that is less than its quantum in debt, and a
  // context with deficit left whenever an open context had some
  a_grant_credit :
  assert property (@(posedge clk) disable iff (in_reset || !weights_settled)
      grant_valid |-> int'(deficit[grant_ctx]) > -quantum(int'(grant_ctx)));

  a_positive_first :
  assert property (@(posedge clk) disable iff (turn_in_reset)
      grant_valid && (open_decision_reg & deficit_left) != '0 |-> deficit_left[grant_ctx]);

  // Idle in a cycle that adds the quanta only when each open context is
  // still at least its quantum in debt after them
  logic idle_in_debt;

  always_comb begin
    idle_in_debt = 1'b1;
    for (int c = 0; c < CTXS; c++) begin
      if (open_decision_reg[c] && int'(deficit[c]) > -quantum(c)) idle_in_debt = 1'b0;
    end
  end

  a_refill_idle :
  assert property (@(posedge clk) disable iff (turn_in_reset || !weights_settled)
      refill_decision_reg && open_decision_reg != '0 && !grant_valid |-> idle_in_debt);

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


  // Wait with fewer than QUEUE_CYCLES cycles queued only when every open
  // context is at least a quantum in debt
  logic hold_decision_reg;

  always_ff @(posedge clk) begin
    hold_decision_reg <= rst_n && backlog_wait && queued < QUEUE_CYCLES;
  end

  a_hold_debt :
  assert property (@(posedge clk) disable iff (turn_in_reset || !weights_settled)
      hold_decision_reg |-> !grant_valid && idle_in_debt);

  c_hold :
  cover property (@(posedge clk) disable iff (in_reset) backlog_wait && queued < QUEUE_CYCLES);

endmodule

bind ceu_arbiter ceu_arbiter_chk #(
    .WARPS       (WARPS),
    .SLOT_W      (SLOT_W),
    .CTXS        (CTXS),
    .CTX_W       (CTX_W),
    .QUANTUM_UNIT(QUANTUM_UNIT),
    .DEFICIT_W     (DEFICIT_W),
    .BACKLOG_CYCLES(BACKLOG_CYCLES),
    .WAIT_SHIFT    (WAIT_SHIFT),
    .QUEUE_CYCLES  (QUEUE_CYCLES)
) u_arbiter_chk (
    .clk        (clk),
    .rst_n      (rst_n_reg),
    .open_req   (open_req),
    .kind       (kind),
    .warp_ctx   (warp_ctx),
    .cfg_weight (cfg_weight),
    .ctx_live   (ctx_live),
    .port_ready (port_ready),
    .feed_valid (feed_valid),
    .feed_ready (feed_ready),
    .skip_valid (skip_valid),
    .skip_cycles(skip_cycles),
    .charge_valid(charge_valid),
    .charge_cycles(charge_cycles),
    .refill     (refill),
    .borrow     (borrow),
    .backlog_wait(backlog_wait),
    .grant_valid(grant_valid),
    .grant_slot (grant_slot),
    .grant_ctx  (grant_ctx),
    .turn       (turn_reg),
    .deficit    (deficit)
);
