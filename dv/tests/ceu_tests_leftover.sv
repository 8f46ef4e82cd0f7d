// Cycles left by a non-saturating context

class ceu_tests_leftover extends ceu_test_lib;

  // Window: cycles of warm-up after the last launch, then cycles checked
  static int warmup = 3000;
  static int window = 10000;

  // FPU busy target, and the loosest retirement rate a chain warp may show
  static real least_busy = 0.85;
  static int cycles_per_retire = 100;

  // Independent FFMA into r8 to r15, in a loop without exit
  static function ceu_prog independent_ffma(ceu_env env, int count);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    ceu_tests_share::open_loop(prog, loop_at, body);
    for (int i = 0; i < count; i++)
    void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 8 + i % 8, 4, 5, 6)));
    ceu_tests_share::close_endless_loop(env, prog, loop_at, body);
    return prog;
  endfunction

  // FFMA r16, r16, r1, r2 over and over, each waiting for the one before, in a loop without exit
  static function ceu_prog ffma_chain(ceu_env env, int count);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    ceu_tests_share::open_loop(prog, loop_at, body);
    repeat (count) void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 16, 16, 1, 2)));
    ceu_tests_share::close_endless_loop(env, prog, loop_at, body);
    return prog;
  endfunction

  // The contexts of `group` must split the cycles charged to them by their weights: each part
  // of the group's cycles within 5% of its weight share, relative to that share
  static function void check_group_split(longint unsigned charged[4], int weights[4],
                                         bit [3:0] group, string label);
    longint unsigned total = 0;
    int weight_sum = 0;
    int outside = 0;
    real worst = 0.0;
    string parts = "";
    foreach (charged[c]) if (group[c]) begin
      total += charged[c];
      weight_sum += weights[c];
    end
    foreach (charged[c]) begin
      real want;
      real part;
      real deviation;
      if (!group[c]) continue;
      want = real'(weights[c]) / real'(weight_sum);
      part = (total == 0) ? 0.0 : real'(charged[c]) / real'(total);
      deviation = (part > want ? part - want : want - part) / want;
      if (deviation > 0.05) outside++;
      if (deviation > worst) worst = deviation;
      parts = {parts, $sformatf(" context %0d %0d (%.4f against %.4f, %.2f%% off)", c, charged[c],
                                part, want, 100.0 * deviation)};
    end
    $display("%s: FPU cycles charged to contexts %b in the window:%s", label, group, parts);
    ceu_obs::check(total > 0 && outside == 0, $sformatf(
                   "%s: %0d of the contexts %b outside 5%% of their weight share of %0d FPU cycles, worst %.2f%% off",
                   label, outside, group, total, 100.0 * worst));
  endfunction

  // Run four warps of independent FFMA in each of contexts 1 to 3 under full masks beside
  // `chains` chain warps of context 0 on one channel each, check one window and end with a kill
  static task leftover_case(ceu_env env, int weights[4], ceu_prog independent, ceu_prog chain,
                            int chains, output real busy);
    string label = $sformatf("drr-leftover %0d chains", chains);
    ceu_warp_packet packets[$];
    ceu_warp_packet chain_warps[$];
    longint unsigned launches;
    longint unsigned launched_at;
    longint unsigned first;
    longint unsigned last;
    longint unsigned ended;
    longint unsigned busy_before;
    longint unsigned grants_before[string][4];
    longint unsigned charged[4][2];
    longint unsigned fpu_charged[4];
    longint unsigned fpu_total = 0;
    longint unsigned grants = 0;
    int retired_before[$];
    int retired_after[$];
    longint unsigned cycles_read_at;
    longint unsigned busy_read_at;
    longint unsigned counted_cycles;
    logic [31:0] cycles;
    logic [31:0] counted;
    real observed;

    // Build the warps, each chain on a channel five above the last
    for (int c = 1; c < 4; c++)
      for (int w = 0; w < 4; w++)
        packets.push_back(arith_packet(env, c, independent.base, 16'hFFFF, 4, 8));
    for (int w = 0; w < chains; w++) begin
      ceu_warp_packet p = arith_packet(env, 0, chain.base, 16'(1 << ((5 * w) % 16)), 4, 8);
      chain_warps.push_back(p);
      packets.push_back(p);
    end
    $display(
        "[%0d] %s: contexts 1 to 3 run four warps of independent FFMA each, context 0 %0d chain warps",
        ceu_obs::cycle, label, chains);

    // Launch, then wait out the warm-up. An error of the run before ends the wait of launch
    // early, so the launches are counted here as well.
    ended = env.scoreboard.done_beats;
    launches = env.scoreboard.launches + packets.size();
    ceu_tests_share::launch(env, packets, label, launched_at);
    ceu_tests_mem::wait_launches(env, launches, label);
    if (ceu_obs::cycle > launched_at) launched_at = ceu_obs::cycle;
    while (ceu_obs::cycle < launched_at + warmup) @(posedge env.ctl_vif.clk);

    // Start the counters, the pipe observation and the arbiter counts together
    env.apb.write(`CEU_REG_PERF_CLEAR, 1);
    first = ceu_obs::cycle;
    last = first + window;
    busy_before = ceu_obs::busy[0];
    grants_before = ceu_arb_obs::grants;
    foreach (ceu_arb_obs::ready_cycles[name, c]) begin
      ceu_arb_obs::ready_cycles[name][c]  = 0;
      ceu_arb_obs::passed_cycles[name][c] = 0;
    end
    foreach (chain_warps[w])
      retired_before.push_back(env.scoreboard.by_tag[chain_warps[w].tag].retired);
    $display("[%0d] %s: window from cycle %0d to %0d", ceu_obs::cycle, label, first, last);

    // Close the window, then read the counters. FPU_BUSY is read later than CYCLES, so it also
    // counts the cycles between the two reads.
    while (ceu_obs::cycle < last) @(posedge env.ctl_vif.clk);
    observed = real'(ceu_obs::busy[0] - busy_before) / real'(window);
    foreach (chain_warps[w])
      retired_after.push_back(env.scoreboard.by_tag[chain_warps[w].tag].retired);
    ceu_tests_fair::print_passed(label, grants_before, 0);
    ceu_tests_fair::print_readiness(label, window);
    cycles_read_at = ceu_obs::cycle;
    env.apb.read(`CEU_REG_CYCLES, cycles);
    busy_read_at = ceu_obs::cycle;
    env.apb.read(`CEU_REG_FPU_BUSY, counted);
    counted_cycles = cycles + (busy_read_at - cycles_read_at);
    busy = (counted_cycles == 0) ? 0.0 : real'(counted) / real'(counted_cycles);

    // Let the retirements of the window arrive
    while (ceu_obs::cycle < last + 200) @(posedge env.ctl_vif.clk);
    env.scoreboard.keep_history = 0;
    ceu_obs::check(env.scoreboard.done_beats == ended, $sformatf(
                   "%s: a warp ended before the window closed", label));

    // Check the FPU busy fraction by the counters and by the pipe observation
    $display(
        "%s: counters %0d cycles (%0d at the FPU_BUSY read), FPU busy %0d (%.3f), pipe observation %.3f over %0d cycles (target %.2f)",
        label, cycles, counted_cycles, counted, busy, observed, window, least_busy);
    ceu_obs::check(busy - observed < 0.01 && observed - busy < 0.01, $sformatf(
                   "%s: FPU busy counter gives %.3f, pipe observation %.3f", label, busy,
                   observed));
    ceu_obs::check(busy >= least_busy, $sformatf(
                   "%s: FPU busy %.3f below %.2f", label, busy, least_busy));

    // Check how contexts 1 to 3 split what is left
    for (int c = 0; c < 4; c++) begin
      ceu_tests_fair::charged_by_port(env.scoreboard.history, first, last, c, charged[c]);
      fpu_charged[c] = charged[c][0];
      fpu_total += charged[c][0];
    end
    check_group_split(fpu_charged, weights, 4'b1110, label);

    // Print the grants and part of the port of context 0, and check every chain warp's progress
    foreach (env.scoreboard.history[i]) begin
      ceu_retire_t ev = env.scoreboard.history[i];
      if (ev.ctx != 0 || ev.cycle < first || ev.cycle >= last) continue;
      if (ceu_tests_system::issue_port(ev.port) == 0) grants++;
    end
    $display(
        "%s: context 0 granted %0d FPU instructions, charged %0d of %0d cycles (%.1f%%), %.1f%% of the cycles charged",
        label, grants, fpu_charged[0], window, 100.0 * fpu_charged[0] / window,
        (fpu_total == 0) ? 0.0 : 100.0 * fpu_charged[0] / fpu_total);
    foreach (chain_warps[w]) begin
      ceu_warp_record record = env.scoreboard.by_tag[chain_warps[w].tag];
      int retired = retired_after[w] - retired_before[w];
      $display(
          "%s: chain warp in slot %0d (channel mask %h) retired %0d instructions in the window",
          label, record.slot, chain_warps[w].mask, retired);
      ceu_obs::check(retired >= window / cycles_per_retire, $sformatf(
                     "%s: chain warp in slot %0d retired %0d instructions, fewer than one per %0d cycles",
                     label, record.slot, retired, cycles_per_retire));
    end

    ceu_tests_share::kill_and_enable(env, 4'b1111, weights, label);
  endtask

  // ------------------------------------------------------------------
  // drr-leftover: contexts 1 to 3 share what a latency-bound context 0 leaves of the FPU
  // ------------------------------------------------------------------
  static task drr_leftover(ceu_env env);
    int weights[4] = '{4, 2, 1, 1};
    int chain_counts[2] = '{3, 4};
    real busy[2];
    ceu_prog independent = independent_ffma(env, 64);
    ceu_prog chain = ffma_chain(env, 16);
    $display(
        "drr-leftover: weights %0d:%0d:%0d:%0d, loops of 64 independent FFMA and of 16 dependent FFMA",
        weights[0], weights[1], weights[2], weights[3]);
    setup(env, 4, weights);
    set_mode(env, `CEU_MODE_SCC);
    foreach (chain_counts[i])
      leftover_case(env, weights, independent, chain, chain_counts[i], busy[i]);
    $display("drr-leftover: FPU busy %.3f with %0d chain warps, %.3f with %0d (target %.2f)",
             busy[0], chain_counts[0], busy[1], chain_counts[1], least_busy);
  endtask
endclass
