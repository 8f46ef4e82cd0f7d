// Compaction proof harness

`include "ceu_defs.vh"

module ceu_compact_formal (
    input logic [`CEU_CHANNELS-1:0] exec_mask,
    input logic [              1:0] mode,
    input logic                     one_lane,
    input logic                     quarter,
    input logic [   `CEU_VEC_W-1:0] vector
);

  localparam int Slots = `CEU_CHANNELS;
  localparam int Word = `CEU_DATA_W;

  logic [2:0] cycles;
  logic [4:0] feed_cycles;
  logic [4:0] charge;
  logic [31:0] swz_sel;
  logic [15:0] swz_en;
  logic [31:0] quad_sel;
  logic [15:0] lane_en;
  logic [63:0] chan;
  logic [`CEU_VEC_W-1:0] swizzled;
  logic [`CEU_QUAD_W-1:0] lanes[4];
  logic [`CEU_VEC_W-1:0] placed[4];
  logic [`CEU_CHANNELS-1:0] wen[4];

  ceu_compact_sched u_sched (
      .exec_mask(exec_mask),
      .mode(mode),
      .one_lane(one_lane),
      .quarter(quarter),
      .cycles(cycles),
      .feed_cycles(feed_cycles),
      .charge(charge),
      .swz_sel(swz_sel),
      .swz_en(swz_en),
      .quad_sel(quad_sel),
      .lane_en(lane_en),
      .chan(chan)
  );

  ceu_compact_swz u_swz (
      .in_data (vector),
      .swz_sel (swz_sel),
      .swz_en  (swz_en),
      .out_data(swizzled)
  );

  for (genvar k = 0; k < 4; k++) begin : g_cycle
    ceu_compact_sel u_sel (
        .in_data (swizzled),
        .quad_sel(quad_sel[8*k+:8]),
        .out_data(lanes[k])
    );

    ceu_compact_inv u_inv (
        .in_data(lanes[k]),
        .lane_en(lane_en[4*k+:4]),
        .chan(chan[16*k+:16]),
        .out_data(placed[k]),
        .out_wen(wen[k])
    );
  end

  // Reference counts from the mask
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

  function automatic int nth_nonempty_quad(input logic [15:0] bits, input int n);
    int seen = 0;
    int found = 0;
    for (int q = 0; q < 4; q++) begin
      if (|bits[4*q+:4]) begin
        if (seen == n) found = q;
        seen++;
      end
    end
    return found;
  endfunction

  int popcount;
  int quads;
  int expect_cycles;
  int expect_feed;
  int expect_charge;

  always_comb begin
    popcount = count_bits(exec_mask);
    quads = nonempty_quads(exec_mask);
    case (mode)
      `CEU_MODE_SCC: expect_cycles = (popcount + 3) / 4;
      `CEU_MODE_BCC: expect_cycles = quads;
      default: expect_cycles = (popcount == 0) ? 0 : 4;
    endcase
    if (one_lane && mode == `CEU_MODE_SCC) expect_feed = popcount;
    else if (one_lane || quarter) expect_feed = 4 * expect_cycles;
    else expect_feed = expect_cycles;
    if (popcount == 0) expect_charge = (mode == `CEU_MODE_BCC) ? 0 : 1;
    else expect_charge = expect_feed;
  end

  // Check counts
  always_comb begin
    if (mode != 2'd3) begin
      assert (int'(cycles) == expect_cycles);
      assert (int'(feed_cycles) == expect_feed);
      assert (int'(charge) == expect_charge);
    end
  end

  // Check each enabled slot against the mode rule
  always_comb begin
    if (mode != 2'd3) begin
      for (int s = 0; s < Slots; s++) begin
        automatic int k = s / 4;
        automatic int l = s % 4;
        automatic logic [3:0] c = chan[4*s+:4];
        automatic logic [1:0] q = quad_sel[2*s+:2];
        assert (c == {q, swz_sel[8*q+2*l+:2]});
        if (lane_en[s]) begin
          assert (exec_mask[c]);
          assert (k < int'(cycles));
        end
        case (mode)
          `CEU_MODE_SCC: begin
            assert (lane_en[s] == (s < popcount));
            if (lane_en[s]) assert (count_bits(exec_mask & ((16'd1 << c) - 16'd1)) == s);
          end
          `CEU_MODE_BCC: begin
            assert (lane_en[s] == (k < quads && exec_mask[4*nth_nonempty_quad(exec_mask, k)+l]));
            if (k < quads) assert (int'(c) == 4 * nth_nonempty_quad(exec_mask, k) + l);
          end
          default: begin
            assert (lane_en[s] == exec_mask[s]);
            assert (int'(c) == s);
          end
        endcase
      end
    end
  end

  // Check that enabled slots and mask channels pair up exactly
  always_comb begin
    if (mode != 2'd3) begin
      for (int s = 0; s < Slots; s++) begin
        for (int t = s + 1; t < Slots; t++) begin
          if (lane_en[s] && lane_en[t]) assert (chan[4*s+:4] != chan[4*t+:4]);
        end
      end
      for (int c = 0; c < Slots; c++) begin
        automatic int taken = 0;
        for (int s = 0; s < Slots; s++) taken += int'(lane_en[s] && chan[4*s+:4] == c[3:0]);
        assert (taken == int'(exec_mask[c]));
      end
    end
  end

  // Check the round trip through swizzle, select and inverse
  always_comb begin
    if (mode != 2'd3) begin
      assert ((wen[0] | wen[1] | wen[2] | wen[3]) == exec_mask);
      for (int k = 0; k < 4; k++) begin
        for (int j = k + 1; j < 4; j++) assert ((wen[k] & wen[j]) == 16'd0);
        for (int c = 0; c < Slots; c++) begin
          if (wen[k][c]) assert (placed[k][Word*c+:Word] == vector[Word*c+:Word]);
        end
      end
    end
  end

endmodule
