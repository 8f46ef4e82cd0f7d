// Directed preemption flows

class ceu_dir_preempt_flow;

  // ------------------------------------------------------------------
  // Programs
  // ------------------------------------------------------------------

  // Count r1 up to r0, then one more instruction and EXIT
  static function void counted_loop(ceu_prog prog, int counter, int limit, int pred);
    int loop_at;
    int break_at;
    logic [31:0] top;
    void'(prog.add(ceu_prog::mov_imm(counter, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    top = prog.here();
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, counter, counter, 1)));
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, pred, counter, limit, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), pred, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, top)));
    prog.set_target(loop_at, prog.here());
  endfunction

  // Unit-stride loads: r2 holds each channel's address, r0 the passes, r5 the sum
  static function ceu_prog stream_program(ceu_env env, int loads);
    ceu_prog prog = env.new_program();
    int loop_at;
    int break_at;
    logic [31:0] top;
    void'(prog.add(ceu_prog::mov_imm(1, 0)));
    void'(prog.add(ceu_prog::mov_imm(5, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    top = prog.here();
    for (int k = 0; k < loads; k++) void'(prog.add(ceu_prog::ld(8 + k, 2, 64 * k, `CEU_SIZE_B32)));
    for (int k = 0; k < loads; k++) void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 5, 5, 8 + k)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2, 2, 64 * loads)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 1, 1, 1)));
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 0, 1, 0, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 0, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, top)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 6, 5, 1)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  // Packets of stream_program, one workgroup of `warps`, each warp on its own area
  static task stream_warps(ceu_env env, ceu_prog prog, int ctx, int warps, int passes, int loads,
                           logic [31:0] area);
    for (int w = 0; w < warps; w++) begin
      ceu_warp_packet p = ceu_dir::packet(env, ctx, prog.base, 16'hFFFF, 2, 3, warps, w == 0);
      logic [31:0] base = area + 32'h0001_0000 * w;
      ceu_dir::fill(p, 0, passes);
      foreach (p.payload[2][c]) p.payload[2][c] = base + 4 * c;
      for (int a = 0; a < passes * loads * 64; a += 4) env.preload(base + a, base ^ (a * 32'h9E37));
      ceu_dir_pre::send(env, p);
    end
  endtask

  // Every data read of the context accepted before the first image write had its data back
  static function void check_quiesced(ceu_env env, int ctx, string what);
    logic [31:0] base = ceu_dir_pre::image_base(ctx);
    longint unsigned first_write = 0;
    int late = 0;
    int reads = 0;
    bit any = 0;
    foreach (env.mem.log[i]) begin
      ceu_mem_txn t = env.mem.log[i];
      if (!t.write || t.addr < base || t.addr >= base + 32'h0003_0000) continue;
      if (!any || t.accepted_at < first_write) first_write = t.accepted_at;
      any = 1;
    end
    ceu_dir::check(any, $sformatf("%s: no image write in the log", what));
    foreach (env.mem.log[i]) begin
      ceu_mem_txn t = env.mem.log[i];
      if (t.write || t.user != ctx || (t.addr >= base && t.addr < base + 32'h0003_0000)) continue;
      if (t.accepted_at >= first_write) continue;
      reads++;
      if (t.finished_at == 0 || t.finished_at > first_write) late++;
    end
    ceu_dir::note($sformatf("%s: %0d reads of context %0d before the first image write", what,
                            reads, ctx));
    ceu_dir::check(late == 0, $sformatf(
                   "%s: %0d reads of context %0d still outstanding when the image was written",
                   what, late, ctx));
  endfunction

  // ------------------------------------------------------------------
  // preempt-loads: a stop with loads outstanding at the 170-cycle latency
  // ------------------------------------------------------------------
  static task loads(ceu_env env);
    ceu_prog prog = stream_program(env, 4);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    longint unsigned deadline;

    ceu_dir_pre::begin_test(env, 1_500_000, 2);
    env.mem.fixed_latency = 170;
    ceu_dir_pre::spinners(env, spin, 1, 2, 1, 3000);
    stream_warps(env, prog, 0, 4, 60, 4, 32'h0090_0000);
    ceu_dir_pre::wait_launches(env, 0, 4);

    // Preempt once at least eight loads of context 0 are in flight
    deadline = ceu_dir::now() + 20000;
    while (env.mem.reads_outstanding(0) < 8 && ceu_dir::now() < deadline) ceu_dir::idle(env, 1);
    ceu_dir::note($sformatf("%0d reads of context 0 outstanding at the PREEMPT",
                            env.mem.reads_outstanding(0)));
    ceu_dir::check(env.mem.reads_outstanding(0) >= 8, "fewer than eight loads were in flight");
    ceu_dir_pre::save(env, 0, 4, 8);
    check_quiesced(env, 0, "loads in flight");
    ceu_dir::idle(env, 500);
    ceu_dir_pre::restore(env, 0);
    ceu_dir_pre::finish(env);
    ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_OK) == 4, "the resumed warps did not end OK");
  endtask

  // ------------------------------------------------------------------
  // preempt-barrier: some warps of a workgroup at a BAR, others not (P1)
  // ------------------------------------------------------------------

  // r0 warp index, r7 spin passes. Each warp stores its value to SLM after the spin, meets the
  // others at the BAR and loads the value of the next warp.
  static function ceu_prog barrier_program(ceu_env env, output logic [31:0] store_pc,
                                           output logic [31:0] bar_pc,
                                           output logic [31:0] load_pc);
    ceu_prog prog = env.new_program();
    void'(prog.add(ceu_prog::s2r(4, `CEU_S2R_CHANNEL)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_SHL, 4, 4, 2)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_SHL, 5, 0, 6)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 3, 4, 5)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_SHL, 6, 0, 8)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 6, 6, 4)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 6, 6, 32'h5A00_0000)));
    counted_loop(prog, 1, 7, 0);
    store_pc = prog.here();
    void'(prog.add(ceu_prog::st(3, 0, 6, `CEU_SIZE_B32, 1)));
    bar_pc = prog.here();
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_BAR)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 8, 0, 1)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_AND, 8, 8, 3)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_SHL, 8, 8, 6)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 8, 8, 4)));
    load_pc = prog.here();
    void'(prog.add(ceu_prog::ld(9, 8, 0, `CEU_SIZE_B32, 1)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 10, 9, 0)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  // Cycle of a warp's retire at a PC, the last at or after `since`, or -1
  static function longint signed retire_at(int tag, logic [31:0] pc, longint unsigned since = 0);
    longint signed found = -1;
    foreach (ceu_dir::events[i])
    if (ceu_dir::events[i].tag == tag && ceu_dir::events[i].ev.pc == pc &&
        ceu_dir::events[i].ev.port != `CEU_RET_DISPATCH && ceu_dir::events[i].ev.cycle >= since)
      found = ceu_dir::events[i].ev.cycle;
    return found;
  endfunction

  // Whether a warp of context 1 holds a slot that one of the saved warps held
  static function bit slot_taken(int tags[4]);
    foreach (ceu_dir::events[i]) begin
      ceu_retire_t ev = ceu_dir::events[i].ev;
      if (ev.port != `CEU_RET_DISPATCH || ev.ctx != 1) continue;
      foreach (tags[w])
      if (ceu_dir_pre::agent.saved_slot.exists(tags[w]) &&
          ceu_dir_pre::agent.saved_slot[tags[w]] == ev.slot)
        return 1;
    end
    return 0;
  endfunction

  static task barrier(ceu_env env);
    logic [31:0] store_pc;
    logic [31:0] bar_pc;
    logic [31:0] load_pc;
    ceu_prog prog = barrier_program(env, store_pc, bar_pc, load_pc);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    int tags[4];
    longint signed stores[4];
    longint unsigned deadline;
    longint unsigned resumed;

    ceu_dir_pre::begin_test(env, 1_000_000, 0);
    env.set_slm_window(0, 0, 4096);
    ceu_dir::enable(env, 0);
    env.scoreboard.memref.zero_window(0);
    ceu_dir::enable(env, 1);

    ceu_dir::note("warps 0 and 1 reach the BAR at once, warps 2 and 3 spin first");
    for (int w = 0; w < 4; w++) begin
      ceu_warp_packet p = ceu_dir::packet(env, 0, prog.base, 16'hFFFF, 2, 8, 4, w == 0);
      foreach (p.payload[j]) ceu_dir::fill(p, j, 0);
      ceu_dir::fill(p, 0, w);
      ceu_dir::fill(p, 7, (w < 2) ? 0 : 2500);
      tags[w] = p.tag;
      ceu_dir_pre::send(env, p);
    end
    deadline = ceu_dir::now() + 20000;
    while ((retire_at(tags[0], store_pc) < 0 || retire_at(tags[1], store_pc) < 0) &&
           ceu_dir::now() < deadline)
      ceu_dir::idle(env, 4);
    ceu_dir_pre::require(env, retire_at(tags[1], store_pc) >= 0, "warps 0 and 1 never stored");
    ceu_dir::idle(env, 200);
    ceu_dir::check(retire_at(tags[2], store_pc) < 0 && retire_at(tags[3], store_pc) < 0,
                   "warps 2 and 3 stored before the PREEMPT, so no warp is caught before the BAR");
    ceu_dir::check(retire_at(tags[0], bar_pc) < 0, "warp 0 passed the BAR alone");
    ceu_dir_pre::save(env, 0, 4, 8);

    // Send context 1 warps until one holds a slot of the saved workgroup, at most twelve
    ceu_dir::note("context 1 takes a slot of the saved workgroup, so it resumes in other slots");
    for (int k = 0; k < 12 && !slot_taken(tags); k++) begin
      ceu_dir_pre::spinners(env, spin, 1, 1, 2, 3000);
      ceu_dir_pre::wait_launches(env, 1, k + 1);
    end
    ceu_dir::check(slot_taken(tags), "no warp of context 1 was placed in a slot of the saved workgroup");
    resumed = ceu_dir::now();
    ceu_dir_pre::restore(env, 0);
    ceu_dir_pre::finish(env);

    // The BAR held every warp until the last stored, and each load saw its neighbour's value
    foreach (tags[w]) stores[w] = retire_at(tags[w], store_pc);
    foreach (tags[w]) begin
      longint signed bar = retire_at(tags[w], bar_pc, resumed);
      longint signed load = retire_at(tags[w], load_pc, resumed);
      ceu_dir::check(bar >= 0, $sformatf("warp %0d: no BAR retired after the resume", w));
      foreach (stores[v])
        ceu_dir::check(stores[v] >= 0 && load > stores[v], $sformatf(
                       "warp %0d loaded in cycle %0d, warp %0d stored in cycle %0d", w, load, v,
                       stores[v]));
      foreach (ceu_dir::events[i]) begin
        ceu_retire_t ev = ceu_dir::events[i].ev;
        if (ceu_dir::events[i].tag != tags[w] || ev.pc != load_pc || ev.op != `CEU_OP_LD) continue;
        for (int c = 0; c < `CEU_CHANNELS; c++)
          ceu_dir::check(ev.data[c] == 32'h5A00_0000 + (((w + 1) % 4) << 8) + 4 * c, $sformatf(
                         "warp %0d channel %0d loaded %h, the value warp %0d stored before the BAR is %h",
                         w, c, ev.data[c], (w + 1) % 4,
                         32'h5A00_0000 + (((w + 1) % 4) << 8) + 4 * c));
      end
    end
    ceu_dir_pre::agent.summary(ceu_dir::test_name);
    ceu_dir::check(ceu_dir_pre::agent.relocated_warps > 0, "no warp resumed in another slot");
  endtask

  // ------------------------------------------------------------------
  // preempt-ctrl-stop: PREEMPTs swept over a loop of IF, ELSE, BREAK, ENDLOOP and JMP
  // ------------------------------------------------------------------
  static function ceu_prog branch_program(ceu_env env);
    ceu_prog prog = env.new_program();
    int loop_at;
    int break_at;
    int if_at;
    int else_at;
    int jump_at;
    logic [31:0] top;
    void'(prog.add(ceu_prog::s2r(1, `CEU_S2R_CHANNEL)));
    void'(prog.add(ceu_prog::mov_imm(2, 0)));
    void'(prog.add(ceu_prog::mov_imm(3, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    top = prog.here();
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2, 2, 1)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_AND, 4, 1, 2)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 0, 4, 0, `CEU_CMP_NE)));
    if_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_IF), 0, 0));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 3, 3, 3)));
    else_at = prog.add(ceu_prog::ctrl(`CEU_OP_ELSE));
    prog.set_target(if_at, prog.here());
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 3, 3, 5)));
    prog.set_target(else_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF)));
    jump_at = prog.add(ceu_prog::ctrl(`CEU_OP_JMP));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 3, 3, 32'h1000)));
    prog.set_target(jump_at, prog.here());
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 1, 2, 0, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 1, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, top)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 6, 3, 2)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static function string op_name(logic [7:0] op);
    case (op)
      `CEU_OP_IF: return "IF";
      `CEU_OP_ELSE: return "ELSE";
      `CEU_OP_ENDIF: return "ENDIF";
      `CEU_OP_LOOP: return "LOOP";
      `CEU_OP_BREAK: return "BREAK";
      `CEU_OP_ENDLOOP: return "ENDLOOP";
      `CEU_OP_JMP: return "JMP";
      default: return $sformatf("op %h", op);
    endcase
  endfunction

  // Wait for the next retire of a control instruction of the warp, and return its opcode
  static task next_control(ceu_env env, int tag, longint unsigned limit, output logic [7:0] op,
                           output bit seen);
    int mark = ceu_dir::events.size();
    longint unsigned deadline = ceu_dir::now() + limit;
    seen = 0;
    while (!seen && ceu_dir::now() < deadline) begin
      @(posedge env.ctl_vif.clk);
      #1;
      for (int i = mark; i < ceu_dir::events.size(); i++)
      if (ceu_dir::events[i].tag == tag && ceu_dir::events[i].ev.port == `CEU_RET_CTRL &&
          ceu_dir::events[i].ev.op inside {`CEU_OP_IF, `CEU_OP_ELSE, `CEU_OP_ENDLOOP}) begin
        op = ceu_dir::events[i].ev.op;
        seen = 1;
      end
      mark = ceu_dir::events.size();
    end
  endtask

  static task ctrl_stop(ceu_env env);
    ceu_prog prog = branch_program(env);
    int tags[2];
    int trials = 0;
    int by_op[string];

    ceu_dir_pre::begin_test(env, 3_000_000, 1);
    for (int w = 0; w < 2; w++) begin
      ceu_warp_packet p = ceu_dir::packet(env, 0, prog.base, (w == 0) ? 16'hFFFF : 16'h5A3C, 1, 1,
                                          2, w == 0);
      ceu_dir::fill(p, 0, 3000);
      tags[w] = p.tag;
      ceu_dir_pre::send(env, p);
    end
    ceu_dir_pre::wait_launches(env, 0, 2);

    // The PREEMPT's setup cycle follows the retire event of an IF, an ELSE or an ENDLOOP by a
    // delay swept from 0 to 11 cycles, so that over the trials the stop meets every instruction
    // of the loop body, the control instructions among them, in its cycle after their grant
    for (int trial = 0; trial < 36; trial++) begin
      logic [7:0] op;
      bit seen;
      int delay = trial % 12;
      next_control(env, tags[trial % 2], 5000, op, seen);
      if (!seen) break;
      repeat (delay) @(posedge env.ctl_vif.clk);
      ceu_dir::note($sformatf("trial %0d: PREEMPT %0d cycles after the retire of an %s", trial,
                              delay, op_name(op)));
      by_op[op_name(op)]++;
      ceu_dir_pre::save(env, 0, 2, 2);
      ceu_dir_pre::restore(env, 0);
      trials++;
    end
    ceu_dir::check(trials == 36, $sformatf("only %0d of 36 trials ran before the warps ended",
                                           trials));
    foreach (by_op[name]) ceu_dir::note($sformatf("%0d stops after an %s", by_op[name], name));
    ceu_dir::check(by_op.exists("IF") && by_op.exists("ELSE") && by_op.exists("ENDLOOP"),
                   "the sweep did not follow every kind of control instruction");
    ceu_dir_pre::finish(env);
    ceu_dir_pre::agent.summary(ceu_dir::test_name);
  endtask

  // ------------------------------------------------------------------
  // preempt-stack16: the mask stack full, in nested divergent loops
  // ------------------------------------------------------------------

  // Fifteen nested loops, each leaving one channel behind at the first six levels, and an IF
  // inside them whose both parts run a long dependent chain at depth 16
  static function ceu_prog stack_program(ceu_env env);
    ceu_prog prog = env.new_program();
    int loop_at[$];
    int break_at[$];
    int all_at[$];
    logic [31:0] body[$];
    int if_at;
    int else_at;
    void'(prog.add(ceu_prog::s2r(1, `CEU_S2R_CHANNEL)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_AND, 2, 1, 1)));
    for (int d = 0; d < `CEU_STACK_DEPTH - 1; d++) begin
      loop_at.push_back(prog.add(ceu_prog::ctrl(`CEU_OP_LOOP)));
      body.push_back(prog.here());
      void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 1, 1, (d < 6) ? d : 99, `CEU_CMP_EQ)));
      break_at.push_back(prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 1, 0)));
    end
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 2, 2, 0, `CEU_CMP_NE)));
    if_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_IF), 2, 0));
    for (int k = 0; k < 40; k++) void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 20, 20, k)));
    else_at = prog.add(ceu_prog::ctrl(`CEU_OP_ELSE));
    prog.set_target(if_at, prog.here());
    for (int k = 0; k < 40; k++) void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 21, 21, k + 2)));
    prog.set_target(else_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF)));
    for (int d = `CEU_STACK_DEPTH - 2; d >= 0; d--) begin
      all_at.push_back(prog.add(ceu_prog::ctrl(`CEU_OP_BREAK)));
      prog.set_target(all_at[$], prog.here());
      prog.set_target(break_at[d], prog.here());
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body[d])));
      prog.set_target(loop_at[d], prog.here());
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 22, 22, d)));
    end
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 23, 20, 21)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  // Wait for a retire of the warp's control instruction `op` at a stack depth
  static task wait_control(ceu_env env, int tag, logic [7:0] op, int depth, output bit seen);
    int mark = 0;
    longint unsigned deadline = ceu_dir::now() + 50000;
    seen = 0;
    while (!seen && ceu_dir::now() < deadline) begin
      @(posedge env.ctl_vif.clk);
      #1;
      for (int i = mark; i < ceu_dir::events.size(); i++)
      if (ceu_dir::events[i].tag == tag && ceu_dir::events[i].ev.port == `CEU_RET_CTRL &&
          ceu_dir::events[i].ev.op == op && !ceu_dir::events[i].ev.fault &&
          ceu_dir::events[i].ev.depth == depth)
        seen = 1;
      mark = ceu_dir::events.size();
    end
  endtask

  static task stack16(ceu_env env);
    ceu_prog prog = stack_program(env);
    ceu_warp_packet p;
    bit seen;

    ceu_dir_pre::begin_test(env, 800_000, 1);
    p = ceu_dir::packet(env, 0, prog.base, 16'hFFFF, 4, 0);
    ceu_dir_pre::send(env, p);

    ceu_dir::note("PREEMPT in the IF part at depth 16");
    wait_control(env, p.tag, `CEU_OP_IF, `CEU_STACK_DEPTH, seen);
    ceu_dir_pre::require(env, seen, "the IF at depth 16 never retired");
    ceu_dir_pre::save(env, 0, 1, 4);
    ceu_dir_pre::restore(env, 0);

    ceu_dir::note("PREEMPT in the ELSE part at depth 16");
    wait_control(env, p.tag, `CEU_OP_ELSE, `CEU_STACK_DEPTH, seen);
    ceu_dir_pre::require(env, seen, "the ELSE at depth 16 never retired");
    ceu_dir_pre::save(env, 0, 1, 4);
    ceu_dir_pre::restore(env, 0);
    ceu_dir_pre::finish(env);
    ceu_dir::check(env.scoreboard.max_depth == `CEU_STACK_DEPTH, $sformatf(
                   "deepest stack %0d, expected %0d", env.scoreboard.max_depth, `CEU_STACK_DEPTH));
  endtask

  // ------------------------------------------------------------------
  // preempt-exited: warps partly exited, one warp of the workgroup ended
  // ------------------------------------------------------------------

  // r6 nonzero: the channel exits inside the loop; r7 passes; a BAR after the loop
  static function ceu_prog exit_program(ceu_env env, output logic [31:0] exit_pc);
    ceu_prog prog = env.new_program();
    int loop_at;
    int break_at;
    int exit_at;
    logic [31:0] top;
    void'(prog.add(ceu_prog::s2r(1, `CEU_S2R_CHANNEL)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 1, 6, 0, `CEU_CMP_NE)));
    void'(prog.add(ceu_prog::mov_imm(2, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    top = prog.here();
    exit_pc = prog.here();
    exit_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_EXIT), 1, 0));
    prog.set_target(exit_at, prog.here());
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2, 2, 1)));
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 0, 2, 7, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 0, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, top)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_BAR)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 3, 2, 1)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task exited(ceu_env env);
    logic [31:0] exit_pc;
    ceu_prog prog = exit_program(env, exit_pc);
    logic [15:0] exits[4] = '{16'hFFFF, 16'hAAAA, 16'h000F, 16'h0000};
    int tags[4];
    longint unsigned deadline;

    ceu_dir_pre::begin_test(env, 800_000, 1);
    for (int w = 0; w < 4; w++) begin
      ceu_warp_packet p = ceu_dir::packet(env, 0, prog.base, 16'hFFFF, 1, 8, 4, w == 0);
      foreach (p.payload[j]) ceu_dir::fill(p, j, 0);
      ceu_dir::fill(p, 7, 4000);
      for (int c = 0; c < `CEU_CHANNELS; c++) p.payload[6][c] = exits[w][c];
      tags[w] = p.tag;
      ceu_dir_pre::send(env, p);
    end
    deadline = ceu_dir::now() + 20000;
    while ((ceu_dir_pre::count_final(0, `CEU_DONE_OK) < 1 || retire_at(tags[2], exit_pc) < 0) &&
           ceu_dir::now() < deadline)
      ceu_dir::idle(env, 4);
    ceu_dir_pre::require(env, ceu_dir_pre::count_final(0, `CEU_DONE_OK) == 1,
                         "warp 0 did not end before the PREEMPT");
    ceu_dir::idle(env, 100);
    ceu_dir::note("three live warps with 8, 12 and 16 channels left, one warp of four ended");
    ceu_dir_pre::save(env, 0, 3, 3);
    ceu_dir_pre::restore(env, 0);
    ceu_dir_pre::finish(env);
    ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_OK) == 4, "not every warp ended OK");
    ceu_dir::check(ceu_dir_pre::count_preempted(0) == 3, $sformatf(
                   "%0d PREEMPTED beats, expected the three live warps",
                   ceu_dir_pre::count_preempted(0)));
  endtask

  // ------------------------------------------------------------------
  // preempt-empty: a context with no live warp saves a header alone
  // ------------------------------------------------------------------
  static task empty(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);

    ceu_dir_pre::begin_test(env, 300_000, 2);
    ceu_dir::note("a context that never had a warp");
    ceu_dir_pre::save(env, 0, 0, 0);
    ceu_dir_pre::restore(env, 0);

    ceu_dir::note("a context whose warps have all ended, beside a running context");
    ceu_dir_pre::spinners(env, spin, 1, 2, 1, 3000);
    ceu_dir_pre::spinners(env, spin, 0, 2, 1, 20);
    while (ceu_dir_pre::count_final(0, `CEU_DONE_OK) < 2) ceu_dir::idle(env, 10);
    ceu_dir_pre::save(env, 0, 0, 0);
    ceu_dir::check(ceu_dir_pre::count_preempted(0) == 0, "a beat came from an empty save");
    ceu_dir_pre::expect_headroom(env, 0, 14, 254, "context 0 PREEMPTED beside two warps of context 1");
    ceu_dir_pre::restore(env, 0);
    ceu_dir_pre::spinners(env, spin, 0, 1, 1, 20);
    ceu_dir_pre::finish(env);
    ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_OK) == 3, "context 0 did not run after its resume");
  endtask

  // ------------------------------------------------------------------
  // preempt-open-wg: the front end holds back the last packets of a workgroup
  // ------------------------------------------------------------------
  static function int retired_by(int ctx);
    int count = 0;
    foreach (ceu_dir::events[i])
    if (ceu_dir::events[i].ev.ctx == ctx && ceu_dir::events[i].ev.port != `CEU_RET_DISPATCH) count++;
    return count;
  endfunction

  static task open_workgroup(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    int ok_before;
    logic [31:0] value;

    ceu_dir_pre::begin_test(env, 600_000, 2);
    ceu_dir_pre::spinners(env, spin, 1, 4, 1, 6000);
    ceu_dir_pre::wait_launches(env, 1, 4);
    ceu_dir_pre::spinners(env, spin, 0, 4, 1, 8000, 2);
    ceu_dir_pre::wait_launches(env, 0, 2);
    ceu_dir_pre::preempt(env, 0);
    ok_before = retired_by(1);

    // No other packet may be sent now, because every header joins the open workgroup
    ceu_dir::note("2000 cycles with two packets of the workgroup held back");
    ceu_dir::idle(env, 2000);
    ceu_dir_pre::expect_state(env, 0, `CEU_PST_PREEMPTING, "workgroup still open");
    ceu_dir::check(!ceu_dir_pre::image_write_seen(env, 0), "the image was written with the workgroup open");
    ceu_dir::check(ceu_dir_pre::count_preempted(0) == 0, "a warp was saved with its workgroup open");
    ceu_dir::check(retired_by(1) > ok_before + 100, $sformatf(
                   "context 1 retired %0d instructions while context 0 waited for its workgroup",
                   retired_by(1) - ok_before));

    ceu_dir::note("the last two packets, then a new workgroup of the context, which is dropped");
    ceu_dir_pre::rest_of_group(env, spin, 0, 4, 1, 8000, 2);
    ceu_dir_pre::spinners(env, spin, 0, 1, 1, 20);
    begin
      bit reached;
      ceu_dir::apb_lock.get();
      ceu_dir_pre::agent.wait_preempted(0, reached, 100000);
      ceu_dir::apb_lock.put();
      ceu_dir_pre::require(env, reached, "context 0 never became PREEMPTED");
    end
    ceu_dir_pre::expect_size(env, 0, 4, 4);
    ceu_dir::check(ceu_dir_pre::count_preempted(0) == 4, $sformatf(
                   "%0d PREEMPTED beats, expected the whole workgroup of four",
                   ceu_dir_pre::count_preempted(0)));
    ceu_dir::idle(env, 100);
    ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_DROPPED) == 1,
                   "the workgroup sent after the open one was not dropped");
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_DROPPED), 1, "C_DROPPED of context 0");
    ceu_dir::expected_drops = 1;
    ceu_dir_pre::restore(env, 0);
    ceu_dir_pre::finish(env);
  endtask

  // ------------------------------------------------------------------
  // preempt-p2: a resume waits for room, and a PREEMPT of another context makes it
  // ------------------------------------------------------------------
  static task p2(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    ceu_prog shorter = ceu_dir_ctx::spin_program(env);
    longint unsigned resume_cycle;
    longint unsigned b_saved;
    longint unsigned b_beat = 64'hFFFF_FFFF_FFFF_FFFF;
    int c_launched_early = 0;
    bit feeding = 1;
    bit reached;

    ceu_dir_pre::begin_test(env, 3_000_000, 3);
    ceu_dir::note("context 0 (A) saved with a workgroup of eight warps");
    ceu_dir_pre::spinners(env, spin, 0, 8, 2, 6000);
    ceu_dir_pre::wait_launches(env, 0, 8);
    ceu_dir_pre::save(env, 0, 8, 16);

    ceu_dir::note("context 1 (B) takes 12 slots, context 2 (C) 4, and C keeps sending small workgroups");
    ceu_dir_pre::spinners(env, spin, 1, 12, 1, 30000);
    ceu_dir_pre::wait_launches(env, 1, 12);
    fork
      while (feeding) ceu_dir_pre::send(env, ceu_dir_ctx::spin_packet(env, shorter, 2, 1, 200));
    join_none
    ceu_dir_pre::wait_launches(env, 2, 4);
    ceu_dir::idle(env, 200);

    resume_cycle = ceu_dir::now();
    ceu_dir_pre::resume(env, 0);
    ceu_dir::idle(env, 3000);
    ceu_dir_pre::expect_state(env, 0, `CEU_PST_RESUMING, "A waits while B holds 12 slots");

    ceu_dir::note("PREEMPT of B, which must not wait behind A's resume");
    ceu_dir_pre::preempt(env, 1);
    ceu_dir_pre::wait_state(env, 1, `CEU_PST_PREEMPTED, 100000, reached);
    ceu_dir_pre::require(env, reached, "B never became PREEMPTED while A's resume waited");
    b_saved = ceu_dir::now();
    ceu_dir_pre::agent.check_save(1);
    env.scoreboard.end_save(1);
    ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'd1 << (`CEU_IRQ_PREEMPT_DONE + 1));
    ceu_dir_pre::wait_resumed(env, 0, 100000);
    ceu_dir::note($sformatf("A ENABLED %0d cycles after B's save", ceu_dir::now() - b_saved));

    // While A waited, every slot that C freed went to A, so no new C warp was launched before
    // B's save freed its slots, which is before B's first PREEMPTED beat
    foreach (ceu_dir::dones[i])
    if (ceu_dir::dones[i].beat[`CEU_DONE_CTX] == 1 && ceu_dir::dones[i].beat[`CEU_DONE_PREEMPTED] &&
        ceu_dir::dones[i].cycle < b_beat)
      b_beat = ceu_dir::dones[i].cycle;
    foreach (ceu_dir_pre::tags_of[2][i]) begin
      longint signed at = ceu_dir::launch_cycle(ceu_dir_pre::tags_of[2][i]);
      if (at > longint'(resume_cycle) + 50 && at < longint'(b_beat)) c_launched_early++;
    end
    ceu_dir::check(c_launched_early == 0, $sformatf(
                   "%0d warps of C launched while A's resume waited for room", c_launched_early));
    feeding = 0;
    ceu_dir::idle(env, 500);
    ceu_dir_pre::restore(env, 1, 400000);
    ceu_dir_pre::finish(env);
  endtask

  // ------------------------------------------------------------------
  // preempt-two-resumes: two resumes wait while a third context's warps end one by one
  // ------------------------------------------------------------------
  static task two_resumes(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    longint unsigned enabled_at[2];
    int c_done_at[2];
    bit reached[2];

    ceu_dir_pre::begin_test(env, 3_000_000, 3);
    for (int c = 0; c < 2; c++) begin
      ceu_dir_pre::spinners(env, spin, c, 4, 1, 40000);
      ceu_dir_pre::wait_launches(env, c, 4);
      ceu_dir_pre::save(env, c, 4, 4);
    end

    ceu_dir::note("context 2 takes every slot with warps that end one by one");
    for (int w = 0; w < 16; w++) ceu_dir_pre::send(env, ceu_dir_ctx::spin_packet(env, spin, 2, 1, 1500 + 400 * w));
    ceu_dir_pre::wait_launches(env, 2, 16);
    ceu_dir_pre::resume(env, 0);
    ceu_dir_pre::resume(env, 1);
    ceu_dir::idle(env, 200);
    ceu_dir::check(ceu_dir_pre::count_final(2, `CEU_DONE_OK) == 0,
                   "a warp of context 2 ended before the headroom check");

    // A claims its four blocks at once, B, the younger resume, claims nothing
    ceu_dir::note("headroom while both resumes wait and no slot is free");
    ceu_dir_pre::expect_headroom(env, 3, 0, 256 - 16 - 4, "context 3");
    ceu_dir_pre::expect_headroom(env, 1, 0, 256 - 16 - 4, "context 1 (B)");
    ceu_dir_pre::expect_headroom(env, 0, 0, 256 - 16 - 4, "context 0 (A)");

    fork
      begin
        ceu_dir_pre::wait_state(env, 0, `CEU_PST_ENABLED, 400000, reached[0]);
        enabled_at[0] = ceu_dir::now();
        c_done_at[0] = ceu_dir_pre::count_final(2, `CEU_DONE_OK);
      end
      begin
        ceu_dir_pre::wait_state(env, 1, `CEU_PST_ENABLED, 400000, reached[1]);
        enabled_at[1] = ceu_dir::now();
        c_done_at[1] = ceu_dir_pre::count_final(2, `CEU_DONE_OK);
      end
    join
    ceu_dir_pre::require(env, reached[0] && reached[1], "a waiting resume never completed");
    ceu_dir::note($sformatf("A ENABLED with %0d warps of context 2 ended, B with %0d", c_done_at[0],
                            c_done_at[1]));
    ceu_dir::check(enabled_at[0] < enabled_at[1], "B, the younger resume, completed first");
    ceu_dir::check(c_done_at[0] >= 4 && c_done_at[1] >= 8, $sformatf(
                   "resumes completed with %0d and %0d slots freed, they need 4 and 8",
                   c_done_at[0], c_done_at[1]));
    ceu_dir::check(c_done_at[1] <= 10, $sformatf(
                   "B completed only after %0d warps of context 2 ended, so the freed slots did not go to it",
                   c_done_at[1]));
    for (int c = 0; c < 2; c++) begin
      bit ok;
      ceu_dir::apb_lock.get();
      ceu_dir_pre::agent.wait_resumed(c, ok, 1000);
      ceu_dir::apb_lock.put();
    end
    ceu_dir_pre::finish(env);
  endtask

  // ------------------------------------------------------------------
  // preempt-resume-headroom: a waiting resume and other contexts' workgroups on the stream
  // ------------------------------------------------------------------
  static task resume_headroom(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    longint signed second_end;
    longint signed first_launch;
    ceu_warp_packet late;
    int ended;

    ceu_dir_pre::begin_test(env, 3_000_000, 3);
    ceu_dir_pre::spinners(env, spin, 0, 4, 4, 40000);
    ceu_dir_pre::wait_launches(env, 0, 4);
    ceu_dir_pre::save(env, 0, 4, 16);

    ceu_dir::note("context 1 takes 14 slots of 4 blocks, with warps that end one by one");
    for (int w = 0; w < 14; w++)
      ceu_dir_pre::send(env, ceu_dir_ctx::spin_packet(env, spin, 1, 4, 2000 + 500 * w));
    ceu_dir_pre::wait_launches(env, 1, 14);
    ceu_dir_pre::resume(env, 0);
    ceu_dir::idle(env, 200);

    // A claims the two free slots and its 16 blocks, so no slot is free for anyone
    ceu_dir::note("headroom with two slots and 16 blocks claimed");
    ceu_dir_pre::expect_headroom(env, 0, 0, 256 - 56 - 16, "context 0 claiming");
    ceu_dir_pre::expect_headroom(env, 1, 0, 256 - 56 - 16, "context 1");
    ceu_dir_pre::expect_headroom(env, 2, 0, 256 - 56 - 16, "context 2");
    ceu_dir_pre::expect_headroom(env, 3, 0, 256 - 56 - 16, "context 3");

    ceu_dir::note("a workgroup of context 2 arrives and must wait for A's claims");
    late = ceu_dir_ctx::spin_packet(env, spin, 2, 1, 20);
    fork
      ceu_dir_pre::send(env, late);
    join_none
    ended = 0;
    while (ceu_dir_pre::count_final(1, `CEU_DONE_OK) < 1) ceu_dir::idle(env, 1);
    ceu_dir::idle(env, 3);
    ceu_dir_pre::expect_headroom(env, 2, 0, 256 - 52 - 16, "context 2 after one slot freed");
    ceu_dir::check(ceu_dir::launch_cycle(late.tag) < 0,
                   "context 2's workgroup took the slot that A had claimed");
    ceu_dir_pre::wait_resumed(env, 0, 400000);
    ceu_dir_pre::finish(env);

    // The second end of context 1 made A whole, and only then could context 2 be placed
    second_end = -1;
    foreach (ceu_dir::dones[i])
    if (ceu_dir::dones[i].beat[`CEU_DONE_CTX] == 1) begin
      ended++;
      if (ended == 2) second_end = ceu_dir::dones[i].cycle;
    end
    first_launch = ceu_dir::launch_cycle(late.tag);
    ceu_dir::note($sformatf("second warp of context 1 ended in cycle %0d, context 2 launched in %0d",
                            second_end, first_launch));
    ceu_dir::check(first_launch > second_end, "context 2 was placed before A's reservation was whole");
  endtask

  // ------------------------------------------------------------------
  // preempt-p3-stream: a restore beside another context's streaming loads
  // ------------------------------------------------------------------

  // Bytes of the context's reads answered in a window of memory-slave cycles
  static function real read_rate(ceu_env env, int ctx, longint unsigned from, longint unsigned to);
    longint unsigned bytes = 0;
    logic [31:0] base = ceu_dir_pre::image_base(ctx);
    foreach (env.mem.log[i]) begin
      ceu_mem_txn t = env.mem.log[i];
      if (t.write || t.user != ctx || t.finished_at < from || t.finished_at >= to) continue;
      if (t.addr >= base && t.addr < base + 32'h0003_0000) continue;
      bytes += 32 * t.len;
    end
    return (to > from) ? real'(bytes) / real'(to - from) : 0.0;
  endfunction

  static task p3_stream(ceu_env env);
    ceu_prog prog = stream_program(env, 8);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    longint unsigned base_from;
    longint unsigned base_to;
    longint unsigned restore_from;
    longint unsigned restore_to;
    int longest_hold = 0;
    int hold = 0;
    bit watching = 0;
    real before_rate;
    real during_rate;

    ceu_dir_pre::begin_test(env, 3_000_000, 2);
    env.mem.fixed_latency = 170;
    env.mem.r_gap_percent = 0;
    env.mem.ar_stall_percent = 0;
    env.mem.response_delay_max = 0;
    ceu_dir_pre::spinners(env, spin, 0, 4, 8, 60000);
    ceu_dir_pre::wait_launches(env, 0, 4);
    ceu_dir_pre::save(env, 0, 4, 32);

    ceu_dir::note("context 1 streams unit-stride loads, eight lines in flight per warp");
    stream_warps(env, prog, 1, 2, 120, 8, 32'h00A0_0000);
    ceu_dir_pre::wait_launches(env, 1, 2);
    ceu_dir::idle(env, 1500);
    base_from = env.mem.now;
    ceu_dir::idle(env, 3000);
    base_to = env.mem.now;

    // Count the longest run of cycles with read data offered and not taken
    fork
      while (1) begin
        @(posedge env.ctl_vif.clk);
        if (watching) begin
          if (env.mem_vif.rvalid && !env.mem_vif.rready) hold++;
          else hold = 0;
          if (hold > longest_hold) longest_hold = hold;
        end
      end
    join_none
    restore_from = env.mem.now;
    watching = 1;
    ceu_dir_pre::restore(env, 0);
    watching = 0;
    restore_to = env.mem.now;

    before_rate = read_rate(env, 1, base_from, base_to);
    during_rate = read_rate(env, 1, restore_from, restore_to);
    ceu_dir::note($sformatf(
                  "context 1 loads %.2f B/cycle before and %.2f B/cycle during the restore (%0d cycles); restore %.2f B/cycle; longest read data hold %0d cycles",
                  before_rate, during_rate, restore_to - restore_from,
                  ceu_preempt::stream_rate(ceu_dir_pre::agent.last_restore[0]), longest_hold));
    ceu_dir::check(before_rate > 1.0, "context 1 did not stream before the restore");
    ceu_dir::check(during_rate >= 0.85 * before_rate, $sformatf(
                   "context 1 loads fell to %.2f of their rate during the restore, the margin is 0.85",
                   during_rate / before_rate));
    ceu_dir::check(longest_hold <= 8, $sformatf(
                   "read data held %0d cycles during the restore, more than the 8 of a bank conflict",
                   longest_hold));
    ceu_dir_pre::finish(env);
  endtask

  // ------------------------------------------------------------------
  // preempt-fp64 (C): FP64 instructions in flight at the stop
  // ------------------------------------------------------------------
  static function ceu_prog fp64_program(ceu_env env);
    ceu_prog prog = env.new_program();
    int loop_at;
    int break_at;
    logic [31:0] top;
    void'(prog.add(ceu_prog::alu(`CEU_OP_F2D, 8, 4)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_F2D, 10, 5)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_F2D, 12, 6)));
    void'(prog.add(ceu_prog::mov_imm(1, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    top = prog.here();
    void'(prog.add(ceu_prog::alu(`CEU_OP_DFMA, 14, 8, 10, 12)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_DFMA, 16, 10, 12, 8)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_DMUL, 18, 14, 16)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_DADD, 8, 8, 18)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 1, 1, 1)));
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 0, 1, 0, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 0, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, top)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::alu(`CEU_OP_D2F, 20, 8)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task fp64(ceu_env env);
    ceu_prog prog = fp64_program(env);
    int tags[$];
    int saves = 0;

    ceu_dir_pre::begin_test(env, 1_500_000, 1);
    ceu_dir::check(env.variant_c, "the FP64 test runs on the C variant");
    for (int w = 0; w < 4; w++) begin
      ceu_warp_packet p = ceu_dir::packet(env, 0, prog.base, 16'(ceu_rand::next()) | 16'h0101, 3, 7,
                                          4, w == 0);
      ceu_dir::fill(p, 0, 150);
      for (int r = 4; r < 7; r++)
        foreach (p.payload[r][c]) p.payload[r][c] = ceu_test_lib::float_bits(1.0 + 0.01 * (c + r + w));
      tags.push_back(p.tag);
      ceu_dir_pre::send(env, p);
    end
    ceu_dir_pre::wait_launches(env, 0, 4);

    // Stop right after a DFMA of the first warp retires, with more of them in the pipe
    for (int trial = 0; trial < 4; trial++) begin
      int mark = ceu_dir::events.size();
      bit seen = 0;
      longint unsigned deadline = ceu_dir::now() + 20000;
      while (!seen && ceu_dir::now() < deadline) begin
        @(posedge env.ctl_vif.clk);
        #1;
        for (int i = mark; i < ceu_dir::events.size(); i++)
        if (ceu_dir::events[i].ev.op == `CEU_OP_DFMA && ceu_dir::events[i].ev.port == `CEU_RET_FPU_WB)
          seen = 1;
        mark = ceu_dir::events.size();
      end
      if (!seen) break;
      repeat (trial) @(posedge env.ctl_vif.clk);
      ceu_dir_pre::save(env, 0, 4, 12);
      ceu_dir_pre::restore(env, 0);
      saves++;
    end
    ceu_dir::check(saves == 4, $sformatf("%0d of 4 stops beside FP64 instructions", saves));
    ceu_dir_pre::finish(env);
  endtask

  // ------------------------------------------------------------------
  // preempt-sampler (G): SAMPLE requests outstanding at a slow sampler
  // ------------------------------------------------------------------
  static function ceu_prog sample_program(ceu_env env);
    ceu_prog prog = env.new_program();
    logic [127:0] word;
    for (int k = 0; k < 2; k++) begin
      word = ceu_prog::alu(`CEU_OP_SAMPLE, 8 + 4 * k, 0, 1);
      word[`CEU_I_IMM] = k;
      void'(prog.add(word));
    end
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2, 2, 1)));
    for (int r = 0; r < 8; r++) void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 16 + r, 8 + r, 0)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task sampler(ceu_env env);
    ceu_prog prog = sample_program(env);
    bit answered_before_write = 1;
    int outstanding;
    bit reached;

    ceu_msg_model::built = 1;
    ceu_msg_model::clear();
    ceu_dir_pre::begin_test(env, 800_000, 1);
    ceu_dir::check(!env.variant_c, "the sampler test runs on the G variant");
    ceu_msg_agents::sampler.min_latency = 1500;
    ceu_msg_agents::sampler.max_latency = 1800;
    ceu_msg_agents::sampler.run();
    ceu_msg_agents::rt.run();
    for (int w = 0; w < 3; w++) begin
      ceu_warp_packet p = ceu_dir::packet(env, 0, prog.base, 16'(ceu_rand::next()) | 16'h8001, 4, 2,
                                          3, w == 0);
      ceu_dir_pre::send(env, p);
    end
    ceu_dir_pre::wait_launches(env, 0, 3);
    while (ceu_msg_agents::sampler.waiting.size() < 4) ceu_dir::idle(env, 1);
    outstanding = ceu_msg_agents::sampler.waiting.size();
    ceu_dir::note($sformatf("PREEMPT with %0d sampler requests outstanding", outstanding));
    ceu_dir_pre::preempt(env, 0);

    // No image line may be written while a request waits for its response
    while (!ceu_dir_pre::image_write_seen(env, 0) && ceu_dir::now() < ceu_dir_pre::preempt_at[0] + 20000) begin
      ceu_dir::idle(env, 1);
      if (ceu_dir_pre::image_write_seen(env, 0) && ceu_msg_agents::sampler.waiting.size() > 0)
        answered_before_write = 0;
    end
    ceu_dir::check(answered_before_write, "the image was written with sampler requests outstanding");
    ceu_dir::apb_lock.get();
    ceu_dir_pre::agent.wait_preempted(0, reached, 100000);
    ceu_dir::apb_lock.put();
    ceu_dir_pre::require(env, reached, "context 0 never became PREEMPTED");
    ceu_dir_pre::expect_size(env, 0, 3, 12);
    ceu_dir_pre::restore(env, 0);
    ceu_dir_pre::finish(env);
    ceu_tests_msg::msg_final(ceu_dir::test_name);
  endtask
endclass
