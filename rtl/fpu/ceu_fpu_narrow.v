// Narrowing format conversion

module ceu_fpu_narrow #(
    parameter IN_EXP_W   = 8,
    parameter IN_FRAC_W  = 23,
    parameter OUT_EXP_W  = 5,
    parameter OUT_FRAC_W = 10,
    parameter DEEP       = 0
) (
    input                           clk,
    input  [  IN_EXP_W+IN_FRAC_W:0] value,
    output [OUT_EXP_W+OUT_FRAC_W:0] result
);

  localparam IN_MAN_W = IN_FRAC_W + 1;
  localparam OUT_MAN_W = OUT_FRAC_W + 1;
  localparam OUT_W = OUT_EXP_W + OUT_FRAC_W + 1;
  localparam XW = IN_EXP_W + 2;
  localparam EXT_W = IN_MAN_W + OUT_MAN_W + 1;
  localparam SH_W = $clog2(OUT_MAN_W + 2);
  localparam IN_BIAS = (1 << (IN_EXP_W - 1)) - 1;
  localparam OUT_BIAS = (1 << (OUT_EXP_W - 1)) - 1;

  localparam signed [XW-1:0] REBIAS = OUT_BIAS - IN_BIAS;
  localparam signed [XW-1:0] ONE_X = 1;
  localparam signed [XW-1:0] MAX_SHIFT = OUT_MAN_W + 1;
  localparam signed [XW-1:0] OUT_EXP_MAX = (1 << OUT_EXP_W) - 1;
  localparam [OUT_W-1:0] CANON_NAN = {1'b0, {OUT_EXP_W{1'b1}}, 1'b1, {(OUT_FRAC_W - 1) {1'b0}}};
  localparam [OUT_EXP_W-1:0] EXP_ONES = {OUT_EXP_W{1'b1}};
  localparam [OUT_FRAC_W-1:0] FRAC_ZERO = {OUT_FRAC_W{1'b0}};

  wire                sign;
  wire [IN_EXP_W-1:0] exponent;
  wire [IN_MAN_W-1:0] mantissa;
  wire                is_zero;
  wire                is_inf;
  wire                is_nan;

  ceu_fpu_unpack #(
      .EXP_W (IN_EXP_W),
      .FRAC_W(IN_FRAC_W)
  ) u_unpack (
      .value   (value),
      .sign    (sign),
      .exponent(exponent),
      .mantissa(mantissa),
      .is_zero (is_zero),
      .is_inf  (is_inf),
      .is_nan  (is_nan)
  );

  // Rebias and shift further right below the minimum exponent
  wire signed [XW-1:0] target_exp = $signed({2'b00, exponent}) + REBIAS;
  wire tiny = target_exp < ONE_X;
  wire signed [XW-1:0] under = ONE_X - target_exp;
  wire [SH_W-1:0] shift = ~tiny ? {SH_W{1'b0}} :
      (under > MAX_SHIFT) ? MAX_SHIFT[SH_W-1:0] : under[SH_W-1:0];
  wire [EXT_W-1:0] shifted = {mantissa, {(OUT_MAN_W + 1) {1'b0}}} >> shift;
  wire [OUT_MAN_W-1:0] man_trunc_shift = shifted[EXT_W-1:IN_MAN_W+1];
  wire guard_shift = shifted[IN_MAN_W];
  wire rest_shift = |shifted[IN_MAN_W-1:0];

  // Register the shifted mantissa in the deep form only
  localparam SPLIT_W = OUT_MAN_W + 2 + XW + 5;

  wire [OUT_MAN_W-1:0] man_trunc;
  wire guard;
  wire rest;
  wire [XW-1:0] target_exp_round;
  wire tiny_round;
  wire sign_round;
  wire zero_round;
  wire inf_round;
  wire nan_round;

  ceu_fpu_stage #(
      .WIDTH (SPLIT_W),
      .ENABLE(DEEP)
  ) u_stage_split (
      .clk(clk),
      .d({man_trunc_shift, guard_shift, rest_shift, target_exp, tiny, sign, is_zero, is_inf, is_nan}),
      .q({
        man_trunc, guard, rest, target_exp_round, tiny_round, sign_round, zero_round, inf_round, nan_round
      })
  );

  // Round to nearest even
  wire round_up = guard & (rest | man_trunc[0]);
  wire [OUT_MAN_W:0] man_round = {1'b0, man_trunc} + {{OUT_MAN_W{1'b0}}, round_up};
  wire signed [XW-1:0] exp_round = ~tiny_round ? $signed(target_exp_round) + $signed(
      {{(XW - 1) {1'b0}}, man_round[OUT_MAN_W]}
  ) : $signed(
      {{(XW - 1) {1'b0}}, man_round[OUT_MAN_W-1]}
  );
  wire overflow = exp_round >= OUT_EXP_MAX;

  assign result = nan_round ? CANON_NAN :
      (inf_round | overflow) ? {sign_round, EXP_ONES, FRAC_ZERO} :
      zero_round ? {sign_round, {(OUT_W - 1) {1'b0}}} :
      {sign_round, exp_round[OUT_EXP_W-1:0], man_round[OUT_FRAC_W-1:0]};

endmodule
