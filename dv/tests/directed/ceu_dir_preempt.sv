// Preemption steps of the directed tests

class ceu_dir_pre;

  static ceu_preempt agent;
  // Tags of the warps a test sent, per context
  static int unsigned tags_of[4][$];
  static longint unsigned preempt_at[4];
  static longint unsigned resume_at[4];

  static function logic [31:0] image_base(int ctx);
    return agent.save_base[ctx];
  endfunction

  // Spare area for moved or edited images
  static function logic [31:0] scratch_base(int ctx);
    return 32'h0200_0000 + 32'h0004_0000 * ctx;
  endfunction

  static function int image_bytes(int warps, int blocks);
    return 64 + 128 * warps + 512 * blocks;
  endfunction

  static function string state_name(logic [2:0] state);
    case (state)
      `CEU_PST_DISABLED: return "DISABLED";
      `CEU_PST_ENABLED: return "ENABLED";
      `CEU_PST_DRAINING: return "DRAINING";
      `CEU_PST_HALTED: return "HALTED";
      `CEU_PST_PREEMPTING: return "PREEMPTING";
      `CEU_PST_PREEMPTED: return "PREEMPTED";
      `CEU_PST_RESUMING: return "RESUMING";
      default: return $sformatf("state %0d", state);
    endcase
  endfunction

  // Stop the test at once when a step that the rest depends on did not happen
  static task require(ceu_env env, bit ok, string what);
    if (ok) return;
    ceu_obs::error($sformatf("%s: %s, so the test stops here", ceu_dir::test_name, what));
    ceu_dir::final_checks(env);
    env.report(ceu_dir::test_name);
    $fatal(1, "%s stopped: %s", ceu_dir::test_name, what);
  endtask

  // Reset, agents, watchdog, two contexts and their save areas
  static task begin_test(ceu_env env, longint unsigned limit, int contexts = 2);
    ceu_dir::start(env);
    ceu_dir::watchdog(env, limit);
    env.watchdog_cycles = 60000;
    agent = new(env);
    foreach (tags_of[c]) tags_of[c] = {};
    for (int c = 0; c < contexts; c++) ceu_dir::enable(env, c);
    ceu_dir::apb_lock.get();
    agent.setup_bases();
    ceu_dir::apb_lock.put();
    for (int c = 0; c < contexts; c++)
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_SAVE_BASE), image_base(c),
                          $sformatf("C_SAVE_BASE of context %0d", c));
  endtask

  static task send(ceu_env env, ceu_warp_packet p);
    tags_of[p.ctx].push_back(p.tag);
    ceu_dir::send(env, p);
  endtask

  // ------------------------------------------------------------------
  // States and commands
  // ------------------------------------------------------------------
  static task read_state(ceu_env env, int ctx, output logic [2:0] state);
    logic [31:0] value;
    ceu_dir::rd(env, `CEU_REG_CTX_STATE, value);
    state = value[4*ctx+:3];
  endtask

  static task expect_state(ceu_env env, int ctx, logic [2:0] want, string what);
    logic [2:0] state;
    read_state(env, ctx, state);
    ceu_dir::check(state == want, $sformatf("%s: context %0d is %s, expected %s", what, ctx,
                                            state_name(state), state_name(want)));
  endtask

  // Poll CTX_STATE until the context reads the state, within a number of cycles
  static task wait_state(ceu_env env, int ctx, logic [2:0] want, longint unsigned cycles,
                         output bit reached);
    longint unsigned deadline = ceu_dir::now() + cycles;
    logic [2:0] state;
    do begin
      read_state(env, ctx, state);
      if (state != want) ceu_dir::idle(env, 4);
    end while (state != want && ceu_dir::now() < deadline);
    reached = state == want;
    if (!reached)
      ceu_obs::error($sformatf("context %0d still %s after %0d cycles, expected %s", ctx,
                               state_name(state), cycles, state_name(want)));
  endtask

  static task command(ceu_env env, int ctx, int bit_index, output bit slverr);
    ceu_dir::wr_strb(env, ceu_dir::creg(ctx, `CEU_REG_C_CTRL), 32'd1 << bit_index, 4'hF, slverr);
  endtask

  static function string command_name(int bit_index);
    case (bit_index)
      `CEU_CCTRL_ENABLE: return "ENABLE";
      `CEU_CCTRL_KILL: return "KILL";
      `CEU_CCTRL_INVAL: return "INVAL";
      `CEU_CCTRL_DISABLE: return "DISABLE";
      `CEU_CCTRL_PREEMPT: return "PREEMPT";
      default: return "RESUME";
    endcase
  endfunction

  // PREEMPT through the agent, which tells the scoreboard that a save begins
  static task preempt(ceu_env env, int ctx);
    preempt_at[ctx] = ceu_dir::now();
    ceu_dir::apb_lock.get();
    agent.preempt(ctx);
    ceu_dir::apb_lock.put();
  endtask

  static task resume(ceu_env env, int ctx);
    resume_at[ctx] = ceu_dir::now();
    ceu_dir::apb_lock.get();
    agent.resume(ctx);
    ceu_dir::apb_lock.put();
  endtask

  static task kill(ceu_env env, int ctx);
    bit slverr;
    env.scoreboard.killed[ctx] = 1;
    env.scoreboard.draining[ctx] = 1;
    command(env, ctx, `CEU_CCTRL_KILL, slverr);
    ceu_dir::check(!slverr, $sformatf("KILL of context %0d refused", ctx));
    ceu_dir::note($sformatf("KILL of context %0d", ctx));
  endtask

  // Saved warps of a killed or faulted context get no further beat
  static function void abandon(ceu_env env, int ctx);
    env.scoreboard.abandon_saved(ctx);
    env.scoreboard.end_save(ctx);
  endfunction

  // Preempt and wait for PREEMPTED; the agent checks the beats, the image against the model,
  // C_SAVE_SIZE and preempt-done, and the size is checked here once more from the counts the
  // test dispatched
  static task save(ceu_env env, int ctx, int warps, int blocks, longint unsigned cycles = 200000);
    bit reached;
    preempt(env, ctx);
    ceu_dir::apb_lock.get();
    agent.wait_preempted(ctx, reached, cycles);
    ceu_dir::apb_lock.put();
    require(env, reached, $sformatf("context %0d never became PREEMPTED", ctx));
    ceu_dir::note($sformatf("context %0d PREEMPTED %0d cycles after the command", ctx,
                            ceu_dir::now() - preempt_at[ctx]));
    expect_size(env, ctx, warps, blocks);
  endtask

  static task expect_size(ceu_env env, int ctx, int warps, int blocks);
    ceu_dir::expect_reg(env, ceu_dir::creg(ctx, `CEU_REG_C_SAVE_SIZE), image_bytes(warps, blocks),
                        $sformatf("C_SAVE_SIZE of context %0d with %0d warps and %0d blocks", ctx,
                                  warps, blocks));
  endtask

  // Resume and wait for ENABLED
  static task restore(ceu_env env, int ctx, longint unsigned cycles = 200000);
    bit reached;
    resume(env, ctx);
    wait_resumed(env, ctx, cycles);
  endtask

  static task wait_resumed(ceu_env env, int ctx, longint unsigned cycles = 200000);
    bit reached;
    ceu_dir::apb_lock.get();
    agent.wait_resumed(ctx, reached, cycles);
    ceu_dir::apb_lock.put();
    require(env, reached, $sformatf("context %0d never became ENABLED after RESUME", ctx));
    ceu_dir::note($sformatf("context %0d ENABLED %0d cycles after RESUME", ctx,
                            ceu_dir::now() - resume_at[ctx]));
  endtask

  // A write that must be refused and leave the register and every context state as they were
  static task refused_write(ceu_env env, logic [11:0] addr, logic [31:0] data, string what);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] states_before;
    logic [31:0] states_after;
    bit slverr;
    ceu_dir::rd(env, addr, old_value);
    ceu_dir::rd(env, `CEU_REG_CTX_STATE, states_before);
    ceu_dir::wr_strb(env, addr, data, 4'hF, slverr);
    ceu_dir::rd(env, addr, new_value);
    ceu_dir::rd(env, `CEU_REG_CTX_STATE, states_after);
    ceu_dir::check(slverr, $sformatf("%s: write %h = %h ended without PSLVERR", what, addr, data));
    ceu_dir::check(new_value == old_value, $sformatf(
                   "%s: refused write changed %h from %h to %h", what, addr, old_value, new_value));
    ceu_dir::check(states_after == states_before, $sformatf(
                   "%s: CTX_STATE %h became %h", what, states_before, states_after));
  endtask

  static task refused_command(ceu_env env, int ctx, int bit_index, string what);
    refused_write(env, ceu_dir::creg(ctx, `CEU_REG_C_CTRL), 32'd1 << bit_index, $sformatf(
                  "%s %s", command_name(bit_index), what));
  endtask

  // Every command and window write that the three preemption states refuse
  static task refused_in_state(ceu_env env, int ctx, string where);
    logic [31:0] window;
    refused_command(env, ctx, `CEU_CCTRL_ENABLE, where);
    refused_command(env, ctx, `CEU_CCTRL_DISABLE, where);
    ceu_dir::rd(env, ceu_dir::creg(ctx, `CEU_REG_C_SLM_BASE), window);
    refused_write(env, ceu_dir::creg(ctx, `CEU_REG_C_SLM_BASE), window + 32'h80,
                  $sformatf("C_SLM_BASE %s", where));
    ceu_dir::rd(env, ceu_dir::creg(ctx, `CEU_REG_C_SLM_LIMIT), window);
    refused_write(env, ceu_dir::creg(ctx, `CEU_REG_C_SLM_LIMIT), window + 32'h80,
                  $sformatf("C_SLM_LIMIT %s", where));
    refused_write(env, ceu_dir::creg(ctx, `CEU_REG_C_SAVE_SIZE), 32'h40, $sformatf(
                  "C_SAVE_SIZE %s", where));
    refused_command(env, ctx, `CEU_CCTRL_PREEMPT, where);
  endtask

  // ------------------------------------------------------------------
  // Bookkeeping
  // ------------------------------------------------------------------
  static function int count_final(int ctx, logic [1:0] status, longint unsigned since = 0);
    int count = 0;
    foreach (ceu_dir::dones[i])
    if (ceu_dir::dones[i].cycle >= since && ceu_dir::dones[i].beat[`CEU_DONE_CTX] == ctx &&
        !ceu_dir::dones[i].beat[`CEU_DONE_PREEMPTED] &&
        ceu_dir::dones[i].beat[`CEU_DONE_STATUS] == status)
      count++;
    return count;
  endfunction

  static function int count_preempted(int ctx, longint unsigned since = 0);
    int count = 0;
    foreach (ceu_dir::dones[i])
    if (ceu_dir::dones[i].cycle >= since && ceu_dir::dones[i].beat[`CEU_DONE_CTX] == ctx &&
        ceu_dir::dones[i].beat[`CEU_DONE_PREEMPTED])
      count++;
    return count;
  endfunction

  static function int beats_since(int ctx, longint unsigned since);
    return count_preempted(ctx, since) + count_final(ctx, `CEU_DONE_OK, since) +
        count_final(ctx, `CEU_DONE_FAULTED, since) + count_final(ctx, `CEU_DONE_KILLED, since) +
        count_final(ctx, `CEU_DONE_DROPPED, since);
  endfunction

  // Kill-done bit, HALTED, and the headroom back at the quota once the context holds nothing
  static task expect_halted(ceu_env env, int ctx, string what, longint unsigned cycles = 100000);
    bit reached;
    logic [31:0] value;
    wait_state(env, ctx, `CEU_PST_HALTED, cycles, reached);
    ceu_dir::check(reached, $sformatf("%s: context %0d did not halt", what, ctx));
    ceu_dir::rd(env, `CEU_REG_IRQ_STATUS, value);
    ceu_dir::check(value[4+ctx], $sformatf("%s: IRQ_STATUS %h has no kill-done bit for context %0d",
                                           what, value, ctx));
    ceu_dir::check(!value[`CEU_IRQ_PREEMPT_DONE+ctx], $sformatf(
                   "%s: IRQ_STATUS %h has a preempt-done bit for context %0d", what, value, ctx));
    ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, (32'h11 << ctx) | (32'd1 << (`CEU_IRQ_PREEMPT_DONE + ctx)));
    ceu_dir::idle(env, 4);
  endtask

  // A context that holds nothing has the headroom of an idle context with the same quota
  static task expect_holds_nothing(ceu_env env, int ctx, int idle_ctx, string what);
    ceu_dir::idle(env, 2);
    ceu_dir::check(ceu_dir_obs::headroom_warps[ctx] == ceu_dir_obs::headroom_warps[idle_ctx] &&
                     ceu_dir_obs::headroom_blocks[ctx] == ceu_dir_obs::headroom_blocks[idle_ctx],
                   $sformatf(
                   "%s: context %0d headroom %0d warps %0d blocks, idle context %0d %0d and %0d",
                   what, ctx, ceu_dir_obs::headroom_warps[ctx], ceu_dir_obs::headroom_blocks[ctx],
                   idle_ctx, ceu_dir_obs::headroom_warps[idle_ctx],
                   ceu_dir_obs::headroom_blocks[idle_ctx]));
  endtask

  static task expect_fault(ceu_env env, int ctx, logic [7:0] code, logic [31:0] addr, string what);
    logic [31:0] value;
    ceu_dir::rd(env, ceu_dir::creg(ctx, `CEU_REG_C_FCAUSE), value);
    ceu_dir::check(value[31] && value[7:0] == code, $sformatf(
                   "%s: C_FCAUSE %h, expected code %0d", what, value, code));
    ceu_dir::expect_reg(env, ceu_dir::creg(ctx, `CEU_REG_C_FADDR), addr, $sformatf(
                        "%s: C_FADDR", what));
  endtask

  // Headroom of one context from the outputs, against the quota less what it uses
  static task expect_headroom(ceu_env env, int ctx, int warps, int blocks, string what);
    logic [31:0] value;
    ceu_dir::idle(env, 2);
    ceu_dir::check(ceu_dir_obs::headroom_warps[ctx] == warps &&
                     ceu_dir_obs::headroom_blocks[ctx] == blocks, $sformatf(
                   "%s: context %0d headroom outputs %0d warps %0d blocks, expected %0d and %0d",
                   what, ctx, ceu_dir_obs::headroom_warps[ctx], ceu_dir_obs::headroom_blocks[ctx],
                   warps, blocks));
    ceu_dir::rd(env, ceu_dir::creg(ctx, `CEU_REG_C_HEADROOM), value);
    ceu_dir::check(value[4:0] == warps && value[24:16] == blocks, $sformatf(
                   "%s: context %0d C_HEADROOM %h, expected %0d warps %0d blocks", what, ctx,
                   value, warps, blocks));
  endtask

  // ------------------------------------------------------------------
  // Memory of the save area
  // ------------------------------------------------------------------
  static function bit image_write_seen(ceu_env env, int ctx, logic [31:0] from = 0);
    logic [31:0] base = image_base(ctx);
    foreach (env.mem.log[i])
    if (env.mem.log[i].write && env.mem.log[i].addr >= base + from &&
        env.mem.log[i].addr < base + 32'h0003_0000)
      return 1;
    return 0;
  endfunction

  static function bit image_read_seen(ceu_env env, logic [31:0] base, logic [31:0] from);
    foreach (env.mem.log[i])
    if (!env.mem.log[i].write && env.mem.log[i].addr >= base + from &&
        env.mem.log[i].addr < base + 32'h0003_0000)
      return 1;
    return 0;
  endfunction

  static function logic [7:0] peek_byte(ceu_env env, logic [31:0] addr);
    return env.mem.read_byte(addr);
  endfunction

  static function void poke_byte(ceu_env env, logic [31:0] addr, logic [7:0] value);
    logic [31:0] word = env.mem.read_word({addr[31:2], 2'b00});
    word[8*addr[1:0]+:8] = value;
    env.mem.write_word({addr[31:2], 2'b00}, word);
  endfunction

  static function void copy_image(ceu_env env, logic [31:0] from, logic [31:0] to, int bytes);
    for (int i = 0; i < bytes; i += 4) env.mem.write_word(to + i, env.mem.read_word(from + i));
  endfunction

  // Error responses on one line of the save area
  static function void error_line(ceu_env env, logic [31:0] line, int phases);
    ceu_mem_region_t region;
    region.lo = line;
    region.hi = line + 63;
    region.kind = CEU_MEM_SLVERR;
    region.phases = phases;
    region.fails = 0;
    env.mem.regions.push_back(region);
  endfunction

  // Spinning warps: one per packet, a workgroup of `warps`
  static task spinners(ceu_env env, ceu_prog prog, int ctx, int warps, int blocks, int iterations,
                       int first_only = 0);
    for (int w = 0; w < warps; w++) begin
      if (first_only > 0 && w >= first_only) break;
      send(env, ceu_dir_ctx::spin_packet(env, prog, ctx, blocks, iterations, 16'hFFFF, warps,
                                         w == 0));
    end
  endtask

  // Rest of a workgroup held back by the front end
  static task rest_of_group(ceu_env env, ceu_prog prog, int ctx, int warps, int blocks,
                            int iterations, int sent);
    for (int w = sent; w < warps; w++)
      send(env, ceu_dir_ctx::spin_packet(env, prog, ctx, blocks, iterations, 16'hFFFF, warps, 0));
  endtask

  static task wait_launches(ceu_env env, int ctx, int count, longint unsigned cycles = 20000);
    longint unsigned deadline = ceu_dir::now() + cycles;
    int seen;
    do begin
      seen = 0;
      foreach (tags_of[ctx][i]) if (ceu_dir::launch_cycle(tags_of[ctx][i]) >= 0) seen++;
      if (seen < count) ceu_dir::idle(env, 4);
    end while (seen < count && ceu_dir::now() < deadline);
    require(env, seen >= count, $sformatf("only %0d of %0d warps of context %0d launched", seen,
                                          count, ctx));
  endtask

  // End of a test: every packet has its beat, and no tag is left in use
  static task finish(ceu_env env);
    ceu_dir::finish_all(env);
    for (int c = 0; c < `CEU_CONTEXTS; c++)
      ceu_done_pkg::ceu_done_state::expect_idle(c, ceu_dir::test_name);
  endtask
endclass

// Register and command checks of the preemption states
class ceu_dir_preempt;

  // ------------------------------------------------------------------
  // preempt-refused
  // ------------------------------------------------------------------
  static task refused(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    logic [31:0] first_base;
    logic [31:0] value;
    bit slverr;
    bit reached;

    ceu_dir_pre::begin_test(env, 800_000, 2);

    ceu_dir::note("ENABLED with no warp: an unaligned save base, a save size write, a RESUME");
    ceu_dir_pre::refused_write(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_BASE),
                               ceu_dir_pre::image_base(0) + 32'h20, "unaligned C_SAVE_BASE");
    ceu_dir_pre::refused_write(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_BASE),
                               ceu_dir_pre::image_base(0) + 32'h1, "C_SAVE_BASE with bit 0 set");
    ceu_dir_pre::refused_write(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_SIZE), 32'h40,
                               "C_SAVE_SIZE write in ENABLED");
    ceu_dir_pre::refused_command(env, 0, `CEU_CCTRL_RESUME, "in ENABLED");

    ceu_dir::note("DISABLED: PREEMPT and RESUME");
    ceu_dir_pre::refused_command(env, 2, `CEU_CCTRL_PREEMPT, "in DISABLED");
    ceu_dir_pre::refused_command(env, 2, `CEU_CCTRL_RESUME, "in DISABLED");

    ceu_dir::note("a PREEMPT while the ENABLE of context 2 zeroes a 64 KiB window");
    ceu_dir::wr(env, ceu_dir::creg(2, `CEU_REG_C_SLM_LIMIT), 32'h0001_0000);
    ceu_dir::wr(env, ceu_dir::creg(2, `CEU_REG_C_SLM_BASE), 32'h0000_0000);
    ceu_dir::command(env, 2, `CEU_CCTRL_ENABLE);
    ceu_dir_pre::command(env, 2, `CEU_CCTRL_PREEMPT, slverr);
    ceu_dir::check(slverr, "PREEMPT in the cycle after an ENABLE of a 64 KiB window was accepted");
    ceu_dir::rd(env, ceu_dir::creg(2, `CEU_REG_C_CTRL), value);
    ceu_dir::check(value[4] && value[2:0] == `CEU_PST_DISABLED, $sformatf(
                   "C_CTRL of context 2 %h during its ENABLE, expected busy and DISABLED", value));
    ceu_dir_pre::wait_state(env, 2, `CEU_PST_ENABLED, 5000, reached);

    ceu_dir::note("a PREEMPT in the cycle after an INVAL of the same context");
    ceu_dir::command(env, 2, `CEU_CCTRL_INVAL);
    ceu_dir_pre::command(env, 2, `CEU_CCTRL_PREEMPT, slverr);
    ceu_dir::check(slverr, "PREEMPT in the cycle after an INVAL was accepted");
    ceu_dir_pre::expect_state(env, 2, `CEU_PST_ENABLED, "after the refused PREEMPT");
    ceu_dir::command(env, 2, `CEU_CCTRL_INVAL);
    ceu_dir::rd(env, ceu_dir::creg(2, `CEU_REG_C_CTRL), value);
    ceu_dir::check(value[4], $sformatf("C_CTRL %h in the cycle after an INVAL shows no busy bit",
                                       value));

    ceu_dir::note("PREEMPTING held by an open workgroup of context 0");
    ceu_dir_pre::spinners(env, spin, 0, 2, 2, 30000, 1);
    ceu_dir_pre::wait_launches(env, 0, 1);
    ceu_dir_pre::preempt(env, 0);
    ceu_dir_pre::expect_state(env, 0, `CEU_PST_PREEMPTING, "PREEMPT with a workgroup open");
    ceu_dir_pre::refused_in_state(env, 0, "in PREEMPTING");
    ceu_dir_pre::refused_command(env, 0, `CEU_CCTRL_RESUME, "in PREEMPTING");
    ceu_dir_pre::refused_write(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_BASE),
                               ceu_dir_pre::scratch_base(0), "aligned C_SAVE_BASE in PREEMPTING");
    ceu_dir::command(env, 0, `CEU_CCTRL_INVAL);
    ceu_dir::idle(env, 300);
    ceu_dir_pre::expect_state(env, 0, `CEU_PST_PREEMPTING, "300 cycles with the workgroup open");
    ceu_dir::check(ceu_dir_pre::count_preempted(0) == 0, "a warp was saved with its workgroup open");

    ceu_dir::note("the last packet closes the workgroup, and the save completes");
    ceu_dir_pre::rest_of_group(env, spin, 0, 2, 2, 30000, 1);
    ceu_dir_pre::wait_state(env, 0, `CEU_PST_PREEMPTED, 100000, reached);
    ceu_dir_pre::require(env, reached, "context 0 never became PREEMPTED");
    ceu_dir::rd(env, `CEU_REG_IRQ_STATUS, value);
    ceu_dir::check(value[`CEU_IRQ_PREEMPT_DONE], $sformatf("IRQ_STATUS %h without preempt-done", value));
    ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'd1 << `CEU_IRQ_PREEMPT_DONE);
    ceu_dir_pre::expect_size(env, 0, 2, 4);
    ceu_dir::check(ceu_dir_pre::count_preempted(0) == 2, $sformatf(
                   "%0d PREEMPTED beats for the two saved warps", ceu_dir_pre::count_preempted(0)));
    ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_OK) == 0,
                   "a saved warp gave a final beat");
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_RETIRED), 0,
                        "C_RETIRED counts no PREEMPTED beat");
    ceu_dir_pre::expect_headroom(env, 0, 16, 256, "PREEMPTED holds nothing");

    ceu_dir::note("PREEMPTED: every refused write, and an INVAL that holds a RESUME off");
    ceu_dir_pre::refused_in_state(env, 0, "in PREEMPTED");
    ceu_dir_pre::refused_write(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_BASE),
                               ceu_dir_pre::scratch_base(0) + 32'h10,
                               "unaligned C_SAVE_BASE in PREEMPTED");
    ceu_dir::command(env, 0, `CEU_CCTRL_INVAL);
    ceu_dir_pre::command(env, 0, `CEU_CCTRL_RESUME, slverr);
    ceu_dir::check(slverr, "RESUME in the cycle after an INVAL was accepted");
    ceu_dir_pre::expect_state(env, 0, `CEU_PST_PREEMPTED, "after the refused RESUME");

    ceu_dir::note("an aligned C_SAVE_BASE write in PREEMPTED moves the image");
    first_base = ceu_dir_pre::image_base(0);
    ceu_dir::apb_lock.get();
    ceu_dir_pre::agent.move_image(0, ceu_dir_pre::scratch_base(0));
    ceu_dir::apb_lock.put();
    for (int i = 0; i < ceu_dir_pre::image_bytes(2, 4); i += 4)
      env.mem.write_word(first_base + i, 32'hDEAD_0000 | i);
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_BASE), ceu_dir_pre::scratch_base(0),
                        "C_SAVE_BASE written in PREEMPTED");

    ceu_dir::note("RESUMING that waits while context 1 holds every slot");
    ceu_dir_pre::spinners(env, spin, 1, 16, 1, 6000);
    ceu_dir_pre::wait_launches(env, 1, 16);
    ceu_dir_pre::resume(env, 0);
    ceu_dir::idle(env, 100);
    ceu_dir_pre::expect_state(env, 0, `CEU_PST_RESUMING, "RESUME with no slot free");
    ceu_dir_pre::refused_in_state(env, 0, "in RESUMING");
    ceu_dir_pre::refused_command(env, 0, `CEU_CCTRL_RESUME, "in RESUMING");
    ceu_dir_pre::refused_write(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_BASE), first_base,
                               "aligned C_SAVE_BASE in RESUMING");
    ceu_dir::check(ceu_dir_pre::image_read_seen(env, ceu_dir_pre::scratch_base(0), 0),
                   "the resume read nothing from the moved image");
    ceu_dir::check(!ceu_dir_pre::image_read_seen(env, first_base, 0),
                   "the resume read the image's old place");

    ceu_dir::note("context 1 ends, and the resume completes");
    ceu_dir_pre::wait_resumed(env, 0, 200000);
    ceu_dir::check(ceu_dir_pre::count_final(1, `CEU_DONE_OK) >= 2, $sformatf(
                   "context 1 had %0d OK beats when context 0 became ENABLED, and the resume needs two slots",
                   ceu_dir_pre::count_final(1, `CEU_DONE_OK)));

    ceu_dir::note("DRAINING and HALTED refuse PREEMPT and RESUME");
    ceu_dir_pre::spinners(env, spin, 1, 4, 1, 20000);
    ceu_dir_pre::wait_launches(env, 1, 20);
    ceu_dir_pre::kill(env, 1);
    ceu_dir_pre::command(env, 1, `CEU_CCTRL_PREEMPT, slverr);
    ceu_dir::check(slverr, "PREEMPT just after a KILL was accepted");
    ceu_dir_pre::expect_halted(env, 1, "KILL of context 1");
    ceu_dir_pre::refused_command(env, 1, `CEU_CCTRL_PREEMPT, "in HALTED");
    ceu_dir_pre::refused_command(env, 1, `CEU_CCTRL_RESUME, "in HALTED");

    ceu_dir_pre::finish(env);
    ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_OK) == 2, $sformatf(
                   "%0d OK beats of context 0, expected its two resumed warps",
                   ceu_dir_pre::count_final(0, `CEU_DONE_OK)));
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_RETIRED), 2, "C_RETIRED of context 0");
  endtask

  // ------------------------------------------------------------------
  // preempt-kill-*: KILL in each step of a save and a restore
  // ------------------------------------------------------------------
  static function ceu_prog load_program(ceu_env env);
    ceu_prog prog = env.new_program();
    void'(prog.add(ceu_prog::ld(4, 2, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 5, 4, 1)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 6, 5, 1)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task kill_step(ceu_env env, string step);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    ceu_prog loads = load_program(env);
    longint unsigned killed_at;
    int victims = 3;
    int launched;
    logic [31:0] value;
    bit reached;

    ceu_dir_pre::begin_test(env, 900_000, 2);

    ceu_dir::note("context 1 runs beside the victim and must end normally");
    ceu_dir_pre::spinners(env, spin, 1, 2, 1, 5000);

    case (step)
      "stop": begin
        ceu_dir::note("KILL while the context stops, its workgroup held open");
        ceu_dir_pre::spinners(env, spin, 0, victims, 2, 40000, 1);
        ceu_dir_pre::wait_launches(env, 0, 1);
        ceu_dir_pre::preempt(env, 0);
        ceu_dir::idle(env, 200);
        ceu_dir_pre::expect_state(env, 0, `CEU_PST_PREEMPTING, "workgroup open");
      end
      "quiesce": begin
        ceu_dir::note("KILL while the context quiesces, its loads outstanding");
        env.mem.fixed_latency = 4000;
        for (int w = 0; w < victims; w++) begin
          ceu_warp_packet p = ceu_dir::packet(env, 0, loads.base, 16'hFFFF, 1, 3, victims, w == 0);
          foreach (p.payload[2][c]) begin
            p.payload[2][c] = 32'h0080_0000 + 64 * w + 4 * c;
            env.preload(p.payload[2][c], 32'h1000 * w + c);
          end
          ceu_dir_pre::send(env, p);
        end
        ceu_dir_pre::wait_launches(env, 0, victims);
        ceu_dir::idle(env, 300);
        ceu_dir_pre::preempt(env, 0);
        ceu_dir::idle(env, 200);
        ceu_dir_pre::expect_state(env, 0, `CEU_PST_PREEMPTING, "loads outstanding");
        ceu_dir::check(!ceu_dir_pre::image_write_seen(env, 0), "image written before the loads returned");
      end
      "write": begin
        ceu_dir::note("KILL while the image is written, with slow write responses");
        ceu_dir_pre::spinners(env, spin, 0, victims, 2, 40000);
        ceu_dir_pre::wait_launches(env, 0, victims);
        env.mem.write_latency_min = 3000;
        env.mem.write_latency_max = 3000;
        ceu_dir_pre::preempt(env, 0);
        while (!ceu_dir_pre::image_write_seen(env, 0) && ceu_dir::now() < ceu_dir_pre::preempt_at[0] + 20000)
          ceu_dir::idle(env, 2);
        ceu_dir_pre::require(env, ceu_dir_pre::image_write_seen(env, 0), "no image write was seen");
        ceu_dir_pre::expect_state(env, 0, `CEU_PST_PREEMPTING, "image writes unanswered");
      end
      "saved": begin
        ceu_dir::note("KILL in PREEMPTED");
        ceu_dir_pre::spinners(env, spin, 0, victims, 2, 40000);
        ceu_dir_pre::wait_launches(env, 0, victims);
        ceu_dir_pre::save(env, 0, victims, 2 * victims);
      end
      "wait": begin
        ceu_dir::note("KILL while the resume waits for room");
        ceu_dir_pre::spinners(env, spin, 0, victims, 2, 40000);
        ceu_dir_pre::wait_launches(env, 0, victims);
        ceu_dir_pre::save(env, 0, victims, 2 * victims);
        ceu_dir_pre::spinners(env, spin, 1, 14, 1, 8000);
        ceu_dir_pre::wait_launches(env, 1, 16);
        ceu_dir_pre::resume(env, 0);
        ceu_dir::idle(env, 200);
        ceu_dir_pre::expect_state(env, 0, `CEU_PST_RESUMING, "no slot free");
      end
      default: begin
        ceu_dir::note("KILL while the records stream in, with slow reads");
        ceu_dir_pre::spinners(env, spin, 0, victims, 2, 40000);
        ceu_dir_pre::wait_launches(env, 0, victims);
        ceu_dir_pre::save(env, 0, victims, 2 * victims);
        env.mem.fixed_latency = 800;
        ceu_dir_pre::resume(env, 0);
        while (!ceu_dir_pre::image_read_seen(env, ceu_dir_pre::image_base(0), 64) &&
               ceu_dir::now() < ceu_dir_pre::resume_at[0] + 20000)
          ceu_dir::idle(env, 2);
        ceu_dir_pre::require(env, ceu_dir_pre::image_read_seen(env, ceu_dir_pre::image_base(0), 64),
                             "no record read was seen");
        ceu_dir_pre::expect_state(env, 0, `CEU_PST_RESUMING, "records in flight");
      end
    endcase

    killed_at = ceu_dir::now();
    ceu_dir_pre::kill(env, 0);
    if (step == "saved") begin
      ceu_dir_pre::expect_state(env, 0, `CEU_PST_HALTED, "KILL in PREEMPTED halts at once");
      ceu_dir::rd(env, `CEU_REG_IRQ_STATUS, value);
      ceu_dir::check(value[4], $sformatf("IRQ_STATUS %h after a KILL in PREEMPTED, expected kill-done",
                                         value));
    end
    if (step == "stop") ceu_dir_pre::rest_of_group(env, spin, 0, victims, 2, 40000, 1);
    ceu_dir_pre::expect_halted(env, 0, $sformatf("KILL in step %s", step));
    env.mem.fixed_latency = 0;
    env.mem.write_latency_min = 2;
    env.mem.write_latency_max = 60;
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_FCAUSE), 32'h8000_0000 | `CEU_FAULT_KILL,
                        "C_FCAUSE after the KILL", 32'h8000_00FF);

    // Beats of the victim: none saved, and each warp at most one final beat
    ceu_dir::idle(env, 400);
    ceu_dir::check(ceu_dir_pre::count_preempted(0, killed_at) == 0, $sformatf(
                   "%0d PREEMPTED beats after the KILL in step %s",
                   ceu_dir_pre::count_preempted(0, killed_at), step));
    case (step)
      "stop": begin
        ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_KILLED) == 1 &&
                         ceu_dir_pre::count_final(0, `CEU_DONE_DROPPED) == victims - 1, $sformatf(
                       "stop: %0d KILLED and %0d DROPPED beats, expected 1 and %0d",
                       ceu_dir_pre::count_final(0, `CEU_DONE_KILLED),
                       ceu_dir_pre::count_final(0, `CEU_DONE_DROPPED), victims - 1));
        ceu_dir::expected_drops = victims - 1;
      end
      "quiesce", "write":
      ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_KILLED) == victims, $sformatf(
                     "%s: %0d KILLED beats, expected %0d", step,
                     ceu_dir_pre::count_final(0, `CEU_DONE_KILLED), victims));
      "saved", "wait":
      ceu_dir::check(ceu_dir_pre::beats_since(0, killed_at) == 0, $sformatf(
                     "%s: %0d beats of the saved warps after the KILL", step,
                     ceu_dir_pre::beats_since(0, killed_at)));
      default: begin
        launched = ceu_dir_pre::count_final(0, `CEU_DONE_KILLED, killed_at);
        ceu_dir::note($sformatf("stream: %0d restored warps had launched and ended KILLED", launched));
        ceu_dir::check(ceu_dir_pre::beats_since(0, killed_at) == launched, $sformatf(
                       "stream: %0d beats after the KILL, of which %0d KILLED",
                       ceu_dir_pre::beats_since(0, killed_at), launched));
      end
    endcase
    ceu_dir_pre::abandon(env, 0);
    ceu_dir_pre::expect_holds_nothing(env, 0, 3, "victim halted");

    // Once context 1 has ended, a reservation left behind would show in the headroom
    while (ceu_dir_pre::count_final(1, `CEU_DONE_OK) < 2 + ((step == "wait") ? 14 : 0) &&
           ceu_dir::now() < killed_at + 400000)
      ceu_dir::idle(env, 20);
    ceu_dir_pre::expect_headroom(env, 0, 16, 256, "victim halted and context 1 ended");

    ceu_dir::note("the saved tags are free again: context 0 runs new warps with them");
    ceu_dir::enable(env, 0);
    foreach (ceu_dir_pre::tags_of[0][i]) begin
      ceu_warp_packet p = ceu_dir_ctx::spin_packet(env, spin, 0, 1, 50);
      p.tag = ceu_dir_pre::tags_of[0][i];
      ceu_dir::send(env, p);
    end

    ceu_dir_pre::finish(env);
    ceu_dir::check(ceu_dir_pre::count_final(1, `CEU_DONE_OK) == 2 + ((step == "wait") ? 14 : 0),
                   $sformatf("context 1 ended %0d warps OK", ceu_dir_pre::count_final(1, `CEU_DONE_OK)));
  endtask

  // ------------------------------------------------------------------
  // preempt-reset-save, preempt-reset-restore
  // ------------------------------------------------------------------
  static task reset_during(ceu_env env, bit during_restore);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    ceu_warp_packet late;
    logic [31:0] stale;

    ceu_dir_pre::begin_test(env, 600_000, 2);
    ceu_dir_pre::spinners(env, spin, 1, 2, 1, 30000);
    ceu_dir_pre::spinners(env, spin, 0, 3, 2, 40000);
    ceu_dir_pre::wait_launches(env, 0, 3);
    if (!during_restore) begin
      ceu_dir::note("reset while the image is written");
      env.mem.write_latency_min = 600;
      env.mem.write_latency_max = 600;
      ceu_dir_pre::preempt(env, 0);
      while (!ceu_dir_pre::image_write_seen(env, 0) && ceu_dir::now() < ceu_dir_pre::preempt_at[0] + 20000)
        ceu_dir::idle(env, 1);
      ceu_dir_pre::require(env, ceu_dir_pre::image_write_seen(env, 0), "no image write was seen");
    end else begin
      ceu_dir::note("reset while the records are read");
      ceu_dir_pre::save(env, 0, 3, 6);
      env.mem.fixed_latency = 600;
      ceu_dir_pre::resume(env, 0);
      while (!ceu_dir_pre::image_read_seen(env, ceu_dir_pre::image_base(0), 64) &&
             ceu_dir::now() < ceu_dir_pre::resume_at[0] + 20000)
        ceu_dir::idle(env, 1);
      ceu_dir_pre::require(env, ceu_dir_pre::image_read_seen(env, ceu_dir_pre::image_base(0), 64),
                           "no record read was seen");
    end
    ceu_dir::idle(env, 20);

    // Drop the agents, hold reset for a few cycles, start again with fresh bookkeeping
    ceu_dir::apb_lock = new(1);
    env.ctl_vif.rst_n <= 0;
    ->ceu_dir::stop_agents;
    #0;
    env.dispatch.idle();
    env.apb.idle();
    env.ifetch.reset();
    env.mem.reset();
    env.done_vif.tready <= 0;
    repeat (4) @(posedge env.ctl_vif.clk);
    env.mem.fixed_latency = 0;
    env.mem.write_latency_min = 2;
    env.mem.write_latency_max = 60;
    env.scoreboard = new(env.ifetch, env.variant_c, env.mem);
    ceu_obs::clear();
    ceu_dir::events = {};
    ceu_dir::dones = {};
    ceu_dir::held = {};
    while (env.done.beats.try_get(stale));
    foreach (ceu_dir_pre::tags_of[c]) ceu_dir_pre::tags_of[c] = {};

    // A header, an APB read and on G a sampler response in the first cycle after reset
    late = ceu_dir::packet(env, 0, spin.base, 16'hFFFF, 1, 1);
    ceu_dir::fill(late, 0, 3);
    ceu_test_lib::leave_reset(env, ceu_dir::test_name, late, ceu_test_lib::APB_READ_AT_RELEASE);
    ceu_dir::agents(env);
    ceu_test_lib::check_after_reset(env, ceu_dir::test_name, late);
    ceu_dir::expected_drops = 1;
    for (int c = 0; c < 2; c++) begin
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_SAVE_BASE), 0, "C_SAVE_BASE after reset");
      ceu_dir::expect_reg(env, ceu_dir::creg(c, `CEU_REG_C_SAVE_SIZE), 0, "C_SAVE_SIZE after reset");
    end
    ceu_dir::check(ceu_done_pkg::ceu_done_state::in_use() <= 1,
                   "the completion monitor kept tags across the reset");

    ceu_dir::note("after reset, a save and a restore of new warps");
    ceu_dir::enable(env, 0);
    ceu_dir_pre::agent = new(env);
    ceu_dir::apb_lock.get();
    ceu_dir_pre::agent.setup_bases();
    ceu_dir::apb_lock.put();
    ceu_dir_pre::spinners(env, spin, 0, 2, 1, 3000);
    ceu_dir_pre::wait_launches(env, 0, 2);
    ceu_dir_pre::save(env, 0, 2, 2);
    ceu_dir_pre::restore(env, 0);
    ceu_dir_pre::finish(env);
    ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_OK) == 2, "the warps saved after reset did not end OK");
  endtask

  // ------------------------------------------------------------------
  // preempt-fault-race: a register-bounds fault around the cycles of a PREEMPT
  // ------------------------------------------------------------------
  static task fault_race(ceu_env env);
    logic [31:0] fault_pc;
    ceu_prog prog = ceu_dir_race::fault_program(env, fault_pc);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    longint signed delay;
    bit hit[int];
    int faults = 0;

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 900_000);
    ceu_dir_race::quiet_timing(env);
    ceu_dir::enable(env, 1);
    ceu_dir_pre::agent = new(env);
    ceu_dir_pre::agent.setup_bases();
    ceu_dir::wr(env, `CEU_REG_IRQ_ENABLE, 32'h2);

    // Calibrate the fault's cycle after its header, with no command
    begin
      int header_mark = ceu_dir_race_obs::headers.size();
      int irq_mark = ceu_dir_race_obs::irq_rises.size();
      bit unused;
      ceu_warp_packet spinner = ceu_dir_ctx::spin_packet(env, spin, 1, 1, 400);
      ceu_dir::send(env, spinner);
      while (ceu_dir::launch_cycle(spinner.tag) < 0) ceu_dir::idle(env, 1);
      ceu_dir_race::race(env, ceu_dir::packet(env, 1, prog.base, 16'hFFFF, 4, 4), 4, -1, 1, 0, unused);
      ceu_dir::idle(env, 300);
      ceu_dir_pre::require(env, ceu_dir_race::fault_cycle(irq_mark) != 0,
                           "calibration: the fault raised no irq");
      delay = longint'(ceu_dir_race::fault_cycle(irq_mark)) -
          longint'(ceu_dir_race::header_cycle(header_mark + 1, 1));
      ceu_dir::note($sformatf("calibration: fault reported %0d cycles after its header", delay));
      ceu_dir::finish_all(env);
      faults++;
      ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'h22);
      ceu_dir::enable(env, 1);
    end

    // Sweep the PREEMPT setup cycle from three cycles before the fault to three after it
    for (int j = -3; j <= 3; j++) begin
      ceu_warp_packet spinner = ceu_dir_ctx::spin_packet(env, spin, 1, 1, 400);
      ceu_warp_packet p = ceu_dir::packet(env, 1, prog.base, 16'hFFFF, 4, 4);
      int apb_mark = ceu_dir_race_obs::transfers.size();
      int irq_mark = ceu_dir_race_obs::irq_rises.size();
      int faults_before;
      longint unsigned setup_at;
      longint unsigned fault_at;
      longint signed relative;
      logic [31:0] value;
      logic [2:0] state;
      bit want_refused;
      bit slverr;
      bit reached;

      ceu_dir::send(env, spinner);
      while (ceu_dir::launch_cycle(spinner.tag) < 0) ceu_dir::idle(env, 1);
      faults_before = env.scoreboard.faults;
      ceu_dir_pre::agent.claim_regions(1, ceu_dir_pre::image_base(1), 8192);
      for (int a = 0; a < 8192; a += 4)
        env.mem.write_word(ceu_dir_pre::image_base(1) + a,
                           ceu_preempt::poison(ceu_dir_pre::image_base(1) + a));
      ceu_dir_pre::agent.record_residence(1);
      env.scoreboard.begin_save(1);
      ceu_dir_race::race(env, p, 4, 4 + int'(delay) + j, 1, `CEU_CCTRL_PREEMPT, slverr);
      ceu_dir::idle(env, 4);
      setup_at = ceu_dir_race::write_setup(apb_mark);
      ceu_dir::idle(env, 200);
      fault_at = ceu_dir_race::fault_cycle(irq_mark);
      relative = (fault_at == 0) ? 1000 : longint'(fault_at) - longint'(setup_at);
      ceu_dir_pre::read_state(env, 1, state);
      ceu_dir::note($sformatf("offset %0d: setup cycle %0d, fault %0d (%0d), PSLVERR %0d, context 1 %s",
                              j, setup_at, fault_at, relative, slverr,
                              ceu_dir_pre::state_name(state)));
      hit[int'(relative)] = 1;

      // A fault up to the setup cycle refuses the PREEMPT, a later one wins over it
      want_refused = relative <= 0;
      ceu_dir::check(slverr == want_refused, $sformatf(
                     "offset %0d: PREEMPT PSLVERR %0d, expected %0d with the fault %0d cycles after its setup cycle",
                     j, slverr, want_refused, relative));
      if (fault_at == 0) begin
        // The faulting instruction was held by the stop: it faults after the resume
        ceu_dir_pre::wait_state(env, 1, `CEU_PST_PREEMPTED, 50000, reached);
        ceu_dir_pre::require(env, reached, "no fault and no save");
        ceu_dir_pre::agent.check_save(1);
        env.scoreboard.end_save(1);
        ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'd1 << (`CEU_IRQ_PREEMPT_DONE + 1));
        ceu_dir_pre::restore(env, 1);
      end
      env.scoreboard.end_save(1);
      ceu_dir::finish_all(env);
      ceu_dir_pre::wait_state(env, 1, `CEU_PST_HALTED, 20000, reached);
      ceu_dir::rd(env, ceu_dir::creg(1, `CEU_REG_C_FCAUSE), value);
      ceu_dir::check(value[31] && value[7:0] == `CEU_FAULT_REG_BOUNDS, $sformatf(
                     "offset %0d: C_FCAUSE %h, expected the register-bounds fault", j, value));
      ceu_dir::expect_reg(env, ceu_dir::creg(1, `CEU_REG_C_FPC), fault_pc, "C_FPC of the fault");
      ceu_dir::check(env.scoreboard.faults == faults_before + 1, $sformatf(
                     "offset %0d: %0d faulting retirements, expected one", j,
                     env.scoreboard.faults - faults_before));
      ceu_dir::rd(env, `CEU_REG_IRQ_STATUS, value);
      ceu_dir::check(value[1] && value[5] && !value[`CEU_IRQ_PREEMPT_DONE+1], $sformatf(
                     "offset %0d: IRQ_STATUS %h, expected fault and kill-done of context 1 only", j,
                     value));
      faults += env.scoreboard.faults - faults_before;
      ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'h22 | (32'd1 << (`CEU_IRQ_PREEMPT_DONE + 1)));
      ceu_dir::enable(env, 1);
    end
    env.scoreboard.expected_faults = faults;
    ceu_dir::check(hit.exists(0), "no offset placed the fault in the setup cycle of the PREEMPT");
    ceu_dir::check(hit.exists(1), "no offset placed the fault in the access cycle of the PREEMPT");
  endtask
endclass
