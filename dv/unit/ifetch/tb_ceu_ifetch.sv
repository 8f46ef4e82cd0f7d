// Fetch and decode testbench

`include "ceu_defs.vh"

module tb;

  localparam int Warps = `CEU_WARPS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int CtxW = `CEU_CTX_W;
  localparam int SlotW = `CEU_SLOT_W;
  localparam int PcW = `CEU_PC_W;
  localparam int InstrW = `CEU_INSTR_W;
  localparam int InfoW = `CEU_INFO_W;
  localparam int Ports = `CEU_PORTS;
  localparam int IdW = `CEU_IF_ID_W;
  localparam int BeatW = `CEU_IF_DATA_W;
  localparam int RegionBytes = 4096;
  localparam int CtrlDelayMax = 18;
  localparam int LatencyMin = 6;
  localparam int LatencyMax = 40;
  localparam int ReportEvery = 10000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Fetch ports
  logic arvalid;
  logic arready;
  logic [IdW-1:0] arid;
  logic [`CEU_AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic [`CEU_AXI_USER_W-1:0] aruser;
  logic rvalid;
  logic rready;
  logic [IdW-1:0] rid;
  logic [BeatW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic launch_valid;
  logic [SlotW-1:0] launch_slot;
  logic [PcW-1:0] launch_pc;
  logic redirect_valid;
  logic [SlotW-1:0] redirect_slot;
  logic [PcW-1:0] redirect_pc;
  logic free_valid;
  logic [SlotW-1:0] free_slot;
  logic [Warps-1:0] warp_valid;
  logic [Warps*CtxW-1:0] warp_ctx;
  logic [Ctxs*2-1:0] ctx_state;
  logic [Warps*2-1:0] ibuf_count;
  logic fetch_valid;
  logic [SlotW-1:0] fetch_slot;
  logic [PcW-1:0] fetch_pc;
  logic [2*InstrW-1:0] fetch_instr;
  logic fetch_second;
  logic fetch_error;
  logic [Ctxs-1:0] inval_req;
  logic [Ctxs-1:0] inval_busy;
  logic [Ctxs-1:0] ctx_busy;
  logic [Ctxs-1:0] ctx_stop;
  logic [Ctxs-1:0] fetch_busy;
  logic [Warps*PcW-1:0] warp_pc;

  // Decode ports
  logic [Warps-1:0] head_valid;
  logic [Warps*InstrW-1:0] head_instr;
  logic [Warps*PcW-1:0] head_pc;
  logic [Warps*InfoW-1:0] head_info;
  logic [Warps*`CEU_SEQ_W-1:0] head_seq;
  logic [Ports-1:0] grant_valid;
  logic [Ports*SlotW-1:0] grant_slot;

  ceu_ifetch u_ifetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .m_axi_ifetch_arvalid(arvalid),
      .m_axi_ifetch_arready(arready),
      .m_axi_ifetch_arid   (arid),
      .m_axi_ifetch_araddr (araddr),
      .m_axi_ifetch_arlen  (arlen),
      .m_axi_ifetch_arsize (arsize),
      .m_axi_ifetch_arburst(arburst),
      .m_axi_ifetch_arlock (arlock),
      .m_axi_ifetch_arcache(arcache),
      .m_axi_ifetch_arprot (arprot),
      .m_axi_ifetch_arqos  (arqos),
      .m_axi_ifetch_aruser (aruser),
      .m_axi_ifetch_rvalid (rvalid),
      .m_axi_ifetch_rready (rready),
      .m_axi_ifetch_rid    (rid),
      .m_axi_ifetch_rdata  (rdata),
      .m_axi_ifetch_rresp  (rresp),
      .m_axi_ifetch_rlast  (rlast),
      .launch_valid        (launch_valid),
      .launch_slot         (launch_slot),
      .launch_pc           (launch_pc),
      .redirect_valid      (redirect_valid),
      .redirect_slot       (redirect_slot),
      .redirect_pc         (redirect_pc),
      .free_valid          (free_valid),
      .free_slot           (free_slot),
      .warp_valid          (warp_valid),
      .warp_ctx            (warp_ctx),
      .ctx_state           (ctx_state),
      .ibuf_count          (ibuf_count),
      .fetch_valid         (fetch_valid),
      .fetch_slot          (fetch_slot),
      .fetch_pc            (fetch_pc),
      .fetch_instr         (fetch_instr),
      .fetch_second        (fetch_second),
      .fetch_error         (fetch_error),
      .inval_req           (inval_req),
      .inval_busy          (inval_busy),
      .ctx_busy            (ctx_busy),
      .ctx_stop            (ctx_stop),
      .fetch_busy          (fetch_busy),
      .warp_pc             (warp_pc)
  );

  ceu_decode u_decode (
      .clk         (clk),
      .rst_n       (rst_n),
      .fetch_valid (fetch_valid),
      .fetch_slot  (fetch_slot),
      .fetch_pc    (fetch_pc),
      .fetch_instr (fetch_instr),
      .fetch_second(fetch_second),
      .fetch_error (fetch_error),
      .launch_valid(launch_valid),
      .launch_slot (launch_slot),
      .free_valid  (free_valid),
      .free_slot   (free_slot),
      .ibuf_count  (ibuf_count),
      .head_valid  (head_valid),
      .head_instr  (head_instr),
      .head_pc     (head_pc),
      .head_info   (head_info),
      .head_seq    (head_seq),
      .grant_valid (grant_valid),
      .grant_slot  (grant_slot)
  );

  // ---------------------------------------------------------------------------
  // Instruction memory: a fixed function of the address and the seed
  // ---------------------------------------------------------------------------
  int unsigned seed_value;
  int error_odds;

  function automatic logic [InstrW-1:0] instr_at(logic [PcW-1:0] pc);
    logic [31:0] h = (pc[PcW-1:4] ^ seed_value) * 32'h9E37_79B1;
    logic [InstrW-1:0] instr;
    h = h ^ (h >> 15);
    instr = {h * 32'h85EB_CA6B, h * 32'hC2B2_AE35, h, pc};
    instr[`CEU_I_RSVD0] = 2'b00;
    case (h[31:28])
      4'd0, 4'd1: instr[`CEU_I_OP] = `CEU_OP_JMP;
      4'd2: instr[`CEU_I_OP] = `CEU_OP_NOP;
      4'd3: instr[`CEU_I_OP] = `CEU_OP_IF;
      4'd4, 4'd5, 4'd6, 4'd7: instr[`CEU_I_OP] = `CEU_OP_IADD;
      default: instr[`CEU_I_OP] = `CEU_OP_FADD;
    endcase
    return instr;
  endfunction

  // A line reads back with an error now and then, the same way every time
  function automatic bit line_error(logic [PcW-1:0] addr);
    logic [31:0] h = (addr[PcW-1:6] ^ ~seed_value) * 32'h2545_F491;
    return error_odds > 0 && (h >> 20) % error_odds == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Read slave with random latency and address stalls
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [IdW-1:0] id;
    logic [PcW-1:0] addr;
    int due;
  } burst_t;

  burst_t bursts[$];
  int beat;
  int cycle;

  task automatic drive_axi();
    arready = $urandom_range(0, 3) != 0;
    rvalid  = 1'b0;
    rlast   = 1'b0;
    if (bursts.size() > 0 && bursts[0].due <= cycle) begin
      logic [PcW-1:0] addr = bursts[0].addr + PcW'(16 * beat);
      rvalid = 1'b1;
      rid = bursts[0].id;
      rdata = instr_at(addr);
      rresp = line_error(bursts[0].addr) ? 2'b10 : 2'b00;
      rlast = beat == 3;
    end
  endtask

  task automatic sample_axi();
    if (arvalid && arready)
      bursts.push_back('{arid, araddr, cycle + $urandom_range(LatencyMin, LatencyMax)});
    if (rvalid && rready) begin
      if (rlast) begin
        void'(bursts.pop_front());
        beat = 0;
      end else beat++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Warps: a program-order model, grants and control completions
  // ---------------------------------------------------------------------------
  logic [PcW-1:0] exp_pc[Warps];
  bit live[Warps];
  bit ctrl_open[Warps];
  int ctrl_timer[Warps];
  logic [PcW-1:0] ctrl_target[Warps];
  bit ctrl_fault[Warps];
  bit granted_last[Warps];
  int stop_age[Ctxs];
  bit quiesced[Ctxs];

  int errors;
  int checks;
  int grants;
  int ctrl_grants;
  int fetch_faults;
  int launches;
  int stops;
  int quiesce_checks;
  int resumes_at_head;
  int resumes_at_pc;
  int busy_stops;

  function automatic void fail(string msg);
    errors++;
    $error("tb_ceu_ifetch: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic logic [PcW-1:0] region(int w);
    return 32'h0010_0000 + PcW'(w % 6) * RegionBytes;
  endfunction

  function automatic logic [CtxW-1:0] ctx_of(int w);
    return warp_ctx[w*CtxW+:CtxW];
  endfunction

  function automatic logic [PcW-1:0] head_pc_of(int w);
    return head_pc[w*PcW+:PcW];
  endfunction

  function automatic logic [InfoW-1:0] info_of(int w);
    return head_info[w*InfoW+:InfoW];
  endfunction

  // Drive one cycle of the warp inputs
  task automatic drive_warps();
    bit touched  [Warps];
    bit port_used[Ports];
    launch_valid = 1'b0;
    redirect_valid = 1'b0;
    free_valid = 1'b0;
    grant_valid = '0;
    inval_req = '0;
    for (int w = 0; w < Warps; w++) touched[w] = 0;
    for (int p = 0; p < Ports; p++) port_used[p] = 0;

    // Complete one control instruction, as SIMT control does
    begin
      int start = $urandom_range(0, Warps - 1);
      for (int i = 0; i < Warps; i++) begin
        int w = (start + i) % Warps;
        if (ctrl_open[w] && ctrl_timer[w] == 0 && !redirect_valid && !free_valid) begin
          ctrl_open[w] = 0;
          touched[w]   = 1;
          if (ctrl_fault[w]) begin
            // A faulting instruction ends its warp
            free_valid = 1'b1;
            free_slot = SlotW'(w);
            warp_valid[w] = 1'b0;
            live[w] = 0;
          end else begin
            redirect_valid = 1'b1;
            redirect_slot = SlotW'(w);
            redirect_pc = ctrl_target[w];
            exp_pc[w] = ctrl_target[w];
          end
        end
      end
    end

    // Grant heads in program order, none of a stopped context
    for (int w = 0; w < Warps; w++) begin
      int port;
      if (!live[w] || !head_valid[w] || touched[w] || granted_last[w] || ctrl_open[w]) continue;
      if (ctx_stop[ctx_of(w)] || $urandom_range(0, 2) != 0) continue;
      port = int'(info_of(w) [`CEU_INFO_PORT]);
      if (port_used[port]) continue;
      port_used[port] = 1;
      grant_valid[port] = 1'b1;
      grant_slot[port*SlotW+:SlotW] = SlotW'(w);
      touched[w] = 1;
      grants++;
      checks++;
      if (head_pc_of(w) !== exp_pc[w])
        fail($sformatf("warp %0d head pc %h, expected %h", w, head_pc_of(w), exp_pc[w]));
      if (info_of(w) [`CEU_INFO_FETCH_ERR]) begin
        checks++;
        if (!line_error(head_pc_of(w)))
          fail($sformatf("warp %0d fetch error at %h, a good line", w, head_pc_of(w)));
        fetch_faults++;
      end else begin
        checks++;
        if (head_instr[w*InstrW+:InstrW] !== instr_at(head_pc_of(w)))
          fail($sformatf("warp %0d wrong instruction at %h", w, head_pc_of(w)));
      end
      if (port == `CEU_PORT_CTRL) begin
        ctrl_open[w] = 1;
        ctrl_timer[w] = $urandom_range(1, CtrlDelayMax);
        ctrl_fault[w] = info_of(w) [`CEU_INFO_FETCH_ERR] || info_of(w) [`CEU_INFO_ILLEGAL];
        ctrl_target[w] = $urandom_range(0, 1) ? exp_pc[w] + 32'd16 :
            region(w) + PcW'(16 * $urandom_range(0, RegionBytes / 16 - 1));
        ctrl_grants++;
      end else begin
        exp_pc[w] = exp_pc[w] + 32'd16;
      end
    end

    // Free a warp with nothing in flight now and then
    if (!free_valid && $urandom_range(0, 199) == 0) begin
      int w = $urandom_range(0, Warps - 1);
      if (live[w] && !touched[w] && !ctrl_open[w] && !ctx_stop[ctx_of(w)]) begin
        free_valid = 1'b1;
        free_slot = SlotW'(w);
        warp_valid[w] = 1'b0;
        live[w] = 0;
        touched[w] = 1;
      end
    end

    // Launch a free slot
    for (int w = 0; w < Warps; w++) begin
      if (!live[w] && !touched[w] && !launch_valid && $urandom_range(0, 3) == 0) begin
        logic [CtxW-1:0] ctx = CtxW'($urandom_range(0, Ctxs - 1));
        if (ctx_stop[ctx]) continue;
        launch_valid = 1'b1;
        launch_slot = SlotW'(w);
        launch_pc = region(w) + PcW'(16 * $urandom_range(0, RegionBytes / 16 - 1));
        warp_valid[w] = 1'b1;
        warp_ctx[w*CtxW+:CtxW] = ctx;
        live[w] = 1;
        exp_pc[w] = launch_pc;
        launches++;
      end
    end

    // Stop and restart contexts, and invalidate one now and then
    for (int c = 0; c < Ctxs; c++) begin
      if (!ctx_stop[c] && $urandom_range(0, 799) == 0) begin
        ctx_stop[c] = 1'b1;
        stop_age[c] = 0;
        quiesced[c] = 0;
        stops++;
        if (fetch_busy[c]) busy_stops++;
      end else if (ctx_stop[c] && quiesced[c] && $urandom_range(0, 39) == 0) begin
        ctx_stop[c] = 1'b0;
      end
    end
    if ($urandom_range(0, 1499) == 0) inval_req[$urandom_range(0, Ctxs-1)] = 1'b1;

    for (int w = 0; w < Warps; w++) begin
      granted_last[w] = 0;
      for (int p = 0; p < Ports; p++)
      if (grant_valid[p] && grant_slot[p*SlotW+:SlotW] == w) granted_last[w] = 1;
    end
  endtask

  // Check a stopped context once it is quiescent
  // The warp's next instruction is at the head of its buffer, or at its next
  // fetch address when the buffer is empty.
  bit busy_last[Ctxs];

  task automatic check_stops();
    for (int c = 0; c < Ctxs; c++) begin
      bit open = 0;
      if (!ctx_stop[c]) begin
        busy_last[c] = fetch_busy[c];
        continue;
      end
      stop_age[c]++;
      for (int w = 0; w < Warps; w++) if (live[w] && ctx_of(w) == c && ctrl_open[w]) open = 1;

      // Nothing of a quiescent context is fetched while it stays stopped
      if (quiesced[c]) begin
        for (int w = 0; w < Warps; w++) begin
          if (fetch_valid && fetch_slot == w && ctx_of(w) == c)
            fail($sformatf("warp %0d of quiescent context %0d fetched", w, c));
        end
        checks++;
        if (fetch_busy[c]) fail($sformatf("context %0d busy again while stopped", c));
      end else if (stop_age[c] > 2 && !open && !fetch_busy[c] && !busy_last[c]) begin
        quiesced[c] = 1;
        for (int w = 0; w < Warps; w++) begin
          logic [PcW-1:0] resume;
          if (!live[w] || ctx_of(w) != c) continue;
          if (head_valid[w]) begin
            resume = head_pc_of(w);
            resumes_at_head++;
          end else begin
            resume = warp_pc[w*PcW+:PcW];
            resumes_at_pc++;
          end
          checks++;
          quiesce_checks++;
          if (resume !== exp_pc[w])
            fail($sformatf(
                 "warp %0d of stopped context %0d resumes at %h (head %b), next unissued %h",
                 w,
                 c,
                 resume,
                 head_valid[w],
                 exp_pc[w]
                 ));
        end
      end
      if (stop_age[c] > 400 && !quiesced[c]) fail($sformatf("context %0d never quiesced", c));
      busy_last[c] = fetch_busy[c];
    end
  endtask

  task automatic advance_timers();
    for (int w = 0; w < Warps; w++) if (ctrl_open[w] && ctrl_timer[w] > 0) ctrl_timer[w]--;
  endtask

  task automatic clear_state();
    bursts.delete();
    beat = 0;
    launch_valid = 1'b0;
    redirect_valid = 1'b0;
    free_valid = 1'b0;
    grant_valid = '0;
    inval_req = '0;
    rvalid = 1'b0;
    rlast = 1'b0;
    arready = 1'b0;
    warp_valid = '0;
    ctx_stop = '0;
    for (int w = 0; w < Warps; w++) begin
      live[w] = 0;
      ctrl_open[w] = 0;
      ctrl_timer[w] = 0;
      granted_last[w] = 0;
    end
    for (int c = 0; c < Ctxs; c++) begin
      quiesced[c]  = 0;
      busy_last[c] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  string seed_name;
  int cycles;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "ifetch_default";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    seed_value = 32'h811C9DC5;
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    error_odds = 40;
    $display("tb_ceu_ifetch: seed %s (%0d), %0d cycles", seed_name, seed_value, cycles);

    ctx_state = '0;
    for (int c = 0; c < Ctxs; c++) ctx_state[c*2+:2] = `CEU_CTX_ENABLED;
    warp_ctx = '0;
    launch_slot = '0;
    launch_pc = '0;
    redirect_slot = '0;
    redirect_pc = '0;
    free_slot = '0;
    grant_slot = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    clear_state();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    @(negedge clk);

    for (cycle = 0; cycle < cycles; cycle++) begin
      // Reset in the middle of traffic, with the fabric
      if (cycle == cycles / 2) begin
        rst_n = 1'b0;
        clear_state();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        @(negedge clk);
        $display("tb_ceu_ifetch: reset in mid-traffic at cycle %0d", cycle);
      end
      check_stops();
      drive_axi();
      drive_warps();
      #1;
      sample_axi();
      @(posedge clk);
      advance_timers();
      @(negedge clk);
      if (cycle % ReportEvery == 0)
        $display(
            "tb_ceu_ifetch: cycle %0d: %0d grants, %0d stops, %0d resume checks, %0d errors",
            cycle,
            grants,
            stops,
            quiesce_checks,
            errors
        );
    end

    $display("tb_ceu_ifetch: %0d launches, %0d grants, %0d control, %0d fetch errors", launches,
             grants, ctrl_grants, fetch_faults);
    $display(
        "tb_ceu_ifetch: %0d stops (%0d with a fetch under way), %0d resume PCs from the head, %0d from warp_pc",
        stops, busy_stops, resumes_at_head, resumes_at_pc);
    checks++;
    if (grants < 5000 || stops < 40 || busy_stops < 10 || resumes_at_head < 50 ||
        resumes_at_pc < 50 || fetch_faults < 5)
      fail("the stimulus did not reach every case");
    $display("tb_ceu_ifetch: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "ifetch testbench failed");
    $display("tb_ceu_ifetch: PASS");
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "tb_ceu_ifetch: watchdog expired");
  end

endmodule
