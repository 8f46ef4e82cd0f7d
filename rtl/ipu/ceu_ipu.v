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

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam WORD = `CEU_DATA_W;
  localparam LANES = `CEU_LANES;
  localparam TAG_W = `CEU_PTAG_W;
  localparam INT_LAT = `CEU_INT_LAT;
  localparam SFU_LAT = `CEU_SFU_LAT;
  localparam GAP = SFU_LAT - INT_LAT;

  wire [7:0] opcode = in_op[`CEU_POP_OP];
  wire op_is_sfu = (opcode >= `CEU_OP_RCP) && (opcode <= `CEU_OP_COS);

  // Decode the adder and multiplier controls ahead of the input register
  wire op_subtract = (opcode == `CEU_OP_ISUB);
  wire [3:0] func = in_op[`CEU_POP_FUNC];
  wire op_signed_high = (opcode == `CEU_OP_IMULHI) & ~func[`CEU_FUNC_UNSIGNED];

  // Input register, which holds an integer operation while its slot is taken

  reg ready_reg;
  reg held_valid_reg;
  reg held_sfu_reg;
  reg [7:0] held_opcode_reg;
  reg [3:0] held_func_reg;
  reg held_imm_reg;
  reg held_subtract_reg;
  reg held_signed_high_reg;
  reg [LANES-1:0] held_lane_en_reg;
  reg [`CEU_QUAD_W-1:0] held_a_reg;
  reg [`CEU_QUAD_W-1:0] held_b_reg;
  reg [`CEU_QUAD_W-1:0] held_c_reg;
  reg [LANES-1:0] held_pred_reg;
  reg [TAG_W-1:0] held_tag_reg;

  // Result tracking per latency, bit k for an operation that left k cycles ago
  reg [INT_LAT-1:1] int_valid_reg;
  reg [SFU_LAT-1:1] sfu_valid_reg;
  reg [LANES-1:0] int_lane_reg[1:INT_LAT-1];
  reg [TAG_W-1:0] int_tag_reg[1:INT_LAT-1];
  reg [LANES-1:0] sfu_lane_reg[1:SFU_LAT-1];
  reg [TAG_W-1:0] sfu_tag_reg[1:SFU_LAT-1];

  wire advance = held_valid_reg & ready_reg;
  wire advance_int = advance & ~held_sfu_reg;
  wire advance_sfu = advance & held_sfu_reg;
  wire [SFU_LAT-1:0] sfu_age = {sfu_valid_reg, advance_sfu};

  wire held_valid_next = ready_reg ? in_valid : held_valid_reg;
  wire held_sfu_next = ready_reg ? op_is_sfu : held_sfu_reg;

  // Wait one cycle for every SFU result that the integer result would meet
  wire wait_next = held_valid_next & ~held_sfu_next & sfu_age[GAP-1];

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      ready_reg      <= 1'b1;
      held_valid_reg <= 1'b0;
      held_sfu_reg   <= 1'b0;
      int_valid_reg  <= {(INT_LAT - 1) {1'b0}};
      sfu_valid_reg  <= {(SFU_LAT - 1) {1'b0}};
    end else begin
      ready_reg      <= ~wait_next;
      held_valid_reg <= held_valid_next;
      held_sfu_reg   <= held_sfu_next;
      int_valid_reg  <= {int_valid_reg[INT_LAT-2:1], advance_int};
      sfu_valid_reg  <= {sfu_valid_reg[SFU_LAT-2:1], advance_sfu};
    end
  end

  always @(posedge clk) begin
    if (ready_reg) begin
      held_opcode_reg      <= opcode;
      held_func_reg        <= func;
      held_imm_reg         <= in_op[`CEU_POP_IMM];
      held_subtract_reg    <= op_subtract;
      held_signed_high_reg <= op_signed_high;
      held_lane_en_reg     <= in_lane_en;
      held_a_reg           <= in_a;
      held_b_reg           <= in_b;
      held_c_reg           <= in_c;
      held_pred_reg        <= in_pred;
      held_tag_reg         <= in_tag;
    end
  end

  assign in_ready = ready_reg;

  // Carry lane enables and tags beside the data
  integer stage;

  always @(posedge clk) begin
    int_lane_reg[1] <= held_lane_en_reg;
    int_tag_reg[1]  <= held_tag_reg;
    sfu_lane_reg[1] <= held_lane_en_reg;
    sfu_tag_reg[1]  <= held_tag_reg;
    for (stage = 2; stage < INT_LAT; stage = stage + 1) begin
      int_lane_reg[stage] <= int_lane_reg[stage-1];
      int_tag_reg[stage]  <= int_tag_reg[stage-1];
    end
    for (stage = 2; stage < SFU_LAT; stage = stage + 1) begin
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
          .in_opcode(held_opcode_reg),
          .in_func(held_func_reg),
          .in_imm(held_imm_reg),
          .in_subtract(held_subtract_reg),
          .in_signed_high(held_signed_high_reg),
          .in_a(held_a_reg[WORD*lane+:WORD]),
          .in_b(held_b_reg[WORD*lane+:WORD]),
          .in_c(held_c_reg[WORD*lane+:WORD]),
          .in_pred(held_pred_reg[lane]),
          .out_data(int_data[WORD*lane+:WORD])
      );
    end
  endgenerate

  // One special-function lane on lane 0
  wire [WORD-1:0] sfu_data;

  ceu_sfu u_sfu (
      .clk(clk),
      .in_opcode(held_opcode_reg),
      .in_data(held_a_reg[WORD-1:0]),
      .out_data(sfu_data)
  );

  // Merge the two result streams
  wire int_out = int_valid_reg[INT_LAT-1];
  wire sfu_out = sfu_valid_reg[SFU_LAT-1];
  wire [LANES-1:0] int_lanes = int_lane_reg[INT_LAT-1];
  wire [LANES-1:0] sfu_lanes = sfu_lane_reg[SFU_LAT-1];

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

  assign out_valid = int_out | sfu_out;
  assign out_lane_en = int_out ? int_lanes : (sfu_out ? sfu_lanes : {LANES{1'b0}});
  assign out_data = merged;
  assign out_tag = int_out ? int_tag_reg[INT_LAT-1] : sfu_tag_reg[SFU_LAT-1];

endmodule
