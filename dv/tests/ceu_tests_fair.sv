// Arbitration fairness tests

class ceu_tests_fair extends ceu_test_lib;

  // Short loops with a divergent branch under random 50% guards. Guards p0 to p2 come from the
  // sign bits of r0 to r2, p3 holds the loop exit. `extra` more FFMA and IMAD in each iteration,
  // under no guard and independent of each other, let four warps keep both pipes busy. Their
  // destinations rotate over r32 to r47, which needs six register blocks.
  static function ceu_prog loop_program(ceu_env env, int unroll, int iterations, int extra = 0);
    ceu_prog prog = env.new_program();
    int loop_at;
    int if_at;
    int else_at;
    logic [31:0] body;
    for (int p = 0; p < 3; p++)
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, p, p, 0, `CEU_CMP_LT)));
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < unroll; i++) begin
      void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FFMA, 8 + i % 4, 4, 5, 6), i % 3, 0)));
      void'(prog.add(
          ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IMAD, 16 + i % 4, 4, 5, 7), (i + 1) % 3, 0)
      ));
    end

    // Fill the pipes
    for (int i = 0; i < extra; i++) begin
      void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 32 + i % 8, 4, 5, 6)));
      void'(prog.add(ceu_prog::alu(`CEU_OP_IMAD, 40 + i % 8, 4, 5, 7)));
    end

    // Divergent branch on p2, with guards inside both arms
    if_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_IF), 2, 0));
    void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FFMA, 12, 4, 5, 6), 0, 0)));
    void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IMAD, 20, 4, 5, 7), 1, 0)));
    prog.set_target(if_at, prog.here());
    else_at = prog.add(ceu_prog::ctrl(`CEU_OP_ELSE));
    void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FFMA, 13, 4, 5, 6), 1, 0)));
    void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IMAD, 21, 4, 5, 7), 0, 0)));
    prog.set_target(else_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF)));

    // Count the iteration and leave after the last
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  // Loops of FFMA under guard p0, which a zero r0 leaves empty
  static function ceu_prog empty_program(ceu_env env, int unroll, int iterations);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 0, 0, 0, `CEU_CMP_LT)));
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < unroll; i++)
    void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FFMA, 8 + i % 8, 4, 5, 6), 0, 0)));
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  // Set the sign bits of r0 to r3 in every channel, so that guards p0 to p2 are full
  static function void full_guards(ceu_warp_packet p);
    for (int r = 0; r < 4; r++)
    for (int c = 0; c < `CEU_CHANNELS; c++) p.payload[r][c] = 32'h8000_0000;
  endfunction

  // Wait bound of a ready warp of context c on one port, in cycles with the port ready, from the
  // arbiter rules: WARPS * (3 + (R + 1) * (3 * (T - Q) + 1 + floor(T / 2))) with quantum
  // Q = 16 * weight, T the sum of the quanta, R = 1 + floor(3 * (K - 1) / Q) and K = 31 the
  // largest charge
  static function int wait_bound(int weights[4], int c);
    int others = 0;
    int quantum = 16 * ((weights[c] == 0) ? 1 : weights[c]);
    int quanta = 1 + (3 * (31 - 1)) / quantum;
    foreach (weights[d]) if (d != c) others += 16 * ((weights[d] == 0) ? 1 : weights[d]);
    return `CEU_WARPS * (3 + (quanta + 1) * (3 * others + 1 + (others + quantum) / 2));
  endfunction

  // Print the longest wait of every context at every arbiter, and check those of context c
  static function void check_waits(string label, int weights[4], int c);
    int bound = wait_bound(weights, c);
    int worst = 0;
    ceu_obs::check(ceu_arb_obs::max_wait.size() == 4, $sformatf(
                   "%s: wait monitor bound to %0d arbiters, expected 4", label,
                   ceu_arb_obs::max_wait.size()));
    foreach (ceu_arb_obs::max_wait[name]) begin
      $display(
          "%s: %s: grants per context %0d %0d %0d %0d, longest wait %0d %0d %0d %0d cycles with the port ready (%0d %0d %0d %0d in all)",
          label, name, ceu_arb_obs::grants[name][0], ceu_arb_obs::grants[name][1],
          ceu_arb_obs::grants[name][2], ceu_arb_obs::grants[name][3],
          ceu_arb_obs::max_wait[name][0], ceu_arb_obs::max_wait[name][1],
          ceu_arb_obs::max_wait[name][2], ceu_arb_obs::max_wait[name][3],
          ceu_arb_obs::max_wait_raw[name][0], ceu_arb_obs::max_wait_raw[name][1],
          ceu_arb_obs::max_wait_raw[name][2], ceu_arb_obs::max_wait_raw[name][3]);
      if (ceu_arb_obs::max_wait[name][c] > worst) worst = ceu_arb_obs::max_wait[name][c];
    end
    $display("%s: context %0d (weight %0d) waited at most %0d cycles with the port ready, bound %0d",
             label, c, weights[c], worst, bound);
    ceu_obs::check(worst <= bound, $sformatf(
                   "%s: context %0d waited %0d cycles, above its bound of %0d", label, c, worst,
                   bound));
  endfunction

  // Print, per arbiter, the share of the cycles in which each context had a ready warp
  static function void print_readiness(string label, longint unsigned cycles);
    foreach (ceu_arb_obs::ready_cycles[name]) begin
      if (ceu_arb_obs::grants[name][0] + ceu_arb_obs::grants[name][1] + ceu_arb_obs::grants[name][2] +
          ceu_arb_obs::grants[name][3] == 0)
        continue;
      $display("%s: %s: cycles with a ready warp and the port ready, per context %.1f%% %.1f%% %.1f%% %.1f%% of %0d",
               label, name, 100.0 * ceu_arb_obs::ready_cycles[name][0] / cycles,
               100.0 * ceu_arb_obs::ready_cycles[name][1] / cycles,
               100.0 * ceu_arb_obs::ready_cycles[name][2] / cycles,
               100.0 * ceu_arb_obs::ready_cycles[name][3] / cycles, cycles);
      $display("%s: %s: cycles with a ready warp passed over for another context, per context %.1f%% %.1f%% %.1f%% %.1f%%", label,
               name, 100.0 * ceu_arb_obs::passed_cycles[name][0] / cycles,
               100.0 * ceu_arb_obs::passed_cycles[name][1] / cycles,
               100.0 * ceu_arb_obs::passed_cycles[name][2] / cycles,
               100.0 * ceu_arb_obs::passed_cycles[name][3] / cycles);
    end
  endfunction

  // Run until every warp is launched, keep the retirements until the first warp ends
  static task saturate(ceu_env env, int warps, string label, output longint unsigned first,
                       output longint unsigned last);
    wait (env.scoreboard.launches == warps || ceu_obs::errors > 0);
    env.scoreboard.history = {};
    env.scoreboard.keep_history = 1;
    first = ceu_obs::cycle;
    foreach (ceu_arb_obs::ready_cycles[name, c]) begin
      ceu_arb_obs::ready_cycles[name][c]  = 0;
      ceu_arb_obs::passed_cycles[name][c] = 0;
    end
    wait (env.scoreboard.done_beats > 0 || ceu_obs::errors > 0);
    last = ceu_obs::cycle;
    env.scoreboard.keep_history = 0;
    $display("%s: saturation from cycle %0d to %0d", label, first, last);
    print_readiness(label, last - first);
  endtask

  // Context 1 must be charged at least its weight share of the FPU cycles charged to contexts 0
  // and 1 (1 of 5) in every window, less 5% of that share. Context 0 gets less than its weight
  // share whenever its empty instructions cannot fill the port, so its side is not checked.
  static function void check_low_share(ceu_retire_t history[$], longint unsigned first,
                                       longint unsigned last, int window, string label);
    int span = int'(last - first);
    int charged[2][];
    int sums[2] = '{0, 0};
    int totals[2] = '{0, 0};
    real lowest = 1.0;
    int lowest_start = 0;
    int failing = 0;
    ceu_obs::check(span >= window, $sformatf("%s: saturation lasted %0d cycles, shorter than %0d",
                                             label, span, window));
    if (span < window) return;
    foreach (charged[c]) charged[c] = new[span];
    foreach (charged[c, i]) charged[c][i] = 0;
    foreach (history[i]) begin
      ceu_retire_t ev = history[i];
      if (ceu_tests_system::issue_port(ev.port) != 0 || ev.ctx > 1) continue;
      if (ev.cycle < first || ev.cycle >= last) continue;
      charged[ev.ctx][ev.cycle-first] += ceu_tests_system::charged_cycles(ev, `CEU_MODE_BCC);
    end
    foreach (charged[c, i]) totals[c] += charged[c][i];
    $display("%s: FPU port cycles charged in %0d cycles, context 0 %0d, context 1 %0d", label, span,
             totals[0], totals[1]);
    for (int i = 0; i < window; i++) foreach (sums[c]) sums[c] += charged[c][i];
    for (int start = 0; start + window <= span; start++) begin
      real share = (sums[0] + sums[1] == 0) ? 0.0 : real'(sums[1]) / real'(sums[0] + sums[1]);
      if (share < lowest) begin
        lowest = share;
        lowest_start = start;
      end
      if (share < 0.95 * 0.2) failing++;
      if (start + window < span) foreach (sums[c]) sums[c] += charged[c][start+window] - charged[c][start];
    end
    $display(
        "%s: FPU port, %0d windows of %0d cycles, lowest share of context 1 %.4f at cycle %0d against 0.2000, %0d windows below 0.1900",
        label, span - window + 1, window, lowest, first + lowest_start, failing);
    ceu_obs::check(failing == 0, $sformatf(
                   "%s: context 1 below 95%% of its weight share in %0d windows, lowest %.4f", label,
                   failing, lowest));
  endfunction

  // ------------------------------------------------------------------
  // drr-loops: four contexts at 4:2:1:1 running short divergent loops
  // ------------------------------------------------------------------
  static task drr_loops(ceu_env env);
    int weights[4] = '{4, 2, 1, 1};
    ceu_prog prog;
    longint unsigned first;
    longint unsigned last;
    int iterations;
    int unroll;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 320;
    if (!$value$plusargs("UNROLL=%d", unroll)) unroll = 4;
    prog = loop_program(env, unroll, iterations);
    $display("drr-loops: loop of %0d FFMA and %0d IMAD, an IF/ELSE of two each, %0d iterations",
             unroll, unroll, iterations);
    setup(env, 4, weights);
    set_mode(env, `CEU_MODE_SCC);

    // With +SOLO only context 0 runs, to show what four warps of the program can issue alone
    if ($test$plusargs("SOLO")) begin
      int charged[2] = '{0, 0};
      for (int w = 0; w < 4; w++) env.send(arith_packet(env, 0, prog.base, 16'hFFFF, 4, 8));
      saturate(env, 4, "drr-loops", first, last);
      foreach (env.scoreboard.history[i]) begin
        ceu_retire_t ev = env.scoreboard.history[i];
        int port = ceu_tests_system::issue_port(ev.port);
        if (port inside {0, 1}) charged[port] += ceu_tests_system::charged_cycles(ev, `CEU_MODE_SCC);
      end
      $display("drr-loops: context 0 alone, cycles charged in %0d cycles: FPU %0d (%.1f%%), INT %0d (%.1f%%)",
               last - first, charged[0], 100.0 * charged[0] / (last - first), charged[1],
               100.0 * charged[1] / (last - first));
      env.wait_done();
      return;
    end
    for (int w = 0; w < 16; w++) env.send(arith_packet(env, w % 4, prog.base, 16'hFFFF, 4, 8));
    saturate(env, 16, "drr-loops", first, last);
    ceu_tests_system::check_fairness(env.scoreboard.history, first, last, weights, 10000, 3'b011,
                                     "drr-loops", 1);
    ceu_tests_system::check_fairness(env.scoreboard.history, first, last, weights, 10000, 3'b011, "drr-loops", 0,
                   `CEU_MODE_SCC, 0);
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // drr-empty: empty instructions under BCC against a weight-1 context
  // ------------------------------------------------------------------
  static task drr_empty(ceu_env env);
    int weights[4] = '{4, 1, 1, 1};
    ceu_prog empty;
    ceu_prog busy;
    longint unsigned first;
    longint unsigned last;
    int iterations;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 110;
    empty = empty_program(env, 64, iterations);
    busy = busy_program(env, 32, 4 * iterations);
    setup(env, 2, weights);
    set_mode(env, `CEU_MODE_BCC);
    $display("drr-empty: context 0 (weight 4) runs empty FFMA on 12 warps, context 1 (weight 1) full FFMA and IMAD on 4");
    ceu_arb_obs::clear();
    for (int w = 0; w < 16; w++) begin
      ceu_warp_packet p;
      if (w % 4 == 3) begin
        p = arith_packet(env, 1, busy.base, 16'hFFFF, 4, 8);
        full_guards(p);
      end else begin
        p = arith_packet(env, 0, empty.base, 16'hFFFF, 4, 8);
        for (int c = 0; c < `CEU_CHANNELS; c++) p.payload[0][c] = 0;
      end
      env.send(p);
    end
    saturate(env, 16, "drr-empty", first, last);
    check_waits("drr-empty", weights, 1);

    check_low_share(env.scoreboard.history, first, last, 10000, "drr-empty");
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // drr-late: context 1 idle, then saturating from mid-run
  // ------------------------------------------------------------------
  static task drr_late(ceu_env env);
    int weights[4] = '{4, 2, 1, 1};
    ceu_prog prog;
    longint unsigned first;
    longint unsigned last;
    longint unsigned joined[2] = '{0, 0};
    int iterations;
    int delay;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 60;
    if (!$value$plusargs("LATE=%d", delay)) delay = 15000;
    prog = busy_program(env, 32, iterations);
    setup(env, 4, weights);
    set_mode(env, `CEU_MODE_SCC);
    for (int w = 0; w < 16; w++) begin
      ceu_warp_packet p;
      if (w % 4 == 1) continue;
      p = arith_packet(env, w % 4, prog.base, 16'hFFFF, 4, 8);
      full_guards(p);
      env.send(p);
    end
    wait (env.scoreboard.launches == 12 || ceu_obs::errors > 0);
    env.scoreboard.history = {};
    env.scoreboard.keep_history = 1;
    repeat (delay) @(posedge env.ctl_vif.clk);
    $display("[%0d] drr-late: context 1 starts its four warps", ceu_obs::cycle);
    for (int w = 0; w < 4; w++) begin
      ceu_warp_packet p = arith_packet(env, 1, prog.base, 16'hFFFF, 4, 8);
      full_guards(p);
      env.send(p);
    end
    wait (env.scoreboard.done_beats > 0 || ceu_obs::errors > 0);
    last = ceu_obs::cycle;
    env.scoreboard.keep_history = 0;

    // Check each port from the first grant of context 1 there, seen at its retirement
    foreach (env.scoreboard.history[i]) begin
      ceu_retire_t ev = env.scoreboard.history[i];
      int port = ceu_tests_system::issue_port(ev.port);
      if (ev.ctx == 1 && port inside {0, 1} && joined[port] == 0) joined[port] = ev.cycle;
    end
    for (int port = 0; port < 2; port++) begin
      ceu_obs::check(joined[port] != 0, $sformatf("drr-late: context 1 never issued on port %0d",
                                                  port));
      if (joined[port] == 0) continue;
      $display("drr-late: %s port, context 1 first retired at cycle %0d, saturation ends at %0d",
               port ? "INT" : "FPU", joined[port], last);
      ceu_tests_system::check_fairness(env.scoreboard.history, joined[port], last, weights, 10000,
                                       3'(1 << port), "drr-late", 1);
    end
    env.wait_done();
  endtask

  // Give a warp the payload of another on a new program, so that a run alone and the shared run
  // see the same guards
  static function ceu_warp_packet same_warp(ceu_env env, ceu_warp_packet from, logic [31:0] pc);
    ceu_warp_packet p = env.packet(from.ctx, pc, from.mask, from.blocks, 0);
    p.payload = from.payload;
    return p;
  endfunction

  // Send the warps, and keep the retirements from the cycle in which the last is launched until
  // the first completion beat. The readiness counts of the arbiters start with the span, and
  // their grant counts are copied at its start.
  static task run_span(ceu_env env, ceu_warp_packet packets[$], string label,
                       output longint unsigned first, output longint unsigned last,
                       output longint unsigned grants_before[string][4]);
    longint unsigned launched;
    longint unsigned ended;
    int errors;

    // Stop early only on an error of this span, so that one failed check leaves the rest to run
    launched = env.scoreboard.launches;
    ended = env.scoreboard.done_beats;
    errors = ceu_obs::errors;
    foreach (packets[i]) env.send(packets[i]);
    wait (env.scoreboard.launches == launched + packets.size() || ceu_obs::errors > errors);
    env.scoreboard.history = {};
    env.scoreboard.keep_history = 1;
    first = ceu_obs::cycle;
    grants_before = ceu_arb_obs::grants;
    foreach (ceu_arb_obs::ready_cycles[name, c]) begin
      ceu_arb_obs::ready_cycles[name][c]  = 0;
      ceu_arb_obs::passed_cycles[name][c] = 0;
    end
    wait (env.scoreboard.done_beats > ended || ceu_obs::errors > errors);
    last = ceu_obs::cycle;
    env.scoreboard.keep_history = 0;
    $display("[%0d] %s: %0d warps launched at cycle %0d, first completion at %0d", ceu_obs::cycle,
             label, packets.size(), first, last);
  endtask

  // Sum the cycles charged to context ctx on the FPU and INT ports in the span, under SCC
  static function void charged_by_port(ceu_retire_t history[$], longint unsigned first,
                                       longint unsigned last, int ctx,
                                       output longint unsigned charged[2]);
    charged = '{0, 0};
    foreach (history[i]) begin
      ceu_retire_t ev = history[i];
      int port = ceu_tests_system::issue_port(ev.port);
      if (ev.ctx != ctx || !(port inside {0, 1})) continue;
      if (ev.cycle < first || ev.cycle >= last) continue;
      charged[port] += ceu_tests_system::charged_cycles(ev, `CEU_MODE_SCC);
    end
  endfunction

  // Run the warps of one context alone and return the part of each ALU port that they fill:
  // the cycles charged to them over the cycles of the span
  static task run_alone(ceu_env env, ceu_warp_packet packets[$], string label,
                        output real fill[2]);
    longint unsigned first;
    longint unsigned last;
    longint unsigned grants_before[string][4];
    longint unsigned charged[2];
    int ctx = packets[0].ctx;
    $display("[%0d] %s: context %0d runs %0d warps alone", ceu_obs::cycle, label, ctx,
             packets.size());
    run_span(env, packets, label, first, last, grants_before);
    charged_by_port(env.scoreboard.history, first, last, ctx, charged);
    foreach (fill[port]) fill[port] = (last > first) ? real'(charged[port]) / real'(last - first) : 0.0;
    $display("%s: context %0d alone, cycles charged in %0d cycles: FPU %0d (%.1f%%), INT %0d (%.1f%%)",
             label, ctx, last - first, charged[0], 100.0 * fill[0], charged[1], 100.0 * fill[1]);
    env.wait_done();
  endtask

  // Print, for every arbiter that granted in the span, the cycles in which a context had a ready
  // warp with the port ready and the grant a cycle later went to another context
  static function void print_passed(string label, longint unsigned grants_before[string][4],
                                    int ctx);
    foreach (ceu_arb_obs::passed_cycles[name]) begin
      longint unsigned granted[4];
      foreach (granted[c])
        granted[c] = ceu_arb_obs::grants[name][c] -
            (grants_before.exists(name) ? grants_before[name][c] : 0);
      if (granted[0] + granted[1] + granted[2] + granted[3] == 0) continue;
      $display(
          "%s: %s: grants per context %0d %0d %0d %0d, context %0d ready with the port ready in %0d cycles, passed over for another context in %0d",
          label, name, granted[0], granted[1], granted[2], granted[3], ctx,
          ceu_arb_obs::ready_cycles[name][ctx], ceu_arb_obs::passed_cycles[name][ctx]);
    end
  endfunction

  // ------------------------------------------------------------------
  // drr-loops-full: divergent loops that saturate both pipes, at 4:2:1:1
  // ------------------------------------------------------------------
  static task drr_loops_full(ceu_env env);
    int weights[4] = '{4, 2, 1, 1};
    ceu_prog solo;
    ceu_prog shared;
    ceu_warp_packet warps[$];
    ceu_warp_packet packets[$];
    longint unsigned first;
    longint unsigned last;
    longint unsigned grants_before[string][4];
    real fill[2];
    real least_fill = 0.90;
    int iterations;
    int solo_iterations;
    int extra;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 28;
    if (!$value$plusargs("SOLO_ITERATIONS=%d", solo_iterations)) solo_iterations = 12;
    if (!$value$plusargs("EXTRA=%d", extra)) extra = 64;
    solo = loop_program(env, 4, solo_iterations, extra);
    shared = loop_program(env, 4, iterations, extra);
    $display(
        "drr-loops-full: loop of 4 FFMA and 4 IMAD under guards, %0d FFMA and %0d IMAD without, an IF/ELSE of two each, %0d iterations alone, %0d shared",
        extra, extra, solo_iterations, iterations);
    setup(env, 4, weights);
    set_mode(env, `CEU_MODE_SCC);
    for (int w = 0; w < 16; w++) warps.push_back(arith_packet(env, w % 4, shared.base, 16'hFFFF, 6, 8));

    // Run each context alone, and require both pipes at least 90% busy
    for (int c = 0; c < 4; c++) begin
      packets = {};
      foreach (warps[w]) if (warps[w].ctx == c) packets.push_back(same_warp(env, warps[w], solo.base));
      run_alone(env, packets, "drr-loops-full", fill);
      foreach (fill[port])
      ceu_obs::check(fill[port] >= least_fill, $sformatf(
                     "drr-loops-full: context %0d alone fills %.1f%% of the %s port, below %.0f%%",
                     c, 100.0 * fill[port], port ? "INT" : "FPU", 100.0 * least_fill));
    end

    // Run the four together and check every window
    $display("[%0d] drr-loops-full: the four contexts run together", ceu_obs::cycle);
    run_span(env, warps, "drr-loops-full", first, last, grants_before);
    ceu_tests_system::check_fairness(env.scoreboard.history, first, last, weights, 10000, 3'b011,
                                     "drr-loops-full", 1);
    ceu_tests_system::check_fairness(env.scoreboard.history, first, last, weights, 10000, 3'b011,
                                     "drr-loops-full", 0, `CEU_MODE_SCC, 0);
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // drr-latency: a weight-4 context that cannot fill its share, against three that can
  // ------------------------------------------------------------------
  static task drr_latency(ceu_env env);
    int weights[4] = '{4, 2, 1, 1};
    string names[2] = '{"FPU", "INT"};
    ceu_prog loops_solo;
    ceu_prog loops;
    ceu_prog busy;
    ceu_warp_packet warps[$];
    ceu_warp_packet packets[$];
    longint unsigned first;
    longint unsigned last;
    longint unsigned grants_before[string][4];
    longint unsigned charged[4][2];
    real solo_fill[2];
    int iterations;
    int solo_iterations;
    int busy_iterations;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 320;
    if (!$value$plusargs("SOLO_ITERATIONS=%d", solo_iterations)) solo_iterations = 80;
    if (!$value$plusargs("BUSY_ITERATIONS=%d", busy_iterations)) busy_iterations = 60;
    loops_solo = loop_program(env, 4, solo_iterations);
    loops = loop_program(env, 4, iterations);
    busy = busy_program(env, 32, busy_iterations);
    $display(
        "drr-latency: context 0 runs the loop of drr-loops (%0d iterations, %0d alone), contexts 1 to 3 the loop of drr (%0d iterations)",
        iterations, solo_iterations, busy_iterations);
    setup(env, 4, weights);
    set_mode(env, `CEU_MODE_SCC);
    for (int w = 0; w < 16; w++) begin
      ceu_warp_packet p = arith_packet(env, w % 4, (w % 4 == 0) ? loops.base : busy.base, 16'hFFFF,
                                       4, 8);
      if (w % 4 != 0) full_guards(p);
      warps.push_back(p);
    end

    // Measure what context 0 fills alone
    foreach (warps[w]) if (warps[w].ctx == 0) packets.push_back(same_warp(env, warps[w], loops_solo.base));
    run_alone(env, packets, "drr-latency", solo_fill);

    // Run the four together
    $display("[%0d] drr-latency: the four contexts run together", ceu_obs::cycle);
    run_span(env, warps, "drr-latency", first, last, grants_before);
    ceu_tests_system::check_fairness(env.scoreboard.history, first, last, weights, 10000, 3'b011,
                                     "drr-latency", 1, `CEU_MODE_SCC, 1, 4'b1110);
    for (int c = 0; c < 4; c++) charged_by_port(env.scoreboard.history, first, last, c, charged[c]);
    for (int port = 0; port < 2; port++) begin
      longint unsigned total = charged[0][port] + charged[1][port] + charged[2][port] +
          charged[3][port];
      ceu_obs::check(charged[1][port] + charged[2][port] + charged[3][port] > 0, $sformatf(
                     "drr-latency: %s port, contexts 1 to 3 charged no cycle", names[port]));
      $display(
          "drr-latency: %s port, context 0 charged %0d of %0d cycles (%.1f%%, alone %.1f%%), %.1f%% of the cycles charged",
          names[port], charged[0][port], last - first, 100.0 * charged[0][port] / (last - first),
          100.0 * solo_fill[port], (total == 0) ? 0.0 : 100.0 * charged[0][port] / total);
    end
    print_passed("drr-latency", grants_before, 0);
    env.wait_done();
  endtask
endclass
