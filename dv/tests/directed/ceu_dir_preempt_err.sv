// Save and restore errors of the directed tests

class ceu_dir_preempt_err;

  // Three warps of context 0, a workgroup of two and one of one, a block each
  static task three_warps(ceu_env env, ceu_prog spin, int iterations = 40000);
    ceu_dir_pre::spinners(env, spin, 0, 2, 1, iterations);
    ceu_dir_pre::spinners(env, spin, 0, 1, 1, iterations);
  endtask

  // The context faulted in the save engine: HALTED, the record, the saved warps gone
  static task expect_engine_fault(ceu_env env, int ctx, logic [7:0] code, logic [31:0] addr,
                                  longint unsigned since, string what);
    env.scoreboard.draining[ctx] = 1;
    ceu_dir_pre::expect_halted(env, ctx, what);
    ceu_dir_pre::expect_fault(env, ctx, code, addr, what);
    ceu_dir::wr(env, `CEU_REG_IRQ_STATUS, 32'd1 << ctx);
    ceu_dir::idle(env, 200);
    ceu_dir::check(ceu_dir_pre::count_final(ctx, `CEU_DONE_OK, since) == 0, $sformatf(
                   "%s: a warp of context %0d ended OK", what, ctx));
    ceu_dir::check(ceu_dir_pre::count_final(ctx, `CEU_DONE_KILLED, since) == 0, $sformatf(
                   "%s: a warp of context %0d ended KILLED", what, ctx));
    ceu_dir_pre::abandon(env, ctx);
  endtask

  // ------------------------------------------------------------------
  // preempt-save-error: a write error on one save line
  // ------------------------------------------------------------------
  static task save_error(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    logic [31:0] line;
    longint unsigned since;

    ceu_dir_pre::begin_test(env, 400_000, 2);
    line = ceu_dir_pre::image_base(0) + 64 + 128 + 2 * 64;
    ceu_dir_pre::spinners(env, spin, 1, 2, 1, 4000);
    three_warps(env, spin);
    ceu_dir_pre::wait_launches(env, 0, 3);
    ceu_dir::note($sformatf("SLVERR on writes of the line at %h, register r2 of record 0", line));
    ceu_dir_pre::error_line(env, line, `CEU_MEM_PH_WRITE);
    since = ceu_dir::now();
    ceu_dir_pre::preempt(env, 0);
    expect_engine_fault(env, 0, `CEU_FAULT_SAVE, line, since, "write error on a save line");
    ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_FAULTED, since) == 3, $sformatf(
                   "%0d FAULTED beats, expected the three held warps",
                   ceu_dir_pre::count_final(0, `CEU_DONE_FAULTED, since)));
    ceu_dir::check(ceu_dir_pre::count_preempted(0) == 0, "a warp was freed as saved");
    ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_SIZE), 0,
                        "C_SAVE_SIZE after a failed save");
    env.mem.regions = {};
    ceu_dir_pre::finish(env);
    ceu_dir::check(ceu_dir_pre::count_final(1, `CEU_DONE_OK) == 2, "context 1 did not carry on");
  endtask

  // ------------------------------------------------------------------
  // preempt-restore-error-header, preempt-restore-error-record
  // ------------------------------------------------------------------
  static task restore_error(ceu_env env, bit on_record);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    logic [31:0] base;
    logic [31:0] line;
    longint unsigned since;

    ceu_dir_pre::begin_test(env, 400_000, 2);
    base = ceu_dir_pre::image_base(0);
    line = on_record ? base + 64 + (128 + 512) : base;
    ceu_dir_pre::spinners(env, spin, 1, 2, 1, 6000);
    three_warps(env, spin);
    ceu_dir_pre::wait_launches(env, 0, 3);
    ceu_dir_pre::save(env, 0, 3, 3);
    ceu_dir::note($sformatf("SLVERR on reads of the %s line at %h", on_record ?
                            "first state line of record 1" : "header", line));
    ceu_dir_pre::error_line(env, line, `CEU_MEM_PH_READ);
    since = ceu_dir::now();
    ceu_dir_pre::resume(env, 0);
    expect_engine_fault(env, 0, `CEU_FAULT_RESTORE, line, since, "read error on the image");
    if (!on_record)
      ceu_dir::check(ceu_dir_pre::beats_since(0, since) == 0, $sformatf(
                     "%0d beats after a header that could not be read",
                     ceu_dir_pre::beats_since(0, since)));
    ceu_dir::note($sformatf("%0d restored warps launched before the error and ended FAULTED",
                            ceu_dir_pre::count_final(0, `CEU_DONE_FAULTED, since)));
    env.mem.regions = {};
    ceu_dir_pre::finish(env);
    ceu_dir::check(ceu_dir_pre::count_final(1, `CEU_DONE_OK) == 2, "context 1 did not carry on");
  endtask

  // ------------------------------------------------------------------
  // preempt-image-fields: each field of the image out of range
  // ------------------------------------------------------------------
  typedef struct {
    string name;
    int offset;
    int bytes;
    logic [31:0] value;
  } field_row_t;

  static task image_fields(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    logic [31:0] base;
    field_row_t rows[$];
    field_row_t row;
    int good_bytes = ceu_dir_pre::image_bytes(3, 3);
    int faults_seen = 0;

    // Header line at 0, first state line of record 0 at 64
    rows.push_back('{"format word", 0, 4, 32'h4345_5330});
    rows.push_back('{"context above 3", 4, 1, 32'd7});
    rows.push_back('{"warp count above 16", 6, 1, 32'd17});
    rows.push_back('{"block total above 256", 8, 2, 32'd257});
    rows.push_back('{"total bytes against the counts", 12, 4, good_bytes + 64});
    rows.push_back('{"directory entry above 32", 16, 1, 32'd33});
    rows.push_back('{"directory entry beyond the warps", 16 + 3, 1, 32'd1});
    rows.push_back('{"first bit at the warp count", 32, 2, 32'h000D});
    rows.push_back('{"first bit 0 clear", 32, 2, 32'h0004});
    rows.push_back('{"workgroup count above 16", 5, 1, 32'd17});
    rows.push_back('{"record block count against its directory entry", 64 + 17, 1, 32'd2});
    rows.push_back('{"record workgroup warp count", 64 + 18, 1, 32'd3});
    rows.push_back('{"record stack depth above 16", 64 + 16, 1, 32'd17});

    ceu_dir_pre::begin_test(env, 2_000_000, 2);
    base = ceu_dir_pre::image_base(0);
    ceu_dir_pre::spinners(env, spin, 1, 1, 1, 20000);
    foreach (rows[r]) begin
      logic [31:0] line;
      logic [31:0] old_word;
      longint unsigned since;
      row = rows[r];
      line = base + (row.offset & ~63);
      ceu_dir::note($sformatf("row %0d: %s, byte %0d of the image set to %h", r, row.name,
                              row.offset, row.value));
      if (r > 0) begin
        ceu_dir::enable(env, 0);
        ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_BASE), base);
      end
      three_warps(env, spin, 40000 + 100 * r);
      ceu_dir_pre::wait_launches(env, 0, 3 * (r + 1));
      ceu_dir_pre::save(env, 0, 3, 3);
      old_word = env.mem.read_word(base + (row.offset & ~3));
      for (int b = 0; b < row.bytes; b++)
        ceu_dir_pre::poke_byte(env, base + row.offset + b, row.value[8*b+:8]);
      ceu_dir::note($sformatf("row %0d: word at %h was %h, now %h", r, base + (row.offset & ~3),
                              old_word, env.mem.read_word(base + (row.offset & ~3))));
      since = ceu_dir::now();
      ceu_dir_pre::resume(env, 0);
      expect_engine_fault(env, 0, `CEU_FAULT_RESTORE, line, since, row.name);
      faults_seen++;
    end
    ceu_dir::note($sformatf("%0d rows ran", faults_seen));
    ceu_dir::enable(env, 0);
    ceu_dir_pre::finish(env);
  endtask

  // ------------------------------------------------------------------
  // preempt-quota-lowered: a quota lowered below the image while PREEMPTED
  // ------------------------------------------------------------------
  static task quota_lowered(ceu_env env);
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    logic [31:0] base;
    int quotas[3][2] = '{'{2, 256}, '{16, 2}, '{3, 3}};

    ceu_dir_pre::begin_test(env, 800_000, 2);
    base = ceu_dir_pre::image_base(0);
    foreach (quotas[r]) begin
      longint unsigned since;
      if (r > 0) ceu_dir::enable(env, 0);
      ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_SAVE_BASE), base);
      three_warps(env, spin, (r == 2) ? 3000 : 40000);
      ceu_dir_pre::wait_launches(env, 0, 3 * (r + 1));
      ceu_dir_pre::save(env, 0, 3, 3);
      ceu_dir::note($sformatf("quota lowered to %0d warps and %0d blocks while PREEMPTED",
                              quotas[r][0], quotas[r][1]));
      ceu_dir::wr(env, ceu_dir::creg(0, `CEU_REG_C_QUOTA), (quotas[r][1] << 16) | quotas[r][0]);
      since = ceu_dir::now();
      if (r < 2) begin
        ceu_dir_pre::resume(env, 0);
        expect_engine_fault(env, 0, `CEU_FAULT_RESTORE, base, since, $sformatf(
                            "image above a quota of %0d warps and %0d blocks", quotas[r][0],
                            quotas[r][1]));
      end else begin
        ceu_dir::note("a quota equal to the image lets the resume complete");
        ceu_dir_pre::restore(env, 0);
      end
    end
    ceu_dir_pre::finish(env);
    ceu_dir::check(ceu_dir_pre::count_final(0, `CEU_DONE_OK) == 3, $sformatf(
                   "%0d OK beats, expected the three warps of the last row",
                   ceu_dir_pre::count_final(0, `CEU_DONE_OK)));
  endtask
endclass
