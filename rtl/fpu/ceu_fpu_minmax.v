// Minimum, maximum and compare

module ceu_fpu_minmax #(
    parameter EXP_W  = 8,
    parameter FRAC_W = 23
) (
    input  [EXP_W+FRAC_W:0] a,
    input  [EXP_W+FRAC_W:0] b,
    output [EXP_W+FRAC_W:0] minimum,
    output [EXP_W+FRAC_W:0] maximum,
    output                  less,
    output                  equal,
    output                  unordered
);

  localparam FP_W = EXP_W + FRAC_W + 1;
  localparam [FP_W-1:0] CANON_NAN = {1'b0, {EXP_W{1'b1}}, 1'b1, {(FRAC_W - 1) {1'b0}}};
  localparam [FP_W-1:0] SIGN_BIT = {1'b1, {(FP_W - 1) {1'b0}}};

  wire nan_a = (&a[FP_W-2:FRAC_W]) & (|a[FRAC_W-1:0]);
  wire nan_b = (&b[FP_W-2:FRAC_W]) & (|b[FRAC_W-1:0]);
  wire zero_a = ~|a[FP_W-2:0];
  wire zero_b = ~|b[FP_W-2:0];

  // Map sign-magnitude onto an unsigned order with -0 below +0
  wire [FP_W-1:0] key_a = a[FP_W-1] ? ~a : (a ^ SIGN_BIT);
  wire [FP_W-1:0] key_b = b[FP_W-1] ? ~b : (b ^ SIGN_BIT);
  wire a_below = key_a < key_b;

  assign unordered = nan_a | nan_b;
  assign equal = ~unordered & ((a == b) | (zero_a & zero_b));
  assign less = ~unordered & ~equal & a_below;

  // Return the other operand when exactly one is a NaN
  assign minimum = (nan_a & nan_b) ? CANON_NAN : nan_a ? b : nan_b ? a : a_below ? a : b;
  assign maximum = (nan_a & nan_b) ? CANON_NAN : nan_a ? b : nan_b ? a : a_below ? b : a;

endmodule
