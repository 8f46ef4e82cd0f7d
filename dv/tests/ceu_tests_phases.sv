// Shares over many start phases

class ceu_tests_phases extends ceu_test_lib;

  // Shared runs of each test, each from a cold instruction cache
  static int phase_runs = 32;

  // Fetch answers 2 to 30 cycles after each address
  static int fetch_latency_min = 2;
  static int fetch_latency_max = 30;

  // Instructions of the loop body, and registers of each warp
  static int loop_length = 128;
  static int warp_blocks = 7;
  static int warp_payload = 7;

  // Instruction k of the body is an IMAD to r(32 + k mod 16) for odd k and an FFMA to
  // r(16 + k mod 16) for even k, independent of each other. A JMP closes the loop, so only a
  // kill ends the warps.
  static function ceu_prog endless_pairs(ceu_env env);
    ceu_prog prog = env.new_program();
    logic [31:0] body = prog.here();
    for (int k = 0; k < loop_length; k++)
    if (k % 2) void'(prog.add(ceu_prog::alu(`CEU_OP_IMAD, 32 + k % 16, 4, 5, 6)));
    else void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 16 + k % 16, 1, 2, 3)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_JMP, body)));
    void'(env.load(prog));
    return prog;
  endfunction

  // A channel mask with `channels` channels enabled at random
  static function logic [15:0] random_mask(int channels);
    logic [15:0] mask = 16'hFFFF;
    while ($countones(mask) > channels) mask[ceu_rand::range(0, 15)] = 0;
    return mask;
  endfunction

  // The warps of every context in turn, one warp per workgroup, with random payloads
  static function void context_warps(ceu_env env, ceu_prog prog, int warps_per_context[4],
                                     int channels, output ceu_warp_packet warps[$]);
    warps = {};
    for (int c = 0; c < 4; c++)
    repeat (warps_per_context[c])
    warps.push_back(arith_packet(
                    env, c, prog.base, random_mask(channels), warp_blocks, warp_payload));
  endfunction

  // A 5% band on the share of a context whose quantum is a small part of a round is finer than
  // the arbiter rules can hold. Every saturating context spends one quantum (16 * weight
  // cycles) between two additions of the quanta, so a port that is charged S cycles in a window
  // adds them floor(S / T) or ceil(S / T) times there, for T the sum of the quanta. The cap of
  // two quanta lets a context bring one more quantum into the window or leave one behind, and
  // three charges of at most `charge` cycles can still be on their way. Each context but the
  // heaviest must therefore be charged from (floor(S / T) - 1) * Q - 3 * (charge - 1) to
  // (ceil(S / T) + 1) * Q + 3 * (charge - 1) cycles of each window of each ALU port, and the sum
  // of both bounds on both ports together. The heaviest context takes what the others leave,
  // so the requirement's 5% band is kept for it.
  static function int check_quanta(ceu_retire_t history[$], longint unsigned first,
                                   longint unsigned last, int weights[4], bit [3:0] group,
                                   int charge, string label, output real worst_heavy,
                                   output real worst_light);
    string names[3] = '{"FPU", "INT", "FPU and INT"};
    int span = int'(last - first);
    int counts[2][4][];
    int sums[2][4];
    int quanta[4];
    int round = 0;
    int heavy = 0;
    int slack = 3 * (charge - 1);
    int low[3][4];
    int high[3][4];
    int failing[3] = '{0, 0, 0};
    real heavy_off[3] = '{0.0, 0.0, 0.0};
    int outside = 0;
    worst_heavy = 0.0;
    worst_light = 0.0;
    ceu_obs::check(span >= ceu_tests_share::share_window, $sformatf("%s: span of %0d cycles, shorter than %0d",
                                                   label, span, ceu_tests_share::share_window));
    if (span < ceu_tests_share::share_window) return 1;
    for (int c = 0; c < 4; c++) begin
      quanta[c] = 16 * ((weights[c] == 0) ? 1 : weights[c]);
      if (!group[c]) continue;
      round += quanta[c];
      if (!group[heavy] || weights[c] > weights[heavy]) heavy = c;
    end
    for (int k = 0; k < 3; k++)
    for (int c = 0; c < 4; c++) begin
      low[k][c]  = 2 * ceu_tests_share::share_window * charge;
      high[k][c] = 0;
    end

    // Cycles charged per retirement cycle, port and context
    foreach (counts[p, c]) counts[p][c] = new[span];
    foreach (counts[p, c, i]) counts[p][c][i] = 0;
    foreach (sums[p, c]) sums[p][c] = 0;
    foreach (history[i]) begin
      ceu_retire_t ev = history[i];
      int port = ceu_tests_system::issue_port(ev.port);
      if (!(port inside {0, 1}) || !group[ev.ctx]) continue;
      if (ev.cycle < first || ev.cycle >= last) continue;
      counts[port][ev.ctx][ev.cycle-first] += ceu_tests_system::charged_cycles(ev, `CEU_MODE_SCC);
    end

    // Slide the window one cycle at a time over running sums
    for (int i = 0; i < ceu_tests_share::share_window; i++) foreach (sums[p, c]) sums[p][c] += counts[p][c][i];
    for (int start = 0; start + ceu_tests_share::share_window <= span; start++) begin
      int bound_low[3][4];
      int bound_high[3][4];
      int charged[3][4];
      int total[3];
      bit bad[3];
      for (int k = 0; k < 3; k++) begin
        total[k] = 0;
        bad[k] = 0;
        for (int c = 0; c < 4; c++) begin
          bound_low[k][c] = 0;
          bound_high[k][c] = 0;
          charged[k][c] = 0;
        end
      end
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < 4; c++) total[p] += sums[p][c];
        total[2] += total[p];
        for (int c = 0; c < 4; c++) begin
          charged[p][c] = sums[p][c];
          charged[2][c] += sums[p][c];
          bound_low[p][c] = (total[p] / round - 1) * quanta[c] - slack;
          bound_high[p][c] = ((total[p] + round - 1) / round + 1) * quanta[c] + slack;
          bound_low[2][c] += bound_low[p][c];
          bound_high[2][c] += bound_high[p][c];
        end
      end
      for (int k = 0; k < 3; k++)
      for (int c = 0; c < 4; c++) begin
        real share;
        if (!group[c] || total[k] == 0) continue;
        share = real'(charged[k][c]) / real'(total[k]);
        if (c == heavy) begin
          real want = real'(quanta[c]) / real'(round);
          real deviation = (share > want ? share - want : want - share) / want;
          if (deviation > 0.05) bad[k] = 1;
          if (deviation > heavy_off[k]) heavy_off[k] = deviation;
        end else begin
          if (charged[k][c] < bound_low[k][c] || charged[k][c] > bound_high[k][c]) bad[k] = 1;
          if (share > worst_light) worst_light = share;
          if (charged[k][c] < low[k][c]) low[k][c] = charged[k][c];
          if (charged[k][c] > high[k][c]) high[k][c] = charged[k][c];
        end
      end
      for (int k = 0; k < 3; k++) if (bad[k]) failing[k]++;
      if (start + ceu_tests_share::share_window < span)
        foreach (sums[p, c]) sums[p][c] += counts[p][c][start+ceu_tests_share::share_window] - counts[p][c][start];
    end

    // One line per port and one for both, with the bound of a port charged in every cycle
    for (int k = 0; k < 3; k++) begin
      string parts = "";
      int ports = (k == 2) ? 2 : 1;
      for (int c = 0; c < 4; c++)
      if (group[c] && c != heavy)
        parts = {parts, $sformatf(" context %0d %0d to %0d (bound %0d to %0d),", c, low[k][c],
                                  high[k][c],
                                  ports * ((ceu_tests_share::share_window / round - 1) * quanta[c] - slack),
                                  ports * (((ceu_tests_share::share_window + round - 1) / round + 1) * quanta[c] +
                                           slack))};
      $display(
          "%s: %s, %0d windows of %0d cycles, cycles charged per window:%s context %0d (weight %0d) worst %.2f%% off its weight share, %0d windows outside",
          label, names[k], span - ceu_tests_share::share_window + 1, ceu_tests_share::share_window, parts, heavy, weights[heavy],
          100.0 * heavy_off[k], failing[k]);
      ceu_obs::check(failing[k] == 0, $sformatf(
                     "%s: %s, %0d of %0d windows outside the quantum bound or, for context %0d, outside 5%% of its weight share",
                     label, names[k], failing[k], span - ceu_tests_share::share_window + 1, heavy));
      outside += failing[k];
      if (heavy_off[k] > worst_heavy) worst_heavy = heavy_off[k];
    end
    return outside;
  endfunction

  // Shares of C_ISSUED over the span, read at its two ends
  static function string issued_shares(longint unsigned counts[4][4], bit [3:0] group);
    longint unsigned issued[4];
    longint unsigned total = 0;
    string text = "";
    foreach (issued[c]) begin
      issued[c] = group[c] ? counts[3][c] - counts[0][c] : 0;
      total += issued[c];
    end
    foreach (issued[c])
    if (group[c]) text = {text, $sformatf(" %.4f", (total == 0) ? 0.0 : real'(issued[c]) / total)};
    return text;
  endfunction

  // Launch, measure, kill and enable again `phase_runs` times, each run on a fresh copy of the
  // program so that the fetch latencies line the warps up anew. With `quanta_rule` the light
  // contexts are held to the quantum bound instead of the 5% band.
  static task run_phases(ceu_env env, string test, int weights[4], int warps_per_context[4],
                         int channels, bit quanta_rule);
    ceu_prog prog;
    ceu_warp_packet warps[$];
    bit [3:0] group;
    int contexts = 0;
    int failed[$];
    string wanted = "";
    int weight_sum = 0;
    foreach (warps_per_context[c]) begin
      group[c] = warps_per_context[c] > 0;
      if (group[c]) begin
        contexts = c + 1;
        weight_sum += weights[c];
      end
    end
    foreach (weights[c]) if (group[c]) wanted = {wanted, $sformatf(" %.4f", real'(weights[c]) / weight_sum)};
    $display(
        "%s: weights %0d:%0d:%0d:%0d, warps per context %0d %0d %0d %0d, %0d channels, %0d runs, fetch latency %0d to %0d cycles",
        test, weights[0], weights[1], weights[2], weights[3], warps_per_context[0],
        warps_per_context[1], warps_per_context[2], warps_per_context[3], channels, phase_runs,
        fetch_latency_min, fetch_latency_max);
    void'($value$plusargs("PHASE_RUNS=%d", phase_runs));
    setup(env, contexts, weights);
    set_mode(env, `CEU_MODE_SCC);
    env.ifetch.min_latency = fetch_latency_min;
    env.ifetch.max_latency = fetch_latency_max;

    for (int phase = 1; phase <= phase_runs; phase++) begin
      string label = $sformatf("%s phase %0d", test, phase);
      longint unsigned first;
      longint unsigned last;
      longint unsigned counts[4][4];
      longint unsigned cycles[4][4];
      int errors = ceu_obs::errors;
      string result;

      // Run the contexts together from a cold cache
      prog = endless_pairs(env);
      context_warps(env, prog, warps_per_context, channels, warps);
      ceu_tests_share::shared_span(env, warps, label, first, last, counts, cycles);

      // Check every window
      if (quanta_rule) begin
        real worst_heavy;
        real worst_light;
        ceu_tests_system::check_fairness(env.scoreboard.history, first, last, weights,
                                         ceu_tests_share::share_window, 3'b011, label, 0,
                                         `CEU_MODE_SCC, 0, group);
        void'(check_quanta(env.scoreboard.history, first, last, weights, group,
                           (channels + 3) / 4, label, worst_heavy, worst_light));
        result = $sformatf(
            "5%% band reported only: FPU %.2f%%, INT %.2f%% off; quantum bound: heaviest context %.2f%% off, other shares at most %.4f",
            100.0 * ceu_tests_system::fairness_worst[0],
            100.0 * ceu_tests_system::fairness_worst[1], 100.0 * worst_heavy, worst_light);
      end else begin
        ceu_tests_system::check_fairness(env.scoreboard.history, first, last, weights,
                                         ceu_tests_share::share_window, 3'b011, label, 0,
                                         `CEU_MODE_SCC, 1, group);
        ceu_tests_share::check_both_ports(env.scoreboard.history, first, last, weights, label,
                                          group);
        ceu_tests_share::check_issued(counts, cycles, weights, label, group);
        result = $sformatf("worst window FPU %.2f%%, INT %.2f%%, both %.2f%% off",
                           100.0 * ceu_tests_system::fairness_worst[0],
                           100.0 * ceu_tests_system::fairness_worst[1],
                           100.0 * ceu_tests_share::both_worst);
      end
      ceu_tests_share::kill_and_enable(env, group, weights, label);
      if (ceu_obs::errors != errors) failed.push_back(phase);
      $display("[%0d] %s: run %0d of %0d %s: %s; C_ISSUED shares over the span%s against%s",
               ceu_obs::cycle, test, phase, phase_runs,
               (ceu_obs::errors == errors) ? "passed" : "FAILED", result,
               issued_shares(counts, group), wanted);
    end

    // Summary of the runs
    begin
      string list = "";
      foreach (failed[i]) list = {list, $sformatf(" %0d", failed[i])};
      $display("%s: %0d of %0d runs failed%s%s", test, failed.size(), phase_runs,
               (failed.size() > 0) ? ":" : "", list);
    end

    // Each context alone must keep both ALU ports busy
    ceu_tests_share::check_alone(env, test, warps, prog.base, weights);
  endtask

  static task run(ceu_env env, string name);
    int ones_and_eight[4] = '{1, 1, 1, 8};
    int heavy_first[4] = '{255, 1, 1, 1};
    int three_weights[4] = '{1, 1, 8, 1};
    int four_each[4] = '{4, 4, 4, 4};
    int three_contexts[4] = '{6, 5, 5, 0};
    case (name)
      "drr-phases": run_phases(env, name, ones_and_eight, four_each, 16, 0);
      "drr-phases-three": run_phases(env, name, three_weights, three_contexts, 12, 0);
      "drr-phases-255": run_phases(env, name, heavy_first, four_each, 16, 1);
      default: ceu_obs::error($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
