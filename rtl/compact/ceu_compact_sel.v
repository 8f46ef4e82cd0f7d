// Per-cycle quad select

`include "ceu_defs.vh"

module ceu_compact_sel (
    input  wire [ `CEU_VEC_W-1:0] in_data,
    input  wire [            7:0] quad_sel,
    output reg  [`CEU_QUAD_W-1:0] out_data
);

  localparam WORD = `CEU_DATA_W;
  localparam LANES = `CEU_LANES;

  reg [1:0] quad;
  integer l;

  // Take each lane from its own column
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      quad = quad_sel[2*l+:2];
      out_data[WORD*l+:WORD] = in_data[WORD*(4*quad+l)+:WORD];
    end
  end

endmodule
