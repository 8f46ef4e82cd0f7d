// Save engine job queue test

`include "ceu_defs.vh"

module tb_ceu_ctxsave;

  localparam int Warps = `CEU_WARPS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int Latency = 170;
  localparam int DrainBound = 5000;

  localparam int KindSave = 0;
  localparam int KindHeader = 1;
  localparam int KindRecords = 2;

  typedef struct {
    int ctx;
    int kind;
  } job_t;

  typedef struct {
    logic [7:0] tag;
    longint     due;
    logic [1:0] resp;
  } rsp_t;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------

  logic [Ctxs*3-1:0] ctx_pstate;
  logic [Ctxs*32-1:0] cfg_save_base;
  logic [Ctxs*5-1:0] cfg_quota_warps;
  logic [Ctxs*9-1:0] cfg_quota_blocks;
  logic [Ctxs-1:0] cs_preempt_req;
  logic [Ctxs-1:0] cs_resume_req;
  logic [Ctxs-1:0] cs_save_done;
  logic [17:0] cs_save_bytes;
  logic [Ctxs-1:0] cs_resume_done;
  logic [Ctxs-1:0] cs_ctx_busy;
  logic fault_valid;
  logic [`CEU_FREP_W-1:0] fault_report;
  logic [Warps-1:0] sb_idle;
  logic [Warps-1:0] sb_quiet;
  logic [Warps-1:0] bar_wait;
  logic [Ctxs-1:0] lsu_ctx_busy;
  logic [Ctxs-1:0] msg_ctx_busy;
  logic [Ctxs-1:0] fetch_busy;
  logic [Ctxs-1:0] disp_quiet;
  logic [Ctxs-1:0] bar_withdraw;
  logic [Warps-1:0] warp_valid;
  logic [Warps*2-1:0] warp_ctx;
  logic [Warps*6-1:0] warp_blocks;
  logic [`CEU_MAP_W-1:0] warp_map;
  logic [Warps*16-1:0] warp_tag;
  logic [Warps*4-1:0] warp_wg;
  logic [Warps-1:0] head_valid;
  logic [Warps*32-1:0] head_pc;
  logic [Warps*32-1:0] warp_pc;
  logic st_rd_valid;
  logic st_rd_ready;
  logic [3:0] st_rd_slot;
  logic st_rd_done;
  logic st_ld_valid;
  logic [3:0] st_ld_slot;
  logic [63:0] st_ld_preds;
  logic [4:0] st_ld_depth;
  logic [15:0] st_ld_loop;
  logic [15:0] st_ld_else;
  logic [255:0] st_ld_entry;
  logic [255:0] st_ld_other;
  logic sv_rd_req;
  logic [1:0] sv_rd_bank;
  logic [8:0] sv_rd_row;
  logic [`CEU_BANKS-1:0] rf_rd_gnt;
  logic cs_rd_cmd_valid;
  logic [7:0] cs_rd_cmd_tag;
  logic [31:0] cs_rd_cmd_addr;
  logic cs_rd_cmd_pair;
  logic [1:0] cs_rd_cmd_ctx;
  logic cs_wr_cmd_valid;
  logic cs_wr_cmd_ready;
  logic [7:0] cs_wr_cmd_tag;
  logic [31:0] cs_wr_cmd_addr;
  logic [511:0] cs_wr_cmd_data;
  logic [1:0] cs_wr_cmd_ctx;
  logic cs_wr_rsp_valid;
  logic [7:0] cs_wr_rsp_tag;
  logic [1:0] cs_wr_rsp_resp;
  logic rs_resv_valid;
  logic [1:0] rs_resv_ctx;
  logic [4:0] rs_resv_warps;
  logic [8:0] rs_resv_blocks;
  logic [Ctxs-1:0] rs_resv_whole;
  logic rs_place_valid;
  logic [1:0] rs_place_ctx;
  logic [5:0] rs_place_blocks;
  logic rs_place_first;
  logic [4:0] rs_place_wg_warps;
  logic rs_reg_valid;
  logic [3:0] rs_reg_slot;
  logic [7:0] rs_reg_index;
  logic [511:0] rs_reg_data;
  logic rs_launch_valid;
  logic [3:0] rs_launch_slot;
  logic [31:0] rs_launch_pc;
  logic [15:0] rs_launch_mask;
  logic [15:0] rs_launch_tag;

  ceu_ctxsave u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_pstate       (ctx_pstate),
      .cfg_save_base    (cfg_save_base),
      .cfg_quota_warps  (cfg_quota_warps),
      .cfg_quota_blocks (cfg_quota_blocks),
      .cs_preempt_req   (cs_preempt_req),
      .cs_resume_req    (cs_resume_req),
      .cs_save_done     (cs_save_done),
      .cs_save_bytes    (cs_save_bytes),
      .cs_resume_done   (cs_resume_done),
      .cs_ctx_busy      (cs_ctx_busy),
      .fault_valid      (fault_valid),
      .fault_report     (fault_report),
      .sb_idle          (sb_idle),
      .sb_quiet         (sb_quiet),
      .bar_wait         (bar_wait),
      .lsu_ctx_busy     (lsu_ctx_busy),
      .msg_ctx_busy     (msg_ctx_busy),
      .fetch_busy       (fetch_busy),
      .disp_quiet       (disp_quiet),
      .bar_withdraw     (bar_withdraw),
      .warp_valid       (warp_valid),
      .warp_ctx         (warp_ctx),
      .warp_blocks      (warp_blocks),
      .warp_map         (warp_map),
      .warp_tag         (warp_tag),
      .warp_wg          (warp_wg),
      .head_valid       (head_valid),
      .head_pc          (head_pc),
      .warp_pc          (warp_pc),
      .st_rd_valid      (st_rd_valid),
      .st_rd_ready      (st_rd_ready),
      .st_rd_slot       (st_rd_slot),
      .st_rd_done       (st_rd_done),
      .st_active        (16'd0),
      .st_preds         (64'd0),
      .st_depth         (5'd0),
      .st_loop          (16'd0),
      .st_else          (16'd0),
      .st_entry         (256'd0),
      .st_other         (256'd0),
      .st_bar           (1'b0),
      .st_bar_pc        (32'd0),
      .st_ld_valid      (st_ld_valid),
      .st_ld_ready      (1'b1),
      .st_ld_slot       (st_ld_slot),
      .st_ld_preds      (st_ld_preds),
      .st_ld_depth      (st_ld_depth),
      .st_ld_loop       (st_ld_loop),
      .st_ld_else       (st_ld_else),
      .st_ld_entry      (st_ld_entry),
      .st_ld_other      (st_ld_other),
      .sv_rd_req        (sv_rd_req),
      .sv_rd_bank       (sv_rd_bank),
      .sv_rd_row        (sv_rd_row),
      .rf_rd_gnt        (rf_rd_gnt),
      .rf_rd_data       (2048'd0),
      .cs_rd_cmd_valid  (cs_rd_cmd_valid),
      .cs_rd_cmd_ready  (1'b1),
      .cs_rd_cmd_tag    (cs_rd_cmd_tag),
      .cs_rd_cmd_addr   (cs_rd_cmd_addr),
      .cs_rd_cmd_pair   (cs_rd_cmd_pair),
      .cs_rd_cmd_ctx    (cs_rd_cmd_ctx),
      .cs_rd_rsp_valid  (1'b0),
      .cs_rd_rsp_tag    (8'd0),
      .cs_rd_rsp_half   (1'b0),
      .cs_rd_rsp_data   (512'd0),
      .cs_rd_rsp_resp   (2'd0),
      .cs_wr_cmd_valid  (cs_wr_cmd_valid),
      .cs_wr_cmd_ready  (cs_wr_cmd_ready),
      .cs_wr_cmd_tag    (cs_wr_cmd_tag),
      .cs_wr_cmd_addr   (cs_wr_cmd_addr),
      .cs_wr_cmd_data   (cs_wr_cmd_data),
      .cs_wr_cmd_ctx    (cs_wr_cmd_ctx),
      .cs_wr_rsp_valid  (cs_wr_rsp_valid),
      .cs_wr_rsp_tag    (cs_wr_rsp_tag),
      .cs_wr_rsp_resp   (cs_wr_rsp_resp),
      .rs_resv_valid    (rs_resv_valid),
      .rs_resv_ready    (1'b1),
      .rs_resv_ctx      (rs_resv_ctx),
      .rs_resv_warps    (rs_resv_warps),
      .rs_resv_blocks   (rs_resv_blocks),
      .rs_resv_whole    (rs_resv_whole),
      .rs_place_valid   (rs_place_valid),
      .rs_place_ready   (1'b1),
      .rs_place_ctx     (rs_place_ctx),
      .rs_place_blocks  (rs_place_blocks),
      .rs_place_first   (rs_place_first),
      .rs_place_wg_warps(rs_place_wg_warps),
      .rs_slot_valid    (1'b0),
      .rs_slot          (4'd0),
      .rs_reg_valid     (rs_reg_valid),
      .rs_reg_ready     (1'b1),
      .rs_reg_slot      (rs_reg_slot),
      .rs_reg_index     (rs_reg_index),
      .rs_reg_data      (rs_reg_data),
      .rs_launch_valid  (rs_launch_valid),
      .rs_launch_ready  (1'b1),
      .rs_launch_slot   (rs_launch_slot),
      .rs_launch_pc     (rs_launch_pc),
      .rs_launch_mask   (rs_launch_mask),
      .rs_launch_tag    (rs_launch_tag)
  );

  // ---------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $error("tb_ceu_ctxsave: %s", what);
    end
  endtask

  longint cycle = 0;
  bit debug = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------
  // Warp table: fixed for a run, a few warps in each context
  // ---------------------------------------------------------------------

  int m_ctx[Warps];
  int m_blocks[Warps];
  int image_bytes[Ctxs];

  task automatic make_table();
    int next_block = 0;
    for (int c = 0; c < Ctxs; c++) image_bytes[c] = 64;
    for (int s = 0; s < Warps; s++) begin
      warp_valid[s] = ($urandom_range(99) < 80);
      m_ctx[s] = $urandom_range(Ctxs - 1);
      m_blocks[s] = $urandom_range(0, 6);
      warp_ctx[2*s+:2] = m_ctx[s];
      warp_blocks[6*s+:6] = m_blocks[s];
      warp_wg[4*s+:4] = $urandom_range(15);
      warp_tag[16*s+:16] = $urandom;
      head_valid[s] = $urandom_range(1);
      head_pc[32*s+:32] = $urandom;
      warp_pc[32*s+:32] = $urandom;
      for (int e = 0; e < 32; e++) warp_map[(32*s+e)*8+:8] = next_block + e;
      if (warp_valid[s]) begin
        next_block += m_blocks[s];
        image_bytes[m_ctx[s]] += 128 + 512 * m_blocks[s];
      end
    end
    for (int c = 0; c < Ctxs; c++) begin
      cfg_save_base[32*c+:32]  = 32'h1000_0000 * (c + 1);
      cfg_quota_warps[5*c+:5]  = 16;
      cfg_quota_blocks[9*c+:9] = 256;
    end
  endtask

  // ---------------------------------------------------------------------
  // Control block model
  // ---------------------------------------------------------------------

  logic [2:0] pstate[Ctxs];

  always_comb begin
    for (int c = 0; c < Ctxs; c++) ctx_pstate[3*c+:3] = pstate[c];
  end

  // ---------------------------------------------------------------------
  // Quiescence inputs: noise, and a context that is stopping settles
  // ---------------------------------------------------------------------

  bit quiet_in[Ctxs];
  bit settle_loud[Ctxs];
  int settle_left[Ctxs];
  logic [3:0] quiet_hist[Ctxs];

  // Drive the inputs from the quiet decision of each context
  always @(posedge clk) begin
    for (int c = 0; c < Ctxs; c++) begin
      bit quiet;
      if (pstate[c] == `CEU_PST_PREEMPTING) begin
        if (settle_left[c] > 0) begin
          settle_left[c]--;
          quiet = $urandom_range(1);
        end else begin
          quiet = 1;
        end
      end else begin
        quiet = ($urandom_range(99) < 50);
      end
      quiet_in[c] <= quiet;
    end
  end

  // One input of a loud context is loud, picked at random each cycle
  int loud_pick[Ctxs];

  always @(posedge clk) begin
    for (int c = 0; c < Ctxs; c++) loud_pick[c] <= $urandom_range(7);
  end

  always_comb begin
    logic [Warps-1:0] idle;
    logic [Warps-1:0] quiet;
    logic [Warps-1:0] waiting;
    idle = '1;
    quiet = '1;
    waiting = '0;
    lsu_ctx_busy = '0;
    msg_ctx_busy = '0;
    fetch_busy = '0;
    disp_quiet = '1;
    for (int s = 0; s < Warps; s++) begin
      // Quiet warps: idle, or quiet and waiting at a barrier
      if (s % 3 == 0) begin
        idle[s] = 1'b0;
        waiting[s] = 1'b1;
      end
    end
    for (int c = 0; c < Ctxs; c++) begin
      if (!quiet_in[c]) begin
        case (loud_pick[c])
          0: lsu_ctx_busy[c] = 1'b1;
          1: msg_ctx_busy[c] = 1'b1;
          2: fetch_busy[c] = 1'b1;
          3: disp_quiet[c] = 1'b0;
          default: begin
            // A live warp of the context, not idle, or quiet without a barrier
            for (int s = 0; s < Warps; s++) begin
              if (warp_valid[s] && m_ctx[s] == c) begin
                idle[s] = 1'b0;
                if (loud_pick[c] == 4) quiet[s] = 1'b0;
                else waiting[s] = 1'b0;
              end
            end
            // A context without live warps is loud through its load-store unit
            lsu_ctx_busy[c] = 1'b1;
            for (int s = 0; s < Warps; s++) begin
              if (warp_valid[s] && m_ctx[s] == c) lsu_ctx_busy[c] = 1'b0;
            end
          end
        endcase
      end
    end
    // Warps that are not live are never quiet, and must not matter
    for (int s = 0; s < Warps; s++) begin
      if (!warp_valid[s]) begin
        idle[s]  = 1'b0;
        quiet[s] = 1'b0;
      end
    end
    sb_idle  = idle;
    sb_quiet = quiet;
    bar_wait = waiting;
  end

  // ---------------------------------------------------------------------
  // Save neighbours: SIMT state, register grants and the write channel
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    st_rd_ready <= rst_n && ($urandom_range(3) != 0);
    st_rd_done  <= rst_n && st_rd_valid && st_rd_ready;
    for (int bank = 0; bank < `CEU_BANKS; bank++)
      rf_rd_gnt[bank] <= rst_n && ($urandom_range(4) != 0);
  end

  rsp_t pending_rsp[$];
  int error_ctx = -1;
  bit error_fired[Ctxs];

  always @(posedge clk) begin
    if (!rst_n) begin
      cs_wr_cmd_ready <= 1'b0;
      cs_wr_rsp_valid <= 1'b0;
      pending_rsp.delete();
    end else begin
      if (cs_wr_cmd_valid && cs_wr_cmd_ready) begin
        rsp_t rsp;
        rsp.tag  = cs_wr_cmd_tag;
        rsp.due  = cycle + Latency;
        rsp.resp = 2'b00;
        if (error_ctx == cs_wr_cmd_ctx) begin
          rsp.resp = 2'b10;
          error_fired[error_ctx] = 1;
          error_ctx = -1;
        end
        pending_rsp.push_back(rsp);
      end
      cs_wr_cmd_ready <= !(cs_wr_cmd_valid && cs_wr_cmd_ready);
      cs_wr_rsp_valid <= 1'b0;
      if (pending_rsp.size() > 0 && pending_rsp[0].due <= cycle) begin
        cs_wr_rsp_valid <= 1'b1;
        cs_wr_rsp_tag   <= pending_rsp[0].tag;
        cs_wr_rsp_resp  <= pending_rsp[0].resp;
        void'(pending_rsp.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------
  // Scoreboard of jobs
  // ---------------------------------------------------------------------

  job_t expect_jobs[$];
  longint killed_cycle[Ctxs];
  bit save_active[Ctxs];
  bit save_error[Ctxs];
  int header_seen;
  int records_seen;
  int saves_done;
  int saves_started;
  int resumes_done;
  int kills;
  int save_faults;
  int restore_faults;
  longint header_done_cycle[Ctxs];
  bit header_done_ok[Ctxs];

  // Take the first queued job; a job killed in the cycle of its start may
  // still start
  task automatic job_started(input int ctx, input int kind);
    int index = -1;
    foreach (expect_jobs[k]) begin
      if (index < 0 && expect_jobs[k].ctx == ctx && expect_jobs[k].kind == kind) index = k;
    end
    if (index < 0) begin
      check(killed_cycle[ctx] >= cycle - 2, $sformatf(
            "job kind %0d of context %0d started at %0d but was not queued (killed %0d)",
            kind,
            ctx,
            cycle,
            killed_cycle[ctx]
            ));
    end else begin
      check(index == 0, $sformatf(
            "job kind %0d of context %0d started out of order (position %0d)", kind, ctx, index));
      expect_jobs.delete(index);
    end
  endtask

  // Drop a queued job of a context that is killed
  task automatic job_killed(input int ctx);
    for (int k = expect_jobs.size() - 1; k >= 0; k--) begin
      if (expect_jobs[k].ctx == ctx) expect_jobs.delete(k);
    end
    killed_cycle[ctx] = cycle;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Ctxs; c++) begin
        quiet_hist[c] <= {quiet_hist[c][2:0], quiet_in[c]};
        if (bar_withdraw[c]) begin
          // Quiet in both cycles that the start decision looked at
          check(quiet_hist[c][1] && quiet_hist[c][2], $sformatf(
                "save of context %0d started without two quiet cycles", c));
          check(pstate[c] == `CEU_PST_PREEMPTING || killed_cycle[c] >= cycle - 2, $sformatf(
                "save of context %0d started outside PREEMPTING", c));
          job_started(c, KindSave);
          save_active[c] = 1;
          saves_started++;
        end
        if (cs_save_done[c]) begin
          // A kill that takes effect in the cycle of the done pulse meets it,
          // and the control block then ignores the pulse
          bit late_kill;
          late_kill = killed_cycle[c] >= cycle - 1;
          check(
              (save_active[c] || late_kill) && !error_fired[c] &&
                    (pstate[c] == `CEU_PST_PREEMPTING || late_kill),
              $sformatf("unexpected save done of context %0d at %0d: state %0d", c, cycle, pstate[c]
              ));
          // An error armed too late for this save's writes is dropped
          if (error_ctx == c) error_ctx = -1;
          save_error[c] = 0;
          check(cs_save_bytes == image_bytes[c], $sformatf(
                "save of context %0d: %0d bytes, expected %0d", c, cs_save_bytes, image_bytes[c]));
          save_active[c] = 0;
          saves_done++;
          if (pstate[c] == `CEU_PST_PREEMPTING) pstate[c] <= `CEU_PST_PREEMPTED;
        end
        if (cs_resume_done[c]) begin
          // A kill in the cycle of the last launch wins
          check(pstate[c] == `CEU_PST_RESUMING || killed_cycle[c] >= cycle - 2, $sformatf(
                "resume done of context %0d", c));
          if (pstate[c] == `CEU_PST_RESUMING) begin
            resumes_done++;
            pstate[c] <= `CEU_PST_ENABLED;
          end
        end
      end
      while (u_dut.u_restore.header_starts.size() > 0) begin
        if (debug) $display("%0d header start %0d", cycle, u_dut.u_restore.header_starts[0]);
        job_started(u_dut.u_restore.header_starts.pop_front(), KindHeader);
        header_seen++;
      end
      while (u_dut.u_restore.records_starts.size() > 0) begin
        job_started(u_dut.u_restore.records_starts.pop_front(), KindRecords);
        records_seen++;
      end
      if (u_dut.u_restore.hdr_done) begin
        header_done_cycle[u_dut.u_restore.job_ctx] = cycle;
        header_done_ok[u_dut.u_restore.job_ctx] = !u_dut.u_restore.fault_job;
      end
      if (fault_valid) begin
        int c;
        logic [31:0] addr;
        c = fault_report[`CEU_FREP_CTX];
        addr = fault_report[`CEU_FREP_ADDR];
        if (fault_report[`CEU_FREP_CODE] == `CEU_FAULT_SAVE) begin
          check(error_fired[c] && addr[5:0] == 0, $sformatf(
                "unexpected save fault of context %0d", c));
          save_faults++;
        end else begin
          check(
              fault_report[`CEU_FREP_CODE] == `CEU_FAULT_RESTORE &&
                fault_report[`CEU_FREP_ADDR] == 32'h00BA_D000,
              $sformatf("unexpected fault report %h", fault_report));
          restore_faults++;
        end
        // The control block drains a faulted context
        if (pstate[c] == `CEU_PST_PREEMPTING || pstate[c] == `CEU_PST_RESUMING) begin
          pstate[c] <= `CEU_PST_DRAINING;
          job_killed(c);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Commands, one event per cycle
  // ---------------------------------------------------------------------

  longint drain_start[Ctxs];
  int whole_delay[Ctxs];

  task automatic preempt(input int c);
    pstate[c] <= `CEU_PST_PREEMPTING;
    cs_preempt_req[c] <= 1'b1;
    settle_left[c] = $urandom_range(0, 60);
    save_active[c] = 0;
    save_error[c]  = 0;
    error_fired[c] = 0;
    expect_jobs.push_back('{ctx: c, kind: KindSave});
  endtask

  task automatic resume(input int c);
    if (debug) $display("%0d resume %0d", cycle, c);
    pstate[c] <= `CEU_PST_RESUMING;
    cs_resume_req[c] <= 1'b1;
    header_done_cycle[c] = -1;
    whole_delay[c] = $urandom_range(1, 150);
    if ($urandom_range(9) == 0) u_dut.u_restore.fault_next_header = 1;
    u_dut.u_restore.header_cycles  = $urandom_range(1, 40);
    u_dut.u_restore.records_cycles = $urandom_range(1, 400);
    expect_jobs.push_back('{ctx: c, kind: KindHeader});
  endtask

  task automatic kill(input int c);
    pstate[c] <= `CEU_PST_DRAINING;
    job_killed(c);
    kills++;
  endtask

  // One step of the random scenario; returns whether an event happened
  task automatic step(input bit commands);
    int c = $urandom_range(Ctxs - 1);
    int pick = $urandom_range(99);
    cs_preempt_req <= '0;
    cs_resume_req  <= '0;

    // Dispatch: the reservation of a waiting resume becomes whole
    for (int k = 0; k < Ctxs; k++) begin
      if (pstate[k] == `CEU_PST_RESUMING && header_done_cycle[k] >= 0 && header_done_ok[k] &&
          !rs_resv_whole[k] && cycle >= header_done_cycle[k] + whole_delay[k]) begin
        rs_resv_whole[k] <= 1'b1;
        expect_jobs.push_back('{ctx: k, kind: KindRecords});
        return;
      end
      if (pstate[k] != `CEU_PST_RESUMING) rs_resv_whole[k] <= 1'b0;
    end

    // A drain ends once the engine lets go of the context
    for (int k = 0; k < Ctxs; k++) begin
      if (pstate[k] == `CEU_PST_DRAINING) begin
        if (drain_start[k] < 0) drain_start[k] = cycle;
        check(cycle - drain_start[k] < DrainBound, $sformatf(
              "drain of context %0d held by the engine", k));
        if (!cs_ctx_busy[k]) begin
          pstate[k] <= `CEU_PST_HALTED;
          drain_start[k] = -1;
          return;
        end
      end
    end

    if (!commands || $urandom_range(99) >= 10) return;
    case (pstate[c])
      `CEU_PST_ENABLED: if (pick < 80) preempt(c);
      `CEU_PST_PREEMPTED: if (pick < 70) resume(c);
      `CEU_PST_PREEMPTING, `CEU_PST_RESUMING: begin
        if (pick < 1) kill(c);
        else if (pick < 2 && pstate[c] == `CEU_PST_PREEMPTING) save_error[c] = 1;
      end
      `CEU_PST_HALTED: if (pick < 50) pstate[c] <= `CEU_PST_ENABLED;
      default: ;
    endcase
    if (pstate[c] == `CEU_PST_PREEMPTING && save_error[c] && error_ctx < 0) error_ctx = c;
  endtask

  // A save stopped by a kill or a write error ends without a done pulse
  always @(posedge clk) begin
    for (int c = 0; c < Ctxs; c++) begin
      if (save_active[c] && pstate[c] != `CEU_PST_PREEMPTING &&
          !(u_dut.active_reg && u_dut.active_ctx_reg == c)) begin
        save_active[c] = 0;
      end
    end
  end

  task automatic reset_all();
    if (debug) $display("%0d reset", cycle);
    rst_n <= 1'b0;
    cs_preempt_req <= '0;
    cs_resume_req <= '0;
    rs_resv_whole <= '0;
    for (int c = 0; c < Ctxs; c++) begin
      pstate[c] <= `CEU_PST_ENABLED;
      settle_left[c] = 0;
      save_active[c] = 0;
      save_error[c] = 0;
      error_fired[c] = 0;
      killed_cycle[c] = -100;
      header_done_cycle[c] = -1;
      drain_start[c] = -1;
    end
    expect_jobs.delete();
    error_ctx = -1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic run_random(input int cycles);
    for (int k = 0; k < cycles; k++) begin
      @(posedge clk);
      step(1);
    end
  endtask

  // Let every job finish with no new command
  task automatic run_quiet(input int cycles);
    for (int k = 0; k < cycles; k++) begin
      @(posedge clk);
      step(0);
    end
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "tb_ceu_ctxsave: +SEED missing");
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "tb_ceu_ctxsave: +TEST missing");
    void'($urandom(seed));
    debug = $test$plusargs("DEBUG");
    make_table();
    reset_all();

    case (test_name)
      "queue": begin
        $display("tb_ceu_ctxsave: random PREEMPT, RESUME, kill and write errors on four contexts");
        run_random(200000);
        run_quiet(20000);
      end
      "reset": begin
        $display("tb_ceu_ctxsave: resets in mid traffic, each followed by a PREEMPT at once");
        for (int r = 0; r < 8; r++) begin
          run_random($urandom_range(500, 20000));
          @(negedge clk);
          reset_all();
          // The unit leaves reset one cycle later, through its own register
          @(posedge clk);
          @(negedge clk);
          check(
              cs_ctx_busy == '0 && !cs_wr_cmd_valid && !st_rd_valid && !sv_rd_req &&
                bar_withdraw == '0,
              $sformatf("reset %0d: engine not idle", r));
          // A PREEMPT in the first cycle after reset
          begin
            int c;
            c = $urandom_range(Ctxs - 1);
            preempt(c);
            @(negedge clk);
            check(u_dut.pending_reg[c], $sformatf("reset %0d: PREEMPT in the first cycle lost", r));
            step(0);
          end
        end
        run_random(20000);
        run_quiet(20000);
      end
      default: $fatal(1, "tb_ceu_ctxsave: unknown test %s", test_name);
    endcase

    $display(
        "tb_ceu_ctxsave: %0d saves started, %0d done, %0d headers, %0d record jobs, %0d resumes done",
        saves_started, saves_done, header_seen, records_seen, resumes_done);
    $display("tb_ceu_ctxsave: %0d kills, %0d save faults, %0d restore faults", kills, save_faults,
             restore_faults);
    check(expect_jobs.size() == 0, $sformatf("%0d jobs never started", expect_jobs.size()));
    check(cs_ctx_busy == '0, "engine still busy at the end");
    check(saves_done >= 10 && resumes_done >= 5, "too few saves and resumes completed");
    if (test_name == "queue")
      check(kills > 0 && save_faults > 0 && restore_faults > 0,
            "no kill, save fault or restore fault was exercised");
    $display("tb_ceu_ctxsave: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("tb_ceu_ctxsave: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ceu_ctxsave: time out");
  end

endmodule
