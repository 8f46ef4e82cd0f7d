// FPU pipe checker

`include "ceu_defs.vh"

module ceu_fpu_chk #(
    parameter int VARIANT = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [ `CEU_POP_W-1:0] in_op,
    input logic [            3:0] in_lane_en,
    input logic [`CEU_PTAG_W-1:0] in_tag,
    input logic                   out_valid,
    input logic [            3:0] out_lane_en,
    input logic [`CEU_PTAG_W-1:0] out_tag
);

  localparam int SHORT_LAT = `CEU_FPU_LAT;
  localparam int LONG_LAT = `CEU_FP64_LAT;
  localparam bit HAS_FP64 = (VARIANT == int'(`CEU_VARIANT_C));

  logic [7:0] opcode;
  logic is_fp64;
  logic accept_short;
  logic accept_long;

  assign opcode = in_op[`CEU_POP_OP];
  assign is_fp64 = HAS_FP64 && (opcode inside {`CEU_OP_DFMA, `CEU_OP_DADD, `CEU_OP_DMUL,
      `CEU_OP_F2D, `CEU_OP_D2F});
  assign accept_short = in_valid && in_ready && !is_fp64;
  assign accept_long = in_valid && in_ready && is_fp64;

  // Record accepted operations by age
  logic [LONG_LAT:1] short_age;
  logic [LONG_LAT:1] long_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_age <= '0;
      long_age  <= '0;
    end else begin
      short_age <= {short_age[LONG_LAT-1:1], accept_short};
      long_age  <= {long_age[LONG_LAT-1:1], accept_long};
    end
  end

  // Results land exactly one latency after acceptance, with their tag. The sampled rst_n is
  // repeated because disable iff sees the value after the edge, which misses a one-cycle reset.
  property p_short_result;
    logic [`CEU_PTAG_W-1:0] tag
    ;
    logic [3:0] lanes;
    @(posedge clk) disable iff (!rst_n) (rst_n && accept_short,
    tag = in_tag
    ,
    lanes = in_lane_en
    ) |-> ##SHORT_LAT(out_valid && out_tag == tag && out_lane_en == lanes);
  endproperty

  property p_long_result;
    logic [`CEU_PTAG_W-1:0] tag
    ;
    logic [3:0] lanes;
    @(posedge clk) disable iff (!rst_n) (rst_n && accept_long,
    tag = in_tag
    ,
    lanes = in_lane_en
    ) |-> ##LONG_LAT(out_valid && out_tag == tag && out_lane_en == lanes);
  endproperty

  a_short_result :
  assert property (p_short_result)
  else
    $error("ceu_fpu_chk: FP32 result missing or wrong tag %0d cycles after acceptance", SHORT_LAT);

  a_long_result :
  assert property (p_long_result)
  else
    $error("ceu_fpu_chk: FP64 result missing or wrong tag %0d cycles after acceptance", LONG_LAT);

  // Every result belongs to an accepted operation
  a_no_orphan :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (short_age[SHORT_LAT] || long_age[LONG_LAT]))
  else $error("ceu_fpu_chk: result without an accepted operation");

  // Two results never share a writeback slot
  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(short_age[SHORT_LAT] && long_age[LONG_LAT]))
  else $error("ceu_fpu_chk: FP32 and FP64 results meet at the writeback slot");

  // Ready follows the operation and the reserved slots, never in_valid
  logic ready_model;

  assign ready_model = !HAS_FP64 || is_fp64 || !long_age[LONG_LAT-SHORT_LAT];

  a_ready_model :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == ready_model)
  else
    $error("ceu_fpu_chk: in_ready is %0b, expected %0b", $sampled(in_ready), $sampled(ready_model));

  // FP64 operations use lane 0 only
  a_fp64_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) accept_long |-> in_lane_en[3:1] == 3'b000)
  else $error("ceu_fpu_chk: FP64 operation with lanes 1 to 3 enabled");

  // Control outputs are known out of reset
  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({out_valid, in_ready}))
  else $error("ceu_fpu_chk: out_valid or in_ready unknown");

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_tag, out_lane_en}
  ))
  else $error("ceu_fpu_chk: unknown tag or lane enables on a result");

  c_fp64_stall :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

endmodule

bind ceu_fpu ceu_fpu_chk #(
    .VARIANT(VARIANT)
) u_fpu_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_op      (in_op),
    .in_lane_en (in_lane_en),
    .in_tag     (in_tag),
    .out_valid  (out_valid),
    .out_lane_en(out_lane_en),
    .out_tag    (out_tag)
);
