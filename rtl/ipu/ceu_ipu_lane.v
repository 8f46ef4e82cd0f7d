// Integer pipe lane

`include "ceu_defs.vh"

module ceu_ipu_lane (
    input  wire                   clk,
    input  wire [            7:0] in_opcode,
    input  wire [            3:0] in_func,
    input  wire                   in_imm,
    input  wire                   in_subtract,
    input  wire                   in_signed_high,
    input  wire [`CEU_DATA_W-1:0] in_a,
    input  wire [`CEU_DATA_W-1:0] in_b,
    input  wire [`CEU_DATA_W-1:0] in_c,
    input  wire                   in_pred,
    output wire [`CEU_DATA_W-1:0] out_data
);

  localparam WORD = `CEU_DATA_W;
  localparam HALF = `CEU_DATA_W / 2;

  // Result selects
  localparam [1:0] PICK_ALU = 2'd0;
  localparam [1:0] PICK_LOW = 2'd1;
  localparam [1:0] PICK_HIGH = 2'd2;
  localparam [1:0] PICK_MAD = 2'd3;

  // Stage 2 registers
  reg  [     1:0] pick2_reg;
  reg  [WORD-1:0] alu2_reg;
  reg  [WORD-1:0] c2_reg;
  reg  [WORD-1:0] pp_ll2_reg;
  reg  [WORD-1:0] pp_lh2_reg;
  reg  [WORD-1:0] pp_hl2_reg;
  reg  [WORD-1:0] pp_hh2_reg;
  reg  [WORD-1:0] fix2_reg;

  // Stage 3 registers
  reg  [     1:0] pick3_reg;
  reg  [WORD-1:0] alu3_reg;
  reg  [WORD-1:0] c3_reg;
  reg  [WORD-1:0] low3_reg;
  reg             carry3_reg;
  reg  [WORD-1:0] high3_reg;
  reg  [WORD-1:0] fix3_reg;

  // Stage 4 register
  reg  [WORD-1:0] result4_reg;

  // Compare both ways once, taking less from the borrow of a - b
  wire            unsigned_form = in_func[`CEU_FUNC_UNSIGNED];
  wire [WORD-1:0] a_key = {in_a[WORD-1] ^ ~unsigned_form, in_a[WORD-2:0]};
  wire [WORD-1:0] b_key = {in_b[WORD-1] ^ ~unsigned_form, in_b[WORD-2:0]};
  wire [  WORD:0] key_diff;

  ceu_fpu_add #(
      .WIDTH(WORD + 1)
  ) u_compare (
      .a       ({1'b0, a_key}),
      .b       ({1'b1, ~b_key}),
      .carry_in(1'b1),
      .sum     (key_diff)
  );

  wire            less = key_diff[WORD];
  wire            equal = in_a == in_b;
  wire [     4:0] shift = in_b[4:0];

  // Add or subtract in one prefix adder, steered by the decoded subtract
  wire [WORD-1:0] add_result;

  ceu_fpu_add #(
      .WIDTH(WORD)
  ) u_add (
      .a       (in_a),
      .b       (in_b ^ {WORD{in_subtract}}),
      .carry_in(in_subtract),
      .sum     (add_result)
  );

  reg             condition;
  reg  [WORD-1:0] alu_result;
  reg  [     1:0] pick;

  always @* begin
    case (in_func[2:0])
      `CEU_CMP_EQ: condition = equal;
      `CEU_CMP_NE: condition = ~equal;
      `CEU_CMP_LT: condition = less;
      `CEU_CMP_LE: condition = less | equal;
      `CEU_CMP_GT: condition = ~(less | equal);
      `CEU_CMP_GE: condition = ~less;
      default: condition = 1'b0;
    endcase
  end

  // Compute the single-cycle operations
  always @* begin
    pick = PICK_ALU;
    case (in_opcode)
      `CEU_OP_IADD, `CEU_OP_ISUB: alu_result = add_result;
      `CEU_OP_AND: alu_result = in_a & in_b;
      `CEU_OP_OR: alu_result = in_a | in_b;
      `CEU_OP_XOR: alu_result = in_a ^ in_b;
      `CEU_OP_SHL: alu_result = in_a << shift;
      `CEU_OP_SHR: alu_result = in_a >> shift;
      `CEU_OP_SAR: alu_result = $signed(in_a) >>> shift;
      `CEU_OP_IMIN: alu_result = less ? in_a : in_b;
      `CEU_OP_IMAX: alu_result = less ? in_b : in_a;
      `CEU_OP_ICMP: alu_result = {{(WORD - 1) {1'b0}}, condition};
      `CEU_OP_SEL: alu_result = in_pred ? in_a : in_b;
      `CEU_OP_MOV: alu_result = in_imm ? in_b : in_a;
      `CEU_OP_S2R: alu_result = in_a;
      `CEU_OP_IMUL: begin
        alu_result = {WORD{1'b0}};
        pick = PICK_LOW;
      end
      `CEU_OP_IMULHI: begin
        alu_result = {WORD{1'b0}};
        pick = PICK_HIGH;
      end
      `CEU_OP_IMAD: begin
        alu_result = {WORD{1'b0}};
        pick = PICK_MAD;
      end
      default: alu_result = {WORD{1'b0}};
    endcase
  end

  // Form 16x16 partial products in carry-save trees
  wire [WORD-1:0] pp_ll;
  wire [WORD-1:0] pp_lh;
  wire [WORD-1:0] pp_hl;
  wire [WORD-1:0] pp_hh;

  ceu_fpu_mul #(
      .A_W(HALF),
      .B_W(HALF)
  ) u_mul_ll (
      .a      (in_a[HALF-1:0]),
      .b      (in_b[HALF-1:0]),
      .product(pp_ll)
  );

  ceu_fpu_mul #(
      .A_W(HALF),
      .B_W(HALF)
  ) u_mul_lh (
      .a      (in_a[HALF-1:0]),
      .b      (in_b[WORD-1:HALF]),
      .product(pp_lh)
  );

  ceu_fpu_mul #(
      .A_W(HALF),
      .B_W(HALF)
  ) u_mul_hl (
      .a      (in_a[WORD-1:HALF]),
      .b      (in_b[HALF-1:0]),
      .product(pp_hl)
  );

  ceu_fpu_mul #(
      .A_W(HALF),
      .B_W(HALF)
  ) u_mul_hh (
      .a      (in_a[WORD-1:HALF]),
      .b      (in_b[WORD-1:HALF]),
      .product(pp_hh)
  );

  // Form the signed correction of the high word
  wire [WORD-1:0] fix_a = (in_signed_high & in_a[WORD-1]) ? in_b : {WORD{1'b0}};
  wire [WORD-1:0] fix_b = (in_signed_high & in_b[WORD-1]) ? in_a : {WORD{1'b0}};
  wire [WORD-1:0] fix;

  ceu_fpu_add #(
      .WIDTH(WORD)
  ) u_fix (
      .a       (fix_a),
      .b       (fix_b),
      .carry_in(1'b0),
      .sum     (fix)
  );

  always @(posedge clk) begin
    pick2_reg <= pick;
    alu2_reg <= alu_result;
    c2_reg <= in_c;
    pp_ll2_reg <= pp_ll;
    pp_lh2_reg <= pp_lh;
    pp_hl2_reg <= pp_hl;
    pp_hh2_reg <= pp_hh;
    fix2_reg <= fix;
  end

  // Add the middle terms into both halves
  wire [WORD:0] mid_sum;
  wire [WORD:0] low_sum;
  wire [WORD-1:0] high_sum;

  ceu_fpu_add #(
      .WIDTH(WORD + 1)
  ) u_mid (
      .a       ({1'b0, pp_lh2_reg}),
      .b       ({1'b0, pp_hl2_reg}),
      .carry_in(1'b0),
      .sum     (mid_sum)
  );

  ceu_fpu_add #(
      .WIDTH(WORD + 1)
  ) u_low (
      .a       ({1'b0, pp_ll2_reg}),
      .b       ({1'b0, mid_sum[HALF-1:0], {HALF{1'b0}}}),
      .carry_in(1'b0),
      .sum     (low_sum)
  );

  ceu_fpu_add #(
      .WIDTH(WORD)
  ) u_high (
      .a       (pp_hh2_reg),
      .b       ({{(HALF - 1) {1'b0}}, mid_sum[WORD:HALF]}),
      .carry_in(1'b0),
      .sum     (high_sum)
  );

  always @(posedge clk) begin
    pick3_reg <= pick2_reg;
    alu3_reg <= alu2_reg;
    c3_reg <= c2_reg;
    low3_reg <= low_sum[WORD-1:0];
    carry3_reg <= low_sum[WORD];
    high3_reg <= high_sum;
    fix3_reg <= fix2_reg;
  end

  // Finish the product and pick the result. The high word takes
  // high - fix + carry as high + ~fix + carry + 1, with the carry folded in
  // carry-save form.
  wire [WORD-1:0] high_x = high3_reg;
  wire [WORD-1:0] high_y = ~fix3_reg;
  wire [WORD-1:0] high_z = {{(WORD - 1) {1'b0}}, carry3_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  // The carry out of the top bit falls outside the word.
  wire [WORD-1:0] high_carry = (high_x & high_y) | (high_x & high_z) | (high_y & high_z);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD-1:0] high;
  wire [WORD-1:0] mad;

  ceu_fpu_add #(
      .WIDTH(WORD)
  ) u_finish_high (
      .a       (high_x ^ high_y ^ high_z),
      .b       ({high_carry[WORD-2:0], 1'b0}),
      .carry_in(1'b1),
      .sum     (high)
  );

  ceu_fpu_add #(
      .WIDTH(WORD)
  ) u_mad (
      .a       (low3_reg),
      .b       (c3_reg),
      .carry_in(1'b0),
      .sum     (mad)
  );

  always @(posedge clk) begin
    case (pick3_reg)
      PICK_LOW:  result4_reg <= low3_reg;
      PICK_HIGH: result4_reg <= high;
      PICK_MAD:  result4_reg <= mad;
      default:   result4_reg <= alu3_reg;
    endcase
  end

  assign out_data = result4_reg;

endmodule
