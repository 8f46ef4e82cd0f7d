// Compaction schedule checker

`include "ceu_defs.vh"

module ceu_compact_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic [  `CEU_CHANNELS-1:0] exec_mask,
    input logic [                1:0] mode,
    input logic                       one_lane,
    input logic                       quarter,
    input logic [                2:0] cycles,
    input logic [                4:0] feed_cycles,
    input logic [                4:0] charge,
    input logic [`CEU_CHANNELS*2-1:0] swz_sel,
    input logic [  `CEU_CHANNELS-1:0] swz_en,
    input logic [`CEU_CHANNELS*2-1:0] quad_sel,
    input logic [  `CEU_CHANNELS-1:0] lane_en,
    input logic [`CEU_CHANNELS*4-1:0] chan
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int Slots = `CEU_CHANNELS;

  function automatic int count_bits(input logic [15:0] bits);
    int total = 0;
    for (int i = 0; i < 16; i++) total += int'(bits[i]);
    return total;
  endfunction

  function automatic int nonempty_quads(input logic [15:0] bits);
    int total = 0;
    for (int q = 0; q < 4; q++) total += int'(|bits[4*q+:4]);
    return total;
  endfunction

  function automatic int expected_cycles(input logic [15:0] bits, input logic [1:0] how);
    case (how)
      `CEU_MODE_SCC: return (count_bits(bits) + 3) / 4;
      `CEU_MODE_BCC: return nonempty_quads(bits);
      default: return (bits == 16'd0) ? 0 : 4;
    endcase
  endfunction

  function automatic int expected_feed(input logic [15:0] bits, input logic [1:0] how,
                                       input logic single, input logic slow);
    if (single && how == `CEU_MODE_SCC) return count_bits(bits);
    if (single || slow) return 4 * expected_cycles(bits, how);
    return expected_cycles(bits, how);
  endfunction

  function automatic int expected_charge(input logic [15:0] bits, input logic [1:0] how,
                                         input logic single, input logic slow);
    if (bits == 16'd0) return (how == `CEU_MODE_BCC) ? 0 : 1;
    return expected_feed(bits, how, single, slow);
  endfunction

  function automatic int taken_count(input logic [15:0] enables, input logic [63:0] channels,
                                     input int channel);
    int total = 0;
    for (int s = 0; s < 16; s++) total += int'(enables[s] && int'(channels[4*s+:4]) == channel);
    return total;
  endfunction

  // Counts
  a_cycles :
  assert property (@(posedge clk) disable iff (in_reset) int'(cycles) == expected_cycles(
      exec_mask, mode
  ));

  a_feed :
  assert property (@(posedge clk) disable iff (in_reset) int'(feed_cycles) == expected_feed(
      exec_mask, mode, one_lane, quarter
  ));

  a_charge :
  assert property (@(posedge clk) disable iff (in_reset) int'(charge) == expected_charge(
      exec_mask, mode, one_lane, quarter
  ));

  // Per-slot rules
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    a_datapath :
    assert property (@(posedge clk) disable iff (in_reset)
      chan[4*s+:4] == {quad_sel[2*s+:2], swz_sel[8*quad_sel[2*s+:2]+2*(s%4)+:2]});

    a_in_mask :
    assert property (@(posedge clk) disable iff (in_reset)
      lane_en[s] |-> exec_mask[chan[4*s+:4]] && (s / 4) < int'(cycles));

    a_scc_rank :
    assert property (@(posedge clk) disable iff (in_reset)
      mode == `CEU_MODE_SCC |-> lane_en[s] == (s < count_bits(
        exec_mask
    )) && (!lane_en[s] || count_bits(
        exec_mask & ((16'd1 << chan[4*s+:4]) - 16'd1)
    ) == s));

    a_off_identity :
    assert property (@(posedge clk) disable iff (in_reset)
      mode == `CEU_MODE_OFF |-> lane_en[s] == exec_mask[s] && int'(chan[4*s+:4]) == s);

    a_bcc_quad :
    assert property (@(posedge clk) disable iff (in_reset)
      mode == `CEU_MODE_BCC && (s / 4) < int'(cycles) |->
        int'(chan[4*s+:2]) == s % 4 && |exec_mask[4*quad_sel[2*s+:2]+:4] &&
        nonempty_quads(
        exec_mask & ((16'd1 << (4 * quad_sel[2*s+:2])) - 16'd1)
    ) == s / 4);

    a_swizzle_enable :
    assert property (@(posedge clk) disable iff (in_reset)
      swz_en[s] |-> exec_mask[4*(s/4)+int'(swz_sel[2*s+:2])]);

    // Every mask channel taken exactly once, and nothing else
    a_taken_once :
    assert property (@(posedge clk) disable iff (in_reset) taken_count(
        lane_en, chan, s
    ) == int'(exec_mask[s]));
  end

endmodule
