// Shared local memory unit test

`include "ceu_defs.vh"

module tb_ceu_lsu_slm;

  localparam int Chans = `CEU_CHANNELS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int SlmBytes = `CEU_SLM_BYTES;

  typedef struct {
    int          seq;
    logic [6:0]  itab;
    int          ctx;
    logic [1:0]  op;
    logic [2:0]  size;
    logic [3:0]  func;
    logic [15:0] exec;
    int          addr[Chans];
    logic [31:0] data0[Chans];
    logic [31:0] data1[Chans];
    bit          drain_seen;
  } instr_t;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [`CEU_LI_W-1:0] in_bus;
  logic [Ctxs*2-1:0] ctx_state;
  logic [Ctxs*17-1:0] cfg_slm_base;
  logic [Ctxs*17-1:0] cfg_slm_limit;
  logic [Ctxs-1:0] slm_zero_req;
  logic [Ctxs-1:0] slm_zero_busy;
  logic piece_valid;
  logic piece_ready;
  logic [`CEU_LP_W-1:0] piece_bus;
  logic [Ctxs-1:0] ctx_busy;

  int base[Ctxs] = '{0, 8192, 16384, 32768};
  int limit[Ctxs] = '{8192, 16384, 20480, 65536};
  byte unsigned mem[SlmBytes];
  instr_t sent[$];
  instr_t current;
  bit current_open = 0;
  bit current_killed;
  logic [15:0] current_left;
  logic [31:0] expect_lo[Chans];
  logic [31:0] expect_hi[Chans];
  int passed = 0;
  int failed = 0;
  int seq = 0;
  int completed = 0;
  int killed = 0;
  int pieces = 0;
  int ready_percent = 70;
  int seed;
  bit stop_traffic = 0;

  int cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  // Follow the unit's own register of rst_n, whose logic leaves reset one
  // edge after rst_n rises
  logic unit_rst_n = 1'b0;

  always @(posedge clk) unit_rst_n <= rst_n;

  ceu_lsu_slm u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_bus       (in_bus),
      .ctx_state    (ctx_state),
      .cfg_slm_base (cfg_slm_base),
      .cfg_slm_limit(cfg_slm_limit),
      .slm_zero_req (slm_zero_req),
      .slm_zero_busy(slm_zero_busy),
      .piece_valid  (piece_valid),
      .piece_ready  (piece_ready),
      .piece_bus    (piece_bus),
      .ctx_busy     (ctx_busy)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $error("tb_ceu_lsu_slm: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  function automatic logic [31:0] read_word(int addr);
    return {mem[addr+3], mem[addr+2], mem[addr+1], mem[addr]};
  endfunction

  task automatic write_word(int addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) mem[addr+i] = value[8*i+:8];
  endtask

  function automatic real to_real(logic [31:0] bits);
    logic [10:0] exponent;
    if (bits[30:0] == 31'd0) return bits[31] ? -0.0 : 0.0;
    exponent = 11'(bits[30:23]) + 11'd896;
    return $bitstoreal({bits[31], exponent, bits[22:0], 29'd0});
  endfunction

  // Values in the test's FP set are normal, zero or special, and their sums
  // stay exact in FP32
  function automatic logic [31:0] to_float(real value);
    logic [63:0] bits = $realtobits(value);
    if (bits[62:0] == 63'd0) return {bits[63], 31'd0};
    return {bits[63], 8'(bits[62:52] - 11'd896), bits[51:29]};
  endfunction

  function automatic bit is_nan(logic [31:0] x);
    return (x[30:23] == 8'hFF) && (x[22:0] != 0);
  endfunction

  function automatic bit is_inf(logic [31:0] x);
    return (x[30:23] == 8'hFF) && (x[22:0] == 0);
  endfunction

  function automatic bit float_below(logic [31:0] a, logic [31:0] b);
    if (a[30:0] == 0 && b[30:0] == 0) return a[31] && !b[31];
    return to_real(a) < to_real(b);
  endfunction

  function automatic logic [31:0] atom_model(logic [3:0] func, logic [31:0] old, logic [31:0] a,
                                             logic [31:0] b);
    case (func)
      `CEU_ATOM_ADD:  return old + a;
      `CEU_ATOM_MIN:  return ($signed(old) < $signed(a)) ? old : a;
      `CEU_ATOM_MAX:  return ($signed(old) > $signed(a)) ? old : a;
      `CEU_ATOM_MINU: return (old < a) ? old : a;
      `CEU_ATOM_MAXU: return (old > a) ? old : a;
      `CEU_ATOM_AND:  return old & a;
      `CEU_ATOM_OR:   return old | a;
      `CEU_ATOM_XOR:  return old ^ a;
      `CEU_ATOM_XCHG: return a;
      `CEU_ATOM_CAS:  return (old == a) ? b : old;
      `CEU_ATOM_FADD: begin
        if (is_nan(old) || is_nan(a)) return 32'h7FC0_0000;
        if (is_inf(old) && is_inf(a)) return (old[31] == a[31]) ? old : 32'h7FC0_0000;
        if (is_inf(old)) return old;
        if (is_inf(a)) return a;
        if (old[30:0] == 0 && a[30:0] == 0) return {old[31] & a[31], 31'd0};
        return to_float(to_real(old) + to_real(a));
      end
      default: begin
        if (is_nan(old) && is_nan(a)) return 32'h7FC0_0000;
        if (is_nan(old)) return a;
        if (is_nan(a)) return old;
        if (func == `CEU_ATOM_FMIN) return float_below(a, old) ? a : old;
        return float_below(old, a) ? a : old;
      end
    endcase
  endfunction

  // Apply one instruction to the model in channel order
  task automatic apply(input instr_t ins);
    logic [31:0] word;
    logic [31:0] value;
    int a;
    for (int c = 0; c < Chans; c++) begin
      expect_lo[c] = 32'd0;
      expect_hi[c] = 32'd0;
    end
    for (int c = 0; c < Chans; c++) begin
      if (!ins.exec[c]) continue;
      a = ins.addr[c];
      word = read_word(a & ~3);
      case (ins.op)
        `CEU_MOP_LD: begin
          case (ins.size)
            `CEU_SIZE_U8:  expect_lo[c] = {24'd0, mem[a]};
            `CEU_SIZE_S8:  expect_lo[c] = {{24{mem[a][7]}}, mem[a]};
            `CEU_SIZE_U16: expect_lo[c] = {16'd0, mem[a+1], mem[a]};
            `CEU_SIZE_S16: expect_lo[c] = {{16{mem[a+1][7]}}, mem[a+1], mem[a]};
            `CEU_SIZE_B32: expect_lo[c] = word;
            default: begin
              expect_lo[c] = word;
              expect_hi[c] = read_word(a + 4);
            end
          endcase
        end
        `CEU_MOP_ST: begin
          case (ins.size)
            `CEU_SIZE_U8, `CEU_SIZE_S8: mem[a] = ins.data0[c][7:0];
            `CEU_SIZE_U16, `CEU_SIZE_S16: begin
              mem[a]   = ins.data0[c][7:0];
              mem[a+1] = ins.data0[c][15:8];
            end
            `CEU_SIZE_B32: write_word(a, ins.data0[c]);
            default: begin
              write_word(a, ins.data0[c]);
              write_word(a + 4, ins.data1[c]);
            end
          endcase
        end
        default: begin
          value = atom_model(ins.func, word, ins.data0[c], ins.data1[c]);
          expect_lo[c] = word;
          write_word(a, value);
        end
      endcase
    end
  endtask

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------

  logic [31:0] fp_values[14] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h4020_0000,
      32'hC020_0000,
      32'h42C8_0000,
      32'hC2C8_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7FC0_0000,
      32'h7F80_0001,
      32'h4480_0000,
      32'hC400_0000
  };

  function automatic logic [31:0] random_data(bit float_form);
    if (float_form) return fp_values[$urandom_range(0, 13)];
    case ($urandom_range(
        0, 5
    ))
      0: return 32'd0;
      1: return 32'hFFFF_FFFF;
      2: return 32'h8000_0000;
      3: return 32'($urandom_range(0, 7));
      default: return $urandom();
    endcase
  endfunction

  // Addresses crowd a few rows and banks so that channels collide; FP
  // atomics keep to the first two rows of the window, which nothing else
  // writes, so that their sums stay exact
  // Draw random instructions until one has the given operation and a channel
  function automatic instr_t random_of(int ctx, logic [1:0] op);
    instr_t ins;
    do ins = random_instr(ctx); while (ins.op != op || ins.exec == 16'h0000);
    return ins;
  endfunction

  function automatic instr_t random_instr(int ctx, bit atomic_add = 0);
    instr_t ins;
    int rows = (limit[ctx] - base[ctx]) / 128;
    int row_pick[3];
    int bank_span;
    int bytes;
    bit fp;
    ins.seq  = seq;
    ins.itab = 7'(seq);
    seq++;
    ins.ctx = ctx;
    ins.drain_seen = 0;
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: ins.op = `CEU_MOP_LD;
      4, 5, 6: ins.op = `CEU_MOP_ST;
      default: ins.op = `CEU_MOP_ATOM;
    endcase
    if (atomic_add) ins.op = `CEU_MOP_ATOM;
    ins.size = (ins.op == `CEU_MOP_ATOM) ? `CEU_SIZE_B32 : 3'($urandom_range(0, 5));
    ins.func = atomic_add ? `CEU_ATOM_ADD : 4'($urandom_range(0, 12));
    fp = (ins.op == `CEU_MOP_ATOM) && (ins.func >= `CEU_ATOM_FADD);
    case ($urandom_range(
        0, 7
    ))
      0: ins.exec = 16'hFFFF;
      1: ins.exec = 16'h8000 >> $urandom_range(0, 15);
      2: ins.exec = 16'h0000;
      default: ins.exec = 16'($urandom());
    endcase
    bytes = 1 << (ins.size >> 1);
    for (int r = 0; r < 3; r++) begin
      if (fp) row_pick[r] = $urandom_range(0, 1);
      else if (ins.op == `CEU_MOP_LD) row_pick[r] = $urandom_range(0, rows - 1);
      else row_pick[r] = $urandom_range(2, rows - 1);
    end
    bank_span = ($urandom_range(0, 1) == 0) ? 4 : 32;
    for (int c = 0; c < Chans; c++) begin
      int bank = $urandom_range(0, bank_span - 1);
      int offset = $urandom_range(0, 3) & ~(bytes - 1);
      if (ins.size == `CEU_SIZE_B64) begin
        bank   = bank & ~1;
        offset = 0;
      end
      ins.addr[c]  = base[ctx] + 128 * row_pick[$urandom_range(0, 2)] + 4 * bank + offset;
      ins.data0[c] = random_data(fp);
      ins.data1[c] = random_data(0);
    end
    return ins;
  endfunction

  function automatic logic [`CEU_LI_W-1:0] encode(instr_t ins);
    logic [`CEU_LI_W-1:0] bus = '0;
    bus[`CEU_LI_ITAB] = ins.itab;
    bus[`CEU_LI_CTX] = 2'(ins.ctx);
    bus[`CEU_LI_SLOT] = 4'($urandom());
    bus[`CEU_LI_OP] = ins.op;
    bus[`CEU_LI_SIZE] = ins.size;
    bus[`CEU_LI_FUNC] = ins.func;
    bus[`CEU_LI_SPACE] = 1'b1;
    bus[`CEU_LI_EXEC] = ins.exec;
    for (int c = 0; c < Chans; c++) begin
      bus[64+32*c+:32]   = 32'(ins.addr[c]);
      bus[576+32*c+:32]  = ins.data0[c];
      bus[1088+32*c+:32] = ins.data1[c];
    end
    return bus;
  endfunction

  // Offer one instruction and wait until it is taken
  task automatic send(input instr_t ins);
    in_bus   <= encode(ins);
    in_valid <= 1'b1;
    sent.push_back(ins);
    do @(posedge clk); while (!(in_ready && unit_rst_n));
    in_valid <= 1'b0;
    in_bus   <= 'x;
  endtask

  task automatic traffic(input int count, input int ctx_mask);
    int ctx;
    for (int n = 0; n < count && !stop_traffic; n++) begin
      do ctx = $urandom_range(0, Ctxs - 1); while (!ctx_mask[ctx]);
      send(random_instr(ctx));
      repeat ($urandom_range(0, 2) == 0 ? $urandom_range(1, 3) : 0) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------
  // Piece monitor
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    piece_ready <= unit_rst_n && ($urandom_range(0, 99) < ready_percent);
  end

  // Note which outstanding instructions saw their context draining
  always @(posedge clk) begin
    for (int n = 0; n < sent.size(); n++) begin
      if (ctx_state[2*sent[n].ctx+:2] == `CEU_CTX_DRAINING) sent[n].drain_seen = 1;
    end
    if (current_open && ctx_state[2*current.ctx+:2] == `CEU_CTX_DRAINING) current.drain_seen = 1;
  end

  always @(posedge clk) begin
    logic [15:0] mask;
    if (unit_rst_n && piece_valid && piece_ready) begin
      pieces++;
      mask = piece_bus[`CEU_LP_MASK];
      if (!current_open) begin
        if (sent.size() == 0) begin
          check(0, "piece with no instruction outstanding");
        end else begin
          current = sent.pop_front();
          current_open = 1;
          current_left = current.exec;
          current_killed = piece_bus[`CEU_LP_ERR];
          if (current_killed) begin
            check(current.drain_seen, $sformatf(
                  "kill piece for seq %0d outside a drain", current.seq));
            check(current.op == `CEU_MOP_LD, $sformatf(
                  "kill piece for seq %0d, a store or atomic, which must make its accesses", current.seq));
            killed++;
          end else begin
            apply(current);
          end
        end
      end
      if (current_open) begin
        check(piece_bus[`CEU_LP_ITAB] == current.itab, $sformatf(
              "piece itab %0d, expected %0d (seq %0d)",
              piece_bus[`CEU_LP_ITAB],
              current.itab,
              current.seq
              ));
        check(piece_bus[`CEU_LP_RAW] == 1'b0, "RAW set on an SLM piece");
        check((mask & ~current_left) == 16'd0, $sformatf(
              "seq %0d: channels %04h served twice or not executing",
              current.seq,
              mask & ~current_left
              ));
        if (current_killed) begin
          check(
              piece_bus[`CEU_LP_ERR] && piece_bus[`CEU_LP_CODE] == `CEU_FAULT_KILL &&
                    mask == current.exec,
              $sformatf("seq %0d: bad kill piece", current.seq));
        end else begin
          check(!piece_bus[`CEU_LP_ERR], $sformatf("seq %0d: ERR after service began", current.seq
                ));
          for (int c = 0; c < Chans; c++) begin
            if (mask[c] && current.op != `CEU_MOP_ST) begin
              check(piece_bus[256+32*c+:32] === expect_lo[c], $sformatf(
                    "seq %0d op %0d size %0d func %0d ch %0d addr %05h: got %08h, expected %08h",
                    current.seq,
                    current.op,
                    current.size,
                    current.func,
                    c,
                    current.addr[c],
                    piece_bus[256+32*c+:32],
                    expect_lo[c]
                    ));
              if (current.size == `CEU_SIZE_B64) begin
                check(piece_bus[768+32*c+:32] === expect_hi[c], $sformatf(
                      "seq %0d ch %0d high word: got %08h, expected %08h",
                      current.seq,
                      c,
                      piece_bus[768+32*c+:32],
                      expect_hi[c]
                      ));
              end
            end
          end
        end
        current_left = current_left & ~mask;
        if (current_left == 16'd0) begin
          current_open = 0;
          completed++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------

  task automatic wait_idle(input int limit_cycles);
    int n = 0;
    while ((sent.size() != 0 || current_open || ctx_busy != 0) && n < limit_cycles) begin
      @(posedge clk);
      n++;
    end
    check(n < limit_cycles, "unit did not drain");
    check(ctx_busy == 0, "ctx_busy high with nothing outstanding");
  endtask

  // Zero the contexts in the mask and check the busy flags
  task automatic zero(input logic [Ctxs-1:0] which);
    int n = 0;
    @(posedge clk);
    slm_zero_req <= which;
    @(posedge clk);
    slm_zero_req <= '0;
    @(posedge clk);
    check((slm_zero_busy & which) == which, "zero busy not high the cycle after the request");
    for (int ctx = 0; ctx < Ctxs; ctx++) begin
      if (which[ctx]) for (int a = base[ctx]; a < limit[ctx]; a++) mem[a] = 8'd0;
    end
    while ((slm_zero_busy & which) != 0 && n < 2000) begin
      @(posedge clk);
      n++;
    end
    check(n < 2000, "zeroing did not finish");
  endtask

  task automatic set_state(input int ctx, input logic [1:0] state);
    ctx_state[2*ctx+:2] <= state;
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    repeat (3) @(posedge clk);
    check(!piece_valid, "piece offered in reset");
    sent.delete();
    current_open = 0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "tb_ceu_lsu_slm: +SEED missing");
    void'($urandom(seed));
    for (int ctx = 0; ctx < Ctxs; ctx++) begin
      cfg_slm_base[17*ctx+:17]  = 17'(base[ctx]);
      cfg_slm_limit[17*ctx+:17] = 17'(limit[ctx]);
    end
    ctx_state = {Ctxs{`CEU_CTX_ENABLED}};
    slm_zero_req = '0;
    in_valid = 1'b0;
    in_bus = 'x;
    do_reset();

    // Zero every window at once, then random traffic
    $display("tb_ceu_lsu_slm: zeroing all windows");
    zero(4'b1111);
    $display("tb_ceu_lsu_slm: random traffic, pieces taken 70%% of cycles");
    traffic(1500, 4'b1111);
    wait_idle(20000);

    // Full piece rate
    ready_percent = 100;
    $display("tb_ceu_lsu_slm: random traffic, pieces always taken");
    traffic(500, 4'b1111);
    wait_idle(20000);
    ready_percent = 40;

    // Kill: a draining context's loads end in one kill piece each, and its
    // stores and atomics still apply, between atomics of another context on
    // the same banks
    $display("tb_ceu_lsu_slm: draining context beside another context's atomics");
    set_state(1, `CEU_CTX_DRAINING);
    for (int n = 0; n < 100; n++) begin
      send(random_instr((n % 2) ? 1 : 0, (n % 2) == 0));
    end
    wait_idle(20000);
    set_state(1, `CEU_CTX_ENABLED);

    // Sixteen atomics on one word go one channel per cycle
    $display("tb_ceu_lsu_slm: sixteen atomics on one word");
    ready_percent = 100;
    for (int n = 0; n < 8; n++) begin
      instr_t ins;
      int start_cycle;
      ins = random_instr(0, 1);
      ins.func = 4'(n);
      ins.exec = 16'hFFFF;
      for (int c = 1; c < Chans; c++) ins.addr[c] = ins.addr[0];
      send(ins);
      start_cycle = cycle;
      wait_idle(1000);
      check(cycle - start_cycle <= 24, $sformatf(
            "sixteen-channel atomic took %0d cycles", cycle - start_cycle));
    end
    ready_percent = 40;

    // An instruction in progress when its context starts draining finishes.
    // Of the two behind it, the load is killed and the store applies.
    $display("tb_ceu_lsu_slm: drain during a sixteen-pass atomic");
    begin
      instr_t ins;
      int killed_before;
      ins = random_instr(1, 1);
      killed_before = killed;
      ins.exec = 16'hFFFF;
      for (int c = 1; c < Chans; c++) ins.addr[c] = ins.addr[0];
      send(ins);
      repeat (6) @(posedge clk);
      set_state(1, `CEU_CTX_DRAINING);
      send(random_of(1, `CEU_MOP_LD));
      send(random_of(1, `CEU_MOP_ST));
      wait_idle(20000);
      check(killed == killed_before + 1, $sformatf(
            "%0d instructions killed behind the one in progress, expected 1", killed - killed_before
            ));
      set_state(1, `CEU_CTX_ENABLED);
    end

    // A load whose first piece has left when its context starts draining
    // makes every access and ends with no kill piece
    $display("tb_ceu_lsu_slm: drain during a sixteen-pass load");
    begin
      instr_t ins;
      int killed_before;
      int pieces_before;
      ins = random_of(1, `CEU_MOP_LD);
      ins.size = `CEU_SIZE_B32;
      ins.exec = 16'hFFFF;
      for (int c = 0; c < Chans; c++) ins.addr[c] = base[1] + 128 * c + 4 * 5;
      killed_before = killed;
      pieces_before = pieces;
      send(ins);
      while (pieces == pieces_before) @(posedge clk);
      set_state(1, `CEU_CTX_DRAINING);
      wait_idle(20000);
      check(killed == killed_before, "a load in progress was killed");
      set_state(1, `CEU_CTX_ENABLED);
    end

    // Kill in mid traffic: a load either ends normally or with one kill
    // piece before its first pass, and stores and atomics always apply
    $display("tb_ceu_lsu_slm: drain in mid traffic");
    fork
      traffic(400, 4'b0011);
      begin
        repeat (300) @(posedge clk);
        set_state(1, `CEU_CTX_DRAINING);
        repeat (200) @(posedge clk);
        set_state(1, `CEU_CTX_ENABLED);
      end
    join
    wait_idle(20000);

    // Zeroing one window while the others run; the model is kept by reading
    // only after the zeroing has ended
    $display("tb_ceu_lsu_slm: zeroing context 2 in mid traffic");
    fork
      traffic(300, 4'b1011);
      begin
        repeat (50) @(posedge clk);
        zero(4'b0100);
      end
    join
    wait_idle(20000);
    traffic(200, 4'b0100);
    wait_idle(20000);

    // Reset in mid traffic, then an instruction in the first cycle after it
    $display("tb_ceu_lsu_slm: reset in mid traffic");
    fork
      traffic(300, 4'b1111);
      begin
        repeat (400) @(posedge clk);
        stop_traffic = 1;
      end
    join
    do_reset();
    stop_traffic = 0;
    begin
      instr_t ins;
      ins = random_instr(0);
      ins.op = `CEU_MOP_ST;
      in_bus   <= encode(ins);
      in_valid <= 1'b1;
      sent.push_back(ins);
      @(posedge clk);
      check(in_ready, "instruction not taken in the first cycle after reset");
      while (!in_ready) @(posedge clk);
      in_valid <= 1'b0;
    end
    wait_idle(20000);
    zero(4'b1111);
    traffic(300, 4'b1111);
    wait_idle(20000);

    $display("tb_ceu_lsu_slm: %0d instructions completed, %0d killed, %0d pieces", completed,
             killed, pieces);
    check(completed > 3000, "too few instructions completed");
    check(killed > 20, "too few kill pieces");
    $display("tb_ceu_lsu_slm: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #5ms;
    $display("tb_ceu_lsu_slm: time limit reached");
    $display("tb_ceu_lsu_slm: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ceu_lsu_slm: time out");
  end

endmodule
