// Fault, reset, dispatch and register tests

class ceu_tests_system extends ceu_test_lib;

  // ------------------------------------------------------------------
  // faults: each precise fault once, context halted, then re-enabled
  // ------------------------------------------------------------------
  static task faults(ceu_env env);
    logic [127:0] bad[$];
    logic [7:0] codes[$];
    string names[$];
    logic [127:0] word;
    logic [31:0] value;

    word = ceu_prog::alu(8'h07, 1, 2, 3);
    bad.push_back(word);
    codes.push_back(`CEU_FAULT_ILLEGAL);
    names.push_back("unlisted opcode");
    word = ceu_prog::alu(`CEU_OP_IADD, 1, 2, 3);
    word[`CEU_I_RSVD0] = 2'b01;
    bad.push_back(word);
    codes.push_back(`CEU_FAULT_ILLEGAL);
    names.push_back("reserved bits");
    bad.push_back(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_NOP), 0, 1));
    codes.push_back(`CEU_FAULT_ILLEGAL);
    names.push_back("guarded NOP");
    bad.push_back(ceu_prog::compare(`CEU_OP_ICMP, 1, 2, 3, 4'd6));
    codes.push_back(`CEU_FAULT_ILLEGAL);
    names.push_back("compare condition 6");
    bad.push_back(ceu_prog::alu(`CEU_OP_S2R, 1, 0, 0, 0, 4'd3));
    codes.push_back(`CEU_FAULT_ILLEGAL);
    names.push_back("S2R selector 3");
    word = ceu_prog::alu(`CEU_OP_LD, 1, 2);
    word[`CEU_I_SIZE] = 3'd6;
    bad.push_back(word);
    codes.push_back(`CEU_FAULT_ILLEGAL);
    names.push_back("load of size 6");
    if (!env.variant_c) begin
      bad.push_back(ceu_prog::alu(`CEU_OP_SAMPLE, 5, 1, 2));
      codes.push_back(`CEU_FAULT_ILLEGAL);
      names.push_back("sampler message to a destination not a multiple of 4");
    end else begin
      bad.push_back(ceu_prog::alu(`CEU_OP_SAMPLE, 4, 1, 2));
      codes.push_back(`CEU_FAULT_ILLEGAL);
      names.push_back("sampler message on the C variant");
    end
    if (!env.variant_c) begin
      bad.push_back(ceu_prog::alu(`CEU_OP_DADD, 2, 4, 6));
      codes.push_back(`CEU_FAULT_ILLEGAL);
      names.push_back("FP64 on the G variant");
    end else begin
      bad.push_back(ceu_prog::alu(`CEU_OP_DADD, 2, 5, 6));
      codes.push_back(`CEU_FAULT_ILLEGAL);
      names.push_back("odd register pair");
    end
    bad.push_back(ceu_prog::ctrl(`CEU_OP_ENDIF));
    codes.push_back(`CEU_FAULT_STACK_UNDER);
    names.push_back("ENDIF on an empty stack");
    bad.push_back(ceu_prog::ctrl(`CEU_OP_BREAK));
    codes.push_back(`CEU_FAULT_STACK_FRAME);
    names.push_back("BREAK outside a loop");
    bad.push_back(ceu_prog::alu(`CEU_OP_IADD, 1, 40, 3));
    codes.push_back(`CEU_FAULT_REG_BOUNDS);
    names.push_back("source beyond the allocation");
    bad.push_back(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FADD, 33, 1, 2), 0, 0));
    codes.push_back(`CEU_FAULT_REG_BOUNDS);
    names.push_back("empty instruction writing beyond the allocation");

    env.scoreboard.expected_faults = bad.size() + 1;
    setup(env, 4);

    // Fetch error on the line of the third instruction
    begin
      ceu_prog prog = env.new_program();
      ceu_axi_range_t range;
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 8, 0, 1)));
      void'(prog.add(ceu_prog::alu(`CEU_OP_FMUL, 9, 1, 2)));
      void'(prog.add(ceu_prog::alu(`CEU_OP_FMUL, 10, 1, 2)));
      void'(prog.add(ceu_prog::alu(`CEU_OP_FMUL, 11, 1, 2)));
      void'(prog.add(ceu_prog::alu(`CEU_OP_FMUL, 12, 1, 2)));
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
      void'(env.load(prog));
      range.lo = prog.base + 64;
      range.hi = prog.base + 127;
      env.ifetch.read_errors.push_back(range);
      $display("[%0d] fault case: fetch error response in context 3", ceu_obs::cycle);
      env.send(arith_packet(env, 3, prog.base, 16'hFFFF, 4, 4));
      env.wait_done();
      env.apb.read(ceu_apb_driver::ctx_reg(3, `CEU_REG_C_FCAUSE), value);
      ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_FETCH, $sformatf(
                     "fetch error: fault cause %h", value));
      env.apb.read(ceu_apb_driver::ctx_reg(3, `CEU_REG_C_FPC), value);
      ceu_obs::check(value == prog.base + 64, $sformatf("fetch error: fault PC %h", value));
      env.apb.write(`CEU_REG_IRQ_STATUS, 32'h88);
      env.apb.enable_context(3);
      env.scoreboard.draining[3] = 0;
    end
    foreach (bad[i]) begin
      ceu_prog prog = env.new_program();
      int ctx = i % 4;
      logic [31:0] fault_pc;
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 8, 0, 1)));
      void'(prog.add(ceu_prog::alu(`CEU_OP_FMUL, 9, 1, 2)));
      fault_pc = prog.here();
      void'(prog.add(bad[i]));
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 10, 0, 1)));
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
      void'(env.load(prog));
      $display("[%0d] fault case: %s in context %0d", ceu_obs::cycle, names[i], ctx);
      env.send(arith_packet(env, ctx, prog.base, 16'(ceu_rand::next()) | 16'h1, 4, 4));
      env.wait_done();

      // Record, state and interrupt status of the context
      env.apb.read(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_FCAUSE), value);
      ceu_obs::check(value[31] && value[7:0] == codes[i], $sformatf(
                     "%s: fault cause %h, expected code %0d", names[i], value, codes[i]));
      env.apb.read(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_FPC), value);
      ceu_obs::check(value == fault_pc, $sformatf(
                     "%s: fault PC %h, expected %h", names[i], value, fault_pc));
      env.apb.read(`CEU_REG_CTX_STATE, value);
      ceu_obs::check(value[4*ctx+:3] == `CEU_CTX_HALTED, $sformatf(
                     "%s: context state %0d, expected HALTED", names[i], value[4*ctx+:3]));
      env.apb.read(`CEU_REG_IRQ_STATUS, value);
      ceu_obs::check(
          value[ctx] && value[4+ctx], $sformatf(
          "%s: IRQ_STATUS %h lacks fault or kill-done of context %0d", names[i], value, ctx));
      env.apb.write(`CEU_REG_IRQ_STATUS, 32'h11 << ctx);

      // Enable the context again for the next case
      env.apb.enable_context(ctx);
      env.scoreboard.draining[ctx] = 0;
    end
  endtask

  // ------------------------------------------------------------------
  // reset: in mid-traffic, then a transfer on every input port in the first cycle after it
  // ------------------------------------------------------------------
  static task reset_test(ceu_env env);
    ceu_prog prog = arith_program(env, 200, 32);
    process senders[$];
    logic [31:0] value;
    ceu_warp_packet late;
    reset_apb_e apb;
    setup(env, 2);
    for (int round = 0; round < 4; round++) begin
      // Traffic on two contexts, and register reads beside it
      senders = {};
      fork
        begin
          senders.push_back(process::self());
          for (int w = 0; w < 8; w++)
          env.send(arith_packet(env, w % 2, prog.base, 16'(ceu_rand::next()) | 16'h1, 4, 16));
        end
        begin
          senders.push_back(process::self());
          forever begin
            env.apb.read(`CEU_REG_CYCLES, value);
            repeat (ceu_rand::range(0, 20)) @(posedge env.ctl_vif.clk);
          end
        end
      join_none
      repeat (ceu_rand::range(300, 3000)) @(posedge env.ctl_vif.clk);
      $display("[%0d] reset in mid-traffic, round %0d, %0d instructions retired so far",
               ceu_obs::cycle, round, env.scoreboard.retired_total);

      // Reset for a few cycles, dropping everything in flight
      apb = reset_apb_e'(round % 3);
      enter_reset(env, senders, ceu_rand::range(1, 8), apb);
      ceu_obs::clear();
      env.scoreboard = new(env.ifetch, env.variant_c);

      // Contexts are DISABLED after reset, so the header offered as it ends is dropped
      late = env.packet(round % 4, prog.base, 16'hFFFF, 4, round % 2);
      leave_reset(env, "reset", late, apb);
      env.wait_done();
      ceu_obs::check(env.scoreboard.drops == 1, "warp sent to a disabled context not dropped");
      env.scoreboard.drops = 0;
      check_after_reset(env, "reset", late);

      // Normal operation again
      env.apb.enable_context(0);
      env.apb.enable_context(1);
      for (int w = 0; w < 4; w++)
      env.send(arith_packet(env, w % 2, prog.base, 16'(ceu_rand::next()) | 16'h1, 4, 16));
      env.wait_done();
    end
  endtask

  // ------------------------------------------------------------------
  // dispatch: payload rules, workgroups, drops and the quota fault
  // ------------------------------------------------------------------
  static function ceu_prog echo_program(ceu_env env, int regs, int to);
    ceu_prog prog = env.new_program();
    for (int j = 0; j < regs; j++) void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, to + j, j, 0)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task dispatch_test(ceu_env env);
    ceu_prog echo = echo_program(env, 16, 16);
    ceu_prog in_place = echo_program(env, 8, 0);
    ceu_warp_packet p;
    logic [31:0] value;
    logic [127:0] quota_header;

    // Context 0 open, context 1 with a quota of two warps, contexts 2 and 3 disabled
    env.reset();
    env.start();
    env.apb.enable_context(0);
    env.apb.enable_context(1, 2, 16);

    $display("[%0d] dispatch: full payload", ceu_obs::cycle);
    env.send(env.packet(0, echo.base, 16'hFFFF, 4, 8));

    $display("[%0d] dispatch: tlast inside r3", ceu_obs::cycle);
    p = env.packet(0, echo.base, 16'hFFFF, 4, 8);
    p.payload_beats = 14;
    env.send(p);

    $display("[%0d] dispatch: beats beyond NPAYLOAD", ceu_obs::cycle);
    p = env.packet(0, echo.base, 16'hFFFF, 4, 6);
    p.npayload = 3;
    env.send(p);

    $display("[%0d] dispatch: header with tlast", ceu_obs::cycle);
    p = env.packet(0, echo.base, 16'hFFFF, 4, 0);
    p.npayload = 5;
    env.send(p);

    $display("[%0d] dispatch: payload beyond the allocation", ceu_obs::cycle);
    env.send(env.packet(0, in_place.base, 16'hFFFF, 1, 12));

    $display("[%0d] dispatch: warp with an empty channel mask", ceu_obs::cycle);
    env.send(env.packet(0, echo.base, 16'h0000, 4, 2));

    // Later headers of a workgroup carry fields that must be ignored
    $display("[%0d] dispatch: workgroup of three", ceu_obs::cycle);
    for (int w = 0; w < 3; w++) begin
      p = env.packet(0, echo.base, 16'(ceu_rand::next()), 4, 4, 3, w == 0);
      if (w > 0) begin
        p.header_ctx = 2;
        p.header_first = 1;
        p.header_blocks = 0;
        p.header_warps = 9;
      end
      env.send(p);
    end
    env.wait_done();

    $display("[%0d] dispatch: disabled context", ceu_obs::cycle);
    env.scoreboard.expected_drops = 1;
    env.send(env.packet(2, echo.base, 16'hFFFF, 4, 1));
    env.wait_done();
    env.apb.read(ceu_apb_driver::ctx_reg(2, `CEU_REG_C_DROPPED), value);
    ceu_obs::check(value == 1, $sformatf("context 2 dropped count %0d", value));
    env.apb.read(ceu_apb_driver::ctx_reg(2, `CEU_REG_C_FCAUSE), value);
    ceu_obs::check(!value[31], "a drop for a disabled context recorded a fault");

    $display("[%0d] dispatch: workgroup above the warp quota", ceu_obs::cycle);
    env.scoreboard.expected_drops = 4;
    env.scoreboard.draining[1] = 1;
    for (int w = 0; w < 3; w++) begin
      p = env.packet(1, echo.base, 16'hFFFF, 4, 1, 3, w == 0);
      if (w == 0) quota_header = p.header();
      env.send(p);
    end
    env.wait_done();
    env.apb.read(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_FCAUSE), value);
    ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_QUOTA, $sformatf(
                   "quota fault cause %h", value));
    env.apb.read(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_FPC), value);
    ceu_obs::check(value == echo.base, $sformatf("quota fault PC %h", value));
    env.apb.read(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_FADDR), value);
    ceu_obs::check(value == quota_header[31:0], $sformatf(
                   "quota fault address %h, expected header bits %h", value, quota_header[31:0]));
    env.apb.read(`CEU_REG_CTX_STATE, value);
    ceu_obs::check(value[6:4] == `CEU_CTX_HALTED && value[2:0] == `CEU_CTX_ENABLED, $sformatf(
                   "context states %h after the quota fault", value[15:0]));
  endtask

  // ------------------------------------------------------------------
  // kill: one context killed in mid-traffic, the others unaffected
  // ------------------------------------------------------------------
  static task kill_test(ceu_env env);
    ceu_prog prog = busy_program(env, 16, 30);
    logic [31:0] value;
    int polls = 0;
    setup(env, 4);
    for (int w = 0; w < 16; w++)
      env.send(arith_packet(env, w % 4, prog.base, 16'(ceu_rand::next()) | 16'h1, 4, 8));
    wait (env.scoreboard.launches == 16);
    repeat (ceu_rand::range(500, 2000)) @(posedge env.ctl_vif.clk);
    $display("[%0d] kill context 2", ceu_obs::cycle);
    env.scoreboard.killed[2]   = 1;
    env.scoreboard.draining[2] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(2, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
    env.wait_done();
    do begin
      env.apb.read(`CEU_REG_CTX_STATE, value);
      polls++;
    end while (value[10:8] != `CEU_CTX_HALTED && polls < 1000);
    ceu_obs::check(
        value[15:0] == {2'b00, `CEU_CTX_ENABLED, 2'b00, `CEU_CTX_HALTED, 2'b00, `CEU_CTX_ENABLED, 2'b00,
                        `CEU_CTX_ENABLED},
        $sformatf("context states %h after the kill", value[15:0]));
    env.apb.read(ceu_apb_driver::ctx_reg(2, `CEU_REG_C_FCAUSE), value);
    ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_KILL, $sformatf("kill record %h", value));
    env.apb.read(`CEU_REG_IRQ_STATUS, value);
    ceu_obs::check(value[6] && !value[2], $sformatf(
                   "IRQ_STATUS %h: kill-done of context 2 only, no fault bit", value));
  endtask

  // ------------------------------------------------------------------
  // apb: reset values and refused accesses
  // ------------------------------------------------------------------
  static task apb_test(ceu_env env);
    logic [31:0] value;
    logic [31:0] rdata;
    bit slverr;
    env.reset();
    env.start();

    // Reset values
    env.apb.read(`CEU_REG_ID, value);
    ceu_obs::check(value == (env.variant_c ? 32'h4345_5543 : 32'h4345_5547), $sformatf(
                   "ID %h", value));
    env.apb.read(`CEU_REG_CAPS, value);
    ceu_obs::check(value[0] == env.variant_c && value[15:8] == 16 && value[23:16] == 4, $sformatf(
                   "CAPS %h", value));
    env.apb.read(`CEU_REG_MODE, value);
    ceu_obs::check(value == `CEU_MODE_SCC, $sformatf("MODE reset value %h", value));
    env.apb.read(`CEU_REG_RETRY, value);
    ceu_obs::check(value == 16, $sformatf("RETRY reset value %h", value));
    for (int c = 0; c < 4; c++) begin
      env.apb.read(ceu_apb_driver::ctx_reg(c, `CEU_REG_C_QUOTA), value);
      ceu_obs::check(value == {7'd0, 9'd256, 11'd0, 5'd16}, $sformatf(
                     "context %0d quota reset value %h", c, value));
      env.apb.read(ceu_apb_driver::ctx_reg(c, `CEU_REG_C_WEIGHT), value);
      ceu_obs::check(value == 1, $sformatf("context %0d weight reset value %h", c, value));
    end

    // Refused writes have no effect
    env.apb.write(`CEU_REG_MODE, 3, 1);
    env.apb.read(`CEU_REG_MODE, value);
    ceu_obs::check(value == `CEU_MODE_SCC, "a refused MODE write changed the mode");
    env.apb.transfer(1, `CEU_REG_MODE, `CEU_MODE_BCC, rdata, slverr, 4'h7);
    ceu_obs::check(slverr, "a write with partial strobes was accepted");
    env.apb.read(`CEU_REG_MODE, value);
    ceu_obs::check(value == `CEU_MODE_SCC, "a partial-strobe write changed the mode");
    env.apb.write(`CEU_REG_ID, 0, 1);
    env.apb.write(12'h01C, 0, 1);
    env.apb.read(12'h01C, value, 1);
    ceu_obs::check(value == 0, "an unmapped read returned data");
    env.apb.read(12'h200, value, 1);
    env.apb.read(ceu_apb_driver::ctx_reg(1, 6'h38), value, 1);
    env.apb.read(`CEU_REG_PERF_CLEAR, value);
    ceu_obs::check(value == 0, "a write-only register read non-zero");
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_QUOTA), 32'd17, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_QUOTA), {7'd0, 9'd257, 16'd4}, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 32'h3, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 32'h0, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_DISABLE, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL, 1);

    // SLM windows: granule, range and overlap
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_SLM_BASE), 32'd100, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_SLM_LIMIT), 32'd65536 + 128, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_SLM_LIMIT), 32'd4096);
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_SLM_BASE), 32'd2048);
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_SLM_LIMIT), 32'd8192, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_SLM_BASE), 32'd4096);
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_SLM_LIMIT), 32'd8192);
    env.apb.read(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_SLM_BASE), value);
    ceu_obs::check(value == 4096, $sformatf("context 1 SLM base %0d", value));

    // A window cannot change while the context is enabled
    env.apb.enable_context(1);
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_SLM_LIMIT), 32'd16384, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_ENABLE, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_DISABLE);
    env.apb.read(`CEU_REG_CTX_STATE, value);
    ceu_obs::check(value[6:4] == `CEU_CTX_DISABLED, $sformatf("context 1 state %0d", value[6:4]));
  endtask

  // ------------------------------------------------------------------
  // drr: four saturating contexts weighted 4:2:1:1
  // ------------------------------------------------------------------
  static function int issue_port(int retire_port);
    case (retire_port)
      `CEU_RET_FPU_WB, `CEU_RET_FPU_ISS: return 0;
      `CEU_RET_INT_WB, `CEU_RET_INT_ISS: return 1;
      `CEU_RET_LSU_WB, `CEU_RET_LSU_ISS, `CEU_RET_LSU_AGU, `CEU_RET_MSG: return 2;
      default: return -1;
    endcase
  endfunction

  // Pipe cycles charged for a retired ALU instruction, at least one for every grant: SCC takes
  // max(1, ceil(n/4)) cycles, BCC one per non-empty quad and OFF four
  static function int charged_cycles(ceu_retire_t ev, logic [1:0] mode);
    int quads = 0;
    int cycles;
    for (int q = 0; q < 4; q++) if (ev.exec[4*q+:4] != 0) quads++;
    case (mode)
      `CEU_MODE_OFF: cycles = 4;
      `CEU_MODE_BCC: cycles = quads;
      default: cycles = ($countones(ev.exec) + 3) / 4;
    endcase
    return (cycles < 1) ? 1 : cycles;
  endfunction

  // Worst window of each port in the last check of fairness
  static real fairness_worst[3];

  // Check every window of `window` cycles, one starting at each cycle, on each port that issues
  // and that the test saturates. A context's share must lie within 5% of its weight share,
  // relative to that share. A share counts instructions, or with `by_cycles` the pipe cycles
  // charged to them under `mode`. With `check` clear the worst window is only reported. Only
  // the contexts of `group` are counted.
  static function void check_fairness(ceu_retire_t history[$], longint unsigned first,
                                      longint unsigned last, int weights[4], int window,
                                      bit [2:0] saturated = 3'b111, string label = "drr",
                                      bit by_cycles = 0, logic [1:0] mode = `CEU_MODE_SCC,
                                      bit check = 1, bit [3:0] group = 4'b1111);
    string names[3] = '{"FPU", "INT", "LSU"};
    string unit = by_cycles ? "cycles charged" : "issued";
    int span = int'(last - first);
    int weight_sum = 0;
    foreach (weights[c]) if (group[c]) weight_sum += weights[c];
    fairness_worst = '{0.0, 0.0, 0.0};
    ceu_obs::check(span >= window, $sformatf(
                   "%s: saturation lasted %0d cycles, shorter than one window of %0d", label, span,
                   window));
    if (span < window) return;
    for (int port = 0; port < 3; port++) begin
      int counts[4][];
      int sums[4] = '{0, 0, 0, 0};
      longint unsigned grants = 0;
      real worst = 0.0;
      int worst_start = 0;
      int worst_ctx = 0;
      real worst_share = 0.0;
      int failing = 0;
      if (!saturated[port]) continue;
      foreach (counts[c]) counts[c] = new[span];
      foreach (counts[c, i]) counts[c][i] = 0;
      foreach (history[i]) begin
        ceu_retire_t ev = history[i];
        if (issue_port(ev.port) != port || !group[ev.ctx]) continue;
        if (ev.cycle < first || ev.cycle >= last) continue;
        counts[ev.ctx][ev.cycle-first] += by_cycles ? charged_cycles(ev, mode) : 1;
        grants++;
      end
      if (grants == 0) begin
        $display("%s: %s port issued nothing, not checked", label, names[port]);
        continue;
      end
      begin
        int totals[4] = '{0, 0, 0, 0};
        foreach (counts[c, i]) totals[c] += counts[c][i];
        $display("%s: %s port, %0d issued in %0d cycles, %s per context %0d %0d %0d %0d", label,
                 names[port], grants, span, unit, totals[0], totals[1], totals[2], totals[3]);
      end

      // Slide the window one cycle at a time over running sums
      for (int i = 0; i < window; i++) foreach (sums[c]) sums[c] += counts[c][i];
      for (int start = 0; start + window <= span; start++) begin
        int total = sums[0] + sums[1] + sums[2] + sums[3];
        bit bad = 0;
        foreach (sums[c]) begin
          real want;
          real share;
          real deviation;
          if (!group[c]) continue;
          want = real'(weights[c]) / real'(weight_sum);
          share = (total == 0) ? 0.0 : real'(sums[c]) / real'(total);
          deviation = (share > want ? share - want : want - share) / want;
          if (deviation > 0.05) bad = 1;
          if (deviation > worst) begin
            worst = deviation;
            worst_start = start;
            worst_ctx = c;
            worst_share = share;
          end
        end
        if (bad) failing++;
        if (start + window < span)
          foreach (sums[c]) sums[c] += counts[c][start+window] - counts[c][start];
      end
      fairness_worst[port] = worst;
      $display(
          "%s: %s port, %s, %0d windows of %0d cycles, worst at cycle %0d: context %0d share %.4f against %.4f (%.2f%% off), %0d windows outside 5%%%s",
          label, names[port], unit, span - window + 1, window, first + worst_start, worst_ctx,
          worst_share, real'(weights[worst_ctx]) / real'(weight_sum), 100.0 * worst, failing,
          check ? "" : ", reported only");
      if (check)
        ceu_obs::check(failing == 0, $sformatf(
                       "%s: %s port, %0d of %0d windows outside 5%% of the weight share, worst %.2f%% off",
                       label, names[port], failing, span - window + 1, 100.0 * worst));
    end
  endfunction

  static task drr(ceu_env env);
    int weights[4] = '{4, 2, 1, 1};
    ceu_prog prog;
    longint unsigned first;
    longint unsigned last;
    int iterations;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 60;
    prog = busy_program(env, 32, iterations);
    setup(env, 4, weights);
    set_mode(env, `CEU_MODE_SCC);
    for (int w = 0; w < 16; w++) begin
      ceu_warp_packet p = arith_packet(env, w % 4, prog.base, 16'hFFFF, 4, 8);
      // Full guards, so every instruction of a port costs the same cycles
      for (int r = 0; r < 4; r++)
      for (int c = 0; c < `CEU_CHANNELS; c++) p.payload[r][c] = 32'h8000_0000;
      env.send(p);
    end

    // Saturation lasts from the last launch until the first warp leaves
    wait (env.scoreboard.launches == 16);
    env.scoreboard.history = {};
    env.scoreboard.keep_history = 1;
    first = ceu_obs::cycle;
    wait (env.scoreboard.done_beats > 0 || ceu_obs::errors > 0);
    last = ceu_obs::cycle;
    env.scoreboard.keep_history = 0;
    $display("drr: saturation from cycle %0d to %0d", first, last);
    check_fairness(env.scoreboard.history, first, last, weights, 10000);
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // case: one assembled program on one warp per mode
  // ------------------------------------------------------------------
  static task program_case(ceu_env env);
    ceu_prog prog = env.new_program();
    logic [1:0] modes[3] = '{`CEU_MODE_OFF, `CEU_MODE_BCC, (`CEU_MODE_SCC)};
    string path;
    string only;
    int mask;
    if (!$value$plusargs("HEX=%s", path)) ceu_obs::error("case test needs +HEX=program.hex");
    if (!$value$plusargs("MASK=%h", mask)) mask = 16'hFFFF;
    prog.load_hex(path);
    ceu_obs::check(prog.words.size() > 0, $sformatf("%s holds no instruction", path));
    void'(env.load(prog));
    $display("case %s: %0d instructions", path, prog.words.size());
    setup(env, 1);
    foreach (modes[m]) begin
      if ($value$plusargs("MODE=%s", only) && only != mode_name(modes[m])) continue;
      set_mode(env, modes[m]);
      env.send(arith_packet(env, 0, prog.base, 16'(mask), 32, 16));
      env.wait_done();
    end
  endtask
endclass
