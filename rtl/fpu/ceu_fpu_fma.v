// Fused multiply-add datapath

module ceu_fpu_fma #(
    parameter EXP_W   = 8,
    parameter FRAC_W  = 23,
    parameter SLICE_W = 12,
    parameter DEEP    = 0
) (
    input                   clk,
    input  [EXP_W+FRAC_W:0] a,
    input  [EXP_W+FRAC_W:0] b,
    input  [EXP_W+FRAC_W:0] c,
    output [EXP_W+FRAC_W:0] result
);

  localparam FP_W = EXP_W + FRAC_W + 1;
  localparam MAN_W = FRAC_W + 1;
  localparam PROD_W = 2 * MAN_W;
  localparam GUARD_W = MAN_W + 1;
  localparam WIN_W = 3 * MAN_W + 3 + GUARD_W;
  localparam EXT_W = 2 * WIN_W;
  localparam SLICES = (MAN_W + SLICE_W - 1) / SLICE_W;
  localparam XW = EXP_W + 3;
  localparam SH_W = $clog2(EXT_W + 1);
  localparam LZ_W = $clog2(WIN_W + 1);
  localparam BIAS = (1 << (EXP_W - 1)) - 1;

  localparam signed [XW-1:0] ALIGN_BASE = MAN_W + 4 - BIAS;
  localparam signed [XW-1:0] TOP_BASE = WIN_W - 1 - GUARD_W - BIAS - 2 * FRAC_W;
  localparam signed [XW-1:0] LEAD_BASE = TOP_BASE - ALIGN_BASE;
  localparam [XW-1:0] ALIGN_ONE = ALIGN_BASE + 1;
  localparam DROP = EXT_W - MAN_W - WIN_W;
  localparam signed [XW-1:0] MAX_ALIGN = EXT_W - MAN_W;
  localparam signed [XW-1:0] EXP_MAX = (1 << EXP_W) - 1;
  localparam signed [XW-1:0] WIN_X = WIN_W;
  localparam signed [XW-1:0] ONE_X = 1;
  localparam [FP_W-1:0] CANON_NAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam [EXP_W-1:0] EXP_ONES = {EXP_W{1'b1}};
  localparam [FRAC_W-1:0] FRAC_ZERO = {FRAC_W{1'b0}};

  // Unpack the operands

  wire             sign_a;
  wire             sign_b;
  wire             sign_c;
  wire [EXP_W-1:0] exp_a;
  wire [EXP_W-1:0] exp_b;
  wire [EXP_W-1:0] exp_c;
  wire [MAN_W-1:0] man_a;
  wire [MAN_W-1:0] man_b;
  wire [MAN_W-1:0] man_c;
  wire             zero_a;
  wire             zero_b;
  wire             zero_c;
  wire             inf_a;
  wire             inf_b;
  wire             inf_c;
  wire             nan_a;
  wire             nan_b;
  wire             nan_c;

  ceu_fpu_unpack #(
      .EXP_W (EXP_W),
      .FRAC_W(FRAC_W)
  ) u_unpack_a (
      .value   (a),
      .sign    (sign_a),
      .exponent(exp_a),
      .mantissa(man_a),
      .is_zero (zero_a),
      .is_inf  (inf_a),
      .is_nan  (nan_a)
  );

  ceu_fpu_unpack #(
      .EXP_W (EXP_W),
      .FRAC_W(FRAC_W)
  ) u_unpack_b (
      .value   (b),
      .sign    (sign_b),
      .exponent(exp_b),
      .mantissa(man_b),
      .is_zero (zero_b),
      .is_inf  (inf_b),
      .is_nan  (nan_b)
  );

  ceu_fpu_unpack #(
      .EXP_W (EXP_W),
      .FRAC_W(FRAC_W)
  ) u_unpack_c (
      .value   (c),
      .sign    (sign_c),
      .exponent(exp_c),
      .mantissa(man_c),
      .is_zero (zero_c),
      .is_inf  (inf_c),
      .is_nan  (nan_c)
  );

  // Resolve NaN, infinity and zero products
  wire prod_sign = sign_a ^ sign_b;
  wire prod_inf = inf_a | inf_b;
  wire prod_zero = zero_a | zero_b;
  wire invalid = nan_a | nan_b | nan_c | (inf_a & zero_b) | (zero_a & inf_b) |
      (prod_inf & inf_c & (prod_sign ^ sign_c));
  wire special_s1 = invalid | prod_inf | inf_c | prod_zero;

  reg [FP_W-1:0] special_value_s1;

  always @* begin
    if (invalid) begin
      special_value_s1 = CANON_NAN;
    end else if (prod_inf) begin
      special_value_s1 = {prod_sign, EXP_ONES, FRAC_ZERO};
    end else if (inf_c) begin
      special_value_s1 = {sign_c, EXP_ONES, FRAC_ZERO};
    end else if (zero_c) begin
      special_value_s1 = {prod_sign & sign_c, {(FP_W - 1) {1'b0}}};
    end else begin
      special_value_s1 = c;
    end
  end

  // Multiply by slices of the second mantissa. Each slice stays in
  // carry-save form, so that no carry runs along the word before the last
  // stage of the product.
  wire [2*SLICES*PROD_W-1:0] partial_s1;

  genvar slice;
  genvar row;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam LOW = slice * SLICE_W;
      localparam PART_W = (MAN_W - LOW < SLICE_W) ? MAN_W - LOW : SLICE_W;
      wire [PART_W*PROD_W-1:0] rows;

      for (row = 0; row < PART_W; row = row + 1) begin : g_row
        wire [PROD_W-1:0] multiplicand = {{(PROD_W - MAN_W) {1'b0}}, man_a};
        assign rows[row*PROD_W+:PROD_W] = (multiplicand & {PROD_W{man_b[LOW+row]}}) << (LOW + row);
      end

      ceu_fpu_csa #(
          .ROWS (PART_W),
          .WIDTH(PROD_W)
      ) u_tree (
          .rows (rows),
          .sum  (partial_s1[2*slice*PROD_W+:PROD_W]),
          .carry(partial_s1[(2*slice+1)*PROD_W+:PROD_W])
      );
    end
  endgenerate

  // Compute the addend shift as a + b + ~c + ALIGN_BASE + 1 in one prefix
  // adder. When the addend leads, the window exponent top - align reduces to
  // c + TOP_BASE - ALIGN_BASE, which needs no shift.
  wire [XW-1:0] exp_a_x = {3'b000, exp_a};
  wire [XW-1:0] exp_b_x = {3'b000, exp_b};
  wire [XW-1:0] exp_c_x = {3'b000, exp_c};
  wire [XW-1:0] align_sum;
  wire [XW-1:0] align_carry;
  wire [XW-1:0] align_raw;

  ceu_fpu_csa #(
      .ROWS (4),
      .WIDTH(XW)
  ) u_align_tree (
      .rows ({ALIGN_ONE, ~exp_c_x, exp_b_x, exp_a_x}),
      .sum  (align_sum),
      .carry(align_carry)
  );

  ceu_fpu_add #(
      .WIDTH(XW)
  ) u_align (
      .a       (align_sum),
      .b       (align_carry),
      .carry_in(1'b0),
      .sum     (align_raw)
  );

  wire signed [XW-1:0] align_s1 = $signed(align_raw);
  wire signed [XW-1:0] top_s1 = $signed(exp_a_x) + $signed(exp_b_x) + TOP_BASE;
  wire signed [XW-1:0] lead_top_s1 = $signed(exp_c_x) + LEAD_BASE;

  // Register the partial products in the deep pipeline only
  localparam EARLY_W = 2 * SLICES * PROD_W + MAN_W + 3 * XW + 5 + FP_W;

  wire [2*SLICES*PROD_W-1:0] partial_s2;
  wire [MAN_W-1:0] man_c_s2;
  wire signed [XW-1:0] align_s2;
  wire signed [XW-1:0] top_s2;
  wire signed [XW-1:0] lead_top_s2;
  wire sub_s2;
  wire prod_sign_s2;
  wire sign_c_s2;
  wire zero_c_s2;
  wire special_s2;
  wire [FP_W-1:0] special_value_s2;

  ceu_fpu_stage #(
      .WIDTH (EARLY_W),
      .ENABLE(DEEP)
  ) u_stage_early (
      .clk(clk),
      .d({
        partial_s1,
        man_c,
        align_s1,
        top_s1,
        lead_top_s1,
        prod_sign ^ sign_c,
        prod_sign,
        sign_c,
        zero_c,
        special_s1,
        special_value_s1
      }),
      .q({
        partial_s2,
        man_c_s2,
        align_s2,
        top_s2,
        lead_top_s2,
        sub_s2,
        prod_sign_s2,
        sign_c_s2,
        zero_c_s2,
        special_s2,
        special_value_s2
      })
  );

  // Reduce the slices to two rows
  wire [PROD_W-1:0] prod_sum_s2;
  wire [PROD_W-1:0] prod_carry_s2;

  ceu_fpu_csa #(
      .ROWS (2 * SLICES),
      .WIDTH(PROD_W)
  ) u_slice_tree (
      .rows (partial_s2),
      .sum  (prod_sum_s2),
      .carry(prod_carry_s2)
  );

  // Add the low half of the product rows ahead of the deep pipeline's
  // register, so that each of its stages takes half of the carry
  localparam LOW_W = PROD_W / 2;
  localparam HIGH_W = PROD_W - LOW_W;
  localparam PROD_PART_W = DEEP ? 2 * HIGH_W + LOW_W + 1 : 2 * PROD_W;

  wire [PROD_PART_W-1:0] prod_part_s2;

  generate
    if (DEEP != 0) begin : g_low_add
      wire [LOW_W:0] low_total;

      ceu_fpu_add #(
          .WIDTH(LOW_W + 1)
      ) u_low (
          .a       ({1'b0, prod_sum_s2[LOW_W-1:0]}),
          .b       ({1'b0, prod_carry_s2[LOW_W-1:0]}),
          .carry_in(1'b0),
          .sum     (low_total)
      );

      assign prod_part_s2 = {prod_sum_s2[PROD_W-1:LOW_W], prod_carry_s2[PROD_W-1:LOW_W], low_total};
    end else begin : g_rows
      assign prod_part_s2 = {prod_sum_s2, prod_carry_s2};
    end
  endgenerate

  // Shift the addend by the raw shift and clamp after the shifter. A
  // negative shift keeps the addend at the top of the window, and the
  // window exponent then follows the addend.
  wire align_neg = align_s2[XW-1];
  wire align_big = align_s2 > MAX_ALIGN;
  wire [WIN_W-1:0] addend_top = {man_c_s2, {(WIN_W - MAN_W) {1'b0}}};
  wire [WIN_W-1:0] addend_shifted = addend_top >> align_s2[SH_W-1:0];
  wire [WIN_W-1:0] addend_win_s2 = align_neg ? addend_top :
      align_big ? {WIN_W{1'b0}} : addend_shifted;
  wire signed [XW-1:0] top_adj_s2 = (align_neg & ~zero_c_s2) ? lead_top_s2 : top_s2;

  // Take the sticky bit from the addend bits that the clamped shift moves
  // below the window. Bit k falls there when the shift passes k + DROP, which
  // compares against constants instead of waiting for the shifter.
  wire [MAN_W-1:0] addend_lost;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < MAN_W; bit_index = bit_index + 1) begin : g_lost
      localparam signed [XW-1:0] EDGE = bit_index + DROP;
      assign addend_lost[bit_index] = man_c_s2[bit_index] & (align_s2 > EDGE);
    end
  endgenerate

  wire addend_sticky_s2 = |addend_lost;

  // Split the product sum for the deep pipeline
  localparam MID_W = PROD_PART_W + WIN_W + 1 + XW + 4 + FP_W;

  wire [PROD_PART_W-1:0] prod_part_mid;
  wire [WIN_W-1:0] addend_win_mid;
  wire addend_sticky_mid;
  wire [XW-1:0] top_adj_mid;
  wire sub_mid;
  wire prod_sign_mid;
  wire sign_c_mid;
  wire special_mid;
  wire [FP_W-1:0] special_value_mid;

  ceu_fpu_stage #(
      .WIDTH (MID_W),
      .ENABLE(DEEP)
  ) u_stage_mid (
      .clk(clk),
      .d({
        prod_part_s2,
        addend_win_s2,
        addend_sticky_s2,
        top_adj_s2,
        sub_s2,
        prod_sign_s2,
        sign_c_s2,
        special_s2,
        special_value_s2
      }),
      .q({
        prod_part_mid,
        addend_win_mid,
        addend_sticky_mid,
        top_adj_mid,
        sub_mid,
        prod_sign_mid,
        sign_c_mid,
        special_mid,
        special_value_mid
      })
  );

  // Finish the product
  wire [PROD_W-1:0] prod_mid;

  generate
    if (DEEP != 0) begin : g_high_add
      wire [HIGH_W-1:0] high_sum = prod_part_mid[2*HIGH_W+LOW_W:HIGH_W+LOW_W+1];
      wire [HIGH_W-1:0] high_carry = prod_part_mid[HIGH_W+LOW_W:LOW_W+1];
      wire [LOW_W:0] low_total = prod_part_mid[LOW_W:0];
      wire [HIGH_W-1:0] high_total;

      ceu_fpu_add #(
          .WIDTH(HIGH_W)
      ) u_high (
          .a       (high_sum),
          .b       (high_carry),
          .carry_in(low_total[LOW_W]),
          .sum     (high_total)
      );

      assign prod_mid = {high_total, low_total[LOW_W-1:0]};
    end else begin : g_full_add
      ceu_fpu_add #(
          .WIDTH(PROD_W)
      ) u_prod (
          .a       (prod_part_mid[2*PROD_W-1:PROD_W]),
          .b       (prod_part_mid[PROD_W-1:0]),
          .carry_in(1'b0),
          .sum     (prod_mid)
      );
    end
  endgenerate

  reg [PROD_W-1:0] prod_s3_reg;
  reg [WIN_W-1:0] addend_win_s3_reg;
  reg addend_sticky_s3_reg;
  reg signed [XW-1:0] top_adj_s3_reg;
  reg sub_s3_reg;
  reg prod_sign_s3_reg;
  reg sign_c_s3_reg;
  reg special_s3_reg;
  reg [FP_W-1:0] special_value_s3_reg;

  always @(posedge clk) begin
    prod_s3_reg          <= prod_mid;
    addend_win_s3_reg    <= addend_win_mid;
    addend_sticky_s3_reg <= addend_sticky_mid;
    top_adj_s3_reg       <= top_adj_mid;
    sub_s3_reg           <= sub_mid;
    prod_sign_s3_reg     <= prod_sign_mid;
    sign_c_s3_reg        <= sign_c_mid;
    special_s3_reg       <= special_mid;
    special_value_s3_reg <= special_value_mid;
  end

  // Add and take the magnitude

  // The product sits GUARD_W bits above the bottom of the window, so that
  // a subnormal factor still leaves a guard bit. An addend shifted below
  // the window borrows one from the difference, and its sticky bit stands
  // for the remainder.
  wire [WIN_W-1:0] prod_win = {{(WIN_W - PROD_W - GUARD_W) {1'b0}}, prod_s3_reg, {GUARD_W{1'b0}}};
  wire [WIN_W-1:0] sum_add;
  wire [  WIN_W:0] diff_pc;
  wire [WIN_W-1:0] diff_cp;

  ceu_fpu_add #(
      .WIDTH(WIN_W)
  ) u_sum_add (
      .a       (prod_win),
      .b       (addend_win_s3_reg),
      .carry_in(1'b0),
      .sum     (sum_add)
  );

  // Take both subtrahends of diff_pc in carry-save form, so that one adder
  // remains. Inverting x - y - z gives x + ~y + ~z + 2.
  wire [WIN_W:0] diff_x = {1'b0, prod_win};
  wire [WIN_W:0] diff_y = ~{1'b0, addend_win_s3_reg};
  wire [WIN_W:0] diff_z = ~{{WIN_W{1'b0}}, addend_sticky_s3_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  // The carry out of the top bit falls outside the word.
  wire [WIN_W:0] diff_carry = (diff_x & diff_y) | (diff_x & diff_z) | (diff_y & diff_z);
  /* verilator lint_on UNUSEDSIGNAL */

  ceu_fpu_add #(
      .WIDTH(WIN_W + 1)
  ) u_diff_pc (
      .a       (diff_x ^ diff_y ^ diff_z),
      .b       ({diff_carry[WIN_W-1:0], 1'b1}),
      .carry_in(1'b1),
      .sum     (diff_pc)
  );

  ceu_fpu_add #(
      .WIDTH(WIN_W)
  ) u_diff_cp (
      .a       (addend_win_s3_reg),
      .b       (~prod_win),
      .carry_in(1'b1),
      .sum     (diff_cp)
  );
  wire addend_larger = diff_pc[WIN_W];

  // Pick the difference after the register. The borrow of diff_pc arrives
  // last and would otherwise steer every bit of the window in this stage.
  wire [WIN_W-1:0] magnitude_pick_s3 = sub_s3_reg ? diff_pc[WIN_W-1:0] : sum_add;
  wire swap_s3 = sub_s3_reg & addend_larger;

  reg [WIN_W-1:0] magnitude_pick_late_reg;
  reg [WIN_W-1:0] diff_cp_late_reg;
  reg swap_late_reg;
  reg sticky_late_reg;
  reg prod_sign_late_reg;
  reg sign_c_late_reg;
  reg special_late_reg;
  reg signed [XW-1:0] top_adj_late_reg;
  reg [FP_W-1:0] special_value_late_reg;

  always @(posedge clk) begin
    magnitude_pick_late_reg <= magnitude_pick_s3;
    diff_cp_late_reg        <= diff_cp;
    swap_late_reg           <= swap_s3;
    sticky_late_reg         <= addend_sticky_s3_reg;
    prod_sign_late_reg      <= prod_sign_s3_reg;
    sign_c_late_reg         <= sign_c_s3_reg;
    special_late_reg        <= special_s3_reg;
    top_adj_late_reg        <= top_adj_s3_reg;
    special_value_late_reg  <= special_value_s3_reg;
  end

  wire [WIN_W-1:0] magnitude_late = swap_late_reg ? diff_cp_late_reg : magnitude_pick_late_reg;
  wire sign_late = swap_late_reg ? sign_c_late_reg : prod_sign_late_reg;
  wire sticky_late = sticky_late_reg;
  wire special_late = special_late_reg;
  wire signed [XW-1:0] top_adj_late = top_adj_late_reg;
  wire [FP_W-1:0] special_value_late = special_value_late_reg;

  wire [LZ_W-1:0] lead_zeros;

  ceu_fpu_lzc #(
      .WIDTH  (WIN_W),
      .COUNT_W(LZ_W)
  ) u_lzc (
      .value(magnitude_late),
      .count(lead_zeros)
  );

  // Limit the normalising shift at the minimum exponent
  wire signed [XW-1:0] lead_zeros_x = $signed({{(XW - LZ_W) {1'b0}}, lead_zeros});
  wire signed [XW-1:0] exp_norm_late = $signed(top_adj_late) - lead_zeros_x;
  wire normal_late = exp_norm_late > $signed({XW{1'b0}});
  /* verilator lint_off UNUSEDSIGNAL */
  // The bits between the count and the sign copy the sign.
  wire signed [XW-1:0] shift_late = normal_late ? lead_zeros_x : $signed(top_adj_late) - ONE_X;
  /* verilator lint_on UNUSEDSIGNAL */
  wire zero_late = ~|magnitude_late & ~sticky_late;

  // Decode both shift amounts ahead of the register. A right shift comes only
  // from the minimum exponent, by 1 - top, so its amount waits for no count.
  wire signed [XW-1:0] right_late = ONE_X - $signed(top_adj_late);
  wire [LZ_W-1:0] right_amount_late = (right_late > WIN_X) ? WIN_W[LZ_W-1:0] : right_late[LZ_W-1:0];

  reg [WIN_W-1:0] magnitude_s4_reg;
  reg sticky_s4_reg;
  reg sign_s4_reg;
  reg special_s4_reg;
  reg zero_s4_reg;
  reg normal_s4_reg;
  reg signed [XW-1:0] exp_norm_s4_reg;
  reg shift_right_s4_reg;
  reg [LZ_W-1:0] left_amount_s4_reg;
  reg [LZ_W-1:0] right_amount_s4_reg;
  reg [FP_W-1:0] special_value_s4_reg;

  always @(posedge clk) begin
    magnitude_s4_reg     <= magnitude_late;
    sticky_s4_reg        <= sticky_late;
    sign_s4_reg          <= sign_late;
    special_s4_reg       <= special_late;
    zero_s4_reg          <= zero_late;
    normal_s4_reg        <= normal_late;
    exp_norm_s4_reg      <= exp_norm_late;
    shift_right_s4_reg   <= shift_late[XW-1];
    left_amount_s4_reg   <= shift_late[LZ_W-1:0];
    right_amount_s4_reg  <= right_amount_late;
    special_value_s4_reg <= special_value_late;
  end

  // Normalise below the leading one

  wire shift_right = shift_right_s4_reg;
  wire [LZ_W-1:0] left_amount = left_amount_s4_reg;
  wire [LZ_W-1:0] right_amount = right_amount_s4_reg;
  wire [2*WIN_W-1:0] right_ext = {magnitude_s4_reg, {WIN_W{1'b0}}} >> right_amount;
  wire [WIN_W-1:0] left_norm = magnitude_s4_reg << left_amount;
  wire [WIN_W-1:0] norm_s4 = shift_right ? right_ext[2*WIN_W-1:WIN_W] : left_norm;
  wire lost_s4 = shift_right & (|right_ext[WIN_W-1:0]);
  wire [MAN_W-1:0] man_trunc_s4 = norm_s4[WIN_W-1:WIN_W-MAN_W];
  wire guard_s4 = norm_s4[WIN_W-MAN_W-1];
  wire rest_s4 = (|norm_s4[WIN_W-MAN_W-2:0]) | sticky_s4_reg | lost_s4;

  // Form both exponents the rounding can give, and their overflow, ahead of
  // the register, so that the rounding carry only selects
  wire signed [XW-1:0] exp_up_s4 = exp_norm_s4_reg + ONE_X;
  wire overflow_keep_s4 = exp_norm_s4_reg >= EXP_MAX;
  wire overflow_up_s4 = exp_up_s4 >= EXP_MAX;

  localparam ROUND_W = MAN_W + 3 + 2 * EXP_W + FP_W + 5;

  wire [MAN_W-1:0] man_trunc;
  wire guard;
  wire rest;
  wire sign_round;
  wire [EXP_W-1:0] exp_norm_round;
  wire [EXP_W-1:0] exp_up_round;
  wire overflow_keep_round;
  wire overflow_up_round;
  wire [FP_W-1:0] special_value_round;
  wire special_round;
  wire zero_round;
  wire normal_round;

  ceu_fpu_stage #(
      .WIDTH (ROUND_W),
      .ENABLE(1)
  ) u_stage_round (
      .clk(clk),
      .d({
        man_trunc_s4,
        guard_s4,
        rest_s4,
        sign_s4_reg,
        exp_norm_s4_reg[EXP_W-1:0],
        exp_up_s4[EXP_W-1:0],
        overflow_keep_s4,
        overflow_up_s4,
        special_value_s4_reg,
        special_s4_reg,
        zero_s4_reg,
        normal_s4_reg
      }),
      .q({
        man_trunc,
        guard,
        rest,
        sign_round,
        exp_norm_round,
        exp_up_round,
        overflow_keep_round,
        overflow_up_round,
        special_value_round,
        special_round,
        zero_round,
        normal_round
      })
  );

  // Round to nearest even. The carry out of the mantissa is taken from its
  // all-ones test rather than from the incrementer.
  wire round_up = guard & (rest | man_trunc[0]);
  wire [MAN_W-1:0] man_round = man_trunc + {{(MAN_W - 1) {1'b0}}, round_up};
  wire round_carry = round_up & (&man_trunc);
  wire [EXP_W-1:0] exp_round = !normal_round ? {{(EXP_W - 1) {1'b0}}, man_round[MAN_W-1]} :
      round_carry ? exp_up_round : exp_norm_round;
  wire overflow = normal_round & (round_carry ? overflow_up_round : overflow_keep_round);

  reg [FP_W-1:0] result_round;

  always @* begin
    if (special_round) begin
      result_round = special_value_round;
    end else if (zero_round) begin
      result_round = {FP_W{1'b0}};
    end else if (overflow) begin
      result_round = {sign_round, EXP_ONES, FRAC_ZERO};
    end else begin
      result_round = {sign_round, exp_round[EXP_W-1:0], man_round[FRAC_W-1:0]};
    end
  end

  assign result = result_round;

endmodule
