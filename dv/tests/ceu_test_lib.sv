// Shared test helpers

// Sampler and render-target agents of the G variant
class ceu_msg_agents;
  static ceu_sampler_model sampler;
  static ceu_rt_mon rt;

  static function void attach(virtual ceu_stream_if req_vif, virtual ceu_stream_if rsp_vif,
                              virtual ceu_stream_if rt_vif, virtual ceu_ctl_if ctl_vif);
    sampler = new(req_vif, rsp_vif, ctl_vif);
    rt = new(rt_vif, ctl_vif);
  endfunction
endclass

class ceu_test_lib;

  static function string mode_name(logic [1:0] mode);
    case (mode)
      `CEU_MODE_OFF: return "OFF";
      `CEU_MODE_BCC: return "BCC";
      default: return "SCC";
    endcase
  endfunction

  // Reset, start the agents and enable the contexts
  static task setup(ceu_env env, int contexts, int weights[4] = '{1, 1, 1, 1}, int quota_warps = 16,
                    int quota_blocks = 256);
    env.reset();
    env.start();
    for (int c = 0; c < contexts; c++)
      env.apb.enable_context(c, quota_warps, quota_blocks, weights[c]);
  endtask

  static task set_mode(ceu_env env, logic [1:0] mode);
    env.apb.set_mode(mode);
    env.scoreboard.mode = mode;
    $display("[%0d] compaction mode %s", ceu_obs::cycle, mode_name(mode));
  endtask

  static function logic [31:0] float_bits(real value);
    return ceu_fp::from_real(value);
  endfunction

  // Operand values that exercise the FP datapaths: ordinary, tiny, huge and special
  static function logic [31:0] interesting_value();
    int pick = ceu_rand::range(0, 99);
    logic [31:0] bits = ceu_rand::next();
    if (pick < 50) return {bits[31], 8'(ceu_rand::range(110, 144)), bits[22:0]};
    if (pick < 60) return {bits[31], 8'd0, bits[22:0]};
    if (pick < 65) return {bits[31], 8'(ceu_rand::range(1, 3)), bits[22:0]};
    if (pick < 70) return {bits[31], 8'(ceu_rand::range(250, 254)), bits[22:0]};
    if (pick < 75) return {bits[31], 8'hFF, (pick == 70) ? 23'd0 : bits[22:0]};
    if (pick < 80) return {bits[31], 31'd0};
    if (pick < 90) return {{16{bits[31]}}, bits[15:0]};
    return bits;
  endfunction

  static function ceu_warp_packet arith_packet(ceu_env env, int ctx, logic [31:0] pc,
                                               logic [15:0] mask, int blocks, int payload_regs);
    ceu_warp_packet p = env.packet(ctx, pc, mask, blocks, payload_regs);
    foreach (p.payload[j, c]) p.payload[j][c] = interesting_value();
    return p;
  endfunction

  static int sfu_percent = 8;

  static function bit takes_immediate(logic [7:0] op);
    if (ceu_warp_model::is_fp64(op) || ceu_warp_model::is_sfu(op)) return 0;
    case (op)
      `CEU_OP_S2R, `CEU_OP_I2F, `CEU_OP_U2F, `CEU_OP_F2I, `CEU_OP_F2U, `CEU_OP_H2F: return 0;
      default: return 1;
    endcase
  endfunction

  // The instruction set leaves modifiers on integer and FP16 conversion sources open
  static function bit takes_modifiers(logic [7:0] op);
    if (op[7:5] != `CEU_CLASS_FPU) return 0;
    case (op)
      `CEU_OP_I2F, `CEU_OP_U2F, `CEU_OP_H2F: return 0;
      default: return 1;
    endcase
  endfunction

  static function logic [127:0] random_arith(bit variant_c, int regs);
    logic [7:0] fp_ops[$] = '{
        `CEU_OP_FADD,
        `CEU_OP_FMUL,
        `CEU_OP_FFMA,
        `CEU_OP_FMIN,
        `CEU_OP_FMAX,
        `CEU_OP_FCMP,
        `CEU_OP_HADD2,
        `CEU_OP_HMUL2,
        `CEU_OP_HFMA2,
        `CEU_OP_HMIN2,
        `CEU_OP_HMAX2,
        `CEU_OP_I2F,
        `CEU_OP_U2F,
        `CEU_OP_F2I,
        `CEU_OP_F2U,
        `CEU_OP_F2H2,
        (`CEU_OP_H2F)
    };
    logic [7:0] int_ops[$] = '{
        `CEU_OP_IADD,
        `CEU_OP_ISUB,
        `CEU_OP_IMUL,
        `CEU_OP_IMULHI,
        `CEU_OP_IMAD,
        `CEU_OP_AND,
        `CEU_OP_OR,
        `CEU_OP_XOR,
        `CEU_OP_SHL,
        `CEU_OP_SHR,
        `CEU_OP_SAR,
        `CEU_OP_IMIN,
        `CEU_OP_IMAX,
        `CEU_OP_ICMP,
        `CEU_OP_SEL,
        `CEU_OP_MOV,
        (`CEU_OP_S2R)
    };
    logic [7:0] sfu_ops[$] = '{
        `CEU_OP_RCP,
        `CEU_OP_RSQ,
        `CEU_OP_LG2,
        `CEU_OP_EX2,
        `CEU_OP_SIN,
        (`CEU_OP_COS)
    };
    logic [7:0] fp64_ops[$] = '{
        `CEU_OP_DFMA,
        `CEU_OP_DADD,
        `CEU_OP_DMUL,
        `CEU_OP_F2D,
        (`CEU_OP_D2F)
    };
    logic [127:0] word;
    logic [7:0] op;
    int pick = ceu_rand::range(0, 99);
    if (pick < 45) op = fp_ops[ceu_rand::range(0, fp_ops.size()-1)];
    else if (pick < 85) op = int_ops[ceu_rand::range(0, int_ops.size()-1)];
    else if (pick < 85 + sfu_percent) op = sfu_ops[ceu_rand::range(0, sfu_ops.size()-1)];
    else if (variant_c) op = fp64_ops[ceu_rand::range(0, fp64_ops.size()-1)];
    else op = int_ops[ceu_rand::range(0, int_ops.size()-1)];

    word = ceu_prog::alu(
        op,
        ceu_rand::range(
            0, regs - 1
        ),
        ceu_rand::range(
            0, regs - 1
        ),
        ceu_rand::range(
            0, regs - 1
        ),
        ceu_rand::range(
            0, regs - 1
        ),
        ceu_rand::range(
            0, 15) & 4'b1000
    );
    case (op)
      `CEU_OP_FCMP, `CEU_OP_ICMP: begin
        word[`CEU_I_FUNC] = {
          (op == `CEU_OP_ICMP) ? ceu_rand::range(0, 1) : 0, 3'(ceu_rand::range(0, 5))
        };
        word[`CEU_I_PREG] = ceu_rand::range(0, 3);
      end
      `CEU_OP_SEL: begin
        word[`CEU_I_PREG] = ceu_rand::range(0, 3);
        word[`CEU_I_PNEG] = ceu_rand::range(0, 1);
      end
      `CEU_OP_S2R: word[`CEU_I_FUNC] = ceu_rand::range(0, 2);
      `CEU_OP_H2F: word[`CEU_I_FUNC] = ceu_rand::range(0, 1);
      default: ;
    endcase

    // Register pairs are even
    if (ceu_warp_model::is_fp64(op)) begin
      word[8] = 0;
      if (op != `CEU_OP_F2D) word[16] = 0;
      word[24] = 0;
      word[32] = 0;
    end

    // Immediate source 1 on two-source operations
    if (takes_immediate(op) && ceu_rand::percent(20)) begin
      word[`CEU_I_IMMEN] = 1;
      word[`CEU_I_IMM]   = (op[7:5] == `CEU_CLASS_FPU) ? interesting_value() : ceu_rand::next();
    end

    // Source modifiers on floating-point sources only
    if (takes_modifiers(op) && ceu_rand::percent(30))
      word = ceu_prog::modifiers(word, 3'(ceu_rand::range(0, 7)), 3'(ceu_rand::range(0, 7)));

    // Random guards
    if (ceu_rand::percent(40))
      word = ceu_prog::guarded(word, ceu_rand::range(0, 3), ceu_rand::range(0, 1));
    return word;
  endfunction

  // Clear the pass count in r30 and open a loop whose body starts at the next instruction
  static function void open_counted_loop(ceu_prog prog, output int loop_at,
                                         output logic [31:0] body);
    void'(prog.add(ceu_prog::mov_imm(30, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    body = prog.here();
  endfunction

  // Count the pass in r30 and break out through p3 after the last, then close the loop, end the
  // program and load it
  static function void close_counted_loop(ceu_env env, ceu_prog prog, int loop_at,
                                          logic [31:0] body, int iterations);
    int break_at;
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 30, 30, 1)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 3, 30, iterations, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 3, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
  endfunction

  static function ceu_prog arith_program(ceu_env env, int length, int regs);
    ceu_prog prog = env.new_program();
    // Seed the predicates from the payload
    for (int p = 0; p < 4; p++)
    void'(prog.add(ceu_prog::compare(`CEU_OP_ICMP, p, p, p + 4, `CEU_CMP_LT)));
    repeat (length) void'(prog.add(random_arith(env.variant_c, regs)));
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction

  // ------------------------------------------------------------------
  // benchmark: pipe busy with 16 warps of independent FFMA and IMAD
  // ------------------------------------------------------------------
  static function ceu_prog busy_program(ceu_env env, int unroll, int iterations);
    ceu_prog prog = env.new_program();
    int loop_at;
    logic [31:0] body;
    // Random 50% guards from the sign bits of the payload
    for (int p = 0; p < 3; p++)
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, p, p, 0, `CEU_CMP_LT)));
    open_counted_loop(prog, loop_at, body);
    // Guards p0 to p2 only, because p3 holds the loop exit
    for (int i = 0; i < unroll; i++) begin
      void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FFMA, 8 + i % 8, 4, 5, 6), i % 3, 0)));
      void'(prog.add(
          ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IMAD, 16 + i % 8, 4, 5, 7), (i + 1) % 3, 0)
      ));
    end
    close_counted_loop(env, prog, loop_at, body, iterations);
    return prog;
  endfunction

  // ------------------------------------------------------------------
  // Reset in mid-traffic, and a transfer on every input port as it ends
  // ------------------------------------------------------------------

  // How the APB transfer meets the end of reset
  typedef enum int {
    APB_WRITE_AT_RELEASE = 0,
    APB_READ_AT_RELEASE  = 1,
    APB_WRITE_IN_RESET   = 2
  } reset_apb_e;

  static function bit apb_is_write(reset_apb_e apb);
    return apb != APB_READ_AT_RELEASE;
  endfunction

  // Assert rst_n for the given number of cycles. Cycle 0 still runs, so the senders go on until
  // its end, and from cycle 1 every agent reset with the block is quiet. For APB_WRITE_IN_RESET
  // a write is set up in the last cycle with rst_n low, which needs two such cycles.
  static task enter_reset(ceu_env env, process senders[$], int low_cycles, reset_apb_e apb);
    if (apb == APB_WRITE_IN_RESET && low_cycles < 2) low_cycles = 2;
    $display("[%0d] rst_n low for %0d cycles", ceu_obs::cycle, low_cycles);
    env.ctl_vif.rst_n <= 0;
    @(posedge env.ctl_vif.clk);
    foreach (senders[i])
    if (senders[i] != null && senders[i].status() != process::FINISHED) senders[i].kill();
    env.dispatch.idle();
    env.apb.idle();
    for (int cycle = 1; cycle < low_cycles; cycle++) begin
      if (apb == APB_WRITE_IN_RESET && cycle == low_cycles - 1) apb_setup(env, apb);
      @(posedge env.ctl_vif.clk);
    end
  endtask

  static function void apb_setup(ceu_env env, reset_apb_e apb);
    env.apb_vif.psel <= 1;
    env.apb_vif.penable <= 0;
    env.apb_vif.pwrite <= apb_is_write(apb);
    env.apb_vif.paddr <= apb_is_write(apb) ? `CEU_REG_IRQ_ENABLE : `CEU_REG_ID;
    env.apb_vif.pwdata <= 32'h0000_01FF;
    env.apb_vif.pstrb <= apb_is_write(apb) ? 4'hF : 4'h0;
    env.apb_vif.pprot <= 0;
  endfunction

  // Count the edges, from the first cycle with rst_n high, up to the one that takes a transfer
  static int taken[3];
  static string taken_names[3] = '{"dispatch header", "APB transfer", "sampler response beat"};

  // Release rst_n with a transfer offered in the first cycle with rst_n high: a header, an APB
  // transfer, and on G a sampler response with a tag not outstanding. A fabric reset with the
  // block offers nothing on the AXI response channels in that cycle, and a response there with
  // nothing outstanding breaks the protocol that the data master's checker holds the fabric to.
  static task leave_reset(ceu_env env, string test, ceu_warp_packet late, reset_apb_e apb);
    localparam int LIMIT = 200;
    logic [31:0] rdata;
    logic [255:0] stray;
    bit slverr;
    bit message_ports = !env.variant_c;
    virtual ceu_stream_if rsp_vif = ceu_msg_agents::sampler.rsp_vif;
    foreach (taken[i]) taken[i] = 0;
    env.scoreboard.expect_packet(late);

    // Offer every transfer in the first cycle with rst_n high, or the access phase of the write
    // set up in reset
    env.ctl_vif.rst_n <= 1;
    env.dispatch_vif.tvalid <= 1;
    env.dispatch_vif.tdata <= {128'd0, late.header()};
    env.dispatch_vif.tlast <= late.beats() == 0;
    if (apb == APB_WRITE_IN_RESET) env.apb_vif.penable <= 1;
    else apb_setup(env, apb);
    if (message_ports) begin
      stray = 256'(8'(ceu_rand::range(0, 255)));
      rsp_vif.tvalid <= 1;
      rsp_vif.tdata  <= stray;
      rsp_vif.tlast  <= 1;
    end

    // Wait for each handshake, and take each offer back once it is done
    fork
      begin
        int edges = 0;
        do begin
          @(posedge env.ctl_vif.clk);
          edges++;
        end while (!(env.dispatch_vif.tvalid && env.dispatch_vif.tready) && edges < LIMIT);
        if (env.dispatch_vif.tvalid && env.dispatch_vif.tready) taken[0] = edges;
        env.dispatch.idle();
        if (taken[0] > 0 && late.beats() > 0) env.dispatch.send(late, 1);
      end
      begin
        int edges = 0;
        do begin
          @(posedge env.ctl_vif.clk);
          edges++;
          env.apb_vif.penable <= 1;
        end while (!(env.apb_vif.penable && env.apb_vif.pready) && edges < LIMIT);
        if (env.apb_vif.penable && env.apb_vif.pready) taken[1] = edges;
        rdata  = env.apb_vif.prdata;
        slverr = env.apb_vif.pslverr;
        env.apb.idle();
      end
      begin
        int edges = 0;
        if (message_ports) begin
          // The sampler agent drops a response it was sending at the edge that ends a
          // one-cycle reset, possibly after the offer above, so make the offer again
          @(negedge env.ctl_vif.clk);
          rsp_vif.tvalid <= 1;
          rsp_vif.tdata  <= stray;
          rsp_vif.tlast  <= 1;
          do begin
            @(posedge env.ctl_vif.clk);
            edges++;
          end while (!(rsp_vif.tvalid && rsp_vif.tready) && edges < LIMIT);
          if (rsp_vif.tvalid && rsp_vif.tready) taken[2] = edges;
          rsp_vif.tvalid <= 0;
          rsp_vif.tlast  <= 0;
        end
      end
    join
    $display(
        "[%0d] %s: offered in the first cycle after reset, taken at edge: header %0d, APB %0d, sampler response %0d",
        ceu_obs::cycle, test, taken[0], taken[1], taken[2]);

    // The logic leaves reset at the end of the first cycle with rst_n high, so nothing is taken
    // before the second edge. The APB transfer meets reset, so it ends in the first cycle out
    // of reset, refused, because APB has no wait states outside reset.
    foreach (taken[i]) begin
      if (i == 2 && !message_ports) continue;
      ceu_obs::check(taken[i] != 0, $sformatf(
                     "%s: %s offered in the first cycle after reset never taken", test,
                     taken_names[i]));
      ceu_obs::check(taken[i] == 0 || taken[i] >= 2, $sformatf(
                     "%s: %s offered in the first cycle after reset taken at its end", test,
                     taken_names[i]));
    end
    ceu_obs::check(taken[1] == 2, $sformatf(
                   "%s: APB transfer that met reset ended at edge %0d, expected 2", test, taken[1]));
    ceu_obs::check(slverr && rdata == 0, $sformatf(
                   "%s: APB %s that met reset ended with PSLVERR %0d and PRDATA %h, expected 1 and zero",
                   test, apb_is_write(apb) ? "write" : "read", slverr, rdata));
  endtask

  // Registers after the first-cycle transfers: the APB write had no effect, the header was
  // dropped for its DISABLED context with no fault, and on G the stray sampler response counted
  // one message error
  static task check_after_reset(ceu_env env, string test, ceu_warp_packet late);
    logic [31:0] value;
    env.apb.read(`CEU_REG_ID, value);
    ceu_obs::check(value == (env.variant_c ? 32'h4345_5543 : 32'h4345_5547), $sformatf(
                   "%s: ID %h after reset", test, value));
    env.apb.read(`CEU_REG_CTX_STATE, value);
    ceu_obs::check(value == 0, $sformatf("%s: context states %h after reset", test, value));
    env.apb.read(`CEU_REG_MODE, value);
    ceu_obs::check(value[1:0] == `CEU_MODE_SCC, $sformatf("%s: MODE %h after reset", test, value));
    env.apb.read(`CEU_REG_IRQ_ENABLE, value);
    ceu_obs::check(value == 0, $sformatf(
                   "%s: IRQ_ENABLE %h after a write set up in the first cycle after reset", test,
                   value));
    for (int c = 0; c < 4; c++) begin
      env.apb.read(ceu_apb_driver::ctx_reg(c, `CEU_REG_C_DROPPED), value);
      ceu_obs::check(value == (c == late.ctx), $sformatf(
                     "%s: context %0d dropped count %0d after reset", test, c, value));
      env.apb.read(ceu_apb_driver::ctx_reg(c, `CEU_REG_C_FCAUSE), value);
      ceu_obs::check(!value[31], $sformatf("%s: context %0d fault record %h after reset", test, c,
                                           value));
    end
    env.apb.read(`CEU_REG_MSG_ERRORS, value);
    ceu_obs::check(value == !env.variant_c, $sformatf(
                   "%s: MSG_ERRORS %0d after a stray sampler response", test, value));
    env.apb.read(`CEU_REG_IRQ_STATUS, value);
    ceu_obs::check(value == (env.variant_c ? 0 : 1 << `CEU_IRQ_MSG_ERROR), $sformatf(
                   "%s: IRQ_STATUS %h after reset", test, value));
    if (!env.variant_c) env.apb.write(`CEU_REG_IRQ_STATUS, 1 << `CEU_IRQ_MSG_ERROR);
    ceu_obs::check(ceu_reset_obs::headroom_checks > 0 && ceu_reset_obs::cycles_checked > 0,
                   $sformatf("%s: the port reset checker saw no reset", test));
  endtask
endclass
