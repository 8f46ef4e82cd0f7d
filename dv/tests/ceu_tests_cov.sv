// Tests for cover points that the other tests leave empty

class ceu_tests_cov extends ceu_tests_mem;

  // ------------------------------------------------------------------
  // cov-slm-conflict: SLM loads, stores and atomics whose channels meet on
  // one bank at different words
  // ------------------------------------------------------------------
  static task slm_conflict(ceu_env env);
    ceu_prog prog = env.new_program();
    logic [15:0] masks[3] = '{16'hFFFF, 16'hA5A5, 16'h8001};
    mem_setup(env, 1);

    // Channel c addresses word 32c, so every channel is on bank 0 or bank 1 at its own row
    void'(prog.add(ceu_prog::st(0, 0, 8, `CEU_SIZE_B32, 1)));
    void'(prog.add(ceu_prog::ld(16, 0, 0, `CEU_SIZE_B32, 1)));
    void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 17, 0, 4, 9, 0, 1)));
    void'(prog.add(ceu_prog::ld(18, 0, 4, `CEU_SIZE_B32, 1)));
    void'(prog.add(ceu_prog::atom(`CEU_ATOM_MAX, 19, 0, 0, 10, 0, 1)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));

    foreach (masks[m]) begin
      logic [31:0] rows[ $] [16];
      logic [31:0] row [16];
      lanes(row, 0, 128);
      rows.push_back(row);
      for (int j = 1; j < 11; j++) begin
        foreach (row[c]) row[c] = ceu_rand::next();
        rows.push_back(row);
      end
      $display("[%0d] cov-slm-conflict: 16 channels on banks 0 and 1, mask %h", ceu_obs::cycle,
               masks[m]);
      env.send(rows_packet(env, 0, prog, masks[m], 4, rows));
      env.wait_done();
    end
    slm_dump(env, 0, 0, 512);
  endtask

  // ------------------------------------------------------------------
  // cov-occupancy: FPU and integer instructions at every count of active
  // channels from 1 to 16, under BCC and SCC
  // ------------------------------------------------------------------
  static task occupancy_classes(ceu_env env);
    ceu_prog prog = env.new_program();
    logic [1:0] modes[2] = '{`CEU_MODE_BCC, `CEU_MODE_SCC};
    void'(prog.add(ceu_prog::alu(`CEU_OP_FADD, 4, 1, 2)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 5, 1, 2)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 6, 1, 2, 3)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_IMAD, 7, 1, 2, 3)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    setup(env, 1);
    foreach (modes[m]) begin
      set_mode(env, modes[m]);
      for (int active = 1; active <= 16; active++) begin
        logic [15:0] mask = 16'((32'd1 << active) - 1);

        // Rotate the mask so that the channels do not always start at quad 0
        mask = (mask << (active % 4)) | (mask >> (16 - active % 4));
        env.send(arith_packet(env, 0, prog.base, mask, 1, 4));
      end
      env.wait_done();
    end
  endtask

  // ------------------------------------------------------------------
  // cov-miss-full: more missing regions than miss entries
  // ------------------------------------------------------------------
  static task miss_full(ceu_env env);
    ceu_prog prog = env.new_program();
    int waited = 0;
    int stable = 0;
    int held = 0;
    mem_setup(env, 1);

    // Each load of a warp reads a region of its own, and every read response is held
    for (int i = 0; i < 8; i++) void'(prog.add(ceu_prog::ld(8 + i, 0, 128 * i, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    env.mem.hold_reads = 1;
    for (int w = 0; w < 16; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] base = stream_base + 32'h1_0000 * w;
      for (int l = 0; l < 8; l++) preload_lines(env, base + 128 * l, 1, 0);
      lanes(row, base, 4);
      rows.push_back(row);
      env.send(rows_packet(env, 0, prog, 16'hFFFF, 4, rows));
    end
    while (stable < 200 &&
    waited++
    < 20000) begin
      @(posedge env.ctl_vif.clk);
      if (env.mem.reads_outstanding(0) == held && held > 0) stable++;
      else stable = 0;
      held = env.mem.reads_outstanding(0);
    end
    $display("[%0d] cov-miss-full: %0d reads held", ceu_obs::cycle, held);
    ceu_obs::check(
        held >= `CEU_MISS_ENTRIES, $sformatf(
        "cov-miss-full: %0d reads held, fewer than the %0d miss entries", held, `CEU_MISS_ENTRIES));
    env.mem.hold_reads = 0;
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // cov-kill-writes: a kill with loads, a store and atomics outstanding,
  // and more stores and atomics behind them
  // ------------------------------------------------------------------
  static task kill_writes(ceu_env env);
    ceu_prog prog = env.new_program();
    int waited = 0;
    int stable = 0;
    int held = 0;
    logic [31:0] value;
    mem_setup(env, 2);

    // r0 reads line A of the warp, r1 spreads an atomic over 16 lines; the store to line A
    // waits for the held fill, and the exclusive reads of the atomics are held too
    void'(prog.add(ceu_prog::ld(16, 0, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::st(0, 0, 8, `CEU_SIZE_B32)));
    for (int i = 0; i < 4; i++) begin
      void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 17 + i, 1, 4 * i, 9)));
      void'(prog.add(ceu_prog::st(0, 128 + 64 * i, 8, `CEU_SIZE_B32)));
    end
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));

    env.mem.hold_reads = 1;
    for (int w = 0; w < 4; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] base = global_base + 32'h1_0000 * w;
      preload_lines(env, base, 8, 0);
      preload_lines(env, base + 32'h8000, 16, 0);
      lanes(row, base, 4);
      rows.push_back(row);
      lanes(row, base + 32'h8000, 64);
      rows.push_back(row);
      for (int j = 2; j < 10; j++) begin
        foreach (row[c]) row[c] = ceu_rand::range(1, 1000);
        rows.push_back(row);
      end
      env.send(rows_packet(env, 0, prog, 16'hFFFF, 4, rows));
    end

    // Kill once the held reads have stopped growing
    while (stable < 200 &&
    waited++
    < 10000) begin
      @(posedge env.ctl_vif.clk);
      if (env.mem.reads_outstanding(0) == held && held > 0) stable++;
      else stable = 0;
      held = env.mem.reads_outstanding(0);
    end
    $display("[%0d] cov-kill-writes: kill context 0 with %0d reads held", ceu_obs::cycle, held);
    ceu_obs::check(held >= 4, $sformatf("cov-kill-writes: only %0d reads held", held));
    env.scoreboard.killed[0]   = 1;
    env.scoreboard.draining[0] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
    repeat (100) @(posedge env.ctl_vif.clk);
    env.mem.hold_reads = 0;
    env.wait_done();
    wait_state(env, 0, `CEU_CTX_HALTED);
    ceu_obs::check(env.mem.outstanding_of(0) == 0, $sformatf(
                   "cov-kill-writes: context 0 halted with %0d transactions outstanding",
                   env.mem.outstanding_of(
                       0
                   )
                   ));
    read_reg(env, 0, `CEU_REG_C_FCAUSE, value);
    ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_KILL, $sformatf(
                   "cov-kill-writes: kill record %h", value));
    $display("[%0d] cov-kill-writes: %0d memory instructions dropped", ceu_obs::cycle,
             env.scoreboard.mem_drops);
    ceu_obs::check(env.scoreboard.mem_drops > 0, "cov-kill-writes: no instruction was dropped");
  endtask

  // ------------------------------------------------------------------
  // cov-kill-stores: kills that land in a stream of stores, so that
  // stores accepted just before the drain reach the lookup stage after it
  // ------------------------------------------------------------------
  static task kill_stores(ceu_env env);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    logic [31:0] value;
    longint unsigned at_kill;
    int rounds_in_flight = 0;
    mem_setup(env, 1);

    // Each store writes one word of 16 lines, and each iteration moves to the next 16 lines
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < 4; i++) void'(prog.add(ceu_prog::st(0, 4 * i, 8 + i % 2, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 0, 0, 1024)));
    close_counted_loop(env, prog, loop_at, body, 16);

    for (int round = 0; round < 4; round++) begin
      for (int w = 0; w < 8; w++) begin
        logic [31:0] rows[ $] [16];
        logic [31:0] row [16];
        lanes(row, global_base + 32'h10_0000 * round + 32'h1_0000 * w, 64);
        rows.push_back(row);
        for (int j = 1; j < 10; j++) begin
          foreach (row[c]) row[c] = ceu_rand::next();
          rows.push_back(row);
        end
        env.send(rows_packet(env, 0, prog, 16'hFFFF, 4, rows));
      end
      repeat (150 + 37 * round) @(posedge env.ctl_vif.clk);
      $display("[%0d] cov-kill-stores: kill in round %0d", ceu_obs::cycle, round);
      env.scoreboard.killed[0]   = 1;
      env.scoreboard.draining[0] = 1;
      at_kill = env.scoreboard.mem_retires_ctx[0];
      env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
      env.wait_done();
      wait_state(env, 0, `CEU_CTX_HALTED);
      if (env.scoreboard.mem_retires_ctx[0] > at_kill) rounds_in_flight++;
      read_reg(env, 0, `CEU_REG_C_FCAUSE, value);
      ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_KILL, $sformatf(
                     "cov-kill-stores: kill record %h in round %0d", value, round));
      env.apb.write(`CEU_REG_IRQ_STATUS, 32'h11);
      env.enable(0);
    end
    // Stores issued before a drain may retire normally or as dropped, so the kill is judged by
    // the stores still in flight when it was written
    $display("[%0d] cov-kill-stores: %0d memory instructions dropped, stores in flight at %0d of 4 kills",
             ceu_obs::cycle, env.scoreboard.mem_drops, rounds_in_flight);
    ceu_obs::check(rounds_in_flight > 0, "cov-kill-stores: no store was in flight at a kill");
  endtask

  // ------------------------------------------------------------------
  // cov-decerr: DECERR on an instruction fetch and on an exclusive write
  // ------------------------------------------------------------------
  static task decode_errors(ceu_env env);
    ceu_prog prog = env.new_program();
    ceu_axi_range_t range;
    logic [31:0] value;
    mem_setup(env, 2);
    r4_case(env, "DECERR on the exclusive write", CEU_MEM_DECERR, `CEU_MEM_PH_EXWRITE, 0, 16,
            `CEU_FAULT_DATA);

    // The second line of the program answers with DECERR
    env.scoreboard.expected_faults = 1;
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 8, 0, 1)));
    for (int i = 0; i < 5; i++) void'(prog.add(ceu_prog::alu(`CEU_OP_FMUL, 9 + i, 1, 2)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    range.lo = prog.base + 64;
    range.hi = prog.base + 127;
    env.ifetch.read_errors.push_back(range);
    env.ifetch.read_errors_decerr = 1;
    $display("[%0d] cov-decerr: fetch answered with DECERR in context 1", ceu_obs::cycle);
    env.send(arith_packet(env, 1, prog.base, 16'hFFFF, 4, 4));
    env.wait_done();
    read_reg(env, 1, `CEU_REG_C_FCAUSE, value);
    ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_FETCH, $sformatf(
                   "cov-decerr: fetch fault cause %h", value));
    read_reg(env, 1, `CEU_REG_C_FPC, value);
    ceu_obs::check(value == prog.base + 64, $sformatf("cov-decerr: fetch fault PC %h", value));
    env.ifetch.read_errors = {};
    env.ifetch.read_errors_decerr = 0;
  endtask

  // ------------------------------------------------------------------
  // cov-inval-fill: invalidation commands while fills keep completing
  // ------------------------------------------------------------------
  static task inval_fill(ceu_env env);
    ceu_prog prog = load_loop(env, 4, 12, 256);
    mem_setup(env, 1);
    for (int w = 0; w < 8; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] base = stream_base + 32'h1_0000 * w;
      preload_lines(env, base, 48, 0);
      lanes(row, base, 4);
      rows.push_back(row);
      env.send(rows_packet(env, 0, prog, 16'hFFFF, 4, rows));
    end

    // The lines never change, so every load must still read its preloaded value
    for (int i = 0; i < 150 && !env.scoreboard.all_done(); i++) begin
      repeat (ceu_rand::range(3, 30)) @(posedge env.ctl_vif.clk);
      env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_INVAL);
    end
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // cov-kill-slm: a kill of a context running SLM atomics, then a kill
  // with more loads than miss entries waiting to replay
  // ------------------------------------------------------------------
  static task kill_slm_replay(ceu_env env);
    ceu_prog loader = env.new_program();
    ceu_prog atomics = env.new_program();
    int loop_at;
    logic [31:0] body;
    logic [31:0] value;
    int waited = 0;
    int stable = 0;
    int held = 0;
    longint unsigned atomics_at_kill;
    mem_setup(env, 2);

    // Each load of a warp reads a region of its own, so 12 warps want more regions than
    // there are miss entries
    for (int i = 0; i < 8; i++) void'(loader.add(ceu_prog::ld(8 + i, 0, 128 * i, `CEU_SIZE_B32)));
    void'(loader.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(loader));

    // A loop of SLM atomics, every channel on one word of banks 0 and 1, so that each
    // instruction waits in the SLM for the chain of the one before it
    open_counted_loop(atomics, loop_at, body);
    void'(atomics.add(ceu_prog::atom(`CEU_ATOM_ADD, 16, 1, 0, 8, 0, 1)));
    void'(atomics.add(ceu_prog::atom(`CEU_ATOM_ADD, 17, 1, 4, 9, 0, 1)));
    close_counted_loop(env, atomics, loop_at, body, 64);

    // Kill context 1 part way through its atomics. The loads below fill the load-store
    // input, so they would keep the SLM idle at a kill.
    for (int w = 0; w < 4; w++) begin
      logic [31:0] rows[ $] [16];
      logic [31:0] row [16];
      lanes(row, 0, 4);
      rows.push_back(row);
      foreach (row[c]) row[c] = 128;
      rows.push_back(row);
      for (int j = 2; j < 10; j++) begin
        foreach (row[c]) row[c] = ceu_rand::range(1, 1000);
        rows.push_back(row);
      end
      env.send(rows_packet(env, 1, atomics, 16'hFFFF, 4, rows));
    end
    while (env.scoreboard.mem_retires_ctx[1] < 16 && waited++ < 20000) @(posedge env.ctl_vif.clk);
    atomics_at_kill = env.scoreboard.mem_retires_ctx[1];
    $display("[%0d] cov-kill-slm: kill context 1 after %0d SLM atomics", ceu_obs::cycle,
             atomics_at_kill);
    ceu_obs::check(
        atomics_at_kill >= 16 && atomics_at_kill < 4 * 128, $sformatf(
        "cov-kill-slm: %0d of context 1's 512 SLM atomics retired at the kill", atomics_at_kill));
    env.scoreboard.killed[1]   = 1;
    env.scoreboard.draining[1] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
    env.wait_done();
    wait_state(env, 1, `CEU_CTX_HALTED);
    read_reg(env, 1, `CEU_REG_C_FCAUSE, value);
    ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_KILL, $sformatf(
                   "cov-kill-slm: kill record %h of context 1", value));
    waited = 0;

    // Send the atomics first, then the loads, with every read response held
    env.mem.hold_reads = 1;
    for (int w = 0; w < 4; w++) begin
      logic [31:0] rows[ $] [16];
      logic [31:0] row [16];
      lanes(row, 0, 4);
      rows.push_back(row);
      foreach (row[c]) row[c] = 128;
      rows.push_back(row);
      for (int j = 2; j < 10; j++) begin
        foreach (row[c]) row[c] = ceu_rand::range(1, 1000);
        rows.push_back(row);
      end
      env.send(rows_packet(env, 0, atomics, 16'hFFFF, 4, rows));
    end
    for (int w = 0; w < 12; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] base = stream_base + 32'h1_0000 * w;
      for (int l = 0; l < 8; l++) preload_lines(env, base + 128 * l, 1, 0);
      lanes(row, base, 4);
      rows.push_back(row);
      env.send(rows_packet(env, 0, loader, 16'hFFFF, 4, rows));
    end

    // Kill once the held reads have stopped growing, while the atomics still run
    while (stable < 200 &&
    waited++
    < 20000) begin
      @(posedge env.ctl_vif.clk);
      if (env.mem.reads_outstanding(0) == held && held > 0) stable++;
      else stable = 0;
      held = env.mem.reads_outstanding(0);
    end
    atomics_at_kill = env.scoreboard.mem_retires_ctx[0];
    $display("[%0d] cov-kill-slm: kill context 0 with %0d reads held, after %0d SLM atomics",
             ceu_obs::cycle, held, atomics_at_kill);
    ceu_obs::check(
        held >= `CEU_MISS_ENTRIES, $sformatf(
        "cov-kill-slm: %0d reads held, fewer than the %0d miss entries", held, `CEU_MISS_ENTRIES));
    ceu_obs::check(atomics_at_kill < 4 * 128, $sformatf(
                   "cov-kill-slm: all %0d SLM atomics retired before the kill", atomics_at_kill));
    env.scoreboard.killed[0]   = 1;
    env.scoreboard.draining[0] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);

    // Release the reads so that the waiting loads replay into the drain
    repeat (300) @(posedge env.ctl_vif.clk);
    env.mem.hold_reads = 0;
    env.wait_done();
    wait_state(env, 0, `CEU_CTX_HALTED);
    ceu_obs::check(env.mem.outstanding_of(0) == 0, $sformatf(
                   "cov-kill-slm: context 0 halted with %0d transactions outstanding",
                   env.mem.outstanding_of(
                       0
                   )
                   ));
    $display("[%0d] cov-kill-slm: context 0 halted, %0d of its loads dropped", ceu_obs::cycle,
             env.scoreboard.loads_dropped[0]);
    ceu_obs::check(env.scoreboard.loads_written[0] == 0 && env.scoreboard.loads_dropped[0] > 0,
                   $sformatf(
                   "cov-kill-slm: %0d loads written and %0d dropped",
                   env.scoreboard.loads_written[0],
                   env.scoreboard.loads_dropped[0]
                   ));
    read_reg(env, 0, `CEU_REG_C_FCAUSE, value);
    ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_KILL, $sformatf(
                   "cov-kill-slm: kill record %h", value));
  endtask

  static task run(ceu_env env, string name);
    case (name)
      "cov-slm-conflict": slm_conflict(env);
      "cov-occupancy": occupancy_classes(env);
      "cov-miss-full": miss_full(env);
      "cov-kill-writes": kill_writes(env);
      "cov-kill-stores": kill_stores(env);
      "cov-decerr": decode_errors(env);
      "cov-inval-fill": inval_fill(env);
      "cov-kill-slm": kill_slm_replay(env);
      default: ceu_obs::error($sformatf("unknown test %s", name));
    endcase
  endtask

endclass
