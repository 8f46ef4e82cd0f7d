// Writeback inverse of the compaction

`include "ceu_defs.vh"

module ceu_compact_inv (
    input  wire [  `CEU_QUAD_W-1:0] in_data,
    input  wire [   `CEU_LANES-1:0] lane_en,
    input  wire [             15:0] chan,
    output reg  [   `CEU_VEC_W-1:0] out_data,
    output reg  [`CEU_CHANNELS-1:0] out_wen
);

  localparam WORD = `CEU_DATA_W;
  localparam LANES = `CEU_LANES;
  localparam CHANNELS = `CEU_CHANNELS;

  reg [LANES-1:0] hit;
  integer c;
  integer l;

  // Return each enabled lane to its channel
  always @* begin
    for (c = 0; c < CHANNELS; c = c + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        hit[l] = lane_en[l] && (chan[4*l+:4] == c[3:0]);
      end
      out_wen[c] = |hit;
      out_data[WORD*c+:WORD] = ({WORD{hit[0]}} & in_data[0+:WORD]) |
          ({WORD{hit[1]}} & in_data[WORD+:WORD]) |
          ({WORD{hit[2]}} & in_data[2*WORD+:WORD]) |
          ({WORD{hit[3]}} & in_data[3*WORD+:WORD]);
    end
  end

endmodule
