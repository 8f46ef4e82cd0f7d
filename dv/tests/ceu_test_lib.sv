// Shared test helpers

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
    int break_at;
    logic [31:0] body;
    // Random 50% guards from the sign bits of the payload
    for (int p = 0; p < 3; p++)
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, p, p, 0, `CEU_CMP_LT)));
    void'(prog.add(ceu_prog::mov_imm(30, 0)));
    loop_at = prog.add(ceu_prog::ctrl(`CEU_OP_LOOP));
    body = prog.here();
    // Guards p0 to p2 only, because p3 holds the loop exit
    for (int i = 0; i < unroll; i++) begin
      void'(prog.add(ceu_prog::guarded(ceu_prog::alu(`CEU_OP_FFMA, 8 + i % 8, 4, 5, 6), i % 3, 0)));
      void'(prog.add(
          ceu_prog::guarded(ceu_prog::alu(`CEU_OP_IMAD, 16 + i % 8, 4, 5, 7), (i + 1) % 3, 0)
      ));
    end
    void'(prog.add(ceu_prog::alu_imm(`CEU_OP_IADD, 30, 30, 1)));
    void'(prog.add(ceu_prog::compare_imm(`CEU_OP_ICMP, 3, 30, iterations, `CEU_CMP_GE)));
    break_at = prog.add(ceu_prog::guarded(ceu_prog::ctrl(`CEU_OP_BREAK), 3, 0));
    prog.set_target(break_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_ENDLOOP, body)));
    prog.set_target(loop_at, prog.here());
    void'(prog.add(ceu_prog::ctrl(`CEU_OP_EXIT)));
    void'(env.load(prog));
    return prog;
  endfunction
endclass
