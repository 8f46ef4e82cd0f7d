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

  // Drain the context N cycles after it takes a sixteen-pass SLM store or
  // atomic, then enable it again without the zeroing that the control block
  // would make, and read the sixteen words back. A store must write every
  // word and retire without a fault. An atomic must add to every word, and
  // it retires either without a fault or with CEU_FAULT_KILL.
  task automatic drain_trial(bit atomic, int trial, output bit in_flight, output bit killed, output bit hung);
    lsu_op setup = directed_op(`CEU_OP_ST, 1, SlmArea, BankStride, 16'hFFFF);
    lsu_op write = directed_op(atomic ? `CEU_OP_ATOM : `CEU_OP_ST, 1, SlmArea, BankStride, 16'hFFFF);
    lsu_op readback = directed_op(`CEU_OP_LD, 1, SlmArea, BankStride, 16'hFFFF);
    string kind = atomic ? "atomic" : "store";
    logic [31:0] want[Channels];
    logic [15:0] wrong = '0;
    longint start;
    in_flight = 0;
    killed = 0;
    for (int c = 0; c < Channels; c++) begin
      setup.src1[c] = 32'hA000_0000 | (32'(trial) << 8) | 32'(c);
      write.src1[c] = atomic ? (32'h0001_0000 | 32'(c)) : (32'hB000_0000 | (32'(trial) << 8) | 32'(c));
      want[c] = atomic ? setup.src1[c] + write.src1[c] : write.src1[c];
    end
    if (atomic) begin
      write.func = `CEU_ATOM_ADD;
      for (int c = 0; c < Channels; c++) write.want_lo[c] = setup.src1[c];
      write.want_known = 16'hFFFF;
    end

    // Set the old words
    run_alone(setup, hung);
    if (hung) return;

    // Present the write, and drain the context the given cycles after it is taken
    write.allow_dropped = atomic;
    forget_retired();
    queue_op(write);
    start = cycle;
    while (!write.accepted) begin
      step_cycle();
      if (cycle - start > DirectedLimit) begin
        fail($sformatf("watchdog: the SLM %s was not taken", kind));
        hung = 1;
        return;
      end
    end
    repeat (trial) step_cycle();
    in_flight = !write.retired;
    if (ctx_q[DirectedCtx] == `CEU_CTX_ENABLED) ctx_q[DirectedCtx] = `CEU_CTX_DRAINING;
    wait_halted(DirectedCtx, hung);
    if (hung) return;

    // Hold HALTED for a few cycles, then enable again and read the words
    repeat (4) step_cycle();
    ctx_q[DirectedCtx] = `CEU_CTX_ENABLED;
    run_alone(readback, hung);
    if (hung) return;
    if (readback.faulted || readback.written_lo !== 16'hFFFF) begin
      fail($sformatf("%s trial %0d: the read-back load wrote channels %h", kind, trial, readback.written_lo));
      return;
    end
    for (int c = 0; c < Channels; c++) begin
      logic [31:0] word = rf[readback.dst_pa[10:9]][readback.dst_pa[8:0]][32*c+:32];
      if (word !== want[c]) begin
        wrong[c] = 1'b1;
        fail($sformatf("%s trial %0d: SLM word of channel %0d reads %h, expected %h", kind, trial, c, word, want[c]));
      end
    end

    killed = write.faulted;
    if (!write.retired) fail($sformatf("%s trial %0d: never retired", kind, trial));
    else if (write.faulted && !(atomic && write.code == `CEU_FAULT_KILL))
      fail($sformatf("%s trial %0d: retired with fault code %0d", kind, trial, write.code));
    else if (wrong == '0) pass();
  endtask

  task automatic run_drain_slm();
    bit hung;
    bit in_flight;
    bit killed;
    for (int atomic = 0; atomic < 2; atomic++) begin
      string kind = atomic ? "atomic" : "store";
      int drained = 0;
      int kills = 0;
      note($sformatf("drain-slm: %0d %s trials, drain 0 to %0d cycles after the unit takes it", DrainSweep, kind,
                     DrainSweep - 1));
      for (int trial = 0; trial < DrainSweep; trial++) begin
        drain_trial(atomic[0], trial, in_flight, killed, hung);
        if (hung) return;
        if (in_flight) drained++;
        if (killed) kills++;
      end

      // The sweep must start the drain while the instruction is in the unit
      note($sformatf("drain-slm: %0d %s trials drained with it in flight, %0d retired with CEU_FAULT_KILL", drained,
                     kind, kills));
      if (drained == 0) fail($sformatf("no drain started while the SLM %s was in flight", kind));
      else pass();
    end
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
