// Prefix adder

module ceu_fpu_add #(
    parameter WIDTH = 32
) (
    input  [WIDTH-1:0] a,
    input  [WIDTH-1:0] b,
    input              carry_in,
    output [WIDTH-1:0] sum
);

  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  // Build the carries as a Kogge-Stone tree. Synthesis left a plain "+"
  // as a ripple chain in the large tops, which missed the clock.
  wire [WIDTH-1:0] half_sum = a ^ b;
  /* verilator lint_off UNUSEDSIGNAL */
  // The carry out of the top bit and the last group propagate are never read.
  wire [(LEVELS+1)*WIDTH-1:0] carry_generate;
  wire [(LEVELS+1)*WIDTH-1:0] carry_propagate;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fold the carry in at the lowest bit
  assign carry_generate[WIDTH-1:0]  = (a & b) | {{(WIDTH - 1) {1'b0}}, half_sum[0] & carry_in};
  assign carry_propagate[WIDTH-1:0] = half_sum;

  genvar level;
  genvar position;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (position = 0; position < WIDTH; position = position + 1) begin : g_position
        localparam HERE = level * WIDTH + position;
        localparam NEXT = (level + 1) * WIDTH + position;

        if (position >= (1 << level)) begin : g_merge
          localparam LOWER = HERE - (1 << level);

          assign carry_generate[NEXT] = carry_generate[HERE] |
              (carry_propagate[HERE] & carry_generate[LOWER]);
          assign carry_propagate[NEXT] = carry_propagate[HERE] & carry_propagate[LOWER];
        end else begin : g_pass
          assign carry_generate[NEXT]  = carry_generate[HERE];
          assign carry_propagate[NEXT] = carry_propagate[HERE];
        end
      end
    end
  endgenerate

  generate
    if (WIDTH > 1) begin : g_wide
      assign sum = half_sum ^ {carry_generate[LEVELS*WIDTH+:WIDTH-1], carry_in};
    end else begin : g_narrow
      assign sum = half_sum ^ carry_in;
    end
  endgenerate

endmodule
