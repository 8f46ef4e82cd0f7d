// Floating-point operand unpack

module ceu_fpu_unpack #(
    parameter EXP_W  = 8,
    parameter FRAC_W = 23
) (
    input  [EXP_W+FRAC_W:0] value,
    output                  sign,
    output [     EXP_W-1:0] exponent,
    output [      FRAC_W:0] mantissa,
    output                  is_zero,
    output                  is_inf,
    output                  is_nan
);

  wire [ EXP_W-1:0] exp_field = value[EXP_W+FRAC_W-1:FRAC_W];
  wire [FRAC_W-1:0] frac_field = value[FRAC_W-1:0];
  wire              exp_zero = ~|exp_field;
  wire              exp_ones = &exp_field;
  wire              frac_zero = ~|frac_field;

  assign sign     = value[EXP_W+FRAC_W];

  // Give subnormals the minimum exponent
  assign exponent = exp_zero ? {{(EXP_W - 1) {1'b0}}, 1'b1} : exp_field;
  assign mantissa = {~exp_zero, frac_field};

  assign is_zero  = exp_zero & frac_zero;
  assign is_inf   = exp_ones & frac_zero;
  assign is_nan   = exp_ones & ~frac_zero;

endmodule
