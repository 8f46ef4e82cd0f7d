// Directed tests of fetch and control flow

class ceu_dir_flow;

  // ------------------------------------------------------------------
  // r6-ctrl-first
  // ------------------------------------------------------------------
  static task r6_ctrl_first(ceu_env env);
    ceu_prog prog = ceu_dir::load_case(env, "r6_ctrl_first", 32'h0020_0000);
    logic [1:0] modes[3] = '{`CEU_MODE_OFF, `CEU_MODE_BCC, `CEU_MODE_SCC};
    logic [15:0] masks[2][3] = '{'{16'hFFFF, 16'h003F, 16'hFC00}, '{16'h8421, 16'h0000, 16'h7FFE}};
    logic [7:0] ops[$] = '{`CEU_OP_IF, `CEU_OP_ELSE, `CEU_OP_ENDIF, `CEU_OP_LOOP, `CEU_OP_BREAK,
                           `CEU_OP_CONT, `CEU_OP_ENDLOOP, `CEU_OP_JMP, `CEU_OP_EXIT, `CEU_OP_BAR,
                           `CEU_OP_FENCE, `CEU_OP_NOP};
    int followed[logic [7:0]];
    int retired[logic [7:0]];
    int jump_index = -1;
    int groups;
    int warps;
    logic [31:0] never[$];

    // Check the premise: each control instruction leads its pair, with arithmetic behind it
    for (int i = 0; i + 1 < prog.words.size(); i++) begin
      if (!ceu_dir::is_control(prog.words[i])) continue;
      ceu_dir::check(prog.base[4:0] == 0 && i % 2 == 0 && !ceu_dir::is_control(prog.words[i+1]),
                     $sformatf("program: control instruction %0d is not first in its pair", i));
      if (prog.words[i][`CEU_I_OP] == `CEU_OP_JMP) jump_index = i;
    end
    for (int i = jump_index + 1; 16 * i + prog.base < prog.words[jump_index][`CEU_I_TARGET]; i++)
      never.push_back(prog.base + 16 * i);
    // Behind an IF that jumps and behind an ELSE whose else mask is empty
    never.push_back(prog.base + 32'h110);
    never.push_back(prog.base + 32'h1B0);

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 400_000);
    ceu_dir::enable(env, 0);
    ceu_dir::enable(env, 1);
    // Smaller runs for debugging: +GROUPS=n workgroups, +WARPS=n warps each
    if (!$value$plusargs("GROUPS=%d", groups)) groups = 2;
    if (!$value$plusargs("WARPS=%d", warps)) warps = 3;
    foreach (modes[m]) begin
      ceu_dir::set_mode(env, modes[m]);
      ceu_dir::note($sformatf("%0d workgroups of %0d warps, mode %0d", groups, warps, modes[m]));
      for (int ctx = 0; ctx < groups; ctx++)
      for (int w = 0; w < warps; w++)
      ceu_dir::send(env, ceu_dir::packet(env, ctx, prog.base, masks[ctx][w], 4, 8, warps, w == 0));
      ceu_dir::finish_all(env);
    end

    // Every control opcode retired and the instruction behind it ran next
    foreach (ceu_dir::events[i]) begin
      ceu_retire_t ev = ceu_dir::events[i].ev;
      if (ev.port != `CEU_RET_CTRL || ev.fault) continue;
      retired[ev.op]++;
      if (ev.next_pc != ev.pc + 16) continue;
      for (int j = i + 1; j < ceu_dir::events.size(); j++) begin
        if (ceu_dir::events[j].tag != ceu_dir::events[i].tag ||
            ceu_dir::events[j].ev.seq != (ev.seq + 1) % 256)
          continue;
        if (ceu_dir::events[j].ev.pc == ev.pc + 16) followed[ev.op]++;
        break;
      end
    end
    foreach (ops[k]) begin
      ceu_dir::check(retired.exists(ops[k]), $sformatf("opcode %h never retired", ops[k]));
      if (ops[k] != `CEU_OP_JMP)
        ceu_dir::check(followed.exists(ops[k]), $sformatf(
                       "opcode %h was never followed by the instruction behind it", ops[k]));
    end
    foreach (ceu_dir::events[i])
    foreach (never[k])
    ceu_dir::check(ceu_dir::events[i].ev.pc != never[k] ||
                   ceu_dir::events[i].ev.port == `CEU_RET_DISPATCH, $sformatf(
                   "instruction at %h behind a taken jump retired", never[k]));
    foreach (ops[k]) ceu_dir::note($sformatf("opcode %h retired %0d times, followed %0d times", ops[k],
                                             retired[ops[k]], followed[ops[k]]));
  endtask

  // ------------------------------------------------------------------
  // barrier
  // ------------------------------------------------------------------
  static function ceu_warp_packet bar_packet(ceu_env env, int ctx, logic [31:0] pc, int warps,
                                             bit first, int kind, int spin);
    ceu_warp_packet p = ceu_dir::packet(env, ctx, pc, 16'hFFFF, 1, 2, warps, first);
    ceu_dir::fill(p, 0, kind);
    ceu_dir::fill(p, 1, spin);
    return p;
  endfunction

  static task barrier(ceu_env env);
    ceu_prog prog = ceu_dir::load_case(env, "barrier", 32'h0021_0000);
    int kinds[5][$] = '{'{0, 0, 1, 0}, '{0, 2, 0}, '{0, 0, 0, 0}, '{1, 1}, '{0}};
    int spins[5][$] = '{'{20, 300, 0, 5}, '{10, 400, 10}, '{5, 5, 5, 5}, '{0, 0}, '{3}};
    int ctxs[5] = '{0, 0, 1, 1, 0};
    int order[5] = '{0, 1, 3, 4, 2};
    int tags[5][$];
    logic [31:0] bar_pc[2];
    int index = 0;

    foreach (prog.words[i])
    if (prog.words[i][`CEU_I_OP] == `CEU_OP_BAR) bar_pc[index++] = prog.base + 16 * i;

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 300_000);
    ceu_dir::enable(env, 0);
    ceu_dir::enable(env, 1);
    foreach (order[n]) begin
      int g = order[n];
      ceu_dir::note($sformatf("workgroup %0d of %0d warps, context %0d", g, kinds[g].size(), ctxs[g]));
      foreach (kinds[g][w]) begin
        ceu_warp_packet p = bar_packet(env, ctxs[g], prog.base, kinds[g].size(), w == 0,
                                       kinds[g][w], spins[g][w]);
        tags[g].push_back(p.tag);
        // Hold back the last warp of group 2 while the others wait at the barrier
        if (g == 2 && w == kinds[g].size() - 1) begin
          ceu_dir::note("last warp of workgroup 2 held back for 600 cycles");
          ceu_dir::idle(env, 600);
        end
        ceu_dir::send(env, p);
      end
    end
    ceu_dir::finish_all(env);

    for (int g = 0; g < 5; g++)
    for (int b = 0; b < 2; b++) begin
      longint signed arrived = -1;
      longint signed first_out = -1;
      longint signed last_out = -1;
      int released = 0;
      foreach (tags[g][w]) begin
        int at = ceu_dir::first_event(tags[g][w], bar_pc[b]);
        longint signed when = (at >= 0) ? longint'(ceu_dir::events[at].ev.cycle) : ceu_dir::exit_cycle(tags[g][w]);
        longint signed launched = ceu_dir::launch_cycle(tags[g][w]);
        if (when > arrived) arrived = when;
        if (launched > arrived) arrived = launched;
        ceu_dir::check(when >= 0, $sformatf("group %0d warp %0d neither reached barrier %0d nor exited", g, w, b));
      end
      foreach (tags[g][w]) begin
        int at = ceu_dir::first_event(tags[g][w], bar_pc[b] + 16);
        longint signed when;
        if (at < 0) continue;
        when = ceu_dir::events[at].ev.cycle;
        released++;
        ceu_dir::check(when > arrived, $sformatf(
                       "group %0d warp %0d left barrier %0d at %0d before the last arrival or launch at %0d",
                       g, w, b, when, arrived));
        if (first_out < 0 || when < first_out) first_out = when;
        if (when > last_out) last_out = when;
      end
      if (released > 0)
        ceu_dir::check(last_out - first_out <= 16 * released + 48, $sformatf(
                       "group %0d barrier %0d: %0d warps left over %0d cycles", g, b, released,
                       last_out - first_out));
      ceu_dir::note($sformatf("group %0d barrier %0d: last arrival %0d, %0d warps released from %0d to %0d",
                              g, b, arrived, released, first_out, last_out));
    end
  endtask

  // ------------------------------------------------------------------
  // stack-limit
  // ------------------------------------------------------------------
  // Nested loops, one frame each; at each level channel `level` continues past the inner
  // loops and every channel breaks in the second iteration. An IF sits innermost.
  static function ceu_prog nest_program(ceu_env env, int loops);
    ceu_prog prog = env.new_program();
    int loop_at[$];
    int break_at[$];
    int continue_at[$];
    logic [31:0] body[$];
    int if_at;
    void'(prog.add(ceu_prog::s2r(1, `CEU_S2R_CHANNEL)));
    void'(prog.add(ceu_prog::mov_imm(24, 0)));
    for (int d = 0; d < loops; d++) begin
      void'(prog.add(ceu_prog::mov_imm(8 + d, 0)));
      loop_at.push_back(prog.add(ceu_prog::ctrl(`CEU_OP_LOOP)));
      body.push_back(prog.here());
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 8 + d, 8 + d, 1)));
      void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 1, 8 + d, 2, `CEU_CMP_GE)));
      break_at.push_back(prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 1, 0)));
      void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 2, 1, (d < 15) ? d : 99, `CEU_CMP_EQ)));
      continue_at.push_back(prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_CONT), 2, 0)));
    end
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 3, 1, 8, `CEU_CMP_GE)));
    if_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_IF), 3, 0));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 24, 24, 1)));
    prog.set_target(if_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 25, 24, 5)));
    for (int d = loops - 1; d >= 0; d--) begin
      prog.set_target(break_at[d], prog.here());
      prog.set_target(continue_at[d], prog.here());
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body[d])));
      prog.set_target(loop_at[d], prog.here());
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 26, 24, d)));
    end
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task stack_limit(ceu_env env);
    ceu_prog limit_prog = nest_program(env, `CEU_STACK_DEPTH - 1);
    ceu_prog over_prog = nest_program(env, `CEU_STACK_DEPTH);
    ceu_prog other_prog = ceu_dir::load_case(env, "r6_ctrl_first", 32'h0020_0000);
    logic [31:0] if_pc;
    int first_slot = -1;
    int fault_count = 0;
    int tags_over[$];
    foreach (over_prog.words[i]) if (over_prog.words[i][`CEU_I_OP] == `CEU_OP_IF) if_pc = over_prog.base + 16 * i;

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 300_000);
    for (int c = 0; c < 3; c++) ceu_dir::enable(env, c);
    wr_irq_enable(env);
    ceu_dir::note("fifteen loops and an IF, sixteen frames, in context 0");
    ceu_dir::send(env, ceu_dir::packet(env, 0, limit_prog.base, 16'hFFFF, 4, 0));
    ceu_dir::send(env, ceu_dir::packet(env, 0, limit_prog.base, 16'hFF00, 4, 0));
    ceu_dir::send(env, ceu_dir::packet(env, 0, limit_prog.base, 16'h8001, 4, 0));
    ceu_dir::finish_all(env);

    ceu_dir::note("one push past the limit in context 1, contexts 0 and 2 running");
    for (int w = 0; w < 3; w++) ceu_dir::send(env, ceu_dir::packet(env, 0, limit_prog.base, 16'(ceu_rand::next()) | 16'h8000, 4, 0));
    begin
      ceu_warp_packet p = ceu_dir::packet(env, 1, over_prog.base, 16'hFFFF, 4, 0);
      tags_over.push_back(p.tag);
      ceu_dir::send(env, p);
      p = ceu_dir::packet(env, 1, over_prog.base, 16'h8100, 4, 0);
      tags_over.push_back(p.tag);
      ceu_dir::send(env, p);
    end
    for (int w = 0; w < 2; w++) ceu_dir::send(env, ceu_dir::packet(env, 2, other_prog.base, 16'(ceu_rand::next()), 4, 8));
    ceu_dir::finish_all(env);

    foreach (ceu_dir::events[i]) begin
      ceu_retire_t ev = ceu_dir::events[i].ev;
      if (!ev.fault) continue;
      ceu_dir::check(ev.ctx == 1 && ev.code == `CEU_FAULT_STACK_OVER && ev.pc == if_pc, $sformatf(
                     "fault code %0d at pc %h in context %0d, expected only stack overflows at %h in context 1",
                     ev.code, ev.pc, ev.ctx, if_pc));
      if (first_slot < 0) first_slot = ev.slot;
      fault_count++;
    end
    ceu_dir::check(first_slot >= 0, "no stack overflow retired");
    env.scoreboard.expected_faults = fault_count;
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FCAUSE),
                        32'h8000_0000 | (first_slot << 8) | `CEU_FAULT_STACK_OVER, "C_FCAUSE of context 1");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FPC), if_pc, "C_FPC of context 1");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FADDR), 0, "C_FADDR of context 1");
    ceu_dir::expect_reg(env, `CEU_REG_CTX_STATE,
                        {20'd0, 2'd0, `CEU_CTX_ENABLED, 2'd0, `CEU_CTX_HALTED, 2'd0, `CEU_CTX_ENABLED},
                        "context states after the overflow");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 32'h22, "IRQ_STATUS after the overflow");
    ceu_dir::check(ceu_dir_obs::irq == 1, "irq low with fault and kill-done of context 1 enabled");
    ceu_dir::check(ceu_dir::count_done(1, `CEU_DONE_FAULTED) == 2,
                   $sformatf("%0d FAULTED beats in context 1, expected 2",
                             ceu_dir::count_done(1, `CEU_DONE_FAULTED)));
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_OK) == 6 && ceu_dir::count_done(2, `CEU_DONE_OK) == 2,
                   "contexts 0 and 2 did not complete every warp OK");
  endtask

  static task wr_irq_enable(ceu_env env);
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 32'hFF);
  endtask

  // ------------------------------------------------------------------
  // icache
  // ------------------------------------------------------------------
  // A loop whose body is longer than the cache, with forward jumps across lines
  static function ceu_prog long_program(ceu_env env, logic [31:0] base, int body_length);
    ceu_prog prog = new(base);
    int loop_at;
    int break_at;
    int jump_at;
    logic [31:0] top;
    void'(prog.add(ceu_prog::mov_imm(30, 0)));
    void'(prog.add(ceu_prog::mov_imm(31, 7)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    top = prog.here();
    for (int i = 0; i < body_length; i++) begin
      if (i % 37 == 36) begin
        jump_at = prog.add(ceu_prog::ctrl(`CEU_OP_JMP));
        for (int k = 0; k < 5 + i % 3; k++) void'(prog.add(ceu_prog::mov_imm(31, 32'hDEAD)));
        prog.set_target(jump_at, prog.here());
      end else if (i % 3 == 2) begin
        void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 16 + i % 8, 1, 2, 16 + (i + 1) % 8)));
      end else begin
        void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 8 + i % 8, 8 + (i + 3) % 8, i)));
      end
    end
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 30, 30, 1)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 0, 30, 2, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 0, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, top)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 29, 31, 30)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  // Straight code whose line at `error_line` answers the fetch with SLVERR
  static function ceu_prog error_program(ceu_env env, logic [31:0] base, int length,
                                         bit jump_over);
    ceu_prog prog = new(base);
    for (int i = 0; i < length; i++) begin
      if (jump_over && i == 15) void'(prog.add(ceu_prog::ctrl(`CEU_OP_JMP, base + 16 * 24)));
      else void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2 + i % 6, 2 + (i + 5) % 6, i)));
    end
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task icache(ceu_env env);
    ceu_prog long_a = long_program(env, 32'h0040_0000, 1150);
    ceu_prog long_b = long_program(env, 32'h0040_8000, 1150);
    ceu_prog faulting = error_program(env, 32'h0050_0000, 40, 0);
    ceu_prog skipping = error_program(env, 32'h0051_0000, 40, 1);
    ceu_axi_range_t range;
    logic [31:0] error_pc = faulting.base + 32'h100;
    logic [31:0] skip_line = skipping.base + 32'h100;
    int fault_tag;
    int slot = -1;
    bit prefetched = 0;

    ceu_dir::check(long_a.words.size() * 16 > 16384, "long program fits in the cache");
    env.ifetch.min_latency = 170;
    env.ifetch.max_latency = 230;
    env.ifetch.ar_stall_percent = 40;
    env.ifetch.r_gap_percent = 30;
    range.lo = error_pc;
    range.hi = error_pc + 63;
    env.ifetch.read_errors.push_back(range);
    range.lo = skip_line;
    range.hi = skip_line + 63;
    env.ifetch.read_errors.push_back(range);

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 900_000);
    env.watchdog_cycles = 40000;
    for (int c = 0; c < 4; c++) ceu_dir::enable(env, c);
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 32'hFF);

    ceu_dir::note("programs longer than the cache under 170-230 cycle latency");
    ceu_dir::send(env, ceu_dir::packet(env, 0, long_a.base, 16'hFFFF, 4, 3));
    ceu_dir::send(env, ceu_dir::packet(env, 0, long_a.base, 16'h0F0F, 4, 3));
    ceu_dir::send(env, ceu_dir::packet(env, 1, long_b.base, 16'h8001, 4, 3));
    ceu_dir::idle(env, 2000);

    ceu_dir::note("a fetch error in context 2 while context 2 also runs a long program");
    ceu_dir::send(env, ceu_dir::packet(env, 2, long_b.base, 16'hFFFF, 4, 3));
    begin
      ceu_warp_packet p = ceu_dir::packet(env, 2, faulting.base, 16'h3C3C, 4, 3);
      fault_tag = p.tag;
      ceu_dir::send(env, p);
    end
    ceu_dir::note("a jump in context 3 away from the line before an erroring one");
    ceu_dir::send(env, ceu_dir::packet(env, 3, skipping.base, 16'hFFFF, 4, 3));
    ceu_dir::finish_all(env);

    // Precise fault at the first instruction of the erroring line
    env.scoreboard.expected_faults = 1;
    ceu_dir::check(ceu_dir::fetch_faults.size() == 1, $sformatf(
                   "%0d fetch faults retired, expected 1", ceu_dir::fetch_faults.size()));
    if (ceu_dir::fetch_faults.size() > 0) begin
      ceu_dir::check(ceu_dir::fetch_faults[0].pc == error_pc && ceu_dir::fetch_faults[0].ctx == 2,
                     $sformatf("fetch fault at %h in context %0d", ceu_dir::fetch_faults[0].pc,
                               ceu_dir::fetch_faults[0].ctx));
      slot = ceu_dir::fetch_faults[0].slot;
    end
    ceu_dir::check(env.scoreboard.by_tag[fault_tag].model.seq == (error_pc - faulting.base) / 16 + 1,
                   "instructions older than the erroring line did not all retire");
    ceu_dir::expect_reg(env, ceu_dir::creg(2, `CEU_REG_C_FCAUSE),
                        32'h8000_0000 | (slot << 8) | `CEU_FAULT_FETCH, "C_FCAUSE of context 2");
    ceu_dir::expect_reg(env, ceu_dir::creg(2, `CEU_REG_C_FPC), error_pc, "C_FPC of context 2");
    ceu_dir::expect_reg(env, ceu_dir::creg(2, `CEU_REG_C_FADDR), error_pc, "C_FADDR of context 2");
    ceu_dir::expect_reg(env, `CEU_REG_CTX_STATE,
                        {16'd0, 2'd0, `CEU_CTX_ENABLED, 2'd0, `CEU_CTX_HALTED, 2'd0, `CEU_CTX_ENABLED,
                         2'd0, `CEU_CTX_ENABLED},
                        "context states after the fetch error");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 32'h44, "IRQ_STATUS after the fetch error");
    ceu_dir::check(ceu_dir_obs::fills_open[2] == 0, $sformatf(
                   "context 2 halted with %0d fetch bursts open", ceu_dir_obs::fills_open[2]));
    ceu_dir::check(ceu_dir::count_done(2, `CEU_DONE_FAULTED) == 2, $sformatf(
                   "%0d FAULTED beats in context 2, expected 2", ceu_dir::count_done(2, `CEU_DONE_FAULTED)));
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_OK) == 2 && ceu_dir::count_done(1, `CEU_DONE_OK) == 1 &&
                   ceu_dir::count_done(3, `CEU_DONE_OK) == 1, "warps of contexts 0, 1 and 3 did not end OK");
    foreach (ceu_dir_obs::fills[i]) if (ceu_dir_obs::fills[i].addr == skip_line) prefetched = 1;
    ceu_dir::note($sformatf("%0d fetch bursts; the line behind the jump was %sprefetched",
                            ceu_dir_obs::fills.size(), prefetched ? "" : "not "));
    // Each fill carries the context whose warp needed the line
    foreach (ceu_dir_obs::fills[i]) begin
      logic [31:0] addr = ceu_dir_obs::fills[i].addr;
      int ctx = ceu_dir_obs::fills[i].ctx;
      bit ok = 1;
      if (addr >= long_a.base && addr < long_b.base) ok = (ctx == 0);
      else if (addr >= long_b.base && addr < long_b.base + 32'h8000) ok = (ctx inside {1, 2});
      else if (addr[31:16] == faulting.base[31:16]) ok = (ctx == 2);
      else if (addr[31:16] == skipping.base[31:16]) ok = (ctx == 3);
      ceu_dir::check(ok, $sformatf("fetch burst at %h carries context %0d", addr, ctx));
    end
    ceu_dir::check(long_a.base + 16 * long_a.words.size() <= long_b.base, "long programs overlap");
  endtask

endclass
