// Warp arbiter for one issue port

`include "ceu_defs.vh"

module ceu_arbiter #(
    parameter WARPS = `CEU_WARPS,
    parameter SLOT_W = `CEU_SLOT_W,
    parameter CTXS = `CEU_CONTEXTS,
    parameter CTX_W = `CEU_CTX_W,
    parameter QUANTUM_UNIT = 16,
    parameter DEFICIT_W = 16,
    parameter BACKLOG_CYCLES = 16,
    parameter BACKLOG_W = 5,
    parameter WAIT_SHIFT = 1,
    parameter QUEUE_CYCLES = 8,
    parameter QUEUE_W = 8,
    parameter STALE_CYCLES = 15,
    parameter STALE_W = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [      WARPS-1:0] req,
    input  wire [      WARPS-1:0] hold,
    input  wire [    WARPS*2-1:0] kind,
    input  wire [      WARPS-1:0] serial,
    input  wire [WARPS*CTX_W-1:0] warp_ctx,
    input  wire [     CTXS*8-1:0] cfg_weight,
    input  wire [       CTXS-1:0] ctx_live,
    input  wire                   port_ready,
    input  wire                   feed_valid,
    input  wire                   feed_ready,
    input  wire                   skip_valid,
    input  wire [            4:0] skip_cycles,
    output reg                    grant_valid,
    output reg  [     SLOT_W-1:0] grant_slot,
    output reg  [      CTX_W-1:0] grant_ctx,
    output wire [            1:0] grant_kind,
    output wire [       CTXS-1:0] grant_ctx_onehot,
    output wire [      WARPS-1:0] grant_onehot,
    input  wire                   charge_valid,
    input  wire [            4:0] charge_cycles
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam signed [DEFICIT_W-1:0] ONE = 1;
  localparam signed [DEFICIT_W-1:0] ZERO = 0;
  localparam [BACKLOG_W-1:0] BACKLOG_START = BACKLOG_CYCLES;

  integer                      c;
  integer                      d;
  integer                      i;
  integer                      j;

  // Deficit state
  reg signed [  DEFICIT_W-1:0] deficit             [0:CTXS-1];
  reg signed [  DEFICIT_W-1:0] settled_reg         [0:CTXS-1];
  reg signed [  DEFICIT_W-1:0] settled_next        [0:CTXS-1];
  reg signed [  DEFICIT_W-1:0] topped_reg          [0:CTXS-1];
  reg signed [  DEFICIT_W-1:0] topped_next         [0:CTXS-1];
  reg                          topped_sel_reg;
  reg signed [  DEFICIT_W-1:0] quantum_reg         [0:CTXS-1];
  reg        [      CTX_W-1:0] turn_reg;
  reg        [      CTX_W-1:0] charge_ctx_reg;
  reg                          charge_late_reg;
  reg        [            4:0] charge_cycles_reg;
  reg        [      CTX_W-1:0] charge_late_ctx_reg;
  reg        [            1:0] grant_kind_reg;

  // Age order, older_reg[i*WARPS+j] set when warp i was granted before warp j
  reg        [WARPS*WARPS-1:0] older_reg;
  reg        [WARPS*WARPS-1:0] older_next;

  // One-hot of the last grant, whose request the scoreboard still shows
  reg        [      WARPS-1:0] granted_reg;

  // Register the quanta, a weight of 0 taken as 1
  reg        [            7:0] weight              [0:CTXS-1];

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      weight[c] = (cfg_weight[8*c+:8] == 8'd0) ? 8'd1 : cfg_weight[8*c+:8];
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      quantum_reg[c] <= $signed({{DEFICIT_W - 8{1'b0}}, weight[c]}) * QUANTUM_UNIT;
    end
  end

  // Register the charges, which come late in their cycle
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      charge_late_reg <= 1'b0;
    end else begin
      charge_late_reg <= charge_valid;
    end
    charge_cycles_reg   <= charge_cycles;
    charge_late_ctx_reg <= charge_ctx_reg;
  end

  // Settle each deficit with the last grant and the charge that lands, and
  // find its refill. Everything here comes from registers, so it stays off
  // the request path.
  reg        [     CTXS-1:0] charged_reg;
  reg signed [DEFICIT_W-1:0] correction;
  reg signed [DEFICIT_W-1:0] settle;
  reg signed [DEFICIT_W-1:0] base            [0:CTXS-1];
  reg signed [DEFICIT_W-1:0] refilled        [0:CTXS-1];
  reg signed [DEFICIT_W-1:0] quanta_cap;
  reg        [     CTXS-1:0] positive;
  reg        [     CTXS-1:0] refill_positive;
  reg        [     CTXS-1:0] refill_credit;

  always @* begin
    correction = (charge_cycles_reg == 5'd0) ? ZERO :
        $signed({{DEFICIT_W - 5{1'b0}}, charge_cycles_reg}) - ONE;
    for (c = 0; c < CTXS; c = c + 1) begin
      settle = charged_reg[c] ? ONE : ZERO;
      if (charge_late_reg && charge_late_ctx_reg == c[CTX_W-1:0]) begin
        settle = settle + correction;
      end
      base[c] = deficit[c] - settle;
      quanta_cap = quantum_reg[c] <<< 1;
      refilled[c] = (base[c] > quantum_reg[c]) ? quanta_cap : base[c] + quantum_reg[c];
      positive[c] = base[c] > ZERO;
      refill_positive[c] = refilled[c] > ZERO;
      refill_credit[c] = base[c] + quanta_cap > ZERO;
    end
  end

  // Drop the last grant, held warps and warps that must wait a cycle after a
  // grant of their own kind
  reg [WARPS-1:0] open_req;

  always @* begin
    for (i = 0; i < WARPS; i = i + 1) begin
      open_req[i] = req[i] && !hold[i] && !granted_reg[i] &&
          !(grant_valid && serial[i] && kind[2*i+:2] == grant_kind_reg);
    end
  end

  // Group the requests by context
  reg [ CTXS-1:0] ctx_req;
  reg [WARPS-1:0] in_ctx [0:CTXS-1];

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      for (i = 0; i < WARPS; i = i + 1) begin
        in_ctx[c][i] = open_req[i] && (warp_ctx[i*CTX_W+:CTX_W] == c[CTX_W-1:0]);
      end
      ctx_req[c] = |in_ctx[c];
    end
  end

  // Count the pipe cycles granted and not yet taken by the pipe
  // An instruction that leaves the issue stage without reaching the pipe (no
  // enabled channel) takes its charge back with skip_valid. A bounds fault
  // reports no cycles there, so such a retire arms a clear of the count after
  // STALE_CYCLES cycles in which the pipe took nothing. The clear is armed
  // only then, because the collectors can wait longer than that for their
  // operands with work queued (register writes of a dispatch), and a count
  // cleared under a pipe that then stays busy would stay short for good. A
  // port without a pipe ties feed_valid low and never counts as fed.
  reg [QUEUE_W-1:0] queued_reg;
  reg [  QUEUE_W:0] queued_sum;
  reg [  QUEUE_W:0] queued_taken;
  reg [QUEUE_W-1:0] queued_next;
  reg [STALE_W-1:0] stale_reg;
  reg               stale_armed_reg;
  reg               feeding_reg;
  wire              pipe_took = feed_valid && feed_ready;
  wire              stale_run = stale_reg == STALE_CYCLES;
  wire              stale = stale_run && stale_armed_reg;
  wire              lost_charge = skip_valid && (skip_cycles == 5'd0);

  always @* begin
    queued_sum = {1'b0, stale ? {QUEUE_W{1'b0}} : queued_reg};
    if (charge_valid) begin
      queued_sum = queued_sum + {{QUEUE_W - 4{1'b0}}, charge_cycles};
    end
    queued_taken = {{QUEUE_W{1'b0}}, pipe_took};
    if (skip_valid) begin
      queued_taken = queued_taken + {{QUEUE_W - 4{1'b0}}, skip_cycles};
    end
    if (queued_sum <= queued_taken) begin
      queued_next = {QUEUE_W{1'b0}};
    end else if (queued_sum - queued_taken > {1'b0, {QUEUE_W{1'b1}}}) begin
      queued_next = {QUEUE_W{1'b1}};
    end else begin
      queued_next = queued_sum[QUEUE_W-1:0] - queued_taken[QUEUE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      queued_reg      <= {QUEUE_W{1'b0}};
      stale_reg       <= {STALE_W{1'b0}};
      stale_armed_reg <= 1'b0;
      feeding_reg     <= 1'b0;
    end else begin
      queued_reg <= queued_next;
      stale_reg <= (pipe_took || stale_run) ? {STALE_W{1'b0}} :
          stale_reg + {{STALE_W - 1{1'b0}}, 1'b1};
      if (lost_charge) begin
        stale_armed_reg <= 1'b1;
      end else if (stale || queued_next == {QUEUE_W{1'b0}}) begin
        stale_armed_reg <= 1'b0;
      end
      feeding_reg <= feed_valid;
    end
  end

  wire pipe_fed = feeding_reg && (queued_reg >= QUEUE_CYCLES);

  // Count down the backlog of each context from its last open request
  reg [BACKLOG_W-1:0] backlog_reg[0:CTXS-1];
  reg [     CTXS-1:0] backlogged;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      backlogged[c] = backlog_reg[c] != {BACKLOG_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      if (!rst_n_reg) begin
        backlog_reg[c] <= {BACKLOG_W{1'b0}};
      end else if (ctx_req[c]) begin
        backlog_reg[c] <= BACKLOG_START;
      end else if (backlogged[c]) begin
        backlog_reg[c] <= backlog_reg[c] - {{BACKLOG_W - 1{1'b0}}, 1'b1};
      end
    end
  end

  // Pick the least recently granted requester of each context, with its
  // slot and kind, ahead of the choice of context
  reg [ WARPS-1:0] pick_onehot[0:CTXS-1];
  reg [SLOT_W-1:0] pick_slot  [0:CTXS-1];
  reg [       1:0] pick_kind  [0:CTXS-1];

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      pick_slot[c] = {SLOT_W{1'b0}};
      pick_kind[c] = 2'd0;
      for (i = 0; i < WARPS; i = i + 1) begin
        pick_onehot[c][i] = in_ctx[c][i];
        for (j = 0; j < WARPS; j = j + 1) begin
          if (j != i && in_ctx[c][j] && !older_reg[i*WARPS+j]) begin
            pick_onehot[c][i] = 1'b0;
          end
        end
        if (pick_onehot[c][i]) begin
          pick_slot[c] = pick_slot[c] | i[SLOT_W-1:0];
          pick_kind[c] = pick_kind[c] | kind[2*i+:2];
        end
      end
    end
  end

  // Rank the contexts in round-robin order from the one that holds the turn
  reg [CTXS-1:0] ahead[0:CTXS-1];
  reg [CTX_W-1:0] distance_c;
  reg [CTX_W-1:0] distance_d;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      distance_c = c[CTX_W-1:0] - turn_reg;
      for (d = 0; d < CTXS; d = d + 1) begin
        distance_d  = d[CTX_W-1:0] - turn_reg;
        ahead[c][d] = distance_d < distance_c;
      end
    end
  end

  // Grant in round-robin order a ready context with deficit left. When no
  // ready context has any, every context adds its quantum, and a ready
  // context that the quantum makes positive can take the grant, the holder
  // first, or else a ready context that it leaves less than a quantum in
  // debt. The turn passes on only when its holder has no deficit left, so
  // the other contexts fill the gaps in its readiness and it keeps its
  // share.
  // A context that requested in the last BACKLOG_CYCLES cycles still has
  // work for the port, and while such a context has deficit left the quanta
  // are not added. Without this, a context whose warps are briefly all at
  // the other ALU port would lose its share to the contexts that fill the
  // gap. The port waits for it while its pipe has at least QUEUE_CYCLES
  // cycles of work queued. Otherwise a ready context that is less than its
  // quantum in debt borrows the cycle, in round-robin order, and repays it
  // from its next quantum, so the pipe is not left idle. When no ready
  // context can borrow, the port holds the quanta back and waits while its
  // pipe still has any work queued, because adding them then would drop the
  // deficit that the lending left unspent. Waits and holds together take at
  // most the sum of the quanta shifted right by WAIT_SHIFT cycles between
  // two additions.
  reg any_eligible;
  reg any_refill_positive;
  reg backlog_left;
  reg signed [DEFICIT_W-1:0] wait_left_reg;
  reg wait_open;
  reg hold_open;
  reg backlog_wait;
  reg borrow;
  reg refill;
  reg decide;
  reg keep_turn;
  reg [CTXS-1:0] candidate;
  reg [CTXS-1:0] chosen_onehot;
  reg [CTX_W-1:0] chosen;
  reg [WARPS-1:0] winner;
  reg [SLOT_W-1:0] winner_slot;
  reg [1:0] winner_kind;

  always @* begin
    // Find the open rules from registers, ahead of the requests
    backlog_left = |(backlogged & positive);
    wait_open = backlog_left && (wait_left_reg > ZERO) && pipe_fed;
    hold_open = backlog_left && (wait_left_reg > ZERO) && feeding_reg &&
        (queued_reg != {QUEUE_W{1'b0}});

    // A ready context that is not positive is less than its quantum in debt
    // exactly when its quantum would make it positive, so a cycle that
    // borrows and one that adds the quanta choose from the same contexts
    any_eligible = |(ctx_req & positive);
    any_refill_positive = |(ctx_req & refill_positive);
    backlog_wait = port_ready && (|ctx_req) && !any_eligible &&
        (wait_open || (hold_open && !any_refill_positive));
    borrow = port_ready && !any_eligible && !wait_open && backlog_left && any_refill_positive;
    refill = port_ready && !any_eligible && !borrow && !backlog_wait && (|ctx_req);
    if (any_eligible) begin
      candidate = ctx_req & positive;
    end else if (wait_open) begin
      candidate = {CTXS{1'b0}};
    end else if (any_refill_positive) begin
      candidate = ctx_req & refill_positive;
    end else if (hold_open) begin
      candidate = {CTXS{1'b0}};
    end else begin
      candidate = ctx_req & refill_credit;
    end
    decide = port_ready && (|candidate);
    keep_turn = refill ? refill_positive[turn_reg] : positive[turn_reg];
    chosen = {CTX_W{1'b0}};
    for (c = 0; c < CTXS; c = c + 1) begin
      chosen_onehot[c] = port_ready && candidate[c] && !(|(candidate & ahead[c]));
      if (chosen_onehot[c]) begin
        chosen = chosen | c[CTX_W-1:0];
      end
    end
    winner = {WARPS{1'b0}};
    winner_slot = {SLOT_W{1'b0}};
    winner_kind = 2'd0;
    for (c = 0; c < CTXS; c = c + 1) begin
      if (chosen_onehot[c]) begin
        winner = winner | pick_onehot[c];
        winner_slot = winner_slot | pick_slot[c];
        winner_kind = winner_kind | pick_kind[c];
      end
    end
  end

  // Spend the wait budget of the round, a share of the sum of the quanta
  // that each addition renews
  reg signed [DEFICIT_W-1:0] quanta_sum_reg;
  reg signed [DEFICIT_W-1:0] quanta_sum;

  always @* begin
    quanta_sum = ZERO;
    for (c = 0; c < CTXS; c = c + 1) begin
      quanta_sum = quanta_sum + quantum_reg[c];
    end
  end

  always @(posedge clk) begin
    quanta_sum_reg <= quanta_sum >>> WAIT_SHIFT;
    if (!rst_n_reg) begin
      wait_left_reg <= ZERO;
    end else if (refill) begin
      wait_left_reg <= quanta_sum_reg;
    end else if (backlog_wait) begin
      wait_left_reg <= wait_left_reg - ONE;
    end
  end

  // Update the deficits
  // A grant is charged one cycle in the cycle after it is made and the rest
  // when the issue stage reports its cycles, so a grant costs at least one
  // cycle. A context with no live warp keeps no deficit left, and keeps its
  // debt, so that a context whose warps come and go repays what it borrowed.
  // The decision to add the quanta comes late, from the requests, so both
  // outcomes are registered and it selects between them in the next cycle.
  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      settled_next[c] = base[c];
      topped_next[c]  = refilled[c];
      if (!ctx_live[c] && settled_next[c] > ZERO) begin
        settled_next[c] = ZERO;
      end
      if (!ctx_live[c] && topped_next[c] > ZERO) begin
        topped_next[c] = ZERO;
      end
      deficit[c] = topped_sel_reg ? topped_reg[c] : settled_reg[c];
    end
  end

  // Age the last granted warp
  // The update waits a cycle for the registered one-hot. The warp is left
  // out of the pick in that cycle, and the order of the others is unchanged.
  always @* begin
    for (i = 0; i < WARPS; i = i + 1) begin
      for (j = 0; j < WARPS; j = j + 1) begin
        if (granted_reg[j]) begin
          older_next[i*WARPS+j] = (i != j);
        end else if (granted_reg[i]) begin
          older_next[i*WARPS+j] = 1'b0;
        end else begin
          older_next[i*WARPS+j] = older_reg[i*WARPS+j];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        settled_reg[c] <= ZERO;
        topped_reg[c]  <= ZERO;
      end
      topped_sel_reg <= 1'b0;
      turn_reg <= {CTX_W{1'b0}};
      for (i = 0; i < WARPS; i = i + 1) begin
        for (j = 0; j < WARPS; j = j + 1) begin
          older_reg[i*WARPS+j] <= (i < j);
        end
      end
      grant_valid <= 1'b0;
      granted_reg <= {WARPS{1'b0}};
      charged_reg <= {CTXS{1'b0}};
    end else begin
      for (c = 0; c < CTXS; c = c + 1) begin
        settled_reg[c] <= settled_next[c];
        topped_reg[c]  <= topped_next[c];
      end
      topped_sel_reg <= refill;
      if (decide && !keep_turn) begin
        turn_reg <= chosen;
      end
      older_reg   <= older_next;
      grant_valid <= decide;
      granted_reg <= winner;
      charged_reg <= chosen_onehot;
    end
  end

  always @(posedge clk) begin
    grant_slot <= winner_slot;
    grant_ctx <= chosen;
    grant_kind_reg <= winner_kind;
    charge_ctx_reg <= grant_ctx;
  end

  assign grant_kind = grant_kind_reg;
  assign grant_ctx_onehot = charged_reg;
  assign grant_onehot = granted_reg;

endmodule
