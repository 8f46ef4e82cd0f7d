// Shared steps of the directed tests

typedef struct {
  ceu_retire_t ev;
  int tag;
} ceu_dir_event_t;

typedef struct {
  logic [31:0] beat;
  longint unsigned cycle;
} ceu_dir_done_t;

class ceu_dir;

  static ceu_dir_event_t events[$];
  static ceu_dir_done_t dones[$];
  static ceu_retire_t held[$];
  static ceu_retire_t fetch_faults[$];
  static event stop_agents;
  static semaphore apb_lock = new(1);
  static string test_name;
  static bit sent[int unsigned];
  static int expected_drops;

  // MODE writes, for instructions that straddle a change
  static bit mode_per_instruction;
  static longint unsigned mode_since[$];
  static logic [1:0] mode_value[$];

  static function longint unsigned now();
    return ceu_obs::cycle;
  endfunction

  static function void check(bit ok, string text);
    ceu_obs::check(ok, text);
  endfunction

  static function void note(string text);
    $display("[%0d] %s: %s", ceu_obs::cycle, test_name, text);
  endfunction

  // Start the agents under one parent so that a reset can stop them all
  static task agents(ceu_env env);
    fork
      begin
        env.ifetch.run(0);
        env.mem.run(1);
        fork
          env.done.run();
          poll(env);
        join_none
        @(stop_agents);
        disable fork;
      end
    join_none
    #0;
  endtask

  static task start(ceu_env env);
    env.reset();
    agents(env);
  endtask

  // Abort the test once it runs past its cycle budget
  static task watchdog(ceu_env env, longint unsigned limit);
    fork
      begin
        longint unsigned count = 0;
        while (count < limit) begin
          @(posedge env.ctl_vif.clk);
          count++;
        end
        ceu_obs::error($sformatf("watchdog: %s ran past %0d cycles", test_name, limit));
        env.report(test_name);
        $fatal(1, "%s stopped by the cycle watchdog", test_name);
      end
    join_none
  endtask

  // Feed retires, occupancies and completion beats to the scoreboard
  static task poll(ceu_env env);
    ceu_retire_t ev;
    ceu_occupancy_t record;
    logic [31:0] beat;
    ceu_dir_done_t done_entry;
    forever begin
      @(posedge env.ctl_vif.clk);
      #0;
      while (ceu_obs::occupancy.size() > 0) begin
        record = ceu_obs::occupancy.pop_front();
        if (mode_per_instruction)
          check(mode_was(record.mode, now() - 400, now()), $sformatf(
                "slot %0d seq %0d used mode %0d, which was not set in the last 400 cycles",
                record.slot,
                record.seq,
                record.mode
                ));
        env.scoreboard.occupancy(record);
      end
      while (ceu_obs::retires.size() > 0) begin
        ev = ceu_obs::retires.pop_front();
        route(env, ev);
        env.last_progress = now();
      end
      while (env.done.beats.try_get(
          beat
      )) begin
        done_entry.beat  = beat;
        done_entry.cycle = now();
        dones.push_back(done_entry);
        env.scoreboard.done(beat);
        // A drained warp is gone, so its slot may be launched again
        if (env.scoreboard.by_tag.exists(
                beat[`CEU_DONE_TAG]
            ) && env.scoreboard.by_tag[beat[`CEU_DONE_TAG]].launched &&
                beat[`CEU_DONE_STATUS] inside {`CEU_DONE_FAULTED, `CEU_DONE_KILLED})
          env.scoreboard.by_tag[beat[`CEU_DONE_TAG]].model.ended = 1;
        env.last_progress = now();
      end
      if (env.dispatch_vif.tvalid && env.dispatch_vif.tready) env.last_progress = now();
    end
  endtask

  static function void route(ceu_env env, ceu_retire_t ev);
    ceu_dir_event_t entry;
    int unsigned key;
    if (ev.port != `CEU_RET_DISPATCH && ev.fault && ev.code == `CEU_FAULT_FETCH) begin
      held.push_back(ev);
    end else begin
      // Check each instruction against the mode it captured at issue
      key = (ev.slot << 8) | ev.seq;
      if (mode_per_instruction && ev.port inside {`CEU_RET_FPU_WB, `CEU_RET_INT_WB} &&
          env.scoreboard.open_occupancy.exists(
              key
          ))
        env.scoreboard.mode = env.scoreboard.open_occupancy[key].mode;
      env.scoreboard.retire(ev);
    end
    entry.ev = ev;
    entry.tag = (env.scoreboard.slots[ev.slot] != null) ? env.scoreboard.slots[ev.slot].packet.tag : -1;
    events.push_back(entry);
    resolve_held(env);
  endfunction

  // A fetch fault retires in program order once the older instructions have
  static function void resolve_held(ceu_env env);
    int i = 0;
    while (i < held.size()) begin
      ceu_retire_t ev = held[i];
      ceu_warp_record record = env.scoreboard.slots[ev.slot];
      if (record != null && record.launched && !record.model.faulted && !record.model.ended &&
          record.model.seq == ev.seq) begin
        check(ev.pc == record.model.pc, $sformatf(
              "slot %0d seq %0d: fetch fault at pc %h, model is at %h",
              ev.slot,
              ev.seq,
              ev.pc,
              record.model.pc
              ));
        check(env.ifetch.in_ranges(env.ifetch.read_errors, ev.pc, ev.pc + 15), $sformatf(
              "slot %0d: fetch fault at pc %h outside every erroring line", ev.slot, ev.pc));
        record.model.seq = (record.model.seq + 1) % (1 << `CEU_SEQ_W);
        record.model.faulted = 1;
        env.scoreboard.draining[record.model.ctx] = 1;
        env.scoreboard.faults++;
        fetch_faults.push_back(ev);
        held.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  static function bit mode_was(logic [1:0] mode, longint signed from, longint signed to);
    for (int i = 0; i < mode_since.size(); i++) begin
      longint signed start = mode_since[i];
      longint signed stop = (i + 1 < mode_since.size()) ? longint'(mode_since[i+1]) : to + 1;
      if (mode_value[i] == mode && start <= to && stop >= from) return 1;
    end
    return 0;
  endfunction

  // Register access, one transfer at a time
  static function logic [11:0] creg(int ctx, logic [5:0] offset);
    return ceu_apb_driver::ctx_reg(ctx, offset);
  endfunction

  static task rd(ceu_env env, logic [11:0] addr, output logic [31:0] data, input bit error = 0);
    apb_lock.get();
    env.apb.read(addr, data, error);
    apb_lock.put();
  endtask

  static task wr(ceu_env env, logic [11:0] addr, logic [31:0] data, bit error = 0);
    apb_lock.get();
    env.apb.write(addr, data, error);
    apb_lock.put();
  endtask

  static task wr_strb(ceu_env env, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                      output bit slverr);
    logic [31:0] unused;
    apb_lock.get();
    env.apb.transfer(1, addr, data, unused, slverr, strb);
    apb_lock.put();
  endtask

  static task expect_reg(ceu_env env, logic [11:0] addr, logic [31:0] want, string what,
                         logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] value;
    rd(env, addr, value);
    check((value & mask) == (want & mask), $sformatf(
          "%s (%h): read %h, expected %h", what, addr, value & mask, want & mask));
  endtask

  static task set_mode(ceu_env env, logic [1:0] mode);
    wr(env, `CEU_REG_MODE, mode);
    env.scoreboard.mode = mode;
    mode_since.push_back(now());
    mode_value.push_back(mode);
  endtask

  static task command(ceu_env env, int ctx, int bit_index, bit error = 0);
    wr(env, creg(ctx, `CEU_REG_C_CTRL), 32'd1 << bit_index, error);
  endtask

  static task enable(ceu_env env, int ctx, int warps = 16, int blocks = 256, int weight = 1);
    env.scoreboard.killed[ctx]   = 0;
    env.scoreboard.draining[ctx] = 0;
    apb_lock.get();
    env.apb.enable_context(ctx, warps, blocks, weight);
    apb_lock.put();
  endtask

  static task wait_state(ceu_env env, int ctx, logic [1:0] state, int polls = 5000);
    logic [31:0] value;
    int count = 0;
    do begin
      rd(env, `CEU_REG_CTX_STATE, value);
      count++;
    end while (value[4*ctx+:3] != state && count < polls);
    check(value[4*ctx+:3] == state, $sformatf(
          "context %0d in state %0d, expected %0d", ctx, value[4*ctx+:3], state));
  endtask

  static task idle(ceu_env env, int cycles);
    repeat (cycles) @(posedge env.ctl_vif.clk);
  endtask

  // Programs
  static function ceu_prog load_case(ceu_env env, string name, logic [31:0] base);
    ceu_prog prog = new(base);
    string   dir;
    if (!$value$plusargs("CASES=%s", dir)) dir = "cases";
    prog.load_hex({dir, "/", name, ".hex"});
    if (prog.words.size() == 0) ceu_obs::error($sformatf("program %s is empty", name));
    void'(env.load(prog));
    return prog;
  endfunction

  static function bit is_control(logic [127:0] word);
    return word[7:5] == `CEU_CLASS_CTRL;
  endfunction

  // Packets
  static function ceu_warp_packet packet(ceu_env env, int ctx, logic [31:0] pc, logic [15:0] mask,
                                         int blocks, int payload_regs, int warps = 1,
                                         bit first = 1);
    return env.packet(ctx, pc, mask, blocks, payload_regs, warps, first);
  endfunction

  static function void fill(ceu_warp_packet p, int index, logic [31:0] value);
    foreach (p.payload[index][c]) p.payload[index][c] = value;
  endfunction

  static task send(ceu_env env, ceu_warp_packet p);
    env.send(p);
    sent[p.tag] = 1;
  endtask

  // Bookkeeping from the packets sent and the beats seen
  static function int count_done(int ctx, logic [1:0] status, longint unsigned since = 0);
    int count = 0;
    foreach (dones[i])
    if (dones[i].cycle >= since && dones[i].beat[`CEU_DONE_CTX] == ctx &&
        dones[i].beat[`CEU_DONE_STATUS] == status)
      count++;
    return count;
  endfunction

  static function void live_usage(ceu_env env, output int warps[4], output int blocks[4]);
    foreach (warps[c]) begin
      warps[c]  = 0;
      blocks[c] = 0;
    end
    foreach (env.scoreboard.by_tag[tag]) begin
      ceu_warp_record record = env.scoreboard.by_tag[tag];
      if (sent.exists(tag) && !record.done_seen) begin
        warps[record.packet.ctx]++;
        blocks[record.packet.ctx] += record.packet.blocks;
      end
    end
  endfunction

  // Compare both headroom views with min(quota - used, free)
  static task check_headroom(ceu_env env, int quota_warps[4], int quota_blocks[4], string what);
    int used_warps[4];
    int used_blocks[4];
    int free_slots = `CEU_WARPS;
    int free_blocks = `CEU_BLOCKS;
    logic [31:0] value;
    live_usage(env, used_warps, used_blocks);
    foreach (used_warps[c]) begin
      free_slots -= used_warps[c];
      free_blocks -= used_blocks[c];
    end
    note($sformatf("%s: live warps %p, blocks %p", what, used_warps, used_blocks));
    for (int c = 0; c < `CEU_CONTEXTS; c++) begin
      int want_warps = quota_warps[c] - used_warps[c];
      int want_blocks = quota_blocks[c] - used_blocks[c];
      if (want_warps < 0) want_warps = 0;
      if (want_blocks < 0) want_blocks = 0;
      if (want_warps > free_slots) want_warps = free_slots;
      if (want_blocks > free_blocks) want_blocks = free_blocks;
      check(
          ceu_dir_obs::headroom_warps[c] == want_warps &&
            ceu_dir_obs::headroom_blocks[c] == want_blocks,
          $sformatf(
          "%s: context %0d headroom outputs %0d warps %0d blocks, expected %0d and %0d",
          what,
          c,
          ceu_dir_obs::headroom_warps[c],
          ceu_dir_obs::headroom_blocks[c],
          want_warps,
          want_blocks
          ));
      rd(env, creg(c, `CEU_REG_C_HEADROOM), value);
      check(value[4:0] == want_warps && value[24:16] == want_blocks, $sformatf(
            "%s: context %0d C_HEADROOM %h, expected %0d warps %0d blocks",
            what,
            c,
            value,
            want_warps,
            want_blocks
            ));
    end
  endtask

  // Wait until every sent packet has its beat, then let the beats settle
  static task finish_all(ceu_env env);
    env.wait_done();
    idle(env, 20);
  endtask

  static function int first_event(int tag, logic [31:0] pc, int port = -1);
    foreach (events[i])
    if (events[i].tag == tag && events[i].ev.pc == pc && events[i].ev.port != `CEU_RET_DISPATCH &&
        (port < 0 || events[i].ev.port == port))
      return i;
    return -1;
  endfunction

  static function longint signed launch_cycle(int tag);
    foreach (events[i])
    if (events[i].tag == tag && events[i].ev.port == `CEU_RET_DISPATCH) return events[i].ev.cycle;
    return -1;
  endfunction

  // Cycle at which a warp ended by EXIT, or -1
  static function longint signed exit_cycle(int tag);
    foreach (events[i])
    if (events[i].tag == tag && events[i].ev.op == `CEU_OP_EXIT && !events[i].ev.fault &&
        events[i].ev.active == 0 && events[i].ev.depth == 0 &&
        events[i].ev.port == `CEU_RET_CTRL)
      return events[i].ev.cycle;
    return -1;
  endfunction

  static function void final_checks(ceu_env env);
    foreach (env.scoreboard.by_tag[tag]) begin
      ceu_warp_record record = env.scoreboard.by_tag[tag];
      if (record.launched && !record.done_seen)
        $display(
            "%s: unfinished warp tag %0d context %0d slot %0d, next seq %0d at pc %h, active %h",
            test_name,
            tag,
            record.packet.ctx,
            record.slot,
            record.model.seq,
            record.model.pc,
            record.model.active
        );
    end
    check(held.size() == 0, $sformatf("%0d fetch faults never reached program order", held.size()));
    // Dropped warps are expected here, and counted by each test itself
    check(env.scoreboard.drops == expected_drops, $sformatf(
          "%0d warps dropped, expected %0d", env.scoreboard.drops, expected_drops));
    env.scoreboard.drops = 0;
  endfunction
endclass
