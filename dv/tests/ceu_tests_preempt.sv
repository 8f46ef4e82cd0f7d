// Preemption tests

class ceu_tests_preempt extends ceu_test_lib;

  // Registers of the random programs: r0 to r31 as the random memory tests use them, r32 to r35
  // per-channel loop limits, r36 to r39 loop counters, r40 to r47 arithmetic
  localparam int Blocks = 6;
  localparam int LimitReg = 32;
  localparam int CounterReg = 36;
  localparam int SumReg = 8 * Blocks - 1;

  // Warps numbered per context, for their private areas
  static int warp_count[4];
  // Saves that found live warps, per context
  static int live_saves[4];
  static bit traffic_done;

  // ------------------------------------------------------------------
  // Setup
  // ------------------------------------------------------------------

  // Reset, give each context an SLM window of its own, and enable them
  static task preempt_setup(ceu_env env, int contexts);
    env.reset();
    env.start();
    env.scoreboard.lsu_built = 1;
    foreach (warp_count[c]) begin
      warp_count[c] = 0;
      live_saves[c] = 0;
    end
    traffic_done = 0;
    for (int c = 0; c < contexts; c++) begin
      env.set_slm_window(c, 4096 * c, 4096 * (c + 1));
      env.enable(c);
    end
  endtask

  // ------------------------------------------------------------------
  // Random programs: divergent loops, IF/ELSE, BREAK, CONTINUE, EXIT, barriers and memory
  // ------------------------------------------------------------------

  static function logic [127:0] random_alu();
    logic [127:0] word;
    int pick = ceu_rand::range(0, 99);
    int dst = ceu_rand::percent(50) ? 40 + ceu_rand::range(0, 7) : 16 + ceu_rand::range(0, 15);
    if (pick < 40)
      word = ceu_prog::alu(`CEU_OP_IADD, dst, 8 + ceu_rand::range(0, 39), 8 + ceu_rand::range(0, 39));
    else if (pick < 70)
      word = ceu_prog::alu(`CEU_OP_XOR, dst, 8 + ceu_rand::range(0, 39), 8 + ceu_rand::range(0, 39));
    else if (pick < 85)
      word = ceu_prog::alu(`CEU_OP_IMAD, dst, 8 + ceu_rand::range(0, 39),
                           8 + ceu_rand::range(0, 39), 8 + ceu_rand::range(0, 39));
    else
      word = ceu_prog::alu(`CEU_OP_FFMA, dst, 8 + ceu_rand::range(0, 6), 8 + ceu_rand::range(0, 6),
                           40 + ceu_rand::range(0, 7));
    if (ceu_rand::percent(25))
      word = ceu_prog::guarded(word, ceu_rand::range(0, 2), ceu_rand::range(0, 1));
    return word;
  endfunction

  static function void resolve(ceu_prog prog, ref int pending[$], input logic [31:0] target);
    foreach (pending[i]) prog.set_target(pending[i], target);
    pending = {};
  endfunction

  // A block of statements; BREAK, CONTINUE and EXIT wait in `pending` for the next closing
  // instruction at their level
  static function void random_block(ceu_prog prog, int depth, int loop_depth, int items,
                                    ref int pending[$]);
    for (int i = 0; i < items; i++) begin
      int pick = ceu_rand::range(0, 99);
      if (pick < 30 || depth >= 4) begin
        void'(prog.add(ceu_tests_mem::random_memory(16)));
      end else if (pick < 50) begin
        void'(prog.add(random_alu()));
      end else if (pick < 64) begin
        random_if(prog, depth, loop_depth);
      end else if (pick < 74 && loop_depth < 2) begin
        random_loop(prog, depth, loop_depth);
      end else if (pick < 84 && loop_depth > 0) begin
        pending.push_back(prog.add(ceu_prog::guarded(
            ceu_prog::ctrl(ceu_rand::percent(50) ? `CEU_OP_BREAK : `CEU_OP_CONT),
            ceu_rand::range(0, 2), ceu_rand::range(0, 1))));
      end else if (pick < 92) begin
        void'(prog.add(ceu_prog::ctrl(`CEU_OP_BAR)));
      end else if (pick < 95) begin
        pending.push_back(prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_EXIT),
                                                     ceu_rand::range(0, 2), 0)));
      end else begin
        // Fresh divergence from the data
        void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 2, 8 + ceu_rand::range(0, 6),
                                         16 + ceu_rand::range(0, 15), 3'(ceu_rand::range(0, 5)))));
      end
    end
  endfunction

  static function void random_if(ceu_prog prog, int depth, int loop_depth);
    int if_at;
    int else_at;
    int inner[$];
    if_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_IF), ceu_rand::range(0, 2),
                                       ceu_rand::range(0, 1)));
    random_block(prog, depth + 1, loop_depth, ceu_rand::range(1, 4), inner);
    resolve(prog, inner, prog.here());
    prog.set_target(if_at, prog.here());
    if (ceu_rand::percent(60)) begin
      else_at = prog.add(ceu_prog::ctrl(`CEU_OP_ELSE));
      random_block(prog, depth + 1, loop_depth, ceu_rand::range(1, 4), inner);
      resolve(prog, inner, prog.here());
      prog.set_target(else_at, prog.here());
    end
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF)));
  endfunction

  // Every channel that starts a pass counts it and leaves after its own limit, so the loop ends
  // whatever BREAK and CONTINUE do inside
  static function void random_loop(ceu_prog prog, int depth, int loop_depth);
    int loop_at;
    int inner[$];
    logic [31:0] body;
    int counter = CounterReg + loop_depth;
    void'(prog.add(ceu_prog::mov_imm(counter, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    body = prog.here();
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, counter, counter, 1)));
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, 3, counter, LimitReg + loop_depth,
                                     `CEU_CMP_GT)));
    inner.push_back(prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 3, 0)));
    random_block(prog, depth + 1, loop_depth + 1, ceu_rand::range(2, 6), inner);
    resolve(prog, inner, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body)));
    prog.set_target(loop_at, prog.here());
  endfunction

  // Fold every register into the last one, so that each register's value at the end is seen
  static function void fold_registers(ceu_prog prog, int registers);
    for (int r = 0; r < registers - 1; r++)
    void'(prog.add(ceu_prog::alu(`CEU_OP_XOR, registers - 1, registers - 1, r)));
  endfunction

  // An outer loop of `passes` passes for every channel, each starting at a barrier, around a
  // random block
  static function ceu_prog random_program(ceu_env env, int items, int passes);
    ceu_prog prog = env.new_program();
    int loop_at;
    int inner[$];
    logic [31:0] body;
    int counter = CounterReg + 3;

    // Predicates from the channel number
    void'(prog.add(ceu_prog::s2r(31, `CEU_S2R_CHANNEL)));
    for (int p = 0; p < 3; p++)
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, p, 31, ceu_rand::range(1, 15),
                                         4'(ceu_rand::range(0, 5)))));

    void'(prog.add(ceu_prog::mov_imm(counter, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    body = prog.here();
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, counter, counter, 1)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 3, counter, passes, `CEU_CMP_GT)));
    inner.push_back(prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 3, 0)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_BAR)));
    random_block(prog, 1, 1, items, inner);
    resolve(prog, inner, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body)));
    prog.set_target(loop_at, prog.here());

    void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    fold_registers(prog, 8 * Blocks);
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  // Payload of a random warp: private areas of its own, a shared area of its group of four,
  // data, loop limits of 1 to 3 passes, and a neighbour's area to read
  static function ceu_warp_packet random_packet(ceu_env env, ceu_prog prog, int ctx, int index,
                                                int position, int neighbour, int warps);
    logic [31:0] rows[$][16];
    logic [31:0] row[16];
    logic [31:0] own = ceu_tests_mem::global_base + 32'h1_0000 * index;
    logic [31:0] group = ceu_tests_mem::shared_base + 32'h400 * (index / 4);
    ceu_warp_packet p;
    ceu_tests_mem::lanes(row, own, 4);
    rows.push_back(row);
    ceu_tests_mem::lanes(row, own, 1);
    rows.push_back(row);
    ceu_tests_mem::lanes(row, own, 2);
    rows.push_back(row);
    ceu_tests_mem::lanes(row, own, 8);
    rows.push_back(row);
    ceu_tests_mem::lanes(row, group, 4);
    rows.push_back(row);
    for (int c = 0; c < 16; c++) row[c] = own + 4 * (c % 4);
    rows.push_back(row);
    ceu_tests_mem::lanes(row, 256 * position, 4);
    rows.push_back(row);
    ceu_tests_mem::lanes(row, 2048, 4);
    rows.push_back(row);
    for (int j = 8; j < 15; j++) begin
      foreach (row[c]) row[c] = ceu_rand::percent(50) ? interesting_value() : ceu_rand::next() | 1;
      rows.push_back(row);
    end
    ceu_tests_mem::lanes(row, ceu_tests_mem::global_base + 32'h1_0000 * neighbour, 4);
    rows.push_back(row);
    for (int j = 16; j < LimitReg; j++) begin
      foreach (row[c]) row[c] = ceu_rand::next();
      rows.push_back(row);
    end
    for (int j = 0; j < 4; j++) begin
      foreach (row[c]) row[c] = ceu_rand::range(1, 3);
      rows.push_back(row);
    end
    p = env.packet(ctx, prog.base, 16'(ceu_rand::next()) | 16'h0101, Blocks, 0, warps,
                   position == 0);
    foreach (rows[j]) p.payload.push_back(rows[j]);
    return p;
  endfunction

  // A workgroup of the context on one random program, with its private areas preloaded
  static task random_workgroup(ceu_env env, int ctx, int warps, int items, int passes,
                               output ceu_warp_packet packets[$]);
    ceu_prog prog = random_program(env, items, passes);
    int first = 64 * ctx + warp_count[ctx];
    packets = {};
    warp_count[ctx] += warps;
    for (int w = 0; w < warps; w++)
      ceu_tests_mem::preload_lines(env, ceu_tests_mem::global_base + 32'h1_0000 * (first + w), 18,
                                   1);
    for (int w = 0; w < warps; w++)
      packets.push_back(random_packet(env, prog, ctx, first + w, w, first + (w + 1) % warps,
                                      warps));
  endtask

  // Wait until every warp of the packets has its final beat
  static task wait_final(ceu_env env, ceu_warp_packet packets[$]);
    bit all;
    do begin
      @(posedge env.ctl_vif.clk);
      all = 1;
      foreach (packets[i]) if (!env.scoreboard.by_tag[packets[i].tag].done_seen) all = 0;
    end while (!all);
  endtask

  static function int fewest_live_saves();
    int fewest = live_saves[0];
    foreach (live_saves[c]) if (live_saves[c] < fewest) fewest = live_saves[c];
    return fewest;
  endfunction

  // One context's rounds, one workgroup at a time, so its private areas are never shared. Past
  // `rounds`, more come until every context has had three saves of live warps.
  static task context_rounds(ceu_env env, ceu_preempt agent, int ctx, int rounds, int items,
                             int passes);
    for (int r = 0; r < 3 * rounds; r++) begin
      ceu_warp_packet packets[$];
      if (r >= rounds && fewest_live_saves() >= 3) break;
      random_workgroup(env, ctx, ceu_rand::range(1, 4), items, passes, packets);
      agent.send_workgroup(packets);
      wait_final(env, packets);
    end
  endtask

  // Whether the context now holds a warp that a save would take
  static function bit has_live_warps(ceu_env env, int ctx);
    ceu_warp_record order[$];
    int sizes[$];
    env.scoreboard.image_order(ctx, order, sizes);
    return order.size() > 0;
  endfunction

  // Whether a live warp of the context has a BAR as its next instruction, which it is executing
  // or waits at
  static function bit at_barrier(ceu_env env, int ctx);
    ceu_warp_record order[$];
    int sizes[$];
    env.scoreboard.image_order(ctx, order, sizes);
    foreach (order[k]) begin
      logic [127:0] next = env.ifetch.read_word128(order[k].model.pc);
      if (next[`CEU_I_OP] == `CEU_OP_BAR) return 1;
    end
    return 0;
  endfunction

  // PREEMPT and RESUME of random contexts at random times, while traffic runs. The context
  // with the fewest saves of live warps goes next, and sometimes a second one is saved before
  // the first resumes.
  static task random_preemptions(ceu_env env, ceu_preempt agent, int contexts);
    int moves = 0;
    while (!traffic_done) begin
      int order[$];
      int held[$];
      repeat (ceu_rand::range(100, 2500)) @(posedge env.ctl_vif.clk);
      if (traffic_done) break;
      // Contexts with live warps first, the fewest saves of them first
      for (int c = 0; c < contexts; c++) order.push_back(c);
      order.shuffle();
      order.sort() with (16 * live_saves[item] + (has_live_warps(env, item) ? 0 : 1000));
      held.push_back(order[0]);
      if (ceu_rand::percent(30)) held.push_back(order[1]);
      foreach (held[i]) begin
        // Often stop a context while one of its warps is at a barrier
        if (ceu_rand::percent(40)) begin
          int waited = 0;
          while (!at_barrier(env, held[i]) && waited < 3000) begin
            @(posedge env.ctl_vif.clk);
            waited++;
          end
        end
        agent.save(held[i]);
        if (agent.last_save[held[i]].warps > 0) live_saves[held[i]]++;
        if (ceu_rand::percent(20)) begin
          logic [31:0] other = agent.save_base[held[i]] ^ 32'h0008_0000;
          agent.move_image(held[i], other);
          moves++;
        end
      end
      repeat (ceu_rand::range(0, 1500)) @(posedge env.ctl_vif.clk);
      held.shuffle();
      foreach (held[i]) agent.restore(held[i]);
    end
    $display("[%0d] preemptions done: saves of live warps per context %0d %0d %0d %0d, %0d images moved",
             ceu_obs::cycle, live_saves[0], live_saves[1], live_saves[2], live_saves[3], moves);
  endtask

  // ------------------------------------------------------------------
  // preempt-random: four contexts of random workgroups, preempted and resumed at random
  // ------------------------------------------------------------------
  static task random_test(ceu_env env, string name);
    ceu_preempt agent = new(env);
    int rounds = 6;
    preempt_setup(env, 4);
    agent.setup_bases();
    agent.start_watchdog(50000, 3_000_000);
    set_mode(env, `CEU_MODE_SCC);
    fork
      begin
        fork
          context_rounds(env, agent, 0, rounds, 8, 3);
          context_rounds(env, agent, 1, rounds, 8, 3);
          context_rounds(env, agent, 2, rounds, 8, 3);
          context_rounds(env, agent, 3, rounds, 8, 3);
        join
        traffic_done = 1;
      end
      random_preemptions(env, agent, 4);
    join
    env.wait_done();
    agent.check_retired_counts(name);
    for (int c = 0; c < 4; c++) begin
      ceu_obs::check(live_saves[c] >= 2, $sformatf(
                     "%s: context %0d was saved with live warps %0d times, fewer than 2", name, c,
                     live_saves[c]));
      ceu_tests_mem::slm_dump(env, c, 0, 1024);
    end
    agent.summary(name);
  endtask

  // ------------------------------------------------------------------
  // preempt-relocate: the resume lands in other slots with other blocks
  // ------------------------------------------------------------------
  static task relocate(ceu_env env);
    ceu_preempt agent = new(env);
    ceu_warp_packet first_group[$];
    ceu_warp_packet second_group[$];
    ceu_warp_packet holders[$];
    ceu_warp_packet fillers[$];
    ceu_prog holder;
    int saved;
    preempt_setup(env, 2);
    agent.setup_bases();
    agent.start_watchdog(50000, 3_000_000);

    // Context 0 runs two workgroups
    random_workgroup(env, 0, 3, 10, 4, first_group);
    random_workgroup(env, 0, 2, 10, 4, second_group);
    agent.send_workgroup(first_group);
    agent.send_workgroup(second_group);
    repeat (1500) @(posedge env.ctl_vif.clk);
    saved = 0;
    foreach (first_group[i]) if (!env.scoreboard.by_tag[first_group[i].tag].done_seen) saved++;
    foreach (second_group[i]) if (!env.scoreboard.by_tag[second_group[i].tag].done_seen) saved++;
    agent.save(0);

    // Context 1 takes every slot and block and writes every register of them
    agent.take_all(1, fillers, 16, 16, 20);
    wait_final(env, fillers);

    // Hold the slots context 0 had with long warps of context 1, then resume
    holder = agent.filler_program(4, 400);
    for (int w = 0; w < agent.last_save[0].warps; w++)
      holders.push_back(env.packet(1, holder.base, 16'hFFFF, 4, 0, agent.last_save[0].warps,
                                   w == 0));
    if (holders.size() > 0) agent.send_workgroup(holders);
    repeat (200) @(posedge env.ctl_vif.clk);
    agent.restore(0);
    env.wait_done();
    $display("preempt-relocate: %0d warps saved (%0d live at the PREEMPT), %0d placed in another slot, %0d blocks moved",
             agent.last_save[0].warps, saved, env.scoreboard.relocated_warps,
             env.scoreboard.moved_blocks);
    ceu_obs::check(agent.last_save[0].warps > 0, "preempt-relocate: the save held no warp");
    ceu_obs::check(env.scoreboard.relocated_warps > 0 && env.scoreboard.moved_blocks > 0, $sformatf(
                   "preempt-relocate: %0d warps moved slot and %0d blocks moved, so the resume was not relocated",
                   env.scoreboard.relocated_warps, env.scoreboard.moved_blocks));
    ceu_tests_mem::slm_dump(env, 0, 0, 1024);
    agent.summary("preempt-relocate");
  endtask

  // ------------------------------------------------------------------
  // preempt-image-edit: the restore takes registers and resume PCs from memory
  // ------------------------------------------------------------------
  static task image_edit(ceu_env env);
    ceu_preempt agent = new(env);
    ceu_warp_packet group[$];
    int edits = 0;
    int pc_edits = 0;
    preempt_setup(env, 1);
    agent.setup_bases();
    agent.start_watchdog(50000, 3_000_000);
    random_workgroup(env, 0, 4, 10, 6, group);
    agent.send_workgroup(group);

    repeat (3) begin
      repeat (ceu_rand::range(800, 2000)) @(posedge env.ctl_vif.clk);
      agent.save(0);
      for (int k = 0; k < agent.image_tags[0].size(); k++) begin
        logic [15:0] tag = agent.image_tags[0][k];
        ceu_warp_model model = env.scoreboard.by_tag[tag].model;
        logic [127:0] instr = env.ifetch.read_word128(model.pc);
        logic [7:0] op = instr[`CEU_I_OP];

        // Data registers the rest of the program reads, at the least in its final fold. Address,
        // limit and counter registers are left alone, so no access faults and every loop ends.
        repeat (4) begin
          int data_regs[$] = '{8, 9, 10, 11, 12, 13, 14, 16, 20, 24, 28, 31, 40, 43, 46, SumReg};
          int r = data_regs[ceu_rand::range(0, data_regs.size() - 1)];
          int c = ceu_rand::range(0, 15);
          agent.edit_register(0, tag, r, c, ceu_rand::next());
          edits++;
        end

        // Skip an arithmetic instruction, or set the bits a restore ignores
        if (op[7:5] inside {`CEU_CLASS_FPU, `CEU_CLASS_INT} && ceu_rand::percent(60)) begin
          agent.edit_resume_pc(0, tag, model.pc + 16);
          pc_edits++;
        end else if (ceu_rand::percent(50)) begin
          agent.edit_resume_pc(0, tag, model.pc | 32'h9);
          pc_edits++;
        end
      end
      agent.restore(0);
    end
    env.wait_done();
    agent.check_retired_counts("preempt-image-edit");
    $display("preempt-image-edit: %0d register channels and %0d resume PCs edited", edits,
             pc_edits);
    ceu_obs::check(edits > 0 && pc_edits > 0, "preempt-image-edit: no edit was made");
    agent.summary("preempt-image-edit");
  endtask

  // ------------------------------------------------------------------
  // preempt-rate: save and restore rates at the 170-cycle latency
  // ------------------------------------------------------------------
  static task read_busy(ceu_env env, output longint unsigned cycles, output longint unsigned fpu,
                        output longint unsigned int_busy);
    logic [31:0] value;
    env.apb.read(`CEU_REG_CYCLES, value);
    cycles = value;
    env.apb.read(`CEU_REG_FPU_BUSY, value);
    fpu = value;
    env.apb.read(`CEU_REG_INT_BUSY, value);
    int_busy = value;
  endtask

  static task rate(ceu_env env);
    ceu_preempt agent = new(env);
    ceu_prog saved_prog;
    ceu_prog busy;
    ceu_warp_packet packets[$];
    longint unsigned cycles[4];
    longint unsigned fpu[4];
    longint unsigned int_busy[4];
    real save_rate;
    real restore_rate;
    real save_stream;
    real restore_stream;
    int beats;
    longint unsigned save_cycles;
    longint unsigned restore_cycles;

    // Memory answers reads and writes 170 cycles after their address and data, with no stalls,
    // and nothing else uses the data master
    ceu_tests_mem::rate_timing(env);
    env.mem.write_latency_min = 170;
    env.mem.write_latency_max = 170;
    env.mem.aw_stall_percent = 0;
    env.mem.w_stall_percent = 0;
    env.mem.b_gap_percent = 0;
    env.mem.response_delay_max = 0;
    preempt_setup(env, 3);
    agent.setup_bases();
    agent.start_watchdog(50000, 3_000_000);

    // Context 0: eight warps of 24 blocks, every register written, a long loop
    saved_prog = agent.filler_program(24, 800);
    for (int w = 0; w < 8; w++)
      packets.push_back(env.packet(0, saved_prog.base, 16'hFFFF, 24, 0, 8, w == 0));
    agent.send_workgroup(packets);

    // Contexts 1 and 2: four warps each of independent FFMA and IMAD
    busy = busy_program(env, 8, 250);
    for (int c = 1; c < 3; c++) begin
      packets = {};
      for (int w = 0; w < 4; w++) begin
        ceu_warp_packet p = arith_packet(env, c, busy.base, 16'hFFFF, 8, 8);
        p.warps = 4;
        p.first = (w == 0);
        packets.push_back(p);
      end
      agent.send_workgroup(packets);
    end

    // Busy figures before and during the save
    repeat (2500) @(posedge env.ctl_vif.clk);
    read_busy(env, cycles[0], fpu[0], int_busy[0]);
    repeat (2500) @(posedge env.ctl_vif.clk);
    read_busy(env, cycles[1], fpu[1], int_busy[1]);
    agent.preempt(0);
    read_busy(env, cycles[2], fpu[2], int_busy[2]);
    begin
      bit ok;
      agent.wait_preempted(0, ok);
    end
    read_busy(env, cycles[3], fpu[3], int_busy[3]);
    save_cycles = agent.last_save[0].done_cycle - agent.last_save[0].command_cycle;
    save_rate = ceu_mem_slave::window_rate(env.mem.w_beat_cycles, agent.last_save[0].first_request,
                                           agent.last_save[0].last_response, 0.2, 0.8, beats);
    save_stream = ceu_preempt::stream_rate(agent.last_save[0]);
    $display("preempt-rate: save of %0d bytes (%0d warps, %0d blocks): %0d cycles from PREEMPT to PREEMPTED",
             agent.last_save[0].bytes, agent.last_save[0].warps, agent.last_save[0].blocks,
             save_cycles);
    $display("preempt-rate: save writes %.2f bytes per cycle between 20%% and 80%% of its %0d W beats, %.2f from the first write address to the last response",
             save_rate, beats, save_stream);
    $display("preempt-rate: ALU busy of all three contexts before the save, FPU %.3f INT %.3f, and of contexts 1 and 2 during it, FPU %.3f INT %.3f",
             real'(fpu[1] - fpu[0]) / real'(cycles[1] - cycles[0]),
             real'(int_busy[1] - int_busy[0]) / real'(cycles[1] - cycles[0]),
             real'(fpu[3] - fpu[2]) / real'(cycles[3] - cycles[2]),
             real'(int_busy[3] - int_busy[2]) / real'(cycles[3] - cycles[2]));

    // Restore while the other contexts still run
    repeat (500) @(posedge env.ctl_vif.clk);
    agent.restore(0);
    restore_cycles = agent.last_restore[0].done_cycle - agent.last_restore[0].command_cycle;
    restore_rate = ceu_mem_slave::window_rate(env.mem.r_beat_cycles,
                                              agent.last_restore[0].first_request,
                                              agent.last_restore[0].last_response, 0.2, 0.8,
                                              beats);
    restore_stream = ceu_preempt::stream_rate(agent.last_restore[0]);
    $display("preempt-rate: restore: %0d cycles from RESUME to ENABLED", restore_cycles);
    $display("preempt-rate: restore reads %.2f bytes per cycle between 20%% and 80%% of its %0d R beats, %.2f from the first read address to the last data",
             restore_rate, beats, restore_stream);
    ceu_obs::check(save_rate >= 24.0, $sformatf(
                   "preempt-rate: save at %.2f bytes per cycle, below the target of 24", save_rate));
    ceu_obs::check(restore_rate >= 24.0, $sformatf(
                   "preempt-rate: restore at %.2f bytes per cycle, below the target of 24",
                   restore_rate));
    env.wait_done();
    agent.summary("preempt-rate");
  endtask

endclass
