// Arithmetic, occupancy and throughput tests

class ceu_tests_alu extends ceu_test_lib;

  // ------------------------------------------------------------------
  // smoke
  // ------------------------------------------------------------------
  static task smoke(ceu_env env);
    ceu_prog prog = env.new_program();
    logic [1:0] modes[3] = '{`CEU_MODE_OFF, `CEU_MODE_BCC, (`CEU_MODE_SCC)};
    void'(prog.add(ceu_prog::s2r(1, `CEU_S2R_CHANNEL)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_I2F, 2, 1)));
    void'(prog.add(ceu_prog::mov_imm(3, float_bits(1.5))));
    void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 4, 2, 3, 2)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 5, 1, 7)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_FMUL, 6, 4, 2)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 7, 0, 5)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_MOV, 8, 7)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    setup(env, 1);
    foreach (modes[m]) begin
      set_mode(env, modes[m]);
      env.send(env.packet(0, prog.base, 16'hFFFF, 2, 1));
      env.send(env.packet(0, prog.base, 16'hA5C3, 2, 1));
      env.wait_done();
    end
  endtask

  // ------------------------------------------------------------------
  // rand-arith
  // ------------------------------------------------------------------
  static task rand_arith(ceu_env env);
    logic [1:0] modes[3] = '{`CEU_MODE_OFF, `CEU_MODE_BCC, (`CEU_MODE_SCC)};
    ceu_prog progs[4];
    int length;
    int warps;
    int contexts;
    if (!$value$plusargs("LENGTH=%d", length)) length = 300;
    if (!$value$plusargs("CONTEXTS=%d", contexts)) contexts = 4;
    if (!$value$plusargs("WARPS=%d", warps)) warps = 16;
    void'($value$plusargs("SFU_PERCENT=%d", sfu_percent));
    // Quotas of exactly four warps of four blocks per context
    setup(env, 4, '{1, 1, 1, 1}, 4, 16);
    for (int c = 0; c < 4; c++) progs[c] = arith_program(env, length, 32);
    foreach (modes[m]) begin
      set_mode(env, modes[m]);
      for (int w = 0; w < warps; w++) begin
        logic [15:0] mask = ceu_rand::percent(10) ? 16'hFFFF : 16'(ceu_rand::next());
        env.send(arith_packet(env, w % contexts, progs[w%4].base, mask, 4, 16));
      end
      env.wait_done();
    end
  endtask

  // ------------------------------------------------------------------
  // occupancy: every mask under SCC and BCC
  // ------------------------------------------------------------------
  // Warp w sweeps the masks w, w + 16, w + 32 and so on, 16 masks a pass. Channel c of r3 holds
  // the mask shifted left by 31 - c, so its sign is the channel's bit of the mask and an add
  // steps it. Bits 0 to 3 are the warp's own for the whole sweep, and bits 8 to 15 hold for a
  // pass, so each mask steps and compares channels 4 to 7 alone (p2, one pipe cycle each) and
  // each pass steps channels 8 to 15 (p3). The pass count is a float on the FPU.
  localparam int SweepUnroll = 16;

  static function int sweep_passes(int masks, int warp);
    int span = 16 * SweepUnroll;
    return (masks - warp <= span) ? 1 : (masks - warp + span - 1) / span;
  endfunction

  static function ceu_prog mask_sweep_program(ceu_env env, int masks);
    ceu_prog prog = env.new_program();
    int loop_at;
    int break_at;
    logic [31:0] body;
    // r0 first mask of the warp, r6 and r7 FP sources, r5 and r8 accumulators
    void'(prog.add(ceu_prog::s2r(2, `CEU_S2R_CHANNEL)));
    void'(prog.add(ceu_prog::mov_imm(11, 31)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_ISUB, 11, 11, 2)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_SHL, 3, 0, 11)));
    void'(prog.add(ceu_prog::mov_imm(12, 16)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_SHL, 12, 12, 11)));
    void'(prog.add(ceu_prog::mov_imm(14, 16 * SweepUnroll)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_SHL, 14, 14, 11)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_I2F, 13, 0)));

    // Select quad 1 (p2) and quads 2 and 3 (p3), and guard the first mask
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_SHR, 15, 2, 2)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 2, 15, 1, `CEU_CMP_EQ)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 3, 15, 2, `CEU_CMP_GE)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 0, 3, 0, `CEU_CMP_LT)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    body = prog.here();

    // Count the pass
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_FADD, 13, 13, float_bits(real'(16 * SweepUnroll)))));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_FCMP, 1, 13, float_bits(real'(masks)),
                                         `CEU_CMP_GE)));

    // Run each mask under p0, then step to the next
    for (int k = 0; k < SweepUnroll; k++) begin
      void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FFMA, 5, 6, 7, 5), 0, 0)));
      void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IADD, 8, 8, 3), 0, 0)));
      void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IADD, 3, 3, 12), 2, 0)));
      if (k == SweepUnroll - 1) begin
        void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IADD, 3, 3, 14), 3, 0)));
        void'(prog.add(ceu_prog::guarded(
                       ceu_prog::compare_imm(`CEU_OP_ICMP, 0, 3, 0, `CEU_CMP_LT), 3, 0)));
      end
      void'(prog.add(ceu_prog::guarded(
                     ceu_prog::compare_imm(`CEU_OP_ICMP, 0, 3, 0, `CEU_CMP_LT), 2, 0)));
    end
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 1, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body)));
    prog.set_target(loop_at, prog.here());

    // Read back every channel of both accumulators
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 9, 8, 0)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_FADD, 10, 5, 0)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task occupancy(ceu_env env);
    logic [1:0] modes[2] = '{`CEU_MODE_SCC, (`CEU_MODE_BCC)};
    ceu_prog prog;
    int masks;
    string only;
    longint unsigned fpu_want = 0;
    if (!$value$plusargs("MASKS=%d", masks)) masks = 65536;
    prog = mask_sweep_program(env, masks);

    // FPU occupancies of one sweep: the conversion, the pass count and compare, an FFMA a mask
    // and the read-back, less the FFMA of mask 0, which takes no pipe cycle
    for (int w = 0; w < 16; w++) fpu_want += 2 + (2 + SweepUnroll) * sweep_passes(masks, w);
    fpu_want--;
    setup(env, 1);
    foreach (modes[m]) begin
      longint unsigned fpu_before = env.scoreboard.occupancy_records[0];
      if ($value$plusargs("MODE=%s", only) && only != mode_name(modes[m])) continue;
      set_mode(env, modes[m]);
      for (int w = 0; w < 16; w++) begin
        ceu_warp_packet p = arith_packet(env, 0, prog.base, 16'hFFFF, 2, 9);
        for (int c = 0; c < `CEU_CHANNELS; c++) begin
          p.payload[0][c] = w;
          p.payload[5][c] = 0;
          p.payload[8][c] = 0;
        end
        env.send(p);
      end
      env.wait_done();
      $display("occupancy %s: %0d FPU and %0d INT instructions checked for pipe cycles", mode_name(
               modes[m]), env.scoreboard.occupancy_records[0], env.scoreboard.occupancy_records[1]);
      ceu_obs::check(env.scoreboard.occupancy_records[0] - fpu_before == fpu_want, $sformatf(
                     "occupancy %s: %0d FPU pipe occupancies in the sweep, expected %0d",
                     mode_name(modes[m]), env.scoreboard.occupancy_records[0] - fpu_before,
                     fpu_want));
    end
    env.apb.enable_context(1);
    foreach (modes[m]) begin
      if ($value$plusargs("MODE=%s", only) && only != mode_name(modes[m])) continue;
      empty_slot(env, modes[m]);
    end
  endtask

  // ------------------------------------------------------------------
  // The issue slot of an all-disabled instruction, seen through the DRR charge
  // ------------------------------------------------------------------
  static function ceu_prog slot_program(ceu_env env, bit empty, int iterations);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    open_counted_loop(prog, loop_at, body);
    // p0 is clear from launch, so a guard on it empties the execution mask
    for (int i = 0; i < 16; i++) begin
      logic [127:0] word = ceu_prog::alu(`CEU_OP_FFMA, 8 + i % 8, 4, 5, 6);
      void'(prog.add(empty ? ceu_prog::guarded(word, 0, 0) : word));
    end
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  // Context 0 issues only all-disabled FFMAs and context 1 only full-mask FFMAs of four pipe
  // cycles, both with weight 1 and saturating the FPU port. DRR equalises the cycles charged to
  // the two contexts. Each all-disabled FFMA retires at issue with the issue-slot cycles its
  // schedule counts: one under SCC and none under BCC.
  static task empty_slot(ceu_env env, logic [1:0] mode);
    ceu_prog empty_prog;
    ceu_prog full_prog;
    longint unsigned first;
    longint unsigned last;
    longint unsigned grants[2] = '{0, 0};
    longint unsigned busy_start;
    longint unsigned busy;
    int launched;
    real charge;
    real want = (mode == `CEU_MODE_BCC) ? 0.0 : 1.0;
    int wrong_charge = 0;
    int iterations;
    if (!$value$plusargs("SLOT_ITERATIONS=%d", iterations)) iterations = 40;
    empty_prog = slot_program(env, 1, iterations);
    full_prog = slot_program(env, 0, iterations);
    set_mode(env, mode);
    launched = env.scoreboard.launches;
    for (int w = 0; w < 16; w++)
      env.send(arith_packet(env, w % 2, (w % 2) ? full_prog.base : empty_prog.base, 16'hFFFF, 4, 8));

    // Steady state: from the last launch until the first warp leaves
    wait (env.scoreboard.launches == launched + 16);
    env.scoreboard.history = {};
    env.scoreboard.keep_history = 1;
    first = ceu_obs::cycle;
    busy_start = ceu_obs::busy[0];
    begin
      longint unsigned beats = env.scoreboard.done_beats;
      int errors = ceu_obs::errors;
      wait (env.scoreboard.done_beats > beats || ceu_obs::errors > errors);
    end
    last = ceu_obs::cycle;
    busy = ceu_obs::busy[0] - busy_start;
    env.scoreboard.keep_history = 0;
    foreach (env.scoreboard.history[i]) begin
      ceu_retire_t ev = env.scoreboard.history[i];
      if (ev.op != `CEU_OP_FFMA) continue;
      if (ev.port == `CEU_RET_FPU_ISS && ev.ctx == 0) begin
        grants[0]++;
        if (real'(ev.charge) != want) wrong_charge++;
      end
      if (ev.port == `CEU_RET_FPU_WB && ev.ctx == 1) grants[1]++;
    end
    env.wait_done();

    charge = (grants[0] == 0) ? -1.0 : 4.0 * real'(grants[1]) / real'(grants[0]);
    $display(
        "occupancy %s empty slot: %0d cycles, %0d empty and %0d full FFMAs issued, %0d FPU busy cycles, arbiter cycles per empty FFMA %.3f, slot cycles each %.0f",
        mode_name(mode), last - first, grants[0], grants[1], busy, charge, want);
    ceu_obs::check(last - first >= 2000 && grants[0] >= 1000, $sformatf(
                   "empty slot %s: steady state of %0d cycles and %0d empty FFMAs is too short",
                   mode_name(mode), last - first, grants[0]));
    // The empty FFMAs take no pipe cycle, so every busy cycle belongs to a full one
    ceu_obs::check(busy <= 4 * (grants[1] + 2 * `CEU_ALU_COLLECTORS) &&
                       busy + 4 * 2 * `CEU_ALU_COLLECTORS >= 4 * grants[1], $sformatf(
                   "empty slot %s: %0d FPU busy cycles for %0d full FFMAs", mode_name(mode), busy,
                   grants[1]));
    // The issue stage reports the slot cycles of an instruction that retires at issue
    ceu_obs::check(wrong_charge == 0, $sformatf(
                   "empty slot %s: %0d of %0d all-disabled FFMAs report a charge other than %.0f",
                   mode_name(mode), wrong_charge, grants[0], want));
  endtask

  static task benchmark(ceu_env env);
    ceu_prog prog;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    longint unsigned start_busy[2];
    real fraction[2];
    logic [31:0] cycles;
    logic [31:0] counted[2];
    int iterations;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 40;
    prog = busy_program(env, 32, iterations);
    setup(env, 1);
    set_mode(env, `CEU_MODE_SCC);
    for (int w = 0; w < 16; w++) env.send(arith_packet(env, 0, prog.base, 16'hFFFF, 4, 8));

    // Steady state: from the last launch until the first warp leaves
    wait (env.scoreboard.launches == 16);
    repeat (200) @(posedge env.ctl_vif.clk);
    env.apb.write(`CEU_REG_PERF_CLEAR, 1);
    start_cycle = ceu_obs::cycle;
    start_busy  = ceu_obs::busy;
    wait (env.scoreboard.done_beats > 0 || ceu_obs::errors > 0);
    end_cycle = ceu_obs::cycle;
    for (int p = 0; p < 2; p++)
      fraction[p] = real'(ceu_obs::busy[p] - start_busy[p]) / real'(end_cycle - start_cycle);

    // The busy counters must tell the same story as the pipe observation
    env.apb.read(`CEU_REG_CYCLES, cycles);
    env.apb.read(`CEU_REG_FPU_BUSY, counted[0]);
    env.apb.read(`CEU_REG_INT_BUSY, counted[1]);
    for (int p = 0; p < 2; p++) begin
      real from_counter = real'(counted[p]) / real'(cycles);
      ceu_obs::check(from_counter - fraction[p] < 0.01 && fraction[p] - from_counter < 0.01,
                     $sformatf(
                     "%s busy counter gives %.3f, pipe observation %.3f",
                     p ? "INT" : "FPU",
                     from_counter,
                     fraction[p]
                     ));
    end
    env.wait_done();
    $display("benchmark: %0d cycles of steady state, FPU busy %.3f, INT busy %.3f (target 0.85)",
             end_cycle - start_cycle, fraction[0], fraction[1]);
    $display("benchmark: counters %0d cycles, FPU busy %0d, INT busy %0d", cycles, counted[0],
             counted[1]);
    ceu_obs::check(end_cycle - start_cycle >= 1000, "steady state shorter than 1000 cycles");
    ceu_obs::check(fraction[0] >= 0.85, $sformatf("FPU busy %.3f below 0.85", fraction[0]));
    ceu_obs::check(fraction[1] >= 0.85, $sformatf("INT busy %.3f below 0.85", fraction[1]));
  endtask

  // ------------------------------------------------------------------
  // launch-time: dispatch header accepted to the first issue of the warp
  // ------------------------------------------------------------------
  static task launch_time(ceu_env env);
    ceu_prog prog = env.new_program();
    int registers[2] = '{32, 256};
    // p0 is clear from launch, so the first instruction is all-disabled and retires at issue
    void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FFMA, 1, 0, 0, 0), 0, 0)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    setup(env, 1);
    env.dispatch.gap_percent = 0;

    // Warm the instruction cache with one run of the kernel
    env.send(env.packet(0, prog.base, 16'hFFFF, 1, 1));
    env.wait_done();

    foreach (registers[i]) begin
      ceu_warp_packet p = env.packet(0, prog.base, 16'hFFFF, registers[i] / 8, 1);
      longint unsigned header_cycle;
      longint unsigned issue_cycle = 0;
      int payload = 1;
      int bound = 4 * payload + (registers[i] + 3) / 4 + 16;
      env.scoreboard.history = {};
      env.scoreboard.keep_history = 1;
      fork
        env.send(p);
      join_none

      // The first handshake on the idle stream is the header
      do @(negedge env.ctl_vif.clk); while (!(env.dispatch_vif.tvalid && env.dispatch_vif.tready));
      header_cycle = ceu_obs::cycle + 1;
      env.wait_done();
      env.scoreboard.keep_history = 0;
      foreach (env.scoreboard.history[j]) begin
        ceu_retire_t ev = env.scoreboard.history[j];
        if (ev.pc == prog.base && ev.port == `CEU_RET_FPU_ISS && ev.cycle > header_cycle) begin
          issue_cycle = ev.cycle;
          break;
        end
      end
      ceu_obs::check(issue_cycle != 0, $sformatf(
                     "launch-time: no issue of the first instruction seen for %0d registers",
                     registers[i]));
      if (issue_cycle == 0) continue;
      $display("launch-time: %0d registers, %0d payload register: %0d cycles (bound %0d)",
               registers[i], payload, issue_cycle - header_cycle, bound);
      ceu_obs::check(issue_cycle - header_cycle <= bound, $sformatf(
                     "launch-time: %0d registers take %0d cycles from header to first issue, bound %0d",
                     registers[i], issue_cycle - header_cycle, bound));
    end
  endtask

  // ------------------------------------------------------------------
  // corner cases
  // ------------------------------------------------------------------
  static task corner(ceu_env env);
    ceu_prog empty_prog = env.new_program();
    ceu_prog lone_prog = env.new_program();
    ceu_prog bank_prog = env.new_program();
    ceu_prog noise_prog = env.new_program();
    logic [1:0] modes[2] = '{`CEU_MODE_SCC, (`CEU_MODE_BCC)};
    int producer_seq;
    int waiter_seq;

    // Empty instructions: p0 is all clear at launch
    void'(empty_prog.add(ceu_prog::guarded(ceu_prog::alu_imm(`CEU_OP_IADD, 2, 1, 5), 0, 0)));
    void'(empty_prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 3, 2, 1)));
    void'(empty_prog.add(ceu_prog::alu(`CEU_OP_FFMA, 4, 5, 6, 7)));
    void'(empty_prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FADD, 8, 4, 4), 0, 0)));
    void'(empty_prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IADD, 4, 9, 9), 0, 0)));
    void'(empty_prog.add(ceu_prog::alu(`CEU_OP_FADD, 10, 4, 8)));
    void'(empty_prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(empty_prog));

    // Lone channel 15 through both pipes
    void'(lone_prog.add(ceu_prog::alu(`CEU_OP_FFMA, 4, 1, 2, 3)));
    void'(lone_prog.add(ceu_prog::alu(`CEU_OP_IMAD, 5, 1, 2, 3)));
    void'(lone_prog.add(ceu_prog::alu(`CEU_OP_FADD, 6, 4, 4)));
    void'(lone_prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(lone_prog));

    // Sources r4, r8 and r12 share one bank in every slot; r8 is rewritten next
    void'(bank_prog.add(ceu_prog::alu(`CEU_OP_FFMA, 16, 4, 8, 12)));
    void'(bank_prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 8, 1, 1)));
    void'(bank_prog.add(ceu_prog::alu(`CEU_OP_FFMA, 17, 4, 8, 12)));
    void'(bank_prog.add(ceu_prog::alu(`CEU_OP_FADD, 18, 16, 17)));
    void'(bank_prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(bank_prog));

    // Other warps writing every bank at the same time
    for (int i = 0; i < 24; i++)
      void'(noise_prog.add(ceu_prog::alu(`CEU_OP_FFMA, 16 + i % 8, i % 8, 8 + i % 4, 12)));
    void'(noise_prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(noise_prog));

    setup(env, 1);
    env.scoreboard.keep_history = 1;
    foreach (modes[m]) begin
      set_mode(env, modes[m]);
      env.send(arith_packet(env, 0, empty_prog.base, 16'hFFFF, 2, 10));
      env.send(arith_packet(env, 0, lone_prog.base, 16'h8000, 1, 4));
      for (int w = 0; w < 6; w++) env.send(arith_packet(env, 0, noise_prog.base, 16'hFFFF, 3, 16));
      env.send(arith_packet(env, 0, bank_prog.base, 16'hFFFF, 3, 16));
      env.send(arith_packet(env, 0, bank_prog.base, 16'h0F0F, 3, 16));
      env.wait_done();
    end

    // An empty instruction retires only after the write it depends on
    check_order(env, empty_prog.base, 2, 3, "empty FADD read of pending r4");
    check_order(env, empty_prog.base, 2, 4, "empty IADD write of pending r4");
  endtask

  // The retire of instruction `later` must not come before that of `earlier`
  static function void check_order(ceu_env env, logic [31:0] base, int earlier, int later,
                                   string what);
    longint unsigned when[int];
    int pairs = 0;
    foreach (env.scoreboard.history[i]) begin
      ceu_retire_t ev = env.scoreboard.history[i];
      if (ev.pc == base + 16 * earlier) when[ev.slot] = ev.cycle;
      if (ev.pc == base + 16 * later && when.exists(ev.slot)) begin
        pairs++;
        ceu_obs::check(
            ev.cycle >= when[ev.slot], $sformatf(
            "%s: retired at %0d before its producer at %0d", what, ev.cycle, when[ev.slot]));
        when.delete(ev.slot);
      end
    end
    ceu_obs::check(pairs > 0, $sformatf("%s: no instance observed", what));
  endfunction
endclass
