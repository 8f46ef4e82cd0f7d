// Random traffic

  localparam int RandomSlots = 8;
  localparam int RandomOpsPerSlot = 300;
  localparam int RandomRegions = 6;
  localparam int SharedRegions = 4;
  localparam int SlmAreaBytes = 256;
  localparam int RandomCycleLimit = 400000;
  localparam int InvalidateEvery = 1500;
  localparam logic [31:0] GlobalBase = 32'h0010_0000;
  localparam logic [31:0] GlobalStride = 32'h0000_2000;
  localparam logic [31:0] SharedBase = 32'h0020_0000;
  localparam logic [31:0] CounterAddr = 32'h0030_0040;
  localparam int CounterOdds = 4;

  int generated[Slots];
  int readback_left[Slots];
  int stat_kind[3];
  int stat_slm;
  int stat_pairs;
  int stat_exclusive;
  int stat_counter;

  // Each slot owns its regions and SLM words, so its results depend only on
  // its own program order
  function automatic logic [31:0] region_of(int slot, int k);
    return GlobalBase + 32'(slot) * 32'h100 + 32'(k) * GlobalStride;
  endfunction

  function automatic logic [31:0] slm_area_of(int slot);
    return 32'd1024 + 32'(slot / Ctxs) * SlmAreaBytes;
  endfunction

  // Context that owns an address, -1 for the shared read-only regions, or
  // -2 for the counter line
  function automatic int owner_ctx(logic [31:0] addr, output bit legal);
    legal = 1;
    if (addr >= SharedBase && addr < SharedBase + 32'(128 * SharedRegions)) return -1;
    if (addr == {CounterAddr[31:6], 6'd0}) return -2;
    legal = 0;
    for (int s = 0; s < RandomSlots; s++) begin
      for (int k = 0; k < RandomRegions; k++) begin
        if (addr >= region_of(s, k) && addr < region_of(s, k) + 128) begin
          legal = 1;
          return s % Ctxs;
        end
      end
    end
    return -1;
  endfunction

  function automatic bit reg_busy(int slot, int register);
    foreach (ops[k]) begin
      lsu_op op = ops[k];
      if (op.slot != slot || op.retired || !op.writes_register()) continue;
      if (register == op.dst || (op.pair() && register == op.dst + 1)) return 1;
    end
    for (int i = 0; i < slot_queue[slot].size(); i++) begin
      lsu_op op = slot_queue[slot][i];
      if (register == op.dst || (op.pair() && register == op.dst + 1)) return 1;
    end
    return 0;
  endfunction

  function automatic logic [31:0] float_operand();
    logic [31:0] specials[12] = '{32'h0000_0000, 32'h8000_0000, 32'h3F80_0000, 32'hBF80_0000, 32'h7F80_0000,
                                  32'hFF80_0000, 32'h7FC0_0000, 32'h7F80_0001, 32'h0000_0001, 32'h807F_FFFF,
                                  32'h7F7F_FFFF, 32'h4049_0FDB};
    if ($urandom_range(99) < 40) return specials[$urandom_range(11)];
    return $urandom();
  endfunction

  function automatic logic [15:0] random_mask();
    int pick = $urandom_range(99);
    if (pick < 35) return 16'hFFFF;
    if (pick < 50) return 16'h0001 << $urandom_range(15);
    if (pick < 60) return 16'h000F << (4 * $urandom_range(3));
    begin
      logic [15:0] mask = $urandom();
      return (mask == 0) ? 16'h8000 : mask;
    end
  endfunction

  // Pick a free destination, even for a pair
  function automatic void pick_destination(lsu_op op);
    op.dst = 8'd8;
    if (!op.writes_register()) return;
    for (int tries = 0; tries < 64; tries++) begin
      int candidate = 8 + 2 * $urandom_range(59);
      if (!reg_busy(op.slot, candidate) && !reg_busy(op.slot, candidate + 1)) begin
        op.dst = 8'(candidate);
        return;
      end
    end
  endfunction

  function automatic lsu_op random_op(int slot, bit readback, int readback_index);
    lsu_op op = new();
    int kind = $urandom_range(99);
    int pattern = $urandom_range(99);
    logic [31:0] area;
    logic [31:0] second;
    int area_bytes;
    int bytes;
    op.warp = -1;
    op.slot = slot;
    op.ctx = slot % Ctxs;
    op.opcode = (kind < 45) ? `CEU_OP_LD : (kind < 80) ? `CEU_OP_ST : `CEU_OP_ATOM;
    op.space = $urandom_range(99) < 30;
    op.size = (op.opcode == `CEU_OP_ATOM) ? `CEU_SIZE_B32 : 3'($urandom_range(5));
    op.func = (op.opcode == `CEU_OP_ATOM) ? 4'($urandom_range(12)) : 4'($urandom_range(15));
    op.exec = random_mask();

    // Read back every owned line and SLM word at the end, with full masks
    if (readback) begin
      op.opcode = `CEU_OP_LD;
      op.size = `CEU_SIZE_B32;
      op.exec = 16'hFFFF;
      op.space = readback_index >= 2 * RandomRegions;
      pattern = 0;
    end

    // Now and then, every slot adds one per channel to the shared counter
    if (!readback && $urandom_range(99) < CounterOdds) begin
      op.opcode = `CEU_OP_ATOM;
      op.func = `CEU_ATOM_ADD;
      op.size = `CEU_SIZE_B32;
      op.space = 0;
      op.counter = 1;
      op.imm = 32'd0;
      for (int c = 0; c < Channels; c++) begin
        op.src0[c] = op.exec[c] ? CounterAddr : ($urandom() | 32'h1);
        op.src1[c] = 32'd1;
        op.src2[c] = $urandom();
      end
      pick_destination(op);
      stat_counter++;
      return op;
    end

    bytes = op.bytes();
    if (op.space) begin
      area = slm_area_of(slot);
      area_bytes = SlmAreaBytes;
      second = area;
    end else if (op.opcode == `CEU_OP_LD && $urandom_range(99) < 15) begin
      area = SharedBase + 32'(128 * $urandom_range(SharedRegions - 1));
      area_bytes = 128;
      second = SharedBase + 32'(128 * $urandom_range(SharedRegions - 1));
    end else begin
      area = region_of(slot, $urandom_range(RandomRegions - 1));
      area_bytes = 128;
      second = region_of(slot, $urandom_range(RandomRegions - 1));
    end
    if (readback) begin
      area = op.space ? slm_area_of(slot) + 32'(64 * (readback_index - 2 * RandomRegions)) :
          region_of(slot, readback_index / 2) + 32'(64 * (readback_index % 2));
    end

    // Pick unit-stride, random, single or two-region addresses
    begin
      int start = bytes * $urandom_range(area_bytes / bytes - 1);
      int span = 16 * bytes;
      if (span <= area_bytes) start = bytes * $urandom_range((area_bytes - span) / bytes);
      else start = 0;
      if (readback) start = 0;
      for (int c = 0; c < Channels; c++) begin
        logic [31:0] addr;
        if (pattern < 35) addr = area + 32'(start + (span <= area_bytes ? c * bytes : (c * bytes) % area_bytes));
        else if (pattern < 75) addr = area + 32'(bytes * $urandom_range(area_bytes / bytes - 1));
        else if (pattern < 90) addr = area + 32'(start);
        else addr = ((c % 2) ? second : area) + 32'(bytes * $urandom_range(area_bytes / bytes - 1));
        op.src0[c] = addr;
      end
    end

    // Use a zero offset or any value, with src0 wrapping to meet it
    op.imm = ($urandom_range(99) < 40) ? 32'd0 : $urandom();
    for (int c = 0; c < Channels; c++) begin
      op.src0[c] = op.exec[c] ? op.src0[c] - op.imm : ($urandom() | 32'h1);
      op.src1[c] = $urandom();
      op.src1_hi[c] = $urandom();
      op.src2[c] = $urandom();
      if (op.opcode == `CEU_OP_ATOM && op.func >= `CEU_ATOM_FADD) begin
        op.src1[c] = float_operand();
      end else if (op.opcode == `CEU_OP_ATOM && op.func == `CEU_ATOM_CAS && $urandom_range(1)) begin
        logic [31:0] addr = op.addr(c);
        bit known;
        for (int b = 0; b < 4; b++) op.src1[c][8*b+:8] = ref_read(op.space, op.ctx, addr + b, known);
      end
    end

    pick_destination(op);
    stat_kind[op.opcode == `CEU_OP_LD ? 0 : op.opcode == `CEU_OP_ST ? 1 : 2]++;
    if (op.space) stat_slm++;
    return op;
  endfunction

  // Check every new burst against the owner of its lines
  function automatic void random_fresh();
    while (mem.fresh.size() != 0) begin
      lsu_txn t = mem.fresh.pop_front();
      bit legal;
      int owner;
      if (t.excl) stat_exclusive++;
      if (!t.write && t.lines() == 2) stat_pairs++;
      for (int l = 0; l < t.lines(); l++) begin
        owner = owner_ctx(t.first_line() + 32'(64 * l), legal);
        if (!legal) fail($sformatf("burst at %h reaches a line no instruction used", t.addr));
        else if (owner >= 0 && t.user != 2'(owner))
          fail($sformatf("burst at %h carries user %0d, owner context %0d", t.addr, t.user, owner));
        else if (t.write && owner == -1) fail($sformatf("write burst into the read-only region at %h", t.addr));
        else pass();
      end
    end
  endfunction

  function automatic void check_memory();
    int mismatches = 0;
    foreach (mem.mem[addr]) begin
      logic [7:0] want = ref_glb.exists(addr) ? ref_glb[addr] : pattern_byte(addr);
      if ((addr & ~32'd3) == CounterAddr) continue;
      if (mem.mem[addr] !== want) begin
        mismatches++;
        if (mismatches <= 8) fail($sformatf("memory byte %h is %h, expected %h", addr, mem.mem[addr], want));
      end
    end
    foreach (ref_glb[addr]) begin
      if (!mem.mem.exists(addr) && ref_glb[addr] !== pattern_byte(addr)) begin
        mismatches++;
        if (mismatches <= 8) fail($sformatf("memory byte %h was never written, expected %h", addr, ref_glb[addr]));
      end
    end
    if (mismatches > 8) fail($sformatf("%0d memory bytes differ in all", mismatches));
    if (mismatches == 0) pass();
  endfunction

  // After a reset the model's memory is the reference, and SLM is unknown
  function automatic void reset_reference();
    ref_glb.delete();
    foreach (mem.mem[addr]) if ((addr & ~32'd3) != CounterAddr) ref_glb[addr] = mem.mem[addr];
    ref_slm.delete();
    counter_base = mem.read_word(CounterAddr);
    counter_adds = 0;
    counter_taken.delete();
  endfunction

  // The counter ends at its start plus one per add, and every value below
  // that was found exactly once
  function automatic void check_counter();
    logic [31:0] word = mem.read_word(CounterAddr);
    if (word != counter_base + 32'(counter_adds))
      fail($sformatf("counter ends at %h, expected %h after %0d adds", word, counter_base + 32'(counter_adds), counter_adds));
    else if (counter_taken.size() != counter_adds)
      fail($sformatf("%0d counter values were found for %0d adds", counter_taken.size(), counter_adds));
    else begin
      foreach (counter_taken[value])
        if (value - counter_base >= 32'(counter_adds)) fail($sformatf("counter value %h is out of range", value));
      pass();
    end
  endfunction

  // Next operation of each slot once the previous one has its sources
  function automatic void generate_next(ref int total, input bit readback);
    for (int s = 0; s < RandomSlots; s++) begin
      if (slot_queue[s].size() != 0) continue;
      if (last_op[s] != null && !last_op[s].src_done) continue;
      if (generated[s] < RandomOpsPerSlot) begin
        queue_op(random_op(s, 0, 0));
        generated[s]++;
        total++;
      end else if (readback && readback_left[s] > 0) begin
        readback_left[s]--;
        queue_op(random_op(s, 1, readback_left[s]));
      end
    end
  endfunction

  // Forget retired instructions once checked, keeping each slot's last one
  function automatic void prune_retired();
    int keys[$];
    foreach (ops[k]) if (ops[k].retired && ops[k] != last_op[ops[k].slot]) keys.push_back(k);
    foreach (keys[i]) begin
      lsu_op op = ops[keys[i]];
      if (!op.src_done) fail($sformatf("%s: retired with no src_done", op.name()));
      if (op.writes_register() && !op.faulted && !op.released) fail($sformatf("%s: retired with no release", op.name()));
      ops.delete(keys[i]);
    end
  endfunction

  // A misaligned load and an SLM store outside the window, each of which must
  // fault at the address check with no effect
  task automatic fault_tail();
    localparam int FaultCtx = Ctxs - 1;
    for (int k = 0; k < 2; k++) begin
      lsu_op op = new();
      int bursts = mem.next_handle;
      int writes = mem_incs;
      logic [31:0] want_addr;
      logic [7:0] want_code = k ? `CEU_FAULT_SLM_BOUNDS : `CEU_FAULT_MISALIGNED;
      longint start = cycle;
      op.warp = -1;
      op.slot = FaultCtx + Ctxs * k;
      op.ctx = FaultCtx;
      op.opcode = k ? `CEU_OP_ST : `CEU_OP_LD;
      op.size = `CEU_SIZE_B32;
      op.space = k;
      op.exec = 16'h0F0E;
      op.dst = 8'd40;
      op.imm = 32'd0;
      op.allow_dropped = 1;
      for (int c = 0; c < Channels; c++) begin
        op.src0[c] = k ? 32'(SlmWindow - 64 + 8 * c) : region_of(op.slot, 0) + 32'(4 * c) + ((c >= 8) ? 32'd2 : 32'd0);
        op.src1[c] = $urandom();
      end
      want_addr = k ? 32'(SlmWindow - 64 + 8 * 8) : region_of(op.slot, 0) + 32'(4 * 8 + 2);
      first_fault[FaultCtx] = -1;
      ctx_q[FaultCtx] = `CEU_CTX_ENABLED;
      queue_op(op);
      while (!op.retired || ctx_q[FaultCtx] == `CEU_CTX_DRAINING) begin
        step_cycle();
        random_fresh();
        if (cycle - start > StallLimit) begin
          fail($sformatf("watchdog: %s did not retire and drain", k ? "SLM store outside the window" : "misaligned load"));
          return;
        end
      end
      if (!op.faulted || op.code != want_code) fail($sformatf("%s: retired with fault %0d code %0d, expected code %0d", op.name(), op.faulted, op.code, want_code));
      else if (first_fault[FaultCtx] != int'(want_code) || !first_fault_agu[FaultCtx])
        fail($sformatf("%s: fault record code %0d, from the address check %0d", op.name(), first_fault[FaultCtx], first_fault_agu[FaultCtx]));
      // The document does not say whether an SLM fault reports the offset or
      // the SLM address, so either is taken
      else if (first_fault_addr[FaultCtx] != want_addr &&
               !(k && first_fault_addr[FaultCtx] == want_addr + 32'(FaultCtx * SlmWindow)))
        fail($sformatf("%s: fault address %h, expected %h", op.name(), first_fault_addr[FaultCtx], want_addr));
      else if (mem.next_handle != bursts || mem_incs != writes || op.written_lo != 0)
        fail($sformatf("%s: the faulting instruction had an effect", op.name()));
      else pass();
    end
  endtask

  task automatic run_random(string variant);
    int total = 0;
    int reset_at = -1;
    longint start;
    bit readback = 0;
    random_mode = 1;
    if (variant == "b") reset_at = RandomSlots * RandomOpsPerSlot / 2;
    else if (variant != "a") begin
      fail($sformatf("unknown random variant %s", variant));
      return;
    end
    configure(255);
    mem.exclusive_slave = 1;
    mem.clear_odds = 20;
    mem.free_mode = 1;
    apply_reset(4);
    enable_contexts('1);
    if (abort_run) return;

    // Mark every SLM byte the slots use as zero
    for (int s = 0; s < RandomSlots; s++)
      for (int b = 0; b < SlmAreaBytes; b++) ref_slm[(s % Ctxs) * SlmWindow + int'(slm_area_of(s)) + b] = 8'h00;
    counter_base = mem.read_word(CounterAddr);
    start = cycle;
    last_progress = cycle;
    note($sformatf("random-%s: %0d slots, %0d operations each%s", variant, RandomSlots, RandomOpsPerSlot,
                   reset_at >= 0 ? ", reset in mid traffic" : ""));

    forever begin
      step_cycle();
      random_fresh();

      generate_next(total, readback);

      // Occasional invalidation of one context, which changes no value
      if ((cycle - start) % InvalidateEvery == InvalidateEvery - 1) inval_req[$urandom_range(Ctxs - 1)] <= 1'b1;

      // Reset once in mid traffic with bursts open, and present an
      // instruction in the first cycle after it
      if (reset_at >= 0 && total >= reset_at && (mem.outstanding_count() >= 2 || total >= reset_at + 100)) begin
        note($sformatf("reset with %0d bursts open", mem.outstanding_count()));
        reset_at = -1;
        apply_reset(3);
        reset_reference();
        generate_next(total, readback);
        first_after_reset = 1;
        last_progress = cycle;
      end

      if (!readback) begin
        bit all_done = 1;
        for (int s = 0; s < RandomSlots; s++) if (generated[s] < RandomOpsPerSlot) all_done = 0;
        if (all_done) begin
          readback = 1;
          for (int s = 0; s < RandomSlots; s++) readback_left[s] = 2 * RandomRegions + SlmAreaBytes / 64;
          note("traffic generated, reading back every owned line and SLM word");
        end
      end else begin
        bit finished = quiet();
        for (int s = 0; s < RandomSlots; s++) if (readback_left[s] != 0) finished = 0;
        if (finished) break;
      end

      if ((cycle - start) % ReportEvery == 0)
        note($sformatf("%0d operations generated, %0d in flight, %0d bursts open", total, ops.size(), mem.outstanding_count()));
      if (work_pending() && cycle - last_progress > StallLimit) begin
        fail($sformatf("watchdog: no progress for %0d cycles (%0d generated, %0d bursts open)", StallLimit, total,
                       mem.outstanding_count()));
        return;
      end
      if (cycle - start > RandomCycleLimit) begin
        fail($sformatf("watchdog: not finished after %0d cycles", RandomCycleLimit));
        return;
      end

      prune_retired();
      mem.forget_answered();
    end
    check_memory();
    check_counter();
    check_balance();
    if (variant == "a") fault_tail();
    check_balance();
    note($sformatf("loads %0d, stores %0d, atomics %0d, counter adds %0d, SLM %0d, region bursts %0d, exclusive bursts %0d, monitor clears %0d",
                   stat_kind[0], stat_kind[1], stat_kind[2], stat_counter, stat_slm, stat_pairs, stat_exclusive, mem.clears));
  endtask
