// Load-store tests

class ceu_tests_mem extends ceu_test_lib;

  static logic [31:0] global_base = 32'h1000_0000;
  static logic [31:0] shared_base = 32'h2000_0000;
  static logic [31:0] stream_base = 32'h4000_0000;
  static int window_bytes = 4096;

  // ------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------

  // Reset, give each context a window of its own, and enable them
  static task mem_setup(ceu_env env, int contexts, int bytes = 4096);
    env.reset();
    env.start();
    env.scoreboard.lsu_built = 1;
    for (int c = 0; c < contexts; c++) begin
      env.set_slm_window(c, bytes * c, bytes * (c + 1));
      env.enable(c);
    end
  endtask

  static function void lanes(ref logic [31:0] row[16], input logic [31:0] base,
                             input int stride);
    for (int c = 0; c < 16; c++) row[c] = base + stride * c;
  endfunction

  // A packet whose payload registers are given row by row
  static function ceu_warp_packet rows_packet(ceu_env env, int ctx, ceu_prog prog,
                                              logic [15:0] mask, int blocks,
                                              logic [31:0] rows[$][16]);
    ceu_warp_packet p = env.packet(ctx, prog.base, mask, blocks, rows.size());
    foreach (rows[j, c]) p.payload[j][c] = rows[j][c];
    return p;
  endfunction

  static function logic [31:0] pattern(logic [31:0] addr, int round);
    return {addr[15:0] ^ 16'(round * 16'h1357), 8'(round), addr[9:2]};
  endfunction

  static task preload_lines(ceu_env env, logic [31:0] base, int lines, int round);
    for (int w = 0; w < 16 * lines; w++) env.preload(base + 4 * w, pattern(base + 4 * w, round));
  endtask

  static task rewrite_lines(ceu_env env, logic [31:0] base, int lines, int round);
    for (int w = 0; w < 16 * lines; w++) env.rewrite(base + 4 * w, pattern(base + 4 * w, round));
  endtask

  static task read_reg(ceu_env env, int ctx, logic [5:0] offset, output logic [31:0] value);
    env.apb.read(ceu_apb_driver::ctx_reg(ctx, offset), value);
  endtask

  static task wait_state(ceu_env env, int ctx, logic [2:0] state);
    logic [31:0] value;
    int polls = 0;
    do begin
      env.apb.read(`CEU_REG_CTX_STATE, value);
      polls++;
    end while (value[4*ctx+:3] != state && polls < 2000);
    ceu_obs::check(value[4*ctx+:3] == state, $sformatf(
                   "context %0d in state %0d, expected %0d", ctx, value[4*ctx+:3], state));
  endtask

  // Check the fault record of a context that must have faulted with this code
  static task expect_fault(ceu_env env, int ctx, logic [7:0] code, logic [31:0] addr,
                           bit check_addr, string what, logic [31:0] other_addr = 0);
    logic [31:0] value;
    wait_state(env, ctx, `CEU_CTX_HALTED);
    read_reg(env, ctx, `CEU_REG_C_FCAUSE, value);
    ceu_obs::check(value[31] && value[7:0] == code, $sformatf(
                   "%s: fault cause %h, expected code %0d", what, value, code));
    if (check_addr) begin
      read_reg(env, ctx, `CEU_REG_C_FADDR, value);
      ceu_obs::check(value == addr || value == other_addr, $sformatf(
                     "%s: fault address %h, expected %h", what, value, addr));
    end
    env.apb.read(`CEU_REG_IRQ_STATUS, value);
    ceu_obs::check(value[ctx] && value[4+ctx], $sformatf(
                   "%s: IRQ_STATUS %h lacks fault and kill-done of context %0d", what, value, ctx));
    env.apb.write(`CEU_REG_IRQ_STATUS, 32'h11 << ctx);
  endtask

  // Load words of a context's window into registers, after every earlier access has settled,
  // so each value must be the one the window holds
  static task slm_dump(ceu_env env, int ctx, logic [31:0] offset, int words);
    ceu_prog prog = env.new_program();
    logic [31:0] rows[$][16];
    logic [31:0] row[16];
    int loads = (words + 15) / 16;
    for (int g = 0; g < loads; g++)
    void'(prog.add(ceu_prog::ld(1 + g % 63, 0, offset + 64 * g, `CEU_SIZE_B32, 1)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    lanes(row, 0, 4);
    rows.push_back(row);
    env.settle();
    $display("[%0d] SLM dump of context %0d, offset %h, %0d words", ceu_obs::cycle, ctx, offset,
             16 * loads);
    env.send(rows_packet(env, ctx, prog, 16'hFFFF, 8, rows));
    env.wait_done();
    env.settle();
  endtask

  // Global words a warp of a later epoch loads, to see the lines a context would hit
  static function ceu_prog line_reader(ceu_env env, int lines, bit slm = 0);
    ceu_prog prog = env.new_program();
    for (int l = 0; l < lines; l++)
    void'(prog.add(ceu_prog::ld(1 + l % 31, 0, 64 * l, `CEU_SIZE_B32, slm)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static task read_lines(ceu_env env, int ctx, ceu_prog reader, logic [31:0] base,
                         int blocks = 4);
    logic [31:0] rows[$][16];
    logic [31:0] row[16];
    lanes(row, base, 4);
    rows.push_back(row);
    env.send(rows_packet(env, ctx, reader, 16'hFFFF, blocks, rows));
  endtask

  // ------------------------------------------------------------------
  // Random programs
  // ------------------------------------------------------------------

  // Registers: r0 b32 private, r1 byte private, r2 half private, r3 b64 private, r4 shared
  // global atomics, r5 private atomics with four channels per word, r6 private SLM, r7 shared
  // SLM atomics, r8 to r14 data, r15 another warp's private words, r16 to r31 results
  static function logic [127:0] random_memory(int stride_lines);
    logic [127:0] word;
    int kind = ceu_rand::range(0, 99);
    logic [2:0] size = 3'(ceu_rand::range(0, 5));
    int base_reg;
    int line = ceu_rand::range(0, stride_lines - 1);
    int data = ceu_rand::range(8, 14);
    int dst = 16 + 2 * ceu_rand::range(0, 7);
    case (size)
      `CEU_SIZE_U8, `CEU_SIZE_S8: base_reg = 1;
      `CEU_SIZE_U16, `CEU_SIZE_S16: base_reg = 2;
      `CEU_SIZE_B32: base_reg = 0;
      default: base_reg = 3;
    endcase
    if (size == `CEU_SIZE_B64) begin
      line = 2 * (line / 2);
      data = 8 + 2 * ceu_rand::range(0, 2);
    end else if (ceu_rand::percent(30)) begin
      data = 16 + ceu_rand::range(0, 15);
    end
    if (kind < 22) word = ceu_prog::ld(dst, base_reg, 64 * line, size);
    else if (kind < 44) word = ceu_prog::st(base_reg, 64 * line, data, size);
    else if (kind < 54)
      word = ceu_prog::atom(4'(ceu_rand::range(0, 12)), dst + ceu_rand::range(0, 1), 5, 64 * line,
                            ceu_rand::range(8, 14), ceu_rand::range(8, 14));
    else if (kind < 62)
      word = ceu_prog::atom(`CEU_ATOM_ADD, dst, 4, 64 * ceu_rand::range(0, 3),
                            ceu_rand::range(8, 14));
    else if (kind < 70)
      word = ceu_prog::ld(dst + ceu_rand::range(0, 1), 15, 64 * line, `CEU_SIZE_B32);
    else if (kind < 80)
      word = ceu_prog::ld(dst + ceu_rand::range(0, 1), 6, 64 * ceu_rand::range(0, 3),
                          `CEU_SIZE_B32, 1);
    else if (kind < 88)
      word = ceu_prog::st(6, 64 * ceu_rand::range(0, 3), ceu_rand::range(8, 31), `CEU_SIZE_B32, 1);
    else if (kind < 94)
      word = ceu_prog::atom(4'(ceu_rand::range(0, 12)), dst + ceu_rand::range(0, 1), 6,
                            64 * ceu_rand::range(0, 3), ceu_rand::range(8, 14),
                            ceu_rand::range(8, 14), 1);
    else
      word = ceu_prog::atom(`CEU_ATOM_ADD, dst, 7, 64 * ceu_rand::range(0, 1),
                            ceu_rand::range(8, 14), 0, 1);
    if (ceu_rand::percent(25))
      word = ceu_prog::guarded(word, ceu_rand::range(0, 3), ceu_rand::range(0, 1));
    return word;
  endfunction

  static function ceu_prog random_program(ceu_env env, int length);
    ceu_prog prog = env.new_program();
    int open_if[$];
    int open_else[$];

    // Predicates from the channel number, so divergence differs per predicate
    void'(prog.add(ceu_prog::s2r(31, `CEU_S2R_CHANNEL)));
    for (int p = 0; p < 4; p++)
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, p, 31, ceu_rand::range(1, 15),
                                         4'(ceu_rand::range(0, 5)))));
    repeat (length) begin
      int pick = ceu_rand::range(0, 99);
      if (pick < 6 && open_if.size() < 3) begin
        open_if.push_back(prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_IF),
                                                     ceu_rand::range(0, 3), ceu_rand::range(0, 1))));
        open_else.push_back(-1);
      end else if (pick < 10 && open_if.size() > 0 && open_else[$] < 0) begin
        open_else[$] = prog.add(ceu_prog::ctrl(`CEU_OP_ELSE));
        prog.set_target(open_if[$], prog.base + 16 * open_else[$]);
      end else if (pick < 14 && open_if.size() > 0) begin
        close_if(prog, open_if, open_else);
      end else if (pick < 24) begin
        void'(prog.add(ceu_prog::alu(ceu_rand::percent(50) ? `CEU_OP_IADD : `CEU_OP_XOR,
                                     ceu_rand::percent(50) ? ceu_rand::range(8, 14) :
                                     ceu_rand::range(16, 31), ceu_rand::range(8, 31),
                                     ceu_rand::range(8, 31))));
      end else begin
        void'(prog.add(random_memory(16)));
      end
    end
    while (open_if.size() > 0) close_if(prog, open_if, open_else);
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  static function void close_if(ceu_prog prog, ref int open_if[$], ref int open_else[$]);
    int at = prog.add(ceu_prog::ctrl(`CEU_OP_ENDIF));
    if (open_else[$] >= 0) prog.set_target(open_else[$], prog.base + 16 * at);
    else prog.set_target(open_if[$], prog.base + 16 * at);
    void'(open_if.pop_back());
    void'(open_else.pop_back());
  endfunction

  // Payload of a random warp: its private areas, shared words and data
  static function ceu_warp_packet random_packet(ceu_env env, ceu_prog prog, int ctx, int warp,
                                                int warps_per_ctx);
    logic [31:0] rows[$][16];
    logic [31:0] row[16];
    int index = ctx * warps_per_ctx + warp;
    int neighbour = ctx * warps_per_ctx + (warp + 1) % warps_per_ctx;
    logic [31:0] own = global_base + 32'h1_0000 * index;
    logic [31:0] group = shared_base + 32'h400 * (index / 4);
    lanes(row, own, 4);
    rows.push_back(row);
    lanes(row, own, 1);
    rows.push_back(row);
    lanes(row, own, 2);
    rows.push_back(row);
    lanes(row, own, 8);
    rows.push_back(row);
    lanes(row, group, 4);
    rows.push_back(row);
    for (int c = 0; c < 16; c++) row[c] = own + 4 * (c % 4);
    rows.push_back(row);
    lanes(row, 256 * warp, 4);
    rows.push_back(row);
    lanes(row, 2048 + 128 * (warp / 4), 4);
    rows.push_back(row);
    for (int j = 8; j < 15; j++) begin
      foreach (row[c]) row[c] = ceu_rand::percent(50) ? interesting_value() : ceu_rand::next() | 1;
      rows.push_back(row);
    end
    lanes(row, global_base + 32'h1_0000 * neighbour, 4);
    rows.push_back(row);
    return rows_packet(env, ctx, prog, 16'(ceu_rand::next()) | 16'h0101, 4, rows);
  endfunction

  static task random_traffic(ceu_env env, int contexts, int warps_per_ctx, int length);
    ceu_prog progs[$];
    for (int w = 0; w < contexts * warps_per_ctx; w++) progs.push_back(random_program(env, length));
    for (int w = 0; w < contexts * warps_per_ctx; w++)
      env.send(random_packet(env, progs[w], w % contexts, w / contexts, warps_per_ctx));
  endtask

  static task preload_random_areas(ceu_env env, int warps);
    for (int w = 0; w < warps; w++) preload_lines(env, global_base + 32'h1_0000 * w, 18, 1);
  endtask

  // A loop of unit-stride b32 loads of `unroll` lines from r0 into r8 upwards, run
  // `iterations` times, with r0 stepped by `advance` bytes after each pass, and with a FENCE
  // after the loads when `fence` is set
  static function ceu_prog load_loop(ceu_env env, int unroll, int iterations, int advance,
                                     bit fence = 0);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < unroll; i++)
    void'(prog.add(ceu_prog::ld(8 + i, 0, 64 * i, `CEU_SIZE_B32)));
    if (fence) void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    if (advance != 0) void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 0, 0, advance)));
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  // ------------------------------------------------------------------
  // mem-bandwidth: unit-stride loads from 16 warps at 170 cycles
  // ------------------------------------------------------------------
  static task bandwidth(ceu_env env);
    ceu_prog prog;
    int iterations = 24;
    int unroll = 6;
    real figure;
    env.mem.fixed_latency = 170;
    env.mem.ar_stall_percent = 0;
    env.mem.r_gap_percent = 0;
    env.done.stall_percent = 0;
    env.dispatch.gap_percent = 0;
    mem_setup(env, 1);

    // Each iteration loads six lines of the warp's own stream
    prog = load_loop(env, unroll, iterations, 64 * unroll);

    for (int w = 0; w < 16; w++)
      preload_lines(env, stream_base + 32'h1_0000 * w, unroll * iterations, 0);
    for (int w = 0; w < 16; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      lanes(row, stream_base + 32'h1_0000 * w, 4);
      rows.push_back(row);
      env.send(rows_packet(env, 0, prog, 16'hFFFF, 4, rows));
    end
    env.wait_done();

    figure = env.mem.read_bandwidth(0.2, 0.8);
    $display("mem-bandwidth: %0d read beats, %.2f bytes per cycle between 20%% and 80%% of them",
             env.mem.r_beats, figure);
    ceu_obs::check(env.mem.r_beats >= 16 * unroll * iterations * 2, $sformatf(
                   "mem-bandwidth: %0d read beats, fewer than the %0d the loads need",
                   env.mem.r_beats, 16 * unroll * iterations * 2));
    ceu_obs::check(figure >= 24.0, $sformatf(
                   "mem-bandwidth: %.2f bytes per cycle, below the target of 24", figure));
  endtask

  // ------------------------------------------------------------------
  // drr-lsu: four contexts weighted 4:2:1:1 saturating the load-store port
  // ------------------------------------------------------------------
  static task drr_lsu(ceu_env env);
    int weights[4] = '{4, 2, 1, 1};
    ceu_prog prog;
    int iterations;
    int unroll = 22;
    longint unsigned first;
    longint unsigned last;
    if (!$value$plusargs("ITERATIONS=%d", iterations)) iterations = 60;
    env.reset();
    env.start();
    env.scoreboard.lsu_built = 1;
    for (int c = 0; c < 4; c++) begin
      env.set_slm_window(c, 4096 * c, 4096 * (c + 1));
      env.enable(c, 16, 256, weights[c]);
    end
    set_mode(env, `CEU_MODE_SCC);

    // Each warp reloads the same 22 lines. The warps' lines lie 64 KiB apart, so line i of
    // every warp falls in one 4-way set and the loads keep missing: the memory side is the
    // bottleneck, and the loop control is a small part of the work.
    prog = load_loop(env, unroll, iterations, 0);

    for (int w = 0; w < 16; w++) preload_lines(env, stream_base + 32'h1_0000 * w, unroll, 0);
    for (int w = 0; w < 16; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      lanes(row, stream_base + 32'h1_0000 * w, 4);
      rows.push_back(row);
      env.send(rows_packet(env, w % 4, prog, 16'hFFFF, 4, rows));
    end

    // Saturation lasts from the last launch until the first warp leaves
    wait (env.scoreboard.launches == 16);
    env.scoreboard.history = {};
    env.scoreboard.keep_history = 1;
    first = ceu_obs::cycle;
    wait (env.scoreboard.done_beats > 0 || ceu_obs::errors > 0);
    last = ceu_obs::cycle;
    env.scoreboard.keep_history = 0;
    $display("drr-lsu: saturation from cycle %0d to %0d", first, last);
    ceu_tests_system::check_fairness(env.scoreboard.history, first, last, weights, 10000, 3'b100);
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // mem-review-1: a load never returns a younger store's value
  // ------------------------------------------------------------------
  static task review_1(ceu_env env);
    ceu_prog prog = env.new_program();
    // The slave performs a write long before a read that arrived first
    env.mem.read_latency_min = 120;
    env.mem.read_latency_max = 160;
    env.mem.write_latency_min = 1;
    env.mem.write_latency_max = 4;
    mem_setup(env, 2);
    void'(prog.add(ceu_prog::ld(16, 0, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::st(0, 0, 8, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ld(17, 1, 0, `CEU_SIZE_U16)));
    void'(prog.add(ceu_prog::st(1, 0, 9, `CEU_SIZE_U16)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    void'(prog.add(ceu_prog::ld(18, 0, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ld(19, 1, 0, `CEU_SIZE_U16)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    for (int w = 0; w < 8; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] base = global_base + 32'h1_0000 * w;
      preload_lines(env, base, 16, 0);
      preload_lines(env, base + 32'h8000, 1, 0);
      lanes(row, base, 64);
      rows.push_back(row);
      lanes(row, base + 32'h8000, 2);
      rows.push_back(row);
      for (int j = 2; j < 10; j++) begin
        foreach (row[c]) row[c] = ceu_rand::next();
        rows.push_back(row);
      end
      env.send(rows_packet(env, w % 2, prog, 16'(ceu_rand::next()) | 16'h8001, 4, rows));
    end
    env.wait_done();
    $display("mem-review-1: %s", env.mem.summary());
  endtask

  // ------------------------------------------------------------------
  // mem-review-2: a store does not overtake an older atomic to its line
  // ------------------------------------------------------------------
  static task review_2(ceu_env env);
    ceu_prog prog = env.new_program();
    env.mem.read_latency_min = 1;
    env.mem.read_latency_max = 200;
    env.mem.write_latency_min = 1;
    env.mem.write_latency_max = 200;
    mem_setup(env, 2);
    void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 16, 0, 0, 8)));
    void'(prog.add(ceu_prog::st(0, 0, 9, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::atom(`CEU_ATOM_XOR, 17, 1, 0, 10)));
    void'(prog.add(ceu_prog::st(1, 32, 11, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    void'(prog.add(ceu_prog::ld(18, 0, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ld(19, 1, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    for (int w = 0; w < 8; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] base = global_base + 32'h1_0000 * w;
      preload_lines(env, base, 32, 0);
      lanes(row, base, 64);
      rows.push_back(row);
      lanes(row, base + 32'h400, 64);
      rows.push_back(row);
      for (int j = 2; j < 12; j++) begin
        foreach (row[c]) row[c] = ceu_rand::next();
        rows.push_back(row);
      end
      env.send(rows_packet(env, w % 2, prog, 16'hFFFF, 4, rows));
    end
    env.wait_done();
    $display("mem-review-2: %s", env.mem.summary());
  endtask

  // ------------------------------------------------------------------
  // mem-review-4: invalidation while fills are in flight, then ENABLE
  // ------------------------------------------------------------------
  static task review_4(ceu_env env);
    ceu_prog full = line_reader(env, 1);
    ceu_prog both = line_reader(env, 2);
    logic [31:0] region = global_base + 32'h4000;
    logic [31:0] value;
    int polls = 0;
    mem_setup(env, 1);
    preload_lines(env, region, 2, 0);

    // A full load of line A bursts the region; both lines change while the burst is held
    $display("[%0d] mem-review-4: INVAL while a region burst is in flight", ceu_obs::cycle);
    env.mem.hold_reads = 1;
    read_lines(env, 0, full, region);
    while (!env.mem.performed_read(region + 64) && polls++ < 5000) @(posedge env.ctl_vif.clk);
    ceu_obs::check(env.mem.performed_read(region) && env.mem.performed_read(region + 64),
                   "mem-review-4: the full load of line A did not read the whole region");
    rewrite_lines(env, region, 2, 1);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_INVAL);
    polls = 0;
    do begin
      read_reg(env, 0, `CEU_REG_C_CTRL, value);
      polls++;
    end while (value[4] && polls < 1000);
    ceu_obs::check(!value[4], "mem-review-4: INVAL still busy");
    env.mem.hold_reads = 0;
    env.wait_done();
    env.settle();

    // Neither the requested nor the unrequested line may have been installed
    $display("[%0d] mem-review-4: both lines read after the invalidation", ceu_obs::cycle);
    read_lines(env, 0, both, region);
    env.wait_done();
    env.settle();

    // Lines installed now are invalidated by ENABLE
    $display("[%0d] mem-review-4: ENABLE over installed lines", ceu_obs::cycle);
    rewrite_lines(env, region, 2, 2);
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_DISABLE);
    wait_state(env, 0, `CEU_CTX_DISABLED);
    env.enable(0);
    read_lines(env, 0, both, region);
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // mem-r3: halt and re-enable over changed memory and a moved window
  // ------------------------------------------------------------------
  static task r3_reenable(ceu_env env);
    ceu_prog writer = env.new_program();
    ceu_prog spin = env.new_program();
    ceu_prog global_reader = line_reader(env, 4);
    ceu_prog slm_reader = line_reader(env, 4, 1);
    logic [31:0] rows[$][16];
    logic [31:0] row[16];
    logic [31:0] lines = global_base + 32'h2000;
    int loop_at;
    mem_setup(env, 1);
    env.set_slm_window(1, 8192, 12288);
    env.enable(1);
    preload_lines(env, lines, 4, 0);

    // Context 1 fills four SLM lines and caches four global lines
    for (int l = 0; l < 4; l++) begin
      void'(writer.add(ceu_prog::st(0, 64 * l, 8 + l, `CEU_SIZE_B32, 1)));
      void'(writer.add(ceu_prog::ld(16 + l, 1, 64 * l, `CEU_SIZE_B32)));
    end
    void'(writer.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(writer));
    lanes(row, 0, 4);
    rows.push_back(row);
    lanes(row, lines, 4);
    rows.push_back(row);
    for (int j = 2; j < 12; j++) begin
      foreach (row[c]) row[c] = ceu_rand::next() | 1;
      rows.push_back(row);
    end
    env.send(rows_packet(env, 1, writer, 16'hFFFF, 4, rows));
    env.wait_done();

    // Halt context 1 by a kill of a spinning warp
    loop_at = spin.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    void'(spin.add(ceu_prog::alu_imm(`CEU_OP_IADD, 2, 2, 1)));
    void'(spin.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, spin.base + 16)));
    spin.set_target(loop_at, spin.here());
    void'(spin.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(spin));
    env.send(env.packet(1, spin.base, 16'hFFFF, 1, 0));
    for (int waited = 0; waited < 5000 && env.scoreboard.launches < 2; waited++)
      @(posedge env.ctl_vif.clk);
    ceu_obs::check(env.scoreboard.launches == 2, "mem-r3: the spinning warp was not launched");
    repeat (200) @(posedge env.ctl_vif.clk);
    $display("[%0d] mem-r3: kill context 1", ceu_obs::cycle);
    env.scoreboard.killed[1]   = 1;
    env.scoreboard.draining[1] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(1, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
    env.wait_done();
    wait_state(env, 1, `CEU_CTX_HALTED);
    env.settle();

    // New memory, a moved window, and the old window handed to context 2
    $display("[%0d] mem-r3: memory rewritten, window moved, context 1 enabled again",
             ceu_obs::cycle);
    preload_lines(env, lines, 4, 3);
    env.set_slm_window(1, 12288, 16384);
    env.set_slm_window(2, 8192, 12288);
    env.enable(1);
    env.enable(2);
    read_lines(env, 1, global_reader, lines);
    read_lines(env, 1, slm_reader, 0);
    read_lines(env, 2, slm_reader, 0);
    env.wait_done();
    slm_dump(env, 1, 0, 64);
    slm_dump(env, 2, 0, 64);
  endtask

  // ------------------------------------------------------------------
  // mem-r4: exclusive atomics against slaves that refuse or fail them
  // ------------------------------------------------------------------
  static task r4_case(ceu_env env, string what, ceu_mem_fault_e kind, int phases, int fails,
                      int retry, logic [7:0] code);
    ceu_prog prog = env.new_program();
    logic [31:0] addr = global_base + 32'h6000 + 32'h100 * ceu_rand::range(0, 15);
    logic [31:0] old = ceu_rand::next();
    logic [31:0] add = ceu_rand::next() | 1;
    logic [31:0] rows[$][16];
    logic [31:0] row[16];
    ceu_mem_region_t region;
    logic [31:0] value;
    int reads;
    int reads_before;
    int writes_before;
    $display("[%0d] mem-r4: %s", ceu_obs::cycle, what);
    env.apb.write(`CEU_REG_RETRY, retry);
    env.preload(addr, old);
    region.lo = addr & ~32'h3F;
    region.hi = region.lo + 63;
    region.kind = kind;
    region.phases = phases;
    region.fails = fails;
    env.mem.regions = {region};

    // Count this case's exclusive accesses alone, because another case may have used the line
    reads_before = env.mem.count(addr, 0, 1);
    writes_before = env.mem.count(addr, 1, 1);
    void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 16, 0, 0, 8)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    foreach (row[c]) row[c] = addr;
    rows.push_back(row);
    for (int j = 1; j < 9; j++) begin
      foreach (row[c]) row[c] = add;
      rows.push_back(row);
    end
    if (code != `CEU_FAULT_NONE) begin
      env.scoreboard.mem_faults_allowed[0] = 1;
      env.scoreboard.draining[0] = 1;
    end
    env.send(rows_packet(env, 0, prog, 16'h0001, 4, rows));
    env.wait_done();

    // Exactly one update, or none with the fault
    reads = env.mem.count(addr, 0, 1) - reads_before;
    value = env.mem.read_word(addr);
    if (code == `CEU_FAULT_NONE) begin
      ceu_obs::check(value == old + add, $sformatf("%s: memory %h, expected one update to %h", what,
                                                   value, old + add));
    end else begin
      ceu_obs::check(value == old, $sformatf("%s: memory %h, expected no update of %h", what,
                                             value, old));
      ceu_obs::check(env.scoreboard.mem_fault_code[0] == code, $sformatf(
                     "%s: the atomic retired with code %0d, expected %0d", what,
                     env.scoreboard.mem_fault_code[0], code));
      expect_fault(env, 0, code, addr, 1, what, addr & ~32'h3F);
    end
    if (code == `CEU_FAULT_RETRY)
      ceu_obs::check(reads == retry + 1, $sformatf(
                     "%s: %0d exclusive reads with a retry limit of %0d", what, reads, retry));
    else if (fails > 0)
      ceu_obs::check(reads == fails + 1, $sformatf(
                     "%s: %0d exclusive reads for %0d failing writes", what, reads, fails));
    else
      ceu_obs::check(reads == 1, $sformatf("%s: %0d exclusive reads, expected one", what, reads));
    if (kind == CEU_MEM_NO_EXCL || (phases & `CEU_MEM_PH_EXREAD) != 0)
      ceu_obs::check(env.mem.count(addr, 1, 1) == writes_before, $sformatf(
                     "%s: an exclusive write followed a failed exclusive read", what));
    env.mem.regions = {};
    env.scoreboard.mem_faults_allowed[0] = 0;
    if (code != `CEU_FAULT_NONE) env.enable(0);
  endtask

  static task r4_atomics(ceu_env env);
    mem_setup(env, 1);
    r4_case(env, "no exclusive support", CEU_MEM_NO_EXCL, 0, 0, 16, `CEU_FAULT_NO_EXCL);
    r4_case(env, "SLVERR on the exclusive read", CEU_MEM_SLVERR, `CEU_MEM_PH_EXREAD, 0, 16,
            `CEU_FAULT_DATA);
    r4_case(env, "DECERR on the exclusive read", CEU_MEM_DECERR, `CEU_MEM_PH_EXREAD, 0, 16,
            `CEU_FAULT_DATA);
    r4_case(env, "SLVERR on the exclusive write", CEU_MEM_SLVERR, `CEU_MEM_PH_EXWRITE, 0, 16,
            `CEU_FAULT_DATA);
    r4_case(env, "monitor always cleared, retry limit 2", CEU_MEM_EXCL_FAIL, 0, -1, 2,
            `CEU_FAULT_RETRY);
    r4_case(env, "monitor cleared twice, retry limit 2", CEU_MEM_EXCL_FAIL, 0, 2, 2,
            `CEU_FAULT_NONE);
    r4_case(env, "monitor cleared once, retry limit 0", CEU_MEM_EXCL_FAIL, 0, 1, 0,
            `CEU_FAULT_RETRY);
  endtask

  // ------------------------------------------------------------------
  // mem-r5: region burst against a store, and an atomic marking a fill
  // ------------------------------------------------------------------
  static task r5_region(ceu_env env);
    ceu_prog prog = env.new_program();
    env.mem.read_latency_min = 100;
    env.mem.read_latency_max = 200;
    env.mem.write_latency_min = 1;
    env.mem.write_latency_max = 3;
    mem_setup(env, 2);

    // Store to B, full load of A, load of B; full load of C, atomic on D, load of D
    void'(prog.add(ceu_prog::st(1, 0, 8, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ld(16, 0, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ld(17, 1, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ld(18, 2, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 19, 3, 0, 9)));
    void'(prog.add(ceu_prog::ld(20, 3, 0, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    for (int w = 0; w < 8; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] base = global_base + 32'h1_0000 * w;
      preload_lines(env, base, 4, 0);
      lanes(row, base, 4);
      rows.push_back(row);
      lanes(row, base + 64, 4);
      rows.push_back(row);
      lanes(row, base + 128, 4);
      rows.push_back(row);
      lanes(row, base + 192, 4);
      rows.push_back(row);
      for (int j = 4; j < 10; j++) begin
        foreach (row[c]) row[c] = ceu_rand::next();
        rows.push_back(row);
      end
      env.send(rows_packet(env, w % 2, prog, 16'hFFFF, 4, rows));
    end
    env.wait_done();
    $display("mem-r5: %s", env.mem.summary());
  endtask

  // ------------------------------------------------------------------
  // mem-r10: a faulting SLM access keeps a younger global store out of memory
  // ------------------------------------------------------------------
  static task r10_case(ceu_env env, int ctx, string what, logic [31:0] slm_offset,
                       logic [7:0] code);
    ceu_prog prog = env.new_program();
    logic [31:0] rows[$][16];
    logic [31:0] row[16];
    logic [31:0] target = global_base + 32'h7000 + 32'h100 * ctx;
    logic [31:0] fault_at;
    $display("[%0d] mem-r10: %s", ceu_obs::cycle, what);
    preload_lines(env, target, 1, 0);
    void'(prog.add(ceu_prog::st(0, slm_offset, 8, `CEU_SIZE_B32, 1)));
    void'(prog.add(ceu_prog::st(1, 0, 9, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    lanes(row, 0, 4);
    rows.push_back(row);
    lanes(row, target, 4);
    rows.push_back(row);
    for (int j = 2; j < 10; j++) begin
      foreach (row[c]) row[c] = ceu_rand::next();
      rows.push_back(row);
    end
    env.send(rows_packet(env, ctx, prog, 16'hFFFF, 4, rows));
    env.wait_done();
    fault_at = env.scoreboard.fault_addr[ctx];
    expect_fault(env, ctx, code, fault_at, 1, what, fault_at + env.scoreboard.memref.slm_base[ctx]);
    ceu_obs::check(env.mem.count(target, 1, 0) == 0, $sformatf(
                   "%s: the younger global store reached the data master", what));
  endtask

  static task r10_precise(ceu_env env);
    env.scoreboard.expected_faults = 3;
    mem_setup(env, 3);
    r10_case(env, 0, "SLM store past the window", window_bytes, `CEU_FAULT_SLM_BOUNDS);
    r10_case(env, 1, "SLM store below the window", 32'hFFFF_FFC0, `CEU_FAULT_SLM_BOUNDS);
    r10_case(env, 2, "misaligned SLM store", 2, `CEU_FAULT_MISALIGNED);
  endtask

  // ------------------------------------------------------------------
  // mem-kill-slm: a kill with loads outstanding beside another context's SLM atomics
  // ------------------------------------------------------------------
  static task kill_slm(ceu_env env);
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

    // Context 0: global loads, and SLM atomics at offset 128, which is bank 0 as is offset 128
    // of context 1 (its window starts at 4096)
    for (int i = 0; i < 6; i++) begin
      void'(loader.add(ceu_prog::ld(16 + i, 0, 64 * i, `CEU_SIZE_B32)));
      void'(loader.add(ceu_prog::atom(`CEU_ATOM_ADD, 24 + i % 4, 1, 0, 8 + i % 2, 0, 1)));
    end
    void'(loader.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    void'(loader.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(loader));

    // Context 1: a loop of SLM atomics, every channel on one word of banks 0 and 1
    open_counted_loop(atomics, loop_at, body);
    void'(atomics.add(ceu_prog::atom(`CEU_ATOM_ADD, 16, 1, 0, 8, 0, 1)));
    void'(atomics.add(ceu_prog::atom(`CEU_ATOM_ADD, 17, 1, 4, 9, 0, 1)));
    close_counted_loop(env, atomics, loop_at, body, 32);

    // Hold every read response, so that the loads are still outstanding at the kill
    env.mem.hold_reads = 1;
    for (int w = 0; w < 4; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] base = global_base + 32'h1_0000 * w;
      preload_lines(env, base, 6, 0);
      lanes(row, base, 4);
      rows.push_back(row);
      foreach (row[c]) row[c] = 128;
      rows.push_back(row);
      for (int j = 2; j < 10; j++) begin
        foreach (row[c]) row[c] = ceu_rand::range(1, 1000);
        rows.push_back(row);
      end
      env.send(rows_packet(env, 0, loader, 16'hFFFF, 4, rows));
      env.send(rows_packet(env, 1, atomics, 16'hFFFF, 4, rows));
    end

    // Kill context 0 once its reads have stopped growing, with every warp's loads out
    while (stable < 200 && waited++ < 10000) begin
      @(posedge env.ctl_vif.clk);
      if (env.mem.reads_outstanding(0) == held && held > 0) stable++;
      else stable = 0;
      held = env.mem.reads_outstanding(0);
    end
    atomics_at_kill = env.scoreboard.mem_retires_ctx[1];
    $display("[%0d] mem-kill-slm: kill context 0 with %0d reads held, after %0d SLM atomics %s",
             ceu_obs::cycle, held, atomics_at_kill, "of context 1");
    ceu_obs::check(held >= 4, $sformatf(
                   "mem-kill-slm: %0d reads of context 0 outstanding, fewer than one per warp", held));
    ceu_obs::check(atomics_at_kill > 0 && atomics_at_kill < 4 * 64, $sformatf(
                   "mem-kill-slm: %0d of context 1's 256 SLM atomics retired at the kill",
                   atomics_at_kill));
    env.scoreboard.killed[0]   = 1;
    env.scoreboard.draining[0] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);

    // The context may not halt, nor signal kill-done, while its fills are held
    repeat (300) @(posedge env.ctl_vif.clk);
    env.apb.read(`CEU_REG_CTX_STATE, value);
    ceu_obs::check(value[2:0] == `CEU_CTX_DRAINING, $sformatf(
                   "mem-kill-slm: context 0 in state %0d with %0d reads outstanding", value[1:0],
                   env.mem.reads_outstanding(0)));
    env.apb.read(`CEU_REG_IRQ_STATUS, value);
    ceu_obs::check(!value[4], $sformatf(
                   "mem-kill-slm: kill-done with %0d reads outstanding (IRQ_STATUS %h)",
                   env.mem.reads_outstanding(0), value));
    env.mem.hold_reads = 0;
    env.wait_done();
    wait_state(env, 0, `CEU_CTX_HALTED);
    ceu_obs::check(env.mem.outstanding_of(0) == 0, $sformatf(
                   "mem-kill-slm: context 0 halted with %0d transactions outstanding",
                   env.mem.outstanding_of(0)));
    $display("[%0d] mem-kill-slm: context 0 halted, %0d of its loads dropped", ceu_obs::cycle,
             env.scoreboard.loads_dropped[0]);

    // Every load of context 0 waited for a held fill, so each must end without its write
    ceu_obs::check(env.scoreboard.loads_written[0] == 0 && env.scoreboard.loads_dropped[0] > 0,
                   $sformatf("mem-kill-slm: %0d loads of context 0 written and %0d dropped",
                             env.scoreboard.loads_written[0], env.scoreboard.loads_dropped[0]));
    ceu_obs::check(env.scoreboard.mem_retires_ctx[1] == 4 * 64, $sformatf(
                   "mem-kill-slm: %0d SLM atomics of context 1 retired, expected 256",
                   env.scoreboard.mem_retires_ctx[1]));
    read_reg(env, 0, `CEU_REG_C_FCAUSE, value);
    ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_KILL, $sformatf(
                   "mem-kill-slm: kill record %h", value));
    env.apb.read(`CEU_REG_CTX_STATE, value);
    ceu_obs::check(value[6:4] == `CEU_CTX_ENABLED, "mem-kill-slm: context 1 stopped");
    slm_dump(env, 1, 128, 16);
  endtask

  // ------------------------------------------------------------------
  // mem-isolation: windows side by side, accesses at their edges
  // ------------------------------------------------------------------
  static task isolation(ceu_env env);
    logic [31:0] limits[4] = '{4096, 8192, 8320, 12288};
    logic [31:0] bases[4] = '{0, 4096, 8192, 8320};
    ceu_prog probe = env.new_program();
    env.reset();
    env.start();
    env.scoreboard.lsu_built = 1;
    for (int c = 0; c < 4; c++) begin
      env.set_slm_window(c, bases[c], limits[c]);
      env.enable(c);
    end

    // Each context writes the first and last bytes of its window and reads them back
    for (int c = 0; c < 4; c++) begin
      ceu_prog prog = env.new_program();
      logic [31:0] size = limits[c] - bases[c];
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      void'(prog.add(ceu_prog::st(0, 0, 8, `CEU_SIZE_B32, 1)));
      void'(prog.add(ceu_prog::st(0, size - 64, 9, `CEU_SIZE_B32, 1)));
      void'(prog.add(ceu_prog::st(1, size - 16, 10, `CEU_SIZE_U8, 1)));
      void'(prog.add(ceu_prog::st(2, size - 128, 12, `CEU_SIZE_B64, 1)));
      void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 20, 0, 64, 11, 0, 1)));
      void'(prog.add(ceu_prog::ld(16, 0, 0, `CEU_SIZE_B32, 1)));
      void'(prog.add(ceu_prog::ld(17, 0, size - 64, `CEU_SIZE_B32, 1)));
      void'(prog.add(ceu_prog::ld(18, 1, size - 16, `CEU_SIZE_S8, 1)));
      void'(prog.add(ceu_prog::ld(22, 2, size - 128, `CEU_SIZE_B64, 1)));
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
      void'(env.load(prog));
      lanes(row, 0, 4);
      rows.push_back(row);
      lanes(row, 0, 1);
      rows.push_back(row);
      lanes(row, 0, 8);
      rows.push_back(row);
      for (int j = 3; j < 16; j++) begin
        foreach (row[c2]) row[c2] = ceu_rand::next() ^ (c << 28);
        rows.push_back(row);
      end
      env.send(rows_packet(env, c, prog, 16'hFFFF, 4, rows));
    end
    env.wait_done();
    for (int c = 0; c < 4; c++) begin
      slm_dump(env, c, 0, 32);
      slm_dump(env, c, limits[c] - bases[c] - 128, 32);
    end

    // A load one word past each window faults and reads nothing
    env.scoreboard.expected_faults = 4;
    void'(probe.add(ceu_prog::ld(16, 0, 0, `CEU_SIZE_B32, 1)));
    void'(probe.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(probe));
    for (int c = 0; c < 4; c++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] size = limits[c] - bases[c];
      foreach (row[c2]) row[c2] = size - 4 + 4 * (c2 == 15);
      rows.push_back(row);
      env.send(rows_packet(env, c, probe, 16'hFFFF, 4, rows));
      env.wait_done();
      expect_fault(env, c, `CEU_FAULT_SLM_BOUNDS, size, 1, "SLM load past the window",
                   limits[c]);
    end
  endtask

  // ------------------------------------------------------------------
  // mem-random: random load, store and atomic mixes in every mode
  // ------------------------------------------------------------------
  static task random_mixes(ceu_env env);
    logic [1:0] modes[3] = '{`CEU_MODE_OFF, `CEU_MODE_BCC, (`CEU_MODE_SCC)};
    mem_setup(env, 4, 4096);

    // Preload once. A later round starts from what memory and the L1 hold, because a preload
    // behind the L1 leaves its lines stale without an invalidation.
    preload_random_areas(env, 16);
    foreach (modes[m]) begin
      set_mode(env, modes[m]);
      random_traffic(env, 4, 4, 40);
      env.wait_done();
      for (int c = 0; c < 4; c++) slm_dump(env, c, 0, 1024);
      $display("[%0d] mem-random: mode %s done, %s", ceu_obs::cycle, mode_name(modes[m]),
               env.mem.summary());
    end
  endtask

  // ------------------------------------------------------------------
  // mem-backpressure: random stalls on all five channels
  // ------------------------------------------------------------------
  static task backpressure(ceu_env env);
    env.mem.ar_stall_percent = 70;
    env.mem.aw_stall_percent = 70;
    env.mem.w_stall_percent = 70;
    env.mem.r_gap_percent = 70;
    env.mem.b_gap_percent = 70;
    env.mem.response_delay_max = 30;
    mem_setup(env, 2, 4096);
    preload_random_areas(env, 8);
    random_traffic(env, 2, 4, 40);
    env.wait_done();
    for (int c = 0; c < 2; c++) slm_dump(env, c, 0, 1024);
  endtask

  // ------------------------------------------------------------------
  // mem-reset: reset with transactions outstanding, then a transfer on every input port at once
  // ------------------------------------------------------------------
  static task reset_traffic(ceu_env env);
    ceu_prog reader = line_reader(env, 4);
    process senders[$];
    int waited = 0;
    ceu_warp_packet late;
    reset_apb_e apb;
    env.mem.read_latency_min = 50;
    env.mem.read_latency_max = 300;
    mem_setup(env, 2, 4096);
    for (int round = 0; round < 2; round++) begin
      preload_random_areas(env, 8);
      waited = 0;
      senders = {};
      fork
        begin
          senders.push_back(process::self());
          random_traffic(env, 2, 4, 40);
        end
      join_none
      while (env.mem.outstanding() < 4 && waited++ < 20000) @(posedge env.ctl_vif.clk);
      repeat (ceu_rand::range(0, 100)) @(posedge env.ctl_vif.clk);
      $display("[%0d] mem-reset: reset with %0d transactions outstanding, round %0d",
               ceu_obs::cycle, env.mem.outstanding(), round);
      ceu_obs::check(env.mem.outstanding() > 0, "mem-reset: nothing outstanding at the reset");

      // Reset, dropping every transaction, then stray responses, a header and an APB access
      apb = round ? APB_READ_AT_RELEASE : APB_WRITE_IN_RESET;
      enter_reset(env, senders, ceu_rand::range(1, 8), apb);
      ceu_obs::clear();
      env.scoreboard = new(env.ifetch, env.variant_c, env.mem);
      env.scoreboard.lsu_built = 1;
      env.scoreboard.expected_drops = 1;
      late = env.packet(round, reader.base, 16'hFFFF, 4, round);
      leave_reset(env, "mem-reset", late, apb);
      env.wait_done();
      check_after_reset(env, "mem-reset", late);

      // Loads of lines never touched before the reset, then the contexts for the next round
      for (int c = 0; c < 2; c++) begin
        env.set_slm_window(c, 4096 * c, 4096 * (c + 1));
        env.enable(c);
      end
      preload_lines(env, shared_base + 32'h10_0000 * (round + 1), 4, 2);
      read_lines(env, 0, reader, shared_base + 32'h10_0000 * (round + 1));
      env.wait_done();
      env.settle();
      env.scoreboard.check_users();
    end
  endtask

  // ------------------------------------------------------------------
  // mem-errors: SLVERR and DECERR on a load, a store and an atomic
  // ------------------------------------------------------------------
  static task errors(ceu_env env);
    ceu_mem_fault_e kinds[2] = '{CEU_MEM_SLVERR, CEU_MEM_DECERR};
    logic [127:0] ops[3];
    string op_names[3] = '{"load", "store", "atomic"};
    mem_setup(env, 1);
    ops[0] = ceu_prog::ld(16, 0, 0, `CEU_SIZE_B32);
    ops[1] = ceu_prog::st(0, 0, 8, `CEU_SIZE_B32);
    ops[2] = ceu_prog::atom(`CEU_ATOM_ADD, 16, 0, 0, 8);
    foreach (kinds[k])
    foreach (ops[o]) begin
      ceu_prog prog = env.new_program();
      string what = $sformatf("%s on a %s", k ? "DECERR" : "SLVERR", op_names[o]);
      logic [31:0] addr = global_base + 32'h9000 + 32'h100 * (3 * k + o) + 32'h10;
      logic [31:0] old = ceu_rand::next();
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      ceu_mem_region_t region;
      $display("[%0d] mem-errors: %s", ceu_obs::cycle, what);
      env.preload(addr, old);
      region.lo = addr & ~32'h3F;
      region.hi = region.lo + 63;
      region.kind = kinds[k];
      region.phases = `CEU_MEM_PH_ALL;
      region.fails = 0;
      env.mem.regions = {region};
      void'(prog.add(ops[o]));
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
      void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
      void'(env.load(prog));
      foreach (row[c]) row[c] = addr;
      rows.push_back(row);
      for (int j = 1; j < 9; j++) begin
        foreach (row[c]) row[c] = ceu_rand::next();
        rows.push_back(row);
      end
      env.scoreboard.mem_faults_allowed[0] = 1;
      env.scoreboard.draining[0] = 1;
      env.scoreboard.mem_fault_code[0] = 0;
      env.send(rows_packet(env, 0, prog, 16'h0001, 4, rows));
      env.wait_done();
      ceu_obs::check(env.scoreboard.mem_fault_code[0] == `CEU_FAULT_DATA, $sformatf(
                     "%s: the instruction retired with code %0d", what,
                     env.scoreboard.mem_fault_code[0]));
      ceu_obs::check(env.mem.read_word(addr) == old, $sformatf("%s: memory changed to %h", what,
                                                               env.mem.read_word(addr)));
      expect_fault(env, 0, `CEU_FAULT_DATA, addr, 1, what, addr & ~32'h3F);
      env.mem.regions = {};
      env.scoreboard.mem_faults_allowed[0] = 0;
      env.enable(0);
    end
  endtask

  // ------------------------------------------------------------------
  // Shared load-store port: rates of one context beside another
  // ------------------------------------------------------------------

  // Memory timing of the rate tests: 170 cycles to the first beat, no stalls
  static function void rate_timing(ceu_env env);
    env.mem.fixed_latency = 170;
    env.mem.ar_stall_percent = 0;
    env.mem.r_gap_percent = 0;
    env.done.stall_percent = 0;
    env.dispatch.gap_percent = 0;
  endfunction

  // What a rate counts
  typedef enum int {
    COUNT_MEMORY  = 0,
    COUNT_LOADS   = 1,
    COUNT_SAMPLES = 2
  } rate_kind_e;

  static function longint unsigned retired_of(ceu_env env, int ctx, int kind);
    case (kind)
      COUNT_LOADS: return env.scoreboard.loads_written[ctx] + env.scoreboard.loads_dropped[ctx];
      COUNT_SAMPLES: return ceu_msg_model::samples_ctx[ctx];
      default: return env.scoreboard.mem_retires_ctx[ctx];
    endcase
  endfunction

  static function string kind_name(int kind);
    case (kind)
      COUNT_LOADS: return "loads";
      COUNT_SAMPLES: return "SAMPLEs";
      default: return "memory instructions";
    endcase
  endfunction

  static task wait_launches(ceu_env env, longint unsigned count, string what);
    int waited = 0;
    while (env.scoreboard.launches < count && waited++ < 20000) @(posedge env.ctl_vif.clk);
    ceu_obs::check(env.scoreboard.launches >= count, $sformatf(
                   "%s: %0d warps launched, expected %0d", what, env.scoreboard.launches, count));
  endtask

  // Memory instructions, loads or SAMPLEs of a context retired per cycle over a window that
  // starts `warmup` cycles after the call. No warp may end before the window closes, because
  // the rate must be that of a saturated run.
  static task retire_rate(ceu_env env, int ctx, int kind, string what, int warmup, int window,
                          output real rate);
    longint unsigned ended = env.scoreboard.done_beats;
    longint unsigned first;
    repeat (warmup) @(posedge env.ctl_vif.clk);
    first = retired_of(env, ctx, kind);
    repeat (window) @(posedge env.ctl_vif.clk);
    rate = real'(retired_of(env, ctx, kind) - first) / real'(window);
    $display("[%0d] %s: context %0d retired %.4f %s per cycle over %0d cycles", ceu_obs::cycle,
             what, ctx, rate, kind_name(kind), window);
    ceu_obs::check(env.scoreboard.done_beats == ended, $sformatf(
                   "%s: a warp ended inside the window, so the run was not saturated", what));
  endtask

  static task compare_rates(string test, real alone, real shared);
    $display("%s: alone %.4f per cycle, shared %.4f per cycle, %.1f%% of alone", test, alone,
             shared, (alone > 0.0) ? 100.0 * shared / alone : 0.0);
    ceu_obs::check(alone > 0.0 && shared >= 0.75 * alone, $sformatf(
                   "%s: shared rate %.4f is below 75%% of the rate alone (%.4f)", test, shared,
                   alone));
  endtask

  // Warps of one program, each with its own stream at r0 (and output at r1, data in r2)
  static task send_streams(ceu_env env, int ctx, ceu_prog prog, int warps, logic [31:0] base,
                           int lines);
    for (int w = 0; w < warps; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] stream = base + 32'h1_0000 * w;
      preload_lines(env, stream, lines, 0);
      lanes(row, stream, 4);
      rows.push_back(row);
      lanes(row, stream + 32'h8000, 4);
      rows.push_back(row);
      foreach (row[c]) row[c] = ceu_rand::next();
      rows.push_back(row);
      env.send(rows_packet(env, ctx, prog, 16'hFFFF, 4, rows));
    end
  endtask

  // ------------------------------------------------------------------
  // mem-share-light: a busy stream beside one warp with eight loads at a time
  // ------------------------------------------------------------------
  static task share_light(ceu_env env);
    int unroll = 6;
    int iterations = 48;
    ceu_prog stream = load_loop(env, unroll, iterations, 64 * unroll);
    ceu_prog light = load_loop(env, 8, 64, 64 * 8, 1);
    real alone;
    real shared;
    rate_timing(env);
    mem_setup(env, 2);

    // Context 0 alone
    $display("[%0d] mem-share-light: context 0 alone", ceu_obs::cycle);
    send_streams(env, 0, stream, 15, stream_base, unroll * iterations);
    wait_launches(env, 15, "mem-share-light");
    retire_rate(env, 0, 0, "mem-share-light alone", 1500, 5000, alone);
    env.wait_done();
    env.settle();

    // The light warp first, then the same stream on new lines
    $display("[%0d] mem-share-light: context 0 beside context 1", ceu_obs::cycle);
    send_streams(env, 1, light, 1, stream_base + 32'h0800_0000, 8 * 64);
    send_streams(env, 0, stream, 15, stream_base + 32'h1000_0000, unroll * iterations);
    wait_launches(env, 31, "mem-share-light");
    retire_rate(env, 0, 0, "mem-share-light shared", 1500, 5000, shared);
    compare_rates("mem-share-light", alone, shared);
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // mem-slm-block: global loads beside SLM atomics that keep the SLM queue full
  // ------------------------------------------------------------------

  // Atomic adds of all 16 channels on the warp's own SLM word at r1, `unroll` to a pass
  static function ceu_prog slm_atomic_loop(ceu_env env, int unroll, int iterations);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < unroll; i++)
    void'(prog.add(ceu_prog::atom(`CEU_ATOM_ADD, 16 + i, 1, 0, 8, 0, 1)));
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  static task slm_block(ceu_env env);
    int unroll = 6;
    int iterations = 64;
    ceu_prog stream = load_loop(env, unroll, iterations, 64 * unroll);
    ceu_prog atomics = slm_atomic_loop(env, 8, 20);
    real alone;
    real shared;
    rate_timing(env);
    mem_setup(env, 2);

    // Context 1 alone
    $display("[%0d] mem-slm-block: context 1 alone", ceu_obs::cycle);
    send_streams(env, 1, stream, 12, stream_base, unroll * iterations);
    wait_launches(env, 12, "mem-slm-block");
    retire_rate(env, 1, 1, "mem-slm-block alone", 1500, 5000, alone);
    env.wait_done();
    env.settle();

    // Four warps of context 0 fill the SLM queue before the stream starts again
    $display("[%0d] mem-slm-block: context 1 beside SLM atomics of context 0", ceu_obs::cycle);
    for (int w = 0; w < 4; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      foreach (row[c]) row[c] = 0;
      rows.push_back(row);
      foreach (row[c]) row[c] = 4 * w;
      rows.push_back(row);
      for (int j = 2; j < 9; j++) begin
        foreach (row[c]) row[c] = ceu_rand::range(1, 1000);
        rows.push_back(row);
      end
      env.send(rows_packet(env, 0, atomics, 16'hFFFF, 4, rows));
    end
    wait_launches(env, 16, "mem-slm-block");
    repeat (300) @(posedge env.ctl_vif.clk);
    send_streams(env, 1, stream, 12, stream_base + 32'h1000_0000, unroll * iterations);
    wait_launches(env, 28, "mem-slm-block");
    retire_rate(env, 1, 1, "mem-slm-block shared", 1500, 5000, shared);
    ceu_obs::check(env.scoreboard.mem_retires_ctx[0] < 4 * 8 * 20, $sformatf(
                   "mem-slm-block: the SLM atomics of context 0 ended before the window closed"));
    compare_rates("mem-slm-block", alone, shared);
    env.wait_done();
    slm_dump(env, 0, 0, 16);
  endtask

  // ------------------------------------------------------------------
  // mem-slm-miss-full: SLM loads beside global loads that hold every miss entry
  // ------------------------------------------------------------------

  // Loads of `unroll` words a pass, load i at r0 + stride * i, with r0 stepped past every load
  // of the pass
  static function ceu_prog strided_loop(ceu_env env, int unroll, int iterations, int stride);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < unroll; i++)
    void'(prog.add(ceu_prog::ld(8 + i, 0, stride * i, `CEU_SIZE_B32)));
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 0, 0, stride * unroll)));
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  // Loads of one word from each of 16 regions, `unroll` to a pass, with channel c of load i at
  // r0 + 2048 * i + 128 * c. Each line read is the only one of its region, so every
  // instruction needs 16 miss entries, and each entry in use has exactly one read outstanding.
  static function ceu_prog gather_loop(ceu_env env, int unroll, int iterations);
    return strided_loop(env, unroll, iterations, 2048);
  endfunction

  // Warps of the gather loop, each on a 64 KiB area of its own
  static task send_gathers(ceu_env env, int ctx, ceu_prog prog, int warps, logic [31:0] base,
                           int loads);
    for (int w = 0; w < warps; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      logic [31:0] area = base + 32'h1_0000 * w;
      for (int l = 0; l < loads; l++)
      for (int c = 0; c < 16; c++) begin
        logic [31:0] addr = area + 2048 * l + 128 * c;
        env.preload(addr, pattern(addr, 0));
      end
      lanes(row, area, 128);
      rows.push_back(row);
      env.send(rows_packet(env, ctx, prog, 16'hFFFF, 4, rows));
    end
  endtask

  // Stores of r1 to the warp's own SLM area at r0, then SLM loads of 16 consecutive words
  // from it, `unroll` to a pass
  static function ceu_prog slm_load_loop(ceu_env env, int unroll, int iterations);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    for (int i = 0; i < unroll; i++)
    void'(prog.add(ceu_prog::st(0, 64 * i, 1, `CEU_SIZE_B32, 1)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_FENCE)));
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < unroll; i++)
    void'(prog.add(ceu_prog::ld(8 + i, 0, 64 * i, `CEU_SIZE_B32, 1)));
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  static task send_slm_loaders(ceu_env env, int ctx, ceu_prog prog, int warps, int unroll);
    for (int w = 0; w < warps; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      lanes(row, 64 * unroll * w, 4);
      rows.push_back(row);
      foreach (row[c]) row[c] = ceu_rand::next();
      rows.push_back(row);
      env.send(rows_packet(env, ctx, prog, 16'hFFFF, 4, rows));
    end
  endtask

  // Wait until the reads of a context outstanding at the data port fill the miss entries
  static task wait_entries_full(ceu_env env, int ctx, string what);
    int waited = 0;
    while (env.mem.reads_outstanding(ctx) < `CEU_MISS_ENTRIES && waited++ < 20000)
      @(posedge env.ctl_vif.clk);
    $display("[%0d] %s: context %0d has %0d reads outstanding", ceu_obs::cycle, what, ctx,
             env.mem.reads_outstanding(ctx));
    ceu_obs::check(env.mem.reads_outstanding(ctx) >= `CEU_MISS_ENTRIES, $sformatf(
                   "%s: context %0d never had %0d reads outstanding", what, ctx,
                   `CEU_MISS_ENTRIES));
  endtask

  // Reads of a context outstanding at the data port in every cycle of a window that starts
  // `warmup` cycles on. With the gather loop each read is the only one of its miss entry, so
  // the count is the number of entries that wait for memory. An entry is briefly free between
  // the last beat of its fill and the next miss, so the mean stays a little under the limit.
  static task watch_entries(ceu_env env, int ctx, string what, int warmup, int window);
    int low = `CEU_MISS_ENTRIES;
    int high = 0;
    int full = 0;
    longint unsigned sum = 0;
    real mean;
    repeat (warmup) @(posedge env.ctl_vif.clk);
    repeat (window) begin
      int count;
      @(posedge env.ctl_vif.clk);
      count = env.mem.reads_outstanding(ctx);
      sum += count;
      if (count < low) low = count;
      if (count > high) high = count;
      if (count >= `CEU_MISS_ENTRIES) full++;
    end
    mean = real'(sum) / real'(window);
    $display("[%0d] %s: context %0d reads outstanding over %0d cycles: lowest %0d, mean %.1f, highest %0d, all %0d miss entries waiting in %0d cycles",
             ceu_obs::cycle, what, ctx, window, low, mean, high, `CEU_MISS_ENTRIES, full);
    ceu_obs::check(high <= `CEU_MISS_ENTRIES, $sformatf(
                   "%s: %0d reads outstanding, more than the %0d miss entries allow", what, high,
                   `CEU_MISS_ENTRIES));
    ceu_obs::check(mean >= 0.9 * `CEU_MISS_ENTRIES, $sformatf(
                   "%s: mean of %.1f reads outstanding, so the load did not hold every miss entry",
                   what, mean));
  endtask

  static task slm_miss_full(ceu_env env);
    int unroll = 8;
    ceu_prog loaders = slm_load_loop(env, unroll, 120);
    ceu_prog gathers = gather_loop(env, 4, 8);
    real alone;
    real shared;
    rate_timing(env);
    mem_setup(env, 2);

    // Context 1 alone
    $display("[%0d] mem-slm-miss-full: context 1 alone", ceu_obs::cycle);
    send_slm_loaders(env, 1, loaders, 4, unroll);
    wait_launches(env, 4, "mem-slm-miss-full");
    retire_rate(env, 1, COUNT_LOADS, "mem-slm-miss-full alone", 1500, 5000, alone);
    env.wait_done();
    env.settle();

    // Context 0 takes every miss entry before context 1 starts again
    $display("[%0d] mem-slm-miss-full: context 1 beside global loads of context 0",
             ceu_obs::cycle);
    send_gathers(env, 0, gathers, 12, stream_base, 4 * 8);
    wait_launches(env, 16, "mem-slm-miss-full");
    wait_entries_full(env, 0, "mem-slm-miss-full");
    send_slm_loaders(env, 1, loaders, 4, unroll);
    wait_launches(env, 20, "mem-slm-miss-full");
    fork
      retire_rate(env, 1, COUNT_LOADS, "mem-slm-miss-full shared", 1500, 5000, shared);
      watch_entries(env, 0, "mem-slm-miss-full shared", 1500, 5000);
    join
    compare_rates("mem-slm-miss-full", alone, shared);
    env.wait_done();
  endtask

  // ------------------------------------------------------------------
  // mem-kill-half: kill-done waits for the unrequested half of a region read
  // ------------------------------------------------------------------

  // Kill-done and HALTED of context 0 must wait for the last beat of the held burst
  static task poll_kill_done(ceu_env env, int cycles, output bit seen);
    logic [31:0] status;
    logic [31:0] state;
    longint unsigned stop_at = ceu_obs::cycle + cycles;
    seen = 0;
    while (ceu_obs::cycle < stop_at && !seen) begin
      env.apb.read(`CEU_REG_IRQ_STATUS, status);
      env.apb.read(`CEU_REG_CTX_STATE, state);
      seen = status[4] || state[2:0] == `CEU_CTX_HALTED;
      if (seen)
        ceu_obs::check(env.mem.tail_last_at != 0, $sformatf(
                       "mem-kill-half: kill-done (IRQ_STATUS %h, CTX_STATE %h) with %0d of 4 beats of the region read taken",
                       status, state, env.mem.tail_taken));
    end
  endtask

  static task kill_half(ceu_env env);
    ceu_prog reader = line_reader(env, 1);
    logic [31:0] region = global_base + 32'h5000;
    logic [31:0] value;
    bit seen;
    int waited = 0;
    mem_setup(env, 1);
    preload_lines(env, region, 2, 0);

    // A full load of the lower line bursts the region; only that line's two beats return
    env.mem.tail_addr = region;
    env.mem.tail_beats = 2;
    env.mem.tail_hold = 1;
    read_lines(env, 0, reader, region);
    env.wait_done();
    ceu_obs::check(env.mem.count(region + 64, 0, 0) == 1 && env.mem.tail_taken == 2, $sformatf(
                   "mem-kill-half: the load made no held region read (%0d reads of the upper line, %0d beats taken)",
                   env.mem.count(region + 64, 0, 0), env.mem.tail_taken));
    ceu_obs::check(env.mem.reads_outstanding(0) == 1, $sformatf(
                   "mem-kill-half: %0d reads outstanding after the warp ended, expected the region read",
                   env.mem.reads_outstanding(0)));

    // Kill with the upper line still on its way, then let its beats come one at a time
    $display("[%0d] mem-kill-half: kill context 0 with the upper line held", ceu_obs::cycle);
    env.scoreboard.killed[0]   = 1;
    env.scoreboard.draining[0] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
    poll_kill_done(env, 400, seen);
    env.mem.tail_beats = 3;
    while (env.mem.tail_taken < 3 && waited++ < 1000) @(posedge env.ctl_vif.clk);
    ceu_obs::check(env.mem.tail_taken == 3, "mem-kill-half: beat 2 of the region read not taken");
    if (!seen) poll_kill_done(env, 200, seen);
    $display("[%0d] mem-kill-half: last beat released", ceu_obs::cycle);
    env.mem.tail_beats = 4;
    if (!seen) poll_kill_done(env, 2000, seen);
    ceu_obs::check(seen && env.mem.tail_last_at != 0, $sformatf(
                   "mem-kill-half: kill-done %0d, last beat taken in cycle %0d", seen,
                   env.mem.tail_last_at));
    $display("[%0d] mem-kill-half: last beat taken in cycle %0d, kill-done seen", ceu_obs::cycle,
             env.mem.tail_last_at);
    env.mem.tail_hold = 0;
    wait_state(env, 0, `CEU_CTX_HALTED);
    read_reg(env, 0, `CEU_REG_C_FCAUSE, value);
    ceu_obs::check(value[31] && value[7:0] == `CEU_FAULT_KILL, $sformatf(
                   "mem-kill-half: kill record %h", value));
  endtask

  // ------------------------------------------------------------------
  // mem-kill-atomic: a kill with global atomics in both of their phases
  // ------------------------------------------------------------------
  static task kill_atomic(ceu_env env);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    logic [31:0] lines = global_base + 32'h8000;
    int waited = 0;
    int landed;
    env.mem.read_latency_min = 60;
    env.mem.read_latency_max = 200;
    env.mem.write_latency_min = 40;
    env.mem.write_latency_max = 160;
    mem_setup(env, 1);
    preload_lines(env, lines, 4, 0);

    // Two warps on each of four lines, every channel on its own word of the line
    open_counted_loop(prog, loop_at, body);
    for (int i = 0; i < 4; i++)
    void'(prog.add(ceu_prog::atom(i % 2 ? `CEU_ATOM_XOR : `CEU_ATOM_ADD, 16 + i, 0, 0, 8 + i % 2)));
    close_counted_loop(env, prog, loop_at, body, 16);
    for (int w = 0; w < 8; w++) begin
      logic [31:0] rows[$][16];
      logic [31:0] row[16];
      lanes(row, lines + 64 * (w % 4), 4);
      rows.push_back(row);
      for (int j = 1; j < 10; j++) begin
        foreach (row[c]) row[c] = ceu_rand::next();
        rows.push_back(row);
      end
      env.send(rows_packet(env, 0, prog, 16'hFFFF, 4, rows));
    end

    // Kill once a quarter of the atomics have retired, with exclusive reads and writes in flight
    while ((env.scoreboard.mem_retires_ctx[0] < 8 * 64 / 4 || env.mem.exclusive_outstanding(0, 0) == 0 ||
            env.mem.exclusive_outstanding(0, 1) == 0) && waited++ < 50000)
      @(posedge env.ctl_vif.clk);
    $display("[%0d] mem-kill-atomic: kill context 0 after %0d atomics, %0d exclusive reads and %0d writes outstanding",
             ceu_obs::cycle, env.scoreboard.mem_retires_ctx[0], env.mem.exclusive_outstanding(0, 0),
             env.mem.exclusive_outstanding(0, 1));
    ceu_obs::check(env.mem.exclusive_outstanding(0, 0) > 0 && env.mem.exclusive_outstanding(0, 1) > 0,
                   "mem-kill-atomic: no exclusive read and write outstanding at the kill");
    env.scoreboard.killed[0]   = 1;
    env.scoreboard.draining[0] = 1;
    env.apb.write(ceu_apb_driver::ctx_reg(0, `CEU_REG_C_CTRL), 1 << `CEU_CCTRL_KILL);
    env.wait_done();
    wait_state(env, 0, `CEU_CTX_HALTED);
    env.settle();

    // An atomic that retires after the kill writes no register. An EXOKAY write of one means
    // it landed whole.
    landed = env.mem.exclusive_ok - (env.scoreboard.mem_retires_ctx[0] - env.scoreboard.mem_drops);
    $display("mem-kill-atomic: %0d atomics retired, %0d dropped by the kill, %0d of those after their write landed",
             env.scoreboard.mem_retires_ctx[0], env.scoreboard.mem_drops, landed);
    ceu_obs::check(env.scoreboard.mem_drops > 0, "mem-kill-atomic: no atomic was dropped by the kill");
  endtask

endclass
