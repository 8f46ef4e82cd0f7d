// Atomic ALU lane

`include "ceu_defs.vh"

module ceu_lsu_atom_alu (
    input  wire [ 3:0] func,
    input  wire [31:0] old_value,
    input  wire [31:0] src1,
    input  wire [31:0] src2,
    output reg  [31:0] new_value
);

  localparam [31:0] CANON_NAN = 32'h7FC0_0000;
  localparam [31:0] INF_BITS = 32'h7F80_0000;
  localparam ALIGN_W = 27;
  localparam SUM_W = 28;

  // Integer compares
  wire below_unsigned = old_value < src1;
  wire below_signed = $signed(old_value) < $signed(src1);

  // FP32 minimum and maximum
  wire [31:0] float_min;
  wire [31:0] float_max;

  /* verilator lint_off PINCONNECTEMPTY */
  ceu_fpu_minmax #(
      .EXP_W (8),
      .FRAC_W(23)
  ) u_minmax (
      .a        (old_value),
      .b        (src1),
      .minimum  (float_min),
      .maximum  (float_max),
      .less     (),
      .equal    (),
      .unordered()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Unpack both addends
  wire [7:0] exp_a = old_value[30:23];
  wire [7:0] exp_b = src1[30:23];
  wire nan_a = (&exp_a) & (|old_value[22:0]);
  wire nan_b = (&exp_b) & (|src1[22:0]);
  wire inf_a = (&exp_a) & ~(|old_value[22:0]);
  wire inf_b = (&exp_b) & ~(|src1[22:0]);
  wire [7:0] eff_a = (exp_a == 8'd0) ? 8'd1 : exp_a;
  wire [7:0] eff_b = (exp_b == 8'd0) ? 8'd1 : exp_b;
  wire [23:0] man_a = {exp_a != 8'd0, old_value[22:0]};
  wire [23:0] man_b = {exp_b != 8'd0, src1[22:0]};

  // Order by exponent alone, both differences in parallel
  wire [8:0] a_minus_b = {1'b0, eff_a} - {1'b0, eff_b};
  wire [7:0] b_minus_a = eff_b - eff_a;
  wire b_larger = a_minus_b[8];
  wire [7:0] big_exp = b_larger ? eff_b : eff_a;
  wire [7:0] shift = b_larger ? b_minus_a : a_minus_b[7:0];
  wire [23:0] big_man = b_larger ? man_b : man_a;
  wire [23:0] small_man = b_larger ? man_a : man_b;
  wire big_sign = b_larger ? src1[31] : old_value[31];
  wire subtract = old_value[31] ^ src1[31];

  // Align the smaller operand with guard, round and sticky bits
  wire [4:0] shift_capped = (shift > 8'd31) ? 5'd31 : shift[4:0];
  wire [49:0] small_wide = {small_man, 26'd0} >> shift_capped;
  wire [ALIGN_W-1:0] small_aligned = {small_wide[49:24], |small_wide[23:0]};
  wire [ALIGN_W-1:0] big_aligned = {big_man, 3'd0};

  // Add, or subtract in the order that stays positive. The reverse order
  // is needed only at equal exponents, where nothing was shifted.
  wire [SUM_W-1:0] sum_add = {1'b0, big_aligned} + {1'b0, small_aligned};
  wire [SUM_W-1:0] sum_sub = {1'b0, big_aligned} - {1'b0, small_aligned};
  wire [SUM_W-1:0] sum_rev = {1'b0, small_aligned} - {1'b0, big_aligned};
  wire reverse = subtract & sum_sub[SUM_W-1];
  wire [SUM_W-1:0] sum = !subtract ? sum_add : reverse ? sum_rev : sum_sub;
  wire sum_sign = reverse ? ~big_sign : big_sign;
  wire sum_zero = ~|sum;

  // Normalise one place right on a carry, else left by the leading zeros.
  // The left shift stops at exponent 1, which leaves a subnormal.
  wire [4:0] zeros;

  ceu_fpu_lzc #(
      .WIDTH  (ALIGN_W),
      .COUNT_W(5)
  ) u_lzc (
      .value(sum[ALIGN_W-1:0]),
      .count(zeros)
  );

  wire [7:0] room = big_exp - 8'd1;
  wire [4:0] left = ({3'd0, zeros} > room) ? room[4:0] : zeros;
  wire [ALIGN_W-1:0] shifted_left = sum[ALIGN_W-1:0] << left;
  wire carry = sum[SUM_W-1];
  wire [ALIGN_W-1:0] normal = carry ? {sum[SUM_W-1:2], sum[1] | sum[0]} : shifted_left;
  wire [8:0] exp_base = carry ? {1'b0, big_exp} : ({1'b0, big_exp} - {4'd0, left} - 9'd1);

  // Round to nearest even. The hidden bit carries into the exponent field.
  wire round_up = normal[2] & (normal[1] | normal[0] | normal[3]);
  wire [31:0] assembled = {exp_base, normal[25:3]} + {8'd0, normal[26], 23'd0};
  wire [31:0] rounded = assembled + {31'd0, round_up};
  wire overflow = (rounded[31:23] >= 9'd255);

  // Specials
  reg [31:0] float_sum;

  always @* begin
    if (nan_a || nan_b || (inf_a && inf_b && subtract)) begin
      float_sum = CANON_NAN;
    end else if (inf_a) begin
      float_sum = old_value;
    end else if (inf_b) begin
      float_sum = src1;
    end else if (sum_zero) begin
      float_sum = {old_value[31] & src1[31], 31'd0};
    end else if (overflow) begin
      float_sum = {sum_sign, INF_BITS[30:0]};
    end else begin
      float_sum = {sum_sign, rounded[30:0]};
    end
  end

  // Select the operation
  always @* begin
    case (func)
      `CEU_ATOM_ADD:  new_value = old_value + src1;
      `CEU_ATOM_MIN:  new_value = below_signed ? old_value : src1;
      `CEU_ATOM_MAX:  new_value = below_signed ? src1 : old_value;
      `CEU_ATOM_MINU: new_value = below_unsigned ? old_value : src1;
      `CEU_ATOM_MAXU: new_value = below_unsigned ? src1 : old_value;
      `CEU_ATOM_AND:  new_value = old_value & src1;
      `CEU_ATOM_OR:   new_value = old_value | src1;
      `CEU_ATOM_XOR:  new_value = old_value ^ src1;
      `CEU_ATOM_XCHG: new_value = src1;
      `CEU_ATOM_CAS:  new_value = (old_value == src1) ? src2 : old_value;
      `CEU_ATOM_FADD: new_value = float_sum;
      `CEU_ATOM_FMIN: new_value = float_min;
      `CEU_ATOM_FMAX: new_value = float_max;
      default:        new_value = old_value;
    endcase
  end

endmodule
