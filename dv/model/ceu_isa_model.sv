// Instruction-level warp model

// Predicted retire event of one instruction
typedef struct {
  int unsigned seq;
  logic [31:0] pc;
  logic [7:0] op;
  logic [15:0] exec;
  bit dst_wr;
  bit dst_pair;
  logic [7:0] dst;
  logic [15:0] wmask;
  logic [31:0] data[16];
  logic [31:0] data_hi[16];
  bit pred_wr;
  logic [1:0] preg;
  logic [15:0] pmask;
  bit is_ctrl;
  logic [15:0] active;
  logic [31:0] next_pc;
  int unsigned depth;
  bit fault;
  logic [7:0] code;
  bit ends;
  bit sfu;
  logic [31:0] sfu_src[16];
  logic [1:0] port_class;
  // Memory instructions: each channel's address (SLM: base plus offset) and sources
  bit mem;
  bit mem_space;
  logic [2:0] mem_size;
  logic [3:0] mem_func;
  logic [31:0] mem_addr[16];
  logic [31:0] mem_src1[16];
  logic [31:0] mem_src1_hi[16];
  logic [31:0] mem_src2[16];
  logic [31:0] fault_addr;
} ceu_expect_t;

typedef struct {
  bit is_loop;
  bit in_else;
  logic [15:0] entry;
  logic [15:0] other;
} ceu_frame_t;

class ceu_warp_model;

  int unsigned slot;
  int unsigned ctx;
  int unsigned blocks;
  bit variant_c;
  bit lsu_built;
  bit msg_built;
  logic [15:0] tag;
  logic [31:0] regs[256][16];
  logic [15:0] preds[4];
  logic [15:0] active;
  ceu_frame_t stack[$];
  logic [31:0] pc;
  int unsigned seq;
  bit ended;
  bit faulted;

  // Shared memory reference, the warp's name in it and its program position
  ceu_mem_ref mem;
  int warp_id;
  longint position;

  function new(int unsigned slot, int unsigned ctx, int unsigned blocks, logic [31:0] pc,
               logic [15:0] mask, bit variant_c);
    this.slot = slot;
    this.ctx = ctx;
    this.blocks = blocks;
    this.pc = pc;
    this.active = mask;
    this.variant_c = variant_c;
    this.lsu_built = 0;
    this.msg_built = 0;
    foreach (regs[r, c]) regs[r][c] = 32'd0;
    foreach (preds[p]) preds[p] = 16'd0;
    seq = 0;
    ended = 0;
    faulted = 0;
    warp_id = 0;
    position = 0;
  endfunction

  function void load_payload(int unsigned reg_index, int unsigned channel, logic [31:0] value);
    if (reg_index < 8 * blocks && reg_index < 256) regs[reg_index][channel] = value;
  endfunction

  // Port class of an opcode: 0 FPU, 1 INT, 2 LSU, 3 CTRL
  static function logic [1:0] port_of(logic [7:0] op);
    case (op[7:5])
      `CEU_CLASS_FPU: return `CEU_PORT_FPU;
      `CEU_CLASS_INT: return `CEU_PORT_INT;
      `CEU_CLASS_LSU: return `CEU_PORT_LSU;
      default: return `CEU_PORT_CTRL;
    endcase
  endfunction

  static function bit is_fp64(logic [7:0] op);
    return op inside {`CEU_OP_DFMA, `CEU_OP_DADD, `CEU_OP_DMUL, `CEU_OP_F2D, `CEU_OP_D2F};
  endfunction

  static function bit is_sfu(logic [7:0] op);
    return op inside {`CEU_OP_RCP, `CEU_OP_RSQ, `CEU_OP_LG2, `CEU_OP_EX2, `CEU_OP_SIN, `CEU_OP_COS};
  endfunction

  static function bit is_listed(logic [7:0] op);
    return op inside {[8'h00 : 8'h05], [8'h08 : 8'h0C], [8'h10 : 8'h15], [8'h18 : 8'h1A],
                      8'h1C, 8'h1D, [8'h20 : 8'h30], [8'h38 : 8'h3D], [8'h40 : 8'h42],
                      [8'h60 : 8'h6B], 8'h80, 8'h81};
  endfunction

  function bit illegal(logic [127:0] instr);
    logic [7:0] op = instr[`CEU_I_OP];
    logic [3:0] func = instr[`CEU_I_FUNC];
    if (!is_listed(op)) return 1;
    if (instr[`CEU_I_RSVD0] != 0) return 1;
    if (is_fp64(op) && !variant_c) return 1;
    if (op[7:5] == `CEU_CLASS_MSG && variant_c) return 1;
    if (is_fp64(op) && instr[`CEU_I_IMMEN]) return 1;
    if (op inside {`CEU_OP_DFMA, `CEU_OP_DADD, `CEU_OP_DMUL}) begin
      if (instr[16] || instr[24] || instr[8]) return 1;
      if (op == `CEU_OP_DFMA && instr[32]) return 1;
    end
    if (op == `CEU_OP_F2D && instr[8]) return 1;
    if (op == `CEU_OP_D2F && instr[16]) return 1;
    if (op inside {`CEU_OP_LD, `CEU_OP_ST} && instr[`CEU_I_SIZE] > 5) return 1;
    if (op == `CEU_OP_ATOM && (instr[`CEU_I_SIZE] != `CEU_SIZE_B32 || func > 12)) return 1;
    if (op == `CEU_OP_LD && instr[`CEU_I_SIZE] == `CEU_SIZE_B64 && instr[8]) return 1;
    if (op == `CEU_OP_ST && instr[`CEU_I_SIZE] == `CEU_SIZE_B64 && instr[24]) return 1;
    if (op inside {`CEU_OP_FCMP, `CEU_OP_ICMP} && func[2:0] > 5) return 1;
    if (op == `CEU_OP_S2R && func > 2) return 1;
    if (op[7:5] == `CEU_CLASS_CTRL && instr[`CEU_I_GEN] &&
        !(op inside {`CEU_OP_IF, `CEU_OP_BREAK, `CEU_OP_CONT, `CEU_OP_EXIT}))
      return 1;
    // imm is the offset or index of a memory or message instruction, so imm_en is illegal there
    if (op[7:5] inside {`CEU_CLASS_LSU, `CEU_CLASS_MSG} && instr[`CEU_I_IMMEN]) return 1;
    // Four-register operands of the message instructions start at a multiple of 4
    if (op == `CEU_OP_SAMPLE && instr[9:8] != 2'b00) return 1;
    if (op == `CEU_OP_RTWRITE && instr[17:16] != 2'b00) return 1;
    // A model run without the memory or sampler side predicts these operations as illegal;
    // the scoreboard sets lsu_built for every test, and the message tests set msg_built
    if (op[7:5] == `CEU_CLASS_LSU && !lsu_built) return 1;
    if (op[7:5] == `CEU_CLASS_MSG && !msg_built) return 1;
    return 0;
  endfunction

  // Registers read and written, each with its pair flag
  function void operands(logic [127:0] instr, output int reads[$], output int writes[$]);
    logic [7:0] op = instr[`CEU_I_OP];
    int src0 = instr[`CEU_I_SRC0];
    int src1 = instr[`CEU_I_SRC1];
    int src2 = instr[`CEU_I_SRC2];
    int dst = instr[`CEU_I_DST];
    bit imm = instr[`CEU_I_IMMEN];
    reads  = {};
    writes = {};
    case (op)
      `CEU_OP_FFMA, `CEU_OP_HFMA2, `CEU_OP_IMAD: begin
        reads.push_back(src0);
        if (!imm) reads.push_back(src1);
        reads.push_back(src2);
        writes.push_back(dst);
      end
      `CEU_OP_FCMP, `CEU_OP_ICMP: begin
        reads.push_back(src0);
        if (!imm) reads.push_back(src1);
      end
      `CEU_OP_I2F, `CEU_OP_U2F, `CEU_OP_F2I, `CEU_OP_F2U, `CEU_OP_H2F, `CEU_OP_RCP,
          `CEU_OP_RSQ, `CEU_OP_LG2, `CEU_OP_EX2, `CEU_OP_SIN, `CEU_OP_COS: begin
        reads.push_back(src0);
        writes.push_back(dst);
      end
      `CEU_OP_MOV: begin
        if (!imm) reads.push_back(src0);
        writes.push_back(dst);
      end
      `CEU_OP_S2R: writes.push_back(dst);
      `CEU_OP_DFMA: begin
        reads  = '{src0, src0 + 1, src1, src1 + 1, src2, src2 + 1};
        writes = '{dst, dst + 1};
      end
      `CEU_OP_DADD, `CEU_OP_DMUL: begin
        reads  = '{src0, src0 + 1, src1, src1 + 1};
        writes = '{dst, dst + 1};
      end
      `CEU_OP_F2D: begin
        reads  = '{src0};
        writes = '{dst, dst + 1};
      end
      `CEU_OP_D2F: begin
        reads  = '{src0, src0 + 1};
        writes = '{dst};
      end
      `CEU_OP_LD, `CEU_OP_ST, `CEU_OP_ATOM: memory_operands(instr, reads, writes);
      default: begin
        if (op[7:5] inside {`CEU_CLASS_FPU, `CEU_CLASS_INT}) begin
          reads.push_back(src0);
          if (!imm) reads.push_back(src1);
          writes.push_back(dst);
        end
      end
    endcase
  endfunction

  function logic [15:0] any_frame_mask();
    logic [15:0] mask = 0;
    foreach (stack[i]) mask |= stack[i].entry | stack[i].other;
    return mask;
  endfunction

  function int innermost_loop();
    for (int i = stack.size() - 1; i >= 0; i--) if (stack[i].is_loop) return i;
    return -1;
  endfunction

  // Source value of one channel with the immediate applied
  function logic [31:0] source(logic [127:0] instr, int index, int channel);
    case (index)
      0: return regs[instr[`CEU_I_SRC0]][channel];
      1: return instr[`CEU_I_IMMEN] ? instr[`CEU_I_IMM] : regs[instr[`CEU_I_SRC1]][channel];
      default: return regs[instr[`CEU_I_SRC2]][channel];
    endcase
  endfunction

  static function bit abs_bit(logic [127:0] instr, int index);
    logic [2:0] bits = instr[`CEU_I_ABS];
    return bits[index];
  endfunction

  static function bit neg_bit(logic [127:0] instr, int index);
    logic [2:0] bits = instr[`CEU_I_NEG];
    return bits[index];
  endfunction

  function logic [31:0] fp32_source(logic [127:0] instr, int index, int channel);
    return ceu_fp::modify(CEU_FMT_S, 64'(source(instr, index, channel)), abs_bit(instr, index),
                          neg_bit(instr, index));
  endfunction

  function logic [31:0] half2_source(logic [127:0] instr, int index, int channel);
    return ceu_fp::modify_half2(source(instr, index, channel), abs_bit(instr, index),
                                neg_bit(instr, index));
  endfunction

  function logic [63:0] fp64_source(logic [127:0] instr, int index, int channel);
    int base;
    case (index)
      0: base = instr[`CEU_I_SRC0];
      1: base = instr[`CEU_I_SRC1];
      default: base = instr[`CEU_I_SRC2];
    endcase
    return ceu_fp::modify(
        CEU_FMT_D,
        {
          regs[base+1][channel], regs[base][channel]
        },
        abs_bit(
            instr, index
        ),
        neg_bit(
            instr, index)
    );
  endfunction

  // One channel of an ALU operation: result low and high words
  function void alu(logic [127:0] instr, int channel, output logic [31:0] low,
                    output logic [31:0] high, output bit condition);
    logic [7:0] op = instr[`CEU_I_OP];
    logic [3:0] func = instr[`CEU_I_FUNC];
    bit unsigned_form = func[`CEU_FUNC_UNSIGNED];
    logic [31:0] a = source(instr, 0, channel);
    logic [31:0] b = source(instr, 1, channel);
    logic [31:0] c = source(instr, 2, channel);
    logic [63:0] wide;
    logic [63:0] result64;
    high = 0;
    low = 0;
    condition = 0;
    case (op)
      `CEU_OP_FADD:
      low = ceu_fp::add(CEU_FMT_S, fp32_source(instr, 0, channel), fp32_source(instr, 1, channel));
      `CEU_OP_FMUL:
      low = ceu_fp::mul(CEU_FMT_S, fp32_source(instr, 0, channel), fp32_source(instr, 1, channel));
      `CEU_OP_FFMA:
      low = ceu_fp::fma(
          CEU_FMT_S,
          fp32_source(
              instr, 0, channel
          ),
          fp32_source(
              instr, 1, channel
          ),
          fp32_source(
              instr, 2, channel)
      );
      `CEU_OP_FMIN:
      low = ceu_fp::min_max(CEU_FMT_S, fp32_source(instr, 0, channel),
                            fp32_source(instr, 1, channel), 1'b0);
      `CEU_OP_FMAX:
      low = ceu_fp::min_max(CEU_FMT_S, fp32_source(instr, 0, channel),
                            fp32_source(instr, 1, channel), 1'b1);
      `CEU_OP_FCMP:
      condition = ceu_fp::compare(fp32_source(instr, 0, channel), fp32_source(instr, 1, channel),
                                  func[2:0]);
      `CEU_OP_HADD2, `CEU_OP_HMUL2, `CEU_OP_HFMA2, `CEU_OP_HMIN2, `CEU_OP_HMAX2: begin
        logic [31:0] x = half2_source(instr, 0, channel);
        logic [31:0] y = half2_source(instr, 1, channel);
        logic [31:0] z = half2_source(instr, 2, channel);
        for (int half = 0; half < 2; half++) begin
          logic [63:0] hx = 64'(x[16*half+:16]);
          logic [63:0] hy = 64'(y[16*half+:16]);
          logic [63:0] hz = 64'(z[16*half+:16]);
          logic [63:0] r;
          case (op)
            `CEU_OP_HADD2: r = ceu_fp::add(CEU_FMT_H, hx, hy);
            `CEU_OP_HMUL2: r = ceu_fp::mul(CEU_FMT_H, hx, hy);
            `CEU_OP_HFMA2: r = ceu_fp::fma(CEU_FMT_H, hx, hy, hz);
            `CEU_OP_HMIN2: r = ceu_fp::min_max(CEU_FMT_H, hx, hy, 1'b0);
            default: r = ceu_fp::min_max(CEU_FMT_H, hx, hy, 1'b1);
          endcase
          low[16*half+:16] = r[15:0];
        end
      end
      `CEU_OP_I2F: low = ceu_fp::int_to_float(a, 1'b1);
      `CEU_OP_U2F: low = ceu_fp::int_to_float(a, 1'b0);
      `CEU_OP_F2I: low = ceu_fp::float_to_int(fp32_source(instr, 0, channel), 1'b1);
      `CEU_OP_F2U: low = ceu_fp::float_to_int(fp32_source(instr, 0, channel), 1'b0);
      `CEU_OP_F2H2: begin
        logic [63:0] lo16 = ceu_fp::convert(
            CEU_FMT_S, CEU_FMT_H, 64'(fp32_source(instr, 0, channel))
        );
        logic [63:0] hi16 = ceu_fp::convert(
            CEU_FMT_S, CEU_FMT_H, 64'(fp32_source(instr, 1, channel))
        );
        low = {hi16[15:0], lo16[15:0]};
      end
      `CEU_OP_H2F: begin
        logic [31:0] x = half2_source(instr, 0, channel);
        low = ceu_fp::convert(CEU_FMT_H, CEU_FMT_S, 64'(func[0] ? x[31:16] : x[15:0]));
      end
      `CEU_OP_DFMA: begin
        result64 = ceu_fp::fma(
            CEU_FMT_D,
            fp64_source(
                instr, 0, channel
            ),
            fp64_source(
                instr, 1, channel
            ),
            fp64_source(
                instr, 2, channel)
        );
        {high, low} = result64;
      end
      `CEU_OP_DADD: begin
        result64 =
            ceu_fp::add(CEU_FMT_D, fp64_source(instr, 0, channel), fp64_source(instr, 1, channel));
        {high, low} = result64;
      end
      `CEU_OP_DMUL: begin
        result64 =
            ceu_fp::mul(CEU_FMT_D, fp64_source(instr, 0, channel), fp64_source(instr, 1, channel));
        {high, low} = result64;
      end
      `CEU_OP_F2D: begin
        result64 = ceu_fp::convert(CEU_FMT_S, CEU_FMT_D, 64'(fp32_source(instr, 0, channel)));
        {high, low} = result64;
      end
      `CEU_OP_D2F: low = ceu_fp::convert(CEU_FMT_D, CEU_FMT_S, fp64_source(instr, 0, channel));
      `CEU_OP_IADD: low = a + b;
      `CEU_OP_ISUB: low = a - b;
      `CEU_OP_IMUL: low = a * b;
      `CEU_OP_IMULHI: begin
        if (unsigned_form) wide = {32'd0, a} * {32'd0, b};
        else wide = {{32{a[31]}}, a} * {{32{b[31]}}, b};
        low = wide[63:32];
      end
      `CEU_OP_IMAD: low = a * b + c;
      `CEU_OP_AND: low = a & b;
      `CEU_OP_OR: low = a | b;
      `CEU_OP_XOR: low = a ^ b;
      `CEU_OP_SHL: low = a << b[4:0];
      `CEU_OP_SHR: low = a >> b[4:0];
      `CEU_OP_SAR: low = $signed(a) >>> b[4:0];
      `CEU_OP_IMIN: low = unsigned_form ? ((a < b) ? a : b) : (($signed(a) < $signed(b)) ? a : b);
      `CEU_OP_IMAX: low = unsigned_form ? ((a > b) ? a : b) : (($signed(a) > $signed(b)) ? a : b);
      `CEU_OP_ICMP: begin
        int relation;
        if (unsigned_form) relation = (a < b) ? -1 : (a > b) ? 1 : 0;
        else relation = ($signed(a) < $signed(b)) ? -1 : ($signed(a) > $signed(b)) ? 1 : 0;
        case (func[2:0])
          `CEU_CMP_EQ: condition = relation == 0;
          `CEU_CMP_NE: condition = relation != 0;
          `CEU_CMP_LT: condition = relation < 0;
          `CEU_CMP_LE: condition = relation <= 0;
          `CEU_CMP_GT: condition = relation > 0;
          default: condition = relation >= 0;
        endcase
      end
      `CEU_OP_SEL: low = (preds[instr[`CEU_I_PREG]][channel] ^ instr[`CEU_I_PNEG]) ? a : b;
      `CEU_OP_MOV: low = instr[`CEU_I_IMMEN] ? instr[`CEU_I_IMM] : a;
      `CEU_OP_S2R:
      case (func)
        `CEU_S2R_CHANNEL: low = channel;
        `CEU_S2R_SLOT: low = slot;
        default: low = ctx;
      endcase
      default: low = ceu_sfu_check::reference_bits(op, a);
    endcase
  endfunction

  // Execute the instruction at the PC and predict its retire event
  function void step(logic [127:0] instr, output ceu_expect_t e, input bit fetch_error = 0);
    logic [7:0] op = instr[`CEU_I_OP];
    logic [15:0] guard;
    logic [15:0] exec;
    int reads[$];
    int writes[$];
    logic [31:0] target = instr[`CEU_I_TARGET];

    e.seq = seq;
    e.pc = pc;
    e.op = op;
    e.dst = instr[`CEU_I_DST];
    e.dst_wr = 0;
    e.dst_pair = 0;
    e.wmask = 0;
    e.pred_wr = 0;
    e.preg = instr[`CEU_I_PREG];
    e.pmask = 0;
    e.is_ctrl = 0;
    e.fault = 0;
    e.code = `CEU_FAULT_NONE;
    e.ends = 0;
    e.sfu = 0;
    e.mem = 0;
    e.fault_addr = 0;
    e.port_class = port_of(op);
    foreach (e.data[c]) begin
      e.data[c] = 0;
      e.data_hi[c] = 0;
      e.sfu_src[c] = 0;
    end
    seq = (seq + 1) % (1 << `CEU_SEQ_W);
    position++;

    guard = instr[`CEU_I_GEN] ? (preds[instr[`CEU_I_GPRED]] ^ {16{instr[`CEU_I_GNEG]}}) : 16'hFFFF;
    exec = active & guard;
    e.exec = exec;
    e.active = active;
    e.next_pc = pc + 16;
    e.depth = stack.size();

    // A fetch error and an illegal encoding fault on the control port
    if (fetch_error) begin
      e.port_class = `CEU_PORT_CTRL;
      raise(e, `CEU_FAULT_FETCH);
      return;
    end
    if (illegal(instr)) begin
      e.port_class = `CEU_PORT_CTRL;
      raise(e, `CEU_FAULT_ILLEGAL);
      return;
    end

    if (op[7:5] == `CEU_CLASS_CTRL) begin
      control(instr, exec, e);
      return;
    end
    if (op[7:5] == `CEU_CLASS_MSG) begin
      ceu_msg_model::step(this, instr, exec, e);
      return;
    end

    // Register bounds, checked also for an empty execution mask
    operands(instr, reads, writes);
    foreach (reads[i])
    if (reads[i] >= 8 * blocks) begin
      raise(e, `CEU_FAULT_REG_BOUNDS);
      return;
    end
    foreach (writes[i])
    if (writes[i] >= 8 * blocks) begin
      raise(e, `CEU_FAULT_REG_BOUNDS);
      return;
    end

    pc = pc + 16;
    if (exec == 0) return;

    if (op[7:5] == `CEU_CLASS_LSU) begin
      memory_issue(instr, exec, e);
      return;
    end

    e.sfu = is_sfu(op);
    if (op inside {`CEU_OP_FCMP, `CEU_OP_ICMP}) begin
      for (int c = 0; c < `CEU_CHANNELS; c++) begin
        logic [31:0] low;
        logic [31:0] high;
        bit condition;
        if (!exec[c]) continue;
        alu(instr, c, low, high, condition);
        preds[instr[`CEU_I_PREG]][c] = condition;
      end
      e.pred_wr = 1;
      e.pmask   = preds[instr[`CEU_I_PREG]];
      return;
    end

    e.dst_wr = 1;
    e.dst_pair = (writes.size() == 2);
    e.wmask = exec;
    for (int c = 0; c < `CEU_CHANNELS; c++) begin
      logic [31:0] low;
      logic [31:0] high;
      bit condition;
      if (!exec[c]) continue;
      e.sfu_src[c] = source(instr, 0, c);
      alu(instr, c, low, high, condition);
      regs[e.dst][c] = low;
      if (e.dst_pair) regs[e.dst+1][c] = high;
    end
    for (int c = 0; c < `CEU_CHANNELS; c++) begin
      e.data[c] = regs[e.dst][c];
      if (e.dst_pair) e.data_hi[c] = regs[e.dst+1][c];
    end
  endfunction

  function void raise(inout ceu_expect_t e, input logic [7:0] code);
    e.fault = 1;
    e.code  = code;
    faulted = 1;
  endfunction

  // Adopt a checked approximate result of the design
  function void adopt(int reg_index, int channel, logic [31:0] value);
    regs[reg_index][channel] = value;
  endfunction

  function void control(logic [127:0] instr, logic [15:0] exec, inout ceu_expect_t e);
    logic [7:0] op = instr[`CEU_I_OP];
    logic [31:0] target = instr[`CEU_I_TARGET];
    logic [31:0] next_pc = pc + 16;
    int loop_index;
    ceu_frame_t frame;
    e.is_ctrl = 1;
    case (op)
      `CEU_OP_IF: begin
        if (stack.size() >= `CEU_STACK_DEPTH) begin
          raise(e, `CEU_FAULT_STACK_OVER);
          return;
        end
        frame.is_loop = 0;
        frame.in_else = 0;
        frame.entry   = active;
        frame.other   = active & ~exec;
        stack.push_back(frame);
        active = exec;
        if (active == 0) next_pc = target;
      end
      `CEU_OP_ELSE: begin
        if (stack.size() == 0) begin
          raise(e, `CEU_FAULT_STACK_UNDER);
          return;
        end
        if (stack[$].is_loop || stack[$].in_else) begin
          raise(e, `CEU_FAULT_STACK_FRAME);
          return;
        end
        active = stack[$].other;
        stack[$].in_else = 1;
        if (active == 0) next_pc = target;
      end
      `CEU_OP_ENDIF: begin
        if (stack.size() == 0) begin
          raise(e, `CEU_FAULT_STACK_UNDER);
          return;
        end
        if (stack[$].is_loop) begin
          raise(e, `CEU_FAULT_STACK_FRAME);
          return;
        end
        frame  = stack.pop_back();
        active = frame.entry;
      end
      `CEU_OP_LOOP: begin
        if (active == 0) begin
          next_pc = target;
        end else begin
          if (stack.size() >= `CEU_STACK_DEPTH) begin
            raise(e, `CEU_FAULT_STACK_OVER);
            return;
          end
          frame.is_loop = 1;
          frame.in_else = 0;
          frame.entry   = active;
          frame.other   = 0;
          stack.push_back(frame);
        end
      end
      `CEU_OP_BREAK, `CEU_OP_CONT: begin
        loop_index = innermost_loop();
        if (loop_index < 0) begin
          raise(e, `CEU_FAULT_STACK_FRAME);
          return;
        end
        active &= ~exec;
        for (int i = loop_index + 1; i < stack.size(); i++) begin
          stack[i].entry &= ~exec;
          stack[i].other &= ~exec;
        end
        if (op == `CEU_OP_CONT) stack[loop_index].other |= exec;
        if (active == 0) next_pc = target;
      end
      `CEU_OP_ENDLOOP: begin
        if (stack.size() == 0) begin
          raise(e, `CEU_FAULT_STACK_UNDER);
          return;
        end
        if (!stack[$].is_loop) begin
          raise(e, `CEU_FAULT_STACK_FRAME);
          return;
        end
        active |= stack[$].other;
        stack[$].other = 0;
        if (active != 0) begin
          next_pc = target;
        end else begin
          frame  = stack.pop_back();
          active = frame.entry;
        end
      end
      `CEU_OP_JMP: next_pc = target;
      `CEU_OP_EXIT: begin
        active &= ~exec;
        foreach (stack[i]) begin
          stack[i].entry &= ~exec;
          stack[i].other &= ~exec;
        end
        if (active == 0 && any_frame_mask() == 0) begin
          ended  = 1;
          e.ends = 1;
        end else if (active == 0) begin
          next_pc = target;
        end
      end
      default: ;
    endcase
    pc = next_pc;
    e.active = active;
    e.next_pc = next_pc;
    e.depth = stack.size();
  endfunction

  // ------------------------------------------------------------------
  // Memory instructions
  // ------------------------------------------------------------------
  function void memory_operands(logic [127:0] instr, output int reads[$], output int writes[$]);
    logic [7:0] op = instr[`CEU_I_OP];
    bit wide = (instr[`CEU_I_SIZE] == `CEU_SIZE_B64);
    int src0 = instr[`CEU_I_SRC0];
    int src1 = instr[`CEU_I_SRC1];
    int dst = instr[`CEU_I_DST];
    reads  = '{src0};
    writes = {};
    case (op)
      `CEU_OP_LD: begin
        writes.push_back(dst);
        if (wide) writes.push_back(dst + 1);
      end
      `CEU_OP_ST: begin
        reads.push_back(src1);
        if (wide) reads.push_back(src1 + 1);
      end
      default: begin
        reads.push_back(src1);
        reads.push_back(instr[`CEU_I_SRC2]);
        writes.push_back(dst);
      end
    endcase
  endfunction

  // Address check at issue, then the expected shape of the retire
  function void memory_issue(logic [127:0] instr, logic [15:0] exec, inout ceu_expect_t e);
    logic [7:0] op = instr[`CEU_I_OP];
    bit space = instr[`CEU_I_SPACE];
    logic [2:0] size = instr[`CEU_I_SIZE];
    int bytes = ceu_mem_ref::size_bytes(size);
    logic [32:0] window = {1'b0, mem.window_bytes(ctx)};
    logic [31:0] addr[16];
    int misaligned = -1;
    int outside = -1;

    // Alignment first, then the window; the first failing channel gives the address
    for (int c = 0; c < `CEU_CHANNELS; c++) begin
      addr[c] = regs[instr[`CEU_I_SRC0]][c] + instr[`CEU_I_IMM];
      if (!exec[c]) continue;
      if (misaligned < 0 && (addr[c] & (bytes - 1)) != 0) misaligned = c;
      if (outside < 0 && space && {1'b0, addr[c]} + bytes > window) outside = c;
    end
    if (misaligned >= 0) begin
      raise(e, `CEU_FAULT_MISALIGNED);
      e.fault_addr = addr[misaligned];
      return;
    end
    if (outside >= 0) begin
      raise(e, `CEU_FAULT_SLM_BOUNDS);
      e.fault_addr = addr[outside];
      return;
    end

    e.mem = 1;
    e.mem_space = space;
    e.mem_size = size;
    e.mem_func = instr[`CEU_I_FUNC];
    for (int c = 0; c < `CEU_CHANNELS; c++) begin
      e.mem_addr[c] = space ? mem.slm_base[ctx] + addr[c] : addr[c];
      e.mem_src1[c] = regs[instr[`CEU_I_SRC1]][c];
      e.mem_src1_hi[c] = regs[(instr[`CEU_I_SRC1]+1)%256][c];
      e.mem_src2[c] = regs[instr[`CEU_I_SRC2]][c];
      if (exec[c] && !space) mem.touch(ctx, addr[c]);
    end
    if (op != `CEU_OP_ST) begin
      e.dst_wr = 1;
      e.wmask  = exec;
      e.dst_pair = (op == `CEU_OP_LD && size == `CEU_SIZE_B64);
    end
  endfunction

  // Take the values the design returned, check their extension, and log every effect
  function void memory_retire(ceu_expect_t e, logic [15:0] written, logic [31:0] data[16],
                              logic [31:0] data_hi[16], bit dropped, string where,
                              bit drained = 0);
    int bytes = ceu_mem_ref::size_bytes(e.mem_size);
    logic [31:0] low_mask = (bytes >= 4) ? 32'hFFFF_FFFF : (32'd1 << (8 * bytes)) - 1;
    logic [3:0] lanes = (bytes >= 4) ? 4'hF : ((4'd1 << bytes) - 1);
    if ((written & ~e.exec) != 0)
      mem.errors.push_back($sformatf("%s: channels %h written outside exec %h", where, written,
                                     e.exec));
    for (int c = 0; c < `CEU_CHANNELS; c++) begin
      longint order = position * 32 + c;
      logic [31:0] addr = e.mem_addr[c];
      longint k = ceu_mem_ref::key(e.mem_space, addr);
      int shift = 8 * addr[1:0];
      string at = $sformatf("%s channel %0d", where, c);
      if (!e.exec[c]) continue;
      case (e.op)
        `CEU_OP_ST: begin
          mem.log_store(warp_id, order, k, lanes << addr[1:0], (e.mem_src1[c] & low_mask) << shift,
                        dropped, drained);
          if (bytes == 8)
            mem.log_store(warp_id, order, k + 4, 4'hF, e.mem_src1_hi[c], dropped, drained);
        end
        `CEU_OP_ATOM: begin
          mem.log_atomic(warp_id, order, k, e.mem_func, e.mem_src1[c], e.mem_src2[c], written[c],
                         data[c], dropped, drained);
          if (written[c]) regs[e.dst][c] = data[c];
          else if (!dropped) mem.errors.push_back($sformatf("%s: atomic returned nothing", at));
        end
        default: begin
          logic [31:0] value = data[c];
          bit extended = 1;
          if (!written[c]) begin
            if (!dropped) mem.errors.push_back($sformatf("%s: load wrote nothing", at));
            continue;
          end
          case (e.mem_size)
            `CEU_SIZE_U8: extended = (value[31:8] == 0);
            `CEU_SIZE_S8: extended = (value[31:8] == {24{value[7]}});
            `CEU_SIZE_U16: extended = (value[31:16] == 0);
            `CEU_SIZE_S16: extended = (value[31:16] == {16{value[15]}});
            default: ;
          endcase
          if (!extended)
            mem.errors.push_back($sformatf("%s: %h is not the %s extension of a %0d-byte value",
                                           at, value, e.mem_size[0] ? "sign" : "zero", bytes));
          mem.log_read(warp_id, order, k, lanes << addr[1:0], (value & low_mask) << shift, at);
          regs[e.dst][c] = value;
          if (bytes == 8) begin
            mem.log_read(warp_id, order, k + 4, 4'hF, data_hi[c], at);
            regs[(e.dst+1)%256][c] = data_hi[c];
          end
        end
      endcase
    end
  endfunction

  // ------------------------------------------------------------------
  // Architectural state at an instruction boundary, as a save image holds it
  // ------------------------------------------------------------------

  // First state line: resume PC, masks, predicates, stack shape, tag and sizes
  function logic [511:0] state_line(int unsigned wg_warps);
    logic [511:0] line = '0;
    line[`CEU_SS_PC] = pc;
    line[`CEU_SS_ACTIVE] = active;
    line[`CEU_SS_TAG] = tag;
    for (int p = 0; p < 4; p++) line[64+16*p+:16] = preds[p];
    line[`CEU_SS_DEPTH] = stack.size();
    line[`CEU_SS_BLOCKS] = blocks;
    line[`CEU_SS_WG_WARPS] = wg_warps;
    foreach (stack[f]) begin
      line[160+f] = stack[f].is_loop;
      line[176+f] = !stack[f].is_loop && stack[f].in_else;
    end
    return line;
  endfunction

  // Second state line: entry mask, then the else or continue mask, of every frame
  function logic [511:0] frame_line();
    logic [511:0] line = '0;
    foreach (stack[f]) begin
      line[16*f+:16] = stack[f].entry;
      line[256+16*f+:16] = stack[f].other;
    end
    return line;
  endfunction

  // One register, channel c in bytes 4c to 4c+3
  function logic [511:0] register_line(int unsigned reg_index);
    logic [511:0] line;
    for (int c = 0; c < `CEU_CHANNELS; c++) line[32*c+:32] = regs[reg_index][c];
    return line;
  endfunction

  // Continue in another slot after a restore; its sequence numbers start again at 0
  function void relocate(int unsigned new_slot);
    slot = new_slot;
    seq  = 0;
  endfunction

endclass
