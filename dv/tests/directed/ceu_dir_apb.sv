// Directed test of the control registers

class ceu_dir_apb;

  static task expect_refused_read(ceu_env env, logic [11:0] addr);
    logic [31:0] value;
    ceu_dir::rd(env, addr, value, 1);
    ceu_dir::check(value == 0, $sformatf("unmapped read %h returned %h", addr, value));
  endtask

  static task apb_traffic(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    ceu_prog mixed = ceu_dir::load_case(env, "r6_ctrl_first", 32'h0020_0000);
    ceu_prog stream = ceu_dir_ctx::straight_program(env, 32'h0033_0000, 200);
    ceu_prog illegal = env.new_program();
    logic [11:0] unmapped[$] = '{12'h01C, 12'h048, 12'h080, 12'h0FC, 12'h138, 12'h13C,
                                 12'h178, 12'h1F8, 12'h200, 12'h400, 12'h800, 12'hFFC};
    logic [11:0] read_only[$];
    logic [5:0] ctx_read_only[7] = '{`CEU_REG_C_FCAUSE, `CEU_REG_C_FPC, `CEU_REG_C_FADDR,
                                    `CEU_REG_C_HEADROOM, `CEU_REG_C_DROPPED, `CEU_REG_C_ISSUED,
                                    `CEU_REG_C_RETIRED};
    logic [3:0] strobes[6] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'h8, 4'hE};
    ceu_warp_packet long_warp;
    logic [31:0] value;
    bit slverr;
    int first_event;
    longint unsigned busy_start[2];
    longint unsigned counts[4];
    longint unsigned ctx_counts[4];
    int ok_beats[4];

    void'(illegal.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2, 1, 1)));
    void'(illegal.add(ceu_prog::alu(8'h07, 3, 2, 2)));
    void'(illegal.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(illegal));

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 400_000);

    ceu_dir::note("reset values");
    ceu_dir::expect_reg(env, `CEU_REG_ID, env.variant_c ? 32'h4345_5543 : 32'h4345_5547, "ID");
    ceu_dir::expect_reg(env, `CEU_REG_CAPS, {8'd0, 8'd`CEU_CONTEXTS, 8'd`CEU_WARPS, 7'd0, env.variant_c},
                        "CAPS");
    ceu_dir::expect_reg(env, `CEU_REG_MODE, `CEU_MODE_SCC, "MODE");
    ceu_dir::expect_reg(env, `CEU_REG_RETRY, 16, "RETRY");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 0, "IRQ_STATUS");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
    ceu_dir::expect_reg(env, `CEU_REG_CTX_STATE, 0, "CTX_STATE");
    ceu_dir::expect_reg(env, `CEU_REG_FPU_BUSY, 0, "FPU_BUSY");
    ceu_dir::expect_reg(env, `CEU_REG_INT_BUSY, 0, "INT_BUSY");
    ceu_dir::expect_reg(env, `CEU_REG_ISSUED_FPU, 0, "ISSUED_FPU");
    ceu_dir::expect_reg(env, `CEU_REG_ISSUED_INT, 0, "ISSUED_INT");
    ceu_dir::expect_reg(env, `CEU_REG_ISSUED_LSU, 0, "ISSUED_LSU");
    ceu_dir::expect_reg(env, `CEU_REG_ISSUED_CTRL, 0, "ISSUED_CTRL");
    ceu_dir::rd(env, `CEU_REG_PERF_CLEAR, value);
    ceu_dir::check(value == 0, $sformatf("PERF_CLEAR read %h", value));
    for (int c = 0; c < 4; c++) begin
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_CTRL), 0, "C_CTRL");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_QUOTA), 32'h0100_0010, "C_QUOTA");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_WEIGHT), 1, "C_WEIGHT");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_SLM_BASE), 0, "C_SLM_BASE");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_SLM_LIMIT), 0, "C_SLM_LIMIT");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_FCAUSE), 0, "C_FCAUSE");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_FPC), 0, "C_FPC");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_FADDR), 0, "C_FADDR");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_HEADROOM), 32'h0100_0010, "C_HEADROOM");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_DROPPED), 0, "C_DROPPED");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_ISSUED), 0, "C_ISSUED");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_RETIRED), 0, "C_RETIRED");
    end

    ceu_dir::note("unmapped offsets, read-only registers and partial strobes are refused");
    foreach (unmapped[i]) begin
      expect_refused_read(env, unmapped[i]);
      ceu_dir::wr(env, unmapped[i], 32'hFFFF_FFFF, 1);
    end
    read_only = '{`CEU_REG_ID, `CEU_REG_CAPS, `CEU_REG_MSG_ERRORS, `CEU_REG_CTX_STATE, `CEU_REG_CYCLES, `CEU_REG_FPU_BUSY,
                  `CEU_REG_INT_BUSY, `CEU_REG_ISSUED_FPU, `CEU_REG_ISSUED_INT, `CEU_REG_ISSUED_LSU,
                  `CEU_REG_ISSUED_CTRL};
    for (int c = 0; c < 4; c++) foreach (ctx_read_only[k]) read_only.push_back(ceu_dir::creg(c, ctx_read_only[k]));
    foreach (read_only[i]) ceu_dir::wr(env, read_only[i], 32'h0000_0005, 1);
    ceu_dir::expect_reg(env, `CEU_REG_ID, env.variant_c ? 32'h4345_5543 : 32'h4345_5547, "ID after write");
    ceu_dir::expect_reg(env, ceu_dir::creg(2, `CEU_REG_C_FCAUSE), 0, "C_FCAUSE after write");
    foreach (strobes[k]) begin
      ceu_dir::wr_strb(env, `CEU_REG_MODE, `CEU_MODE_OFF, strobes[k], slverr);
      ceu_dir::check(slverr, "MODE write with a partial strobe accepted");
      ceu_dir::wr_strb(env, ceu_dir::creg(1, `CEU_REG_C_WEIGHT), 7, strobes[k], slverr);
      ceu_dir::check(slverr, "C_WEIGHT write with a partial strobe accepted");
    end
    ceu_dir::expect_reg(env, `CEU_REG_MODE, `CEU_MODE_SCC, "MODE after partial writes");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_WEIGHT), 1, "C_WEIGHT after partial writes");
    ceu_dir::wr(env, `CEU_REG_MODE, 3, 1);
    ceu_dir::expect_reg(env, `CEU_REG_MODE, `CEU_MODE_SCC, "MODE after writing 3");
    ceu_dir::wr(env, `CEU_REG_RETRY, 32'hFFFF_FF23);
    ceu_dir::expect_reg(env, `CEU_REG_RETRY, 32'h23, "RETRY reserved bits");
    ceu_dir::wr(env, `CEU_REG_RETRY, 16);
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_WEIGHT), 32'h1FF);
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_WEIGHT), 32'hFF, "C_WEIGHT reserved bits");
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_QUOTA), 32'h0010_0011, 1);
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_QUOTA), 32'h0101_0010, 1);
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_QUOTA), 32'h0100_0010, "C_QUOTA after refused writes");
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_QUOTA), 32'h0064_0008);
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_QUOTA), 32'h0064_0008, "C_QUOTA");
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_QUOTA), 32'h0100_0010);

    ceu_dir::note("command encoding and the transitions from DISABLED, ENABLED and HALTED");
    ceu_dir::wr(env, ceu_dir::creg(3, `CEU_REG_C_CTRL), 0, 1);
    ceu_dir::wr(env, ceu_dir::creg(3, `CEU_REG_C_CTRL), 32'h3, 1);
    ceu_dir::wr(env, ceu_dir::creg(3, `CEU_REG_C_CTRL), 32'hC, 1);
    ceu_dir::command(env, 3, `CEU_CCTRL_KILL, 1);
    ceu_dir::command(env, 3, `CEU_CCTRL_DISABLE, 1);
    ceu_dir::command(env, 3, `CEU_CCTRL_INVAL);
    ceu_dir_ctx::wait_not_busy(env, 3);
    ceu_dir::command(env, 3, `CEU_CCTRL_ENABLE);
    ceu_dir::rd(env, ceu_dir::creg(3, `CEU_REG_C_CTRL), value);
    if (value[4]) begin
      ceu_dir::note("ENABLE still in progress: a second ENABLE and a window write must be refused");
      ceu_dir::command(env, 3, `CEU_CCTRL_ENABLE, 1);
      ceu_dir::wr(env, ceu_dir::creg(3, `CEU_REG_C_SLM_LIMIT), 32'h80, 1);
    end else begin
      ceu_dir::note("ENABLE finished within one access, so the in-progress rule was not exercised");
    end
    ceu_dir::wait_state(env, 3, `CEU_CTX_ENABLED);
    ceu_dir::command(env, 3, `CEU_CCTRL_ENABLE, 1);
    ceu_dir::command(env, 3, `CEU_CCTRL_DISABLE);
    ceu_dir::expect_reg(env, `CEU_REG_CTX_STATE, 0, "context 3 disabled");
    ceu_dir::enable(env, 3);
    ceu_dir::command(env, 3, `CEU_CCTRL_KILL);
    ceu_dir::wait_state(env, 3, `CEU_CTX_HALTED);
    ceu_dir::command(env, 3, `CEU_CCTRL_KILL, 1);
    ceu_dir::command(env, 3, `CEU_CCTRL_INVAL);
    ceu_dir_ctx::wait_not_busy(env, 3);
    ceu_dir::command(env, 3, `CEU_CCTRL_DISABLE);
    ceu_dir::wait_state(env, 3, `CEU_CTX_DISABLED);
    ceu_dir::command(env, 3, `CEU_CCTRL_ENABLE);
    ceu_dir::wait_state(env, 3, `CEU_CTX_ENABLED);
    ceu_dir::command(env, 3, `CEU_CCTRL_KILL);
    ceu_dir::wait_state(env, 3, `CEU_CTX_HALTED);
    ceu_dir::enable(env, 3);
    ceu_dir::expect_reg(env, ceu_dir::creg(3, `CEU_REG_C_FCAUSE), 0, "C_FCAUSE cleared by ENABLE");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 32'h80, "kill-done of context 3, no fault bit");

    ceu_dir::note("SLM windows: malformed, overlapping, and changes by state");
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_BASE), 32'h40, 1);
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h1_0080, 1);
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h1_0000);
    ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SLM_BASE), 32'hF000);
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_SLM_BASE), 32'hE000);
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_SLM_LIMIT), 32'hF080, 1);
    ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_SLM_LIMIT), 32'hF000);
    ceu_dir::wr(env, ceu_dir::creg(2, `CEU_REG_C_SLM_LIMIT), 32'hE800, 1);
    ceu_dir::wr(env, ceu_dir::creg(3, `CEU_REG_C_SLM_BASE), 32'h100, 1);
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_SLM_BASE), 32'hF000, "context 0 SLM base");
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_SLM_LIMIT), 32'h1_0000, "context 0 SLM limit");
    ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_SLM_LIMIT), 32'hF000, "context 1 SLM limit");
    ceu_dir::expect_reg(env, ceu_dir::creg(2, `CEU_REG_C_SLM_LIMIT), 0, "context 2 SLM limit");
    ceu_dir::command(env, 3, `CEU_CCTRL_KILL);
    ceu_dir::wait_state(env, 3, `CEU_CTX_HALTED);
    ceu_dir::wr(env, ceu_dir::creg(3, `CEU_REG_C_SLM_BASE), 32'h100);
    ceu_dir::wr(env, ceu_dir::creg(3, `CEU_REG_C_SLM_LIMIT), 32'h200);
    ceu_dir::expect_reg(env, ceu_dir::creg(3, `CEU_REG_C_SLM_LIMIT), 32'h200, "context 3 SLM limit while HALTED");
    ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'h80);

    ceu_dir::note("a context DRAINING while a fill is outstanding refuses commands and windows");
    for (int c = 0; c < 3; c++) ceu_dir::enable(env, c);
    env.ifetch.min_latency = 400;
    env.ifetch.max_latency = 420;
    begin
      int fills_before = ceu_dir_obs::fills.size();
      bit seen = 0;
      env.scoreboard.killed[2] = 1;
      ceu_dir::send(env, ceu_dir::packet(env, 2, stream.base, 16'hFFFF, 1, 0));
      while (!seen) begin
        ceu_dir::idle(env, 1);
        for (int i = fills_before; i < ceu_dir_obs::fills.size(); i++)
        if (ceu_dir_obs::fills[i].ctx == 2) seen = 1;
      end
    end
    ceu_dir::command(env, 2, `CEU_CCTRL_KILL);
    ceu_dir::expect_reg(env, ceu_dir::creg(2, `CEU_REG_C_CTRL), `CEU_CTX_DRAINING, "context 2 state", 32'h3);
    ceu_dir::command(env, 2, `CEU_CCTRL_ENABLE, 1);
    ceu_dir::command(env, 2, `CEU_CCTRL_KILL, 1);
    ceu_dir::command(env, 2, `CEU_CCTRL_DISABLE, 1);
    ceu_dir::wr(env, ceu_dir::creg(2, `CEU_REG_C_SLM_BASE), 32'h8000, 1);
    ceu_dir::wait_state(env, 2, `CEU_CTX_HALTED);
    ceu_dir::check(ceu_dir_obs::fills_open[2] == 0, "context 2 halted with a fill outstanding");
    env.ifetch.min_latency = 1;
    env.ifetch.max_latency = 20;

    ceu_dir::note("IRQ_STATUS write-one-to-clear and the irq output");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 32'h40, "kill-done of context 2");
    ceu_dir::idle(env, 2);
    ceu_dir::check(ceu_dir_obs::irq == 0, "irq high with IRQ_ENABLE clear");
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 32'h40);
    ceu_dir::idle(env, 2);
    ceu_dir::check(ceu_dir_obs::irq == 1, "irq low with kill-done pending and enabled");
    ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'hBF);
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 32'h40, "IRQ_STATUS after clearing other bits");
    ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'h40);
    ceu_dir::idle(env, 2);
    ceu_dir::check(ceu_dir_obs::irq == 0, "irq high after the clear");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 0, "IRQ_STATUS after the clear");
    ceu_dir::enable(env, 3);
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 32'h08);
    ceu_dir::send(env, ceu_dir::packet(env, 3, illegal.base, 16'hFFFF, 1, 2));
    ceu_dir::finish_all(env);
    ceu_dir::wait_state(env, 3, `CEU_CTX_HALTED);
    ceu_dir::expect_reg(env, ceu_dir::creg(3, `CEU_REG_C_FCAUSE), 32'h8000_0000 | `CEU_FAULT_ILLEGAL,
                        "C_FCAUSE of the illegal instruction", 32'h8000_00FF);
    ceu_dir::expect_reg(env, ceu_dir::creg(3, `CEU_REG_C_FPC), illegal.base + 16, "C_FPC of the illegal instruction");
    ceu_dir::expect_reg(env, `CEU_REG_IRQ_STATUS, 32'h88, "fault and kill-done of context 3");
    ceu_dir::check(env.scoreboard.faults == 1, $sformatf("%0d faults retired, expected the one illegal instruction",
                                                         env.scoreboard.faults));
    env.scoreboard.expected_faults = 1;
    ceu_dir::check(ceu_dir_obs::irq == 1, "irq low with the fault enabled");
    ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'h08);
    ceu_dir::idle(env, 2);
    ceu_dir::check(ceu_dir_obs::irq == 0, "irq high with only kill-done pending, not enabled");
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 0);
    ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'hFF);

    ceu_dir::note("counters over traffic with MODE, weight and quota writes in flight");
    ceu_dir::wr(env, `CEU_REG_PERF_CLEAR, 1);
    first_event = ceu_dir::events.size();
    busy_start = ceu_obs::busy;
    foreach (ok_beats[c]) ok_beats[c] = ceu_dir::count_done(c, `CEU_DONE_OK);
    ceu_dir::mode_since.push_back(ceu_dir::now());
    ceu_dir::mode_value.push_back(`CEU_MODE_SCC);
    ceu_dir::mode_per_instruction = 1;
    long_warp = ceu_dir_ctx::spin_packet(env, spin, 0, 1, 1500);
    ceu_dir::send(env, long_warp);
    while (ceu_dir::launch_cycle(long_warp.tag) < 0) ceu_dir::idle(env, 1);
    ceu_dir::command(env, 0, `CEU_CCTRL_DISABLE, 1);
    ceu_dir::check(!env.scoreboard.by_tag[long_warp.tag].done_seen, "the long warp ended too soon");
    fork
      begin
        for (int w = 0; w < 10; w++) begin
          ceu_dir::send(env, ceu_dir::packet(env, w % 2, mixed.base, 16'(ceu_rand::next()), 4, 8));
          ceu_dir::send(env, ceu_dir_ctx::spin_packet(env, spin, w % 2, 1, 20, 16'(ceu_rand::next())));
        end
        ceu_dir::send(env, ceu_dir_ctx::spin_packet(env, spin, 3, 1, 1));
        ceu_dir::send(env, ceu_dir_ctx::spin_packet(env, spin, 3, 1, 1));
      end
      begin
        logic [1:0] modes[3] = '{`CEU_MODE_OFF, `CEU_MODE_BCC, `CEU_MODE_SCC};
        for (int k = 0; k < 18; k++) begin
          ceu_dir::idle(env, 97);
          ceu_dir::set_mode(env, modes[k%3]);
          ceu_dir::wr(env, ceu_dir::creg(k % 2, `CEU_REG_C_WEIGHT), 1 + k % 5);
          ceu_dir::expect_reg(env, ceu_dir::creg(k % 2, `CEU_REG_C_WEIGHT), 1 + k % 5, "C_WEIGHT");
          ceu_dir::wr(env, ceu_dir::creg(k % 2, `CEU_REG_C_QUOTA), 32'h0100_0010 - k % 3);
        end
        ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_QUOTA), 32'h0100_0010);
        ceu_dir::wr(env, ceu_dir::creg(1, `CEU_REG_C_QUOTA), 32'h0100_0010);
      end
      begin
        logic [31:0] a;
        logic [31:0] b;
        longint unsigned at_a;
        for (int k = 0; k < 20; k++) begin
          ceu_dir::idle(env, 61);
          ceu_dir::apb_lock.get();
          env.apb.read(`CEU_REG_CYCLES, a);
          at_a = ceu_dir::now();
          env.apb.read(`CEU_REG_CYCLES, b);
          ceu_dir::check(b - a == ceu_dir::now() - at_a, $sformatf(
                         "CYCLES advanced by %0d over %0d cycles", b - a, ceu_dir::now() - at_a));
          ceu_dir::apb_lock.put();
        end
      end
    join
    ceu_dir::finish_all(env);
    ceu_dir::mode_per_instruction = 0;
    ceu_dir::idle(env, 50);
    counts = '{0, 0, 0, 0};
    ctx_counts = '{0, 0, 0, 0};
    for (int i = first_event; i < ceu_dir::events.size(); i++) begin
      ceu_retire_t ev = ceu_dir::events[i].ev;
      if (ev.port == `CEU_RET_DISPATCH) continue;
      ctx_counts[ev.ctx]++;
      case (ev.port)
        `CEU_RET_FPU_WB, `CEU_RET_FPU_ISS: counts[0]++;
        `CEU_RET_INT_WB, `CEU_RET_INT_ISS: counts[1]++;
        `CEU_RET_LSU_WB, `CEU_RET_LSU_ISS: counts[2]++;
        default: counts[3]++;
      endcase
    end
    ceu_dir::expect_reg(env, `CEU_REG_ISSUED_FPU, counts[0], "ISSUED_FPU");
    ceu_dir::expect_reg(env, `CEU_REG_ISSUED_INT, counts[1], "ISSUED_INT");
    ceu_dir::expect_reg(env, `CEU_REG_ISSUED_LSU, counts[2], "ISSUED_LSU");
    ceu_dir::expect_reg(env, `CEU_REG_ISSUED_CTRL, counts[3], "ISSUED_CTRL");
    ceu_dir::expect_reg(env, `CEU_REG_FPU_BUSY, ceu_obs::busy[0] - busy_start[0], "FPU_BUSY");
    ceu_dir::expect_reg(env, `CEU_REG_INT_BUSY, ceu_obs::busy[1] - busy_start[1], "INT_BUSY");
    for (int c = 0; c < 4; c++) begin
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_ISSUED), ctx_counts[c], $sformatf("C_ISSUED of context %0d", c));
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_RETIRED),
                          ceu_dir::count_done(c, `CEU_DONE_OK) - ok_beats[c], $sformatf("C_RETIRED of context %0d", c));
    end
    ceu_dir::expect_reg(env, ceu_dir::creg(3, `CEU_REG_C_DROPPED), 2, "C_DROPPED of the halted context 3");
    ceu_dir::check(ceu_dir::count_done(3, `CEU_DONE_DROPPED) == 2, "DROPPED beats of context 3");
    ceu_dir::expected_drops = 2;
  endtask

endclass
