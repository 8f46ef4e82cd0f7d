// Integer pipe lane

`include "ceu_defs.vh"

module ceu_ipu_lane (
    input  wire                   clk,
    input  wire [            7:0] in_opcode,
    input  wire [            3:0] in_func,
    input  wire                   in_imm,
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

  // Compare both ways once
  wire            unsigned_form = in_func[`CEU_FUNC_UNSIGNED];
  wire [WORD-1:0] a_key = {in_a[WORD-1] ^ ~unsigned_form, in_a[WORD-2:0]};
  wire [WORD-1:0] b_key = {in_b[WORD-1] ^ ~unsigned_form, in_b[WORD-2:0]};
  wire            less = a_key < b_key;
  wire            equal = in_a == in_b;
  wire [     4:0] shift = in_b[4:0];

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
      `CEU_OP_IADD: alu_result = in_a + in_b;
      `CEU_OP_ISUB: alu_result = in_a - in_b;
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

  // Form 16x16 partial products and the signed correction
  wire signed_high = (in_opcode == `CEU_OP_IMULHI) & ~unsigned_form;
  wire [WORD-1:0] fix_a = (signed_high & in_a[WORD-1]) ? in_b : {WORD{1'b0}};
  wire [WORD-1:0] fix_b = (signed_high & in_b[WORD-1]) ? in_a : {WORD{1'b0}};

  always @(posedge clk) begin
    pick2_reg <= pick;
    alu2_reg <= alu_result;
    c2_reg <= in_c;
    pp_ll2_reg <= in_a[HALF-1:0] * in_b[HALF-1:0];
    pp_lh2_reg <= in_a[HALF-1:0] * in_b[WORD-1:HALF];
    pp_hl2_reg <= in_a[WORD-1:HALF] * in_b[HALF-1:0];
    pp_hh2_reg <= in_a[WORD-1:HALF] * in_b[WORD-1:HALF];
    fix2_reg <= fix_a + fix_b;
  end

  // Add the middle terms into both halves
  wire [WORD:0] mid_sum = {1'b0, pp_lh2_reg} + {1'b0, pp_hl2_reg};
  wire [WORD:0] low_sum = {1'b0, pp_ll2_reg} + {1'b0, mid_sum[HALF-1:0], {HALF{1'b0}}};

  always @(posedge clk) begin
    pick3_reg <= pick2_reg;
    alu3_reg <= alu2_reg;
    c3_reg <= c2_reg;
    low3_reg <= low_sum[WORD-1:0];
    carry3_reg <= low_sum[WORD];
    high3_reg <= pp_hh2_reg + {{(HALF - 1) {1'b0}}, mid_sum[WORD:HALF]};
    fix3_reg <= fix2_reg;
  end

  // Finish the product and pick the result
  wire [WORD-1:0] high = high3_reg - fix3_reg + {{(WORD - 1) {1'b0}}, carry3_reg};
  wire [WORD-1:0] mad = low3_reg + c3_reg;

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
