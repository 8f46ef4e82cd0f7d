// Drain and exclusive-access tests

class ceu_tests_drain extends ceu_tests_mem;

  // ------------------------------------------------------------------
  // fault-older-writes: a store, atomic or RTWRITE older than a precise
  // fault takes effect, and the younger store never does
  // ------------------------------------------------------------------

  typedef enum int {
    OLDER_GLOBAL_ST,
    OLDER_GLOBAL_ATOM,
    OLDER_SLM_ST,
    OLDER_SLM_ATOM,
    OLDER_RTWRITE
  } older_kind_e;

  static function string older_name(older_kind_e kind);
    case (kind)
      OLDER_GLOBAL_ST: return "global ST";
      OLDER_GLOBAL_ATOM: return "global ATOM.ADD";
      OLDER_SLM_ST: return "SLM ST";
      OLDER_SLM_ATOM: return "SLM ATOM.ADD";
      default: return "RTWRITE";
    endcase
  endfunction

  // Registers: r0 the address of instruction 1, r1 and r2 data, r3 the global line of the
  // younger store, r4 to r7 the RTWRITE sources (r6 is the atomics' destination)
  static task older_case(ceu_env env, int index, older_kind_e kind, bit illegal);
    ceu_prog prog = env.new_program();
    logic [31:0] line = global_base + 32'h0090_0000 + 32'h1000 * index;
    logic [31:0] slm_offset = 256 * index;
    logic [31:0] rows[$][16];
    logic [31:0] row[16];
    logic [31:0] fault_pc;
    logic [31:0] value;
    logic [7:0] code = illegal ? `CEU_FAULT_ILLEGAL : `CEU_FAULT_STACK_UNDER;
    longint unsigned slm_writes_before = ceu_slm_obs::writes;
    longint unsigned rt_before = (ceu_msg_agents::rt != null) ? ceu_msg_agents::rt.matched : 0;
    string what = $sformatf("%s, then %s", older_name(kind),
                            illegal ? "ICMP with condition 7" : "ENDIF on an empty stack");
    $display("[%0d] fault-older-writes: %s", ceu_obs::cycle, what);
    preload_lines(env, line, 2, index + 1);

    // Instruction 1, the faulting instruction 2, the younger store and EXIT
    case (kind)
      OLDER_GLOBAL_ST: void'(prog.add(ceu_prog::st(0, 0, 1, `CEU_SIZE_B32)));
      OLDER_GLOBAL_ATOM: void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 6, 0, 0, 1)));
      OLDER_SLM_ST: void'(prog.add(ceu_prog::st(0, 0, 1, `CEU_SIZE_B32, 1)));
      OLDER_SLM_ATOM: void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 6, 0, 0, 1, 0, 1)));
      default: void'(prog.add(ceu_tests_msg::rtwrite(4, 3)));
    endcase
    fault_pc = prog.here();
    if (illegal) void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 1, 1, 2, 4'd7)));
    else void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF)));
    void'(prog.add(ceu_prog::st(3, 64, 2, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));

    // Payload
    lanes(row, (kind inside {OLDER_SLM_ST, OLDER_SLM_ATOM}) ? slm_offset : line, 4);
    rows.push_back(row);
    for (int j = 1; j < 3; j++) begin
      foreach (row[c]) row[c] = ceu_rand::range(1, 32'h00FF_FFFF);
      rows.push_back(row);
    end
    lanes(row, line, 4);
    rows.push_back(row);
    for (int j = 4; j < 8; j++) begin
      foreach (row[c]) row[c] = ceu_rand::next();
      rows.push_back(row);
    end
    env.send(rows_packet(env, 0, prog, 16'hFFFF, 1, rows));
    env.wait_done();

    // Fault record, state and interrupt status
    wait_state(env, 0, `CEU_CTX_HALTED);
    read_reg(env, 0, `CEU_REG_C_FCAUSE, value);
    ceu_obs::check(value[31] && value[7:0] == code, $sformatf(
                   "%s: fault cause %h, expected code %0d", what, value, code));
    read_reg(env, 0, `CEU_REG_C_FPC, value);
    ceu_obs::check(value == fault_pc, $sformatf("%s: fault PC %h, expected %h", what, value,
                                                fault_pc));
    env.apb.read(`CEU_REG_IRQ_STATUS, value);
    ceu_obs::check(value[0] && value[4], $sformatf(
                   "%s: IRQ_STATUS %h lacks fault and kill-done of context 0", what, value));
    env.apb.write(`CEU_REG_IRQ_STATUS, 32'h11);

    // Instruction 1 took effect
    case (kind)
      OLDER_GLOBAL_ST: begin
        ceu_obs::check(env.mem.count(line, 1, 0) > 0, $sformatf(
                       "%s: no write of the older store on the data master", what));
        for (int c = 0; c < 16; c++)
          ceu_obs::check(env.mem.read_word(line + 4 * c) == rows[1][c], $sformatf(
                         "%s: word %0d holds %h, the older store wrote %h", what, c,
                         env.mem.read_word(line + 4 * c), rows[1][c]));
      end
      OLDER_GLOBAL_ATOM: begin
        ceu_obs::check(env.mem.count(line, 0, 1) > 0 && env.mem.count(line, 1, 1) > 0, $sformatf(
                       "%s: %0d exclusive reads and %0d exclusive writes of the older atomic",
                       what, env.mem.count(line, 0, 1), env.mem.count(line, 1, 1)));
        for (int c = 0; c < 16; c++) begin
          logic [31:0] want = pattern(line + 4 * c, index + 1) + rows[1][c];
          ceu_obs::check(env.mem.read_word(line + 4 * c) == want, $sformatf(
                         "%s: word %0d holds %h, the older atomic leaves %h", what, c,
                         env.mem.read_word(line + 4 * c), want));
        end
      end
      OLDER_SLM_ST, OLDER_SLM_ATOM: begin
        $display("[%0d] fault-older-writes: %s: %0d SLM RAM write cycles", ceu_obs::cycle, what,
                 ceu_slm_obs::writes - slm_writes_before);
        ceu_obs::check(ceu_slm_obs::writes > slm_writes_before, $sformatf(
                       "%s: no SLM write after the older instruction issued", what));
      end
      default: begin
        for (int wait_cycles = 0; wait_cycles < 2000 && ceu_msg_agents::rt.matched == rt_before;
             wait_cycles++)
          @(posedge env.ctl_vif.clk);
        ceu_obs::check(ceu_msg_agents::rt.matched == rt_before + 1, $sformatf(
                       "%s: %0d render-target packets of the older RTWRITE, expected 1", what,
                       ceu_msg_agents::rt.matched - rt_before));
      end
    endcase

    // The younger store never reached memory
    ceu_obs::check(env.mem.count(line + 64, 1, 0) == 0, $sformatf(
                   "%s: the younger store reached the data master", what));
    for (int c = 0; c < 16; c++)
      ceu_obs::check(env.mem.read_word(line + 64 + 4 * c) == pattern(line + 64 + 4 * c, index + 1),
                     $sformatf("%s: word %0d of the younger store's line changed", what, c));

    // Settle the model's memory epoch, then enable the context for the next case
    env.enable(0);
  endtask

  static task fault_older_writes(ceu_env env);
    older_kind_e kinds[$] = '{OLDER_GLOBAL_ST, OLDER_GLOBAL_ST, OLDER_GLOBAL_ATOM, OLDER_GLOBAL_ATOM,
                              OLDER_SLM_ST, OLDER_SLM_ATOM};
    bit illegal[$] = '{0, 1, 0, 1, 0, 1};
    if (!env.variant_c) begin
      kinds.push_back(OLDER_RTWRITE);
      illegal.push_back(0);
      ceu_msg_model::built = 1;
      ceu_msg_model::clear();
    end
    env.scoreboard.expected_faults = kinds.size();
    mem_setup(env, 1);
    if (!env.variant_c) ceu_msg_agents::rt.run();
    ceu_obs::check(ceu_slm_obs::rams > 0, "fault-older-writes: no RAM of the SLM found to watch");
    foreach (kinds[i]) older_case(env, i, kinds[i], illegal[i]);
    if (!env.variant_c) ceu_msg_agents::rt.final_check();
    $display("fault-older-writes: %0d cases, %0d SLM RAMs watched", kinds.size(),
             ceu_slm_obs::rams);
  endtask

  // ------------------------------------------------------------------
  // atom-half-line: the exclusive write of an atomic on half a line has
  // the address, size and length of its exclusive read
  // ------------------------------------------------------------------
  static task atom_half_line(ceu_env env);
    ceu_prog prog = env.new_program();
    logic [31:0] line = 32'h0070_0000;
    logic [31:0] rows[$][16];
    logic [31:0] row[16];
    int reads = 0;
    int writes = 0;
    mem_setup(env, 1);
    preload_lines(env, line, 8, 7);

    // ATOM.ADD r4, [r1], r2 on channels 0 to 7, then a store of the returned values
    void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 4, 1, 0, 2)));
    void'(prog.add(ceu_prog::st(1, 256, 4, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    foreach (row[c]) row[c] = ceu_rand::next();
    rows.push_back(row);
    lanes(row, line, 4);
    rows.push_back(row);
    foreach (row[c]) row[c] = ceu_rand::range(1, 1000);
    rows.push_back(row);
    $display("[%0d] atom-half-line: ATOM.ADD on bytes 0 to 31 of line %h", ceu_obs::cycle, line);
    env.send(rows_packet(env, 0, prog, 16'h00FF, 1, rows));
    env.wait_done();
    env.settle();

    // Every exclusive write repeats its exclusive read, with strobes on channels 0 to 7 only
    foreach (env.mem.log[i]) begin
      ceu_mem_txn t = env.mem.log[i];
      ceu_mem_txn read = null;
      if (!t.lock || (t.addr & ~32'h3F) != line) continue;
      if (!t.write) begin
        reads++;
        $display("atom-half-line: exclusive AR id %0d addr %h len %0d size %0d resp %0d", t.id,
                 t.addr, t.len - 1, t.size, t.resp);
        continue;
      end
      writes++;
      $display("atom-half-line: exclusive AW id %0d addr %h len %0d size %0d resp %0d", t.id,
               t.addr, t.len - 1, t.size, t.resp);
      for (int j = i - 1; j >= 0 && read == null; j--)
      if (!env.mem.log[j].write && env.mem.log[j].lock && env.mem.log[j].id == t.id)
        read = env.mem.log[j];
      if (read == null) begin
        ceu_obs::error($sformatf("atom-half-line: exclusive AW to %h with no exclusive read",
                                 t.addr));
        continue;
      end
      ceu_obs::check(t.addr == read.addr && t.len == read.len && t.size == read.size, $sformatf(
                     "atom-half-line: exclusive AW addr %h AWLEN %0d size %0d, its read was addr %h ARLEN %0d size %0d",
                     t.addr, t.len - 1, t.size, read.addr, read.len - 1, read.size));
      ceu_obs::check(t.resp == `CEU_RESP_EXOKAY && t.landed, $sformatf(
                     "atom-half-line: exclusive write answered %0d", t.resp));
      foreach (t.strb[beat]) begin
        logic [31:0] allowed = ((t.addr & ~32'h1F) + 32 * beat == line) ? 32'hFFFF_FFFF : 32'h0;
        ceu_obs::check((t.strb[beat] & ~allowed) == 0, $sformatf(
                       "atom-half-line: strobes %h on beat %0d, outside channels 0 to 7",
                       t.strb[beat], beat));
      end
    end
    ceu_obs::check(reads > 0 && writes > 0, $sformatf(
                   "atom-half-line: %0d exclusive reads and %0d writes of line %h", reads, writes,
                   line));
    ceu_obs::check(env.mem.exclusive_mismatches == 0, $sformatf(
                   "atom-half-line: %0d exclusive writes unlike their reads",
                   env.mem.exclusive_mismatches));

    // Words of the atomic and of the store of its returns
    for (int c = 0; c < 16; c++) begin
      logic [31:0] old = pattern(line + 4 * c, 7);
      logic [31:0] want = (c < 8) ? old + rows[2][c] : old;
      ceu_obs::check(env.mem.read_word(line + 4 * c) == want, $sformatf(
                     "atom-half-line: word %0d holds %h, expected %h", c,
                     env.mem.read_word(line + 4 * c), want));
      if (c < 8)
        ceu_obs::check(env.mem.read_word(line + 256 + 4 * c) == old, $sformatf(
                       "atom-half-line: returned value of channel %0d stored as %h, expected %h",
                       c, env.mem.read_word(line + 256 + 4 * c), old));
    end
  endtask

  // ------------------------------------------------------------------
  // kill-done-beats: every completion beat of a context leaves before its
  // kill-done bit is set
  // ------------------------------------------------------------------

  static int beats_seen;
  static bit watching;

  // Count the beats of context 0 taken on m_done
  static task watch_beats(ceu_env env);
    watching = 1;
    fork
      while (watching) begin
        @(posedge env.ctl_vif.clk);
        if (env.done_vif.tvalid && env.done_vif.tready &&
            env.done_vif.tdata[`CEU_DONE_CTX] == 0)
          beats_seen++;
      end
    join_none
  endtask

  // Hold the beat, read IRQ_STATUS for a few hundred cycles, then release the beat and wait
  // for kill-done
  static task hold_then_release(ceu_env env, string what);
    logic [31:0] value;
    longint unsigned stop_at = ceu_obs::cycle + 400;
    int beats_before = beats_seen;
    bit early = 0;
    bit seen = 0;
    int beats_at_done;
    while (ceu_obs::cycle < stop_at) begin
      env.apb.read(`CEU_REG_IRQ_STATUS, value);
      if (value[4] && !early) begin
        early = 1;
        ceu_obs::error($sformatf(
                       "kill-done-beats: %s: kill-done set in cycle %0d while a beat of context 0 waits (%0d beats taken)",
                       what, ceu_obs::cycle, beats_seen - beats_before));
      end
    end
    ceu_obs::check(beats_seen == beats_before, $sformatf(
                   "kill-done-beats: %s: a beat was taken with m_done_tready low", what));
    $display("[%0d] kill-done-beats: %s: m_done_tready raised", ceu_obs::cycle, what);
    env.done.stall_percent = 0;
    stop_at = ceu_obs::cycle + 2000;
    while (ceu_obs::cycle < stop_at && !seen) begin
      env.apb.read(`CEU_REG_IRQ_STATUS, value);
      seen = value[4];
    end
    beats_at_done = beats_seen;
    ceu_obs::check(seen, $sformatf(
                   "kill-done-beats: %s: no kill-done within 2000 cycles of m_done_tready high",
                   what));
    ceu_obs::check(beats_at_done > beats_before, $sformatf(
                   "kill-done-beats: %s: kill-done read before the beat of context 0 left", what));
    repeat (200) @(posedge env.ctl_vif.clk);
    ceu_obs::check(beats_seen == beats_at_done, $sformatf(
                   "kill-done-beats: %s: %0d beats of context 0 after its kill-done", what,
                   beats_seen - beats_at_done));
    $display("[%0d] kill-done-beats: %s: %0d beats, kill-done %0d", ceu_obs::cycle, what,
             beats_at_done - beats_before, seen);
    env.apb.write(`CEU_REG_IRQ_STATUS, 32'h1FFF);
  endtask

  static task send_spinner(ceu_env env, ceu_prog spin);
    longint unsigned launches = env.scoreboard.launches;
    longint unsigned stop_at = ceu_obs::cycle + 5000;
    env.send(env.packet(0, spin.base, 16'hFFFF, 1, 0));
    while (env.scoreboard.launches == launches && ceu_obs::cycle < stop_at)
      @(posedge env.ctl_vif.clk);
    ceu_obs::check(env.scoreboard.launches > launches, "kill-done-beats: the warp did not launch");
    repeat (100) @(posedge env.ctl_vif.clk);
  endtask

  static task kill_context(ceu_env env);
    env.scoreboard.killed[0]   = 1;
    env.scoreboard.draining[0] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
  endtask

  static task kill_done_beats(ceu_env env);
    ceu_prog spin = env.new_program();
    ceu_prog quick = env.new_program();
    logic [31:0] save_base = 32'h7000_0000;
    logic [31:0] value;
    longint unsigned stop_at;
    void'(spin.add(ceu_prog::ctrl(`CEU_OP_JMP, spin.base)));
    void'(env.load(spin));
    void'(quick.add(ceu_prog::alu_imm(`CEU_OP_IADD, 1, 0, 1)));
    void'(quick.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(quick));
    env.reset();
    env.start();
    env.enable(0);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_SAVE_BASE), save_base);
    for (int a = 0; a < 4096; a += 128) env.scoreboard.memref.touch(0, save_base + a);
    watch_beats(env);

    // PREEMPT and then KILL, with the PREEMPTED beat held
    $display("[%0d] kill-done-beats: PREEMPT, then KILL, with m_done_tready low", ceu_obs::cycle);
    send_spinner(env, spin);
    env.done.stall_percent = 100;
    repeat (4) @(posedge env.ctl_vif.clk);
    env.scoreboard.begin_save(0);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_PREEMPT);
    stop_at = ceu_obs::cycle + 3000;
    do env.apb.read(`CEU_REG_CTX_STATE, value);
    while (value[2:0] != `CEU_PST_PREEMPTED && ceu_obs::cycle < stop_at);
    $display("[%0d] kill-done-beats: context 0 reads state %0d before the KILL", ceu_obs::cycle,
             value[2:0]);
    kill_context(env);
    hold_then_release(env, "KILL after PREEMPT");
    env.scoreboard.abandon_saved(0);
    env.scoreboard.end_save(0);

    // KILL in ENABLED while the KILLED beat waits
    env.enable(0);
    $display("[%0d] kill-done-beats: KILL of a running warp with m_done_tready low",
             ceu_obs::cycle);
    send_spinner(env, spin);
    env.done.stall_percent = 100;
    repeat (4) @(posedge env.ctl_vif.clk);
    kill_context(env);
    hold_then_release(env, "KILL of a running warp");

    // KILL in ENABLED while an ended warp's OK beat waits
    env.enable(0);
    $display("[%0d] kill-done-beats: KILL with the OK beat of an ended warp waiting",
             ceu_obs::cycle);
    env.done.stall_percent = 100;
    repeat (4) @(posedge env.ctl_vif.clk);
    send_spinner(env, quick);
    kill_context(env);
    hold_then_release(env, "KILL after the warp ended");

    watching = 0;
    env.wait_done(200000);
  endtask

  static task run(ceu_env env, string name);
    case (name)
      "fault-older-writes": fault_older_writes(env);
      "atom-half-line": atom_half_line(env);
      "kill-done-beats": kill_done_beats(env);
      default: ceu_obs::error($sformatf("unknown test %s", name));
    endcase
  endtask

endclass
