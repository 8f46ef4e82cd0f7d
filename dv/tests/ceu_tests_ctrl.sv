// Control-flow and arbitration tests

class ceu_tests_ctrl extends ceu_test_lib;

  // ------------------------------------------------------------------
  // rand-ctrl: structured control flow
  // ------------------------------------------------------------------
  // Registers: r0-r7 payload, r8-r15 arithmetic, r16-r31 loop counters, r32-r47 loop limits
  static function void random_block(ceu_prog prog, int depth, int loop_depth, int items,
                                    ref int pending_targets[$]);
    for (int i = 0; i < items; i++) begin
      int pick = ceu_rand::range(0, 99);
      if (pick < 40 || depth >= 5) begin
        logic [127:0] word = ceu_prog::alu(ceu_rand::percent(50) ? `CEU_OP_IADD : `CEU_OP_FFMA,
                                           8 + ceu_rand::range(0, 7), ceu_rand::range(0, 15),
                                           ceu_rand::range(0, 15), ceu_rand::range(0, 15));
        if (ceu_rand::percent(30)) word = ceu_prog::guarded(word, ceu_rand::range(0, 2), 0);
        void'(prog.add(word));
        if (ceu_rand::percent(30))
          void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, ceu_rand::range(0, 2),
                                           ceu_rand::range(0, 15), ceu_rand::range(0, 15),
                                           3'(ceu_rand::range(0, 5)))));
      end else if (pick < 60) begin
        random_if(prog, depth, loop_depth);
      end else if (pick < 75 && loop_depth < 3) begin
        random_loop(prog, depth, loop_depth);
      end else if (pick < 90 && loop_depth > 0) begin
        // Guarded BREAK or CONTINUE to the next closing instruction at this level
        int at = prog.add(ceu_prog::guarded(
            ceu_prog::ctrl(ceu_rand::percent(50) ? `CEU_OP_BREAK : `CEU_OP_CONT),
            ceu_rand::range(0, 2), ceu_rand::range(0, 1)));
        pending_targets.push_back(at);
      end else if (ceu_rand::percent(30)) begin
        int at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_EXIT), ceu_rand::range(0, 2),
                                            0));
        pending_targets.push_back(at);
      end
    end
  endfunction

  static function void resolve(ceu_prog prog, ref int pending_targets[$], input logic [31:0] target);
    foreach (pending_targets[i]) prog.set_target(pending_targets[i], target);
    pending_targets = {};
  endfunction

  static function void random_if(ceu_prog prog, int depth, int loop_depth);
    int if_at;
    int else_at;
    int inner[$];
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 2, ceu_rand::range(0, 15),
                                     ceu_rand::range(0, 15), 3'(ceu_rand::range(0, 5)))));
    if_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_IF), 2, ceu_rand::range(0, 1)));
    random_block(prog, depth + 1, loop_depth, ceu_rand::range(1, 4), inner);
    if (ceu_rand::percent(60)) begin
      resolve(prog, inner, prog.here());
      prog.set_target(if_at, prog.here());
      else_at = prog.add(ceu_prog::ctrl(`CEU_OP_ELSE));
      random_block(prog, depth + 1, loop_depth, ceu_rand::range(1, 4), inner);
      resolve(prog, inner, prog.here());
      prog.set_target(else_at, prog.here());
    end else begin
      resolve(prog, inner, prog.here());
      prog.set_target(if_at, prog.here());
    end
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF)));
  endfunction

  static function void random_loop(ceu_prog prog, int depth, int loop_depth);
    int loop_at;
    int break_at;
    int inner[$];
    logic [31:0] body;
    int counter = 16 + depth;
    int limit = 32 + depth;
    void'(prog.add(ceu_prog::mov_imm(counter, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    body = prog.here();
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, counter, counter, 1)));
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 3, counter, limit, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 3, 0));
    inner.push_back(break_at);
    random_block(prog, depth + 1, loop_depth + 1, ceu_rand::range(1, 5), inner);
    resolve(prog, inner, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body)));
    prog.set_target(loop_at, prog.here());
  endfunction

  static function ceu_prog ctrl_program(ceu_env env, int items);
    ceu_prog prog = env.new_program();
    int top[$];
    // Loop limits of 1 to 3 iterations per channel
    for (int d = 0; d < 16; d++) begin
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_AND, 32 + d, d % 8, 3)));
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IMAX, 32 + d, 32 + d, 1)));
    end
    for (int p = 0; p < 3; p++)
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, p, p, p + 3, `CEU_CMP_LT)));
    random_block(prog, 0, 0, items, top);
    resolve(prog, top, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  // Nested divergent loops, `levels` deep; odd channels loop twice at every fourth level
  static function ceu_prog deep_loop_program(ceu_env env, int levels);
    ceu_prog prog = env.new_program();
    int loop_at[$];
    logic [31:0] body[$];
    int break_at;
    void'(prog.add(ceu_prog::s2r(1, `CEU_S2R_CHANNEL)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_AND, 2, 1, 1)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2, 2, 1)));
    void'(prog.add(ceu_prog::mov_imm(3, 1)));
    for (int d = 0; d < levels; d++) begin
      void'(prog.add(ceu_prog::mov_imm(16 + d, 0)));
      loop_at.push_back(prog.add(ceu_prog::ctrl(`CEU_OP_LOOP)));
      body.push_back(prog.here());
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 16 + d, 16 + d, 1)));
    end
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 8, 8, 1)));
    for (int d = levels - 1; d >= 0; d--) begin
      void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 3, 16 + d, (d % 4 == 0) ? 2 : 3,
                                       `CEU_CMP_GE)));
      break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 3, 0));
      prog.set_target(break_at, prog.here());
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body[d])));
      prog.set_target(loop_at[d], prog.here());
    end
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 9, 8, 0)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task rand_ctrl(ceu_env env);
    ceu_prog progs[4];
    ceu_prog limit_prog;
    ceu_prog over_prog;
    logic [1:0] modes[3] = '{`CEU_MODE_OFF, `CEU_MODE_BCC, (`CEU_MODE_SCC)};
    logic [31:0] state;
    for (int i = 0; i < 4; i++) progs[i] = ctrl_program(env, 12);
    limit_prog = deep_loop_program(env, `CEU_STACK_DEPTH);
    over_prog = deep_loop_program(env, `CEU_STACK_DEPTH + 1);
    env.scoreboard.expected_faults = 1;
    setup(env, 4);
    foreach (modes[m]) begin
      set_mode(env, modes[m]);
      for (int w = 0; w < 16; w++)
      env.send(arith_packet(env, w % 4, progs[w%4].base, 16'(ceu_rand::next()) | 16'h0001, 6,
                            8));
      env.wait_done();
    end

    // The stack limit in context 0, one past it in context 1, others running
    env.send(env.packet(0, limit_prog.base, 16'hFFFF, 8, 0));
    env.send(env.packet(1, over_prog.base, 16'hFFFF, 8, 0));
    for (int w = 0; w < 6; w++)
    env.send(arith_packet(env, 2 + w % 2, progs[w%4].base, 16'(ceu_rand::next()) | 16'h0001, 6,
                          8));
    env.wait_done();
    env.apb.read(`CEU_REG_CTX_STATE, state);
    ceu_obs::check(state[6:4] == `CEU_CTX_HALTED && state[2:0] == `CEU_CTX_ENABLED &&
                   state[10:8] == `CEU_CTX_ENABLED && state[14:12] == `CEU_CTX_ENABLED,
                   $sformatf("context states %h after the overflow", state[15:0]));
    env.apb.read(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_FCAUSE), state);
    ceu_obs::check(state[31] && state[7:0] == `CEU_FAULT_STACK_OVER, $sformatf(
                   "context 1 fault cause %h", state));
  endtask
endclass
