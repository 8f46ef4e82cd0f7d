// Leading zero count

module ceu_fpu_lzc #(
    parameter WIDTH   = 32,
    parameter COUNT_W = 6
) (
    input  [  WIDTH-1:0] value,
    output [COUNT_W-1:0] count
);

  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam PAD = 1 << LEVELS;

  // Pad below the value with ones, so that a zero value counts WIDTH
  wire [PAD-1:0] padded;

  generate
    if (PAD > WIDTH) begin : g_pad
      assign padded = {value, {(PAD - WIDTH) {1'b1}}};
    end else begin : g_exact
      assign padded = value;
    end
  endgenerate

  // Merge halves in a tree. A node of level L covers 2^L bits and holds
  // whether any is set and the zeros above its first set bit. The search
  // scanned bit by bit before, which put a chain of WIDTH cells on the
  // normalising paths of the FMA.
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = PAD >> level;
      /* verilator lint_off UNUSEDSIGNAL */
      // The root's flag is never read, because the count's top bit stands for it.
      wire [NODES-1:0] any;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [NODES*(level+1)-1:0] zeros;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 0) begin : g_leaf
          assign any[node] = padded[node];
          assign zeros[node] = ~padded[node];
        end else begin : g_merge
          localparam [level-1:0] HALF_MARK = 1 << (level - 1);
          wire high_any = g_level[level-1].any[2*node+1];
          wire low_any = g_level[level-1].any[2*node];
          wire [level-1:0] high_zeros = g_level[level-1].zeros[(2*node+1)*level+:level];
          wire [level-1:0] low_zeros = g_level[level-1].zeros[2*node*level+:level];

          assign any[node] = high_any | low_any;
          assign zeros[node*(level+1)+:level+1] = high_any ? {1'b0, high_zeros} :
              low_any ? {1'b0, low_zeros | HALF_MARK} : {1'b1, {level{1'b0}}};
        end
      end
    end
  endgenerate

  wire [LEVELS:0] total = g_level[LEVELS].zeros;

  generate
    if (COUNT_W > LEVELS + 1) begin : g_wide
      assign count = {{(COUNT_W - LEVELS - 1) {1'b0}}, total};
    end else begin : g_narrow
      /* verilator lint_off UNUSEDSIGNAL */
      // Callers size COUNT_W to hold WIDTH, so the bits cut here are zero.
      wire [LEVELS:0] kept = total;
      /* verilator lint_on UNUSEDSIGNAL */
      assign count = kept[COUNT_W-1:0];
    end
  endgenerate

endmodule
