// FPU lane

`include "ceu_defs.vh"

module ceu_fpu_lane (
    input                   clk,
    input                   load,
    input  [`CEU_POP_W-1:0] in_op,
    input  [          31:0] in_a,
    input  [          31:0] in_b,
    input  [          31:0] in_c,
    output [          31:0] out_data
);

  localparam SEL_W = 2;
  localparam [SEL_W-1:0] SEL_FMA32 = 2'd0;
  localparam [SEL_W-1:0] SEL_FMA16 = 2'd1;
  localparam [SEL_W-1:0] SEL_MISC = 2'd2;
  localparam [SEL_W-1:0] SEL_CVT = 2'd3;

  localparam MISC_W = 3;
  localparam [MISC_W-1:0] MISC_ZERO = 3'd0;
  localparam [MISC_W-1:0] MISC_MIN32 = 3'd1;
  localparam [MISC_W-1:0] MISC_MAX32 = 3'd2;
  localparam [MISC_W-1:0] MISC_CMP = 3'd3;
  localparam [MISC_W-1:0] MISC_MIN16 = 3'd4;
  localparam [MISC_W-1:0] MISC_MAX16 = 3'd5;
  localparam [MISC_W-1:0] MISC_NARROW = 3'd6;
  localparam [MISC_W-1:0] MISC_WIDEN = 3'd7;

  localparam [31:0] FP32_ONE = 32'h3F80_0000;
  localparam [31:0] FP32_NEG_ZERO = 32'h8000_0000;
  localparam [15:0] FP16_ONE = 16'h3C00;
  localparam [15:0] FP16_NEG_ZERO = 16'h8000;

  // Apply abs, then neg, to the sign bits of a source
  function [31:0] modify;
    input [31:0] value;
    input abs_bit;
    input neg_bit;
    input half;
    input keep;
    begin
      modify = value;
      if (!keep) begin
        modify[31] = (value[31] & ~abs_bit) ^ neg_bit;
        if (half) begin
          modify[15] = (value[15] & ~abs_bit) ^ neg_bit;
        end
      end
    end
  endfunction

  // Modify and route the sources ahead of the input register, which leaves
  // the first stage to the multiplier
  wire [7:0] in_opcode = in_op[`CEU_POP_OP];
  wire [2:0] in_neg = in_op[`CEU_POP_NEG];
  wire [2:0] in_abs = in_op[`CEU_POP_ABS];
  wire in_half = (in_opcode == `CEU_OP_HADD2) | (in_opcode == `CEU_OP_HMUL2) |
      (in_opcode == `CEU_OP_HFMA2) | (in_opcode == `CEU_OP_HMIN2) |
      (in_opcode == `CEU_OP_HMAX2) | (in_opcode == `CEU_OP_H2F);
  wire in_int_source = (in_opcode == `CEU_OP_I2F) | (in_opcode == `CEU_OP_U2F);
  wire in_add = (in_opcode == `CEU_OP_FADD) | (in_opcode == `CEU_OP_HADD2);
  wire in_mul = (in_opcode == `CEU_OP_FMUL) | (in_opcode == `CEU_OP_HMUL2);

  wire [31:0] in_a_mod = modify(in_a, in_abs[0], in_neg[0], in_half, in_int_source);
  wire [31:0] in_b_mod = modify(in_b, in_abs[1], in_neg[1], in_half, 1'b0);
  wire [31:0] in_c_mod = modify(in_c, in_abs[2], in_neg[2], in_half, 1'b0);

  // Route FADD and FMUL through the fused datapath
  wire [31:0] in_one = in_half ? {FP16_ONE, FP16_ONE} : FP32_ONE;
  wire [31:0] in_neg_zero = in_half ? {FP16_NEG_ZERO, FP16_NEG_ZERO} : FP32_NEG_ZERO;
  wire [31:0] in_fma_b = in_add ? in_one : in_b_mod;
  wire [31:0] in_fma_c = in_add ? in_b_mod : in_mul ? in_neg_zero : in_c_mod;

  // Hold the operation in the input register while the pipe waits
  /* verilator lint_off UNUSEDSIGNAL */
  // The modifiers, the immediate flag and the reserved bits are spent
  // ahead of the register.
  reg [`CEU_POP_W-1:0] op_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] a_reg;
  reg [31:0] b_reg;
  reg [31:0] fma_b_reg;
  reg [31:0] fma_c_reg;

  always @(posedge clk) begin
    if (load) begin
      op_reg    <= in_op;
      a_reg     <= in_a_mod;
      b_reg     <= in_b_mod;
      fma_b_reg <= in_fma_b;
      fma_c_reg <= in_fma_c;
    end
  end

  wire [ 7:0] opcode = op_reg[`CEU_POP_OP];
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 3 of func is the unsigned flag of integer operations.
  wire [ 3:0] func = op_reg[`CEU_POP_FUNC];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [31:0] a = a_reg;
  wire [31:0] b = b_reg;
  wire [31:0] fma_a = a_reg;
  wire [31:0] fma_b = fma_b_reg;
  wire [31:0] fma_c = fma_c_reg;

  wire [31:0] fma32_result;

  ceu_fpu_fma #(
      .EXP_W  (8),
      .FRAC_W (23),
      .SLICE_W(12),
      .DEEP   (0)
  ) u_fma32 (
      .clk   (clk),
      .a     (fma_a),
      .b     (fma_b),
      .c     (fma_c),
      .result(fma32_result)
  );

  wire [31:0] fma16_result;
  wire [31:0] min16;
  wire [31:0] max16;
  wire [31:0] narrow16;

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      ceu_fpu_fma #(
          .EXP_W  (5),
          .FRAC_W (10),
          .SLICE_W(11),
          .DEEP   (0)
      ) u_fma16 (
          .clk   (clk),
          .a     (fma_a[16*half+:16]),
          .b     (fma_b[16*half+:16]),
          .c     (fma_c[16*half+:16]),
          .result(fma16_result[16*half+:16])
      );

      /* verilator lint_off PINCONNECTEMPTY */
      // FP16 compares have no instruction, so only min and max are taken.
      ceu_fpu_minmax #(
          .EXP_W (5),
          .FRAC_W(10),
          .DEEP  (1)
      ) u_minmax16 (
          .clk      (clk),
          .a        (a[16*half+:16]),
          .b        (b[16*half+:16]),
          .minimum  (min16[16*half+:16]),
          .maximum  (max16[16*half+:16]),
          .less     (),
          .equal    (),
          .unordered()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // Convert src0 to the low half and src1 to the high half
  ceu_fpu_narrow #(
      .IN_EXP_W  (8),
      .IN_FRAC_W (23),
      .OUT_EXP_W (5),
      .OUT_FRAC_W(10),
      .DEEP      (1)
  ) u_narrow_lo (
      .clk   (clk),
      .value (a),
      .result(narrow16[15:0])
  );

  ceu_fpu_narrow #(
      .IN_EXP_W  (8),
      .IN_FRAC_W (23),
      .OUT_EXP_W (5),
      .OUT_FRAC_W(10),
      .DEEP      (1)
  ) u_narrow_hi (
      .clk   (clk),
      .value (b),
      .result(narrow16[31:16])
  );

  wire [31:0] widen32;

  ceu_fpu_widen #(
      .IN_EXP_W  (5),
      .IN_FRAC_W (10),
      .OUT_EXP_W (8),
      .OUT_FRAC_W(23)
  ) u_widen (
      .value (func[0] ? a[31:16] : a[15:0]),
      .result(widen32)
  );

  wire [31:0] min32;
  wire [31:0] max32;
  wire        less;
  wire        equal;
  wire        unordered;

  ceu_fpu_minmax #(
      .EXP_W (8),
      .FRAC_W(23),
      .DEEP  (1)
  ) u_minmax32 (
      .clk      (clk),
      .a        (a),
      .b        (b),
      .minimum  (min32),
      .maximum  (max32),
      .less     (less),
      .equal    (equal),
      .unordered(unordered)
  );

  // Decode the selection of the single-stage results
  reg [SEL_W-1:0] sel_s0;
  reg [MISC_W-1:0] misc_sel_s0;

  always @* begin
    sel_s0 = SEL_MISC;
    misc_sel_s0 = MISC_ZERO;
    case (opcode)
      `CEU_OP_FADD, `CEU_OP_FMUL, `CEU_OP_FFMA: sel_s0 = SEL_FMA32;
      `CEU_OP_HADD2, `CEU_OP_HMUL2, `CEU_OP_HFMA2: sel_s0 = SEL_FMA16;
      `CEU_OP_I2F, `CEU_OP_U2F, `CEU_OP_F2I, `CEU_OP_F2U: sel_s0 = SEL_CVT;
      `CEU_OP_FMIN: misc_sel_s0 = MISC_MIN32;
      `CEU_OP_FMAX: misc_sel_s0 = MISC_MAX32;
      `CEU_OP_FCMP: misc_sel_s0 = MISC_CMP;
      `CEU_OP_HMIN2: misc_sel_s0 = MISC_MIN16;
      `CEU_OP_HMAX2: misc_sel_s0 = MISC_MAX16;
      `CEU_OP_F2H2: misc_sel_s0 = MISC_NARROW;
      `CEU_OP_H2F: misc_sel_s0 = MISC_WIDEN;
      default: begin
      end
    endcase
  end

  // Register the selection and the widened value. The compare and the
  // narrowing register their own middle, so every single-stage result is
  // picked a stage later. The sources fan out to the fused datapath, which
  // left no time for a compare and a pick in the first stage of a top.
  reg [MISC_W-1:0] misc_sel_s1_reg;
  reg [2:0] cmp_s1_reg;
  reg [31:0] widen_s1_reg;

  always @(posedge clk) begin
    misc_sel_s1_reg <= misc_sel_s0;
    cmp_s1_reg      <= func[2:0];
    widen_s1_reg    <= widen32;
  end

  // Evaluate the compare condition
  reg condition;

  always @* begin
    case (cmp_s1_reg)
      `CEU_CMP_EQ: condition = equal;
      `CEU_CMP_NE: condition = ~equal;
      `CEU_CMP_LT: condition = less;
      `CEU_CMP_LE: condition = less | equal;
      `CEU_CMP_GT: condition = ~unordered & ~less & ~equal;
      `CEU_CMP_GE: condition = ~unordered & ~less;
      default: condition = 1'b0;
    endcase
  end

  // Select the single-stage results
  reg [31:0] misc_s1;

  always @* begin
    case (misc_sel_s1_reg)
      MISC_MIN32: misc_s1 = min32;
      MISC_MAX32: misc_s1 = max32;
      MISC_CMP: misc_s1 = {31'd0, condition};
      MISC_MIN16: misc_s1 = min16;
      MISC_MAX16: misc_s1 = max16;
      MISC_NARROW: misc_s1 = narrow16;
      MISC_WIDEN: misc_s1 = widen_s1_reg;
      default: misc_s1 = 32'd0;
    endcase
  end

  wire [31:0] cvt_result;

  ceu_fpu_cvt u_cvt (
      .clk   (clk),
      .opcode(opcode),
      .source(a),
      .result(cvt_result)
  );

  // Delay the selection and the single-stage results to stage 4, where the
  // fused datapath and the conversions end
  reg [31:0] misc_s2_reg;
  reg [31:0] misc_s3_reg;
  reg [31:0] misc_s4_reg;
  reg [SEL_W-1:0] sel_s1_reg;
  reg [SEL_W-1:0] sel_s2_reg;
  reg [SEL_W-1:0] sel_s3_reg;
  reg [SEL_W-1:0] sel_s4_reg;
  reg [31:0] cvt_s4_reg;

  always @(posedge clk) begin
    misc_s2_reg <= misc_s1;
    misc_s3_reg <= misc_s2_reg;
    misc_s4_reg <= misc_s3_reg;
    sel_s1_reg  <= sel_s0;
    sel_s2_reg  <= sel_s1_reg;
    sel_s3_reg  <= sel_s2_reg;
    sel_s4_reg  <= sel_s3_reg;
    cvt_s4_reg  <= cvt_result;
  end

  // Select and register the result
  wire [31:0] result;

  assign result = (sel_s4_reg == SEL_FMA32) ? fma32_result :
      (sel_s4_reg == SEL_FMA16) ? fma16_result :
      (sel_s4_reg == SEL_CVT) ? cvt_s4_reg : misc_s4_reg;

  reg [31:0] result_reg;

  always @(posedge clk) begin
    result_reg <= result;
  end

  assign out_data = result_reg;

endmodule
