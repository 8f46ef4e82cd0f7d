// Carry-save multiplier

module ceu_fpu_mul #(
    parameter A_W = 24,
    parameter B_W = 12
) (
    input  [    A_W-1:0] a,
    input  [    B_W-1:0] b,
    output [A_W+B_W-1:0] product
);

  localparam P_W = A_W + B_W;

  // Form one shifted row per bit of b
  wire [B_W*P_W-1:0] rows;

  genvar row;
  generate
    for (row = 0; row < B_W; row = row + 1) begin : g_row
      wire [P_W-1:0] multiplicand = {{B_W{1'b0}}, a};
      assign rows[row*P_W+:P_W] = (multiplicand & {P_W{b[row]}}) << row;
    end
  endgenerate

  // Reduce the rows in carry-save form, so that only the final adder
  // carries along the word. Synthesis built "*" as a ripple array in the
  // large tops, which missed the clock.
  wire [P_W-1:0] sum;
  wire [P_W-1:0] carry;

  ceu_fpu_csa #(
      .ROWS (B_W),
      .WIDTH(P_W)
  ) u_tree (
      .rows (rows),
      .sum  (sum),
      .carry(carry)
  );

  ceu_fpu_add #(
      .WIDTH(P_W)
  ) u_final (
      .a       (sum),
      .b       (carry),
      .carry_in(1'b0),
      .sum     (product)
  );

endmodule
