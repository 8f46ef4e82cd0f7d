// Message port tests

class ceu_tests_msg extends ceu_test_lib;

  static function logic [127:0] sample(int dst, int u, int v, logic [31:0] sampler);
    logic [127:0] word = ceu_prog::alu(`CEU_OP_SAMPLE, dst, u, v);
    word[`CEU_I_IMM] = sampler;
    return word;
  endfunction

  static function logic [127:0] rtwrite(int src, logic [31:0] target);
    logic [127:0] word = ceu_prog::alu(`CEU_OP_RTWRITE, 0, src);
    word[`CEU_I_IMM] = target;
    return word;
  endfunction

  // Read back registers through the integer pipe, so that the model checks every channel
  static function void read_back(ceu_prog prog, int from, int count, int to);
    for (int j = 0; j < count; j++)
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, to + j, from + j, 0)));
  endfunction

  // r0 and r1 coordinates, r2 and r3 sign bits for divergence; SAMPLE inside IF and ELSE,
  // a guarded SAMPLE after them, and every destination read back under the full mask
  static function ceu_prog sample_program(ceu_env env, int rounds);
    ceu_prog prog = env.new_program();
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 0, 2, 0, `CEU_CMP_LT)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 1, 3, 0, `CEU_CMP_LT)));
    for (int round = 0; round < rounds; round++) begin
      int if_at;
      int else_at;
      if_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_IF), 0, 0));
      void'(prog.add(sample(8, 0, 1, ceu_rand::next())));
      prog.set_target(if_at, prog.here());
      else_at = prog.add(ceu_prog::ctrl(`CEU_OP_ELSE));
      void'(prog.add(sample(8, 1, 0, ceu_rand::next())));
      prog.set_target(else_at, prog.here());
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF)));
      void'(prog.add(ceu_prog::guarded(sample(12, 0, 3, ceu_rand::next()), 1, 0)));
      read_back(prog, 8, 8, 16);
      // New coordinates for the next round
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 0, 0, 32'h0001_0003)));
      void'(prog.add(ceu_prog::alu(`CEU_OP_XOR, 1, 1, 17)));
    end
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  // Render-target writes of r0 to r7 under full, guarded and divergent masks, and one after a
  // source is rewritten, which must carry the new value
  static function ceu_prog rtwrite_program(ceu_env env, int rounds);
    ceu_prog prog = env.new_program();
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 0, 8, 0, `CEU_CMP_LT)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 1, 9, 0, `CEU_CMP_LT)));
    for (int round = 0; round < rounds; round++) begin
      int if_at;
      void'(prog.add(rtwrite(0, ceu_rand::range(0, 7))));
      void'(prog.add(ceu_prog::guarded(rtwrite(4, ceu_rand::range(0, 7)), 0, 0)));
      if_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_IF), 1, 0));
      void'(prog.add(rtwrite(4, ceu_rand::range(0, 7))));
      prog.set_target(if_at, prog.here());
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF)));
      void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 1, 1, 1)));
      void'(prog.add(rtwrite(0, ceu_rand::range(0, 7))));
    end
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  // Reset, enable the contexts and start the message agents
  static task msg_setup(ceu_env env, int contexts);
    ceu_msg_model::built = 1;
    ceu_msg_model::clear();
    setup(env, contexts);
    ceu_msg_agents::sampler.run();
    ceu_msg_agents::rt.run();
  endtask

  // Every request answered, every render-target write seen
  static task msg_final(string test);
    // Let the packets of RTWRITEs that retired before the last warp ended leave the stream
    for (int wait_cycles = 0; wait_cycles < 4000 && ceu_msg_model::required_rt() != 0;
         wait_cycles++)
      @(posedge ceu_msg_agents::rt.ctl_vif.clk);
    ceu_msg_agents::rt.final_check();
    ceu_obs::check(ceu_msg_agents::sampler.waiting.size() == 0, $sformatf(
                   "%s: %0d sampler requests never answered", test,
                   ceu_msg_agents::sampler.waiting.size()));
    $display("%s: %0d SAMPLE and %0d RTWRITE executed by the model, %0d sampler requests, %0d responses, %0d render-target packets matched",
             test, ceu_msg_model::samples, ceu_msg_model::rt_writes,
             ceu_msg_agents::sampler.requests, ceu_msg_agents::sampler.responses,
             ceu_msg_agents::rt.matched);
    ceu_obs::check(ceu_msg_model::samples + ceu_msg_model::rt_writes > 0, $sformatf(
                   "%s: no message instruction executed", test));
  endtask

  // ------------------------------------------------------------------
  // msg-sample: divergent SAMPLE under OFF, BCC and SCC
  // ------------------------------------------------------------------
  static task msg_sample(ceu_env env);
    logic [1:0] modes[3] = '{`CEU_MODE_OFF, `CEU_MODE_BCC, (`CEU_MODE_SCC)};
    ceu_prog prog = sample_program(env, 4);
    msg_setup(env, 2);
    foreach (modes[m]) begin
      set_mode(env, modes[m]);
      for (int w = 0; w < 12; w++) begin
        logic [15:0] mask = (w % 4 == 0) ? 16'hFFFF : 16'(ceu_rand::next());
        env.send(env.packet(w % 2, prog.base, mask, 3, 4));
      end
      env.wait_done();
    end
    msg_final("msg-sample");
  endtask

  // ------------------------------------------------------------------
  // msg-rtwrite: render-target writes checked against the model
  // ------------------------------------------------------------------
  static task msg_rtwrite(ceu_env env);
    ceu_prog prog = rtwrite_program(env, 4);
    msg_setup(env, 2);
    for (int w = 0; w < 12; w++)
      env.send(env.packet(w % 2, prog.base, 16'(ceu_rand::next()) | 16'h8001, 2, 10));
    env.wait_done();
    msg_final("msg-rtwrite");
  endtask

  // ------------------------------------------------------------------
  // msg-backpressure: every stream stalled, responses late and out of order
  // ------------------------------------------------------------------
  static task msg_backpressure(ceu_env env);
    ceu_prog sampling = sample_program(env, 3);
    ceu_prog writing = rtwrite_program(env, 3);
    msg_setup(env, 4);
    ceu_msg_agents::sampler.req_stall_percent = 70;
    ceu_msg_agents::sampler.rsp_gap_percent = 60;
    ceu_msg_agents::sampler.min_latency = 20;
    ceu_msg_agents::sampler.max_latency = 400;
    ceu_msg_agents::rt.stall_percent = 80;
    for (int w = 0; w < 16; w++) begin
      logic [15:0] mask = 16'(ceu_rand::next()) | 16'h0001;
      if (w % 2) env.send(env.packet(w % 4, writing.base, mask, 2, 10));
      else env.send(env.packet(w % 4, sampling.base, mask, 3, 4));
    end
    env.wait_done();
    msg_final("msg-backpressure");
  endtask

  // ------------------------------------------------------------------
  // msg-kill: a context killed with sampler requests outstanding
  // ------------------------------------------------------------------
  static task msg_kill(ceu_env env);
    ceu_prog prog = sample_program(env, 6);
    logic [31:0] value;
    int waited = 0;
    bit halted_early = 0;
    msg_setup(env, 3);
    ceu_msg_agents::sampler.hold_ctx[1] = 1;
    for (int w = 0; w < 12; w++) env.send(env.packet(w % 3, prog.base, 16'hFFFF, 3, 4));

    // Kill context 1 once two of its requests wait, while contexts 0 and 2 keep sampling
    while (ceu_msg_agents::sampler.outstanding(1) < 2 && waited < 20000) begin
      @(posedge env.ctl_vif.clk);
      waited++;
    end
    ceu_obs::check(ceu_msg_agents::sampler.outstanding(1) >= 2,
                   "msg-kill: context 1 never had two sampler requests outstanding");
    $display("[%0d] msg-kill: kill context 1 with %0d requests outstanding", ceu_obs::cycle,
             ceu_msg_agents::sampler.outstanding(1));
    env.scoreboard.killed[1]   = 1;
    env.scoreboard.draining[1] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);

    // The context must not halt while its requests await responses
    repeat (500) begin
      env.apb.read(`CEU_REG_CTX_STATE, value);
      if (value[6:4] == `CEU_CTX_HALTED) halted_early = 1;
    end
    ceu_obs::check(!halted_early, "msg-kill: context 1 halted with sampler requests outstanding");
    ceu_msg_agents::sampler.hold_ctx[1] = 0;
    env.wait_done();
    env.apb.read(`CEU_REG_CTX_STATE, value);
    ceu_obs::check(value[15:0] == {2'b00, `CEU_CTX_DISABLED, 2'b00, `CEU_CTX_ENABLED, 2'b00,
                                   `CEU_CTX_HALTED, 2'b00, `CEU_CTX_ENABLED}, $sformatf(
                   "msg-kill: context states %h after the kill", value[15:0]));
    env.apb.read(`CEU_REG_MSG_ERRORS, value);
    ceu_obs::check(value == 0, $sformatf("msg-kill: %0d message errors, expected none", value));
    $display("msg-kill: %0d message instructions dropped by the drain",
             ceu_sampler_model::dropped);
    msg_final("msg-kill");
  endtask

  // ------------------------------------------------------------------
  // msg-errors: every error case of the sampler response
  // ------------------------------------------------------------------
  static function ceu_prog one_sample_program(ceu_env env);
    ceu_prog prog = env.new_program();
    void'(prog.add(sample(8, 0, 1, 32'h0000_0042)));
    read_back(prog, 8, 4, 16);
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task expect_msg_errors(ceu_env env, string what, int want);
    logic [31:0] value;
    env.apb.read(`CEU_REG_MSG_ERRORS, value);
    ceu_obs::check(value == want, $sformatf("%s: MSG_ERRORS %0d, expected %0d", what, value, want));
    env.apb.read(`CEU_REG_IRQ_STATUS, value);
    ceu_obs::check(value[`CEU_IRQ_MSG_ERROR] == (want > 0), $sformatf(
                   "%s: IRQ_STATUS %h, message error bit expected %0d", what, value, want > 0));
  endtask

  static task msg_errors(ceu_env env);
    ceu_prog prog = one_sample_program(env);
    ceu_msg_mutation_t faults[4] = '{
        '{err: 1, status: 16'hA5C3, beats: 9},
        '{err: 1, status: 16'h0001, beats: 1},
        '{err: 0, status: 16'h0000, beats: 5},
        '{err: 0, status: 16'h7E00, beats: 12}
    };
    string names[4] = '{"ERR set", "ERR on a one-beat packet", "tlast before beat 8",
                        "no tlast on beat 8"};
    logic [31:0] value;
    int errors = 0;
    msg_setup(env, 4);
    env.scoreboard.expected_faults = 4;

    // Responses that fault a running context
    foreach (faults[i]) begin
      int ctx = i;
      ceu_msg_agents::sampler.mutations.push_back(faults[i]);
      $display("[%0d] msg-errors: %s in context %0d", ceu_obs::cycle, names[i], ctx);
      env.send(env.packet(ctx, prog.base, 16'hFFFF, 3, 2));
      env.wait_done();
      env.apb.read(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_FCAUSE), value);
      ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_MSG, $sformatf(
                     "%s: fault cause %h, expected code %0d", names[i], value, `CEU_FAULT_MSG));
      env.apb.read(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_FPC), value);
      ceu_obs::check(value == prog.base, $sformatf("%s: fault PC %h", names[i], value));
      env.apb.read(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_FADDR), value);
      ceu_obs::check(ceu_msg_agents::sampler.mutations.size() == 0, $sformatf(
                     "%s: no sampler response was spoiled", names[i]));
      ceu_obs::check(value == ceu_sampler_model::last_fault_address, $sformatf(
                     "%s: fault address %h, expected %h", names[i], value,
                     ceu_sampler_model::last_fault_address));
      expect_msg_errors(env, names[i], 0);
    end

    // A response whose tag is not outstanding
    $display("[%0d] msg-errors: response to a tag not outstanding", ceu_obs::cycle);
    begin
      ceu_sample_req_t stray;
      ceu_msg_beat_t beats[$];
      bit lasts[$];
      stray.id = 31;
      stray.mask = 16'hFFFF;
      stray.sampler = 0;
      foreach (stray.u[c]) begin
        stray.u[c] = 0;
        stray.v[c] = 0;
      end
      ceu_msg_format::encode_response(stray, beats);
      foreach (beats[i]) lasts.push_back(i + 1 == beats.size());
      while (ceu_msg_agents::sampler.sending) @(posedge env.ctl_vif.clk);
      // Isolate the time-out, so that stopping it leaves the agents running
      fork
        begin
          fork
            ceu_msg_agents::sampler.send(beats, lasts);
            begin
              repeat (2000) @(posedge env.ctl_vif.clk);
              ceu_obs::error("msg-errors: the stray response was not taken in 2000 cycles");
            end
          join_any
          disable fork;
        end
      join
      ceu_msg_agents::sampler.idle();
      repeat (20) @(posedge env.ctl_vif.clk);
      errors++;
      expect_msg_errors(env, "unknown tag", errors);
    end

    // Spoiled responses to a context that a kill has stopped count as message errors
    for (int i = 0; i < 3; i++) begin
      int ctx = i;
      $display("[%0d] msg-errors: %s after a kill of context %0d", ceu_obs::cycle,
               i == 0 ? names[0] : names[i + 1], ctx);
      env.apb.write(`CEU_REG_IRQ_STATUS, 32'h1FF);
      env.apb.enable_context(ctx);
      env.scoreboard.draining[ctx] = 0;
      ceu_msg_agents::sampler.hold_ctx[ctx] = 1;
      env.send(env.packet(ctx, prog.base, 16'hFFFF, 3, 2));
      for (int waited = 0; waited < 20000 && ceu_msg_agents::sampler.outstanding(ctx) == 0; waited++)
        @(posedge env.ctl_vif.clk);
      ceu_obs::check(ceu_msg_agents::sampler.outstanding(ctx) > 0, $sformatf(
                     "msg-errors: no sampler request of context %0d to answer", ctx));
      env.scoreboard.killed[ctx] = 1;
      env.scoreboard.draining[ctx] = 1;
      env.apb.write(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
      ceu_msg_agents::sampler.mutations.push_back(faults[i == 0 ? 0 : i + 1]);
      ceu_msg_agents::sampler.hold_ctx[ctx] = 0;
      env.wait_done();
      foreach (ceu_sampler_model::faults_due[s]) ceu_sampler_model::faults_due[s] = 0;
      errors++;
      expect_msg_errors(env, "spoiled response after a kill", errors);
      env.scoreboard.killed[ctx] = 0;
    end
    msg_final("msg-errors");
  endtask

  // ------------------------------------------------------------------
  // msg-reset: reset in mid-packet on each stream, then a transfer on every input port at once
  // ------------------------------------------------------------------
  static task msg_reset(ceu_env env);
    ceu_prog sampling = sample_program(env, 6);
    ceu_prog writing = rtwrite_program(env, 6);
    string streams[3] = '{"sampler request", "sampler response", "render target"};
    ceu_warp_packet late;
    msg_setup(env, 2);
    foreach (streams[stream]) begin
      process senders[$];
      int waited = 0;
      bit in_packet = 0;
      ceu_msg_agents::sampler.req_stall_percent = (stream == 0) ? 85 : 0;
      ceu_msg_agents::sampler.rsp_gap_percent = (stream == 1) ? 85 : 0;
      ceu_msg_agents::rt.stall_percent = (stream == 2) ? 85 : 0;
      fork
        begin
          senders.push_back(process::self());
          for (int w = 0; w < 8; w++)
          env.send(env.packet(w % 2, (w % 2) ? writing.base : sampling.base, 16'hFFFF, 3, 10));
        end
      join_none

      // Wait for a packet of this stream in mid-transfer
      while (!in_packet && waited < 50000) begin
        @(negedge env.ctl_vif.clk);
        waited++;
        case (stream)
          0: in_packet = ceu_msg_agents::sampler.partial.size() > 0;
          1: in_packet = ceu_msg_agents::sampler.sending && ceu_msg_agents::sampler.rsp_vif.tvalid;
          default: in_packet = ceu_msg_agents::rt.taking() > 0;
        endcase
      end
      ceu_obs::check(in_packet, $sformatf("msg-reset: no %s packet in mid-transfer", streams[stream]));
      $display("[%0d] msg-reset: reset in mid-packet on the %s stream", ceu_obs::cycle,
               streams[stream]);

      // Reset, then a stray sampler response, stray memory responses, a header and an APB access
      enter_reset(env, senders, ceu_rand::range(2, 5), reset_apb_e'(stream));
      ceu_obs::clear();
      ceu_msg_model::clear();
      ceu_msg_agents::sampler.reset();
      ceu_msg_agents::rt.reset();
      env.scoreboard = new(env.ifetch, env.variant_c);
      env.scoreboard.expected_drops = 1;
      late = env.packet(stream, sampling.base, 16'hFFFF, 3, stream % 2);
      leave_reset(env, "msg-reset", late, reset_apb_e'(stream));
      env.wait_done();
      check_after_reset(env, $sformatf("msg-reset after the %s reset", streams[stream]), late);

      // Normal traffic again
      ceu_msg_model::built = 1;
      env.apb.enable_context(0);
      env.apb.enable_context(1);
      ceu_msg_agents::sampler.req_stall_percent = 30;
      ceu_msg_agents::sampler.rsp_gap_percent = 30;
      ceu_msg_agents::rt.stall_percent = 30;
      for (int w = 0; w < 4; w++)
        env.send(env.packet(w % 2, (w % 2) ? writing.base : sampling.base, 16'hFFFF, 3, 10));
      env.wait_done();
      msg_final($sformatf("msg-reset after the %s reset", streams[stream]));
    end
  endtask
  // ------------------------------------------------------------------
  // msg-sampler-block: global loads and stores beside SAMPLEs the sampler holds off
  // ------------------------------------------------------------------

  // Unit-stride loads of six lines from r0 and stores of r2 to two lines at r1 in each pass
  static function ceu_prog load_store_loop(ceu_env env, int iterations);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < 6; i++) void'(prog.add(ceu_prog::ld(8 + i, 0, 64 * i, `CEU_SIZE_B32)));
    for (int i = 0; i < 2; i++) void'(prog.add(ceu_prog::st(1, 64 * i, 2, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 0, 0, 6 * 64)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 1, 1, 2 * 64)));
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  static task msg_sampler_block(ceu_env env);
    int iterations = 64;
    ceu_prog stream = load_store_loop(env, iterations);
    ceu_prog sampling = one_sample_program(env);
    logic [31:0] base = ceu_tests_mem::stream_base;
    real alone;
    real shared;
    msg_setup(env, 2);
    ceu_tests_mem::rate_timing(env);

    // Context 1 alone
    $display("[%0d] msg-sampler-block: context 1 alone", ceu_obs::cycle);
    ceu_tests_mem::send_streams(env, 1, stream, 12, base, 6 * iterations);
    ceu_tests_mem::wait_launches(env, 12, "msg-sampler-block");
    ceu_tests_mem::retire_rate(env, 1, 1, "msg-sampler-block alone", 1500, 5000, alone);
    env.wait_done();
    env.settle();

    // Four SAMPLEs of context 0 wait on a sampler that takes no request beat
    $display("[%0d] msg-sampler-block: context 1 beside held SAMPLEs of context 0",
             ceu_obs::cycle);
    ceu_msg_agents::sampler.req_stall_percent = 100;
    for (int w = 0; w < 4; w++) env.send(env.packet(0, sampling.base, 16'hFFFF, 3, 2));
    ceu_tests_mem::wait_launches(env, 16, "msg-sampler-block");
    repeat (300) @(posedge env.ctl_vif.clk);
    ceu_tests_mem::send_streams(env, 1, stream, 12, base + 32'h1000_0000, 6 * iterations);
    ceu_tests_mem::wait_launches(env, 28, "msg-sampler-block");
    ceu_tests_mem::retire_rate(env, 1, 1, "msg-sampler-block shared", 1500, 5000, shared);
    ceu_obs::check(ceu_msg_model::samples == 0 && ceu_msg_agents::sampler.requests == 0,
                   $sformatf("msg-sampler-block: %0d SAMPLEs retired and %0d requests taken while the sampler held tready low",
                             ceu_msg_model::samples, ceu_msg_agents::sampler.requests));
    ceu_tests_mem::compare_rates("msg-sampler-block", alone, shared);

    // Release the sampler, and every SAMPLE must complete
    $display("[%0d] msg-sampler-block: sampler takes requests again", ceu_obs::cycle);
    ceu_msg_agents::sampler.req_stall_percent = 0;
    env.wait_done();
    ceu_obs::check(ceu_msg_model::samples == 4 && ceu_msg_agents::sampler.responses == 4,
                   $sformatf("msg-sampler-block: %0d SAMPLEs executed and %0d responses, expected 4",
                             ceu_msg_model::samples, ceu_msg_agents::sampler.responses));
    msg_final("msg-sampler-block");
  endtask

  // ------------------------------------------------------------------
  // msg-sample-miss-full: SAMPLEs beside global loads that hold every miss entry
  // ------------------------------------------------------------------

  // SAMPLEs into r8, r12 and on from the coordinates in r0 and r1, `unroll` to a pass
  static function ceu_prog sample_loop(ceu_env env, int unroll, int iterations);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < unroll; i++) void'(prog.add(sample(8 + 4 * i, 0, 1, ceu_rand::next())));
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  static task msg_sample_miss_full(ceu_env env);
    ceu_prog sampling = sample_loop(env, 4, 64);
    ceu_prog gathers = ceu_tests_mem::gather_loop(env, 4, 8);
    real alone;
    real shared;
    msg_setup(env, 2);
    ceu_tests_mem::rate_timing(env);
    ceu_msg_agents::sampler.req_stall_percent = 0;
    ceu_msg_agents::sampler.rsp_gap_percent = 0;
    ceu_msg_agents::sampler.min_latency = 40;
    ceu_msg_agents::sampler.max_latency = 80;

    // Context 1 alone
    $display("[%0d] msg-sample-miss-full: context 1 alone", ceu_obs::cycle);
    for (int w = 0; w < 4; w++) env.send(env.packet(1, sampling.base, 16'hFFFF, 4, 2));
    ceu_tests_mem::wait_launches(env, 4, "msg-sample-miss-full");
    ceu_tests_mem::retire_rate(env, 1, ceu_tests_mem::COUNT_SAMPLES, "msg-sample-miss-full alone",
                               1500, 5000, alone);
    env.wait_done();
    env.settle();

    // Context 0 takes every miss entry before context 1 starts again
    $display("[%0d] msg-sample-miss-full: context 1 beside global loads of context 0",
             ceu_obs::cycle);
    ceu_tests_mem::send_gathers(env, 0, gathers, 12, ceu_tests_mem::stream_base, 4 * 8);
    ceu_tests_mem::wait_launches(env, 16, "msg-sample-miss-full");
    ceu_tests_mem::wait_entries_full(env, 0, "msg-sample-miss-full");
    for (int w = 0; w < 4; w++) env.send(env.packet(1, sampling.base, 16'hFFFF, 4, 2));
    ceu_tests_mem::wait_launches(env, 20, "msg-sample-miss-full");
    fork
      ceu_tests_mem::retire_rate(env, 1, ceu_tests_mem::COUNT_SAMPLES,
                                 "msg-sample-miss-full shared", 1500, 5000, shared);
      ceu_tests_mem::watch_entries(env, 0, "msg-sample-miss-full shared", 1500, 5000);
    join
    ceu_tests_mem::compare_rates("msg-sample-miss-full", alone, shared);
    env.wait_done();
    msg_final("msg-sample-miss-full");
  endtask
endclass
