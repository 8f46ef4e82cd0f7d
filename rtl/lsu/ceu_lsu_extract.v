// Load value extraction from a line

`include "ceu_defs.vh"

module ceu_lsu_extract (
    input  wire [    `CEU_LINE_W-1:0] line,
    input  wire [`CEU_CHANNELS*6-1:0] offs,
    input  wire [                2:0] size,
    output reg  [     `CEU_VEC_W-1:0] data_lo,
    output reg  [     `CEU_VEC_W-1:0] data_hi
);

  localparam CHANNELS = `CEU_CHANNELS;
  localparam WORD = `CEU_DATA_W;

  // Offsets are aligned to the size, because the address check faults
  // anything else, so a channel needs only its word and the word above it.
  integer channel;
  reg [5:0] offset;
  reg [3:0] word_index;
  reg [WORD-1:0] word;
  reg [WORD-1:0] upper;
  reg [7:0] byte_value;
  reg [15:0] half_value;

  always @* begin
    data_lo = {`CEU_VEC_W{1'b0}};
    data_hi = {`CEU_VEC_W{1'b0}};
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      offset = offs[6*channel+:6];
      word_index = offset[5:2];
      word = line[WORD*word_index+:WORD];
      upper = line[WORD*{word_index[3:1], 1'b1}+:WORD];

      // Pick the byte and half word inside the word
      byte_value = word[8*offset[1:0]+:8];
      half_value = offset[1] ? word[31:16] : word[15:0];

      // Extend per size
      case (size)
        `CEU_SIZE_U8:  data_lo[WORD*channel+:WORD] = {24'd0, byte_value};
        `CEU_SIZE_S8:  data_lo[WORD*channel+:WORD] = {{24{byte_value[7]}}, byte_value};
        `CEU_SIZE_U16: data_lo[WORD*channel+:WORD] = {16'd0, half_value};
        `CEU_SIZE_S16: data_lo[WORD*channel+:WORD] = {{16{half_value[15]}}, half_value};
        `CEU_SIZE_B64: begin
          data_lo[WORD*channel+:WORD] = word;
          data_hi[WORD*channel+:WORD] = upper;
        end
        default:       data_lo[WORD*channel+:WORD] = word;
      endcase
    end
  end

endmodule
