// Pipe busy over four contexts

class ceu_tests_busy extends ceu_test_lib;

  // Cycles after the last launch, then cycles measured
  static int busy_warmup = 3000;
  static int busy_window = 10000;

  // Part of the window in which each ALU pipe must accept a compressed cycle
  static real busy_target = 0.85;

  // Counters read at one end of the window, with the pipe observation beside them
  typedef struct {
    longint unsigned cycle;
    logic [31:0] cycles;
    logic [31:0] busy[2];
    longint unsigned observed[2];
    logic [31:0] issued[4];
  } counter_sample_t;

  // Predicates p0 to p3 from r9 to r12, then guarded FFMA and IMAD pairs in a loop that only a
  // kill ends
  static function ceu_prog split_program(ceu_env env, int pairs);
    ceu_prog prog = env.new_program();
    logic [31:0] body;
    for (int p = 0; p < 4; p++)
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, p, 9 + p, 0, `CEU_CMP_NE)));
    body = prog.here();
    for (int k = 0; k < pairs; k++) begin
      void'(prog.add(
          ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FFMA, 16 + k % 24, 1, 2, 3), k % 4, 0)
      ));
      void'(prog.add(
          ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IMAD, 40 + k % 24, 4, 5, 6), (k + 1) % 4, 0)
      ));
    end
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_JMP, body)));
    void'(env.load(prog));
    return prog;
  endfunction

  // Four warps a context, each channel of r9 to r12 holding 0 or 1
  static function void split_warps(ceu_env env, ceu_prog prog, output ceu_warp_packet warps[$]);
    warps = {};
    for (int w = 0; w < 16; w++) begin
      ceu_warp_packet p = arith_packet(env, w % 4, prog.base, 16'hFFFF, 8, 13);
      for (int r = 9; r <= 12; r++)
      for (int c = 0; c < `CEU_CHANNELS; c++) p.payload[r][c] = ceu_rand::range(0, 1);
      warps.push_back(p);
    end
  endfunction

  // Snapshot the pipe observation just before each busy counter is read
  static task read_counters(ceu_env env, output counter_sample_t sample);
    sample.cycle = ceu_obs::cycle;
    env.apb.read(`CEU_REG_CYCLES, sample.cycles);
    sample.observed[0] = ceu_obs::busy[0];
    env.apb.read(`CEU_REG_FPU_BUSY, sample.busy[0]);
    sample.observed[1] = ceu_obs::busy[1];
    env.apb.read(`CEU_REG_INT_BUSY, sample.busy[1]);
    for (int c = 0; c < 4; c++)
      env.apb.read(ceu_apb_driver::ctx_reg(c, `CEU_REG_C_ISSUED), sample.issued[c]);
  endtask

  static task wait_until(ceu_env env, longint unsigned cycle);
    while (ceu_obs::cycle < cycle) @(posedge env.ctl_vif.clk);
  endtask

  static task split_contexts(ceu_env env, string test, int weights[4]);
    ceu_prog prog = split_program(env, 48);
    ceu_warp_packet warps[$];
    counter_sample_t first;
    counter_sample_t last;
    longint unsigned launched_at;
    longint unsigned ended;
    longint unsigned retired;
    longint unsigned span;
    logic [31:0] cycles;
    logic [31:0] issued[4];
    logic [31:0] issued_total;
    int weight_sum = weights[0] + weights[1] + weights[2] + weights[3];
    real counted[2];
    real observed[2];
    string pipes[2] = '{"FPU", "INT"};
    $display("%s: variant %s, weights %0d:%0d:%0d:%0d, four warps a context, 48 FFMA and IMAD pairs under random 50%% guards",
             test, env.variant_c ? "C" : "G", weights[0], weights[1], weights[2], weights[3]);

    // Enable the four contexts before any warp is sent
    setup(env, 4, weights);
    set_mode(env, `CEU_MODE_SCC);
    split_warps(env, prog, warps);
    ceu_tests_share::launch(env, warps, test, launched_at);
    env.scoreboard.keep_history = 0;
    ended = env.scoreboard.done_beats;

    // Read the counters at both ends of the window
    wait_until(env, launched_at + busy_warmup);
    retired = env.scoreboard.retired_total;
    read_counters(env, first);
    $display("[%0d] %s: window opens, CYCLES %0d, FPU_BUSY %0d, INT_BUSY %0d", ceu_obs::cycle, test,
             first.cycles, first.busy[0], first.busy[1]);
    wait_until(env, first.cycle + busy_window);
    read_counters(env, last);
    $display("[%0d] %s: window closes, CYCLES %0d, FPU_BUSY %0d, INT_BUSY %0d", ceu_obs::cycle,
             test, last.cycles, last.busy[0], last.busy[1]);
    retired = env.scoreboard.retired_total - retired;
    span = last.cycle - first.cycle;

    // The monitor counts each edge in its own process, so the snapshot can lead or trail the
    // read by a cycle
    cycles = last.cycles - first.cycles;
    ceu_obs::check(cycles + 1 >= span && cycles <= span + 1, $sformatf(
                   "%s: CYCLES advanced %0d over a window of %0d cycles", test, cycles, span));
    ceu_obs::check(env.scoreboard.done_beats == ended, $sformatf(
                   "%s: a warp ended before the window closed", test));
    ceu_obs::check(retired > 0, $sformatf("%s: the model checked no instruction in the window",
                                          test));

    // Compare the busy counters with the pipe observation
    foreach (counted[p]) begin
      logic [31:0] busy = last.busy[p] - first.busy[p];
      longint unsigned seen = last.observed[p] - first.observed[p];
      counted[p] = (cycles == 0) ? 0.0 : real'(busy) / real'(cycles);
      observed[p] = real'(seen) / real'(span);
      $display("%s: %s busy %0d of %0d cycles (%.1f%%), pipe observation %0d of %0d (%.1f%%), target %.0f%%",
               test, pipes[p], busy, cycles, 100.0 * counted[p], seen, span, 100.0 * observed[p],
               100.0 * busy_target);
      ceu_obs::check(counted[p] - observed[p] < 0.01 && observed[p] - counted[p] < 0.01,
                     $sformatf("%s: %s busy counter gives %.3f, pipe observation %.3f", test,
                               pipes[p], counted[p], observed[p]));
    end

    // Print the issued shares for information
    issued_total = 0;
    foreach (issued[c]) begin
      issued[c] = last.issued[c] - first.issued[c];
      issued_total += issued[c];
    end
    foreach (issued[c])
    $display("%s: context %0d weight %0d (%.1f%%), C_ISSUED %0d in the window (%.1f%%)", test, c,
             weights[c], 100.0 * real'(weights[c]) / real'(weight_sum), issued[c],
             (issued_total == 0) ? 0.0 : 100.0 * real'(issued[c]) / real'(issued_total));
    $display("%s: %0d instructions checked by the model in the window", test, retired);

    // Hold both pipes to the target
    foreach (counted[p])
    ceu_obs::check(counted[p] >= busy_target, $sformatf(
                   "%s: %s busy %.3f below %.2f", test, pipes[p], counted[p], busy_target));

    // End the warps with a kill
    ceu_tests_share::kill_and_enable(env, 4'b1111, weights, test);
  endtask

  static task run(ceu_env env, string name);
    int ones_and_eight[4] = '{1, 1, 1, 8};
    int halving[4] = '{4, 2, 1, 1};
    case (name)
      "benchmark-ctx-a": split_contexts(env, name, ones_and_eight);
      "benchmark-ctx-b": split_contexts(env, name, halving);
      default: ceu_obs::error($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
