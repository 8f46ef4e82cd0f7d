// Top-level test environment

class ceu_env;
  virtual ceu_stream_if dispatch_vif;
  virtual ceu_stream_if done_vif;
  virtual ceu_apb_if apb_vif;
  virtual ceu_axi_if ifetch_vif;
  virtual ceu_axi_if mem_vif;
  virtual ceu_ctl_if ctl_vif;

  ceu_dispatch_driver dispatch;
  ceu_done_monitor done;
  ceu_apb_driver apb;
  ceu_axi_slave ifetch;
  ceu_mem_slave mem;
  ceu_scoreboard scoreboard;
  bit variant_c;
  int watchdog_cycles;
  longint unsigned last_progress;
  int unsigned next_tag;
  logic [31:0] next_pc;

  function new(virtual ceu_stream_if dispatch_vif, virtual ceu_stream_if done_vif,
               virtual ceu_apb_if apb_vif, virtual ceu_axi_if ifetch_vif,
               virtual ceu_axi_if mem_vif, virtual ceu_ctl_if ctl_vif, bit variant_c);
    this.dispatch_vif = dispatch_vif;
    this.done_vif = done_vif;
    this.apb_vif = apb_vif;
    this.ifetch_vif = ifetch_vif;
    this.mem_vif = mem_vif;
    this.ctl_vif = ctl_vif;
    this.variant_c = variant_c;
    dispatch = new(dispatch_vif);
    done = new(done_vif);
    apb = new(apb_vif);
    ifetch = new(ifetch_vif, "ifetch", 16);
    mem = new(mem_vif, "mem");
    mem.ctl_vif = ctl_vif;
    ifetch.ctl_vif = ctl_vif;
    done.ctl_vif = ctl_vif;
    scoreboard = new(ifetch, variant_c, mem);

    // Fetch slave timing and back-pressure
    void'($value$plusargs("IF_LATENCY_MIN=%d", ifetch.min_latency));
    void'($value$plusargs("IF_LATENCY_MAX=%d", ifetch.max_latency));
    if ($value$plusargs("IF_STALL=%d", ifetch.ar_stall_percent))
      ifetch.r_gap_percent = ifetch.ar_stall_percent;
    ifetch.in_order = $test$plusargs("IF_IN_ORDER");
    ifetch.trace = $test$plusargs("AXI_TRACE");
    mem.trace = $test$plusargs("AXI_TRACE");
    void'($value$plusargs("MEM_LATENCY_MAX=%d", mem.read_latency_max));
    void'($value$plusargs("DISPATCH_GAP=%d", dispatch.gap_percent));
    void'($value$plusargs("DONE_STALL=%d", done.stall_percent));
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 20000;
    next_tag = 1;
    next_pc  = 32'h0001_0000;
  endfunction

  task reset(int cycles = 10);
    ctl_vif.rst_n <= 0;
    dispatch.idle();
    apb.idle();
    done_vif.tready <= 0;
    ifetch.reset();
    mem.reset();
    scoreboard.stream_reset();
    repeat (cycles) @(posedge ctl_vif.clk);
    ctl_vif.rst_n <= 1;
    @(posedge ctl_vif.clk);
  endtask

  task start();
    ifetch.run(0);
    mem.run(1);
    fork
      done.run();
      poll();
    join_none
  endtask

  // Feed observed events to the scoreboard every cycle, and watch for progress
  task poll();
    ceu_retire_t ev;
    logic [31:0] beat;
    ceu_occupancy_t record;
    forever begin
      @(posedge ctl_vif.clk);
      #0;
      while (ceu_obs::occupancy.size() > 0) begin
        record = ceu_obs::occupancy.pop_front();
        scoreboard.occupancy(record);
      end
      while (ceu_obs::retires.size() > 0) begin
        ev = ceu_obs::retires.pop_front();
        scoreboard.retire(ev);
        last_progress = ceu_obs::cycle;
      end
      while (done.beats.try_get(
          beat
      )) begin
        scoreboard.done(beat);
        last_progress = ceu_obs::cycle;
      end
      if (dispatch_vif.tvalid && dispatch_vif.tready) last_progress = ceu_obs::cycle;
    end
  endtask

  // Place a program in instruction memory and return its address
  function logic [31:0] load(ceu_prog prog);
    logic [31:0] at = prog.base;
    foreach (prog.words[i]) ifetch.write_word128(at + 16 * i, prog.words[i]);
    return at;
  endfunction

  function ceu_prog new_program();
    ceu_prog prog = new(next_pc);
    next_pc += 32'h0001_0000;
    return prog;
  endfunction

  function ceu_warp_packet packet(int ctx, logic [31:0] pc, logic [15:0] mask, int blocks,
                                  int payload_regs, int warps = 1, bit first = 1);
    ceu_warp_packet p = new();
    logic [31:0] row[16];
    p.ctx = ctx;
    p.first = first;
    p.blocks = blocks;
    p.warps = warps;
    p.pc = pc;
    p.mask = mask;
    p.tag = next_tag[15:0];
    next_tag++;
    for (int j = 0; j < payload_regs; j++) begin
      foreach (row[c]) row[c] = ceu_rand::next();
      p.payload.push_back(row);
    end
    return p;
  endfunction

  task send(ceu_warp_packet p);
    scoreboard.expect_packet(p);
    dispatch.send(p);
  endtask

  // Wait until every packet has its completion beat, or no progress is made
  task wait_done(longint unsigned limit = 64'd50_000_000);
    longint unsigned started = ceu_obs::cycle;
    last_progress = ceu_obs::cycle;
    while (!scoreboard.all_done()) begin
      @(posedge ctl_vif.clk);
      if (ceu_obs::cycle - last_progress > watchdog_cycles) begin
        ceu_obs::error($sformatf("watchdog: no retire or completion for %0d cycles", watchdog_cycles
                       ));
        report("watchdog");
        $fatal(1, "stopped by the watchdog");
      end
      if (ceu_obs::cycle - started > limit) begin
        ceu_obs::error($sformatf("test did not finish in %0d cycles", limit));
        break;
      end
    end
    repeat (4) @(posedge ctl_vif.clk);
  endtask

  // ------------------------------------------------------------------
  // Memory helpers
  // ------------------------------------------------------------------

  // Initial global contents, in the backing store and in the reference
  function void preload(logic [31:0] addr, logic [31:0] word);
    mem.write_word(addr, word);
    scoreboard.memref.preload(addr, word);
  endfunction

  // Another agent writes memory while the block runs
  function void rewrite(logic [31:0] addr, logic [31:0] word);
    mem.write_word(addr, word);
    scoreboard.memref.rewrite(addr, word);
  endfunction

  // Close the memory epoch once nothing is in flight
  function void settle();
    scoreboard.settle_memory();
  endfunction

  // Move an SLM window; the order of the two writes keeps the window from meeting another
  task set_slm_window(int ctx, logic [31:0] base, logic [31:0] limit);
    logic [31:0] old_limit;
    apb.read(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_SLM_LIMIT), old_limit);
    if (base >= old_limit) begin
      apb.write(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_SLM_BASE), base);
      apb.write(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_SLM_LIMIT), limit);
    end else begin
      apb.write(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_SLM_LIMIT), limit);
      apb.write(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_SLM_BASE), base);
    end
    scoreboard.memref.set_window(ctx, base, limit);
  endtask

  // Enable a context after the memory settles; its window reads zero from then on
  task enable(int ctx, int warps = 16, int blocks = 256, int weight = 1);
    settle();
    apb.enable_context(ctx, warps, blocks, weight);
    scoreboard.memref.zero_window(ctx);
    scoreboard.draining[ctx] = 0;
    scoreboard.killed[ctx] = 0;
  endtask

  function void report(string test);
    scoreboard.final_check();
    $display("%s: %0d warps launched, %0d instructions retired, %0d empty, %0d faults", test,
             scoreboard.launches, scoreboard.retired_total, scoreboard.empty_retires,
             scoreboard.faults);
    $display("%s: deepest mask stack %0d, %0d/%0d FPU/INT pipe occupancies checked", test,
             scoreboard.max_depth, scoreboard.occupancy_records[0],
             scoreboard.occupancy_records[1]);
    if (scoreboard.mem_retires > 0 || mem.log.size() > 0) begin
      $display("%s: %0d memory instructions, %0d dropped, %0d imprecise faults, %0d reads and %0d words checked, %0d words left open by dropped atomics",
               test, scoreboard.mem_retires, scoreboard.mem_drops, scoreboard.mem_faults,
               scoreboard.memref.reads_checked, scoreboard.memref.words_settled,
               scoreboard.memref.words_open);
      $display("%s", mem.summary());
    end
    $display("%s: %0d passed, %0d failed", test, ceu_obs::checks - ceu_obs::errors,
             ceu_obs::errors);
  endfunction
endclass
