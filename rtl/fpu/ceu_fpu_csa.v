// Carry-save reduction

module ceu_fpu_csa #(
    parameter ROWS  = 3,
    parameter WIDTH = 32
) (
    input  [ROWS*WIDTH-1:0] rows,
    output [     WIDTH-1:0] sum,
    output [     WIDTH-1:0] carry
);

  // Count the rows left after a number of 3:2 steps
  function integer rows_after;
    input integer count;
    input integer steps;
    integer step;
    begin
      rows_after = count;
      for (step = 0; step < steps; step = step + 1) begin
        if (rows_after > 2) begin
          rows_after = rows_after - rows_after / 3;
        end
      end
    end
  endfunction

  // Count the 3:2 steps down to two rows
  function integer levels_for;
    input integer count;
    integer step;
    begin
      levels_for = 0;
      for (step = 0; step < 64; step = step + 1) begin
        if (rows_after(count, step) > 2) begin
          levels_for = step + 1;
        end
      end
    end
  endfunction

  localparam SLOTS = (ROWS > 1) ? ROWS : 2;
  localparam LEVELS = levels_for(SLOTS);

  // Reduce the rows modulo 2^WIDTH. Each 3:2 step drops the carry out of
  // the top bit, so the caller sizes WIDTH to hold the whole sum.
  /* verilator lint_off UNUSEDSIGNAL */
  // Rows past the count of each level stay zero and are never read.
  wire [(LEVELS+1)*SLOTS*WIDTH-1:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ROWS > 1) begin : g_rows
      assign tree[SLOTS*WIDTH-1:0] = rows;
    end else begin : g_single
      assign tree[SLOTS*WIDTH-1:0] = {{WIDTH{1'b0}}, rows};
    end
  endgenerate

  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam COUNT = rows_after(SLOTS, level);
      localparam GROUPS = COUNT / 3;
      localparam BASE = level * SLOTS * WIDTH;
      localparam NEXT = (level + 1) * SLOTS * WIDTH;

      for (group = 0; group < SLOTS; group = group + 1) begin : g_group
        if (group < GROUPS) begin : g_compress
          wire [WIDTH-1:0] x = tree[BASE+3*group*WIDTH+:WIDTH];
          wire [WIDTH-1:0] y = tree[BASE+(3*group+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] z = tree[BASE+(3*group+2)*WIDTH+:WIDTH];
          wire [WIDTH-2:0] majority = (x[WIDTH-2:0] & y[WIDTH-2:0]) | (x[WIDTH-2:0] & z[WIDTH-2:0]) |
              (y[WIDTH-2:0] & z[WIDTH-2:0]);

          assign tree[NEXT+2*group*WIDTH+:WIDTH] = x ^ y ^ z;
          assign tree[NEXT+(2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
        end else if (group < GROUPS + COUNT % 3) begin : g_carry_over
          assign tree[NEXT+(group+GROUPS)*WIDTH+:WIDTH] = tree[BASE+(group+2*GROUPS)*WIDTH+:WIDTH];
        end else if (group + GROUPS < SLOTS) begin : g_clear
          assign tree[NEXT+(group+GROUPS)*WIDTH+:WIDTH] = {WIDTH{1'b0}};
        end
      end
    end
  endgenerate

  assign sum   = tree[LEVELS*SLOTS*WIDTH+:WIDTH];
  assign carry = tree[(LEVELS*SLOTS+1)*WIDTH+:WIDTH];

endmodule
