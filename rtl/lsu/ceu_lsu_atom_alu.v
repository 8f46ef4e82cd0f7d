// Atomic ALU lane

`include "ceu_defs.vh"

module ceu_lsu_atom_alu (
    input  wire        clk,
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

  // Sum and compare in prefix adders. Synthesis left a plain "+" and "<"
  // as ripple chains, which took most of the period in the tops.
  wire [31:0] int_sum;

  ceu_fpu_add #(
      .WIDTH(32)
  ) u_add (
      .a       (old_value),
      .b       (src1),
      .carry_in(1'b0),
      .sum     (int_sum)
  );

  // Compare in one adder, taking below from the borrow of old_value - src1
  // on keys in unsigned order. A signed key flips the sign bit. An FP32 key
  // also inverts the magnitude of a negative value, which puts -0 below +0.
  wire unsigned_form = (func == `CEU_ATOM_MINU) || (func == `CEU_ATOM_MAXU);
  wire float_form = (func == `CEU_ATOM_FMIN) || (func == `CEU_ATOM_FMAX);
  wire [31:0] old_key = {
    old_value[31] ^ ~unsigned_form, old_value[30:0] ^ {31{float_form & old_value[31]}}
  };
  wire [31:0] src_key = {src1[31] ^ ~unsigned_form, src1[30:0] ^ {31{float_form & src1[31]}}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] key_diff;
  /* verilator lint_on UNUSEDSIGNAL */

  ceu_fpu_add #(
      .WIDTH(33)
  ) u_compare (
      .a       ({1'b0, old_key}),
      .b       ({1'b1, ~src_key}),
      .carry_in(1'b1),
      .sum     (key_diff)
  );

  wire below = key_diff[32];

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

  // FP32 minimum and maximum, returning the other operand when exactly one
  // is a NaN
  wire [31:0] float_min = (nan_a & nan_b) ? CANON_NAN : nan_a ? src1 : nan_b ? old_value :
      below ? old_value : src1;
  wire [31:0] float_max = (nan_a & nan_b) ? CANON_NAN : nan_a ? src1 : nan_b ? old_value :
      below ? src1 : old_value;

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

  // Pick a special result ahead of the sum
  reg special;
  reg [31:0] special_value;

  always @* begin
    special = 1'b1;
    if (nan_a || nan_b || (inf_a && inf_b && subtract)) begin
      special_value = CANON_NAN;
    end else if (inf_a) begin
      special_value = old_value;
    end else if (inf_b) begin
      special_value = src1;
    end else begin
      special = 1'b0;
      special_value = {old_value[31] & src1[31], 31'd0};
    end
  end

  // Register the aligned addends. The FP32 add gives its result two cycles
  // after its operands, while every other operation gives it at once. The
  // stages hold nothing else, so the caller keeps its operands until then.
  reg [ALIGN_W-1:0] big_aligned_reg;
  reg [ALIGN_W-1:0] small_aligned_reg;
  reg [7:0] align_exp_reg;
  reg [7:0] align_room_reg;
  reg align_sign_reg;
  reg align_subtract_reg;
  reg align_special_reg;
  reg [31:0] align_special_value_reg;

  always @(posedge clk) begin
    big_aligned_reg         <= big_aligned;
    small_aligned_reg       <= small_aligned;
    align_exp_reg           <= big_exp;
    align_room_reg          <= big_exp - 8'd1;
    align_sign_reg          <= big_sign;
    align_subtract_reg      <= subtract;
    align_special_reg       <= special;
    align_special_value_reg <= special_value;
  end

  // Add, or subtract in the order that stays positive. The reverse order
  // is needed only at equal exponents, where nothing was shifted.
  wire [SUM_W-1:0] sum_add;
  wire [SUM_W-1:0] sum_sub;
  wire [SUM_W-1:0] sum_rev;

  ceu_fpu_add #(
      .WIDTH(SUM_W)
  ) u_sum_add (
      .a       ({1'b0, big_aligned_reg}),
      .b       ({1'b0, small_aligned_reg}),
      .carry_in(1'b0),
      .sum     (sum_add)
  );

  ceu_fpu_add #(
      .WIDTH(SUM_W)
  ) u_sum_sub (
      .a       ({1'b0, big_aligned_reg}),
      .b       ({1'b1, ~small_aligned_reg}),
      .carry_in(1'b1),
      .sum     (sum_sub)
  );

  ceu_fpu_add #(
      .WIDTH(SUM_W)
  ) u_sum_rev (
      .a       ({1'b0, small_aligned_reg}),
      .b       ({1'b1, ~big_aligned_reg}),
      .carry_in(1'b1),
      .sum     (sum_rev)
  );
  wire reverse = align_subtract_reg & sum_sub[SUM_W-1];
  wire [SUM_W-1:0] sum = !align_subtract_reg ? sum_add : reverse ? sum_rev : sum_sub;
  wire sum_sign = reverse ? ~align_sign_reg : align_sign_reg;

  // Count the leading zeros of the sum
  wire [4:0] zeros;

  ceu_fpu_lzc #(
      .WIDTH  (ALIGN_W),
      .COUNT_W(5)
  ) u_lzc (
      .value(sum[ALIGN_W-1:0]),
      .count(zeros)
  );

  // Clamp the left shift at exponent 1, which leaves a subnormal
  wire [4:0] left = ({3'd0, zeros} > align_room_reg) ? align_room_reg[4:0] : zeros;

  // Register the sum
  reg [SUM_W-1:0] sum_reg;
  reg [4:0] left_reg;
  reg [7:0] sum_room_reg;
  reg [7:0] sum_exp_reg;
  reg sum_sign_reg;
  reg sum_special_reg;
  reg [31:0] sum_special_value_reg;

  always @(posedge clk) begin
    sum_reg               <= sum;
    left_reg              <= left;
    sum_room_reg          <= align_room_reg;
    sum_exp_reg           <= align_exp_reg;
    sum_sign_reg          <= sum_sign;
    sum_special_reg       <= align_special_reg;
    sum_special_value_reg <= align_special_value_reg;
  end

  // Normalise one place right on a carry, else left by the leading zeros
  wire sum_zero = ~|sum_reg;
  wire [ALIGN_W-1:0] shifted_left = sum_reg[ALIGN_W-1:0] << left_reg;
  wire carry = sum_reg[SUM_W-1];
  wire [ALIGN_W-1:0] normal = carry ? {sum_reg[SUM_W-1:2], sum_reg[1] | sum_reg[0]} : shifted_left;
  wire [8:0] exp_base = carry ? {1'b0, sum_exp_reg} : ({1'b0, sum_room_reg} - {4'd0, left_reg});

  // Round to nearest even. The hidden bit carries into the exponent field,
  // and it shares one adder with the rounding bit, since the two never
  // overlap.
  wire round_up = normal[2] & (normal[1] | normal[0] | normal[3]);
  wire [31:0] rounded = {exp_base, normal[25:3]} + {8'd0, normal[26], 22'd0, round_up};
  wire overflow = (rounded[31:23] >= 9'd255);

  // Select the result
  reg [31:0] float_sum;

  always @* begin
    if (sum_special_reg || sum_zero) begin
      float_sum = sum_special_value_reg;
    end else if (overflow) begin
      float_sum = {sum_sign_reg, INF_BITS[30:0]};
    end else begin
      float_sum = {sum_sign_reg, rounded[30:0]};
    end
  end

  always @* begin
    case (func)
      `CEU_ATOM_ADD:  new_value = int_sum;
      `CEU_ATOM_MIN:  new_value = below ? old_value : src1;
      `CEU_ATOM_MAX:  new_value = below ? src1 : old_value;
      `CEU_ATOM_MINU: new_value = below ? old_value : src1;
      `CEU_ATOM_MAXU: new_value = below ? src1 : old_value;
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
