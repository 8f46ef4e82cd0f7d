// Directed test of workgroup cancellation

class ceu_dir_cancel;

  static function int done_status(int tag);
    foreach (ceu_dir::dones[i])
    if (ceu_dir::dones[i].beat[`CEU_DONE_TAG] == tag) return ceu_dir::dones[i].beat[`CEU_DONE_STATUS];
    return -1;
  endfunction

  static function string status_name(int status);
    case (status)
      `CEU_DONE_OK: return "OK";
      `CEU_DONE_FAULTED: return "FAULTED";
      `CEU_DONE_KILLED: return "KILLED";
      `CEU_DONE_DROPPED: return "DROPPED";
      default: return "none";
    endcase
  endfunction

  static function void expect_status(int tag, int want, string what);
    int status = done_status(tag);
    ceu_dir::check(status == want, $sformatf(
                   "%s (tag %0d) ended %s, expected %s", what, tag, status_name(status), status_name(
                   want)));
  endfunction

  // Drop a workgroup at its first header, then send the rest to the enabled context
  static task dropped_opening(ceu_env env, ceu_prog spin, int ctx, bit over_quota, output int drops);
    localparam int Warps = 4;
    ceu_warp_packet group[Warps];
    int fresh_tags[2];

    for (int w = 0; w < Warps; w++)
      group[w] = ceu_dir_ctx::spin_packet(env, spin, ctx, 1, 20, 16'hFFFF, Warps, w == 0);
    ceu_dir::send(env, group[0]);
    if (over_quota) ceu_dir::wait_state(env, ctx, `CEU_CTX_HALTED);
    ceu_dir::finish_all(env);
    expect_status(group[0].tag, `CEU_DONE_DROPPED, "first warp of the dropped workgroup");

    // Enable with a quota of two warps, which the rest of the workgroup would fit
    ceu_dir::enable(env, ctx, 2, 256);
    for (int w = 1; w < Warps; w++) ceu_dir::send(env, group[w]);
    ceu_dir::finish_all(env);
    for (int w = 1; w < Warps; w++)
      expect_status(group[w].tag, `CEU_DONE_DROPPED, $sformatf("warp %0d of the dropped workgroup", w));

    for (int w = 0; w < 2; w++) begin
      ceu_warp_packet p = ceu_dir_ctx::spin_packet(env, spin, ctx, 1, 20, 16'hFFFF, 2, w == 0);
      fresh_tags[w] = p.tag;
      ceu_dir::send(env, p);
    end
    ceu_dir::finish_all(env);
    foreach (fresh_tags[w])
      expect_status(fresh_tags[w], `CEU_DONE_OK, $sformatf("warp %0d of the next workgroup", w));
    ceu_dir::expect_reg(env, ceu_dir::creg(ctx, `CEU_REG_C_DROPPED), Warps, "C_DROPPED");
    drops = Warps;
  endtask

  // ------------------------------------------------------------------
  // wg-cancel
  // ------------------------------------------------------------------
  static task wg_cancel(ceu_env env);
    localparam int Offsets = 12;
    localparam int Warps = 4;
    ceu_prog spin = ceu_dir_ctx::spin_program(env);
    int dropped_second[Offsets];
    int first_drop = -1;
    int drops = 0;
    int quota_warps[4] = '{16, 16, 16, 16};
    int quota_blocks[4] = '{256, 256, 256, 256};
    int opening_drops;

    ceu_dir::start(env);
    ceu_dir::watchdog(env, 2_000_000);

    // Present beats without gaps so that each offset lands on a known cycle
    env.dispatch.gap_percent = 0;
    env.done.stall_percent = 0;

    ceu_dir::enable(env, 0);
    ceu_dir::enable(env, 1);

    for (int offset = 0; offset < Offsets; offset++) begin
      ceu_warp_packet p;
      ceu_warp_packet group[Warps];
      int neighbour_tag;
      int tags[Warps];
      int normal_tags[2];
      int dropped_here;
      logic [31:0] dropped_before;
      logic [31:0] dropped_after;
      longint unsigned kill_start;
      longint unsigned kill_end;
      longint unsigned second_taken;

      ceu_dir::note($sformatf("offset %0d: context 0 spins while context 1 opens a workgroup of %0d",
                              offset, Warps));
      ceu_dir::rd(env, ceu_dir::creg(1, `CEU_REG_C_DROPPED), dropped_before);
      p = ceu_dir_ctx::spin_packet(env, spin, 0, 1, 400, 16'hFFFF);
      neighbour_tag = p.tag;
      ceu_dir::send(env, p);
      for (int w = 0; w < Warps; w++) begin
        group[w] = ceu_dir_ctx::spin_packet(env, spin, 1, 1, 5000, 16'hFFFF, Warps, w == 0);
        tags[w] = group[w].tag;
        // Send the later headers alone so that they can follow each other in consecutive cycles
        if (w > 0) group[w].payload_beats = 0;
      end
      ceu_dir::send(env, group[0]);
      while (ceu_dir::launch_cycle(tags[0]) < 0) ceu_dir::idle(env, 1);

      // Offer the second header a fixed number of cycles after the KILL starts
      env.scoreboard.killed[1] = 1;
      fork
        begin
          kill_start = ceu_dir::now();
          ceu_dir::command(env, 1, `CEU_CCTRL_KILL);
          kill_end = ceu_dir::now();
        end
        begin
          ceu_dir::idle(env, offset);
          ceu_dir::send(env, group[1]);
          second_taken = ceu_dir::now();
        end
      join

      ceu_dir::wait_state(env, 1, `CEU_CTX_HALTED);
      ceu_dir::finish_all(env);
      expect_status(tags[0], `CEU_DONE_KILLED, "first warp of the killed workgroup");
      dropped_second[offset] = done_status(tags[1]) == `CEU_DONE_DROPPED;
      ceu_dir::check(done_status(tags[1]) >= 0, $sformatf("second warp (tag %0d) ended %s",
                     tags[1],
                     status_name(
                         done_status(tags[1])
                     )));
      ceu_dir::note($sformatf("second header taken %0d cycles after the KILL write ended, %s",
                              longint'(second_taken) - longint'(kill_end),
                              status_name(done_status(tags[1]))));

      ceu_dir::check_headroom(env, quota_warps, quota_blocks, "halted");

      ceu_dir::note("context 1 enabled again, then the rest of the workgroup arrives");
      ceu_dir::enable(env, 1);
      ceu_dir::check_headroom(env, quota_warps, quota_blocks, "enabled again");
      for (int w = 2; w < Warps; w++) begin
        ceu_dir::send(env, group[w]);
        ceu_dir::idle(env, 4);
        ceu_dir::check_headroom(env, quota_warps, quota_blocks, $sformatf("warp %0d sent", w));
      end
      ceu_dir::finish_all(env);
      for (int w = 2; w < Warps; w++)
        expect_status(tags[w], `CEU_DONE_DROPPED, $sformatf("warp %0d of the cancelled workgroup", w));
      foreach (ceu_dir::events[i])
      ceu_dir::check(!(ceu_dir::events[i].ev.port == `CEU_RET_DISPATCH &&
                       ceu_dir::events[i].tag inside {tags[2], tags[3]}), $sformatf(
                     "a warp of the cancelled workgroup was launched into slot %0d",
                     ceu_dir::events[i].ev.slot));

      ceu_dir::note("a new workgroup of context 1 and a warp of context 0 run normally");
      for (int w = 0; w < 2; w++) begin
        p = ceu_dir_ctx::spin_packet(env, spin, 1, 2, 20, 16'hFFFF, 2, w == 0);
        normal_tags[w] = p.tag;
        ceu_dir::send(env, p);
      end
      p = ceu_dir_ctx::spin_packet(env, spin, 0, 1, 20, 16'h00FF);
      ceu_dir::send(env, p);
      ceu_dir::finish_all(env);
      foreach (normal_tags[w])
        expect_status(normal_tags[w], `CEU_DONE_OK, $sformatf("warp %0d of the next workgroup", w));
      expect_status(p.tag, `CEU_DONE_OK, "late warp of context 0");
      expect_status(neighbour_tag, `CEU_DONE_OK, "warp of context 0 running across the KILL");

      dropped_here = Warps - 2 + dropped_second[offset];
      drops += dropped_here;
      ceu_dir::rd(env, ceu_dir::creg(1, `CEU_REG_C_DROPPED), dropped_after);
      ceu_dir::check(dropped_after - dropped_before == dropped_here, $sformatf(
                     "C_DROPPED of context 1 grew by %0d, expected %0d",
                     dropped_after - dropped_before,
                     dropped_here
                     ));
      ceu_dir::expect_reg(env, ceu_dir::creg(0, `CEU_REG_C_DROPPED), 0, "C_DROPPED of context 0");
      ceu_dir::expect_reg(env, `CEU_REG_CTX_STATE, {24'd0, 2'b00, `CEU_CTX_ENABLED, 2'b00, `CEU_CTX_ENABLED},
                          "context states after the repetition");
    end

    // Check that the sweep crossed the KILL exactly once
    foreach (dropped_second[k]) if (dropped_second[k] && first_drop < 0) first_drop = k;
    ceu_dir::check(first_drop >= 0, "no offset reached a cycle after the KILL took effect");
    for (int k = first_drop; k >= 0 && k < Offsets; k++)
      ceu_dir::check(dropped_second[k], $sformatf(
                     "second header at offset %0d launched after one at offset %0d was dropped",
                     k,
                     first_drop
                     ));
    ceu_dir::note($sformatf("the second header is first dropped at offset %0d", first_drop));

    ceu_dir::note("a workgroup opened while context 2 is DISABLED, completed after ENABLE");
    dropped_opening(env, spin, 2, 0, opening_drops);
    drops += opening_drops;

    ceu_dir::note("a workgroup over the warp quota of context 3, completed after ENABLE");
    ceu_dir::enable(env, 3, 2, 256);
    env.scoreboard.draining[3] = 1;
    dropped_opening(env, spin, 3, 1, opening_drops);
    drops += opening_drops;
    ceu_dir::expect_reg(env, ceu_dir::creg(3, `CEU_REG_C_FCAUSE), 0, "C_FCAUSE of context 3 after ENABLE");

    ceu_dir::note("context 0 is disabled between two warps of a workgroup, then enabled again");
    disabled_midway(env, spin, 0, opening_drops);
    drops += opening_drops;

    ceu_dir::note("context 1 is killed and enabled again while its workgroup streams in");
    killed_under_stream(env, spin, 1, opening_drops);
    drops += opening_drops;
    ceu_dir::expected_drops = drops;
  endtask

  // Stream one-beat headers of an open workgroup across a KILL and the ENABLE after it
  static task killed_under_stream(ceu_env env, ceu_prog spin, int ctx, output int drops);
    localparam int Offsets = 6;
    localparam int Warps = 16;
    int prompt_starts = 0;

    drops = 0;
    for (int offset = 0; offset < Offsets; offset++) begin
      ceu_warp_packet group[Warps];
      longint unsigned taken[Warps];
      int fresh_tags[2];
      int dropped_here = 0;
      int refused = 0;
      bit slverr;
      logic [31:0] state;
      logic [31:0] dropped_before;
      logic [31:0] dropped_after;
      longint unsigned kill_end;
      longint unsigned enable_end;

      ceu_dir::rd(env, ceu_dir::creg(ctx, `CEU_REG_C_DROPPED), dropped_before);
      for (int w = 0; w < Warps; w++) begin
        group[w] = ceu_dir_ctx::spin_packet(env, spin, ctx, 1, 1, 16'hFFFF, Warps, w == 0);
        if (w > 0) begin
          group[w].npayload = 0;
          group[w].payload_beats = 0;
        end
      end

      // Let the first warp exit so that the KILL has nothing to drain
      ceu_dir::send(env, group[0]);
      ceu_dir::finish_all(env);
      expect_status(group[0].tag, `CEU_DONE_OK, "first warp of the streamed workgroup");

      // Retry ENABLE right behind the KILL until the context has halted
      env.scoreboard.killed[ctx] = 1;
      fork
        begin
          ceu_dir::command(env, ctx, `CEU_CCTRL_KILL);
          kill_end = ceu_dir::now();
          do begin
            ceu_dir::wr_strb(env, ceu_dir::creg(ctx, `CEU_REG_C_CTRL), 32'd1 << `CEU_CCTRL_ENABLE,
                             4'hF, slverr);
            refused += slverr;
          end while (slverr && refused < 1000);
          env.scoreboard.killed[ctx]   = 0;
          env.scoreboard.draining[ctx] = 0;
          do begin
            ceu_dir::rd(env, `CEU_REG_CTX_STATE, state);
          end while (state[4*ctx+:3] != `CEU_CTX_ENABLED && ceu_dir::now() - kill_end < 1000);
          enable_end = ceu_dir::now();
        end
        begin
          // Offer a header every cycle. A cycle without one while the context is stopped would
          // cancel the workgroup on its own and hide a late cancel.
          ceu_dir::idle(env, offset);
          for (int w = 1; w < Warps; w++) begin
            ceu_dir::send(env, group[w]);
            taken[w] = ceu_dir::now();
          end
        end
      join
      ceu_dir::check(!slverr, $sformatf("ENABLE of context %0d refused %0d times", ctx, refused));
      ceu_dir::check(state[4*ctx+:3] == `CEU_CTX_ENABLED, $sformatf(
                     "context %0d not ENABLED after the KILL", ctx));
      ceu_dir::note($sformatf(
                    "offset %0d: KILL at %0d, ENABLED read at %0d after %0d refusals",
                    offset,
                    kill_end,
                    enable_end,
                    refused
                    ));
      ceu_dir::note($sformatf(
                    "offset %0d: headers taken from %0d to %0d", offset, taken[1], taken[Warps-1]));
      ceu_dir::check(taken[Warps-1] > enable_end, $sformatf(
                     "offset %0d: the last header was taken at %0d, before ENABLED was read at %0d",
                     offset,
                     taken[Warps-1],
                     enable_end
                     ));

      // Wait for every completion beat
      ceu_dir::finish_all(env);

      // Check that every header taken after the KILL was dropped without a launch
      for (int w = 1; w < Warps; w++) begin
        int status = done_status(group[w].tag);
        if (status == `CEU_DONE_DROPPED) dropped_here++;
        if (taken[w] > kill_end) begin
          expect_status(group[w].tag, `CEU_DONE_DROPPED, $sformatf(
                        "offset %0d: warp %0d sent after the KILL", offset, w));
          ceu_dir::check(ceu_dir::launch_cycle(group[w].tag) < 0, $sformatf(
                         "offset %0d: warp %0d sent after the KILL was launched", offset, w));
        end else begin
          ceu_dir::check(
              status inside {`CEU_DONE_KILLED, `CEU_DONE_DROPPED}, $sformatf(
              "offset %0d: warp %0d sent during the KILL ended %s", offset, w, status_name(status)
              ));
        end
      end
      if (taken[1] <= kill_end + 1) prompt_starts++;

      ceu_dir::note("a new workgroup of the context runs normally");
      for (int w = 0; w < 2; w++) begin
        ceu_warp_packet p = ceu_dir_ctx::spin_packet(env, spin, ctx, 1, 20, 16'hFFFF, 2, w == 0);
        fresh_tags[w] = p.tag;
        ceu_dir::send(env, p);
      end
      ceu_dir::finish_all(env);
      foreach (fresh_tags[w])
      expect_status(fresh_tags[w], `CEU_DONE_OK, $sformatf("warp %0d of the next workgroup", w));

      ceu_dir::rd(env, ceu_dir::creg(ctx, `CEU_REG_C_DROPPED), dropped_after);
      ceu_dir::check(dropped_after - dropped_before == dropped_here, $sformatf(
                     "C_DROPPED of context %0d grew by %0d, expected %0d",
                     ctx,
                     dropped_after - dropped_before,
                     dropped_here
                     ));
      drops += dropped_here;
    end

    // Check that the sweep started the stream as the KILL took effect
    ceu_dir::check(prompt_starts > 0, "no offset started the stream within a cycle of the KILL");
  endtask

  // Disable the context once the first warp has exited, with the workgroup still open
  static task disabled_midway(ceu_env env, ceu_prog spin, int ctx, output int drops);
    localparam int Warps = 4;
    ceu_warp_packet group[Warps];
    int fresh_tags[2];

    for (int w = 0; w < Warps; w++)
      group[w] = ceu_dir_ctx::spin_packet(env, spin, ctx, 1, 20, 16'hFFFF, Warps, w == 0);
    ceu_dir::send(env, group[0]);
    ceu_dir::finish_all(env);
    expect_status(group[0].tag, `CEU_DONE_OK, "first warp of the workgroup");
    ceu_dir::command(env, ctx, `CEU_CCTRL_DISABLE);
    ceu_dir::wait_state(env, ctx, `CEU_CTX_DISABLED);
    ceu_dir::send(env, group[1]);
    ceu_dir::finish_all(env);
    expect_status(group[1].tag, `CEU_DONE_DROPPED, "warp 1 sent to the disabled context");

    ceu_dir::enable(env, ctx);
    for (int w = 2; w < Warps; w++) ceu_dir::send(env, group[w]);
    ceu_dir::finish_all(env);
    for (int w = 2; w < Warps; w++)
      expect_status(group[w].tag, `CEU_DONE_DROPPED, $sformatf("warp %0d of the cancelled workgroup", w));

    for (int w = 0; w < 2; w++) begin
      ceu_warp_packet p = ceu_dir_ctx::spin_packet(env, spin, ctx, 1, 20, 16'hFFFF, 2, w == 0);
      fresh_tags[w] = p.tag;
      ceu_dir::send(env, p);
    end
    ceu_dir::finish_all(env);
    foreach (fresh_tags[w])
      expect_status(fresh_tags[w], `CEU_DONE_OK, $sformatf("warp %0d of the next workgroup", w));
    ceu_dir::expect_reg(env, ceu_dir::creg(ctx, `CEU_REG_C_DROPPED), Warps - 1, "C_DROPPED");
    drops = Warps - 1;
  endtask

endclass
