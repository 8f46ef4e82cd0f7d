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

  localparam SHORT_LAT = `CEU_FPU_LAT;
  localparam LONG_LAT = `CEU_FP64_LAT;
  localparam HAS_FP64 = (VARIANT == `CEU_VARIANT_C);

  wire [7:0] opcode = in_op[`CEU_POP_OP];
  wire is_fp64 = HAS_FP64 && ((opcode == `CEU_OP_DFMA) || (opcode == `CEU_OP_DADD) ||
      (opcode == `CEU_OP_DMUL) || (opcode == `CEU_OP_F2D) || (opcode == `CEU_OP_D2F));
  wire accept = in_valid & in_ready;
  wire accept_short = accept & ~is_fp64;

  // Track four-lane operations

  reg [SHORT_LAT-1:1] short_valid_reg;
  reg [3:0] short_lane_en_reg[1:SHORT_LAT-1];
  reg [`CEU_PTAG_W-1:0] short_tag_reg[1:SHORT_LAT-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      short_valid_reg <= {(SHORT_LAT - 1) {1'b0}};
    end else begin
      short_valid_reg <= {short_valid_reg[SHORT_LAT-2:1], accept_short};
    end
  end

  always @(posedge clk) begin
    short_lane_en_reg[1] <= in_lane_en;
    short_tag_reg[1]     <= in_tag;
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
          .clk   (clk),
          .op    (in_op),
          .src_a (in_a[32*lane+:32]),
          .src_b (in_b[32*lane+:32]),
          .src_c (in_c[32*lane+:32]),
          .result(short_data[32*lane+:32])
      );
    end
  endgenerate

  // Reserve writeback slots and select the result

  reg out_valid_reg;
  reg [3:0] out_lane_en_reg;
  reg [127:0] out_data_reg;
  reg [`CEU_PTAG_W-1:0] out_tag_reg;

  generate
    if (HAS_FP64) begin : g_fp64
      reg [LONG_LAT-1:1] long_valid_reg;
      reg [3:0] long_lane_en_reg[1:LONG_LAT-1];
      reg [`CEU_PTAG_W-1:0] long_tag_reg[1:LONG_LAT-1];
      reg [LONG_LAT:1] slot_reg;
      reg [LONG_LAT:1] slot_next;
      integer slot;
      wire accept_long = accept & is_fp64;

      // Bit k of slot_reg marks the writeback slot k cycles ahead as taken
      always @* begin
        for (slot = 1; slot < LONG_LAT; slot = slot + 1) begin
          slot_next[slot] = slot_reg[slot+1] |
              (accept_short && (slot + 1 == SHORT_LAT)) |
              (accept_long && (slot + 1 == LONG_LAT));
        end
        slot_next[LONG_LAT] = 1'b0;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          slot_reg       <= {LONG_LAT{1'b0}};
          long_valid_reg <= {(LONG_LAT - 1) {1'b0}};
        end else begin
          slot_reg       <= slot_next;
          long_valid_reg <= {long_valid_reg[LONG_LAT-2:1], accept_long};
        end
      end

      always @(posedge clk) begin
        long_lane_en_reg[1] <= in_lane_en;
        long_tag_reg[1]     <= in_tag;
        for (stage = 2; stage < LONG_LAT; stage = stage + 1) begin
          long_lane_en_reg[stage] <= long_lane_en_reg[stage-1];
          long_tag_reg[stage]     <= long_tag_reg[stage-1];
        end
      end

      wire [63:0] long_data;

      ceu_fpu_dp u_dp (
          .clk   (clk),
          .op    (in_op),
          .src_a (in_a[63:0]),
          .src_b (in_b[63:0]),
          .src_c (in_c[63:0]),
          .result(long_data)
      );

      assign in_ready = is_fp64 ? ~slot_reg[LONG_LAT] : ~slot_reg[SHORT_LAT];

      wire long_last = long_valid_reg[LONG_LAT-1];

      always @(posedge clk) begin
        if (!rst_n) begin
          out_valid_reg <= 1'b0;
        end else begin
          out_valid_reg <= short_valid_reg[SHORT_LAT-1] | long_last;
        end
      end

      always @(posedge clk) begin
        out_lane_en_reg <= long_last ? long_lane_en_reg[LONG_LAT-1] :
            short_lane_en_reg[SHORT_LAT-1];
        out_data_reg <= long_last ? {64'd0, long_data} : short_data;
        out_tag_reg <= long_last ? long_tag_reg[LONG_LAT-1] : short_tag_reg[SHORT_LAT-1];
      end
    end else begin : g_no_fp64
      assign in_ready = 1'b1;

      always @(posedge clk) begin
        if (!rst_n) begin
          out_valid_reg <= 1'b0;
        end else begin
          out_valid_reg <= short_valid_reg[SHORT_LAT-1];
        end
      end

      always @(posedge clk) begin
        out_lane_en_reg <= short_lane_en_reg[SHORT_LAT-1];
        out_data_reg    <= short_data;
        out_tag_reg     <= short_tag_reg[SHORT_LAT-1];
      end
    end
  endgenerate

  assign out_valid   = out_valid_reg;
  assign out_lane_en = out_lane_en_reg;
  assign out_data    = out_data_reg;
  assign out_tag     = out_tag_reg;

endmodule
