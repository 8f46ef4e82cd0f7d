// FP64 channel

`include "ceu_defs.vh"

module ceu_fpu_dp (
    input                   clk,
    input                   load,
    input  [`CEU_POP_W-1:0] in_op,
    input  [          63:0] in_a,
    input  [          63:0] in_b,
    input  [          63:0] in_c,
    output [          63:0] out_data
);

  localparam FMA_DEPTH = 6;

  localparam [63:0] FP64_ONE = 64'h3FF0_0000_0000_0000;
  localparam [63:0] FP64_NEG_ZERO = 64'h8000_0000_0000_0000;

  // Modify and route the sources ahead of the input register, which leaves
  // the first stage to the multiplier
  wire [7:0] in_opcode = in_op[`CEU_POP_OP];
  wire [2:0] in_neg = in_op[`CEU_POP_NEG];
  wire [2:0] in_abs = in_op[`CEU_POP_ABS];

  // Apply abs, then neg, to the sign of the source format
  wire single_source = (in_opcode == `CEU_OP_F2D);
  wire sign_a = single_source ? in_a[31] : in_a[63];
  wire sign_a_mod = (sign_a & ~in_abs[0]) ^ in_neg[0];
  wire [63:0] in_a_mod = single_source ? {in_a[63:32], sign_a_mod, in_a[30:0]} :
      {sign_a_mod, in_a[62:0]};
  wire [63:0] in_b_mod = {(in_b[63] & ~in_abs[1]) ^ in_neg[1], in_b[62:0]};
  wire [63:0] in_c_mod = {(in_c[63] & ~in_abs[2]) ^ in_neg[2], in_c[62:0]};

  // Route DADD and DMUL through the fused datapath
  wire in_add = (in_opcode == `CEU_OP_DADD);
  wire in_mul = (in_opcode == `CEU_OP_DMUL);
  wire [63:0] in_fma_b = in_add ? FP64_ONE : in_b_mod;
  wire [63:0] in_fma_c = in_add ? in_b_mod : in_mul ? FP64_NEG_ZERO : in_c_mod;

  // Hold the operation in the input register while the pipe waits
  /* verilator lint_off UNUSEDSIGNAL */
  // FP64 operations take no func, and the immediate is never set on them.
  reg [`CEU_POP_W-1:0] op_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [63:0] a_reg;
  reg [63:0] fma_b_reg;
  reg [63:0] fma_c_reg;

  always @(posedge clk) begin
    if (load) begin
      op_reg    <= in_op;
      a_reg     <= in_a_mod;
      fma_b_reg <= in_fma_b;
      fma_c_reg <= in_fma_c;
    end
  end

  wire [ 7:0] opcode = op_reg[`CEU_POP_OP];
  wire [63:0] a = a_reg;
  wire [63:0] fma_b = fma_b_reg;
  wire [63:0] fma_c = fma_c_reg;

  wire [63:0] fma_result;

  ceu_fpu_fma #(
      .EXP_W  (11),
      .FRAC_W (52),
      .SLICE_W(14),
      .DEEP   (1)
  ) u_fma64 (
      .clk   (clk),
      .a     (a),
      .b     (fma_b),
      .c     (fma_c),
      .result(fma_result)
  );

  // Register the conversion source, so that the conversion has two stages
  // of its own and the total delay still matches the fused datapath. The
  // narrowing registers its shifted mantissa, and the widened value waits
  // beside it.
  reg [63:0] convert_source_reg;
  reg convert_widen_reg;

  always @(posedge clk) begin
    convert_source_reg <= a;
    convert_widen_reg  <= (opcode == `CEU_OP_F2D);
  end

  wire [63:0] widen_result;
  wire [31:0] narrow_result;

  ceu_fpu_widen #(
      .IN_EXP_W  (8),
      .IN_FRAC_W (23),
      .OUT_EXP_W (11),
      .OUT_FRAC_W(52)
  ) u_widen (
      .value (convert_source_reg[31:0]),
      .result(widen_result)
  );

  ceu_fpu_narrow #(
      .IN_EXP_W  (11),
      .IN_FRAC_W (52),
      .OUT_EXP_W (8),
      .OUT_FRAC_W(23),
      .DEEP      (1)
  ) u_narrow (
      .clk   (clk),
      .value (convert_source_reg),
      .result(narrow_result)
  );

  reg [63:0] widen_late_reg;
  reg convert_widen_late_reg;

  always @(posedge clk) begin
    widen_late_reg         <= widen_result;
    convert_widen_late_reg <= convert_widen_reg;
  end

  // Delay the conversion result beside the fused datapath
  wire is_convert = (opcode == `CEU_OP_F2D) | (opcode == `CEU_OP_D2F);
  wire [63:0] convert_result = convert_widen_late_reg ? widen_late_reg : {32'd0, narrow_result};

  reg [63:0] convert_pipe_reg[2:FMA_DEPTH-1];
  reg [FMA_DEPTH-1:0] is_convert_pipe_reg;
  integer stage;

  always @(posedge clk) begin
    is_convert_pipe_reg[0] <= is_convert;
    convert_pipe_reg[2]    <= convert_result;
    for (stage = 1; stage < FMA_DEPTH; stage = stage + 1) begin
      is_convert_pipe_reg[stage] <= is_convert_pipe_reg[stage-1];
    end
    for (stage = 3; stage < FMA_DEPTH; stage = stage + 1) begin
      convert_pipe_reg[stage] <= convert_pipe_reg[stage-1];
    end
  end

  reg [63:0] result_reg;

  always @(posedge clk) begin
    result_reg <= is_convert_pipe_reg[FMA_DEPTH-1] ? convert_pipe_reg[FMA_DEPTH-1] : fma_result;
  end

  assign out_data = result_reg;

endmodule
