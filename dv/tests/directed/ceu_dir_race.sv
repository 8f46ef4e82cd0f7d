// Directed tests of commands that meet a header or a fault

class ceu_dir_race;

  // Offer a header beat after `header_edges` edges and set up a C_CTRL write after `apb_edges`
  // edges, both counted from the edge just passed. The payload follows the header. A negative
  // `apb_edges` makes no write.
  static task race(ceu_env env, ceu_warp_packet p, int header_edges, int apb_edges, int ctx,
                   int command, output bit slverr);
    ceu_dir::apb_lock.get();
    if (p != null) begin
      env.scoreboard.expect_packet(p);
      ceu_dir::sent[p.tag] = 1;
    end
    fork
      begin
        if (p != null) begin
          repeat (header_edges) @(posedge env.ctl_vif.clk);
          env.dispatch_vif.tvalid <= 1;
          env.dispatch_vif.tdata <= {128'd0, p.header()};
          env.dispatch_vif.tlast <= p.beats() == 0;
          do @(posedge env.ctl_vif.clk); while (!env.dispatch_vif.tready);
          env.dispatch.idle();
          if (p.beats() > 0) env.dispatch.send(p, 1);
        end
      end
      if (apb_edges >= 0) begin
        repeat (apb_edges) @(posedge env.ctl_vif.clk);
        env.apb_vif.psel <= 1;
        env.apb_vif.penable <= 0;
        env.apb_vif.pwrite <= 1;
        env.apb_vif.paddr <= ceu_dir::creg(ctx, `CEU_REG_C_CTRL);
        env.apb_vif.pwdata <= 32'd1 << command;
        env.apb_vif.pstrb <= 4'hF;
        env.apb_vif.pprot <= 0;
        @(posedge env.ctl_vif.clk);
        env.apb_vif.penable <= 1;
        @(posedge env.ctl_vif.clk);
        slverr = env.apb_vif.pslverr;
        env.apb.idle();
      end
    join
    ceu_dir::apb_lock.put();
  endtask

  // Setup cycle of the last C_CTRL write logged since entry `mark`, or 0
  static function longint unsigned write_setup(int mark);
    for (int i = ceu_dir_race_obs::transfers.size() - 1; i >= mark; i--)
    if (ceu_dir_race_obs::transfers[i].write &&
        ceu_dir_race_obs::transfers[i].addr[5:0] == `CEU_REG_C_CTRL)
      return ceu_dir_race_obs::transfers[i].setup;
    return 0;
  endfunction

  // Cycle of the first header of context ctx logged since entry `mark`, or 0
  static function longint unsigned header_cycle(int mark, int ctx);
    for (int i = mark; i < ceu_dir_race_obs::headers.size(); i++)
    if (ceu_dir_race_obs::headers[i].ctx == ctx) return ceu_dir_race_obs::headers[i].cycle;
    return 0;
  endfunction

  // Cycle of the fault report that the first rise of irq since entry `mark` shows, or 0. Only
  // the context's fault bit is enabled, and IRQ_STATUS is a register that the fault record sets,
  // so irq rises in the cycle after the report.
  static function longint unsigned fault_cycle(int mark);
    if (ceu_dir_race_obs::irq_rises.size() > mark) return ceu_dir_race_obs::irq_rises[mark] - 1;
    return 0;
  endfunction

  static function logic [2:0] state_of(logic [31:0] value, int ctx);
    return value[4*ctx+:3];
  endfunction

  static function string state_name(logic [1:0] state);
    case (state)
      `CEU_CTX_DISABLED: return "DISABLED";
      `CEU_CTX_ENABLED: return "ENABLED";
      `CEU_CTX_DRAINING: return "DRAINING";
      default: return "HALTED";
    endcase
  endfunction

  // Fixed timing everywhere, so that every trial repeats the calibration run
  static task quiet_timing(ceu_env env);
    env.ifetch.min_latency = 24;
    env.ifetch.max_latency = 24;
    env.ifetch.ar_stall_percent = 0;
    env.ifetch.r_gap_percent = 0;
    env.dispatch.gap_percent = 0;
  endtask

  // ------------------------------------------------------------------
  // apb-disable-header: a header of context 2 around the setup cycle of its DISABLE
  // ------------------------------------------------------------------
  static task disable_header(ceu_env env);
    ceu_prog stream = ceu_dir_ctx::straight_program(env, 32'h0036_0000, 150);
    int offsets[$];
    bit hit[int];
    int drops = 0;

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 400_000);
    quiet_timing(env);
    ceu_dir::enable(env, 2);

    // Sweep the header from three cycles before the setup cycle to two after it
    for (int apb_edges = 2; apb_edges <= 7; apb_edges++) begin
      ceu_warp_packet p = ceu_dir::packet(env, 2, stream.base, 16'hFFFF, 2, 2);
      int header_mark = ceu_dir_race_obs::headers.size();
      int apb_mark = ceu_dir_race_obs::transfers.size();
      int dropped_before = ceu_dir::count_done(2, `CEU_DONE_DROPPED);
      int ok_before = ceu_dir::count_done(2, `CEU_DONE_OK);
      logic [31:0] value;
      longint unsigned header_at;
      longint unsigned setup_at;
      longint signed offset;
      logic [1:0] state;
      bit slverr;
      bit want_refused;

      race(env, p, 4, apb_edges, 2, `CEU_CCTRL_DISABLE, slverr);
      ceu_dir::rd(env, `CEU_REG_CTX_STATE, value);
      state = state_of(value, 2);
      header_at = header_cycle(header_mark, 2);
      setup_at = write_setup(apb_mark);
      ceu_dir::check(header_at != 0 && setup_at != 0, "header or DISABLE missing from the port log");
      offset = longint'(header_at) - longint'(setup_at);
      hit[int'(offset)] = 1;

      // Dispatch decides on a header from the cycle after it is taken, so one taken before the
      // setup cycle is decided on or placed by then and the write is refused. One taken in the
      // setup cycle or later is first decided on in the access cycle or later and is dropped.
      want_refused = offset < 0;
      ceu_dir::finish_all(env);
      ceu_dir::note($sformatf(
                    "header taken %0d cycles from the DISABLE setup cycle (%0d, %0d): PSLVERR %0d, context 2 %s, beat %s",
                    offset, header_at, setup_at, slverr, state_name(state),
                    (ceu_dir::count_done(2, `CEU_DONE_DROPPED) > dropped_before) ? "DROPPED" :
                    (ceu_dir::count_done(2, `CEU_DONE_OK) > ok_before) ? "OK" : "none"));
      ceu_dir::check(slverr || state != `CEU_CTX_ENABLED, $sformatf(
                     "offset %0d: DISABLE ended without PSLVERR and context 2 is still ENABLED",
                     offset));
      ceu_dir::check(slverr == want_refused, $sformatf(
                     "offset %0d: DISABLE PSLVERR %0d, expected %0d", offset, slverr, want_refused));
      ceu_dir::check(state == (want_refused ? `CEU_CTX_ENABLED : `CEU_CTX_DISABLED), $sformatf(
                     "offset %0d: context 2 %s after the DISABLE", offset, state_name(state)));
      if (want_refused) begin
        ceu_dir::check(ceu_dir::count_done(2, `CEU_DONE_OK) == ok_before + 1, $sformatf(
                       "offset %0d: the header was not placed and run", offset));
      end else begin
        drops++;
        ceu_dir::check(ceu_dir::count_done(2, `CEU_DONE_DROPPED) == dropped_before + 1, $sformatf(
                       "offset %0d: the header was not dropped", offset));
        ceu_dir::expect_reg(env, ceu_dir::creg(2, `CEU_REG_C_DROPPED), drops, "C_DROPPED of context 2");
      end
      ceu_dir::rd(env, `CEU_REG_CTX_STATE, value);
      if (state_of(value, 2) != `CEU_CTX_ENABLED) ceu_dir::enable(env, 2);
    end
    ceu_dir::expected_drops = drops;

    // The sweep must have placed the header in the setup cycle and in the cycle before it
    ceu_dir::check(hit.exists(0), "no offset placed the header in the setup cycle of the DISABLE");
    ceu_dir::check(hit.exists(-1), "no offset placed the header in the cycle before the setup cycle");
    if (hit.exists(0)) ceu_dir::note("offset 0 placed the header in the setup cycle of the DISABLE");
  endtask

  // ------------------------------------------------------------------
  // apb-kill-fault: a register-bounds fault of context 1 around the cycles of its KILL
  // ------------------------------------------------------------------
  static function ceu_prog fault_program(ceu_env env, output logic [31:0] fault_pc);
    ceu_prog prog = env.new_program();
    for (int i = 0; i < 12; i++)
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2 + i % 6, 2 + (i + 5) % 6, i)));
    fault_pc = prog.here();
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 1, 40, 3)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 9, 0, 1)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task kill_fault(ceu_env env);
    logic [31:0] fault_pc;
    ceu_prog prog = fault_program(env, fault_pc);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    longint signed delay;
    bit hit[int];
    int faults = 0;

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 400_000);
    quiet_timing(env);
    ceu_dir::enable(env, 1);
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 32'h2);

    // Calibrate: the fault's cycle after the header, with no command
    begin
      int header_mark = ceu_dir_race_obs::headers.size();
      int irq_mark = ceu_dir_race_obs::irq_rises.size();
      bit unused;
      ceu_warp_packet spinner = ceu_dir_ctx::spin_packet(env, spin, 1, 1, 400);
      ceu_dir::send(env, spinner);
      while (ceu_dir::launch_cycle(spinner.tag) < 0) ceu_dir::idle(env, 1);
      race(env, ceu_dir::packet(env, 1, prog.base, 16'hFFFF, 4, 4), 4, -1, 1, 0, unused);
      ceu_dir::idle(env, 300);
      delay = longint'(fault_cycle(irq_mark)) - longint'(header_cycle(header_mark + 1, 1));
      ceu_dir::check(fault_cycle(irq_mark) != 0, "calibration: the fault raised no irq");
      ceu_dir::note($sformatf("calibration: fault reported %0d cycles after its header", delay));
      ceu_dir::finish_all(env);
      faults++;
      ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'h22);
      ceu_dir::enable(env, 1);
    end

    // Sweep the setup cycle from three cycles before the fault to two after it
    for (int j = -3; j <= 2; j++) begin
      ceu_warp_packet spinner = ceu_dir_ctx::spin_packet(env, spin, 1, 1, 400);
      ceu_warp_packet p = ceu_dir::packet(env, 1, prog.base, 16'hFFFF, 4, 4);
      int header_mark;
      int apb_mark = ceu_dir_race_obs::transfers.size();
      int irq_mark = ceu_dir_race_obs::irq_rises.size();
      int faults_before;
      longint unsigned setup_at;
      longint unsigned fault_at;
      longint signed relative;
      logic [31:0] value;
      logic [7:0] want_code;
      bit want_refused;
      bit slverr;
      string outcome;

      ceu_dir::send(env, spinner);
      while (ceu_dir::launch_cycle(spinner.tag) < 0) ceu_dir::idle(env, 1);
      env.done.stall_percent = 100;
      faults_before = env.scoreboard.faults;
      header_mark = ceu_dir_race_obs::headers.size();
      race(env, p, 4, 4 + int'(delay) + j, 1, `CEU_CCTRL_KILL, slverr);
      ceu_dir::idle(env, 4);
      setup_at = write_setup(apb_mark);
      fault_at = fault_cycle(irq_mark);
      relative = (fault_at == 0) ? 1000 : longint'(fault_at) - longint'(setup_at);

      // Outcome the interface gives for each place of the fault
      if (fault_at == 0) begin
        outcome = "no fault recorded, the KILL took effect first";
        env.scoreboard.killed[1] = 1;
        want_refused = 0;
        want_code = `CEU_FAULT_KILL;
      end else if (relative < 0) begin
        outcome = "fault before the setup cycle, to be refused";
        env.scoreboard.killed[1] = 0;
        want_refused = 1;
        want_code = `CEU_FAULT_REG_BOUNDS;
      end else if (relative == 0) begin
        outcome = "fault in the setup cycle, the KILL to have no effect and the warps to end FAULTED";
        env.scoreboard.killed[1] = 0;
        want_refused = 0;
        want_code = `CEU_FAULT_REG_BOUNDS;
      end else if (relative == 1) begin
        outcome = "fault in the access cycle, both to take effect and the warps to end KILLED";
        env.scoreboard.killed[1] = 1;
        want_refused = 0;
        want_code = `CEU_FAULT_REG_BOUNDS;
      end else begin
        outcome = "fault recorded after the KILL took effect";
        ceu_dir::check(0, $sformatf(
                       "fault reported %0d cycles after the KILL setup cycle was recorded", relative));
        env.scoreboard.killed[1] = 1;
        want_refused = 0;
        want_code = `CEU_FAULT_KILL;
      end
      hit[int'(relative)] = 1;
      env.done.stall_percent = 0;
      ceu_dir::finish_all(env);
      ceu_dir::note($sformatf("offset %0d: setup cycle %0d, fault %0d: %s, seen PSLVERR %0d", j,
                              setup_at, fault_at, outcome, slverr));

      // Write response, record, state and interrupt status
      ceu_dir::check(slverr == want_refused, $sformatf(
                     "offset %0d: KILL PSLVERR %0d, expected %0d", j, slverr, want_refused));
      ceu_dir::wait_state(env, 1, `CEU_CTX_HALTED);
      ceu_dir::rd(env, ceu_dir::creg(1, `CEU_REG_C_FCAUSE), value);
      ceu_dir::check(value[31] && value[7:0] == want_code, $sformatf(
                     "offset %0d: C_FCAUSE %h, expected code %0d", j, value, want_code));
      if (want_code == `CEU_FAULT_REG_BOUNDS) begin
        ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FPC), fault_pc, "C_FPC of the fault");
        ceu_dir::check(env.scoreboard.faults == faults_before + 1, $sformatf(
                       "offset %0d: %0d faulting retirements, expected one", j,
                       env.scoreboard.faults - faults_before));
      end
      ceu_dir::rd(env, `CEU_REG_IRQ_STATUS, value);
      ceu_dir::check(value[1] == (want_code == `CEU_FAULT_REG_BOUNDS) && value[5], $sformatf(
                     "offset %0d: IRQ_STATUS %h", j, value));
      faults += env.scoreboard.faults - faults_before;
      ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'h22);
      ceu_dir::enable(env, 1);
    end
    env.scoreboard.expected_faults = faults;

    ceu_dir::check(hit.exists(0), "no offset placed the fault in the setup cycle of the KILL");
    ceu_dir::check(hit.exists(1), "no offset placed the fault in the access cycle of the KILL");
  endtask

  // ------------------------------------------------------------------
  // apb-disable-fault: a quota fault of context 3 around the cycles of its DISABLE
  // ------------------------------------------------------------------
  static task disable_fault(ceu_env env);
    ceu_prog stream = ceu_dir_ctx::straight_program(env, 32'h0037_0000, 20);
    longint signed delay;
    bit hit[int];
    int drops = 0;

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 400_000);
    quiet_timing(env);
    ceu_dir::enable(env, 3, 16, 2);
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 32'h8);

    // Calibrate: the quota fault's cycle after its header, with no command
    begin
      int header_mark = ceu_dir_race_obs::headers.size();
      int irq_mark = ceu_dir_race_obs::irq_rises.size();
      bit unused;
      env.scoreboard.killed[3] = 0;
      race(env, ceu_dir::packet(env, 3, stream.base, 16'hFFFF, 4, 0), 4, -1, 3, 0, unused);
      ceu_dir::idle(env, 20);
      ceu_dir::check(fault_cycle(irq_mark) != 0, "calibration: the quota fault raised no irq");
      delay = longint'(fault_cycle(irq_mark)) - longint'(header_cycle(header_mark, 3));
      ceu_dir::note($sformatf("calibration: quota fault reported %0d cycles after its header", delay));
      ceu_dir::finish_all(env);
      drops++;
      ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'h88);
      ceu_dir::enable(env, 3, 16, 2);
    end

    // Sweep the setup cycle from two cycles after the fault back to the cycle the header is taken
    for (int j = 2; j >= -int'(delay); j--) begin
      ceu_warp_packet p = ceu_dir::packet(env, 3, stream.base, 16'hFFFF, 4, 0);
      int header_mark = ceu_dir_race_obs::headers.size();
      int apb_mark = ceu_dir_race_obs::transfers.size();
      int irq_mark = ceu_dir_race_obs::irq_rises.size();
      longint unsigned header_at;
      longint unsigned setup_at;
      longint unsigned fault_at;
      longint signed relative;
      longint signed after_header;
      logic [31:0] value;
      logic [1:0] state;
      bit slverr;
      bit in_setup_or_later = 0;
      string outcome;

      race(env, p, 4, 4 + int'(delay) + j, 3, `CEU_CCTRL_DISABLE, slverr);
      ceu_dir::idle(env, 4);
      header_at = header_cycle(header_mark, 3);
      setup_at = write_setup(apb_mark);
      fault_at = fault_cycle(irq_mark);
      relative = (fault_at == 0) ? -1000 : longint'(fault_at) - longint'(setup_at);
      after_header = longint'(setup_at) - longint'(header_at);
      ceu_dir::finish_all(env);
      drops++;
      ceu_dir::rd(env, `CEU_REG_CTX_STATE, value);
      state = state_of(value, 3);
      hit[int'(relative)] = 1;

      // Dispatch decides on the header from the cycle after it is taken until the cycle before
      // the fault report, so a setup cycle in that span is refused for the header
      if (fault_at != 0 && relative == 0) begin
        outcome = "fault in the setup cycle, to be refused";
        ceu_dir::check(slverr && state != `CEU_CTX_DISABLED, "fault in the setup cycle: the DISABLE was not refused");
      end else if (fault_at != 0 && relative > 0 && after_header >= 1) begin
        outcome = (relative == 1) ? "fault in the access cycle, header decided on in the setup cycle, to be refused" :
                                    "header decided on in the setup cycle, to be refused";
        ceu_dir::check(slverr && state != `CEU_CTX_DISABLED, "header decided on in the setup cycle: the DISABLE was not refused");
      end else if (fault_at != 0 && relative == -1) begin
        outcome = "setup cycle while the context drains, to be refused";
        ceu_dir::check(slverr && state != `CEU_CTX_DISABLED, "DISABLE of a DRAINING context was not refused");
      end else if (fault_at != 0 && relative < -1) begin
        outcome = "setup cycle after the drain began";
        ceu_dir::check(slverr ? state == `CEU_CTX_HALTED : state == `CEU_CTX_DISABLED, $sformatf(
                       "DISABLE after the fault: PSLVERR %0d with context 3 %s", slverr, state_name(state)));
      end else begin
        // The interface does not say whether this header still records a quota fault, so a
        // record is reported, not judged
        outcome = (fault_at == 0) ? "header taken in the setup cycle or later, dropped for the DISABLED context" :
                                    "header taken in the setup cycle or later, dropped, with a quota fault recorded after the DISABLE";
        in_setup_or_later = 1;
        ceu_dir::check(after_header <= 0, "the quota fault raised no irq");
        ceu_dir::check(!slverr && state == `CEU_CTX_DISABLED, $sformatf(
                       "header in the access cycle: PSLVERR %0d, context 3 %s", slverr, state_name(state)));
      end
      ceu_dir::note($sformatf("offset %0d: header %0d, setup cycle %0d, fault %0d: %s, seen PSLVERR %0d, context 3 %s",
                              j, header_at, setup_at, fault_at, outcome, slverr, state_name(state)));
      ceu_dir::check(slverr || state == `CEU_CTX_DISABLED, $sformatf(
                     "offset %0d: DISABLE ended without PSLVERR and context 3 is %s", j,
                     state_name(state)));
      // A context that the write left HALTED keeps the quota fault's record
      if (fault_at != 0 && !in_setup_or_later && state != `CEU_CTX_DISABLED) begin
        ceu_dir::rd(env, ceu_dir::creg(3, `CEU_REG_C_FCAUSE), value);
        ceu_dir::check(value[31] && value[7:0] == `CEU_FAULT_QUOTA, $sformatf(
                       "offset %0d: C_FCAUSE %h, expected the quota fault", j, value));
        ceu_dir::wait_state(env, 3, `CEU_CTX_HALTED);
      end
      ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'h88);
      ceu_dir::enable(env, 3, 16, 2);
    end
    ceu_dir::expected_drops = drops;

    ceu_dir::check(hit.exists(0), "no offset placed the quota fault in the setup cycle of the DISABLE");
    if (!hit.exists(1))
      ceu_dir::note("no offset placed the quota fault in the access cycle of the DISABLE");
  endtask

endclass
