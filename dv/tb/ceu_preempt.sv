// Preemption agent

// Timing and size of one save or restore
typedef struct {
  // Testbench cycles: the command's access phase ended, and the new state was first read
  longint unsigned command_cycle;
  longint unsigned done_cycle;
  // Memory slave cycles: first image request accepted, last image response given
  longint unsigned first_request;
  longint unsigned last_response;
  int bytes;
  int warps;
  int blocks;
} ceu_preempt_stat_t;

class ceu_preempt;
  ceu_env env;

  // Contexts the stream must not feed, from a PREEMPT until the resume has made them ENABLED
  bit stopped[4];
  // A workgroup of the stream and a PREEMPT never meet: each takes the stream whole
  semaphore stream;

  logic [31:0] save_base[4];
  // Last image of each context: record order by tag, and the line of each record's first state line
  logic [15:0] image_tags[4][$];
  int image_record_line[4][$];
  int image_bytes[4];

  // Slot and block map of each saved warp at its save, by tag, and the warps and blocks that
  // wait_resumed found elsewhere (the scoreboard counts every restore the same way)
  int saved_slot[int];
  logic [7:0] saved_map[int][$];
  int relocated_warps;
  int moved_blocks;

  ceu_preempt_stat_t last_save[4];
  ceu_preempt_stat_t last_restore[4];
  int saves;
  int restores;
  int images_checked;
  int lines_checked;
  // Saved warps by what they stopped at: a barrier, inside a stack frame, with channels off
  int saved_at_barrier;
  int saved_in_frames;
  int saved_divergent;

  // Cycle bound of every wait, and how many mismatches of one image are reported
  int bound_cycles;
  int max_reports;
  // Stop the test when a wait runs out, because nothing after it can be judged
  bit stop_on_timeout;

  function new(ceu_env env);
    this.env = env;
    stream = new(1);
    bound_cycles = 100000;
    max_reports = 20;
    stop_on_timeout = 1;
    for (int c = 0; c < 4; c++) save_base[c] = 32'h7000_0000 + 32'h0010_0000 * c;
  endfunction

  // ------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------

  static function string state_name(logic [2:0] state);
    case (state)
      `CEU_PST_DISABLED: return "DISABLED";
      `CEU_PST_ENABLED: return "ENABLED";
      `CEU_PST_DRAINING: return "DRAINING";
      `CEU_PST_HALTED: return "HALTED";
      `CEU_PST_PREEMPTING: return "PREEMPTING";
      `CEU_PST_PREEMPTED: return "PREEMPTED";
      `CEU_PST_RESUMING: return "RESUMING";
      default: return $sformatf("code %0d", state);
    endcase
  endfunction

  // State of one context from CTX_STATE, whose fourth bit of each field reads 0
  task read_state(int ctx, output logic [2:0] state);
    logic [31:0] value;
    env.apb.read(`CEU_REG_CTX_STATE, value);
    state = value[4*ctx+:3];
    ceu_obs::check(value[4*ctx+3] == 0 && value[31:16] == 0, $sformatf(
                   "CTX_STATE %h: reserved bits set", value));
  endtask

  // Poll until the context reads the state, at most max_cycles
  task wait_state(int ctx, logic [2:0] want, int max_cycles, output bit reached,
                  input string what = "");
    longint unsigned started = ceu_obs::cycle;
    logic [2:0] state;
    reached = 0;
    forever begin
      read_state(ctx, state);
      if (state == want) begin
        reached = 1;
        env.last_progress = ceu_obs::cycle;
        return;
      end
      if (ceu_obs::cycle - started > max_cycles) break;
    end
    timeout($sformatf("%scontext %0d reads %s %0d cycles after the wait began, expected %s", what,
                      ctx, state_name(state), ceu_obs::cycle - started, state_name(want)));
  endtask

  // A wait that runs out fails the test, and by default ends it with the reports it has
  task timeout(string text);
    ceu_obs::error(text);
    if (!stop_on_timeout) return;
    env.report("preemption stopped");
    $fatal(1, "stopped: %s", text);
  endtask

  // C_CTRL reads the same state in bits 2:0
  task check_control_state(int ctx, logic [2:0] want);
    logic [31:0] value;
    env.apb.read(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_CTRL), value);
    ceu_obs::check(value[2:0] == want, $sformatf("context %0d: C_CTRL reads state %s, expected %s",
                                                 ctx, state_name(value[2:0]), state_name(want)));
  endtask

  // Write one command to C_CTRL. A refusal that was not expected ends the test.
  task command(int ctx, int command_bit, bit expect_error = 0);
    logic [31:0] rdata;
    bit slverr;
    string names[6] = '{"ENABLE", "KILL", "INVAL", "DISABLE", "PREEMPT", "RESUME"};
    env.apb.transfer(1, ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_CTRL), 32'd1 << command_bit,
                     rdata, slverr);
    ceu_obs::check(slverr == expect_error, $sformatf(
                   "%s of context %0d: PSLVERR %0d, expected %0d", names[command_bit], ctx,
                   slverr, expect_error));
    if (slverr && !expect_error)
      timeout($sformatf("%s of context %0d refused", names[command_bit], ctx));
  endtask

  task set_save_base(int ctx, logic [31:0] base, bit expect_error = 0);
    env.apb.write(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_SAVE_BASE), base, expect_error);
    if (!expect_error) save_base[ctx] = base;
  endtask

  // End the test when no instruction retires, no beat completes and no dispatch beat is taken
  // for the given number of cycles, or when the test runs past its cycle limit
  task start_watchdog(int quiet_cycles, longint unsigned limit_cycles);
    longint unsigned started = ceu_obs::cycle;
    env.last_progress = ceu_obs::cycle;
    fork
      forever begin
        @(posedge env.ctl_vif.clk);
        if (ceu_obs::cycle - env.last_progress > quiet_cycles) begin
          stop_on_timeout = 1;
          timeout($sformatf("watchdog: no retirement, completion or dispatch beat for %0d cycles",
                            quiet_cycles));
        end
        if (ceu_obs::cycle - started > limit_cycles) begin
          stop_on_timeout = 1;
          timeout($sformatf("watchdog: the test ran past %0d cycles", limit_cycles));
        end
      end
    join_none
  endtask

  // Point every context's C_SAVE_BASE at its default area
  task setup_bases();
    for (int c = 0; c < 4; c++) set_save_base(c, save_base[c]);
  endtask

  task read_save_size(int ctx, output logic [31:0] value);
    env.apb.read(ceu_apb_driver::ctx_reg(ctx, `CEU_REG_C_SAVE_SIZE), value);
  endtask

  // Wait for the preempt-done bit of the context, and clear it
  task wait_preempt_irq(int ctx, int max_cycles, output bit seen);
    longint unsigned started = ceu_obs::cycle;
    logic [31:0] value;
    seen = 0;
    do begin
      env.apb.read(`CEU_REG_IRQ_STATUS, value);
      seen = value[`CEU_IRQ_PREEMPT_DONE+ctx];
    end while (!seen && ceu_obs::cycle - started <= max_cycles);
    ceu_obs::check(value[31:`CEU_IRQ_W] == 0, $sformatf("IRQ_STATUS %h: reserved bits set", value));
    if (!seen) begin
      timeout($sformatf("context %0d: no preempt-done bit in IRQ_STATUS (%h) within %0d cycles",
                        ctx, value, max_cycles));
      return;
    end
    env.apb.write(`CEU_REG_IRQ_STATUS, 32'd1 << (`CEU_IRQ_PREEMPT_DONE + ctx));
  endtask

  // ------------------------------------------------------------------
  // Dispatch stream
  // ------------------------------------------------------------------

  // Send one workgroup whole, once its context is running
  task send_workgroup(ceu_warp_packet packets[$]);
    int ctx = packets[0].ctx;
    forever begin
      stream.get();
      if (!stopped[ctx]) break;
      stream.put();
      repeat (16) @(posedge env.ctl_vif.clk);
    end
    foreach (packets[i]) env.send(packets[i]);
    stream.put();
  endtask

  // ------------------------------------------------------------------
  // Save
  // ------------------------------------------------------------------

  // Image bytes of every warp of the context that can still be saved: those live, and those
  // sent but not yet launched
  function int live_image_bytes(int ctx);
    int bytes = 64;
    foreach (env.scoreboard.by_tag[tag]) begin
      ceu_warp_record record = env.scoreboard.by_tag[tag];
      if (record.packet.ctx != ctx || record.done_seen || record.abandoned) continue;
      if (record.launched && env.scoreboard.finished(record)) continue;
      bytes += 128 + 512 * record.packet.blocks;
    end
    return bytes;
  endfunction

  // A word no save writes, so a line the save left out shows
  static function logic [31:0] poison(logic [31:0] addr);
    return 32'h5AFE_0000 ^ {addr[15:0], addr[31:16]};
  endfunction

  // Let the AXI user check accept the image transfers of the context
  function void claim_regions(int ctx, logic [31:0] base, int bytes);
    for (longint unsigned a = base & ~32'h7F; a < longint'(base) + bytes; a += 128)
      env.scoreboard.memref.touch(ctx, a[31:0]);
  endfunction

  // Write PREEMPT. The live warps' area, and a line beyond it, are filled with poison first.
  task preempt(int ctx, bit expect_error = 0);
    int bytes;
    int span;
    stream.get();
    bytes = live_image_bytes(ctx);
    span  = (bytes + 4096 > 133184 + 64) ? 133184 + 64 : bytes + 4096;
    if (!expect_error) begin
      stopped[ctx] = 1;
      for (int a = 0; a < span; a += 4) env.mem.write_word(save_base[ctx] + a, poison(save_base[ctx] + a));
      claim_regions(ctx, save_base[ctx], span);
      record_residence(ctx);
      env.scoreboard.begin_save(ctx);
      last_save[ctx] = '{default: 0};
      last_save[ctx].first_request = env.mem.now;
    end
    command(ctx, `CEU_CCTRL_PREEMPT, expect_error);
    if (!expect_error) last_save[ctx].command_cycle = ceu_obs::cycle;
    stream.put();
    if (!expect_error) $display("[%0d] PREEMPT context %0d, %0d live bytes", ceu_obs::cycle, ctx, bytes);
  endtask

  // Slots and block maps of the context's live warps
  function void record_residence(int ctx);
    ceu_warp_record order[$];
    int sizes[$];
    env.scoreboard.image_order(ctx, order, sizes);
    foreach (order[k]) begin
      saved_slot[order[k].packet.tag] = order[k].slot;
      saved_map[order[k].packet.tag] = order[k].block_map;
    end
  endfunction

  // Wait for PREEMPTED, then check the beats, the image, the size and the interrupt
  task wait_preempted(int ctx, output bit ok, input int max_cycles = 0);
    bit seen;
    if (max_cycles == 0) max_cycles = bound_cycles;
    wait_state(ctx, `CEU_PST_PREEMPTED, max_cycles, ok, "save: ");
    if (!ok) return;
    last_save[ctx].done_cycle = ceu_obs::cycle;
    check_control_state(ctx, `CEU_PST_PREEMPTED);
    check_save(ctx);
    wait_preempt_irq(ctx, 64, seen);
    env.scoreboard.end_save(ctx);
    saves++;
  endtask

  task save(int ctx, input int max_cycles = 0);
    bit ok;
    preempt(ctx);
    wait_preempted(ctx, ok, max_cycles);
  endtask

  // Every saved warp has its PREEMPTED beat, no other warp has one, and the image is right
  task check_save(int ctx);
    ceu_warp_record order[$];
    int sizes[$];
    longint unsigned started = ceu_obs::cycle;
    env.scoreboard.image_order(ctx, order, sizes);

    // Beats can still wait in the output register when the state changes
    while (env.scoreboard.saved_now[ctx].size() < order.size() && ceu_obs::cycle - started < 2000)
      @(posedge env.ctl_vif.clk);
    foreach (order[k])
    ceu_obs::check(order[k].saved, $sformatf(
                   "context %0d PREEMPTED: tag %h (slot %0d) saved without a PREEMPTED beat", ctx,
                   order[k].packet.tag, order[k].slot));
    ceu_obs::check(env.scoreboard.saved_now[ctx].size() == order.size(), $sformatf(
                   "context %0d PREEMPTED: %0d PREEMPTED beats for %0d live warps", ctx,
                   env.scoreboard.saved_now[ctx].size(), order.size()));
    check_image(ctx);
  endtask

  // ------------------------------------------------------------------
  // Image
  // ------------------------------------------------------------------

  function logic [511:0] read_line(logic [31:0] addr);
    logic [511:0] line;
    for (int w = 0; w < 16; w++) line[32*w+:32] = env.mem.read_word(addr + 4 * w);
    return line;
  endfunction

  function void write_line(logic [31:0] addr, logic [511:0] line);
    for (int w = 0; w < 16; w++) env.mem.write_word(addr + 4 * w, line[32*w+:32]);
  endfunction

  // Expected header line of an image
  function logic [511:0] header_line(int ctx, ceu_warp_record order[$]);
    logic [511:0] line = '0;
    int blocks = 0;
    int groups = 0;
    foreach (order[k]) begin
      blocks += order[k].model.blocks;
      line[128+8*k+:8] = order[k].model.blocks;
      if (k == 0 || order[k].workgroup != order[k-1].workgroup) begin
        line[256+k] = 1;
        groups++;
      end
    end
    line[`CEU_SH_FORMAT] = `CEU_SAVE_FORMAT;
    line[`CEU_SH_CTX] = ctx;
    line[`CEU_SH_WGS] = groups;
    line[`CEU_SH_WARPS] = order.size();
    line[`CEU_SH_BLOCKS] = blocks;
    line[`CEU_SH_BYTES] = 64 + 128 * order.size() + 512 * blocks;
    return line;
  endfunction

  // Compare one line, naming each field that differs
  function void compare_line(string what, logic [31:0] addr, logic [511:0] got,
                             logic [511:0] want, string names[$], int high[$], int low[$],
                             ref int reports);
    logic [511:0] named = '0;
    int fields = 0;
    lines_checked++;
    ceu_obs::checks++;
    if (got === want) return;
    ceu_obs::errors++;
    reports++;
    if (reports > max_reports) return;
    foreach (names[i]) begin
      logic [511:0] field_mask = ((512'd1 << (high[i] - low[i] + 1)) - 1) << low[i];
      logic [127:0] got_field = 128'((got & field_mask) >> low[i]);
      logic [127:0] want_field = 128'((want & field_mask) >> low[i]);
      named |= field_mask;
      if (got_field === want_field) continue;
      fields++;
      if (fields <= 4)
        $error("[%0d] %s at %h: %s is %0h, expected %0h", ceu_obs::cycle, what, addr, names[i],
               got_field, want_field);
    end
    if (fields > 4) $error("[%0d] %s at %h: %0d fields differ", ceu_obs::cycle, what, addr, fields);
    if ((got & ~named) !== (want & ~named))
      $error("[%0d] %s at %h: bytes outside the named fields are %0h, expected zero",
             ceu_obs::cycle, what, addr, got & ~named);
  endfunction

  // Check the last image of the context against the model, line by line, and C_SAVE_SIZE
  task check_image(int ctx);
    ceu_warp_record order[$];
    int sizes[$];
    logic [31:0] base = save_base[ctx];
    logic [31:0] size_value;
    logic [31:0] addr;
    logic [511:0] want;
    int reports = 0;
    int line = 1;
    int bytes;
    string header_names[$] = '{"format", "context", "workgroups", "warps", "blocks", "bytes",
                               "directory", "first bits"};
    int header_high[$] = '{31, 39, 47, 55, 79, 127, 255, 271};
    int header_low[$] = '{0, 32, 40, 48, 64, 96, 128, 256};
    string state_names[$] = '{"resume PC", "active mask", "tag", "predicates", "stack depth",
                              "blocks", "workgroup warps", "loop frames", "else flags"};
    int state_high[$] = '{31, 47, 63, 127, 135, 143, 151, 175, 191};
    int state_low[$] = '{0, 32, 48, 64, 128, 136, 144, 160, 176};
    string frame_names[$];
    int frame_high[$];
    int frame_low[$];
    string channel_names[$];
    int channel_high[$];
    int channel_low[$];
    for (int c = 0; c < `CEU_CHANNELS; c++) begin
      channel_names.push_back($sformatf("channel %0d", c));
      channel_high.push_back(32 * c + 31);
      channel_low.push_back(32 * c);
    end
    for (int f = 0; f < `CEU_STACK_DEPTH; f++) begin
      frame_names.push_back($sformatf("frame %0d entry mask", f));
      frame_high.push_back(16 * f + 15);
      frame_low.push_back(16 * f);
      frame_names.push_back($sformatf("frame %0d else or continue mask", f));
      frame_high.push_back(256 + 16 * f + 15);
      frame_low.push_back(256 + 16 * f);
    end

    env.scoreboard.image_order(ctx, order, sizes);
    record_residence(ctx);
    want = header_line(ctx, order);
    bytes = want[`CEU_SH_BYTES];
    compare_line($sformatf("context %0d image header", ctx), base, read_line(base), want,
                 header_names, header_high, header_low, reports);

    // Records in image order, and where each starts
    image_tags[ctx] = {};
    image_record_line[ctx] = {};
    foreach (order[k]) begin
      ceu_warp_model model = order[k].model;
      string who = $sformatf("context %0d record %0d (tag %h, slot %0d)", ctx, k,
                             order[k].packet.tag, order[k].slot);
      logic [127:0] next = env.ifetch.read_word128(model.pc);
      if (next[`CEU_I_OP] == `CEU_OP_BAR) saved_at_barrier++;
      if (model.stack.size() > 0) saved_in_frames++;
      if (model.active != order[k].packet.mask) saved_divergent++;
      image_tags[ctx].push_back(order[k].packet.tag);
      image_record_line[ctx].push_back(line);
      addr = base + 64 * line;
      compare_line({who, " state"}, addr, read_line(addr), model.state_line(sizes[k]),
                   state_names, state_high, state_low, reports);
      addr += 64;
      compare_line({who, " frames"}, addr, read_line(addr), model.frame_line(), frame_names,
                   frame_high, frame_low, reports);
      line += 2;
      for (int r = 0; r < 8 * model.blocks; r++) begin
        addr = base + 64 * line;
        compare_line($sformatf("%s r%0d", who, r), addr, read_line(addr), model.register_line(r), channel_names,
                     channel_high, channel_low, reports);
        line++;
      end
    end

    // Nothing past the image is written
    addr = base + 64 * line;
    ceu_obs::check(read_line(addr) === poison_line(addr), $sformatf(
                   "context %0d image: the line at %h after its end was written", ctx, addr));
    ceu_obs::check(64 * line == bytes, $sformatf("image of %0d lines against %0d bytes", line,
                                                 bytes));
    if (reports > max_reports)
      ceu_obs::error($sformatf("context %0d image: %0d mismatched lines, the first %0d reported",
                               ctx, reports, max_reports));

    // C_SAVE_SIZE is 64 + 128 W + 512 B
    read_save_size(ctx, size_value);
    ceu_obs::check(size_value == bytes, $sformatf(
                   "context %0d: C_SAVE_SIZE %0d, expected %0d for %0d warps", ctx, size_value,
                   bytes, order.size()));
    image_bytes[ctx] = bytes;
    images_checked++;
    last_save[ctx].bytes = bytes;
    last_save[ctx].warps = order.size();
    last_save[ctx].blocks = (bytes - 64 - 128 * order.size()) / 512;
    image_times(ctx, 1, last_save[ctx]);
    $display("[%0d] context %0d PREEMPTED: %0d warps, %0d bytes, image checked (%0d lines)",
             ceu_obs::cycle, ctx, order.size(), bytes, line);
  endtask

  function logic [511:0] poison_line(logic [31:0] addr);
    logic [511:0] line;
    for (int w = 0; w < 16; w++) line[32*w+:32] = poison(addr + 4 * w);
    return line;
  endfunction

  // First request and last response of the image's writes or reads, from the slave's log
  function void image_times(int ctx, bit write, ref ceu_preempt_stat_t stat);
    logic [31:0] base = save_base[ctx];
    longint unsigned first = 0;
    longint unsigned last = 0;
    bit any = 0;
    foreach (env.mem.log[i]) begin
      ceu_mem_txn t = env.mem.log[i];
      if (t.write != write || t.accepted_at < stat.first_request) continue;
      if (t.addr < base || t.addr >= base + stat.bytes) continue;
      if (!any || t.accepted_at < first) first = t.accepted_at;
      if (t.finished_at > last) last = t.finished_at;
      any = 1;
    end
    stat.first_request = any ? first : stat.first_request;
    stat.last_response = any ? last : stat.first_request;
  endfunction

  // Bytes per cycle from the first image request to the last response
  static function real stream_rate(ceu_preempt_stat_t stat);
    if (stat.last_response <= stat.first_request) return 0.0;
    return real'(stat.bytes) / real'(stat.last_response - stat.first_request);
  endfunction

  // ------------------------------------------------------------------
  // Edits of a saved image, which the model follows
  // ------------------------------------------------------------------

  function ceu_warp_record saved_record(int ctx, logic [15:0] tag, output int record_line);
    record_line = -1;
    for (int k = 0; k < image_tags[ctx].size(); k++)
      if (image_tags[ctx][k] == tag) record_line = image_record_line[ctx][k];
    if (record_line < 0 || !env.scoreboard.by_tag.exists(tag) || !env.scoreboard.by_tag[tag].saved)
    begin
      ceu_obs::error($sformatf("context %0d: tag %h is not in its saved image", ctx, tag));
      return null;
    end
    return env.scoreboard.by_tag[tag];
  endfunction

  // Change one channel of a register line
  function void edit_register(int ctx, logic [15:0] tag, int reg_index, int channel,
                              logic [31:0] value);
    int record_line;
    ceu_warp_record record = saved_record(ctx, tag, record_line);
    if (record == null) return;
    if (reg_index >= 8 * record.model.blocks) begin
      ceu_obs::error($sformatf("tag %h has no r%0d to edit", tag, reg_index));
      return;
    end
    env.mem.write_word(save_base[ctx] + 64 * (record_line + 2 + reg_index) + 4 * channel, value);
    record.model.regs[reg_index][channel] = value;
  endfunction

  // Change the resume PC of a record; a restore ignores its bits 3:0
  function void edit_resume_pc(int ctx, logic [15:0] tag, logic [31:0] pc);
    int record_line;
    ceu_warp_record record = saved_record(ctx, tag, record_line);
    if (record == null) return;
    env.mem.write_word(save_base[ctx] + 64 * record_line, pc);
    record.model.pc = pc & ~32'hF;
  endfunction

  // Raw word of the image, which the model does not follow (for images a restore must refuse)
  function void write_image_word(int ctx, int byte_offset, logic [31:0] value);
    env.mem.write_word(save_base[ctx] + byte_offset, value);
  endfunction

  function logic [31:0] read_image_word(int ctx, int byte_offset);
    return env.mem.read_word(save_base[ctx] + byte_offset);
  endfunction

  // Copy the image to a new base and point C_SAVE_BASE at it (accepted in PREEMPTED)
  task move_image(int ctx, logic [31:0] new_base);
    for (int a = 0; a < image_bytes[ctx]; a += 4)
      env.mem.write_word(new_base + a, env.mem.read_word(save_base[ctx] + a));
    claim_regions(ctx, new_base, image_bytes[ctx]);
    set_save_base(ctx, new_base);
  endtask

  // ------------------------------------------------------------------
  // Restore
  // ------------------------------------------------------------------

  task resume(int ctx, bit expect_error = 0);
    if (!expect_error) begin
      last_restore[ctx] = '{default: 0};
      last_restore[ctx].first_request = env.mem.now;
      last_restore[ctx].bytes = image_bytes[ctx];
      claim_regions(ctx, save_base[ctx], image_bytes[ctx]);
    end
    command(ctx, `CEU_CCTRL_RESUME, expect_error);
    if (!expect_error) begin
      last_restore[ctx].command_cycle = ceu_obs::cycle;
      $display("[%0d] RESUME context %0d", ceu_obs::cycle, ctx);
    end
  endtask

  // Wait for ENABLED, then check that every saved warp was placed again
  task wait_resumed(int ctx, output bit ok, input int max_cycles = 0);
    int waiting;
    longint unsigned started;
    if (max_cycles == 0) max_cycles = bound_cycles;
    wait_state(ctx, `CEU_PST_ENABLED, max_cycles, ok, "restore: ");
    if (!ok) return;
    last_restore[ctx].done_cycle = ceu_obs::cycle;
    check_control_state(ctx, `CEU_PST_ENABLED);

    // Launch events travel a few cycles behind the state
    started = ceu_obs::cycle;
    do begin
      waiting = 0;
      for (int k = 0; k < image_tags[ctx].size(); k++) begin
        int tag = image_tags[ctx][k];
        if (env.scoreboard.by_tag[tag].saved && !env.scoreboard.by_tag[tag].abandoned) waiting++;
      end
      if (waiting > 0) @(posedge env.ctl_vif.clk);
    end while (waiting > 0 && ceu_obs::cycle - started < 200);
    ceu_obs::check(waiting == 0, $sformatf(
                   "context %0d ENABLED with %0d saved warps not placed again", ctx, waiting));
    count_relocations(ctx);
    last_restore[ctx].warps = image_tags[ctx].size();
    image_times(ctx, 0, last_restore[ctx]);
    stopped[ctx] = 0;
    restores++;
  endtask

  // Warps of the last image placed in another slot, and block-map entries that changed
  function void count_relocations(int ctx);
    for (int k = 0; k < image_tags[ctx].size(); k++) begin
      int tag = image_tags[ctx][k];
      ceu_warp_record record = env.scoreboard.by_tag[tag];
      if (record.saved || !saved_slot.exists(tag)) continue;
      if (record.slot != saved_slot[tag]) relocated_warps++;
      foreach (saved_map[tag][e])
      if (e < record.block_map.size() && record.block_map[e] != saved_map[tag][e]) moved_blocks++;
    end
  endfunction

  task restore(int ctx, input int max_cycles = 0);
    bit ok;
    resume(ctx);
    wait_resumed(ctx, ok, max_cycles);
  endtask

  // Kill a context whose warps are saved: it halts at once and sends no further beat
  task kill_preempted(int ctx);
    command(ctx, `CEU_CCTRL_KILL);
    env.scoreboard.abandon_saved(ctx);
    env.scoreboard.end_save(ctx);
    stopped[ctx] = 1;
  endtask

  // ------------------------------------------------------------------
  // Another context takes every slot and block
  // ------------------------------------------------------------------

  // A program that writes every register of its allocation, spins, and exits. Its loop counts
  // in r30, so it needs at least four blocks.
  function ceu_prog filler_program(int blocks, int spin);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    int last = 8 * blocks - 1;
    void'(prog.add(ceu_prog::s2r(last, `CEU_S2R_SLOT)));
    for (int r = 0; r < last; r++)
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_XOR, r, last, 32'hF111_0000 | (r << 8))));
    ceu_test_lib::open_counted_loop(prog, loop_at, body);
    void'(prog.add(ceu_prog::alu(`CEU_OP_IADD, 0, 0, 1)));
    void'(prog.add(ceu_prog::alu(`CEU_OP_IMUL, 1, 1, 2)));
    ceu_test_lib::close_counted_loop(env, prog, loop_at, body, spin);
    return prog;
  endfunction

  // Send one workgroup of the context that takes the given warps and blocks each
  task take_all(int ctx, output ceu_warp_packet packets[$], input int warps = 16,
                input int blocks = 16, input int spin = 20);
    ceu_prog prog = filler_program(blocks, spin);
    packets = {};
    for (int w = 0; w < warps; w++) begin
      ceu_warp_packet p = env.packet(ctx, prog.base, 16'hFFFF, blocks, 0, warps, w == 0);
      packets.push_back(p);
    end
    send_workgroup(packets);
    $display("[%0d] context %0d takes %0d slots and %0d blocks", ceu_obs::cycle, ctx, warps,
             warps * blocks);
  endtask

  // C_RETIRED counts final OK beats only, never the PREEMPTED ones
  task check_retired_counts(string test);
    logic [31:0] value;
    int ok[4] = '{0, 0, 0, 0};
    foreach (env.scoreboard.by_tag[tag]) begin
      ceu_warp_record record = env.scoreboard.by_tag[tag];
      if (record.done_seen && record.launched && record.model.ended) ok[record.packet.ctx]++;
    end
    for (int c = 0; c < 4; c++) begin
      env.apb.read(ceu_apb_driver::ctx_reg(c, `CEU_REG_C_RETIRED), value);
      ceu_obs::check(value == ok[c], $sformatf(
                     "%s: C_RETIRED of context %0d is %0d, expected %0d final OK beats", test, c,
                     value, ok[c]));
    end
  endtask

  function void summary(string test);
    $display("%s: %0d saves, %0d restores, %0d images and %0d lines checked, %0d warps placed in another slot, %0d blocks moved",
             test, saves, restores, images_checked, lines_checked,
             env.scoreboard.relocated_warps, env.scoreboard.moved_blocks);
    $display("%s: saved warps stopped at a barrier %0d, inside a stack frame %0d, with an active mask other than their launch mask %0d",
             test, saved_at_barrier, saved_in_frames, saved_divergent);
  endfunction
endclass
