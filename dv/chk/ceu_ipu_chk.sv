// Integer pipe checker

`include "ceu_defs.vh"

module ceu_ipu_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [ `CEU_POP_W-1:0] in_op,
    input logic [ `CEU_LANES-1:0] in_lane_en,
    input logic [`CEU_PTAG_W-1:0] in_tag,
    input logic                   out_valid,
    input logic [ `CEU_LANES-1:0] out_lane_en,
    input logic [`CEU_PTAG_W-1:0] out_tag
);

  localparam int IntLat = `CEU_INT_LAT;
  localparam int SfuLat = `CEU_SFU_LAT;

  wire op_is_sfu = in_op[`CEU_POP_OP] >= `CEU_OP_RCP && in_op[`CEU_POP_OP] <= `CEU_OP_COS;
  wire accept_int = in_valid && in_ready && !op_is_sfu;
  wire accept_sfu = in_valid && in_ready && op_is_sfu;

  // Operations taken, cleared by reset as the pipe drops them
  logic [IntLat:1] int_taken;
  logic [SfuLat:1] sfu_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_taken <= '0;
      sfu_taken <= '0;
    end else begin
      int_taken <= {int_taken[IntLat-1:1], accept_int};
      sfu_taken <= {sfu_taken[SfuLat-1:1], accept_sfu};
    end
  end

  // Handshake and reset
  a_known :
  assert property (@(posedge clk) !$isunknown({in_ready, out_valid}));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_valid && !in_ready);

  // The pipe holds back only an integer result that meets an SFU result
  a_ready_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    !in_ready |-> !op_is_sfu && sfu_taken[SfuLat-IntLat]);

  a_ready_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !op_is_sfu && !sfu_taken[SfuLat-IntLat] |-> in_ready);

  a_sfu_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) op_is_sfu |-> in_ready);

  // Every result leaves at its own latency with its own tag and lanes
  a_int_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_int |-> ##IntLat out_valid && out_tag == $past(
      in_tag, IntLat
  ) && out_lane_en == $past(
      in_lane_en, IntLat
  ));

  a_sfu_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_sfu |-> ##SfuLat out_valid && out_tag == $past(
      in_tag, SfuLat
  ) && out_lane_en == $past(
      in_lane_en, SfuLat
  ));

  // No result without an operation, and never two in one slot
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid == (int_taken[IntLat] || sfu_taken[SfuLat]));

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(int_taken[IntLat] && sfu_taken[SfuLat]));

  c_ready_low :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

  c_back_to_back_sfu :
  cover property (@(posedge clk) disable iff (!rst_n) accept_sfu ##1 accept_sfu);

endmodule
