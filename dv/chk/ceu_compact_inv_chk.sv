// Compaction inverse checker

`include "ceu_defs.vh"

module ceu_compact_inv_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic [  `CEU_QUAD_W-1:0] in_data,
    input logic [   `CEU_LANES-1:0] lane_en,
    input logic [             15:0] chan,
    input logic [   `CEU_VEC_W-1:0] out_data,
    input logic [`CEU_CHANNELS-1:0] out_wen
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int Word = `CEU_DATA_W;

  // Enabled lanes of one cycle never share a channel
  for (genvar l = 0; l < `CEU_LANES; l++) begin : g_lane
    for (genvar m = l + 1; m < `CEU_LANES; m++) begin : g_other
      a_distinct_lanes :
      assert property (@(posedge clk) disable iff (in_reset)
        lane_en[l] && lane_en[m] |-> chan[4*l+:4] != chan[4*m+:4]);
    end

    a_lane_lands :
    assert property (@(posedge clk) disable iff (in_reset)
      lane_en[l] |-> out_wen[chan[4*l+:4]] &&
        out_data[Word*chan[4*l+:4]+:Word] == in_data[Word*l+:Word]);
  end

  // Write enables come only from enabled lanes
  a_wen_count :
  assert property (@(posedge clk) disable iff (in_reset) $countones(out_wen) == $countones(lane_en));

endmodule
