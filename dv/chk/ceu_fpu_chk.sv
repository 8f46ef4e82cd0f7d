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

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int SHORT_LAT = `CEU_FPU_LAT;
  localparam int LONG_LAT = `CEU_FP64_LAT;
  localparam int GAP = LONG_LAT - SHORT_LAT;
  localparam bit HAS_FP64 = (VARIANT == int'(`CEU_VARIANT_C));
  localparam int ENTRY_W = 1 + 4 + `CEU_PTAG_W;

  logic [7:0] opcode;
  logic is_fp64;
  logic accept;

  assign opcode = in_op[`CEU_POP_OP];
  assign is_fp64 = HAS_FP64 && (opcode inside {`CEU_OP_DFMA, `CEU_OP_DADD, `CEU_OP_DMUL,
      `CEU_OP_F2D, `CEU_OP_D2F});
  assign accept = in_valid && in_ready;

  // Model of the input register: an accepted operation is held there for at
  // least one cycle, and an FP32 operation stays while its slot is taken
  logic held_valid;
  logic held_long;
  logic [3:0] held_lanes;
  logic [`CEU_PTAG_W-1:0] held_tag;
  logic ready_model;
  logic leave;

  // Operations that left the input register, by age: valid, lanes and tag
  logic [ENTRY_W-1:0] short_line[1:LONG_LAT];
  logic [ENTRY_W-1:0] long_line[1:LONG_LAT];

  assign ready_model = !(held_valid && !held_long && long_line[GAP][ENTRY_W-1]);
  assign leave = held_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_long  <= 1'b0;
      for (int age = 1; age <= LONG_LAT; age++) begin
        short_line[age] <= '0;
        long_line[age]  <= '0;
      end
    end else begin
      if (in_ready) begin
        held_valid <= in_valid;
        held_long  <= is_fp64;
        held_lanes <= in_lane_en;
        held_tag   <= in_tag;
      end
      short_line[1] <= {leave && !held_long, held_lanes, held_tag};
      long_line[1]  <= {leave && held_long, held_lanes, held_tag};
      for (int age = 2; age <= LONG_LAT; age++) begin
        short_line[age] <= short_line[age-1];
        long_line[age]  <= long_line[age-1];
      end
    end
  end

  logic short_due;
  logic long_due;

  assign short_due = short_line[SHORT_LAT-1][ENTRY_W-1];
  assign long_due  = long_line[LONG_LAT-1][ENTRY_W-1];

  // Ready is a register that falls only for a held FP32 operation
  a_ready_model :
  assert property (@(posedge clk) disable iff (in_reset) in_ready == ready_model)
  else
    $error("ceu_fpu_chk: in_ready is %0b, expected %0b", $sampled(in_ready), $sampled(ready_model));

  // Results land one latency after the operation leaves the input register
  a_result :
  assert property (@(posedge clk) disable iff (in_reset) out_valid == (short_due || long_due))
  else $error("ceu_fpu_chk: result present %0b, expected %0b", $sampled(out_valid),
                $sampled(short_due || long_due));

  a_short_result :
  assert property (@(posedge clk) disable iff (in_reset)
      short_due |-> {out_lane_en, out_tag} == short_line[SHORT_LAT-1][ENTRY_W-2:0])
  else $error("ceu_fpu_chk: FP32 result with the wrong tag or lanes");

  a_long_result :
  assert property (@(posedge clk) disable iff (in_reset)
      long_due |-> {out_lane_en, out_tag} == long_line[LONG_LAT-1][ENTRY_W-2:0])
  else $error("ceu_fpu_chk: FP64 result with the wrong tag or lanes");

  // An operation that is not held takes exactly one latency
  // The sampled rst_n is repeated because disable iff sees the value after the
  // edge, which misses a one-cycle reset.
  a_short_latency :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && accept && !is_fp64 ##1 in_ready |-> ##(SHORT_LAT - 1) out_valid && out_tag == $past(
      in_tag, SHORT_LAT
  ))
  else $error("ceu_fpu_chk: FP32 result not %0d cycles after acceptance", SHORT_LAT);

  a_long_latency :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && accept && is_fp64 |-> ##LONG_LAT out_valid && out_tag == $past(
      in_tag, LONG_LAT
  ))
  else $error("ceu_fpu_chk: FP64 result not %0d cycles after acceptance", LONG_LAT);

  // Two results never share a writeback slot
  a_no_collision :
  assert property (@(posedge clk) disable iff (in_reset) !(short_due && long_due))
  else $error("ceu_fpu_chk: FP32 and FP64 results meet at the writeback slot");

  // FP64 operations use lane 0 only
  a_fp64_one_lane :
  assert property (@(posedge clk) disable iff (in_reset) accept && is_fp64 |-> in_lane_en[3:1] == 3'b000)
  else $error("ceu_fpu_chk: FP64 operation with lanes 1 to 3 enabled");

  // Control outputs are known out of reset
  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({out_valid, in_ready}))
  else $error("ceu_fpu_chk: out_valid or in_ready unknown");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !out_valid && in_ready)
  else $error("ceu_fpu_chk: result or wait after a reset cycle");

  a_tag_known :
  assert property (@(posedge clk) disable iff (in_reset) out_valid |-> !$isunknown(
      {out_tag, out_lane_en}
  ))
  else $error("ceu_fpu_chk: unknown tag or lane enables on a result");

  c_fp64_stall :
  cover property (@(posedge clk) disable iff (in_reset) in_valid && !in_ready);

endmodule

bind ceu_fpu ceu_fpu_chk #(
    .VARIANT(VARIANT)
) u_fpu_chk (
    .clk        (clk),
    .rst_n      (rst_n_reg),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_op      (in_op),
    .in_lane_en (in_lane_en),
    .in_tag     (in_tag),
    .out_valid  (out_valid),
    .out_lane_en(out_lane_en),
    .out_tag    (out_tag)
);
