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

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int IntLat = `CEU_INT_LAT;
  localparam int SfuLat = `CEU_SFU_LAT;
  localparam int Gap = SfuLat - IntLat;
  localparam int EntryW = 1 + `CEU_LANES + `CEU_PTAG_W;

  wire op_is_sfu = in_op[`CEU_POP_OP] >= `CEU_OP_RCP && in_op[`CEU_POP_OP] <= `CEU_OP_COS;
  wire accept = in_valid && in_ready;

  // Model of the input register: an integer operation waits there while the
  // SFU result of its slot is on the way
  logic held_valid;
  logic held_sfu;
  logic [`CEU_LANES-1:0] held_lanes;
  logic [`CEU_PTAG_W-1:0] held_tag;
  logic [EntryW-1:0] int_line[1:SfuLat];
  logic [EntryW-1:0] sfu_line[1:SfuLat];

  wire ready_model = !(held_valid && !held_sfu && sfu_line[Gap][EntryW-1]);
  wire leave = held_valid && in_ready;
  wire int_due = int_line[IntLat-1][EntryW-1];
  wire sfu_due = sfu_line[SfuLat-1][EntryW-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_sfu   <= 1'b0;
      for (int age = 1; age <= SfuLat; age++) begin
        int_line[age] <= '0;
        sfu_line[age] <= '0;
      end
    end else begin
      if (in_ready) begin
        held_valid <= in_valid;
        held_sfu   <= op_is_sfu;
        held_lanes <= in_lane_en;
        held_tag   <= in_tag;
      end
      int_line[1] <= {leave && !held_sfu, held_lanes, held_tag};
      sfu_line[1] <= {leave && held_sfu, held_lanes, held_tag};
      for (int age = 2; age <= SfuLat; age++) begin
        int_line[age] <= int_line[age-1];
        sfu_line[age] <= sfu_line[age-1];
      end
    end
  end

  // Handshake and reset
  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({in_ready, out_valid}));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !out_valid && in_ready);

  // The pipe holds back only an integer operation whose slot an SFU result takes
  a_ready_model :
  assert property (@(posedge clk) disable iff (in_reset) in_ready == ready_model);

  a_sfu_never_held :
  assert property (@(posedge clk) disable iff (in_reset) held_valid && held_sfu |-> in_ready);

  // Every result leaves at its own latency with its own tag and lanes
  a_no_spurious :
  assert property (@(posedge clk) disable iff (in_reset) out_valid == (int_due || sfu_due));

  a_int_result :
  assert property (@(posedge clk) disable iff (in_reset)
    int_due |-> {out_lane_en, out_tag} == int_line[IntLat-1][EntryW-2:0]);

  a_sfu_result :
  assert property (@(posedge clk) disable iff (in_reset)
    sfu_due |-> {out_lane_en, out_tag} == sfu_line[SfuLat-1][EntryW-2:0]);

  a_int_latency :
  assert property (@(posedge clk) disable iff (in_reset)
    accept && !op_is_sfu ##1 in_ready |-> ##(IntLat - 1) out_valid && out_tag == $past(
      in_tag, IntLat
  ));

  a_sfu_latency :
  assert property (@(posedge clk) disable iff (in_reset)
    accept && op_is_sfu |-> ##SfuLat out_valid && out_tag == $past(
      in_tag, SfuLat
  ));

  a_no_collision :
  assert property (@(posedge clk) disable iff (in_reset) !(int_due && sfu_due));

  c_ready_low :
  cover property (@(posedge clk) disable iff (in_reset) in_valid && !in_ready);

  c_back_to_back_sfu :
  cover property (@(posedge clk) disable iff (in_reset) accept && op_is_sfu ##1 accept && op_is_sfu);

endmodule
