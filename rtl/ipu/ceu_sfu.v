// Special-function unit

`include "ceu_defs.vh"

module ceu_sfu (
    input  wire                   clk,
    // Only RCP to COS reach this unit, so the upper opcode bits are not decoded.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            7:0] in_opcode,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`CEU_DATA_W-1:0] in_data,
    output wire [`CEU_DATA_W-1:0] out_data
);

  // Functions, in opcode order from RCP
  localparam [2:0] FN_RCP = 3'd0;
  localparam [2:0] FN_RSQ = 3'd1;
  localparam [2:0] FN_LG2 = 3'd2;
  localparam [2:0] FN_EX2 = 3'd3;
  localparam [2:0] FN_SIN = 3'd4;
  localparam [2:0] FN_COS = 3'd5;

  // Special results
  localparam [2:0] SPECIAL_NONE = 3'd0;
  localparam [2:0] SPECIAL_NAN = 3'd1;
  localparam [2:0] SPECIAL_POS_INF = 3'd2;
  localparam [2:0] SPECIAL_NEG_INF = 3'd3;
  localparam [2:0] SPECIAL_POS_ZERO = 3'd4;
  localparam [2:0] SPECIAL_NEG_ZERO = 3'd5;

  // Fixed-point formats
  localparam FRACTION = 28;
  localparam OFFSET_W = 18;
  localparam C0_W = 31;
  localparam C1_W = 24;
  localparam C2_W = 17;
  localparam COEFF_W = C0_W + C1_W + C2_W;
  localparam VALUE_W = 37;
  localparam NORM_W = 36;
  localparam PRODUCT_W = 62;
  localparam PHASE_W = 28;
  localparam SHIFT_SPAN = 64;

  // 2^40 / (2 pi)
  localparam TURN_W = 38;
  localparam [TURN_W-1:0] TURN = 38'h28BE60DB94;

  // Exponent offsets of the reductions
  localparam [8:0] EX2_SHIFT_BASE = 9'd133;
  localparam [8:0] PHASE_SHIFT_BASE = 9'd162;
  localparam signed [10:0] RESULT_BIAS = 11'sd134;

  // Count the set bits of a turn constant
  function integer ones;
    input [TURN_W-1:0] value;
    integer i;
    begin
      ones = 0;
      for (i = 0; i < TURN_W; i = i + 1) begin
        ones = ones + value[i];
      end
    end
  endfunction

  // Find a set bit of a turn constant by its number, counted from the lowest
  function integer set_bit;
    input [TURN_W-1:0] value;
    input integer number;
    integer i;
    integer count;
    begin
      set_bit = 0;
      count   = 0;
      for (i = 0; i < TURN_W; i = i + 1) begin
        if (value[i]) begin
          if (count == number) begin
            set_bit = i;
          end
          count = count + 1;
        end
      end
    end
  endfunction

  // Count leading zeros of the normalizer input
  function [5:0] leading_zeros;
    input [NORM_W-1:0] value;
    integer i;
    reg found;
    begin
      leading_zeros = NORM_W[5:0];
      found = 1'b0;
      for (i = NORM_W - 1; i >= 0; i = i - 1) begin
        if (value[i] && !found) begin
          leading_zeros = NORM_W[5:0] - 6'd1 - i[5:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // Unpack and classify the input
  // RCP to COS sit at 0x38 to 0x3D, so the low opcode bits number the function
  wire [2:0] fn = in_opcode[2:0];
  wire sign = in_data[31];
  wire [7:0] exponent = in_data[30:23];
  wire [22:0] fraction = in_data[22:0];
  wire is_zero = exponent == 8'd0;
  wire is_max = exponent == 8'hFF;
  wire is_inf = is_max && (fraction == 23'd0);
  wire is_nan = is_max && (fraction != 23'd0);
  wire [23:0] significand = {1'b1, fraction};

  reg [2:0] special;

  always @* begin
    special = SPECIAL_NONE;
    if (is_nan) begin
      special = SPECIAL_NAN;
    end else begin
      case (fn)
        FN_RCP: begin
          if (is_zero) special = sign ? SPECIAL_NEG_INF : SPECIAL_POS_INF;
          else if (is_inf) special = sign ? SPECIAL_NEG_ZERO : SPECIAL_POS_ZERO;
        end
        FN_RSQ: begin
          if (is_zero) special = sign ? SPECIAL_NEG_INF : SPECIAL_POS_INF;
          else if (sign) special = SPECIAL_NAN;
          else if (is_inf) special = SPECIAL_POS_ZERO;
        end
        FN_LG2: begin
          if (is_zero) special = SPECIAL_NEG_INF;
          else if (sign) special = SPECIAL_NAN;
          else if (is_inf) special = SPECIAL_POS_INF;
        end
        FN_EX2: begin
          // Beyond 2^7 in magnitude the result saturates or underflows
          if (!is_zero && exponent >= 8'd134) special = sign ? SPECIAL_POS_ZERO : SPECIAL_POS_INF;
        end
        default: begin
          if (is_inf) special = SPECIAL_NAN;
        end
      endcase
    end
  end

  // Place the EX2 input as a fixed-point number with 32 fraction bits
  wire [8:0] ex2_shift = EX2_SHIFT_BASE - {1'b0, exponent};
  wire [38:0] ex2_wide = {significand, 15'd0};
  wire [38:0] ex2_magnitude = (is_zero || ex2_shift[8] || ex2_shift > 9'd38) ? 39'd0 :
      (ex2_wide >> ex2_shift[5:0]);

  // Reduce the turn product to carry-save form
  // Each row is the significand shifted to one set bit of the constant.
  // Only the sum and carry are registered here and added in the next stage,
  // because the whole product does not meet the clock from the input port.
  localparam SIG_W = 24;
  localparam TURN_ROWS = ones(TURN);

  wire [TURN_ROWS*PRODUCT_W-1:0] turn_rows;
  wire [          PRODUCT_W-1:0] turn_sum;
  wire [          PRODUCT_W-1:0] turn_carry;

  genvar turn_row;
  generate
    for (turn_row = 0; turn_row < TURN_ROWS; turn_row = turn_row + 1) begin : g_turn_row
      assign turn_rows[turn_row*PRODUCT_W+:PRODUCT_W] =
          {{(PRODUCT_W - SIG_W) {1'b0}}, significand} << set_bit(
          TURN, turn_row
      );
    end
  endgenerate

  ceu_fpu_csa #(
      .ROWS (TURN_ROWS),
      .WIDTH(PRODUCT_W)
  ) u_turn_tree (
      .rows (turn_rows),
      .sum  (turn_sum),
      .carry(turn_carry)
  );

  reg [2:0] fn1_reg;
  reg sign1_reg;
  reg [7:0] exponent1_reg;
  reg [22:0] fraction1_reg;
  reg zero1_reg;
  reg [2:0] special1_reg;
  reg [38:0] ex2_magnitude1_reg;
  reg [PRODUCT_W-1:0] turn_sum1_reg;
  reg [PRODUCT_W-1:0] turn_carry1_reg;

  always @(posedge clk) begin
    fn1_reg <= fn;
    sign1_reg <= sign;
    exponent1_reg <= exponent;
    fraction1_reg <= fraction;
    zero1_reg <= is_zero;
    special1_reg <= special;
    ex2_magnitude1_reg <= ex2_magnitude;
    turn_sum1_reg <= turn_sum;
    turn_carry1_reg <= turn_carry;
  end

  // Sum the turn product and sign the EX2 input
  // The low seven bits only carry the borrow of the negation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [39:0] ex2_fixed = sign1_reg ? (40'd0 - {1'b0, ex2_magnitude1_reg}) : {1'b0, ex2_magnitude1_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  // Add the carry-save turn product
  wire [PRODUCT_W-1:0] turns;

  ceu_fpu_add #(
      .WIDTH(PRODUCT_W)
  ) u_turn_add (
      .a       (turn_sum1_reg),
      .b       (turn_carry1_reg),
      .carry_in(1'b0),
      .sum     (turns)
  );

  reg [2:0] fn2_reg;
  reg sign2_reg;
  reg [7:0] exponent2_reg;
  reg [22:0] fraction2_reg;
  reg zero2_reg;
  reg [2:0] special2_reg;
  reg [39:7] ex2_fixed2_reg;
  reg [PRODUCT_W-1:0] turns2_reg;

  always @(posedge clk) begin
    fn2_reg <= fn1_reg;
    sign2_reg <= sign1_reg;
    exponent2_reg <= exponent1_reg;
    fraction2_reg <= fraction1_reg;
    zero2_reg <= zero1_reg;
    special2_reg <= special1_reg;
    ex2_fixed2_reg <= ex2_fixed[39:7];
    turns2_reg <= turns;
  end

  // Keep the fraction of a turn
  wire [8:0] phase_shift = PHASE_SHIFT_BASE - {1'b0, exponent2_reg};
  wire [SHIFT_SPAN+PHASE_W-1:0] turns_wide = {
    {(SHIFT_SPAN + PHASE_W - PRODUCT_W) {1'b0}}, turns2_reg
  };
  reg [PHASE_W-1:0] phase;

  always @* begin
    if (zero2_reg || phase_shift > 9'd61) begin
      phase = {PHASE_W{1'b0}};
    end else if (phase_shift[8]) begin
      // The phase of an input this large carries no accuracy, so any value will do
      phase = turns2_reg[PHASE_W-1:0];
    end else begin
      phase = turns_wide[{1'b0, phase_shift[5:0]}+:PHASE_W];
    end
    if (fn2_reg == FN_COS) begin
      phase = phase + {2'b01, {(PHASE_W - 2) {1'b0}}};
    end
  end

  reg [        2:0] fn3_reg;
  reg               sign3_reg;
  reg [        7:0] exponent3_reg;
  reg [       22:0] fraction3_reg;
  reg [        2:0] special3_reg;
  reg [       39:7] ex2_fixed3_reg;
  reg [PHASE_W-1:0] phase3_reg;

  always @(posedge clk) begin
    fn3_reg <= fn2_reg;
    sign3_reg <= sign2_reg;
    exponent3_reg <= exponent2_reg;
    fraction3_reg <= fraction2_reg;
    special3_reg <= special2_reg;
    ex2_fixed3_reg <= ex2_fixed2_reg;
    phase3_reg <= phase;
  end

  // Form table index, offset, scale and sign
  wire signed [8:0] unbiased = $signed({1'b0, exponent3_reg}) - 9'sd127;
  wire [25:1] quarter = phase3_reg[PHASE_W-3:1] ^ {25{phase3_reg[PHASE_W-2]}};

  reg [7:0] index;
  reg [OFFSET_W-1:0] offset;
  reg signed [9:0] scale;
  reg result_sign;

  always @* begin
    index = {1'b0, fraction3_reg[22:16]};
    offset = {fraction3_reg[15:0], 2'b00};
    scale = 10'sd0;
    result_sign = 1'b0;
    case (fn3_reg)
      FN_RCP: begin
        scale = -{unbiased[8], unbiased};
        result_sign = sign3_reg;
      end
      FN_RSQ: begin
        index = {~exponent3_reg[0], fraction3_reg[22:16]};
        scale = -{unbiased[8], unbiased[8], unbiased[8:1]};
      end
      FN_EX2: begin
        index  = {1'b0, ex2_fixed3_reg[31:25]};
        offset = ex2_fixed3_reg[24:7];
        scale  = {{2{ex2_fixed3_reg[39]}}, ex2_fixed3_reg[39:32]};
      end
      FN_SIN, FN_COS: begin
        index = {1'b0, quarter[25:19]};
        offset = quarter[18:1];
        result_sign = phase3_reg[PHASE_W-1] ^ ((fn3_reg == FN_SIN) & sign3_reg);
      end
      default: begin
      end
    endcase
  end

  reg        [         2:0] fn4_reg;
  reg        [         7:0] index4_reg;
  reg        [OFFSET_W-1:0] offset4_reg;
  reg signed [         9:0] scale4_reg;
  reg signed [         8:0] unbiased4_reg;
  reg                       sign4_reg;
  reg        [         2:0] special4_reg;

  always @(posedge clk) begin
    fn4_reg <= fn3_reg;
    index4_reg <= index;
    offset4_reg <= offset;
    scale4_reg <= scale;
    unbiased4_reg <= unbiased;
    sign4_reg <= result_sign;
    special4_reg <= special3_reg;
  end

  // Look up the coefficients
  wire [COEFF_W-1:0] coeff_rcp;
  wire [COEFF_W-1:0] coeff_rsq;
  wire [COEFF_W-1:0] coeff_lg2;
  wire [COEFF_W-1:0] coeff_ex2;
  wire [COEFF_W-1:0] coeff_sin;

  ceu_sfu_table_rcp u_table_rcp (
      .index(index4_reg[6:0]),
      .coeff(coeff_rcp)
  );

  ceu_sfu_table_rsq u_table_rsq (
      .index(index4_reg),
      .coeff(coeff_rsq)
  );

  ceu_sfu_table_lg2 u_table_lg2 (
      .index(index4_reg[6:0]),
      .coeff(coeff_lg2)
  );

  ceu_sfu_table_ex2 u_table_ex2 (
      .index(index4_reg[6:0]),
      .coeff(coeff_ex2)
  );

  ceu_sfu_table_sin u_table_sin (
      .index(index4_reg[6:0]),
      .coeff(coeff_sin)
  );

  reg [COEFF_W-1:0] coeff;

  always @* begin
    case (fn4_reg)
      FN_RCP:  coeff = coeff_rcp;
      FN_RSQ:  coeff = coeff_rsq;
      FN_LG2:  coeff = coeff_lg2;
      FN_EX2:  coeff = coeff_ex2;
      default: coeff = coeff_sin;
    endcase
  end

  reg        [         2:0] fn5_reg;
  reg signed [    C0_W-1:0] c0_5_reg;
  reg signed [    C1_W-1:0] c1_5_reg;
  reg signed [    C2_W-1:0] c2_5_reg;
  reg        [OFFSET_W-1:0] offset5_reg;
  reg signed [         9:0] scale5_reg;
  reg signed [         8:0] unbiased5_reg;
  reg                       sign5_reg;
  reg        [         2:0] special5_reg;

  always @(posedge clk) begin
    fn5_reg <= fn4_reg;
    c0_5_reg <= coeff[COEFF_W-1-:C0_W];
    c1_5_reg <= coeff[C1_W+C2_W-1-:C1_W];
    c2_5_reg <= coeff[C2_W-1:0];
    offset5_reg <= offset4_reg;
    scale5_reg <= scale4_reg;
    unbiased5_reg <= unbiased4_reg;
    sign5_reg <= sign4_reg;
    special5_reg <= special4_reg;
  end

  // Evaluate c0 + (c1 + c2*d)*d
  wire signed [     OFFSET_W:0] offset_signed = {1'b0, offset5_reg};
  // Keep the integer part of c2*d, the low bits are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [C2_W+OFFSET_W:0] curve_product = c2_5_reg * offset_signed;
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [            2:0] fn6_reg;
  reg signed  [       C0_W-1:0] c0_6_reg;
  reg signed  [       C1_W-1:0] c1_6_reg;
  reg signed  [       C2_W-1:0] curve6_reg;
  reg         [   OFFSET_W-1:0] offset6_reg;
  reg signed  [            9:0] scale6_reg;
  reg signed  [            8:0] unbiased6_reg;
  reg                           sign6_reg;
  reg         [            2:0] special6_reg;

  always @(posedge clk) begin
    fn6_reg <= fn5_reg;
    c0_6_reg <= c0_5_reg;
    c1_6_reg <= c1_5_reg;
    curve6_reg <= curve_product[C2_W+OFFSET_W-1:OFFSET_W];
    offset6_reg <= offset5_reg;
    scale6_reg <= scale5_reg;
    unbiased6_reg <= unbiased5_reg;
    sign6_reg <= sign5_reg;
    special6_reg <= special5_reg;
  end

  reg        [         2:0] fn7_reg;
  reg signed [    C0_W-1:0] c0_7_reg;
  reg signed [      C1_W:0] slope7_reg;
  reg        [OFFSET_W-1:0] offset7_reg;
  reg signed [         9:0] scale7_reg;
  reg signed [         8:0] unbiased7_reg;
  reg                       sign7_reg;
  reg        [         2:0] special7_reg;

  always @(posedge clk) begin
    fn7_reg <= fn6_reg;
    c0_7_reg <= c0_6_reg;
    slope7_reg <= {c1_6_reg[C1_W-1], c1_6_reg} + {{(C1_W + 1 - C2_W) {curve6_reg[C2_W-1]}}, curve6_reg};
    offset7_reg <= offset6_reg;
    scale7_reg <= scale6_reg;
    unbiased7_reg <= unbiased6_reg;
    sign7_reg <= sign6_reg;
    special7_reg <= special6_reg;
  end

  // Reduce (c1 + c2*d)*d + c0 to carry-save form
  // The second multiply, c0 and the LG2 exponent are summed as rows of one
  // tree, with c0 and the exponent placed above the offset fraction bits.
  // Only the sum and carry are registered here and added in the next stage,
  // because a tree and an adder in one stage missed the clock in the tops.
  // The slope is sign extended, so the sum modulo 2^TERM_W is exact.
  localparam TERM_W = VALUE_W + OFFSET_W;
  localparam TERM_ROWS = OFFSET_W + 2;

  wire signed [VALUE_W-1:0] integer_part = (fn7_reg == FN_LG2) ?
      {unbiased7_reg, {FRACTION{1'b0}}} : {VALUE_W{1'b0}};
  wire [VALUE_W-1:0] c0_wide = {{(VALUE_W - C0_W) {c0_7_reg[C0_W-1]}}, c0_7_reg};
  wire [TERM_W-1:0] slope_wide = {{(TERM_W - C1_W - 1) {slope7_reg[C1_W]}}, slope7_reg};
  wire [TERM_ROWS*TERM_W-1:0] term_rows;
  wire [TERM_W-1:0] term_sum;
  wire [TERM_W-1:0] term_carry;

  genvar row;
  generate
    for (row = 0; row < OFFSET_W; row = row + 1) begin : g_row
      assign term_rows[row*TERM_W+:TERM_W] = (slope_wide & {TERM_W{offset7_reg[row]}}) << row;
    end
  endgenerate

  assign term_rows[OFFSET_W*TERM_W+:TERM_W] = {c0_wide, {OFFSET_W{1'b0}}};
  assign term_rows[(OFFSET_W+1)*TERM_W+:TERM_W] = {integer_part, {OFFSET_W{1'b0}}};

  ceu_fpu_csa #(
      .ROWS (TERM_ROWS),
      .WIDTH(TERM_W)
  ) u_term_tree (
      .rows (term_rows),
      .sum  (term_sum),
      .carry(term_carry)
  );

  reg        [       2:0] fn8_reg;
  reg        [TERM_W-1:0] term_sum8_reg;
  reg        [TERM_W-1:0] term_carry8_reg;
  reg signed [       9:0] scale8_reg;
  reg                     sign8_reg;
  reg        [       2:0] special8_reg;

  always @(posedge clk) begin
    fn8_reg <= fn7_reg;
    term_sum8_reg <= term_sum;
    term_carry8_reg <= term_carry;
    scale8_reg <= scale7_reg;
    sign8_reg <= sign7_reg;
    special8_reg <= special7_reg;
  end

  // Add the carry-save value
  // The offset fraction bits of the sum are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_W-1:0] term;
  /* verilator lint_on UNUSEDSIGNAL */

  ceu_fpu_add #(
      .WIDTH(TERM_W)
  ) u_term_add (
      .a       (term_sum8_reg),
      .b       (term_carry8_reg),
      .carry_in(1'b0),
      .sum     (term)
  );

  wire signed [VALUE_W-1:0] value = term[TERM_W-1:OFFSET_W];

  reg [2:0] fn9_reg;
  reg signed [VALUE_W-1:0] value9_reg;
  reg signed [9:0] scale9_reg;
  reg sign9_reg;
  reg [2:0] special9_reg;

  always @(posedge clk) begin
    fn9_reg <= fn8_reg;
    value9_reg <= value;
    scale9_reg <= scale8_reg;
    sign9_reg <= sign8_reg;
    special9_reg <= special8_reg;
  end

  // Normalize, round and pack
  // Take the ones' complement of a negative value. The missing unit is 2^-28,
  // far below every bound.
  wire value_negative = value9_reg[VALUE_W-1];
  wire [NORM_W-1:0] magnitude = value_negative ? ~value9_reg[NORM_W-1:0] : value9_reg[NORM_W-1:0];

  reg [2:0] fn10_reg;
  reg [NORM_W-1:0] magnitude10_reg;
  reg [5:0] zeros10_reg;
  reg signed [9:0] scale10_reg;
  reg sign10_reg;
  reg [2:0] special10_reg;

  always @(posedge clk) begin
    fn10_reg <= fn9_reg;
    magnitude10_reg <= magnitude;
    zeros10_reg <= leading_zeros(magnitude);
    scale10_reg <= scale9_reg;
    sign10_reg <= sign9_reg ^ value_negative;
    special10_reg <= special9_reg;
  end

  wire [NORM_W-1:0] normalized = magnitude10_reg << zeros10_reg;
  wire [24:0] rounded = {1'b0, normalized[NORM_W-1:NORM_W-24]} + {24'd0, normalized[NORM_W-25]};
  wire signed [10:0] biased = RESULT_BIAS + {scale10_reg[9], scale10_reg} - $signed(
      {5'd0, zeros10_reg}
  ) + $signed(
      {10'd0, rounded[24]}
  );

  reg [2:0] fn11_reg;
  reg [22:0] mantissa11_reg;
  reg signed [10:0] biased11_reg;
  reg empty11_reg;
  reg sign11_reg;
  reg [2:0] special11_reg;

  always @(posedge clk) begin
    fn11_reg <= fn10_reg;
    mantissa11_reg <= rounded[24] ? rounded[23:1] : rounded[22:0];
    biased11_reg <= biased;
    empty11_reg <= magnitude10_reg == {NORM_W{1'b0}};
    sign11_reg <= sign10_reg;
    special11_reg <= special10_reg;
  end

  reg [31:0] packed_result;
  reg        final_sign;

  always @* begin
    final_sign = (fn11_reg == FN_EX2) ? 1'b0 : sign11_reg;
    case (special11_reg)
      SPECIAL_NAN: packed_result = 32'h7FC0_0000;
      SPECIAL_POS_INF: packed_result = 32'h7F80_0000;
      SPECIAL_NEG_INF: packed_result = 32'hFF80_0000;
      SPECIAL_POS_ZERO: packed_result = 32'h0000_0000;
      SPECIAL_NEG_ZERO: packed_result = 32'h8000_0000;
      default: begin
        if (empty11_reg || biased11_reg <= 11'sd0) begin
          packed_result = {final_sign, 31'd0};
        end else if (biased11_reg >= 11'sd255) begin
          packed_result = {final_sign, 8'hFF, 23'd0};
        end else begin
          packed_result = {final_sign, biased11_reg[7:0], mantissa11_reg};
        end
      end
    endcase
  end

  reg [31:0] result12_reg;

  always @(posedge clk) begin
    result12_reg <= packed_result;
  end

  assign out_data = result12_reg;

endmodule
