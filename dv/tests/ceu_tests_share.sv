// Shares and rates beside a busy context

class ceu_tests_share extends ceu_test_lib;

  // Rate windows: cycles of warm-up after the last launch, then cycles counted
  static int rate_warmup = 1500;
  static int rate_window = 3000;

  // Fairness span: cycles of warm-up after the last launch, then cycles checked
  static int share_warmup = 1500;
  static int share_span = 11500;
  static int share_window = 10000;

  // Part of both ALU ports that each context must fill alone
  static real least_fill = 0.90;

  // Open a loop whose body starts at the next instruction
  static function void open_loop(ceu_prog prog, output int loop_at, output logic [31:0] body);
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    body = prog.here();
  endfunction

  // Close a loop that has no exit, so that only a kill ends its warps
  static function void close_endless_loop(ceu_env env, ceu_prog prog, int loop_at,
                                          logic [31:0] body);
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
  endfunction

  // Kill the contexts of `mask`, wait for every warp to end, and enable them again with
  // their weights
  static task kill_and_enable(ceu_env env, bit [3:0] mask, int weights[4], string label);
    for (int c = 0; c < 4; c++) begin
      if (!mask[c]) continue;
      env.scoreboard.killed[c]   = 1;
      env.scoreboard.draining[c] = 1;
      env.apb.write(ceu_apb_driver::ctx_reg(c, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
    end
    $display("[%0d] %s: contexts %b killed", ceu_obs::cycle, label, mask);
    env.wait_done();
    for (int c = 0; c < 4; c++) begin
      if (!mask[c]) continue;
      ceu_tests_mem::wait_state(env, c, `CEU_CTX_HALTED);
      env.enable(c, 16, 256, weights[c]);
    end
  endtask

  // ------------------------------------------------------------------
  // SLM loads and SAMPLEs beside slow global loads
  // ------------------------------------------------------------------

  // Unit-stride loads of `unroll` fresh lines a pass, each the only line read of its region.
  // Load i reads r0 + 1024 * i, and r0 steps past every line of the pass. The warps start
  // 128 bytes apart, so that their lines spread over the sets of the L1.
  static function ceu_prog fresh_line_loop(ceu_env env, int unroll, int passes);
    return ceu_tests_mem::strided_loop(env, unroll, passes, 1024);
  endfunction

  static task send_fresh_lines(ceu_env env, ceu_prog prog, int warps, logic [31:0] base,
                               int unroll, int passes);
    for (int w = 0; w < warps; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] start = base + 128 * w;
      for (int l = 0; l < unroll * passes; l++)
      for (int c = 0; c < 16; c++) begin
        logic [31:0] addr = start + 1024 * l + 4 * c;
        env.preload(addr, ceu_tests_mem::pattern(addr, 0));
      end
      ceu_tests_mem::lanes(row, start, 4);
      rows.push_back(row);
      env.send(ceu_tests_mem::rows_packet(env, 0, prog, 16'hFFFF, 4, rows));
    end
  endtask

  // Stores of r1 to the warp's own SLM area at r0, then independent SLM loads of it in a loop
  // without exit
  static function ceu_prog endless_slm_loads(ceu_env env, int unroll);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    for (int i = 0; i < unroll; i++)
    void'(prog.add(ceu_prog::st(0, 64 * i, 1, `CEU_SIZE_B32, 1)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    open_loop(prog, loop_at, body);
    for (int i = 0; i < unroll; i++)
    void'(prog.add(ceu_prog::ld(8 + i, 0, 64 * i, `CEU_SIZE_B32, 1)));
    close_endless_loop(env, prog, loop_at, body);
    return prog;
  endfunction

  // SAMPLEs into r8, r12 and on from the coordinates in r0 and r1, in a loop without exit
  static function ceu_prog endless_samples(ceu_env env, int unroll);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    open_loop(prog, loop_at, body);
    for (int i = 0; i < unroll; i++)
    void'(prog.add(ceu_tests_msg::sample(8 + 4 * i, 0, 1, ceu_rand::next())));
    close_endless_loop(env, prog, loop_at, body);
    return prog;
  endfunction

  static task send_light(ceu_env env, ceu_prog prog, int warps, bit samples, int unroll);
    if (samples) for (int w = 0; w < warps; w++) env.send(env.packet(1, prog.base, 16'hFFFF, 4, 2));
    else ceu_tests_mem::send_slm_loaders(env, 1, prog, warps, unroll);
  endtask

  // Count the loads of context 0 retired over the rate window, and require some
  static task count_progress(ceu_env env, string label, output longint unsigned loads);
    longint unsigned start;
    repeat (rate_warmup) @(posedge env.ctl_vif.clk);
    start = ceu_tests_mem::retired_of(env, 0, ceu_tests_mem::COUNT_LOADS);
    repeat (rate_window) @(posedge env.ctl_vif.clk);
    loads = ceu_tests_mem::retired_of(env, 0, ceu_tests_mem::COUNT_LOADS) - start;
    $display("[%0d] %s: context 0 retired %0d loads (%.4f per cycle) over %0d cycles",
             ceu_obs::cycle, label, loads, real'(loads) / real'(rate_window), rate_window);
    ceu_obs::check(loads > 0, $sformatf("%s: context 0 retired no load in the window", label));
  endtask

  // Reads of context 0 outstanding at the data port in every cycle of the rate window. Each is
  // the only read of its region, so the count is the number of miss entries in use, which
  // must never pass the limit and must reach it inside the window.
  static task watch_entries(ceu_env env, string label);
    int low = `CEU_MISS_ENTRIES;
    int high = 0;
    int full = 0;
    longint unsigned sum = 0;
    repeat (rate_warmup) @(posedge env.ctl_vif.clk);
    repeat (rate_window) begin
      int count;
      @(posedge env.ctl_vif.clk);
      count = env.mem.reads_outstanding(0);
      sum += count;
      if (count < low) low = count;
      if (count > high) high = count;
      if (count >= `CEU_MISS_ENTRIES) full++;
    end
    $display("[%0d] %s: context 0 reads outstanding over %0d cycles: lowest %0d, mean %.1f, highest %0d, all %0d miss entries in use in %0d cycles",
             ceu_obs::cycle, label, rate_window, low, real'(sum) / real'(rate_window), high,
             `CEU_MISS_ENTRIES, full);
    ceu_obs::check(high <= `CEU_MISS_ENTRIES, $sformatf(
                   "%s: %0d reads outstanding, more than the %0d miss entries allow", label, high,
                   `CEU_MISS_ENTRIES));
    ceu_obs::check(full > 0, $sformatf("%s: context 0 never held all %0d miss entries in the window",
                                       label, `CEU_MISS_ENTRIES));
  endtask

  // One latency and warp count: context 1 alone, then beside eight warps of context 0 that
  // keep every miss entry busy. Each run of context 1 ends with its kill.
  static task slow_case(ceu_env env, string test, bit samples, int latency, int warps,
                        logic [31:0] base, ref longint unsigned launched);
    int weights[4] = '{1, 1, 1, 1};
    int unroll = samples ? 4 : 8;
    int line_unroll = 16;
    int passes;
    int kind = samples ? ceu_tests_mem::COUNT_SAMPLES : ceu_tests_mem::COUNT_LOADS;
    string label = $sformatf("%s %0d cycles, %0d warp%s", test, latency, warps,
                             (warps == 1) ? "" : "s");
    ceu_prog light = samples ? endless_samples(env, unroll) : endless_slm_loads(env, unroll);
    ceu_prog lines;
    longint unsigned reads_before = env.scoreboard.memref.reads_checked;
    longint unsigned loads_before = env.scoreboard.loads_written[0] +
        env.scoreboard.loads_written[1];
    longint unsigned progress;
    longint unsigned loads;
    longint unsigned reads;
    real alone;
    real shared;

    // Give context 0 at least twice the passes that 64 miss entries, each busy for the
    // latency, let it run until the window closes
    passes = 1 + (2 * `CEU_MISS_ENTRIES * (4 * latency + rate_warmup + rate_window)) /
        (latency * 8 * line_unroll);
    lines = fresh_line_loop(env, line_unroll, passes);
    env.mem.fixed_latency = latency;
    $display("[%0d] %s: memory answers after %0d cycles, context 0 runs %0d passes of %0d loads",
             ceu_obs::cycle, label, latency, passes, line_unroll);

    // Context 1 alone
    $display("[%0d] %s: context 1 alone", ceu_obs::cycle, label);
    send_light(env, light, warps, samples, unroll);
    launched += warps;
    ceu_tests_mem::wait_launches(env, launched, label);
    ceu_tests_mem::retire_rate(env, 1, kind, {label, " alone"}, rate_warmup, rate_window, alone);
    kill_and_enable(env, 4'b0010, weights, label);

    // Context 0 takes every miss entry before context 1 starts again
    $display("[%0d] %s: context 1 beside global loads of context 0", ceu_obs::cycle, label);
    send_fresh_lines(env, lines, 8, base, line_unroll, passes);
    launched += 8;
    ceu_tests_mem::wait_launches(env, launched, label);
    ceu_tests_mem::wait_entries_full(env, 0, label);
    send_light(env, light, warps, samples, unroll);
    launched += warps;
    ceu_tests_mem::wait_launches(env, launched, label);
    fork
      ceu_tests_mem::retire_rate(env, 1, kind, {label, " shared"}, rate_warmup, rate_window,
                                 shared);
      watch_entries(env, {label, " shared"});
      count_progress(env, {label, " shared"}, progress);
    join
    kill_and_enable(env, 4'b0010, weights, label);
    ceu_tests_mem::compare_rates(label, alone, shared);

    // The model checked every word of every load written
    loads = env.scoreboard.loads_written[0] + env.scoreboard.loads_written[1] - loads_before;
    reads = env.scoreboard.memref.reads_checked - reads_before;
    $display("%s: %0d loads written, %0d words checked by the model", label, loads, reads);
    ceu_obs::check(env.scoreboard.lsu_built && loads > 0 && reads >= 16 * loads, $sformatf(
                   "%s: the model checked %0d words of %0d loads written", label, reads, loads));
  endtask

  static task slow_fill(ceu_env env, string test, bit samples);
    int latencies[2] = '{600, 300};
    int warp_counts[2] = '{1, 2};
    longint unsigned launched = 0;
    int index = 0;
    if (samples) ceu_tests_msg::msg_setup(env, 2);
    else ceu_tests_mem::mem_setup(env, 2);
    ceu_tests_mem::rate_timing(env);
    if (samples) begin
      ceu_msg_agents::sampler.req_stall_percent = 0;
      ceu_msg_agents::sampler.rsp_gap_percent = 0;
      ceu_msg_agents::sampler.min_latency = 20;
      ceu_msg_agents::sampler.max_latency = 20;
    end
    foreach (latencies[l])
    foreach (warp_counts[n]) begin
      slow_case(env, test, samples, latencies[l], warp_counts[n],
                ceu_tests_mem::stream_base + 32'h0100_0000 * index, launched);
      index++;
    end
    if (samples) ceu_tests_msg::msg_final(test);
  endtask

  // ------------------------------------------------------------------
  // Weighted shares with both ALU ports in use
  // ------------------------------------------------------------------

  // 64 FFMA and 64 IMAD in turn, independent of each other, in a loop without exit
  static function ceu_prog endless_alu(ceu_env env, int pairs);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    open_loop(prog, loop_at, body);
    for (int i = 0; i < pairs; i++) begin
      void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 8 + i % 8, 4, 5, 6)));
      void'(prog.add(ceu_prog::alu(`CEU_OP_IMAD, 16 + i % 8, 4, 5, 7)));
    end
    close_endless_loop(env, prog, loop_at, body);
    return prog;
  endfunction

  // Send the warps and keep the retirements from the last launch on
  static task launch(ceu_env env, ceu_warp_packet packets[$], string label,
                     output longint unsigned launched_at);
    longint unsigned launched = env.scoreboard.launches;
    foreach (packets[i]) env.send(packets[i]);
    wait (env.scoreboard.launches == launched + packets.size() || ceu_obs::errors > 0);
    env.scoreboard.history = {};
    env.scoreboard.keep_history = 1;
    launched_at = ceu_obs::cycle;
    $display("[%0d] %s: %0d warps launched", ceu_obs::cycle, label, packets.size());
  endtask

  // Read C_ISSUED of every context in turn, with the cycle of each read
  static task read_issued(ceu_env env, output longint unsigned counts[4],
                          output longint unsigned cycles[4]);
    for (int c = 0; c < 4; c++) begin
      logic [31:0] value;
      cycles[c] = ceu_obs::cycle;
      env.apb.read(ceu_apb_driver::ctx_reg(c, `CEU_REG_C_ISSUED), value);
      counts[c] = value;
    end
  endtask

  // Read every C_ISSUED at the given offsets from `first`
  static task sample_issued(ceu_env env, longint unsigned first, int offsets[4],
                            output longint unsigned counts[4][4],
                            output longint unsigned cycles[4][4]);
    foreach (offsets[k]) begin
      while (ceu_obs::cycle < first + offsets[k]) @(posedge env.ctl_vif.clk);
      read_issued(env, counts[k], cycles[k]);
    end
  endtask

  // Every context of `group` must hold a share of the group's `counts` within 5% of its weight
  // share, relative to it
  static function int share_deviations(int weights[4], longint unsigned counts[4],
                                       output real worst, output int worst_ctx,
                                       input bit [3:0] group = 4'b1111);
    longint unsigned total = 0;
    int weight_sum = 0;
    int outside = 0;
    foreach (counts[c])
    if (group[c]) begin
      total += counts[c];
      weight_sum += weights[c];
    end
    worst = 0.0;
    worst_ctx = 0;
    foreach (counts[c]) begin
      real want;
      real share;
      real deviation;
      if (!group[c]) continue;
      want = real'(weights[c]) / real'(weight_sum);
      share = (total == 0) ? 0.0 : real'(counts[c]) / real'(total);
      deviation = (share > want ? share - want : want - share) / want;
      if (deviation > 0.05) outside++;
      if (deviation > worst) begin
        worst = deviation;
        worst_ctx = c;
      end
    end
    return outside;
  endfunction

  // Worst window of the last check of both ports, and the instructions per context of its span
  static real both_worst;
  static longint unsigned both_totals[4];

  // Check both ALU ports together over every window, one starting at each cycle, for the
  // contexts of `group`
  static function void check_both_ports(ceu_retire_t history[$], longint unsigned first,
                                        longint unsigned last, int weights[4], string label,
                                        bit [3:0] group = 4'b1111);
    int span = int'(last - first);
    int counts[4][];
    longint unsigned sums[4] = '{0, 0, 0, 0};
    longint unsigned totals[4] = '{0, 0, 0, 0};
    real worst = 0.0;
    int worst_start = 0;
    int worst_ctx = 0;
    int failing = 0;
    ceu_obs::check(span >= share_window, $sformatf("%s: span of %0d cycles, shorter than %0d",
                                                   label, span, share_window));
    both_worst = 0.0;
    both_totals = '{0, 0, 0, 0};
    if (span < share_window) return;
    foreach (counts[c]) counts[c] = new[span];
    foreach (counts[c, i]) counts[c][i] = 0;
    foreach (history[i]) begin
      ceu_retire_t ev = history[i];
      if (!(ceu_tests_system::issue_port(ev.port) inside {0, 1})) continue;
      if (ev.cycle < first || ev.cycle >= last) continue;
      counts[ev.ctx][ev.cycle-first]++;
    end
    foreach (counts[c, i]) totals[c] += counts[c][i];
    $display("%s: FPU and INT ports, %0d cycles, issued per context %0d %0d %0d %0d", label, span,
             totals[0], totals[1], totals[2], totals[3]);

    // Slide the window one cycle at a time over running sums
    for (int i = 0; i < share_window; i++) foreach (sums[c]) sums[c] += counts[c][i];
    for (int start = 0; start + share_window <= span; start++) begin
      real deviation;
      int ctx;
      if (share_deviations(weights, sums, deviation, ctx, group) > 0) failing++;
      if (deviation > worst) begin
        worst = deviation;
        worst_start = start;
        worst_ctx = ctx;
      end
      if (start + share_window < span)
        foreach (sums[c]) sums[c] += counts[c][start+share_window] - counts[c][start];
    end
    both_worst = worst;
    both_totals = totals;
    $display(
        "%s: FPU and INT ports, %0d windows of %0d cycles, worst at cycle %0d: context %0d %.2f%% off its weight share, %0d windows outside 5%%",
        label, span - share_window + 1, share_window, first + worst_start, worst_ctx,
        100.0 * worst, failing);
    ceu_obs::check(failing == 0, $sformatf(
                   "%s: FPU and INT ports, %0d of %0d windows outside 5%% of the weight share, worst %.2f%% off",
                   label, failing, span - share_window + 1, 100.0 * worst));
  endfunction

  // C_ISSUED over two windows of the span: from its start and ending at its end
  static function void check_issued(longint unsigned counts[4][4], longint unsigned cycles[4][4],
                                    int weights[4], string label, bit [3:0] group = 4'b1111);
    int windows[2][2] = '{'{0, 2}, '{1, 3}};
    foreach (windows[w]) begin
      longint unsigned issued[4];
      real deviation;
      int ctx;
      int outside;
      int from = windows[w][0];
      int to = windows[w][1];
      foreach (issued[c]) issued[c] = counts[to][c] - counts[from][c];
      outside = share_deviations(weights, issued, deviation, ctx, group);
      $display(
          "%s: C_ISSUED from cycle %0d to %0d (%0d cycles for each context): %0d %0d %0d %0d, worst context %0d %.2f%% off its weight share",
          label, cycles[from][0], cycles[to][0], cycles[to][0] - cycles[from][0], issued[0],
          issued[1], issued[2], issued[3], ctx, 100.0 * deviation);
      foreach (issued[c])
      if (group[c])
        ceu_obs::check(cycles[to][c] - cycles[from][c] == share_window, $sformatf(
                       "%s: C_ISSUED of context %0d read %0d cycles apart, expected %0d", label, c,
                       cycles[to][c] - cycles[from][c], share_window));
      ceu_obs::check(outside == 0, $sformatf(
                     "%s: C_ISSUED shares of %0d contexts outside 5%% of the weight share, worst %.2f%% off",
                     label, outside, 100.0 * deviation));
    end
  endfunction

  // Send the warps, keep their retirements over the span that starts `share_warmup` cycles after
  // the last launch, and read C_ISSUED at the ends of its first and last window. No warp may
  // end inside the span.
  static task shared_span(ceu_env env, ceu_warp_packet warps[$], string label,
                          output longint unsigned first, output longint unsigned last,
                          output longint unsigned counts[4][4],
                          output longint unsigned cycles[4][4]);
    longint unsigned launched_at;
    longint unsigned ended;
    int offsets[4] = '{0, share_span - share_window, share_window, share_span};
    launch(env, warps, label, launched_at);
    ended = env.scoreboard.done_beats;
    first = launched_at + share_warmup;
    last = first + share_span;
    sample_issued(env, first, offsets, counts, cycles);
    while (ceu_obs::cycle < last + 200) @(posedge env.ctl_vif.clk);
    env.scoreboard.keep_history = 0;
    ceu_obs::check(env.scoreboard.done_beats == ended, $sformatf(
                   "%s: a warp ended inside the span", label));
    $display("[%0d] %s: shares checked from cycle %0d to %0d", ceu_obs::cycle, label, first, last);
  endtask

  // Run the warps of each context alone on the program at `pc`, and require them to keep both
  // ALU ports busy
  static task check_alone(ceu_env env, string test, ceu_warp_packet warps[$], logic [31:0] pc,
                          int weights[4]);
    for (int c = 0; c < 4; c++) begin
      ceu_warp_packet packets[$];
      longint unsigned launched_at;
      longint unsigned first;
      longint unsigned last;
      longint unsigned charged[2];
      real fill[2];
      foreach (warps[w])
      if (warps[w].ctx == c)
        packets.push_back(ceu_tests_fair::same_warp(env, warps[w], pc));
      if (packets.size() == 0) continue;
      launch(env, packets, $sformatf("%s alone", test), launched_at);
      first = launched_at + share_warmup;
      last = first + rate_window;
      while (ceu_obs::cycle < last + 200) @(posedge env.ctl_vif.clk);
      env.scoreboard.keep_history = 0;
      ceu_tests_fair::charged_by_port(env.scoreboard.history, first, last, c, charged);
      foreach (fill[port]) fill[port] = real'(charged[port]) / real'(last - first);
      $display("%s: context %0d alone, cycles charged in %0d cycles: FPU %0d (%.1f%%), INT %0d (%.1f%%)",
               test, c, last - first, charged[0], 100.0 * fill[0], charged[1], 100.0 * fill[1]);
      foreach (fill[port])
      ceu_obs::check(fill[port] >= least_fill, $sformatf(
                     "%s: context %0d alone fills %.1f%% of the %s port, below %.0f%%", test, c,
                     100.0 * fill[port], port ? "INT" : "FPU", 100.0 * least_fill));
      kill_and_enable(env, 4'(1 << c), weights, test);
    end
  endtask

  static task dual_ports(ceu_env env, string test, int weights[4]);
    ceu_prog prog = endless_alu(env, 64);
    ceu_warp_packet warps[$];
    longint unsigned first;
    longint unsigned last;
    longint unsigned counts[4][4];
    longint unsigned cycles[4][4];
    $display("%s: weights %0d:%0d:%0d:%0d, four warps a context, 64 FFMA and 64 IMAD in turn", test,
             weights[0], weights[1], weights[2], weights[3]);
    setup(env, 4, weights);
    set_mode(env, `CEU_MODE_SCC);
    for (int w = 0; w < 16; w++) warps.push_back(arith_packet(env, w % 4, prog.base, 16'hFFFF, 4, 8));

    // Run the four together, and read C_ISSUED at the ends of two windows
    shared_span(env, warps, test, first, last, counts, cycles);
    ceu_tests_system::check_fairness(env.scoreboard.history, first, last, weights, share_window,
                                     3'b011, test);
    check_both_ports(env.scoreboard.history, first, last, weights, test);
    check_issued(counts, cycles, weights, test);
    kill_and_enable(env, 4'b1111, weights, test);

    // Each context alone must keep both ALU ports busy
    check_alone(env, test, warps, prog.base, weights);
  endtask

  static task run(ceu_env env, string name);
    int ones_and_eight[4] = '{1, 1, 1, 8};
    int doubling[4] = '{1, 2, 4, 8};
    case (name)
      "mem-slm-slow-fill": slow_fill(env, name, 0);
      "msg-sample-slow-fill": slow_fill(env, name, 1);
      "drr-dual-a": dual_ports(env, name, ones_and_eight);
      "drr-dual-b": dual_ports(env, name, doubling);
      default: ceu_obs::error($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
