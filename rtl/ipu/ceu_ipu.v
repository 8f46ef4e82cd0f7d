// Integer and special-function pipe

`include "ceu_defs.vh"

module ceu_ipu (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    output wire                   in_ready,
    // Source modifiers apply to floating-point operations, so the neg and abs
    // fields of in_op are left unread here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `CEU_POP_W-1:0] in_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `CEU_LANES-1:0] in_lane_en,
    input  wire [`CEU_QUAD_W-1:0] in_a,
    input  wire [`CEU_QUAD_W-1:0] in_b,
    input  wire [`CEU_QUAD_W-1:0] in_c,
    input  wire [ `CEU_LANES-1:0] in_pred,
    input  wire [`CEU_PTAG_W-1:0] in_tag,
    output wire                   out_valid,
    output wire [ `CEU_LANES-1:0] out_lane_en,
    output wire [`CEU_QUAD_W-1:0] out_data,
    output wire [`CEU_PTAG_W-1:0] out_tag
);

  localparam WORD = `CEU_DATA_W;
  localparam LANES = `CEU_LANES;
  localparam TAG_W = `CEU_PTAG_W;
  localparam INT_LAT = `CEU_INT_LAT;
  localparam SFU_LAT = `CEU_SFU_LAT;

  wire [7:0] opcode = in_op[`CEU_POP_OP];
  wire op_is_sfu = (opcode >= `CEU_OP_RCP) && (opcode <= `CEU_OP_COS);

  // Writeback slots already claimed, bit j for the cycle j ahead
  reg [SFU_LAT-1:1] claim_reg;
  reg [SFU_LAT-1:1] claim_next;

  // Result tracking per latency
  reg [INT_LAT:1] int_valid_reg;
  reg [SFU_LAT:1] sfu_valid_reg;
  reg [LANES-1:0] int_lane_reg[1:INT_LAT];
  reg [TAG_W-1:0] int_tag_reg[1:INT_LAT];
  reg [LANES-1:0] sfu_lane_reg[1:SFU_LAT];
  reg [TAG_W-1:0] sfu_tag_reg[1:SFU_LAT];

  // An integer result four cycles out may only land in a free slot
  assign in_ready = rst_n & (op_is_sfu | ~claim_reg[INT_LAT]);

  wire accept = in_valid & in_ready;
  wire accept_int = accept & ~op_is_sfu;
  wire accept_sfu = accept & op_is_sfu;

  // Shift the slot claims
  always @* begin
    claim_next = {1'b0, claim_reg[SFU_LAT-1:2]};
    claim_next[INT_LAT-1] = claim_next[INT_LAT-1] | accept_int;
    claim_next[SFU_LAT-1] = claim_next[SFU_LAT-1] | accept_sfu;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_reg <= {(SFU_LAT - 1) {1'b0}};
      int_valid_reg <= {INT_LAT{1'b0}};
      sfu_valid_reg <= {SFU_LAT{1'b0}};
    end else begin
      claim_reg <= claim_next;
      int_valid_reg <= {int_valid_reg[INT_LAT-1:1], accept_int};
      sfu_valid_reg <= {sfu_valid_reg[SFU_LAT-1:1], accept_sfu};
    end
  end

  // Carry lane enables and tags beside the data
  integer stage;

  always @(posedge clk) begin
    int_lane_reg[1] <= in_lane_en;
    int_tag_reg[1]  <= in_tag;
    sfu_lane_reg[1] <= in_lane_en;
    sfu_tag_reg[1]  <= in_tag;
    for (stage = 2; stage <= INT_LAT; stage = stage + 1) begin
      int_lane_reg[stage] <= int_lane_reg[stage-1];
      int_tag_reg[stage]  <= int_tag_reg[stage-1];
    end
    for (stage = 2; stage <= SFU_LAT; stage = stage + 1) begin
      sfu_lane_reg[stage] <= sfu_lane_reg[stage-1];
      sfu_tag_reg[stage]  <= sfu_tag_reg[stage-1];
    end
  end

  // Four integer lanes
  wire [`CEU_QUAD_W-1:0] int_data;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      ceu_ipu_lane u_lane (
          .clk(clk),
          .in_opcode(opcode),
          .in_func(in_op[`CEU_POP_FUNC]),
          .in_imm(in_op[`CEU_POP_IMM]),
          .in_a(in_a[WORD*lane+:WORD]),
          .in_b(in_b[WORD*lane+:WORD]),
          .in_c(in_c[WORD*lane+:WORD]),
          .in_pred(in_pred[lane]),
          .out_data(int_data[WORD*lane+:WORD])
      );
    end
  endgenerate

  // One special-function lane on lane 0
  wire [WORD-1:0] sfu_data;

  ceu_sfu u_sfu (
      .clk(clk),
      .in_opcode(opcode),
      .in_data(in_a[WORD-1:0]),
      .out_data(sfu_data)
  );

  // Merge the two result streams
  wire int_out = int_valid_reg[INT_LAT];
  wire sfu_out = sfu_valid_reg[SFU_LAT];
  wire [LANES-1:0] int_lanes = int_lane_reg[INT_LAT];
  wire [LANES-1:0] sfu_lanes = sfu_lane_reg[SFU_LAT];

  reg [`CEU_QUAD_W-1:0] merged;
  integer l;

  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (int_out) begin
        merged[WORD*l+:WORD] = int_lanes[l] ? int_data[WORD*l+:WORD] : {WORD{1'b0}};
      end else if (l == 0) begin
        merged[WORD*l+:WORD] = (sfu_out & sfu_lanes[0]) ? sfu_data : {WORD{1'b0}};
      end else begin
        merged[WORD*l+:WORD] = {WORD{1'b0}};
      end
    end
  end

  // Present nothing while in reset, the registers clear at the next edge
  assign out_valid = rst_n & (int_out | sfu_out);
  assign out_lane_en = int_out ? int_lanes : (sfu_out ? sfu_lanes : {LANES{1'b0}});
  assign out_data = merged;
  assign out_tag = int_out ? int_tag_reg[INT_LAT] : sfu_tag_reg[SFU_LAT];

endmodule
