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

  // Count the rows left after a number of 3:2 steps
  function integer rows_after;
    input integer rows;
    input integer steps;
    integer step;
    begin
      rows_after = rows;
      for (step = 0; step < steps; step = step + 1) begin
        if (rows_after > 2) begin
          rows_after = rows_after - rows_after / 3;
        end
      end
    end
  endfunction

  // Count the 3:2 steps down to two rows
  function integer levels_for;
    input integer rows;
    integer step;
    begin
      levels_for = 0;
      for (step = 0; step < 64; step = step + 1) begin
        if (rows_after(rows, step) > 2) begin
          levels_for = step + 1;
        end
      end
    end
  endfunction

  localparam ROWS = (B_W > 1) ? B_W : 2;
  localparam LEVELS = levels_for(ROWS);

  // Reduce the partial products in carry-save form, so that only the final
  // adder carries along the word. Synthesis built "*" as a ripple array in
  // the large tops, which missed the clock.
  /* verilator lint_off UNUSEDSIGNAL */
  // Rows past the count of each level stay zero and are never read.
  wire [(LEVELS+1)*ROWS*P_W-1:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      if (row < B_W) begin : g_partial
        wire [P_W-1:0] multiplicand = {{B_W{1'b0}}, a};
        assign tree[row*P_W+:P_W] = (multiplicand & {P_W{b[row]}}) << row;
      end else begin : g_empty
        assign tree[row*P_W+:P_W] = {P_W{1'b0}};
      end
    end
  endgenerate

  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam COUNT = rows_after(ROWS, level);
      localparam GROUPS = COUNT / 3;
      localparam BASE = level * ROWS * P_W;
      localparam NEXT = (level + 1) * ROWS * P_W;

      for (group = 0; group < ROWS; group = group + 1) begin : g_group
        if (group < GROUPS) begin : g_compress
          wire [P_W-1:0] x = tree[BASE+3*group*P_W+:P_W];
          wire [P_W-1:0] y = tree[BASE+(3*group+1)*P_W+:P_W];
          wire [P_W-1:0] z = tree[BASE+(3*group+2)*P_W+:P_W];
          wire [P_W-2:0] majority = (x[P_W-2:0] & y[P_W-2:0]) | (x[P_W-2:0] & z[P_W-2:0]) |
              (y[P_W-2:0] & z[P_W-2:0]);

          assign tree[NEXT+2*group*P_W+:P_W] = x ^ y ^ z;
          assign tree[NEXT+(2*group+1)*P_W+:P_W] = {majority, 1'b0};
        end else if (group < GROUPS + COUNT % 3) begin : g_carry_over
          assign tree[NEXT+(group+GROUPS)*P_W+:P_W] = tree[BASE+(group+2*GROUPS)*P_W+:P_W];
        end else if (group + GROUPS < ROWS) begin : g_clear
          assign tree[NEXT+(group+GROUPS)*P_W+:P_W] = {P_W{1'b0}};
        end
      end
    end
  endgenerate

  ceu_fpu_add #(
      .WIDTH(P_W)
  ) u_final (
      .a       (tree[LEVELS*ROWS*P_W+:P_W]),
      .b       (tree[(LEVELS*ROWS+1)*P_W+:P_W]),
      .carry_in(1'b0),
      .sum     (product)
  );

endmodule
