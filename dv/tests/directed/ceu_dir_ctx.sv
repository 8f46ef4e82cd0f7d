// Directed tests of dispatch, contexts and isolation

class ceu_dir_ctx;

  // Spin for r0 iterations, then exit
  static function ceu_prog spin_program(ceu_env env);
    ceu_prog prog = env.new_program();
    int loop_at;
    int break_at;
    logic [31:0] top;
    void'(prog.add(ceu_prog::mov_imm(1, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    top = prog.here();
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 1, 1, 1)));
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 0, 1, 0, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 0, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, top)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2, 1, 3)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static function ceu_warp_packet spin_packet(ceu_env env, ceu_prog prog, int ctx, int blocks,
                                              int iterations, logic [15:0] mask = 16'h0001,
                                              int warps = 1, bit first = 1);
    ceu_warp_packet p = ceu_dir::packet(env, ctx, prog.base, mask, blocks, 1, warps, first);
    ceu_dir::fill(p, 0, iterations);
    return p;
  endfunction

  // ------------------------------------------------------------------
  // r2-fragment
  // ------------------------------------------------------------------
  static task r2_fragment(ceu_env env);
    ceu_prog spin = spin_program(env);
    ceu_prog bar = ceu_dir::load_case(env, "barrier", 32'h0021_0000);
    int sizes[10] = '{32, 24, 32, 24, 32, 24, 32, 24, 16, 16};
    int quota_warps[4] = '{16, 4, 16, 16};
    int quota_blocks[4] = '{256, 64, 32, 256};
    int fit_tags[$];
    int held_tag;
    longint unsigned offered;
    longint unsigned stalls;
    ceu_warp_packet p;
    logic [31:0] header_low;
    logic [31:0] header_pc;

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 600_000);
    env.watchdog_cycles = 40000;
    for (int c = 0; c < 4; c++) ceu_dir::enable(env, c, quota_warps[c], quota_blocks[c]);
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 32'hFF);
    ceu_dir::idle(env, 4);
    ceu_dir::check_headroom(env, quota_warps, quota_blocks, "empty pool");

    ceu_dir::note("ten workgroups fill the pool, the odd ones retire at once");
    foreach (sizes[i]) ceu_dir::send(env, spin_packet(env, spin, 0, sizes[i], (i % 2) ? 1 : 2400 + 100 * i));
    ceu_dir::note("one long warp in context 1");
    ceu_dir::send(env, spin_packet(env, spin, 1, 8, 40000));
    while (ceu_dir::count_done(0, `CEU_DONE_OK) < 5) ceu_dir::idle(env, 10);
    ceu_dir::idle(env, 20);
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_OK) == 5, "a long warp of context 0 ended early");
    ceu_dir::check_headroom(env, quota_warps, quota_blocks, "alternate warps retired");

    ceu_dir::note("lowering context 0's quota below its use reads as zero headroom");
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_QUOTA), 32'h0010_0002);
    ceu_dir::idle(env, 3);
    quota_warps[0] = 2;
    quota_blocks[0] = 16;
    ceu_dir::check_headroom(env, quota_warps, quota_blocks, "quota lowered");
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_QUOTA), 32'h0100_0010);
    quota_warps[0] = 16;
    quota_blocks[0] = 256;

    // The free blocks are 256 - 144 - 8 = 104, with 10 slots free
    begin
      int used_warps[4];
      int used_blocks[4];
      int free_blocks = `CEU_BLOCKS;
      ceu_dir::live_usage(env, used_warps, used_blocks);
      foreach (used_blocks[c]) free_blocks -= used_blocks[c];
      ceu_dir::check(free_blocks == 104, $sformatf("%0d blocks free, expected 104", free_blocks));
    end
    ceu_dir::note("a workgroup of 8 warps of 13 blocks needs exactly the 104 free blocks");
    for (int w = 0; w < 8; w++) begin
      p = ceu_dir::packet(env, 0, bar.base, 16'hFFFF, 13, 2, 8, w == 0);
      ceu_dir::fill(p, 0, 0);
      ceu_dir::fill(p, 1, (w == 7) ? 400 : 2);
      fit_tags.push_back(p.tag);
      ceu_dir::send(env, p);
    end
    while (env.scoreboard.launches < 19) ceu_dir::idle(env, 1);
    ceu_dir::idle(env, 3);
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_OK) == 5,
                   "the exact-fit workgroup was placed only after a long warp left");
    ceu_dir::check_headroom(env, quota_warps, quota_blocks, "pool full");

    ceu_dir::note("a workgroup of 8 blocks in context 3 must wait for blocks to free");
    p = spin_packet(env, spin, 3, 8, 1);
    held_tag = p.tag;
    offered = ceu_dir::now();
    stalls = ceu_dir_obs::dispatch_stalls;
    ceu_dir::send(env, p);
    begin
      longint signed launched;
      int frees = 0;
      while (ceu_dir::launch_cycle(held_tag) < 0) ceu_dir::idle(env, 1);
      launched = ceu_dir::launch_cycle(held_tag);
      foreach (ceu_dir::dones[i])
      if (ceu_dir::dones[i].cycle >= offered && ceu_dir::dones[i].cycle <= launched) frees++;
      ceu_dir::check(frees > 0, "the held workgroup was placed with no block freed");
      ceu_dir::check(ceu_dir_obs::dispatch_stalls > stalls, "the stream was never held");
      ceu_dir::note($sformatf("held for %0d cycles", launched - offered));
    end
    while (ceu_dir::count_done(0, `CEU_DONE_OK) < 18 || ceu_dir::count_done(3, `CEU_DONE_OK) < 1)
      ceu_dir::idle(env, 10);
    ceu_dir::check(ceu_dir::count_done(1, `CEU_DONE_OK) == 0, "the long warp of context 1 ended early");

    ceu_dir::note("workgroups over their quota: warps in context 1, blocks in 2, BLOCKS above 32 in 3");
    env.scoreboard.draining[1] = 1;
    env.scoreboard.draining[2] = 1;
    env.scoreboard.draining[3] = 1;
    for (int w = 0; w < 5; w++) begin
      p = spin_packet(env, spin, 1, 4, 1, 16'hFFFF, 5, w == 0);
      if (w == 0) begin
        header_low = p.header()[31:0];
        header_pc = p.pc;
      end
      ceu_dir::send(env, p);
    end
    for (int w = 0; w < 2; w++) ceu_dir::send(env, spin_packet(env, spin, 2, 24, 1, 16'hFFFF, 2, w == 0));
    ceu_dir::send(env, spin_packet(env, spin, 3, 33, 1, 16'hFFFF, 1, 1));
    for (int c = 1; c < 4; c++) ceu_dir::wait_state(env, c, `CEU_CTX_HALTED);
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FCAUSE), 32'h8000_0000 | `CEU_FAULT_QUOTA,
                        "C_FCAUSE of context 1");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FPC), header_pc, "C_FPC of context 1");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FADDR), header_low, "C_FADDR of context 1");
    ceu_dir::expect_reg(env, ceu_dir::creg(2, `CEU_REG_C_FCAUSE), 32'h8000_0000 | `CEU_FAULT_QUOTA,
                        "C_FCAUSE of context 2");
    ceu_dir::expect_reg(env, ceu_dir::creg(3, `CEU_REG_C_FCAUSE), 32'h8000_0000 | `CEU_FAULT_QUOTA,
                        "C_FCAUSE of context 3");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 32'hEE, "IRQ_STATUS after three quota faults");
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_CTRL), `CEU_CTX_ENABLED,
                        "context 0 unaffected", 32'h3);

    ceu_dir::note("a dispatch to the halted context 1 is dropped without a second fault");
    ceu_dir::send(env, spin_packet(env, spin, 1, 4, 1));
    ceu_dir::finish_all(env);
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_DROPPED), 6, "C_DROPPED of context 1");
    ceu_dir::expect_reg(env, ceu_dir::creg(2, `CEU_REG_C_DROPPED), 2, "C_DROPPED of context 2");
    ceu_dir::expect_reg(env, ceu_dir::creg(3, `CEU_REG_C_DROPPED), 1, "C_DROPPED of context 3");
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_DROPPED), 0, "C_DROPPED of context 0");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FCAUSE), 32'h8000_0000 | `CEU_FAULT_QUOTA,
                        "C_FCAUSE of context 1 after the drop");
    ceu_dir::expected_drops = 9;
    ceu_dir::check(ceu_dir::count_done(1, `CEU_DONE_DROPPED) == 6 &&
                   ceu_dir::count_done(2, `CEU_DONE_DROPPED) == 2 &&
                   ceu_dir::count_done(3, `CEU_DONE_DROPPED) == 1, "DROPPED beats per context");
    ceu_dir::check(ceu_dir::count_done(1, `CEU_DONE_FAULTED) == 1,
                   "the long warp of context 1 did not end FAULTED");
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_OK) == 18, "context 0 lost warps");
    ceu_dir::check_headroom(env, quota_warps, quota_blocks, "drained");
  endtask


  // ------------------------------------------------------------------
  // r3-reenable
  // ------------------------------------------------------------------
  static function ceu_prog straight_program(ceu_env env, logic [31:0] base, int length);
    ceu_prog prog = new(base);
    for (int i = 0; i < length; i++)
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2 + i % 6, 2 + (i + 5) % 6, i)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task r3_reenable(ceu_env env);
    ceu_prog old_prog = ceu_dir::load_case(env, "r3_old", 32'h0030_0000);
    ceu_prog new_prog;
    ceu_prog inval_prog;
    ceu_prog stream;
    int started;
    longint unsigned enabled_at;
    longint unsigned inval_at;
    int checked = 0;
    bit refetched;
    logic [31:0] in_flight[$];

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 400_000);
    ceu_dir::enable(env, 0);
    ceu_dir::enable(env, 1);

    ceu_dir::note("two warps of context 0 spin in the old code");
    for (int w = 0; w < 2; w++) begin
      ceu_warp_packet p = ceu_dir::packet(env, 0, old_prog.base, 16'hFFFF, 1, 2);
      ceu_dir::fill(p, 1, 100000);
      ceu_dir::send(env, p);
    end
    started = ceu_dir::events.size();
    while (ceu_dir::events.size() < started + 60) ceu_dir::idle(env, 10);
    env.scoreboard.killed[0] = 1;
    ceu_dir::command(env, 0, `CEU_CCTRL_KILL);
    ceu_dir::wait_state(env, 0, `CEU_CTX_HALTED);
    ceu_dir::finish_all(env);
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_KILLED) == 2, "the old warps did not end KILLED");
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_FCAUSE), 32'h8000_0000 | `CEU_FAULT_KILL,
                        "C_FCAUSE after KILL");
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_FPC), 0, "C_FPC after KILL");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 32'h10, "IRQ_STATUS after KILL");

    ceu_dir::note("new code at the same addresses, context 0 enabled again");
    new_prog = ceu_dir::load_case(env, "r3_new", 32'h0030_0000);
    ceu_dir::check(new_prog.words.size() >= old_prog.words.size(), "new code shorter than the old");
    enabled_at = ceu_dir::now();
    ceu_dir::enable(env, 0);
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_FCAUSE), 0, "C_FCAUSE after ENABLE");
    for (int w = 0; w < 3; w++) ceu_dir::send(env, ceu_dir::packet(env, 0, new_prog.base, 16'(ceu_rand::next()) | 16'h1, 2, 2));
    ceu_dir::finish_all(env);
    foreach (ceu_dir::events[i]) begin
      ceu_retire_t ev = ceu_dir::events[i].ev;
      if (ev.cycle < enabled_at || ev.ctx != 0 || ev.port == `CEU_RET_DISPATCH) continue;
      checked++;
      ceu_dir::check(ev.op == new_prog.words[(ev.pc - new_prog.base) / 16][`CEU_I_OP], $sformatf(
                     "context 0 retired opcode %h at %h after the rewrite", ev.op, ev.pc));
    end
    ceu_dir::check(checked >= 3 * 11, $sformatf("only %0d instructions ran after the rewrite", checked));
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_OK) == 3, "the new warps did not end OK");

    ceu_dir::note("context 1 runs code that is then rewritten and invalidated");
    void'(ceu_dir::load_case(env, "r3_inval_c", 32'h0031_0000));
    ceu_dir::send(env, ceu_dir::packet(env, 1, 32'h0031_0000, 16'hFFFF, 1, 0));
    ceu_dir::finish_all(env);
    void'(ceu_dir::load_case(env, "r3_inval_d", 32'h0031_0000));
    inval_at = ceu_dir::now();
    ceu_dir::command(env, 1, `CEU_CCTRL_INVAL);
    wait_not_busy(env, 1);
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_CTRL), `CEU_CTX_ENABLED, "state after INVAL", 32'h13);
    ceu_dir::send(env, ceu_dir::packet(env, 1, 32'h0031_0000, 16'hFFFF, 1, 0));
    ceu_dir::finish_all(env);
    refetched = 0;
    foreach (ceu_dir_obs::fills[i])
    if (ceu_dir_obs::fills[i].cycle > inval_at && ceu_dir_obs::fills[i].addr == 32'h0031_0000) refetched = 1;
    ceu_dir::check(refetched, "the rewritten line was not fetched again after INVAL");
    ceu_dir::check(ceu_dir::count_done(1, `CEU_DONE_OK) == 2, "context 1 warps did not end OK");

    ceu_dir::note("INVAL while fills of context 1 are in flight");
    env.ifetch.min_latency = 300;
    env.ifetch.max_latency = 320;
    stream = straight_program(env, 32'h0032_0000, 64);
    begin
      int fills_before = ceu_dir_obs::fills.size();
      bit seen = 0;
      ceu_dir::send(env, ceu_dir::packet(env, 1, stream.base, 16'hFFFF, 1, 0));
      while (!seen) begin
        ceu_dir::idle(env, 1);
        for (int i = fills_before; i < ceu_dir_obs::fills.size(); i++)
        if (ceu_dir_obs::fills[i].ctx == 1 && ceu_dir_obs::fills[i].addr[31:16] == 16'h0032) seen = 1;
      end
    end
    ceu_dir::idle(env, 8);
    inval_at = ceu_dir::now();
    ceu_dir::command(env, 1, `CEU_CCTRL_INVAL);
    foreach (ceu_dir_obs::fills[i])
    if (ceu_dir_obs::fills[i].ctx == 1 && ceu_dir_obs::fills[i].addr[31:16] == 16'h0032 &&
        ceu_dir_obs::fills[i].addr < stream.base + 16 * stream.words.size() &&
        ceu_dir_obs::fills[i].cycle + 290 > inval_at)
      in_flight.push_back(ceu_dir_obs::fills[i].addr);
    wait_not_busy(env, 1);
    ceu_dir::finish_all(env);
    ceu_dir::send(env, ceu_dir::packet(env, 1, stream.base, 16'h00FF, 1, 0));
    ceu_dir::finish_all(env);
    ceu_dir::check(in_flight.size() > 0, "no fill was in flight at the INVAL");
    foreach (in_flight[k]) begin
      refetched = 0;
      foreach (ceu_dir_obs::fills[i])
      if (ceu_dir_obs::fills[i].cycle > inval_at + 2 && ceu_dir_obs::fills[i].addr == in_flight[k] &&
          ceu_dir_obs::fills[i].ctx == 1)
        refetched = 1;
      ceu_dir::check(refetched, $sformatf("line %h, in flight at the INVAL, was installed", in_flight[k]));
    end
    ceu_dir::note($sformatf("%0d lines were in flight at the INVAL", in_flight.size()));
    ceu_dir::check(ceu_dir::count_done(1, `CEU_DONE_OK) == 4, "context 1 warps did not end OK");
  endtask

  static task wait_not_busy(ceu_env env, int ctx);
    logic [31:0] value;
    int polls = 0;
    do begin
      ceu_dir::rd(env, ceu_dir::creg(ctx, `CEU_REG_C_CTRL), value);
      polls++;
    end while (value[4] && polls < 2000);
    ceu_dir::check(!value[4], $sformatf("context %0d still busy after %0d polls", ctx, polls));
  endtask

  // ------------------------------------------------------------------
  // kill-drain
  // ------------------------------------------------------------------
  static task kill_drain(ceu_env env);
    ceu_prog bar = ceu_dir::load_case(env, "barrier", 32'h0021_0000);
    ceu_prog other = ceu_dir::load_case(env, "r6_ctrl_first", 32'h0020_0000);
    ceu_prog spin = spin_program(env);
    logic [31:0] bar_pc;
    int spins[4] = '{5, 5, 3000, 3000};
    int tags[$];
    longint unsigned kill_at;
    logic [31:0] issued_a;
    logic [31:0] issued_b;
    foreach (bar.words[i]) if (bar.words[i][`CEU_I_OP] == `CEU_OP_BAR) begin
      bar_pc = bar.base + 16 * i;
      break;
    end

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 400_000);
    for (int c = 0; c < 3; c++) ceu_dir::enable(env, c);
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 32'hFF);

    ceu_dir::note("context 1: two warps wait at a barrier for two that spin");
    for (int w = 0; w < 4; w++) begin
      ceu_warp_packet p = ceu_dir::packet(env, 1, bar.base, 16'hFFFF, 1, 2, 4, w == 0);
      ceu_dir::fill(p, 0, 0);
      ceu_dir::fill(p, 1, spins[w]);
      tags.push_back(p.tag);
      ceu_dir::send(env, p);
    end
    for (int w = 0; w < 2; w++) begin
      ceu_dir::send(env, ceu_dir::packet(env, 0, other.base, 16'(ceu_rand::next()), 4, 8));
      ceu_dir::send(env, spin_packet(env, spin, 2, 1, 50, 16'hFFFF));
    end
    while (ceu_dir::first_event(tags[0], bar_pc) < 0 || ceu_dir::first_event(tags[1], bar_pc) < 0)
      ceu_dir::idle(env, 5);

    ceu_dir::note("half of a second workgroup of context 1 is dispatched, then KILL");
    for (int w = 0; w < 2; w++) ceu_dir::send(env, spin_packet(env, spin, 1, 1, 5000, 16'hFFFF, 4, w == 0));
    env.scoreboard.killed[1] = 1;
    kill_at = ceu_dir::now();
    ceu_dir::command(env, 1, `CEU_CCTRL_KILL);
    for (int w = 0; w < 2; w++) ceu_dir::send(env, spin_packet(env, spin, 1, 1, 5000, 16'hFFFF, 4, 0));
    ceu_dir::wait_state(env, 1, `CEU_CTX_HALTED);
    ceu_dir::rd(env, ceu_dir::creg(1, `CEU_REG_C_ISSUED), issued_a);
    ceu_dir::idle(env, 200);
    ceu_dir::rd(env, ceu_dir::creg(1, `CEU_REG_C_ISSUED), issued_b);
    ceu_dir::check(issued_a == issued_b, $sformatf("context 1 issued %0d instructions while halted",
                                                   issued_b - issued_a));
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 32'h20, "IRQ_STATUS after KILL");
    ceu_dir::check(ceu_dir_obs::irq == 1, "irq low with kill-done enabled");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FCAUSE), 32'h8000_0000 | `CEU_FAULT_KILL,
                        "C_FCAUSE after KILL");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FPC), 0, "C_FPC after KILL");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FADDR), 0, "C_FADDR after KILL");

    ceu_dir::note("a dispatch to the halted context is dropped; others keep running");
    ceu_dir::send(env, spin_packet(env, spin, 1, 1, 1));
    for (int w = 0; w < 2; w++) ceu_dir::send(env, ceu_dir::packet(env, 2, other.base, 16'(ceu_rand::next()), 4, 8));
    ceu_dir::finish_all(env);
    foreach (ceu_dir::events[i])
    ceu_dir::check(ceu_dir::events[i].ev.ctx != 1 || ceu_dir::events[i].ev.cycle <= kill_at + 64,
                   $sformatf("context 1 retired pc %h at %0d, long after the KILL at %0d",
                             ceu_dir::events[i].ev.pc, ceu_dir::events[i].ev.cycle, kill_at));
    ceu_dir::check(ceu_dir::count_done(1, `CEU_DONE_KILLED) == 6, $sformatf(
                   "%0d KILLED beats in context 1, expected 6", ceu_dir::count_done(1, `CEU_DONE_KILLED)));
    ceu_dir::check(ceu_dir::count_done(1, `CEU_DONE_DROPPED) == 3, $sformatf(
                   "%0d DROPPED beats in context 1, expected 3", ceu_dir::count_done(1, `CEU_DONE_DROPPED)));
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_DROPPED), 3, "C_DROPPED of context 1");
    ceu_dir::expected_drops = 3;
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_OK) == 2 && ceu_dir::count_done(2, `CEU_DONE_OK) == 4,
                   "contexts 0 and 2 did not complete every warp OK");
    ceu_dir::expect_reg(env, `CEU_REG_CTX_STATE,
                        {20'd0, 2'd0, `CEU_CTX_ENABLED, 2'd0, `CEU_CTX_HALTED, 2'd0, `CEU_CTX_ENABLED},
                        "context states after the drain");
  endtask

  // ------------------------------------------------------------------
  // slm-window
  // ------------------------------------------------------------------
  static task slm_window(ceu_env env);
    ceu_prog spin = spin_program(env);
    ceu_dir::start(env);
    ceu_dir::watchdog(env, 100_000);

    ceu_dir::note("context 1 owns 4-8 KiB and runs; context 0 owns 0-4 KiB with no warps");
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_SLM_BASE), 32'h1000);
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_SLM_LIMIT), 32'h2000);
    ceu_dir::enable(env, 1);
    ceu_dir::send(env, spin_packet(env, spin, 1, 1, 10, 16'hFFFF));
    ceu_dir::finish_all(env);
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_BASE), 32'h0);
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h1000);
    ceu_dir::enable(env, 0);

    ceu_dir::note("extending context 0 to 0-8 KiB while it is ENABLED is refused");
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h2000, 1);
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h1000, "context 0 limit");
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_BASE), 32'h80, 1);
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_SLM_BASE), 32'h0, "context 0 base");

    ceu_dir::note("disabled, the extension still overlaps context 1");
    ceu_dir::command(env, 0, `CEU_CCTRL_DISABLE);
    ceu_dir::wait_state(env, 0, `CEU_CTX_DISABLED);
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h2000, 1);
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h1000, "context 0 limit");

    ceu_dir::note("context 1 halted and moved to 8-12 KiB; then context 0 may grow");
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_SLM_BASE), 32'h2000, 1);
    ceu_dir::command(env, 1, `CEU_CCTRL_KILL);
    ceu_dir::wait_state(env, 1, `CEU_CTX_HALTED);
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_SLM_BASE), 32'h2000);
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_SLM_LIMIT), 32'h3000);
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h2000);
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h2000, "context 0 limit");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_SLM_BASE), 32'h2000, "context 1 base");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_SLM_LIMIT), 32'h3000, "context 1 limit");
    ceu_dir::enable(env, 0);
    ceu_dir::send(env, spin_packet(env, spin, 0, 1, 10, 16'hFFFF));
    ceu_dir::finish_all(env);
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_OK) == 1 && ceu_dir::count_done(1, `CEU_DONE_OK) == 1,
                   "warps did not end OK");
  endtask

endclass
