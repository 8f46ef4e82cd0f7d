// Minimum, maximum and compare

module ceu_fpu_minmax #(
    parameter EXP_W  = 8,
    parameter FRAC_W = 23,
    parameter DEEP   = 0
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The clock is left unused in the short form.
    input                   clk,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam SPLIT_W = 2 * FP_W + 4;

  wire nan_a_in = (&a[FP_W-2:FRAC_W]) & (|a[FRAC_W-1:0]);
  wire nan_b_in = (&b[FP_W-2:FRAC_W]) & (|b[FRAC_W-1:0]);
  wire same_in = (a == b) | (~|a[FP_W-2:0] & ~|b[FP_W-2:0]);

  // Map sign-magnitude onto an unsigned order with -0 below +0
  wire [FP_W-1:0] key_a = a[FP_W-1] ? ~a : (a ^ SIGN_BIT);
  wire [FP_W-1:0] key_b = b[FP_W-1] ? ~b : (b ^ SIGN_BIT);
  wire below_in = key_a < key_b;

  // Register the operands and their order in the deep form only
  wire [FP_W-1:0] a_pick;
  wire [FP_W-1:0] b_pick;
  wire nan_a;
  wire nan_b;
  wire same;
  wire a_below;

  ceu_fpu_stage #(
      .WIDTH (SPLIT_W),
      .ENABLE(DEEP)
  ) u_stage_split (
      .clk(clk),
      .d  ({a, b, nan_a_in, nan_b_in, same_in, below_in}),
      .q  ({a_pick, b_pick, nan_a, nan_b, same, a_below})
  );

  assign unordered = nan_a | nan_b;
  assign equal = ~unordered & same;
  assign less = ~unordered & ~equal & a_below;

  // Return the other operand when exactly one is a NaN
  assign minimum = (nan_a & nan_b) ? CANON_NAN :
      nan_a ? b_pick : nan_b ? a_pick : a_below ? a_pick : b_pick;
  assign maximum = (nan_a & nan_b) ? CANON_NAN :
      nan_a ? b_pick : nan_b ? a_pick : a_below ? b_pick : a_pick;

endmodule
