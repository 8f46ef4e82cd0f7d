// FMA miter for mutant M55

module ceu_fpu_fma_miter (
    input logic        clk,
    input logic [15:0] h_a,
    input logic [15:0] h_b,
    input logic [15:0] h_c,
    input logic [31:0] s_a,
    input logic [31:0] s_b,
    input logic [31:0] s_c,
    input logic [63:0] d_a,
    input logic [63:0] d_b,
    input logic [63:0] d_c
);

  // Compare once every register of the deepest pipe holds a common input.
  // The FP64 pipe has six register stages, so the proof's depth of 7 lets
  // the induction step refill every register from common inputs.
  localparam int Fill = 6;

  logic [15:0] h_gold;
  logic [15:0] h_gate;
  logic [31:0] s_gold;
  logic [31:0] s_gate;
  logic [63:0] d_gold;
  logic [63:0] d_gate;

  // Parameters and connections of one side, both sides of a format taking the same inputs
`define FMA_PARAMS(exp_w, frac_w, slice_w, deep) \
      .EXP_W  (exp_w), \
      .FRAC_W (frac_w), \
      .SLICE_W(slice_w), \
      .DEEP   (deep)

`define FMA_PINS(side, name) \
      .clk   (clk), \
      .a     (name``_a), \
      .b     (name``_b), \
      .c     (name``_c), \
      .result(name``_``side)

  // FP16, FP32 and FP64 datapaths with the parameters of their instances
  ceu_fpu_fma #(`FMA_PARAMS(5, 10, 11, 0)) gold_half (`FMA_PINS(gold, h));
  mut_fpu_fma #(`FMA_PARAMS(5, 10, 11, 0)) gate_half (`FMA_PINS(gate, h));
  ceu_fpu_fma #(`FMA_PARAMS(8, 23, 12, 0)) gold_single (`FMA_PINS(gold, s));
  mut_fpu_fma #(`FMA_PARAMS(8, 23, 12, 0)) gate_single (`FMA_PINS(gate, s));
  ceu_fpu_fma #(`FMA_PARAMS(11, 52, 14, 1)) gold_double (`FMA_PINS(gold, d));
  mut_fpu_fma #(`FMA_PARAMS(11, 52, 14, 1)) gate_double (`FMA_PINS(gate, d));

  // Count the cycles since the start, up to the fill depth
  logic [3:0] age = 4'd0;
  always_ff @(posedge clk) if (age != 4'(Fill)) age <= age + 4'd1;

  // Equivalence at the ports. The datapath has no reset, so the two sides
  // start from unrelated states and are compared only after the fill.
  always_comb begin
    if (age == 4'(Fill)) begin
      assert (h_gold == h_gate);
      assert (s_gold == s_gate);
      assert (d_gold == d_gate);
    end
  end

endmodule
