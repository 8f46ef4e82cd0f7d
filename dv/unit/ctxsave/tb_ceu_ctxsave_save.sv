// Save stream unit test

`include "ceu_defs.vh"

module tb_ceu_ctxsave_save;

  localparam int Warps = `CEU_WARPS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int MapEntries = `CEU_MAP_ENTRIES;
  localparam int Banks = `CEU_BANKS;
  localparam int Rows = `CEU_BANK_ROWS;
  localparam int PoolBlocks = `CEU_BLOCKS;
  localparam int Latency = 170;

  typedef struct {
    int         line;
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

  logic start;
  logic [1:0] start_ctx;
  logic [31:0] start_base;
  logic stop;
  logic job_end;
  logic job_ok;
  logic [`CEU_SAVE_BYTES_W-1:0] job_bytes;
  logic busy;
  logic fault_valid;
  logic [`CEU_FREP_W-1:0] fault_report;

  logic [Warps-1:0] warp_valid;
  logic [Warps*2-1:0] warp_ctx;
  logic [Warps*6-1:0] warp_blocks;
  logic [Warps*MapEntries*8-1:0] warp_map;
  logic [Warps*16-1:0] warp_tag;
  logic [Warps*4-1:0] warp_wg;
  logic [Warps-1:0] head_valid;
  logic [Warps*32-1:0] head_pc;
  logic [Warps*32-1:0] warp_pc;

  logic st_rd_valid;
  logic st_rd_ready;
  logic [3:0] st_rd_slot;
  logic st_rd_done;
  logic [15:0] st_active;
  logic [63:0] st_preds;
  logic [4:0] st_depth;
  logic [15:0] st_loop;
  logic [15:0] st_else;
  logic [255:0] st_entry;
  logic [255:0] st_other;
  logic st_bar;
  logic [31:0] st_bar_pc;

  logic sv_rd_req;
  logic [1:0] sv_rd_bank;
  logic [8:0] sv_rd_row;
  logic sv_rd_gnt;
  logic [Banks*512-1:0] rf_rd_data;

  logic cs_wr_cmd_valid;
  logic cs_wr_cmd_ready;
  logic [7:0] cs_wr_cmd_tag;
  logic [31:0] cs_wr_cmd_addr;
  logic [511:0] cs_wr_cmd_data;
  logic [1:0] cs_wr_cmd_ctx;
  logic cs_wr_rsp_valid;
  logic [7:0] cs_wr_rsp_tag;
  logic [1:0] cs_wr_rsp_resp;

  ceu_ctxsave_save u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_ctx      (start_ctx),
      .start_base     (start_base),
      .stop           (stop),
      .job_end        (job_end),
      .job_ok         (job_ok),
      .job_bytes      (job_bytes),
      .busy           (busy),
      .fault_valid    (fault_valid),
      .fault_report   (fault_report),
      .warp_valid     (warp_valid),
      .warp_ctx       (warp_ctx),
      .warp_blocks    (warp_blocks),
      .warp_map       (warp_map),
      .warp_tag       (warp_tag),
      .warp_wg        (warp_wg),
      .head_valid     (head_valid),
      .head_pc        (head_pc),
      .warp_pc        (warp_pc),
      .st_rd_valid    (st_rd_valid),
      .st_rd_ready    (st_rd_ready),
      .st_rd_slot     (st_rd_slot),
      .st_rd_done     (st_rd_done),
      .st_active      (st_active),
      .st_preds       (st_preds),
      .st_depth       (st_depth),
      .st_loop        (st_loop),
      .st_else        (st_else),
      .st_entry       (st_entry),
      .st_other       (st_other),
      .st_bar         (st_bar),
      .st_bar_pc      (st_bar_pc),
      .sv_rd_req      (sv_rd_req),
      .sv_rd_bank     (sv_rd_bank),
      .sv_rd_row      (sv_rd_row),
      .sv_rd_gnt      (sv_rd_gnt),
      .rf_rd_data     (rf_rd_data),
      .cs_wr_cmd_valid(cs_wr_cmd_valid),
      .cs_wr_cmd_ready(cs_wr_cmd_ready),
      .cs_wr_cmd_tag  (cs_wr_cmd_tag),
      .cs_wr_cmd_addr (cs_wr_cmd_addr),
      .cs_wr_cmd_data (cs_wr_cmd_data),
      .cs_wr_cmd_ctx  (cs_wr_cmd_ctx),
      .cs_wr_rsp_valid(cs_wr_rsp_valid),
      .cs_wr_rsp_tag  (cs_wr_rsp_tag),
      .cs_wr_rsp_resp (cs_wr_rsp_resp)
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
      if (failed <= 30) $error("tb_ceu_ctxsave_save: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------
  // Warp table and SIMT state model
  // ---------------------------------------------------------------------

  bit           m_valid     [Warps];
  int           m_ctx       [Warps];
  int           m_blocks    [Warps];
  int           m_map       [Warps] [MapEntries];
  logic [ 15:0] m_tag       [Warps];
  int           m_wg        [Warps];
  bit           m_head_valid[Warps];
  logic [ 31:0] m_head_pc   [Warps];
  logic [ 31:0] m_warp_pc   [Warps];
  logic [ 15:0] m_active    [Warps];
  logic [ 63:0] m_preds     [Warps];
  int           m_depth     [Warps];
  logic [ 15:0] m_loop      [Warps];
  logic [ 15:0] m_else      [Warps];
  logic [255:0] m_entry     [Warps];
  logic [255:0] m_other     [Warps];
  bit           m_bar       [Warps];
  logic [ 31:0] m_bar_pc    [Warps];

  logic [511:0] bank_mem    [Banks] [      Rows];

  always_comb begin
    for (int s = 0; s < Warps; s++) begin
      warp_valid[s] = m_valid[s];
      warp_ctx[2*s+:2] = m_ctx[s][1:0];
      warp_blocks[6*s+:6] = m_blocks[s][5:0];
      for (int e = 0; e < MapEntries; e++) warp_map[(s*MapEntries+e)*8+:8] = m_map[s][e][7:0];
      warp_tag[16*s+:16] = m_tag[s];
      warp_wg[4*s+:4] = m_wg[s][3:0];
      head_valid[s] = m_head_valid[s];
      head_pc[32*s+:32] = m_head_pc[s];
      warp_pc[32*s+:32] = m_warp_pc[s];
    end
  end

  function automatic logic [255:0] random_wide();
    logic [255:0] value;
    for (int k = 0; k < 8; k++) value[32*k+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [511:0] random_line();
    return {random_wide(), random_wide()};
  endfunction

  // Fill the table: the job's context gets a random set of slots in random
  // workgroups, other contexts fill some of the rest, and register blocks
  // come from one shuffled pool
  task automatic make_table(input int job_ctx, input int live_percent, input int max_blocks);
    int pool[$];
    int wg_ids[$];
    int group_wg;
    int group_left;
    int other_ctx;

    for (int b = 0; b < PoolBlocks; b++) pool.push_back(b);
    pool.shuffle();
    for (int w = 0; w < 16; w++) wg_ids.push_back(w);
    wg_ids.shuffle();
    group_left = 0;
    group_wg   = 0;

    for (int s = 0; s < Warps; s++) begin
      m_valid[s] = ($urandom_range(99) < live_percent);
      other_ctx = $urandom_range(Ctxs - 1);
      m_ctx[s] = ($urandom_range(99) < 70) ? job_ctx : other_ctx;
      m_blocks[s] = $urandom_range(max_blocks);
      if (m_blocks[s] > pool.size()) m_blocks[s] = pool.size();
      if (!m_valid[s]) m_blocks[s] = $urandom_range(32);
      for (int e = 0; e < MapEntries; e++) begin
        m_map[s][e] = (m_valid[s] && e < m_blocks[s]) ? pool.pop_front() : $urandom_range(255);
      end
      m_tag[s] = $urandom;
      m_head_valid[s] = $urandom_range(1);
      m_head_pc[s] = {$urandom, 4'h0};
      m_warp_pc[s] = {$urandom, 4'h0};
      m_active[s] = $urandom;
      for (int p = 0; p < 4; p++) m_preds[s][16*p+:16] = $urandom;
      m_depth[s] = $urandom_range(16);
      m_loop[s]  = $urandom;
      m_else[s]  = $urandom;
      m_entry[s] = '0;
      m_other[s] = '0;
      for (int f = 0; f < 16; f++) begin
        if (f < m_depth[s]) begin
          m_entry[s][16*f+:16] = $urandom;
          m_other[s][16*f+:16] = $urandom;
        end
      end
      m_bar[s] = ($urandom_range(3) == 0);
      m_bar_pc[s] = {$urandom, 4'h0};
    end

    // Workgroups: the job's warps in runs of random length in slot order,
    // but interleaved by taking slots from the pool of workgroup ids; other
    // contexts' warps get workgroups of their own
    for (int s = 0; s < Warps; s++) begin
      if (m_valid[s] && m_ctx[s] == job_ctx) begin
        if (group_left == 0) begin
          group_wg   = wg_ids.pop_front();
          group_left = $urandom_range(1, 4);
        end
        m_wg[s] = group_wg;
        group_left--;
      end else begin
        m_wg[s] = -1;
      end
    end
    // Scatter: swap the workgroups of random pairs of the job's warps, so
    // that a workgroup's slots need not be contiguous
    for (int k = 0; k < 4; k++) begin
      int a = $urandom_range(Warps - 1);
      int b = $urandom_range(Warps - 1);
      if (m_wg[a] >= 0 && m_wg[b] >= 0) begin
        int t = m_wg[a];
        m_wg[a] = m_wg[b];
        m_wg[b] = t;
      end
    end
    for (int s = 0; s < Warps; s++) begin
      if (m_wg[s] < 0) m_wg[s] = wg_ids.size() > 0 ? wg_ids.pop_front() : $urandom_range(15);
    end

    // Other contexts may share a barrier slot number only with each other
    for (int s = 0; s < Warps; s++) begin
      if (!(m_valid[s] && m_ctx[s] == job_ctx)) begin
        for (int t = 0; t < Warps; t++) begin
          if (m_valid[t] && m_ctx[t] == job_ctx && m_wg[t] == m_wg[s])
            m_ctx[s] = (job_ctx + 1) % Ctxs;
        end
      end
    end

    for (int bank = 0; bank < Banks; bank++) begin
      for (int row = 0; row < Rows; row++) bank_mem[bank][row] = random_line();
    end
  endtask

  // ---------------------------------------------------------------------
  // Expected image, from the image layout of the interface specification
  // ---------------------------------------------------------------------

  logic [511:0] expect_line[$];
  int expect_warps;
  int expect_blocks;

  task automatic build_expected(input int job_ctx);
    int order[$];
    bit placed[Warps];
    int groups;
    logic [511:0] header;
    logic [511:0] line_a;
    logic [511:0] line_b;
    int records;

    expect_line.delete();
    order.delete();
    groups = 0;
    for (int s = 0; s < Warps; s++) placed[s] = 0;

    // Workgroups by lowest slot, warps by slot
    for (int s = 0; s < Warps; s++) begin
      if (m_valid[s] && m_ctx[s] == job_ctx && !placed[s]) begin
        groups++;
        for (int t = s; t < Warps; t++) begin
          if (m_valid[t] && m_ctx[t] == job_ctx && m_wg[t] == m_wg[s]) begin
            order.push_back(t);
            placed[t] = 1;
          end
        end
      end
    end

    expect_warps  = order.size();
    expect_blocks = 0;
    foreach (order[k]) expect_blocks += m_blocks[order[k]];

    header = '0;
    header[31:0] = 32'h4345_5331;
    header[39:32] = job_ctx;
    header[47:40] = groups;
    header[55:48] = expect_warps;
    header[79:64] = expect_blocks;
    header[127:96] = 64 + 128 * expect_warps + 512 * expect_blocks;
    expect_line.push_back(header);

    records = 0;
    foreach (order[k]) begin
      int s = order[k];
      int wg_warps = 0;
      bit first = (k == 0) || (m_wg[order[k-1]] != m_wg[s]);
      for (int t = 0; t < Warps; t++) begin
        if (m_valid[t] && m_ctx[t] == job_ctx && m_wg[t] == m_wg[s]) wg_warps++;
      end
      expect_line[0][128+8*k+:8] = m_blocks[s];
      expect_line[0][256+k] = first;

      line_a = '0;
      line_a[31:0] = m_bar[s] ? m_bar_pc[s] : m_head_valid[s] ? m_head_pc[s] : m_warp_pc[s];
      line_a[47:32] = m_active[s];
      line_a[63:48] = m_tag[s];
      line_a[127:64] = m_preds[s];
      line_a[135:128] = m_depth[s];
      line_a[143:136] = m_blocks[s];
      line_a[151:144] = wg_warps;
      line_a[175:160] = m_loop[s];
      line_a[191:176] = m_else[s];
      line_b = {m_other[s], m_entry[s]};
      expect_line.push_back(line_a);
      expect_line.push_back(line_b);

      // Register r of slot s: bank (r + s) mod 4, row 2 * block + bit 2 of r
      for (int r = 0; r < 8 * m_blocks[s]; r++) begin
        int bank = (r + s) % 4;
        int row = 2 * m_map[s][r/8] + (r / 4) % 2;
        expect_line.push_back(bank_mem[bank][row]);
      end
      records++;
    end
  endtask

  // ---------------------------------------------------------------------
  // SIMT control read port
  // ---------------------------------------------------------------------

  int simt_ready_percent = 100;
  int simt_delay_max = 3;
  int simt_countdown = -1;
  int simt_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      st_rd_ready <= 1'b0;
      st_rd_done <= 1'b0;
      simt_countdown <= -1;
    end else begin
      st_rd_done <= 1'b0;
      if (st_rd_valid && st_rd_ready) begin
        simt_slot <= st_rd_slot;
        simt_countdown <= $urandom_range(simt_delay_max);
        // Fields change after a read is taken, until the done pulse
        st_active <= $urandom;
        st_bar <= $urandom;
      end else if (simt_countdown == 0) begin
        st_rd_done <= 1'b1;
        st_active <= m_active[simt_slot];
        st_preds <= m_preds[simt_slot];
        st_depth <= m_depth[simt_slot];
        st_loop <= m_loop[simt_slot];
        st_else <= m_else[simt_slot];
        st_entry <= m_entry[simt_slot];
        st_other <= m_other[simt_slot];
        st_bar <= m_bar[simt_slot];
        st_bar_pc <= m_bar_pc[simt_slot];
        simt_countdown <= -1;
      end else if (simt_countdown > 0) begin
        simt_countdown <= simt_countdown - 1;
      end
      st_rd_ready <= ($urandom_range(99) < simt_ready_percent);
    end
  end

  // ---------------------------------------------------------------------
  // Register file read port: the grant may wait, data two cycles later
  // ---------------------------------------------------------------------

  int gnt_percent = 100;
  int stall_left = 0;
  logic land1_valid;
  logic [1:0] land1_bank;
  logic [8:0] land1_row;
  logic land2_valid;
  logic [1:0] land2_bank;
  logic [8:0] land2_row;
  logic [Banks*512-1:0] rf_noise;

  // Grants come from registers, as the bank schedule decides a cycle ahead
  logic gnt_enable;
  int gnt_wait;

  always @(posedge clk) begin
    if (!rst_n || !sv_rd_req || sv_rd_gnt) gnt_wait <= 0;
    else gnt_wait <= gnt_wait + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_enable <= 1'b0;
      stall_left <= 0;
    end else if (gnt_wait >= 24) begin
      gnt_enable <= 1'b1;
      stall_left <= 0;
    end else if (stall_left > 0) begin
      gnt_enable <= 1'b0;
      stall_left <= stall_left - 1;
    end else begin
      gnt_enable <= ($urandom_range(99) < gnt_percent);
      // Now and then a run of bank writes holds the port
      if (gnt_percent < 100 && $urandom_range(199) == 0) stall_left <= $urandom_range(4, 20);
    end
  end

  assign sv_rd_gnt = gnt_enable;

  always @(posedge clk) begin
    land1_valid <= rst_n && sv_rd_req && sv_rd_gnt;
    land1_bank  <= sv_rd_bank;
    land1_row   <= sv_rd_row;
    land2_valid <= land1_valid;
    land2_bank  <= land1_bank;
    land2_row   <= land1_row;
    for (int k = 0; k < Banks * 16; k++) rf_noise[32*k+:32] <= $urandom;
  end

  always_comb begin
    rf_rd_data = rf_noise;
    if (land2_valid) rf_rd_data[512*land2_bank+:512] = bank_mem[land2_bank][land2_row];
  end

  // ---------------------------------------------------------------------
  // Write channel: one line every second cycle at most, 170-cycle responses
  // ---------------------------------------------------------------------

  int wr_ready_percent = 100;
  int jitter_max = 0;
  int error_line = -1;
  logic [1:0] error_resp = 2'b10;
  bit line_rate = 1;
  longint cycle = 0;
  rsp_t pending_rsp[$];
  logic [511:0] got_line[int];
  int write_count;
  int duplicate_count;
  int outside_count;
  int context_errors;
  longint first_take;
  longint last_take;
  longint error_seen_cycle;
  int takes_after_error;
  longint stop_cycle;
  int takes_after_stop;
  logic [31:0] job_base;
  int job_ctx_now;
  int image_lines;
  bit took_last;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cs_wr_cmd_ready <= 1'b0;
      cs_wr_rsp_valid <= 1'b0;
      pending_rsp.delete();
      took_last <= 1'b0;
    end else begin
      // Take a command
      took_last <= 1'b0;
      if (cs_wr_cmd_valid && cs_wr_cmd_ready) begin
        int   line;
        rsp_t rsp;
        took_last <= 1'b1;
        line = (cs_wr_cmd_addr - job_base) >> 6;
        if (cs_wr_cmd_addr < job_base || line >= image_lines) outside_count++;
        else if (got_line.exists(line)) duplicate_count++;
        else got_line[line] = cs_wr_cmd_data;
        if (cs_wr_cmd_ctx != job_ctx_now[1:0]) context_errors++;
        if (write_count == 0) first_take = cycle;
        last_take = cycle;
        write_count++;
        if (error_seen_cycle >= 0 && cycle > error_seen_cycle) takes_after_error++;
        if (stop_cycle >= 0 && cycle > stop_cycle) takes_after_stop++;
        rsp.line = line;
        rsp.tag  = cs_wr_cmd_tag;
        rsp.due  = cycle + Latency + $urandom_range(jitter_max);
        rsp.resp = (line == error_line) ? error_resp : 2'b00;
        pending_rsp.push_back(rsp);
      end
      cs_wr_cmd_ready <= ($urandom_range(
          99
      ) < wr_ready_percent) && !(line_rate && cs_wr_cmd_valid && cs_wr_cmd_ready);

      // Answer the oldest due response, one per cycle
      cs_wr_rsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (pending_rsp[k]) begin
          if (pending_rsp[k].due <= cycle && (pick < 0 || pending_rsp[k].due < pending_rsp[pick].due)) begin
            pick = k;
          end
        end
        if (pick >= 0) begin
          cs_wr_rsp_valid <= 1'b1;
          cs_wr_rsp_tag   <= pending_rsp[pick].tag;
          cs_wr_rsp_resp  <= pending_rsp[pick].resp;
          if (pending_rsp[pick].resp != 2'b00 && error_seen_cycle < 0) error_seen_cycle = cycle + 1;
          pending_rsp.delete(pick);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Faults and job ends
  // ---------------------------------------------------------------------

  int fault_count;
  logic [`CEU_FREP_W-1:0] last_fault;
  int end_count;
  int ok_count;
  logic [`CEU_SAVE_BYTES_W-1:0] last_bytes;
  longint end_cycle;
  longint job_start_cycle;

  always @(posedge clk) begin
    if (rst_n && fault_valid) begin
      fault_count++;
      last_fault = fault_report;
    end
    if (rst_n && job_end) begin
      end_count++;
      end_cycle = cycle;
      if (job_ok) begin
        ok_count++;
        last_bytes = job_bytes;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------

  task automatic clear_counts();
    got_line.delete();
    write_count = 0;
    duplicate_count = 0;
    outside_count = 0;
    context_errors = 0;
    error_seen_cycle = -1;
    takes_after_error = 0;
    stop_cycle = -1;
    takes_after_stop = 0;
    fault_count = 0;
    end_count = 0;
    ok_count = 0;
  endtask

  task automatic begin_job(input int job_ctx);
    job_ctx_now = job_ctx;
    job_base = {$urandom_range(32'h3FFF), 6'd0} + 32'h4000_0000;
    image_lines = expect_line.size();
    clear_counts();
    job_start_cycle = cycle;
    start <= 1'b1;
    start_ctx <= job_ctx;
    start_base <= job_base;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic wait_end(input int limit, output bit ended);
    ended = 0;
    for (int k = 0; k < limit; k++) begin
      @(posedge clk);
      if (end_count > 0) begin
        ended = 1;
        break;
      end
    end
  endtask

  // Run one job to its end and compare the image line by line
  task automatic run_full_job(input string name, input int job_ctx);
    bit ended;
    int wrong;
    build_expected(job_ctx);
    begin_job(job_ctx);
    wait_end(200000, ended);
    check(ended, $sformatf("%s: job did not end", name));
    check(ok_count == 1, $sformatf("%s: job ended without success", name));
    check(fault_count == 0, $sformatf("%s: unexpected fault report", name));
    check(duplicate_count == 0 && outside_count == 0, $sformatf(
          "%s: %0d lines written twice, %0d outside the image", name, duplicate_count, outside_count
          ));
    check(context_errors == 0, $sformatf("%s: write with the wrong context", name));
    check(write_count == image_lines, $sformatf(
          "%s: %0d lines written, %0d expected", name, write_count, image_lines));
    check(last_bytes == 64 * image_lines, $sformatf(
          "%s: size %0d, expected %0d", name, last_bytes, 64 * image_lines));
    wrong = 0;
    for (int line = 0; line < image_lines; line++) begin
      if (!got_line.exists(line) || got_line[line] !== expect_line[line]) begin
        wrong++;
        if (wrong <= 3) begin
          $display("tb_ceu_ctxsave_save: %s: line %0d differs", name, line);
          if (got_line.exists(line)) begin
            $display("  got    %h", got_line[line]);
          end
          $display("  expect %h", expect_line[line]);
        end
      end
    end
    check(wrong == 0, $sformatf("%s: %0d of %0d lines wrong", name, wrong, image_lines));
    $display("tb_ceu_ctxsave_save: %s: %0d warps, %0d blocks, %0d lines in %0d cycles", name,
             expect_warps, expect_blocks, image_lines, end_cycle - job_start_cycle);
    @(negedge clk);
    check(!busy && !cs_wr_cmd_valid && !st_rd_valid && !sv_rd_req, $sformatf(
          "%s: engine not idle after its job", name));
    @(posedge clk);
  endtask

  // Set the neighbours' pace for a random test job
  task automatic random_pace();
    wr_ready_percent = $urandom_range(30, 100);
    gnt_percent = $urandom_range(50, 100);
    simt_ready_percent = $urandom_range(30, 100);
    simt_delay_max = $urandom_range(0, 6);
    jitter_max = $urandom_range(0, 60);
    line_rate = $urandom_range(1);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    start <= 1'b0;
    stop  <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic test_random(input int jobs);
    for (int j = 0; j < jobs; j++) begin
      int job_ctx = $urandom_range(Ctxs - 1);
      make_table(job_ctx, $urandom_range(0, 100), (j % 3 == 0) ? 2 : 24);
      random_pace();
      run_full_job($sformatf("random job %0d", j), job_ctx);
    end
  endtask

  task automatic test_rate();
    real rate;
    // Every slot live in one context, 16 blocks each: the largest image
    make_table(1, 100, 16);
    for (int s = 0; s < Warps; s++) begin
      m_valid[s] = 1;
      m_ctx[s] = 1;
      m_blocks[s] = 16;
      for (int e = 0; e < 16; e++) m_map[s][e] = 16 * s + e;
    end
    wr_ready_percent = 100;
    gnt_percent = 100;
    simt_ready_percent = 100;
    simt_delay_max = 2;
    jitter_max = 0;
    line_rate = 1;
    run_full_job("rate", 1);
    rate = 64.0 * image_lines / (end_cycle - first_take + 1);
    $display(
        "tb_ceu_ctxsave_save: rate: %0d bytes in %0d cycles from the first write to the end, %.2f bytes per cycle",
        64 * image_lines, end_cycle - first_take + 1, rate);
    $display("tb_ceu_ctxsave_save: rate: first write taken %0d cycles after the start pulse",
             first_take - job_start_cycle);
    check(image_lines == `CEU_SAVE_MAX_LINES, "rate: image is not the largest");
    check(rate >= 24.0, $sformatf("rate: %.2f bytes per cycle, below 24", rate));
  endtask

  task automatic test_errors(input int jobs);
    for (int j = 0; j < jobs; j++) begin
      bit ended;
      int job_ctx = $urandom_range(Ctxs - 1);
      logic [31:0] expect_addr;
      make_table(job_ctx, $urandom_range(30, 100), 12);
      random_pace();
      build_expected(job_ctx);
      error_line = $urandom_range(expect_line.size() - 1);
      error_resp = $urandom_range(1) ? 2'b10 : 2'b11;
      begin_job(job_ctx);
      expect_addr = job_base + 64 * error_line;
      wait_end(200000, ended);
      check(ended, $sformatf("error job %0d: did not end", j));
      check(ok_count == 0, $sformatf("error job %0d: ended as a success", j));
      check(fault_count == 1, $sformatf("error job %0d: %0d fault reports", j, fault_count));
      check(
          last_fault[`CEU_FREP_CODE] == `CEU_FAULT_SAVE && last_fault[`CEU_FREP_CTX] == job_ctx &&
                last_fault[`CEU_FREP_ADDR] == expect_addr && last_fault[`CEU_FREP_SLOT] == 0 &&
                last_fault[`CEU_FREP_PC] == 0,
          $sformatf("error job %0d: report %h, expected address %h", j, last_fault, expect_addr));
      // Only a command already offered may still be taken after the error
      check(takes_after_error <= 1, $sformatf(
            "error job %0d: %0d writes after the error", j, takes_after_error));
      check(pending_rsp.size() == 0, $sformatf("error job %0d: ended with writes in flight", j));
      check(duplicate_count == 0 && outside_count == 0, $sformatf("error job %0d: bad write", j));
      @(negedge clk);
      check(!busy, $sformatf("error job %0d: engine busy after its end", j));
      @(posedge clk);
      error_line = -1;
    end
  endtask

  task automatic test_abort(input int jobs);
    for (int j = 0; j < jobs; j++) begin
      bit ended;
      int job_ctx = $urandom_range(Ctxs - 1);
      int delay;
      make_table(job_ctx, $urandom_range(30, 100), 16);
      random_pace();
      build_expected(job_ctx);
      begin_job(job_ctx);
      // Stop anywhere from the first cycle to late in the job
      delay = (j % 4 == 0) ? $urandom_range(0, 3) : $urandom_range(0, 2 * expect_line.size() + 200);
      for (int k = 0; k < delay && end_count == 0; k++) @(posedge clk);
      if (end_count == 0) begin
        stop <= 1'b1;
        stop_cycle = cycle;
        wait_end(200000, ended);
        check(ended, $sformatf("abort job %0d: did not end", j));
        check(ok_count == 0, $sformatf("abort job %0d: ended as a success", j));
        check(takes_after_stop <= 1, $sformatf(
              "abort job %0d: %0d writes after the stop", j, takes_after_stop));
        check(pending_rsp.size() == 0, $sformatf("abort job %0d: ended with writes in flight", j));
        check(fault_count == 0, $sformatf("abort job %0d: fault report", j));
        @(negedge clk);
        stop <= 1'b0;
        check(!busy && !cs_wr_cmd_valid && !st_rd_valid && !sv_rd_req, $sformatf(
              "abort job %0d: engine not idle", j));
      end else begin
        $display("tb_ceu_ctxsave_save: abort job %0d ended before its stop", j);
      end
    end
  endtask

  task automatic test_reset(input int jobs);
    for (int j = 0; j < jobs; j++) begin
      int job_ctx = $urandom_range(Ctxs - 1);
      make_table(job_ctx, 80, 16);
      random_pace();
      build_expected(job_ctx);
      begin_job(job_ctx);
      repeat ($urandom_range(1, 15 * expect_line.size())) @(posedge clk);
      rst_n <= 1'b0;
      repeat ($urandom_range(1, 4)) @(posedge clk);
      @(negedge clk);
      check(!busy && !cs_wr_cmd_valid && !st_rd_valid && !sv_rd_req && !fault_valid && !job_end,
            $sformatf(
            "reset %0d: outputs not idle in reset: busy %b wr %b st %b sv %b fault %b end %b",
            j,
            busy,
            cs_wr_cmd_valid,
            st_rd_valid,
            sv_rd_req,
            fault_valid,
            job_end
            ));
      rst_n <= 1'b1;
      // A job in the first cycle after reset ends
      job_ctx = $urandom_range(Ctxs - 1);
      make_table(job_ctx, 60, 8);
      random_pace();
      run_full_job($sformatf("job after reset %0d", j), job_ctx);
    end
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "tb_ceu_ctxsave_save: +SEED missing");
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "tb_ceu_ctxsave_save: +TEST missing");
    void'($urandom(seed));
    start = 1'b0;
    stop  = 1'b0;
    for (int s = 0; s < Warps; s++) m_valid[s] = 0;
    do_reset();
    @(posedge clk);

    case (test_name)
      "random": begin
        $display("tb_ceu_ctxsave_save: 40 random jobs with random backpressure");
        test_random(40);
      end
      "rate": begin
        $display("tb_ceu_ctxsave_save: rate of the largest image, master idle");
        test_rate();
      end
      "errors": begin
        $display("tb_ceu_ctxsave_save: 20 jobs with a write error on a random line");
        test_errors(20);
        $display("tb_ceu_ctxsave_save: a clean job after the errors");
        make_table(2, 70, 8);
        run_full_job("after errors", 2);
      end
      "abort": begin
        $display("tb_ceu_ctxsave_save: 24 jobs stopped at random points");
        test_abort(24);
        $display("tb_ceu_ctxsave_save: a clean job after the stops");
        make_table(3, 70, 8);
        run_full_job("after stops", 3);
      end
      "reset": begin
        $display("tb_ceu_ctxsave_save: 10 resets in mid job, each followed by a job");
        test_reset(10);
      end
      default: $fatal(1, "tb_ceu_ctxsave_save: unknown test %s", test_name);
    endcase

    $display("tb_ceu_ctxsave_save: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50ms;
    $display("tb_ceu_ctxsave_save: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ceu_ctxsave_save: time out");
  end

endmodule
