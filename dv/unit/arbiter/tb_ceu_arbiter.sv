// Warp arbiter testbench

`include "ceu_defs.vh"

module tb;

  localparam int Warps = `CEU_WARPS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int Ports = 2;
  localparam int Window = 10000;
  localparam int MaxCharge = 31;
  localparam int WaitShift = 1;
  localparam real Tolerance = 0.05;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [Warps-1:0] req[Ports];
  logic [Warps*2-1:0] kind[Ports];
  logic [Warps*`CEU_CTX_W-1:0] warp_ctx;
  logic [Ctxs*8-1:0] cfg_weight;
  logic [Ctxs-1:0] ctx_live;
  logic port_ready[Ports];
  logic feed_valid[Ports];
  logic feed_ready[Ports];
  logic grant_valid[Ports];
  logic [`CEU_SLOT_W-1:0] grant_slot[Ports];
  logic [`CEU_CTX_W-1:0] grant_ctx[Ports];
  logic charge_valid[Ports];
  logic [4:0] charge_cycles[Ports];

  // The pipe model holds only two instructions ahead of each pipe, which
  // never add up to the 8 queued cycles that the core's ALU ports wait on.
  // The port of the model therefore waits whenever its pipe ran in the cycle
  // before.
  localparam int PipeQueueCycles = 0;

  // The collector model runs its own arbiters at the core's setting of 8
  // queued cycles. Only the arbiters of the model in use see any traffic, and
  // under the round-robin stand-in neither set does.
  localparam int CoreQueueCycles = 8;

  bit core_model;
  bit standin;
  logic bench_grant_valid[Ports];
  logic [`CEU_SLOT_W-1:0] bench_grant_slot[Ports];
  logic [`CEU_CTX_W-1:0] bench_grant_ctx[Ports];
  logic core_grant_valid[Ports];
  logic [`CEU_SLOT_W-1:0] core_grant_slot[Ports];
  logic [`CEU_CTX_W-1:0] core_grant_ctx[Ports];
  logic standin_grant_valid[Ports];
  logic [`CEU_SLOT_W-1:0] standin_grant_slot[Ports];

  for (genvar p = 0; p < Ports; p++) begin : g_port
    wire bench_on = !core_model && !standin;
    wire core_on = core_model && !standin;

    ceu_arbiter #(
        .QUEUE_CYCLES(PipeQueueCycles)
    ) u_arb (
        .clk          (clk),
        .rst_n        (rst_n),
        .req          (bench_on ? req[p] : '0),
        .hold         ('0),
        .kind         (bench_on ? kind[p] : '0),
        .serial       ('0),
        .warp_ctx     (warp_ctx),
        .cfg_weight   (cfg_weight),
        .ctx_live     (ctx_live),
        .port_ready   (bench_on && port_ready[p]),
        .feed_valid   (bench_on && feed_valid[p]),
        .feed_ready   (bench_on && feed_ready[p]),
        .skip_valid   (1'b0),
        .skip_cycles  (5'd0),
        .grant_valid  (bench_grant_valid[p]),
        .grant_slot   (bench_grant_slot[p]),
        .grant_ctx    (bench_grant_ctx[p]),
        .charge_valid (bench_on && charge_valid[p]),
        .charge_cycles(charge_cycles[p])
    );

    ceu_arbiter #(
        .QUEUE_CYCLES(CoreQueueCycles)
    ) u_arb_core (
        .clk          (clk),
        .rst_n        (rst_n),
        .req          (core_on ? req[p] : '0),
        .hold         ('0),
        .kind         ('0),
        .serial       ('0),
        .warp_ctx     (warp_ctx),
        .cfg_weight   (cfg_weight),
        .ctx_live     (ctx_live),
        .port_ready   (core_on && port_ready[p]),
        .feed_valid   (core_on && feed_valid[p]),
        .feed_ready   (core_on && feed_ready[p]),
        .skip_valid   (1'b0),
        .skip_cycles  (5'd0),
        .grant_valid  (core_grant_valid[p]),
        .grant_slot   (core_grant_slot[p]),
        .grant_ctx    (core_grant_ctx[p]),
        .charge_valid (core_on && charge_valid[p]),
        .charge_cycles(charge_cycles[p])
    );

    assign grant_valid[p] = standin ? standin_grant_valid[p] :
        core_model ? core_grant_valid[p] : bench_grant_valid[p];
    assign grant_slot[p] = standin ? standin_grant_slot[p] :
        core_model ? core_grant_slot[p] : bench_grant_slot[p];
    assign grant_ctx[p] = standin ? warp_ctx[standin_grant_slot[p]*`CEU_CTX_W+:`CEU_CTX_W] :
        core_model ? core_grant_ctx[p] : bench_grant_ctx[p];
  end

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  int errors;
  longint cycle;
  longint last_grant[Ports][Warps];
  logic [Warps-1:0] req_seen[Ports];
  bit ready_seen[Ports];
  int wait_now[Ports][Warps];
  int wait_max;
  int pending_charge[Ports];
  int charged[Ports][Ctxs];
  longint charged_all[Ports][Ctxs];
  int history[Ports][Window][Ctxs];
  longint measured;
  real worst_rel[Ports];
  real worst_abs[Ports];
  int windows_checked;
  int windows_total;
  int grants_checked;
  int idle_open[Ports];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic int ctx_of(int w);
    return int'(warp_ctx[w*`CEU_CTX_W+:`CEU_CTX_W]);
  endfunction

  function automatic int quantum(int c);
    int weight = int'(cfg_weight[8*c+:8]);
    return 16 * (weight == 0 ? 1 : weight);
  endfunction

  // Bound derived from the deficit rules, as stated in the checker
  function automatic int wait_bound(int c);
    int others = 0;
    int quanta;
    for (int d = 0; d < Ctxs; d++) if (d != c) others += quantum(d);
    quanta = 1 + (3 * (MaxCharge - 1)) / quantum(c);
    return Warps * (3 + (quanta + 1) * (3 * others + 1 + ((others + quantum(c)) >> WaitShift)));
  endfunction

  // Check one grant against the requests of the decision cycle
  function automatic void check_grant(int p);
    int g = grant_slot[p];
    int c = ctx_of(g);
    if (!ready_seen[p]) fail($sformatf("port %0d granted while port_ready was low", p));
    if (!req_seen[p][g]) fail($sformatf("port %0d granted warp %0d that did not request", p, g));
    if (grant_ctx[p] != c) fail($sformatf("port %0d granted context %0d for warp %0d", p, grant_ctx[p], g));

    // Least recently granted requester of its context
    for (int w = 0; w < Warps; w++) begin
      if (w != g && req_seen[p][w] && ctx_of(w) == c && last_grant[p][w] < last_grant[p][g])
        fail($sformatf(
             "port %0d granted warp %0d (last %0d) over older warp %0d (last %0d)",
             p,
             g,
             last_grant[p][g],
             w,
             last_grant[p][w]
             ));
    end
    last_grant[p][g] = cycle;
    grants_checked++;
  endfunction

  // Sliding window of charged cycles per context
  function automatic void account(int p, int c, int cycles_charged);
    charged[p][c] += cycles_charged;
    charged_all[p][c] += cycles_charged;
    history[p][int'(measured%Window)][c] += cycles_charged;
  endfunction

  function automatic void check_window(int p, int weights[Ctxs]);
    int total = 0;
    int weight_sum = 0;
    for (int c = 0; c < Ctxs; c++) begin
      total += charged[p][c];
      weight_sum += (weights[c] == 0 ? 1 : weights[c]);
    end
    if (total == 0) begin
      fail($sformatf("port %0d charged nothing in a window", p));
      return;
    end
    for (int c = 0; c < Ctxs; c++) begin
      real share = real'(charged[p][c]) / real'(total);
      real expect_share = real'(weights[c] == 0 ? 1 : weights[c]) / real'(weight_sum);
      real rel = (share - expect_share) / expect_share;
      if (rel < 0) rel = -rel;
      if (rel > worst_rel[p]) worst_rel[p] = rel;
      if ((share - expect_share) > worst_abs[p]) worst_abs[p] = share - expect_share;
      if ((expect_share - share) > worst_abs[p]) worst_abs[p] = expect_share - share;
    end
    windows_checked++;
    windows_total++;
  endfunction

  function automatic void clear_measure();
    measured = 0;
    windows_checked = 0;
    for (int p = 0; p < Ports; p++) begin
      worst_rel[p] = 0.0;
      worst_abs[p] = 0.0;
      for (int c = 0; c < Ctxs; c++) begin
        charged[p][c] = 0;
        charged_all[p][c] = 0;
      end
      for (int i = 0; i < Window; i++) for (int c = 0; c < Ctxs; c++) history[p][i][c] = 0;
    end
  endfunction

  // Retire the oldest cycle of the window before adding the new one
  function automatic void slide();
    for (int p = 0; p < Ports; p++)
    for (int c = 0; c < Ctxs; c++) begin
      charged[p][c] -= history[p][int'(measured%Window)][c];
      history[p][int'(measured%Window)][c] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  typedef enum int {
    S_SATURATE,
    S_RANDOM,
    S_TWO_PORT,
    S_PIPES,
    S_LSU
  } scenario_t;

  // Warp model for the two-port case: next port, cycles until ready
  int next_port[Warps];
  int ready_in[Warps];
  int busy[Ports];
  int fixed_charge;

  // Pipe model: granted warps wait in a queue of each port for its pipe
  int queue[Ports][$];
  longint queued_at[Ports][$];
  int return_gap;
  int queue_room;

  // Load-store model: global heads of context 0 back after each load's
  // latency, SLM or SAMPLE heads of context 1 back after a short gap
  int load_latency;
  int message_gap;
  bit message_open;

  task automatic run(string name, scenario_t scenario, int cycles_to_run, int weights[Ctxs],
                     int ports_used, int check_shares, int warmup);
    int grant_charge[Ports];
    $display("tb_ceu_arbiter: %s: weights %0d:%0d:%0d:%0d, %0d cycles", name, weights[0],
             weights[1], weights[2], weights[3], cycles_to_run);
    for (int c = 0; c < Ctxs; c++) cfg_weight[8*c+:8] = 8'(weights[c]);
    clear_measure();
    wait_max = 0;
    for (int p = 0; p < Ports; p++) begin
      busy[p] = 0;
      idle_open[p] = 0;
      for (int w = 0; w < Warps; w++) wait_now[p][w] = 0;
    end

    for (int t = 0; t < cycles_to_run + warmup; t++) begin
      @(negedge clk);
      cycle++;

      // Never leave an SLM or message head waiting
      // The port waits for a backlogged context only while its pipe is fed,
      // and this port has no pipe. A cycle that adds the quanta idles only
      // when every open context is still at least a quantum in debt after
      // them, and with one cycle charged per grant no context falls that far.
      if (scenario == S_LSU && message_open && !grant_valid[0])
        fail($sformatf("%s: no grant with an SLM or message head open", name));

      // Count the decisions that left the port idle with a warp open
      for (int p = 0; p < ports_used; p++)
        if (t > 0 && ready_seen[p] && req_seen[p] != '0 && !grant_valid[p]) idle_open[p]++;

      // Observe the grants of this cycle
      for (int p = 0; p < ports_used; p++) begin
        charge_valid[p] = 0;
        if (pending_charge[p] >= 0) begin
          charge_valid[p]   = 1;
          charge_cycles[p]  = 5'(grant_charge[p]);
          pending_charge[p] = -1;
        end
        if (grant_valid[p]) begin
          int g = grant_slot[p];
          check_grant(p);
          // Random requests include instructions that take no pipe cycle
          if (scenario == S_TWO_PORT || scenario == S_PIPES || scenario == S_LSU)
            grant_charge[p] = fixed_charge;
          else if (scenario == S_RANDOM) grant_charge[p] = $urandom_range(0, 16);
          else grant_charge[p] = $urandom_range(1, 16);
          pending_charge[p] = g;
          if (t >= warmup) account(p, ctx_of(g), grant_charge[p]);
          wait_now[p][g] = 0;
          if (scenario == S_PIPES) begin
            next_port[g] = -1;
            queue[p].push_back(g);
            queued_at[p].push_back(cycle);
          end
          if (scenario == S_LSU) ready_in[g] = (ctx_of(g) == 0) ? load_latency : message_gap;
          if (scenario == S_TWO_PORT) begin
            next_port[g] = 1 - p;
            ready_in[g] = 3;
            busy[p] = fixed_charge - 1;
          end
        end
      end

      // Start the head of each pipe queue, which frees its warp for the other port
      // A warp enters its pipe two cycles after its grant at the earliest, as
      // behind the operand collector, so that the pipe never takes a cycle
      // before the arbiter has counted its charge.
      if (scenario == S_PIPES) begin
        for (int p = 0; p < ports_used; p++) begin
          if (busy[p] == 0 && queue[p].size() > 0 && cycle >= queued_at[p][0] + 2) begin
            int h = queue[p].pop_front();
            void'(queued_at[p].pop_front());
            next_port[h] = 1 - p;
            ready_in[h] = return_gap;
            busy[p] = fixed_charge;
          end
        end
      end

      // Feed the pipe one cycle of work each cycle it is busy
      // Only the pipe model drives the feed handshake. The other scenarios
      // tie it low, like the load-store port, because they model no pipe.
      for (int p = 0; p < Ports; p++) begin
        feed_valid[p] = (scenario == S_PIPES) && busy[p] > 0;
        feed_ready[p] = (scenario == S_PIPES);
      end

      // Present the requests for the next decision
      for (int p = 0; p < ports_used; p++) begin
        logic [Warps-1:0] r = '0;
        for (int w = 0; w < Warps; w++) begin
          bit just_granted = grant_valid[p] && grant_slot[p] == w;
          case (scenario)
            S_SATURATE: r[w] = !just_granted;
            S_RANDOM: begin
              if (req[p][w] && !just_granted) r[w] = 1;
              else if (!just_granted) r[w] = ($urandom_range(0, 99) < 20);
            end
            S_TWO_PORT, S_PIPES, S_LSU: r[w] = (next_port[w] == p && ready_in[w] == 0);
          endcase
          if (scenario == S_TWO_PORT && grant_valid[1-p] && grant_slot[1-p] == w) r[w] = 0;
        end
        req[p] = r;
        if (scenario == S_TWO_PORT) port_ready[p] = (busy[p] == 0) && !grant_valid[p];
        else if (scenario == S_PIPES) port_ready[p] = queue[p].size() < queue_room;
        else if (scenario == S_LSU) port_ready[p] = !port_ready[p];
        else if (scenario == S_RANDOM) port_ready[p] = ($urandom_range(0, 99) < 85);
        else port_ready[p] = 1;
        req_seen[p]   = port_ready[p] ? r : '0;
        if (p == 0) begin
          message_open = 1'b0;
          for (int w = 0; w < Warps; w++)
            if (req_seen[p][w] && kind[p][2*w+:2] != 2'd0) message_open = 1'b1;
        end
        ready_seen[p] = port_ready[p];
        if (busy[p] > 0) busy[p]--;
      end
      for (int w = 0; w < Warps; w++) if (ready_in[w] > 0) ready_in[w]--;

      // Track the longest wait with the port ready
      for (int p = 0; p < ports_used; p++)
      for (int w = 0; w < Warps; w++) begin
        if (req[p][w] && port_ready[p]) begin
          wait_now[p][w]++;
          if (wait_now[p][w] > wait_max) wait_max = wait_now[p][w];
          if (wait_now[p][w] > wait_bound(ctx_of(w)))
            fail($sformatf(
                 "warp %0d waited %0d cycles on port %0d, bound %0d",
                 w,
                 wait_now[p][w],
                 p,
                 wait_bound(
                     ctx_of(w)
                 )
                 ));
        end else if (!req[p][w]) wait_now[p][w] = 0;
      end

      // Shares over every window once it is full
      if (t >= warmup) begin
        measured++;
        if (check_shares == 1 && measured >= Window)
          for (int p = 0; p < ports_used; p++) check_window(p, weights);
        slide();
      end
      if (t % 20000 == 0) $display("tb_ceu_arbiter: %s: cycle %0d", name, t);
    end

    for (int p = 0; p < ports_used; p++) begin
      longint total = 0;
      for (int c = 0; c < Ctxs; c++) total += charged_all[p][c];
      if (total > 0)
        $display("tb_ceu_arbiter: %s port %0d: shares %.4f %.4f %.4f %.4f, %0d cycles charged", name,
                 p, real'(charged_all[p][0]) / total, real'(charged_all[p][1]) / total,
                 real'(charged_all[p][2]) / total, real'(charged_all[p][3]) / total, total);

      // Shares over the whole run, for weights whose smallest share a window cannot resolve
      if (check_shares == 2) begin
        int weight_sum = 0;
        foreach (weights[c]) weight_sum += (weights[c] == 0 ? 1 : weights[c]);
        for (int c = 0; c < Ctxs; c++) begin
          real want = real'(weights[c] == 0 ? 1 : weights[c]) / real'(weight_sum);
          real got = (total == 0) ? 0.0 : real'(charged_all[p][c]) / real'(total);
          real rel = (got > want) ? (got - want) / want : (want - got) / want;
          if (rel > Tolerance)
            fail($sformatf("%s port %0d: context %0d share %.4f against %.4f over the run", name, p,
                           c, got, want));
        end
      end
      if (check_shares == 1) begin
        $display(
            "tb_ceu_arbiter: %s port %0d: %0d windows, worst share error %.2f%% relative, %.2f%% absolute",
            name, p, windows_checked / ports_used, 100.0 * worst_rel[p], 100.0 * worst_abs[p]);
        if (worst_rel[p] > Tolerance)
          fail($sformatf(
               "%s port %0d: share off its weight by %.2f%%", name, p, 100.0 * worst_rel[p]));
      end
    end
    $display("tb_ceu_arbiter: %s: longest wait %0d cycles", name, wait_max);
    for (int p = 0; p < ports_used; p++)
      $display("tb_ceu_arbiter: %s port %0d: %0d decisions idle with a warp open", name, p,
               idle_open[p]);

    // Let the last charges land
    for (int p = 0; p < Ports; p++) begin
      req[p] = '0;
      port_ready[p] = 0;
      feed_valid[p] = 0;
      feed_ready[p] = 0;
    end
    repeat (4) begin
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        charge_valid[p]   = (pending_charge[p] >= 0);
        charge_cycles[p]  = 5'(grant_charge[p]);
        pending_charge[p] = -1;
      end
    end
    for (int p = 0; p < Ports; p++) charge_valid[p] = 0;
  endtask

  task automatic run_pipes(string name, int weights[Ctxs], int check_shares);
    for (int w = 0; w < Warps; w++) begin
      next_port[w] = w % 2;
      ready_in[w]  = 0;
    end
    for (int p = 0; p < Ports; p++) begin
      queue[p] = {};
      queued_at[p] = {};
    end
    fixed_charge = 4;
    run(name, S_PIPES, (check_shares == 2) ? 200000 : 60000, weights, 2, check_shares, 4000);
  endtask

  // Count the grants of context 1 alone and beside context 0 of weight 4
  task automatic run_lsu(string name, logic [1:0] message_kind);
    int weights[Ctxs] = '{4, 1, 1, 1};
    int alone;
    int beside;
    load_latency = 40;
    message_gap = 3;
    fixed_charge = 1;
    for (int w = 0; w < Warps; w++) kind[0][2*w+:2] = (ctx_of(w) == 1) ? message_kind : 2'd0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int w = 0; w < Warps; w++) begin
        ready_in[w]  = 0;
        next_port[w] = (ctx_of(w) == 1 && w % 4 == 0) || (pass == 1 && ctx_of(w) == 0) ? 0 : -1;
      end
      run($sformatf("%s_%s", name, pass == 0 ? "alone" : "beside"), S_LSU, 20000, weights, 1, 0,
          2000);
      if (pass == 0) alone = charged_all[0][1];
      else beside = charged_all[0][1];
    end
    kind[0] = '0;
    $display("tb_ceu_arbiter: %s: context 1 granted %0d alone and %0d beside context 0 (%.1f%%)",
             name, alone, beside, 100.0 * beside / alone);
    if (beside < 0.75 * alone)
      fail($sformatf("%s: context 1 kept %0d of %0d grants beside context 0", name, beside, alone));
    grants_checked++;
  endtask

  // ---------------------------------------------------------------------------
  // Collector model
  // ---------------------------------------------------------------------------
  // Each ALU port has four collector units. A granted instruction takes one
  // until its last pipe cycle has been fed, its warp is ready again for the
  // other port once its sources are latched, and the pipe takes the oldest
  // latched instruction one cycle a cycle.
  localparam int Collectors = 4;
  localparam int Views = Ports + 1;
  localparam int PhaseWarmup = 1500;
  localparam int StartSpread = 31;
  localparam int GapMax = 63;
  localparam real SoloBusy = 0.90;
  localparam real BusyTarget = 0.85;
  localparam int WeightOneBand = 2 * 16 + 3 * (4 - 1);

  int collector_warp[Ports][$];
  int collector_cycles[Ports][$];
  longint collector_latched[Ports][$];
  int pipe_left[Ports];
  int latency[Warps];
  int core_charge[Ports];
  int ready_min;
  int ready_max;
  int charge_mode;
  int standin_last[Ports];
  int live_weight[Ctxs];
  int band_cycles[Views][Ctxs];
  bit measuring;
  bit stopping;
  int span_index;
  int view_charged[Views][Ctxs];
  longint span_charged[Views][Ctxs];
  int view_history[Views][Window][Ctxs];
  longint fed[Ports];
  int bad_windows[Views];
  real phase_worst[Views];
  real phase_worst_share[Views];
  real phase_worst_want[Views];
  int phase_worst_ctx[Views];
  real band_worst[Views];
  int band_worst_ctx[Views];
  int phase_windows;

  string view_name[Views] = '{"fpu", "int", "both"};

  // SCC cycles of a random mask with every channel enabled at 50%
  function automatic int scc_cycles();
    int active = $countones(16'($urandom()));
    return (active + 3) / 4 == 0 ? 1 : (active + 3) / 4;
  endfunction

  function automatic int collectors_busy(int p);
    return collector_warp[p].size() + (pipe_left[p] > 0 ? 1 : 0);
  endfunction

  function automatic bit model_empty();
    for (int p = 0; p < Ports; p++)
      if (collectors_busy(p) != 0 || pending_charge[p] >= 0 || grant_valid[p]) return 0;
    return 1;
  endfunction

  function automatic void clear_span();
    span_index = 0;
    phase_windows = 0;
    for (int v = 0; v < Views; v++) begin
      bad_windows[v] = 0;
      phase_worst[v] = 0.0;
      phase_worst_ctx[v] = -1;
      band_worst[v] = 0.0;
      band_worst_ctx[v] = -1;
      for (int c = 0; c < Ctxs; c++) begin
        view_charged[v][c] = 0;
        span_charged[v][c] = 0;
        for (int i = 0; i < Window; i++) view_history[v][i][c] = 0;
      end
    end
    for (int p = 0; p < Ports; p++) fed[p] = 0;
  endfunction

  function automatic void account_view(int p, int c, int cycles_charged);
    int slot = span_index % Window;
    foreach (view_charged[v]) begin
      if (v == p || v == Ports) begin
        view_charged[v][c] += cycles_charged;
        span_charged[v][c] += cycles_charged;
        view_history[v][slot][c] += cycles_charged;
      end
    end
  endfunction

  // Check one window of one view against the weight shares
  // A context with a band of cycles is checked against it instead of 5% of
  // its share (see the 255:1:1:1 test).
  function automatic void check_view(int v);
    int total = 0;
    int weight_sum = 0;
    bit bad = 0;
    for (int c = 0; c < Ctxs; c++) begin
      total += view_charged[v][c];
      weight_sum += live_weight[c];
    end
    if (total == 0) begin
      bad_windows[v]++;
      return;
    end
    for (int c = 0; c < Ctxs; c++) begin
      real want;
      real share;
      real off;
      if (live_weight[c] == 0) continue;
      want  = real'(live_weight[c]) / real'(weight_sum);
      share = real'(view_charged[v][c]) / real'(total);
      if (band_cycles[v][c] > 0) begin
        off = real'(view_charged[v][c]) - want * real'(total);
        if (off < 0) off = -off;
        if (off > band_cycles[v][c]) bad = 1;
        if (off > band_worst[v]) begin
          band_worst[v] = off;
          band_worst_ctx[v] = c;
        end
        continue;
      end
      off = (share > want) ? (share - want) / want : (want - share) / want;
      if (off > Tolerance) bad = 1;
      if (off > phase_worst[v]) begin
        phase_worst[v] = off;
        phase_worst_ctx[v] = c;
        phase_worst_share[v] = share;
        phase_worst_want[v] = want;
      end
    end
    if (bad) bad_windows[v]++;
  endfunction

  // Drop the oldest cycle of every view's window
  function automatic void slide_views();
    int slot = span_index % Window;
    for (int v = 0; v < Views; v++)
    for (int c = 0; c < Ctxs; c++) begin
      view_charged[v][c] -= view_history[v][slot][c];
      view_history[v][slot][c] = 0;
    end
  endfunction

  // One cycle of the collector model
  task automatic collector_step(bit check_windows);
    @(negedge clk);
    cycle++;

    // Deliver the charge of the grant seen one cycle before
    for (int p = 0; p < Ports; p++) begin
      charge_valid[p] = 0;
      if (pending_charge[p] >= 0) begin
        charge_valid[p]   = 1;
        charge_cycles[p]  = 5'(core_charge[p]);
        pending_charge[p] = -1;
      end
    end

    // Take each grant into a collector unit
    for (int p = 0; p < Ports; p++) begin
      if (grant_valid[p]) begin
        int g = grant_slot[p];
        if (!standin) check_grant(p);
        else if (!req_seen[p][g]) fail($sformatf("stand-in granted warp %0d that did not request", g));
        if (collectors_busy(p) >= Collectors)
          fail($sformatf("port %0d granted warp %0d with no collector unit free", p, g));
        core_charge[p] = (charge_mode == 0) ? scc_cycles() : charge_mode;
        pending_charge[p] = g;
        collector_warp[p].push_back(g);
        collector_cycles[p].push_back(core_charge[p]);
        collector_latched[p].push_back(cycle + latency[g]);
        next_port[g] = stopping ? -1 : 1 - p;
        ready_in[g] = latency[g];
        wait_now[p][g] = 0;
        if (measuring) account_view(p, ctx_of(g), core_charge[p]);
      end
    end

    // Feed each pipe from the oldest collector unit with its sources latched
    for (int p = 0; p < Ports; p++) begin
      if (pipe_left[p] == 0) begin
        for (int i = 0; i < collector_warp[p].size(); i++) begin
          if (collector_latched[p][i] <= cycle) begin
            pipe_left[p] = collector_cycles[p][i];
            collector_warp[p].delete(i);
            collector_cycles[p].delete(i);
            collector_latched[p].delete(i);
            break;
          end
        end
      end
      feed_valid[p] = pipe_left[p] > 0;
      feed_ready[p] = 1;
      if (pipe_left[p] > 0) begin
        pipe_left[p]--;
        if (measuring) fed[p]++;
      end
    end

    // Present the requests and the collector space for the next decision
    for (int p = 0; p < Ports; p++) begin
      logic [Warps-1:0] r = '0;
      for (int w = 0; w < Warps; w++) r[w] = (next_port[w] == p && ready_in[w] == 0);
      req[p] = r;
      port_ready[p] = collectors_busy(p) < Collectors;
      req_seen[p] = port_ready[p] ? r : '0;
      ready_seen[p] = port_ready[p];
    end
    for (int w = 0; w < Warps; w++) if (ready_in[w] > 0) ready_in[w]--;

    // Decide for the stand-in, round robin over the warps
    for (int p = 0; p < Ports; p++) begin
      standin_grant_valid[p] = 0;
      if (standin && port_ready[p]) begin
        for (int k = 1; k <= Warps; k++) begin
          int w = (standin_last[p] + k) % Warps;
          if (req[p][w]) begin
            standin_grant_valid[p] = 1;
            standin_grant_slot[p] = `CEU_SLOT_W'(w);
            standin_last[p] = w;
            break;
          end
        end
      end
    end

    // Track the longest wait with the port ready
    if (!standin) begin
      for (int p = 0; p < Ports; p++)
      for (int w = 0; w < Warps; w++) begin
        if (req[p][w] && port_ready[p]) begin
          wait_now[p][w]++;
          if (wait_now[p][w] > wait_max) wait_max = wait_now[p][w];
          if (wait_now[p][w] == wait_bound(ctx_of(w)) + 1)
            fail($sformatf("warp %0d waited over %0d cycles on port %0d", w, wait_bound(ctx_of(w)),
                           p));
        end else if (!req[p][w]) wait_now[p][w] = 0;
      end
    end

    // Shares over every window of the span once it is full
    if (measuring) begin
      span_index++;
      if (check_windows && span_index >= Window) begin
        for (int v = 0; v < Views; v++) check_view(v);
        phase_windows++;
      end
      slide_views();
    end
  endtask

  // Stop every warp, then let the collectors drain and the charges land
  task automatic stop_warps();
    stopping = 1;
    for (int w = 0; w < Warps; w++) next_port[w] = -1;
    while (!model_empty()) collector_step(0);
    repeat (2) collector_step(0);
    stopping = 0;
  endtask

  // Reset the arbiters or leave them idle for a random gap, then start
  // every warp at a random cycle
  task automatic start_phase(int phase, bit force_reset, int warps_of[Ctxs], output bit was_reset);
    int first = 0;
    stop_warps();

    was_reset = force_reset || $urandom_range(0, 1) == 1;
    if (was_reset) begin
      rst_n = 0;
      repeat (2) collector_step(0);
      rst_n = 1;
      for (int p = 0; p < Ports; p++)
      for (int w = 0; w < Warps; w++) last_grant[p][w] = w - 1000000;
    end
    repeat ($urandom_range(0, GapMax)) collector_step(0);

    // Give each warp its latency, its first port and its start
    for (int c = 0; c < Ctxs; c++) begin
      for (int w = first; w < first + warps_of[c]; w++) begin
        latency[w]   = $urandom_range(ready_min, ready_max);
        next_port[w] = $urandom_range(0, 1);
        ready_in[w]  = $urandom_range(0, StartSpread);
      end
      first += warps_of[c];
    end
  endtask

  // Place the warps of each context in consecutive slots
  function automatic void place_warps(int warps_of[Ctxs]);
    int first = 0;
    ctx_live = '0;
    for (int c = 0; c < Ctxs; c++) begin
      for (int w = first; w < first + warps_of[c]; w++)
        warp_ctx[w*`CEU_CTX_W+:`CEU_CTX_W] = `CEU_CTX_W'(c);
      if (warps_of[c] > 0) ctx_live[c] = 1'b1;
      first += warps_of[c];
    end
  endfunction

  // Each context alone must be charged at least 90% of both ports
  task automatic check_solo(string name, int warps_of[Ctxs]);
    bit unused;
    for (int c = 0; c < Ctxs; c++) begin
      if (warps_of[c] == 0) continue;
      // Keep the slots of the shared run with only context c live
      stop_warps();
      place_warps(warps_of);
      ctx_live = 4'(1) << c;
      start_phase(0, 1, warps_of, unused);
      for (int w = 0; w < Warps; w++) if (ctx_of(w) != c) next_port[w] = -1;
      measuring = 0;
      clear_span();
      repeat (PhaseWarmup) collector_step(0);
      measuring = 1;
      repeat (Window) collector_step(0);
      measuring = 0;
      for (int p = 0; p < Ports; p++) begin
        real share = real'(span_charged[p][c]) / real'(Window);
        $display("tb_ceu_arbiter: %s: context %0d alone charged %.4f of port %0d", name, c, share, p);
        if (share < SoloBusy)
          fail($sformatf("%s: context %0d alone fills %.4f of port %0d, below %.2f", name, c, share,
                         p, SoloBusy));
        grants_checked++;
      end
    end
    place_warps(warps_of);
  endtask

  // Many start phases of one traffic shape, on the arbiters or the stand-in
  task automatic run_phases(string name, int phases, int weights[Ctxs], int warps_of[Ctxs],
                            int charge, bit check_shares, bit check_busy, int span);
    int failed_phases = 0;
    string failed_list = "";
    real busy_min[Ports];
    real busy_sum[Ports];
    real worst_all[Views];
    charge_mode = charge;
    for (int c = 0; c < Ctxs; c++) begin
      cfg_weight[8*c+:8] = 8'(weights[c]);
      live_weight[c] = (warps_of[c] == 0) ? 0 : (weights[c] == 0 ? 1 : weights[c]);
    end
    for (int p = 0; p < Ports; p++) begin
      busy_min[p] = 1.0;
      busy_sum[p] = 0.0;
      standin_last[p] = Warps - 1;
    end
    for (int v = 0; v < Views; v++) worst_all[v] = 0.0;
    wait_max = 0;
    $display("tb_ceu_arbiter: %s: %s, weights %0d:%0d:%0d:%0d, warps %0d/%0d/%0d/%0d, %0d phases, latency %0d..%0d",
             name, standin ? "round-robin stand-in" : "arbiter", weights[0], weights[1], weights[2],
             weights[3], warps_of[0], warps_of[1], warps_of[2], warps_of[3], phases, ready_min,
             ready_max);
    place_warps(warps_of);

    for (int phase = 0; phase < phases; phase++) begin
      bit was_reset;
      bit phase_bad = 0;
      real busy[Ports];
      string line;
      start_phase(phase, phase == 0, warps_of, was_reset);
      measuring = 0;
      clear_span();
      repeat (PhaseWarmup) collector_step(0);
      measuring = 1;
      repeat (span) collector_step(check_shares);
      measuring = 0;

      for (int p = 0; p < Ports; p++) begin
        busy[p] = real'(fed[p]) / real'(span);
        if (busy[p] < busy_min[p]) busy_min[p] = busy[p];
        busy_sum[p] += busy[p];
      end
      line = $sformatf("%s: phase %0d (%s): busy %.4f %.4f", name, phase,
                       was_reset ? "reset" : "gap", busy[0], busy[1]);
      if (check_shares) begin
        windows_total += phase_windows;
        for (int v = 0; v < Views; v++) begin
          line = {line, $sformatf(", %s worst %.2f%%", view_name[v], 100.0 * phase_worst[v])};
          if (phase_worst[v] > worst_all[v]) worst_all[v] = phase_worst[v];
        end
        for (int v = 0; v < Views; v++) begin
          if (bad_windows[v] == 0) continue;
          phase_bad = 1;
          line = {line, $sformatf("; %s: %0d of %0d windows outside", view_name[v], bad_windows[v],
                                  phase_windows)};
          if (phase_worst_ctx[v] >= 0 && phase_worst[v] > Tolerance)
            line = {line, $sformatf(", context %0d at %.4f against %.4f", phase_worst_ctx[v],
                                    phase_worst_share[v], phase_worst_want[v])};
          if (band_worst_ctx[v] >= 0 && band_worst[v] > band_cycles[v][band_worst_ctx[v]])
            line = {line, $sformatf(", context %0d off its share by %.1f cycles, band %0d",
                                    band_worst_ctx[v], band_worst[v],
                                    band_cycles[v][band_worst_ctx[v]])};
        end
        for (int v = 0; v < Views; v++) begin
          longint total = 0;
          for (int c = 0; c < Ctxs; c++) total += span_charged[v][c];
          if (phase_bad && total > 0)
            line = {line, $sformatf("; %s span shares %.4f %.4f %.4f %.4f", view_name[v],
                                    real'(span_charged[v][0]) / total, real'(span_charged[v][1]) / total,
                                    real'(span_charged[v][2]) / total, real'(span_charged[v][3]) / total)};
        end
      end
      if (check_busy) begin
        for (int p = 0; p < Ports; p++) if (busy[p] < BusyTarget) phase_bad = 1;
        grants_checked++;
      end
      if (phase_bad) begin
        failed_phases++;
        failed_list = {failed_list, $sformatf(" %0d", phase)};
        errors++;
        line = {line, " FAIL"};
      end
      $display("tb_ceu_arbiter: %s", line);
    end

    $display("tb_ceu_arbiter: %s: busy lowest %.4f %.4f, mean %.4f %.4f", name, busy_min[0],
             busy_min[1], busy_sum[0] / phases, busy_sum[1] / phases);
    if (check_shares)
      $display("tb_ceu_arbiter: %s: worst share error %.2f%% fpu, %.2f%% int, %.2f%% both", name,
               100.0 * worst_all[0], 100.0 * worst_all[1], 100.0 * worst_all[2]);
    if (!standin) $display("tb_ceu_arbiter: %s: longest wait %0d cycles", name, wait_max);
    $display("tb_ceu_arbiter: %s: %0d of %0d phases failed%s", name, failed_phases, phases,
             failed_phases == 0 ? "" : {":", failed_list});
    if (failed_phases != 0) $error("%s: %0d of %0d phases failed", name, failed_phases, phases);
  endtask

  // Both pipes busy, first under the stand-in to show that the model can
  // reach the target at all, then under the arbiters
  task automatic run_busy(string name, int phases, int weights[Ctxs]);
    int warps_of[Ctxs] = '{4, 4, 4, 4};
    int errors_before = errors;
    standin = 1;
    run_phases({name, "_standin"}, phases / 8, weights, warps_of, 0, 0, 1, Window);
    standin = 0;
    if (errors != errors_before)
      $display("tb_ceu_arbiter: %s: the model misses the busy target under round robin", name);
    run_phases(name, phases, weights, warps_of, 0, 0, 1, Window);
  endtask

  // Many phases of saturating contexts, each port and both checked
  task automatic run_shares(string name, int phases, int weights[Ctxs], int warps_of[Ctxs],
                            int charge, int band[Ctxs]);
    for (int c = 0; c < Ctxs; c++) begin
      for (int p = 0; p < Ports; p++) band_cycles[p][c] = band[c];
      band_cycles[Ports][c] = Ports * band[c];
    end
    charge_mode = charge;
    check_solo(name, warps_of);
    run_phases(name, phases, weights, warps_of, charge, 1, 0, Window + 1500);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  string seed_name;
  string test_name;
  int unsigned seed_value;
  int weights[Ctxs];
  int phases;

  // Saturating, random, reset, two-port, pipe-queue and load-store runs
  task automatic run_weights();
    // Saturating contexts weighted 4:2:1:1
    weights = '{4, 2, 1, 1};
    run("saturate_4211", S_SATURATE, 60000, weights, 1, 1, 2000);

    // Saturating contexts with random weights, one of them 0
    weights = '{$urandom_range(1, 8), $urandom_range(1, 8), 0, $urandom_range(1, 8)};
    run("saturate_random_weights", S_SATURATE, 40000, weights, 1, 1, 2000);

    // Random requests and port_ready, random contexts with one context empty
    for (int w = 0; w < Warps; w++) warp_ctx[w*`CEU_CTX_W+:`CEU_CTX_W] = 2'($urandom_range(0, 2));
    ctx_live = 4'b0111;
    weights  = '{$urandom_range(0, 6), $urandom_range(0, 6), $urandom_range(0, 6), 3};
    run("random_requests", S_RANDOM, 60000, weights, 1, 0, 0);

    // Reset in mid-traffic, then a request in the first cycle after it
    for (int w = 0; w < Warps; w++) warp_ctx[w*`CEU_CTX_W+:`CEU_CTX_W] = 2'(w / 4);
    ctx_live = '1;
    weights  = '{4, 2, 1, 1};
    fork
      run("reset_under_traffic", S_SATURATE, 300, weights, 1, 0, 0);
      begin
        repeat (150) @(negedge clk);
        rst_n = 0;
        repeat (2) @(negedge clk);
        rst_n = 1;
        for (int w = 0; w < Warps; w++) last_grant[0][w] = w - 1000000;
      end
    join

    // Two ports, warps alternating FMA and IADD of four cycles each
    for (int w = 0; w < Warps; w++) begin
      next_port[w] = (w / 4 == 3) ? 1 : 0;
      ready_in[w]  = 0;
    end
    fixed_charge = 4;
    weights = '{4, 2, 1, 1};
    run("two_ports_fma_iadd", S_TWO_PORT, 60000, weights, 2, 1, 4000);

    // Two ports behind pipe queues, each warp alternating between them. A
    // context's warps are often all at the other port, and its share must
    // not go to the contexts that fill those gaps.
    return_gap = 2;
    queue_room = 2;
    run_pipes("pipes_1118", '{1, 1, 1, 8}, 1);
    run_pipes("pipes_8111", '{8, 1, 1, 1}, 1);
    run_pipes("pipes_1248", '{1, 2, 4, 8}, 1);
    run_pipes("pipes_4211", '{4, 2, 1, 1}, 1);
    // Random weights whose sum keeps a quantum of the smallest under 5% of
    // its share of a window
    run_pipes("pipes_random", '{$urandom_range(1, 4), $urandom_range(1, 4), $urandom_range(1, 4),
                                $urandom_range(1, 4)}, 1);

    // A weight-1 share of 255:1:1:1 is about 39 cycles of a window, which a
    // quantum of 16 cannot split within 5%, so it is checked over the run
    run_pipes("pipes_255111", '{255, 1, 1, 1}, 2);

    // SLM and SAMPLE heads beside global heads that wait on memory
    run_lsu("lsu_slm", 2'd1);
    run_lsu("lsu_sample", 2'd2);
  endtask

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "arb_default";
    seed_value = 32'h811C9DC5;
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_arbiter: seed %s (%0d)", seed_name, seed_value);

    for (int p = 0; p < Ports; p++) begin
      req[p] = '0;
      kind[p] = '0;
      port_ready[p] = 0;
      feed_valid[p] = 0;
      feed_ready[p] = 0;
      charge_valid[p] = 0;
      charge_cycles[p] = '0;
      pending_charge[p] = -1;
      for (int w = 0; w < Warps; w++) last_grant[p][w] = w - 1000;
    end
    for (int w = 0; w < Warps; w++) warp_ctx[w*`CEU_CTX_W+:`CEU_CTX_W] = 2'(w / 4);
    ctx_live = '1;
    cfg_weight = '0;
    cycle = 0;

    repeat (3) @(negedge clk);
    rst_n   = 1;

    if (!$value$plusargs("test=%s", test_name)) test_name = "weights";
    if (!$value$plusargs("PHASES=%d", phases)) phases = 200;
    if (!$value$plusargs("READY_MIN=%d", ready_min)) ready_min = 2;
    if (!$value$plusargs("READY_MAX=%d", ready_max)) ready_max = 6;
    if (ready_min < 2 || ready_max < ready_min)
      fail($sformatf("latency %0d..%0d: a warp needs at least 2 cycles to latch its sources", ready_min,
                     ready_max));

    if (test_name.substr(0, 6) == "weights") run_weights();
    else begin
      core_model = 1;
      standin = $test$plusargs("STANDIN");
      case (test_name)
        "phases_a": run_shares("phases_1118", phases, '{1, 1, 1, 8}, '{4, 4, 4, 4}, 4, '{0, 0, 0, 0});
        "phases_b": run_shares("phases_1248", phases, '{1, 2, 4, 8}, '{4, 4, 4, 4}, 4, '{0, 0, 0, 0});
        "phases_three":
        run_shares("phases_118", phases, '{1, 1, 8, 0}, '{6, 5, 5, 0}, 3, '{0, 0, 0, 0});
        // A weight-1 share of 255:1:1:1 is about 39 cycles of a window, under
        // three quanta, so those contexts are held to a band of cycles: one
        // quantum for the rounds that the window cuts at its two ends, and
        // the most that a context may run ahead in debt, one quantum and
        // three charges of 4 cycles still on their way
        "phases_255":
        run_shares("phases_255111", phases, '{255, 1, 1, 1}, '{4, 4, 4, 4}, 4, '{
                   0, WeightOneBand, WeightOneBand, WeightOneBand});
        // Half the phases, because a busy phase is decided by one span
        "busy_a": run_busy("busy_1118", phases / 2, '{1, 1, 1, 8});
        "busy_b": run_busy("busy_4211", phases / 2, '{4, 2, 1, 1});
        default: fail($sformatf("unknown test %s", test_name));
      endcase
    end

    $display("tb_ceu_arbiter: %0d passed, %0d failed", grants_checked + windows_total, errors);
    if (errors == 0) $display("tb_ceu_arbiter: PASS");
    else $display("tb_ceu_arbiter: FAIL with %0d errors", errors);
    if (errors != 0) $fatal(1, "arbiter testbench failed");
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
