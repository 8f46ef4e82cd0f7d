// Scoreboard testbench

`include "ceu_defs.vh"

module tb;

  localparam int Warps = `CEU_WARPS;
  localparam int SlotW = `CEU_SLOT_W;
  localparam int CtxW = `CEU_CTX_W;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int Ports = `CEU_PORTS;
  localparam int Rels = `CEU_RELS;
  localparam int Sds = `CEU_SDS;
  localparam int Entries = `CEU_SB_ENTRIES;
  localparam int IdW = `CEU_SB_ID_W;
  localparam int InstrW = `CEU_INSTR_W;
  localparam int InfoW = `CEU_INFO_W;
  localparam int Sources = 3;
  localparam int RegSpanNear = 12;
  localparam int RegSpanWide = 250;
  localparam int CtrlDelayMax = 18;
  localparam int MemCountMax = 200;
  localparam int Cycles = 60000;
  localparam int ReportEvery = 10000;
  localparam int PhaseCycles = 2500;
  localparam int WatchdogCycles = 2 * Cycles + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [Warps-1:0] head_valid;
  logic [Warps*InstrW-1:0] head_instr;
  logic [Warps*InfoW-1:0] head_info;
  logic [Warps-1:0] warp_valid;
  logic [Warps*CtxW-1:0] warp_ctx;
  logic [Ctxs*CtxW-1:0] ctx_state;
  logic launch_valid;
  logic [SlotW-1:0] launch_slot;
  logic [Ports-1:0] grant_valid;
  logic [Ports*SlotW-1:0] grant_slot;
  logic [Warps*IdW-1:0] free_id;
  logic [Rels-1:0] rel_valid;
  logic [Rels*SlotW-1:0] rel_slot;
  logic [Rels*IdW-1:0] rel_id;
  logic [Sds-1:0] src_done_valid;
  logic [Sds*SlotW-1:0] src_done_slot;
  logic ctrl_done_valid;
  logic [SlotW-1:0] ctrl_done_slot;
  logic mem_inc_valid;
  logic [SlotW-1:0] mem_inc_slot;
  logic mem_dec_valid;
  logic [SlotW-1:0] mem_dec_slot;
  logic [`CEU_FSRC-1:0] fault_valid;
  logic [`CEU_FSRC*`CEU_FREP_W-1:0] fault_report;
  logic [Ports*Warps-1:0] req;
  logic [Warps*2-1:0] head_kind;
  logic [Warps-1:0] ready;
  logic [Warps-1:0] idle;
  logic [Ctxs-1:0] ctx_stop;
  logic [Warps-1:0] ctrl_hold;
  logic [Warps-1:0] quiet;

  // A warp is ready when it requests any port
  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      ready[w] = 1'b0;
      for (int p = 0; p < Ports; p++) ready[w] |= req[p*Warps+w];
    end
  end

  ceu_scoreboard u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid     (head_valid),
      .head_instr     (head_instr),
      .head_info      (head_info),
      .warp_valid     (warp_valid),
      .warp_ctx       (warp_ctx),
      .ctx_state      (ctx_state),
      .launch_valid   (launch_valid),
      .launch_slot    (launch_slot),
      .grant_valid    (grant_valid),
      .grant_slot     (grant_slot),
      .free_id        (free_id),
      .rel_valid      (rel_valid),
      .rel_slot       (rel_slot),
      .rel_id         (rel_id),
      .src_done_valid (src_done_valid),
      .src_done_slot  (src_done_slot),
      .ctrl_done_valid(ctrl_done_valid),
      .ctrl_done_slot (ctrl_done_slot),
      .mem_inc_valid  (mem_inc_valid),
      .mem_inc_slot   (mem_inc_slot),
      .mem_dec_valid  (mem_dec_valid),
      .mem_dec_slot   (mem_dec_slot),
      .fault_valid    (fault_valid),
      .fault_report   (fault_report),
      .req            (req),
      .head_kind      (head_kind),
      .idle           (idle),
      .ctx_stop       (ctx_stop),
      .ctrl_hold      (ctrl_hold),
      .quiet          (quiet)
  );

  // Reference state of each warp
  bit entry_valid[Warps][Entries];
  bit entry_pred[Warps][Entries];
  int entry_span[Warps][Entries];
  int entry_index[Warps][Entries];
  bit collecting[Warps];
  int ctrl_timer[Warps];
  int mem_count[Warps];
  bit busy_in_grant[Warps];

  // Ready and idle are registered: each is judged at an edge from the state
  // after it and the head, warp and context of the cycle before it
  bit ready_expected[Warps];
  bit ready_before[Warps];

  // Grants decided in one cycle and pulsed in the next
  bit decided[Ports];
  int decided_slot[Ports];

  // Slow releases and spread registers in some phases so that every entry
  // of a warp fills up
  int release_odds;
  int reg_span;

  int errors;
  int checks;
  int cycle;
  int stat_grants;
  int stat_releases;
  int stat_launches;
  int stat_hazard;
  int stat_full;
  int stat_collecting;
  int stat_ctrl_wait;
  int stat_fence_wait;
  int stat_ctx_off;
  int stat_fault_off;
  int stat_quad_hazard;
  int stat_quad_heads;
  int stat_stopped;
  int stat_held;
  int stat_quiet_not_idle;
  int stat_stop_quiesced;

  // Stop contexts often and for long in the preemption runs
  bit preempt_mode;
  int stop_odds;
  int unstop_odds;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("tb_ceu_scoreboard: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic logic [InstrW-1:0] instr_of(int w);
    return head_instr[w*InstrW+:InstrW];
  endfunction

  function automatic logic [InfoW-1:0] info_of(int w);
    return head_info[w*InfoW+:InfoW];
  endfunction

  // Register ranges overlap; a range is its first register and its count less one
  // (0 single, 1 pair, 3 for the four registers of a SAMPLE or RTWRITE)
  function automatic bit overlaps(int a, int a_span, int b, int b_span);
    return !(a + a_span < b || b + b_span < a);
  endfunction

  // Operand sizes of a head, with or without its quad operand widened
  function automatic int src_span(logic [InfoW-1:0] info, int s, bit use_quad);
    if (use_quad && s == 0 && info[`CEU_INFO_QUAD] && !info[`CEU_INFO_DST_WR]) return 3;
    return info[`CEU_INFO_SRC_PAIR] [s] ? 1 : 0;
  endfunction

  function automatic int dst_span(logic [InfoW-1:0] info, bit use_quad);
    if (use_quad && info[`CEU_INFO_QUAD] && info[`CEU_INFO_DST_WR]) return 3;
    return info[`CEU_INFO_DST_PAIR] ? 1 : 0;
  endfunction

  function automatic bit head_writes(int w);
    logic [InfoW-1:0] info = info_of(w);
    return (info[`CEU_INFO_DST_WR] || info[`CEU_INFO_PRED_WR]) &&
        info[`CEU_INFO_PORT] != `CEU_PORT_CTRL;
  endfunction

  // Compare the head with every pending entry
  function automatic bit head_hazard(int w, bit use_quad = 1);
    logic [InstrW-1:0] instr = instr_of(w);
    logic [InfoW-1:0] info = info_of(w);
    logic [Sources-1:0] src_rd = info[`CEU_INFO_SRC_RD];
    bit hit = 0;
    for (int e = 0; e < Entries; e++) begin
      if (!entry_valid[w][e]) continue;
      if (entry_pred[w][e]) begin
        if (info[`CEU_INFO_GUARD_RD] && entry_index[w][e] == int'(instr[`CEU_I_GPRED])) hit = 1;
        if ((info[`CEU_INFO_PRED_RD] || info[`CEU_INFO_PRED_WR]) &&
            entry_index[w][e] == int'(instr[`CEU_I_PREG]))
          hit = 1;
      end else begin
        for (int s = 0; s < Sources; s++) begin
          if (src_rd[s] && overlaps(int'(instr[16+8*s+:8]), src_span(info, s, use_quad),
                                    entry_index[w][e], entry_span[w][e]))
            hit = 1;
        end
        if (info[`CEU_INFO_DST_WR] &&
            overlaps(int'(instr[`CEU_I_DST]), dst_span(info, use_quad), entry_index[w][e],
                     entry_span[w][e]))
          hit = 1;
      end
    end
    return hit;
  endfunction

  function automatic bit entry_free(int w);
    for (int e = 0; e < Entries; e++) if (!entry_valid[w][e]) return 1;
    return 0;
  endfunction

  function automatic bit granted_now(int w);
    for (int p = 0; p < Ports; p++) if (grant_valid[p] && grant_slot[p*SlotW+:SlotW] == w) return 1;
    return 0;
  endfunction

  // A context that reports a fault in the cycle counts as off, because the
  // control block moves it to drain at the edge
  function automatic bit context_enabled(int w);
    int ctx = int'(warp_ctx[w*CtxW+:CtxW]);
    for (int s = 0; s < `CEU_FSRC; s++) begin
      if (fault_valid[s] && int'(fault_report[s*`CEU_FREP_W+8+:CtxW]) == ctx) begin
        stat_fault_off++;
        return 0;
      end
    end
    return ctx_state[ctx*CtxW+:CtxW] == `CEU_CTX_ENABLED;
  endfunction

  // Destination kind of a head: global, SLM, sampler or render target
  function automatic logic [1:0] kind_of(int w);
    logic [InstrW-1:0] instr = instr_of(w);
    logic [7:0] op = instr[`CEU_I_OP];
    if ((op == `CEU_OP_LD || op == `CEU_OP_ST || op == `CEU_OP_ATOM) && instr[`CEU_I_SPACE])
      return 2'd1;
    if (op == `CEU_OP_SAMPLE) return 2'd2;
    if (op == `CEU_OP_RTWRITE) return 2'd3;
    return 2'd0;
  endfunction

  // Ready of one warp for the next cycle, counting which rule held it back
  function automatic bit expect_ready(int w);
    bit live = head_valid[w] && warp_valid[w] && context_enabled(w);
    bit hazard = head_hazard(w);
    bit full = head_writes(w) && !entry_free(w);
    bit fence_wait = instr_of(w) [`CEU_I_OP] == `CEU_OP_FENCE && mem_count[w] != 0;
    bit ctrl_wait = ctrl_timer[w] != 0;
    bit stopped = ctx_stop[warp_ctx[w*CtxW+:CtxW]];
    bit held = ctrl_hold[w] && info_of(w) [`CEU_INFO_PORT] == `CEU_PORT_CTRL;
    if (head_valid[w] && warp_valid[w] && !context_enabled(w)) stat_ctx_off++;
    if (live && stopped) stat_stopped++;
    if (live && held) stat_held++;
    if (live && hazard) stat_hazard++;
    if (live && hazard && !head_hazard(w, 0)) stat_quad_hazard++;
    if (live && full) stat_full++;
    if (live && collecting[w]) stat_collecting++;
    if (live && ctrl_wait) stat_ctrl_wait++;
    if (live && fence_wait) stat_fence_wait++;
    return live && !stopped && !held && !hazard && !full && !collecting[w] && !ctrl_wait &&
        !fence_wait;
  endfunction

  // Draw a new head instruction for a warp
  function automatic void new_head(int w);
    logic [InstrW-1:0] instr = '0;
    logic [InfoW-1:0] info = '0;
    int port = $urandom_range(0, Ports - 1);
    int kind = $urandom_range(0, 99);
    instr[`CEU_I_OP] = 8'($urandom_range(1, 8'h60));
    if ($urandom_range(0, 19) == 0) instr[`CEU_I_OP] = `CEU_OP_FENCE;
    info[`CEU_INFO_PORT] = 2'(port);
    if (kind < 4) begin
      // Faulting heads carry only the control port and their fault bit
      info[`CEU_INFO_PORT] = `CEU_PORT_CTRL;
      if (kind < 2) info[`CEU_INFO_ILLEGAL] = 1'b1;
      else info[`CEU_INFO_FETCH_ERR] = 1'b1;
    end else if (kind < 14) begin
      // SAMPLE writes dst to dst+3 and reads src0, src1; RTWRITE reads src0 to src0+3
      bit sample = kind < 9;
      int first = $urandom_range(0, 7) == 0 ? $urandom_range(252, 255) :
          $urandom_range(0, reg_span - 1);
      instr[`CEU_I_OP] = sample ? `CEU_OP_SAMPLE : `CEU_OP_RTWRITE;
      info[`CEU_INFO_PORT] = `CEU_PORT_LSU;
      info[`CEU_INFO_MSG] = 1'b1;
      info[`CEU_INFO_QUAD] = 1'b1;
      instr[`CEU_I_SRC0] = 8'(sample ? $urandom_range(0, reg_span - 1) : first);
      instr[`CEU_I_SRC1] = 8'($urandom_range(0, reg_span - 1));
      instr[`CEU_I_DST] = 8'(first);
      info[`CEU_INFO_SRC_RD] = sample ? 3'b011 : 3'b001;
      info[`CEU_INFO_DST_WR] = sample;
      stat_quad_heads++;
    end else begin
      for (int s = 0; s < Sources; s++) begin
        bit pair = $urandom_range(0, 3) == 0;
        int index = $urandom_range(0, reg_span - 1);
        if (pair) index = index & ~1;
        info[`CEU_INFO_SRC_RD] |= 3'($urandom_range(0, 2) != 0) << s;
        info[`CEU_INFO_SRC_PAIR] |= 3'(pair) << s;
        instr[16+8*s+:8] = 8'(index);
      end
      info[`CEU_INFO_GUARD_RD] = $urandom_range(0, 2) == 0;
      instr[`CEU_I_GPRED] = 2'($urandom);
      instr[`CEU_I_PREG] = 2'($urandom);
      info[`CEU_INFO_PRED_RD] = $urandom_range(0, 4) == 0;
      if (port != `CEU_PORT_CTRL) begin
        int index = $urandom_range(0, reg_span - 1);
        bit pair = $urandom_range(0, 3) == 0;
        if (pair) index = index & ~1;
        instr[`CEU_I_DST] = 8'(index);
        case ($urandom_range(0, 5))
          0: ;
          1: info[`CEU_INFO_PRED_WR] = 1'b1;
          default: begin
            info[`CEU_INFO_DST_WR]   = 1'b1;
            info[`CEU_INFO_DST_PAIR] = pair;
          end
        endcase
      end
    end
    head_instr[w*InstrW+:InstrW] = instr;
    head_info[w*InfoW+:InfoW] = info;
  endfunction

  // Drive the inputs of one cycle, before its rising edge
  task automatic drive_cycle();
    bit released[Warps][Entries];
    bit touched[Warps];

    for (int w = 0; w < Warps; w++) begin
      touched[w] = 0;
      for (int e = 0; e < Entries; e++) released[w][e] = 0;
    end

    // Pulse the grants decided in the previous cycle
    grant_valid = '0;
    for (int p = 0; p < Ports; p++) begin
      if (decided[p]) begin
        grant_valid[p] = 1'b1;
        grant_slot[p*SlotW+:SlotW] = SlotW'(decided_slot[p]);
        touched[decided_slot[p]] = 1;
      end
    end

    // Release random pending entries
    rel_valid = '0;
    for (int k = 0; k < Rels; k++) begin
      int w = $urandom_range(0, Warps - 1);
      int e = $urandom_range(0, Entries - 1);
      if ($urandom_range(1, release_odds) == 1 && entry_valid[w][e] && !released[w][e]) begin
        rel_valid[k] = 1'b1;
        rel_slot[k*SlotW+:SlotW] = SlotW'(w);
        rel_id[k*IdW+:IdW] = IdW'(e);
        released[w][e] = 1;
        touched[w] = 1;
      end
    end

    // Latch the sources of collecting warps
    src_done_valid = '0;
    for (int k = 0; k < Sds; k++) begin
      int w = $urandom_range(0, Warps - 1);
      if (collecting[w] && $urandom_range(0, 1) == 0) begin
        src_done_valid[k] = 1'b1;
        src_done_slot[k*SlotW+:SlotW] = SlotW'(w);
        touched[w] = 1;
      end
    end

    // Complete one control instruction whose delay has run out
    ctrl_done_valid = 1'b0;
    begin
      int start = $urandom_range(0, Warps - 1);
      for (int i = 0; i < Warps; i++) begin
        int w = (start + i) % Warps;
        if (!ctrl_done_valid && ctrl_timer[w] == 1) begin
          ctrl_done_valid = 1'b1;
          ctrl_done_slot = SlotW'(w);
          touched[w] = 1;
        end
      end
    end

    // Count memory operations up and down
    mem_inc_valid = 1'b0;
    mem_dec_valid = 1'b0;
    begin
      int w = $urandom_range(0, Warps - 1);
      if ($urandom_range(0, 5) == 0 && mem_count[w] < MemCountMax) begin
        mem_inc_valid = 1'b1;
        mem_inc_slot = SlotW'(w);
        touched[w] = 1;
      end
      w = $urandom_range(0, Warps - 1);
      if ($urandom_range(0, 2) == 0 && mem_count[w] > 0) begin
        mem_dec_valid = 1'b1;
        mem_dec_slot = SlotW'(w);
        touched[w] = 1;
      end
    end

    // Report a fault of a random context now and then
    fault_valid = '0;
    if ($urandom_range(0, 149) == 0) begin
      int source = $urandom_range(0, `CEU_FSRC - 1);
      fault_valid[source] = 1'b1;
      fault_report[source*`CEU_FREP_W+8+:CtxW] = CtxW'($urandom_range(0, Ctxs - 1));
    end

    // Enable, drain or halt a context now and then
    if ($urandom_range(0, 299) == 0) begin
      int ctx = $urandom_range(0, Ctxs - 1);
      ctx_state[ctx*CtxW+:CtxW] = $urandom_range(0, 2) == 0 ?
          CtxW'($urandom_range(0, 3)) : `CEU_CTX_ENABLED;
    end

    // Stop and restart contexts as a preemption does
    for (int c = 0; c < Ctxs; c++) begin
      if (!ctx_stop[c] && $urandom_range(1, stop_odds) == 1) ctx_stop[c] = 1'b1;
      else if (ctx_stop[c] && $urandom_range(1, unstop_odds) == 1) ctx_stop[c] = 1'b0;
    end

    // Hold the control port of some warps, as SIMT control does for its state ports
    if ($urandom_range(0, 49) == 0) ctrl_hold = $urandom_range(0, 3) == 0 ? '1 : Warps'($urandom);
    else if ($urandom_range(0, 9) == 0) ctrl_hold = '0;

    // Launch a new warp into an untouched slot
    launch_valid = 1'b0;
    if ($urandom_range(0, 99) == 0) begin
      int w = $urandom_range(0, Warps - 1);
      if (!touched[w] && !busy_in_grant[w]) begin
        launch_valid = 1'b1;
        launch_slot = SlotW'(w);
        warp_valid[w] = 1'b1;
        warp_ctx[w*CtxW+:CtxW] = CtxW'($urandom_range(0, Ctxs - 1));
      end
    end

    // Retire a warp now and then
    if ($urandom_range(0, 199) == 0) begin
      int w = $urandom_range(0, Warps - 1);
      if (!busy_in_grant[w] && !(launch_valid && launch_slot == w)) warp_valid[w] = 1'b0;
    end
  endtask

  // Check every output against the reference state
  task automatic check_cycle();
    for (int w = 0; w < Warps; w++) begin
      bit want_ready = ready_expected[w];
      bit any_entry = 0;
      int id = int'(free_id[w*IdW+:IdW]);
      for (int e = 0; e < Entries; e++) any_entry |= entry_valid[w][e];

      checks++;
      if (ready[w] !== want_ready)
        fail($sformatf("warp %0d ready %b, expected %b", w, ready[w], want_ready));

      // A ready warp requests the port of its head and gives its kind
      if (want_ready) begin
        for (int p = 0; p < Ports; p++) begin
          checks++;
          if (req[p*Warps+w] !== (int'(info_of(w) [`CEU_INFO_PORT]) == p))
            fail($sformatf("warp %0d requests port %0d as %b", w, p, req[p*Warps+w]));
        end
        checks++;
        if (head_kind[w*2+:2] !== kind_of(w))
          fail($sformatf("warp %0d kind %0d, expected %0d", w, head_kind[w*2+:2], kind_of(w)));
      end

      checks++;
      if (idle[w] !== (!any_entry && !collecting[w] && ctrl_timer[w] == 0 && mem_count[w] == 0 &&
                       !ready_expected[w] && !ready_before[w]))
        fail($sformatf("warp %0d idle %b, expected %b", w, idle[w], !idle[w]));

      // Quiet is idle with the control instruction left out
      checks++;
      if (quiet[w] !== (!any_entry && !collecting[w] && mem_count[w] == 0 &&
                        !ready_expected[w] && !ready_before[w]))
        fail($sformatf("warp %0d quiet %b, expected %b", w, quiet[w], !quiet[w]));
      if (quiet[w] && !idle[w]) stat_quiet_not_idle++;
      if (quiet[w] && warp_valid[w] && ctx_stop[warp_ctx[w*CtxW+:CtxW]]) stat_stop_quiesced++;

      if (entry_free(w)) begin
        checks++;
        if (entry_valid[w][id]) fail($sformatf("warp %0d free_id %0d names a pending entry", w, id));
      end
    end
  endtask

  // Apply the rising edge to the reference state
  task automatic update_model();
    int alloc_id[Ports];
    bit launched = launch_valid;
    int launched_slot = int'(launch_slot);

    // Sample the entry each grant takes before the edge moves free_id
    for (int p = 0; p < Ports; p++) alloc_id[p] = -1;
    for (int p = 0; p < Ports; p++) begin
      if (grant_valid[p]) begin
        int w = int'(grant_slot[p*SlotW+:SlotW]);
        if (head_writes(w)) alloc_id[p] = int'(free_id[w*IdW+:IdW]);
      end
    end

    @(posedge clk);
    #1;

    for (int k = 0; k < Rels; k++) begin
      if (rel_valid[k]) begin
        entry_valid[rel_slot[k*SlotW+:SlotW]][rel_id[k*IdW+:IdW]] = 0;
        stat_releases++;
      end
    end
    for (int k = 0; k < Sds; k++) if (src_done_valid[k]) collecting[src_done_slot[k*SlotW+:SlotW]] = 0;
    for (int w = 0; w < Warps; w++) if (ctrl_timer[w] > 1) ctrl_timer[w]--;
    if (ctrl_done_valid) ctrl_timer[ctrl_done_slot] = 0;
    if (mem_inc_valid) mem_count[mem_inc_slot]++;
    if (mem_dec_valid) mem_count[mem_dec_slot]--;

    // Take each granted head into its entry and pop it
    for (int p = 0; p < Ports; p++) begin
      if (grant_valid[p]) begin
        int w = int'(grant_slot[p*SlotW+:SlotW]);
        logic [InstrW-1:0] instr = instr_of(w);
        logic [InfoW-1:0] info = info_of(w);
        stat_grants++;
        busy_in_grant[w] = 0;
        if (p == `CEU_PORT_CTRL) begin
          ctrl_timer[w] = $urandom_range(1, CtrlDelayMax);
        end else begin
          collecting[w] = 1;
        end
        if (alloc_id[p] >= 0) begin
          int e = alloc_id[p];
          entry_valid[w][e] = 1;
          entry_pred[w][e] = !info[`CEU_INFO_DST_WR];
          entry_span[w][e] = info[`CEU_INFO_DST_WR] ? dst_span(info, 1) : 0;
          entry_index[w][e] = info[`CEU_INFO_DST_WR] ? int'(instr[`CEU_I_DST]) :
              int'(instr[`CEU_I_PREG]);
        end
        head_valid[w] = 1'b0;
      end
    end

    // Clear the slot of a launched warp
    if (launched) begin
      for (int e = 0; e < Entries; e++) entry_valid[launched_slot][e] = 0;
      collecting[launched_slot] = 0;
      ctrl_timer[launched_slot] = 0;
      mem_count[launched_slot] = 0;
      stat_launches++;
    end

    // Judge the registered ready from the heads of the cycle before the edge
    for (int w = 0; w < Warps; w++) begin
      ready_before[w] = ready_expected[w];
      ready_expected[w] = expect_ready(w) && !(launched && launched_slot == w);
    end

    // Bring up new heads after a random gap
    for (int w = 0; w < Warps; w++) begin
      if (!head_valid[w] && $urandom_range(0, 2) == 0) begin
        new_head(w);
        head_valid[w] = 1'b1;
      end
    end
  endtask

  // Pick at most one ready warp per port for the next cycle
  task automatic decide_grants();
    bit taken[Warps];
    for (int w = 0; w < Warps; w++) taken[w] = 0;
    for (int p = 0; p < Ports; p++) begin
      int candidates[$];
      decided[p] = 0;
      for (int w = 0; w < Warps; w++)
        if (ready[w] && !granted_now(w) && info_of(w) [`CEU_INFO_PORT] == p && !taken[w])
          candidates.push_back(w);
      if (candidates.size() > 0 && $urandom_range(0, 3) != 0) begin
        int w = candidates[$urandom_range(0, candidates.size() - 1)];
        decided[p] = 1;
        decided_slot[p] = w;
        taken[w] = 1;
        busy_in_grant[w] = 1;
      end
    end
  endtask

  // Reset the design and the reference in mid-traffic
  task automatic apply_reset();
    rst_n = 1'b0;
    for (int p = 0; p < Ports; p++) decided[p] = 0;
    grant_valid = '0;
    rel_valid = '0;
    src_done_valid = '0;
    ctrl_done_valid = 1'b0;
    mem_inc_valid = 1'b0;
    mem_dec_valid = 1'b0;
    launch_valid = 1'b0;
    fault_valid = '0;
    for (int w = 0; w < Warps; w++) begin
      for (int e = 0; e < Entries; e++) entry_valid[w][e] = 0;
      collecting[w] = 0;
      ctrl_timer[w] = 0;
      mem_count[w] = 0;
      busy_in_grant[w] = 0;
      ready_expected[w] = 0;
      ready_before[w] = 0;
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Wait out the unit's own reset register, which leaves reset an edge later
    @(negedge clk);
  endtask

  string seed_name;
  int unsigned seed_value;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "sb_default";
    preempt_mode = $test$plusargs("preempt");
    stop_odds = preempt_mode ? 300 : 3000;
    unstop_odds = preempt_mode ? 600 : 100;
    seed_value = 32'h811C9DC5;
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_scoreboard: seed %s (%0d)", seed_name, seed_value);

    release_odds = 2;
    reg_span = RegSpanNear;
    head_valid = '0;
    head_instr = '0;
    head_info = '0;
    warp_valid = '1;
    ctx_stop = '0;
    ctrl_hold = '0;
    ctx_state = '0;
    for (int c = 0; c < Ctxs; c++) ctx_state[c*CtxW+:CtxW] = `CEU_CTX_ENABLED;
    for (int w = 0; w < Warps; w++) begin
      warp_ctx[w*CtxW+:CtxW] = CtxW'($urandom_range(0, Ctxs - 1));
      new_head(w);
    end
    grant_slot = '0;
    rel_slot = '0;
    rel_id = '0;
    src_done_slot = '0;
    ctrl_done_slot = '0;
    mem_inc_slot = '0;
    mem_dec_slot = '0;
    launch_slot = '0;
    fault_report = '0;
    apply_reset();

    // Check the outputs out of reset
    #1;
    cycle = 0;
    check_cycle();

    for (cycle = 1; cycle <= Cycles; cycle++) begin
      if (cycle == Cycles / 2) begin
        $display("tb_ceu_scoreboard: reset in mid-traffic at cycle %0d", cycle);
        apply_reset();
        #1;
      end
      if (cycle % PhaseCycles == 1) begin
        bit slow = $urandom_range(0, 1);
        release_odds = slow ? 40 : 2;
        reg_span = slow ? RegSpanWide : RegSpanNear;
      end
      drive_cycle();
      #1;
      check_cycle();
      decide_grants();
      update_model();
      @(negedge clk);
      if (cycle % ReportEvery == 0)
        $display("tb_ceu_scoreboard: cycle %0d, %0d grants, %0d checks, %0d errors", cycle,
                 stat_grants, checks, errors);
    end

    $display("tb_ceu_scoreboard: %0d grants, %0d releases, %0d launches", stat_grants,
             stat_releases, stat_launches);
    $display("tb_ceu_scoreboard: held back by hazard %0d, full %0d, collecting %0d", stat_hazard,
             stat_full, stat_collecting);
    $display("tb_ceu_scoreboard: held back by control %0d, fence %0d, context %0d", stat_ctrl_wait,
             stat_fence_wait, stat_ctx_off);
    $display("tb_ceu_scoreboard: held back by a fault report %0d", stat_fault_off);
    $display("tb_ceu_scoreboard: held back by a stop %0d, by a control hold %0d", stat_stopped,
             stat_held);
    $display("tb_ceu_scoreboard: quiet but not idle %0d, quiet in a stopped context %0d",
             stat_quiet_not_idle, stat_stop_quiesced);
    $display("tb_ceu_scoreboard: %0d quad heads, %0d holds seen only through a quad operand",
             stat_quad_heads, stat_quad_hazard);

    // Every rule must have held a warp back at least once
    checks++;
    if (stat_hazard == 0 || stat_full == 0 || stat_collecting == 0 || stat_ctrl_wait == 0 ||
        stat_fence_wait == 0 || stat_ctx_off == 0 || stat_fault_off == 0 || stat_launches == 0 ||
        stat_quad_hazard == 0 || stat_stopped == 0 || stat_held == 0 ||
        stat_quiet_not_idle == 0 || stat_stop_quiesced == 0)
      fail("the stimulus did not reach every ready rule");

    $display("tb_ceu_scoreboard: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "scoreboard testbench failed");
    $display("tb_ceu_scoreboard: PASS");
    $finish;
  end

  // Stop a run that no longer advances
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_ceu_scoreboard: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
