// Directed replacement and SLM drain runs

  localparam int DirectedSlot = 0;
  localparam int DirectedCtx = 0;
  localparam int DirectedLimit = 5000;
  localparam logic [31:0] ReplaceBase = 32'h0005_0040;
  localparam logic [31:0] SetStride = 32'h0000_2000;
  localparam logic [31:0] SlmArea = 32'h0000_0400;
  localparam logic [31:0] BankStride = 32'd128;
  localparam int DrainSweep = 40;

  int line_reads[logic [31:0]];

  // Count the read bursts that reach each line
  function automatic void count_reads();
    while (mem.fresh.size() != 0) begin
      lsu_txn t = mem.fresh.pop_front();
      if (t.write) continue;
      for (int l = 0; l < t.lines(); l++) line_reads[t.first_line()+32'(64*l)]++;
    end
  endfunction

  function automatic int reads_of(logic [31:0] line_addr);
    return line_reads.exists(line_addr) ? line_reads[line_addr] : 0;
  endfunction

  // Build a 32-bit access of one slot with channel c at base + c * stride
  function automatic lsu_op directed_op(logic [7:0] opcode, bit space, logic [31:0] base, logic [31:0] stride,
                                        logic [15:0] exec);
    lsu_op op = new();
    op.warp = -1;
    op.slot = DirectedSlot;
    op.ctx = DirectedCtx;
    op.opcode = opcode;
    op.size = `CEU_SIZE_B32;
    op.space = space;
    op.func = 4'd0;
    op.imm = 32'd0;
    op.dst = 8'd8;
    op.exec = exec;
    op.want_known = '0;
    for (int c = 0; c < Channels; c++) begin
      op.src0[c] = exec[c] ? base + 32'(c) * stride : ($urandom() | 32'h1);
      op.src1[c] = $urandom();
      op.src1_hi[c] = $urandom();
      op.src2[c] = $urandom();
    end
    return op;
  endfunction

  // Forget checked operations, so that a release is matched only against
  // operations in flight
  function automatic void forget_retired();
    int keys[$];
    foreach (ops[k]) begin
      if (!ops[k].retired) continue;
      if (!ops[k].src_done) fail($sformatf("%s: retired with no src_done", ops[k].name()));
      keys.push_back(k);
    end
    foreach (keys[i]) ops.delete(keys[i]);
  endfunction

  // Run one operation until it has retired and the unit is quiet
  task automatic run_alone(lsu_op op, output bit hung);
    longint start = cycle;
    hung = 0;
    forget_retired();
    queue_op(op);
    while (!op.retired || !quiet()) begin
      step_cycle();
      count_reads();
      if (cycle - start > DirectedLimit) begin
        fail($sformatf("watchdog: %s did not retire", op.name()));
        hung = 1;
        return;
      end
    end
  endtask

  // Load channel 0 of one line and check its word against memory
  task automatic load_line(logic [31:0] line_addr, output bit hung);
    lsu_op op = directed_op(`CEU_OP_LD, 0, line_addr, 32'd0, 16'h0001);
    op.want_lo[0] = pattern_word(line_addr);
    op.want_known = 16'h0001;
    run_alone(op, hung);
  endtask

  // Load five lines of one set. After a hit on the first line the fifth
  // must replace another way, so a later load of the first makes no read.
  task automatic run_replace();
    logic [31:0] line[5];
    bit hung;
    for (int k = 0; k < 5; k++) line[k] = ReplaceBase + 32'(k) * SetStride;
    note($sformatf("replace: lines %h to %h of one set", line[0], line[4]));

    note("replace: fill four ways");
    for (int k = 0; k < 4; k++) begin
      load_line(line[k], hung);
      if (hung) return;
      if (reads_of(line[k]) != 1) fail($sformatf("line %h was read %0d times on its first load", line[k], reads_of(line[k])));
      else pass();
    end

    note("replace: hit on the first line");
    load_line(line[0], hung);
    if (hung) return;
    if (reads_of(line[0]) != 1) fail($sformatf("the repeated load of line %h missed", line[0]));
    else pass();

    note("replace: fifth line, then the first again");
    load_line(line[4], hung);
    if (hung) return;
    if (reads_of(line[4]) != 1) fail($sformatf("line %h was read %0d times on its first load", line[4], reads_of(line[4])));
    else pass();
    load_line(line[0], hung);
    if (hung) return;
    if (reads_of(line[0]) != 1)
      fail($sformatf("line %h, the one used last, was replaced by line %h", line[0], line[4]));
    else pass();
  endtask

  // Wait until the context has drained and halted
  task automatic wait_halted(int ctx, output bit hung);
    longint start = cycle;
    hung = 0;
    while (ctx_q[ctx] != `CEU_CTX_HALTED) begin
      step_cycle();
      count_reads();
      if (cycle - start > DirectedLimit) begin
        fail($sformatf("watchdog: context %0d did not halt", ctx));
        hung = 1;
        return;
      end
    end
  endtask

  // Drain the context of a sixteen-pass SLM store, all channels on one bank,
  // one cycle later on each trial. The store is either dropped whole before
  // its first access or finishes normally, so its words are all old or all new.
  task automatic run_drain_slm();
    int dropped = 0;
    int finished = 0;
    bit hung;
    note($sformatf("drain-slm: %0d trials, drain 0 to %0d cycles after the store is taken", DrainSweep, DrainSweep - 1));
    for (int trial = 0; trial < DrainSweep; trial++) begin
      lsu_op setup = directed_op(`CEU_OP_ST, 1, SlmArea, BankStride, 16'hFFFF);
      lsu_op store = directed_op(`CEU_OP_ST, 1, SlmArea, BankStride, 16'hFFFF);
      lsu_op readback = directed_op(`CEU_OP_LD, 1, SlmArea, BankStride, 16'hFFFF);
      logic [15:0] old_words = '0;
      logic [15:0] new_words = '0;
      longint start;
      for (int c = 0; c < Channels; c++) begin
        setup.src1[c] = 32'hA000_0000 | (32'(trial) << 8) | 32'(c);
        store.src1[c] = 32'hB000_0000 | (32'(trial) << 8) | 32'(c);
      end

      // Set the old words
      run_alone(setup, hung);
      if (hung) return;

      // Present the store, and drain the context the given cycles after it is taken
      store.allow_dropped = 1;
      queue_op(store);
      start = cycle;
      while (!store.accepted) begin
        step_cycle();
        if (cycle - start > DirectedLimit) begin
          fail("watchdog: the SLM store was not taken");
          return;
        end
      end
      repeat (trial) step_cycle();
      if (ctx_q[DirectedCtx] == `CEU_CTX_ENABLED) ctx_q[DirectedCtx] = `CEU_CTX_DRAINING;
      wait_halted(DirectedCtx, hung);
      if (hung) return;

      // Hold HALTED for a few cycles, then enable again without zeroing the
      // window, which the control block would do, to read what the store left
      repeat (4) step_cycle();
      ctx_q[DirectedCtx] = `CEU_CTX_ENABLED;
      run_alone(readback, hung);
      if (hung) return;
      if (readback.faulted || readback.written_lo !== 16'hFFFF) begin
        fail($sformatf("trial %0d: the read-back load wrote channels %h", trial, readback.written_lo));
        continue;
      end
      for (int c = 0; c < Channels; c++) begin
        logic [31:0] word = rf[readback.dst_pa[10:9]][readback.dst_pa[8:0]][32*c+:32];
        if (word == setup.src1[c]) old_words[c] = 1'b1;
        else if (word == store.src1[c]) new_words[c] = 1'b1;
        else fail($sformatf("trial %0d: SLM word of channel %0d reads %h", trial, c, word));
      end

      if (store.faulted && store.code == `CEU_FAULT_KILL && old_words == 16'hFFFF) begin
        dropped++;
        pass();
      end else if (!store.faulted && new_words == 16'hFFFF) begin
        finished++;
        pass();
      end else begin
        fail($sformatf("trial %0d: store retired with fault %0d code %0d, channels %h written and %h not",
                       trial, store.faulted, store.code, new_words, old_words));
      end
    end

    // The sweep must reach both sides of the first access
    note($sformatf("drain-slm: %0d stores dropped whole, %0d finished", dropped, finished));
    if (dropped == 0 || finished == 0) fail("the drain never fell on both sides of the first SLM access");
    else pass();
  endtask

  task automatic run_directed(string name);
    configure(1);
    mem.exclusive_slave = 1;
    mem.clear_odds = 0;
    mem.free_mode = 1;
    apply_reset(4);
    enable_contexts(4'(1 << DirectedCtx));
    if (abort_run) return;
    case (name)
      "replace": run_replace();
      "drain-slm": run_drain_slm();
      default: fail($sformatf("unknown directed run %s", name));
    endcase
    check_balance();
  endtask
