// Per-quad swizzle

`include "ceu_defs.vh"

module ceu_compact_swz (
    input  wire [     `CEU_VEC_W-1:0] in_data,
    input  wire [`CEU_CHANNELS*2-1:0] swz_sel,
    input  wire [  `CEU_CHANNELS-1:0] swz_en,
    output reg  [     `CEU_VEC_W-1:0] out_data
);

  localparam WORD = `CEU_DATA_W;
  localparam LANES = `CEU_LANES;
  localparam QUADS = `CEU_QUADS;

  reg [1:0] source;
  integer q;
  integer l;

  // Route each quad through its four-lane crossbar
  always @* begin
    for (q = 0; q < QUADS; q = q + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        source = swz_sel[8*q+2*l+:2];
        if (swz_en[4*q+l]) begin
          out_data[WORD*(4*q+l)+:WORD] = in_data[WORD*(4*q+{30'd0, source})+:WORD];
        end else begin
          out_data[WORD*(4*q+l)+:WORD] = {WORD{1'b0}};
        end
      end
    end
  end

endmodule
