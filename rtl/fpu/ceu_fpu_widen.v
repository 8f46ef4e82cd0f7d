// Exact widening format conversion

module ceu_fpu_widen #(
    parameter IN_EXP_W   = 5,
    parameter IN_FRAC_W  = 10,
    parameter OUT_EXP_W  = 8,
    parameter OUT_FRAC_W = 23
) (
    input  [  IN_EXP_W+IN_FRAC_W:0] value,
    output [OUT_EXP_W+OUT_FRAC_W:0] result
);

  localparam IN_MAN_W = IN_FRAC_W + 1;
  localparam OUT_W = OUT_EXP_W + OUT_FRAC_W + 1;
  localparam LZ_W = $clog2(IN_MAN_W + 1);
  localparam IN_BIAS = (1 << (IN_EXP_W - 1)) - 1;
  localparam OUT_BIAS = (1 << (OUT_EXP_W - 1)) - 1;

  localparam [OUT_EXP_W-1:0] REBIAS = OUT_BIAS - IN_BIAS;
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

  // Normalise subnormal inputs, which are normal in the wider format
  wire [LZ_W-1:0] lead_zeros;

  ceu_fpu_lzc #(
      .WIDTH  (IN_MAN_W),
      .COUNT_W(LZ_W)
  ) u_lzc (
      .value(mantissa),
      .count(lead_zeros)
  );

  wire [IN_FRAC_W-1:0] man_norm = mantissa[IN_FRAC_W-1:0] << lead_zeros;
  wire [OUT_EXP_W-1:0] exp_out = {{(OUT_EXP_W - IN_EXP_W) {1'b0}}, exponent} + REBIAS -
      {{(OUT_EXP_W - LZ_W) {1'b0}}, lead_zeros};

  assign result = is_nan ? CANON_NAN :
      is_inf ? {sign, EXP_ONES, FRAC_ZERO} :
      is_zero ? {sign, {(OUT_W - 1) {1'b0}}} :
      {sign, exp_out, man_norm[IN_FRAC_W-1:0], {(OUT_FRAC_W - IN_FRAC_W) {1'b0}}};

endmodule
