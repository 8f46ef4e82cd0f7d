// Instruction summary decoder

`include "ceu_defs.vh"

module ceu_decode_info #(
    parameter VARIANT = `CEU_VARIANT_G
) (
    // Operand values, modifiers and targets pass through undecoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CEU_INSTR_W-1:0] instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    fetch_err,
    output reg  [ `CEU_INFO_W-1:0] info
);

  localparam SRC0 = 0;
  localparam SRC1 = 1;
  localparam SRC2 = 2;

  wire [7:0] opcode = instr[`CEU_I_OP];

  // Only the low bits of a register number matter, for pair and quad alignment
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] dst = instr[`CEU_I_DST];
  wire [7:0] src0 = instr[`CEU_I_SRC0];
  wire [7:0] src1 = instr[`CEU_I_SRC1];
  wire [7:0] src2 = instr[`CEU_I_SRC2];
  /* verilator lint_on UNUSEDSIGNAL */
  wire       gen = instr[`CEU_I_GEN];
  wire       imm_en = instr[`CEU_I_IMMEN];
  wire [1:0] reserved = instr[`CEU_I_RSVD0];
  wire [2:0] size = instr[`CEU_I_SIZE];
  wire [3:0] func = instr[`CEU_I_FUNC];
  wire       is_c = (VARIANT == `CEU_VARIANT_C);

  reg        known;
  reg        fp64;
  reg        bad_field;
  reg  [1:0] port;
  reg  [2:0] src_rd;
  reg  [2:0] src_pair;
  reg        dst_wr;
  reg        dst_pair;
  reg        pred_rd;
  reg        pred_wr;
  reg        mem;
  reg        one_lane;
  reg        msg;
  reg        quad;
  reg        odd_pair;
  reg        odd_quad;
  reg        illegal;

  // Classify the opcode
  always @* begin
    known     = 1'b0;
    fp64      = 1'b0;
    bad_field = 1'b0;
    port      = `CEU_PORT_CTRL;
    src_rd    = 3'b000;
    src_pair  = 3'b000;
    dst_wr    = 1'b0;
    dst_pair  = 1'b0;
    pred_rd   = 1'b0;
    pred_wr   = 1'b0;
    mem       = 1'b0;
    one_lane  = 1'b0;
    msg       = 1'b0;
    quad      = 1'b0;

    case (opcode)
      `CEU_OP_FADD, `CEU_OP_FMUL, `CEU_OP_FMIN, `CEU_OP_FMAX,
      `CEU_OP_HADD2, `CEU_OP_HMUL2, `CEU_OP_HMIN2, `CEU_OP_HMAX2,
      `CEU_OP_F2H2: begin
        known  = 1'b1;
        port   = `CEU_PORT_FPU;
        src_rd = 3'b011;
        dst_wr = 1'b1;
      end
      `CEU_OP_FFMA, `CEU_OP_HFMA2: begin
        known  = 1'b1;
        port   = `CEU_PORT_FPU;
        src_rd = 3'b111;
        dst_wr = 1'b1;
      end
      `CEU_OP_FCMP: begin
        known     = 1'b1;
        port      = `CEU_PORT_FPU;
        src_rd    = 3'b011;
        pred_wr   = 1'b1;
        bad_field = (func[2:0] > `CEU_CMP_GE);
      end
      `CEU_OP_I2F, `CEU_OP_U2F, `CEU_OP_F2I, `CEU_OP_F2U, `CEU_OP_H2F: begin
        known  = 1'b1;
        port   = `CEU_PORT_FPU;
        src_rd = 3'b001;
        dst_wr = 1'b1;
      end
      `CEU_OP_DFMA: begin
        known    = is_c;
        fp64     = 1'b1;
        port     = `CEU_PORT_FPU;
        src_rd   = 3'b111;
        src_pair = 3'b111;
        dst_wr   = 1'b1;
        dst_pair = 1'b1;
      end
      `CEU_OP_DADD, `CEU_OP_DMUL: begin
        known    = is_c;
        fp64     = 1'b1;
        port     = `CEU_PORT_FPU;
        src_rd   = 3'b011;
        src_pair = 3'b011;
        dst_wr   = 1'b1;
        dst_pair = 1'b1;
      end
      `CEU_OP_F2D: begin
        known    = is_c;
        fp64     = 1'b1;
        port     = `CEU_PORT_FPU;
        src_rd   = 3'b001;
        dst_wr   = 1'b1;
        dst_pair = 1'b1;
      end
      `CEU_OP_D2F: begin
        known    = is_c;
        fp64     = 1'b1;
        port     = `CEU_PORT_FPU;
        src_rd   = 3'b001;
        src_pair = 3'b001;
        dst_wr   = 1'b1;
      end
      `CEU_OP_IADD, `CEU_OP_ISUB, `CEU_OP_IMUL, `CEU_OP_IMULHI,
      `CEU_OP_AND, `CEU_OP_OR, `CEU_OP_XOR, `CEU_OP_SHL, `CEU_OP_SHR,
      `CEU_OP_SAR, `CEU_OP_IMIN, `CEU_OP_IMAX: begin
        known  = 1'b1;
        port   = `CEU_PORT_INT;
        src_rd = 3'b011;
        dst_wr = 1'b1;
      end
      `CEU_OP_IMAD: begin
        known  = 1'b1;
        port   = `CEU_PORT_INT;
        src_rd = 3'b111;
        dst_wr = 1'b1;
      end
      `CEU_OP_ICMP: begin
        known     = 1'b1;
        port      = `CEU_PORT_INT;
        src_rd    = 3'b011;
        pred_wr   = 1'b1;
        bad_field = (func[2:0] > `CEU_CMP_GE);
      end
      `CEU_OP_SEL: begin
        known   = 1'b1;
        port    = `CEU_PORT_INT;
        src_rd  = 3'b011;
        dst_wr  = 1'b1;
        pred_rd = 1'b1;
      end
      `CEU_OP_MOV: begin
        known  = 1'b1;
        port   = `CEU_PORT_INT;
        src_rd = imm_en ? 3'b000 : 3'b001;
        dst_wr = 1'b1;
      end
      `CEU_OP_S2R: begin
        known     = 1'b1;
        port      = `CEU_PORT_INT;
        dst_wr    = 1'b1;
        bad_field = (func > `CEU_S2R_CONTEXT);
      end
      `CEU_OP_RCP, `CEU_OP_RSQ, `CEU_OP_LG2, `CEU_OP_EX2, `CEU_OP_SIN, `CEU_OP_COS: begin
        known    = 1'b1;
        port     = `CEU_PORT_INT;
        src_rd   = 3'b001;
        dst_wr   = 1'b1;
        one_lane = 1'b1;
      end
      `CEU_OP_LD: begin
        known     = 1'b1;
        port      = `CEU_PORT_LSU;
        src_rd    = 3'b001;
        dst_wr    = 1'b1;
        dst_pair  = (size == `CEU_SIZE_B64);
        mem       = 1'b1;
        bad_field = (size > `CEU_SIZE_B64) || imm_en;
      end
      `CEU_OP_ST: begin
        known     = 1'b1;
        port      = `CEU_PORT_LSU;
        src_rd    = 3'b011;
        src_pair  = (size == `CEU_SIZE_B64) ? 3'b010 : 3'b000;
        mem       = 1'b1;
        bad_field = (size > `CEU_SIZE_B64) || imm_en;
      end
      `CEU_OP_ATOM: begin
        known     = 1'b1;
        port      = `CEU_PORT_LSU;
        src_rd    = 3'b111;
        dst_wr    = 1'b1;
        mem       = 1'b1;
        bad_field = (size != `CEU_SIZE_B32) || (func > `CEU_ATOM_FMAX) || imm_en;
      end
      `CEU_OP_IF, `CEU_OP_BREAK, `CEU_OP_CONT, `CEU_OP_EXIT: begin
        known = 1'b1;
      end
      `CEU_OP_ELSE, `CEU_OP_ENDIF, `CEU_OP_LOOP, `CEU_OP_ENDLOOP, `CEU_OP_JMP,
      `CEU_OP_BAR, `CEU_OP_FENCE, `CEU_OP_NOP: begin
        known     = 1'b1;
        bad_field = gen;
      end
      // A quad operand is marked as a pair as well, and QUAD widens it to four registers
      `CEU_OP_SAMPLE: begin
        known     = !is_c;
        port      = `CEU_PORT_LSU;
        src_rd    = 3'b011;
        dst_wr    = 1'b1;
        dst_pair  = 1'b1;
        msg       = 1'b1;
        quad      = 1'b1;
        bad_field = imm_en;
      end
      `CEU_OP_RTWRITE: begin
        known     = !is_c;
        port      = `CEU_PORT_LSU;
        src_rd    = 3'b001;
        src_pair  = 3'b001;
        msg       = 1'b1;
        quad      = 1'b1;
        bad_field = imm_en;
      end
      default: begin
        known = 1'b0;
      end
    endcase

    // Drop the src1 read under an immediate
    if (imm_en) begin
      src_rd[SRC1]   = 1'b0;
      src_pair[SRC1] = 1'b0;
    end
  end

  // Check pair and quad alignment and the remaining illegal rules
  always @* begin
    odd_pair = (src_rd[SRC0] & src_pair[SRC0] & src0[0]) |
               (src_rd[SRC1] & src_pair[SRC1] & src1[0]) |
               (src_rd[SRC2] & src_pair[SRC2] & src2[0]) |
               (dst_wr & dst_pair & dst[0]);
    odd_quad = quad & ((src_rd[SRC0] & src_pair[SRC0] & src0[1]) | (dst_wr & dst_pair & dst[1]));
    illegal = !known || (reserved != 2'b00) || bad_field || odd_pair || odd_quad ||
        (fp64 && imm_en);
  end

  // Assemble the summary, which carries no operand for a faulting instruction
  always @* begin
    info = {`CEU_INFO_W{1'b0}};
    if (fetch_err) begin
      info[`CEU_INFO_PORT]      = `CEU_PORT_CTRL;
      info[`CEU_INFO_FETCH_ERR] = 1'b1;
    end else if (illegal) begin
      info[`CEU_INFO_PORT]    = `CEU_PORT_CTRL;
      info[`CEU_INFO_ILLEGAL] = 1'b1;
    end else begin
      info[`CEU_INFO_PORT]     = port;
      info[`CEU_INFO_SRC_RD]   = src_rd;
      info[`CEU_INFO_SRC_PAIR] = src_pair;
      info[`CEU_INFO_DST_WR]   = dst_wr;
      info[`CEU_INFO_DST_PAIR] = dst_pair;
      info[`CEU_INFO_PRED_RD]  = pred_rd;
      info[`CEU_INFO_PRED_WR]  = pred_wr;
      info[`CEU_INFO_MEM]      = mem;
      info[`CEU_INFO_ONE_LANE] = one_lane;
      info[`CEU_INFO_QUARTER]  = fp64;
      info[`CEU_INFO_GUARD_RD] = gen;
      info[`CEU_INFO_MSG]      = msg;
      info[`CEU_INFO_QUAD]     = quad;
    end
  end

endmodule
