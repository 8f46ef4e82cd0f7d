// Directed tests of reset and arbitration

class ceu_dir_system;

  // ------------------------------------------------------------------
  // reset
  // ------------------------------------------------------------------
  static task reset(ceu_env env);
    ceu_prog stream = ceu_dir_ctx::straight_program(env, 32'h0034_0000, 120);
    ceu_prog after = ceu_dir::load_case(env, "r6_ctrl_first", 32'h0020_0000);
    ceu_warp_packet first;
    longint unsigned released;
    logic [31:0] value;
    int fills_before;
    int reset_cycles;
    int reset_faults;
    int waited;
    bit found;
    bit apb_quiet;
    bit apb_stopped;

    apb_quiet = 0;
    apb_stopped = 0;
    ceu_dir::start(env);
    ceu_dir::watchdog(env, 300_000);
    env.ifetch.min_latency = 170;
    env.ifetch.max_latency = 200;
    ceu_dir::enable(env, 0);
    ceu_dir::enable(env, 1);

    ceu_dir::note("traffic: warps with payload, long fetches and register reads");
    fork
      begin : traffic
        fork
          forever begin
            int ctx = ceu_rand::range(0, 1);
            ceu_dir::send(env, ceu_dir::packet(env, ctx, stream.base, 16'hFFFF, 2, 6));
          end
          begin
            while (!apb_quiet) begin
              ceu_dir::rd(env, `CEU_REG_CYCLES, value);
              ceu_dir::idle(env, ceu_rand::range(0, 5));
            end
            apb_stopped = 1;
            forever ceu_dir::idle(env, 1);
          end
        join
      end
      begin
        ceu_dir::idle(env, 1500);
        // Hold completion beats back so that one is pending at reset
        env.done.stall_percent = 100;
        while (!ceu_dir_obs::done_pending && ceu_dir::now() < 20000) ceu_dir::idle(env, 1);
        while (ceu_dir_obs::fills_open[0] + ceu_dir_obs::fills_open[1] == 0) ceu_dir::idle(env, 1);

        // Let the register reads end at a transfer boundary, so that the APB
        // setup phase below never replaces one in progress
        apb_quiet = 1;
        while (!apb_stopped) ceu_dir::idle(env, 1);
        disable traffic;
      end
    join
    ceu_dir::apb_lock = new(1);
    value = ceu_dir_obs::fills_open[0] + ceu_dir_obs::fills_open[1];
    ceu_dir::note($sformatf("reset with %0d fetch bursts open", value));
    ceu_dir::check(ceu_dir_obs::done_pending, "no completion beat was pending at reset");

    // Keep a payload beat and an APB access phase asserted into and through reset
    env.dispatch_vif.tvalid <= 1;
    env.dispatch_vif.tdata <= {128'd0, {4{32'h1234_5678}}};
    env.dispatch_vif.tlast <= 0;
    env.apb_vif.psel <= 1;
    env.apb_vif.penable <= 0;
    env.apb_vif.pwrite <= 1;
    env.apb_vif.paddr <= `CEU_REG_IRQ_ENABLE;
    env.apb_vif.pwdata <= 32'hFF;
    env.apb_vif.pstrb <= 4'hF;
    @(posedge env.ctl_vif.clk);
    env.apb_vif.penable <= 1;
    env.ctl_vif.rst_n   <= 0;
    ->ceu_dir::stop_agents;
    #0;
    env.ifetch.reset();
    env.mem.reset();
    env.done_vif.tready <= 0;
    reset_cycles = ceu_reset_obs::cycles_checked;
    reset_faults = ceu_reset_obs::faults;
    repeat (2) @(posedge env.ctl_vif.clk);

    // The block's valids are low from cycle 2, so readies held high from there take nothing
    env.ifetch_vif.arready <= 1;
    env.done_vif.tready <= 1;
    repeat (6) @(posedge env.ctl_vif.clk);

    // Fresh bookkeeping: everything in flight was dropped by the reset
    env.scoreboard = new(env.ifetch, env.variant_c);
    ceu_obs::clear();
    ceu_dir::events = {};
    ceu_dir::dones  = {};
    ceu_dir::held   = {};
    begin
      logic [31:0] stale;
      while (env.done.beats.try_get(stale));
    end

    // Present a header and an APB setup phase in the first cycle after reset
    first = ceu_dir::packet(env, 0, after.base, 16'hFFFF, 4, 0);
    env.scoreboard.expect_packet(first);
    env.ctl_vif.rst_n <= 1;
    env.dispatch_vif.tvalid <= 1;
    env.dispatch_vif.tdata <= {128'd0, first.header()};
    env.dispatch_vif.tlast <= 1;
    env.apb_vif.psel <= 1;
    env.apb_vif.penable <= 0;
    env.apb_vif.pwrite <= 0;
    env.apb_vif.paddr <= `CEU_REG_ID;
    env.ifetch.ar_stall_percent = 0;
    fork
      // Keep the header offered until it is taken, which is not before the second cycle
      begin
        waited = 0;
        do begin
          @(posedge env.ctl_vif.clk);
          waited++;
        end while (!(env.dispatch_vif.tvalid && env.dispatch_vif.tready) && waited < 200);
        env.dispatch.idle();
      end
      begin
        @(posedge env.ctl_vif.clk);
        released = ceu_dir::now();
        fills_before = ceu_dir_obs::fills.size();
        env.apb_vif.penable <= 1;
        @(posedge env.ctl_vif.clk);
        #0;
        env.apb.idle();
      end
    join
    ceu_dir::note($sformatf("header offered in the first cycle after reset taken at edge %0d",
                            waited));
    ceu_dir::check(ceu_dir_obs::first_dispatch_offered && !ceu_dir_obs::first_dispatch_taken &&
                       waited >= 2,
                   "header beat taken in the first cycle after reset, which is still in reset");
    ceu_dir::check(waited < 200,
                   "header beat offered in the first cycle after reset was never taken");
    ceu_dir::check(ceu_dir_obs::first_apb_setup && ceu_dir_obs::second_apb_access,
                   "APB transfer set up in the first cycle after reset did not complete in the next");
    ceu_dir::check(ceu_dir_obs::second_apb_slverr && ceu_dir_obs::second_apb_prdata == 0,
                   $sformatf(
                   "APB read set up in the first cycle after reset, which is in reset, ended with PSLVERR %0d and PRDATA %h, expected 1 and zero",
                   ceu_dir_obs::second_apb_slverr, ceu_dir_obs::second_apb_prdata));
    ceu_dir::check(ceu_reset_obs::cycles_checked - reset_cycles >= 8,
                   "reset was not observed at the ports");
    ceu_dir::check(ceu_reset_obs::faults == reset_faults, "ports were active in reset");
    env.done.stall_percent = 20;
    ceu_dir::agents(env);

    ceu_dir::note("after reset: the first header was dropped, context 0 is enabled and runs");
    ceu_dir::idle(env, 3);
    for (int c = 0; c < 4; c++)
      ceu_dir::check(ceu_dir_obs::headroom_warps[c] == 16 && ceu_dir_obs::headroom_blocks[c] == 256,
                     $sformatf(
                     "context %0d headroom %0d/%0d after reset",
                     c,
                     ceu_dir_obs::headroom_warps[c],
                     ceu_dir_obs::headroom_blocks[c]
                     ));
    ceu_dir::expect_reg(env, `CEU_REG_ID, env.variant_c ? 32'h4345_5543 : 32'h4345_5547,
                        "ID after reset");
    ceu_dir::expect_reg(env, `CEU_REG_CTX_STATE, 0, "CTX_STATE after reset");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_ENABLE, 0, "IRQ_ENABLE after the write cut by reset");
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_QUOTA), 32'h0100_0010,
                        "C_QUOTA after reset");
    ceu_dir::enable(env, 0);
    for (int w = 0; w < 3; w++)
      ceu_dir::send(env, ceu_dir::packet(env, 0, after.base, 16'(ceu_rand::next()), 4, 8));
    ceu_dir::finish_all(env);
    ceu_dir::check(ceu_dir::count_done(0, `CEU_DONE_DROPPED) == 1 && ceu_dir::count_done(
                   0, `CEU_DONE_OK) == 3, "after reset: expected one DROPPED and three OK beats");
    ceu_dir::expected_drops = 1;
    found = 0;
    for (int i = fills_before; i < ceu_dir_obs::fills.size(); i++) begin
      if (!found)
        ceu_dir::check(ceu_dir_obs::fills[i].addr[31:16] == after.base[31:16], $sformatf(
                       "first fetch after reset at %h, outside the program run after reset",
                       ceu_dir_obs::fills[i].addr
                       ));
      found = 1;
    end
    ceu_dir::check(found, "no fetch after reset");
  endtask

  // ------------------------------------------------------------------
  // drr-alternate
  // ------------------------------------------------------------------
  static function ceu_prog alternate_program(ceu_env env, bit integer_first);
    ceu_prog prog = env.new_program();
    int loop_at;
    int break_at;
    logic [31:0] top;
    void'(prog.add(ceu_prog::mov_imm(30, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    top = prog.here();
    for (int k = 0; k < 64; k++) begin
      if ((k % 2 == 0) != integer_first)
        void'(prog.add(ceu_prog::alu(`CEU_OP_FFMA, 8 + (k / 2) % 8, 1, 2, 3)));
      else void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 16 + (k / 2) % 8, 4, k)));
    end
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 30, 30, 1)));
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 0, 30, 0, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 0, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, top)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task drr_alternate(ceu_env env);
    int weights[4] = '{4, 2, 1, 1};
    ceu_prog fp_first = alternate_program(env, 0);
    ceu_prog int_first = alternate_program(env, 1);
    longint unsigned window = 10000;
    longint unsigned step = 1000;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    int windows = 0;
    real worst = 0.0;

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 900_000);
    for (int c = 0; c < 4; c++) ceu_dir::enable(env, c, 16, 256, weights[c]);
    ceu_dir::set_mode(env, `CEU_MODE_SCC);
    ceu_dir::note("four warps per context, weights 4:2:1:1, context 3 starts with IADD");
    for (int w = 0; w < 16; w++) begin
      int ctx = w % 4;
      ceu_warp_packet p = ceu_dir::packet(
          env, ctx, (ctx == 3) ? int_first.base : fp_first.base, 16'hFFFF, 4, 5
      );
      ceu_dir::fill(p, 0, 12 * weights[ctx]);
      ceu_dir::send(env, p);
    end
    wait (env.scoreboard.launches == 16 || ceu_obs::errors > 0);
    start_cycle = ceu_dir::now() + 200;
    wait (env.scoreboard.done_beats > 0 || ceu_obs::errors > 0);
    end_cycle = ceu_dir::now();
    ceu_dir::note($sformatf("all sixteen warps live from %0d to %0d", start_cycle, end_cycle));
    ceu_dir::finish_all(env);

    // Every window of 10,000 cycles, in steps of 1,000
    for (longint unsigned from = start_cycle; from + window <= end_cycle; from += step) begin
      longint unsigned grants[2][4] = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
      longint unsigned total[2] = '{0, 0};
      windows++;
      foreach (ceu_dir::events[i]) begin
        ceu_retire_t ev = ceu_dir::events[i].ev;
        int port;
        if (ev.cycle < from || ev.cycle >= from + window) continue;
        if (ev.port inside {`CEU_RET_FPU_WB, `CEU_RET_FPU_ISS}) port = 0;
        else if (ev.port inside {`CEU_RET_INT_WB, `CEU_RET_INT_ISS}) port = 1;
        else continue;
        grants[port][ev.ctx]++;
        total[port]++;
      end
      for (int port = 0; port < 2; port++)
      for (int c = 0; c < 4; c++) begin
        real share = (total[port] == 0) ? 0.0 : real'(grants[port][c]) / real'(total[port]);
        real want = real'(weights[c]) / 8.0;
        real error = (share > want) ? share - want : want - share;
        if (error > worst) worst = error;
        ceu_dir::check(error <= 0.05, $sformatf(
                       "window at %0d, %s port: context %0d share %.3f of %0d, weight share %.3f",
                       from,
                       port ? "INT" : "FPU",
                       c,
                       share,
                       total[port],
                       want
                       ));
      end
    end
    ceu_dir::check(windows >= 2, $sformatf("only %0d windows of saturation", windows));
    ceu_dir::note($sformatf("%0d windows, largest share error %.3f (limit 0.05)", windows, worst));
  endtask

endclass
