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

  for (genvar p = 0; p < Ports; p++) begin : g_port
    ceu_arbiter #(
        .QUEUE_CYCLES(PipeQueueCycles)
    ) u_arb (
        .clk          (clk),
        .rst_n        (rst_n),
        .req          (req[p]),
        .hold         ('0),
        .kind         (kind[p]),
        .serial       ('0),
        .warp_ctx     (warp_ctx),
        .cfg_weight   (cfg_weight),
        .ctx_live     (ctx_live),
        .port_ready   (port_ready[p]),
        .feed_valid   (feed_valid[p]),
        .feed_ready   (feed_ready[p]),
        .skip_valid   (1'b0),
        .skip_cycles  (5'd0),
        .grant_valid  (grant_valid[p]),
        .grant_slot   (grant_slot[p]),
        .grant_ctx    (grant_ctx[p]),
        .charge_valid (charge_valid[p]),
        .charge_cycles(charge_cycles[p])
    );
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
  // Main sequence
  // ---------------------------------------------------------------------------
  string seed_name;
  int unsigned seed_value;
  int weights[Ctxs];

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
