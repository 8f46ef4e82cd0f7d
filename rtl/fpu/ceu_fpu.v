// FPU pipe

`include "ceu_defs.vh"

module ceu_fpu #(
    parameter VARIANT = 0
) (
    input                    clk,
    input                    rst_n,
    input                    in_valid,
    output                   in_ready,
    input  [ `CEU_POP_W-1:0] in_op,
    input  [            3:0] in_lane_en,
    input  [          127:0] in_a,
    input  [          127:0] in_b,
    input  [          127:0] in_c,
    input  [`CEU_PTAG_W-1:0] in_tag,
    output                   out_valid,
    output [            3:0] out_lane_en,
    output [          127:0] out_data,
    output [`CEU_PTAG_W-1:0] out_tag
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam SHORT_LAT = `CEU_FPU_LAT;
  localparam LONG_LAT = `CEU_FP64_LAT;
  localparam GAP = LONG_LAT - SHORT_LAT;
  localparam HAS_FP64 = (VARIANT == `CEU_VARIANT_C);

  wire [7:0] opcode = in_op[`CEU_POP_OP];
  wire is_fp64 = HAS_FP64 && ((opcode == `CEU_OP_DFMA) || (opcode == `CEU_OP_DADD) ||
      (opcode == `CEU_OP_DMUL) || (opcode == `CEU_OP_F2D) || (opcode == `CEU_OP_D2F));

  // Input register, which holds an FP32 operation while its slot is taken

  reg ready_reg;
  reg held_valid_reg;
  reg held_long_reg;
  reg [3:0] held_lane_en_reg;
  reg [`CEU_PTAG_W-1:0] held_tag_reg;
  reg [LONG_LAT-1:1] long_valid_reg;

  wire load = ready_reg;
  wire advance = held_valid_reg & ready_reg;
  wire advance_short = advance & ~held_long_reg;
  wire advance_long = advance & held_long_reg;

  // Bit k is set when an FP64 operation left the input register k cycles ago
  wire [LONG_LAT-1:0] long_age = {long_valid_reg, advance_long};

  wire held_valid_next = ready_reg ? in_valid : held_valid_reg;
  wire held_long_next = ready_reg ? is_fp64 : held_long_reg;

  // Wait one cycle for every FP64 result that the FP32 result would meet
  wire wait_next = held_valid_next & ~held_long_next & long_age[GAP-1];

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      ready_reg      <= 1'b1;
      held_valid_reg <= 1'b0;
      held_long_reg  <= 1'b0;
    end else begin
      ready_reg      <= ~wait_next;
      held_valid_reg <= held_valid_next;
      held_long_reg  <= held_long_next;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      held_lane_en_reg <= in_lane_en;
      held_tag_reg     <= in_tag;
    end
  end

  assign in_ready = ready_reg;

  // Track four-lane operations

  reg [SHORT_LAT-1:1] short_valid_reg;
  reg [3:0] short_lane_en_reg[1:SHORT_LAT-1];
  reg [`CEU_PTAG_W-1:0] short_tag_reg[1:SHORT_LAT-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      short_valid_reg <= {(SHORT_LAT - 1) {1'b0}};
      long_valid_reg  <= {(LONG_LAT - 1) {1'b0}};
    end else begin
      short_valid_reg <= {short_valid_reg[SHORT_LAT-2:1], advance_short};
      long_valid_reg  <= {long_valid_reg[LONG_LAT-2:1], advance_long};
    end
  end

  always @(posedge clk) begin
    short_lane_en_reg[1] <= held_lane_en_reg;
    short_tag_reg[1]     <= held_tag_reg;
    for (stage = 2; stage < SHORT_LAT; stage = stage + 1) begin
      short_lane_en_reg[stage] <= short_lane_en_reg[stage-1];
      short_tag_reg[stage]     <= short_tag_reg[stage-1];
    end
  end

  // Compute four lanes

  wire [127:0] short_data;

  genvar lane;
  generate
    for (lane = 0; lane < `CEU_LANES; lane = lane + 1) begin : g_lane
      ceu_fpu_lane u_lane (
          .clk     (clk),
          .load    (load),
          .in_op   (in_op),
          .in_a    (in_a[32*lane+:32]),
          .in_b    (in_b[32*lane+:32]),
          .in_c    (in_c[32*lane+:32]),
          .out_data(short_data[32*lane+:32])
      );
    end
  endgenerate

  wire short_out = short_valid_reg[SHORT_LAT-1];
  wire long_out = long_valid_reg[LONG_LAT-1];

  // Select the result, which the slot rule keeps to one per cycle

  generate
    if (HAS_FP64) begin : g_fp64
      reg [3:0] long_lane_en_reg[1:LONG_LAT-1];
      reg [`CEU_PTAG_W-1:0] long_tag_reg[1:LONG_LAT-1];

      always @(posedge clk) begin
        long_lane_en_reg[1] <= held_lane_en_reg;
        long_tag_reg[1]     <= held_tag_reg;
        for (stage = 2; stage < LONG_LAT; stage = stage + 1) begin
          long_lane_en_reg[stage] <= long_lane_en_reg[stage-1];
          long_tag_reg[stage]     <= long_tag_reg[stage-1];
        end
      end

      wire [63:0] long_data;

      ceu_fpu_dp u_dp (
          .clk     (clk),
          .load    (load),
          .in_op   (in_op),
          .in_a    (in_a[63:0]),
          .in_b    (in_b[63:0]),
          .in_c    (in_c[63:0]),
          .out_data(long_data)
      );

      assign out_lane_en = long_out ? long_lane_en_reg[LONG_LAT-1] : short_lane_en_reg[SHORT_LAT-1];
      assign out_data = long_out ? {64'd0, long_data} : short_data;
      assign out_tag = long_out ? long_tag_reg[LONG_LAT-1] : short_tag_reg[SHORT_LAT-1];
    end else begin : g_no_fp64
      assign out_lane_en = short_lane_en_reg[SHORT_LAT-1];
      assign out_data    = short_data;
      assign out_tag     = short_tag_reg[SHORT_LAT-1];
    end
  endgenerate

  assign out_valid = short_out | long_out;

endmodule
