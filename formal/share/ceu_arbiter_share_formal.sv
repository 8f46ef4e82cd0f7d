// Load-store share rule wait bound proof harness

module ceu_arbiter_share_formal #(
    parameter int Weight0 = 2,
    parameter int Weight1 = 1,
    parameter int Retire = 2,
    parameter int Bound = 20
) (
    input logic       clk,
    input logic [1:0] req,
    input logic       pick_valid,
    input logic       pick_slot,
    input logic       done_valid,
    input logic       done_ctx
);

  localparam int CountW = 3;
  localparam int InFlightMax = 3;
  localparam int RunW = 7;

  logic [      1:0] age = 2'd0;
  logic             rst_n;
  logic             unit_rst_n;
  logic [      1:0] serial;
  logic             grant_valid;
  logic             grant_slot;
  logic [      1:0] warp_hold;
  logic [1:0][CountW:0] in_flight;
  logic [1:0][1:0] quiet;
  logic [1:0][RunW-1:0] hold_run;

  // Hold the block's reset for two cycles, so that the unit's own reset
  // register is low for one, and follow the unit's reset from then on
  always_ff @(posedge clk) if (age != 2'd3) age <= age + 2'd1;
  assign rst_n = age >= 2'd2;
  assign unit_rst_n = age == 2'd3 && dut.rst_n_reg;

  // Warp 0 belongs to context 0 and warp 1 to context 1, every head global.
  // Each global credit comes back with its grant, as from an empty queue, so
  // that only the share rule holds a warp.
  ceu_arbiter_share #(
      .WARPS      (2),
      .SLOT_W     (1),
      .CTXS       (2),
      .CTX_W      (1),
      .DONE_PORTS (1),
      .COUNT_W    (CountW),
      .WEIGHT_W   (2),
      .POOL       (4),
      .LEAD_SHIFT (0),
      .ROUND_SHIFT(1),
      .SERVED_W   (5),
      .SLM_CREDITS(1)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req             (req),
      .warp_ctx        (2'b10),
      .head_instr      ('0),
      .cfg_weight      ({8'(Weight1), 8'(Weight0)}),
      .grant_valid     (grant_valid),
      .grant_slot      (grant_slot),
      .grant_ctx_onehot({grant_valid && grant_slot, grant_valid && !grant_slot}),
      .grant_onehot    ({grant_valid && grant_slot, grant_valid && !grant_slot}),
      .grant_kind      (2'b00),
      .done_valid      (done_valid),
      .done_part       (1'b0),
      .done_ctx        (done_ctx),
      .issue_drop_valid(1'b0),
      .issue_drop_slot (1'b0),
      .agu_drop_valid  (1'b0),
      .agu_drop_slot   (1'b0),
      .msg_take_valid  (1'b0),
      .msg_take_slot   (1'b0),
      .glb_leave       (grant_valid),
      .slm_leave       (1'b0),
      .sample_room     (1'b1),
      .rt_room         (1'b1),
      .sample_full     (2'b00),
      .warp_hold       (warp_hold),
      .serial          (serial)
  );

  // Grant a requesting warp that is not held, one cycle after the decision,
  // as the arbiter does
  always_ff @(posedge clk) begin
    grant_valid <= unit_rst_n && pick_valid;
    grant_slot  <= pick_slot;
  end

  assume property (@(posedge clk) !pick_valid || (req[pick_slot] && !warp_hold[pick_slot]));

  // Decide whenever a warp that is not held requests, as the arbiter does
  assume property (@(posedge clk) !unit_rst_n || pick_valid || !(|(req & ~warp_hold)));

  // Count each context's instructions in flight, and retire only those
  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!unit_rst_n) in_flight[c] <= '0;
      else in_flight[c] <= in_flight[c] + (grant_valid && int'(grant_slot) == c) -
          (done_valid && int'(done_ctx) == c);
    end
  end

  assume property (@(posedge clk) !done_valid || in_flight[done_ctx] != '0);

  // A warp requests only while its context has fewer than InFlightMax
  // instructions in flight, counting the grant that is pulsing, as a full
  // scoreboard holds it
  assume property (@(posedge clk) !req[0] ||
      int'(in_flight[0]) + int'(grant_valid && !grant_slot) < InFlightMax);

  assume property (@(posedge clk) !req[1] ||
      int'(in_flight[1]) + int'(grant_valid && grant_slot) < InFlightMax);

  // Retire one of a context's instructions within Retire cycles while it has any
  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!unit_rst_n || in_flight[c] == '0 || (done_valid && int'(done_ctx) == c)) quiet[c] <= '0;
      else if (quiet[c] != '1) quiet[c] <= quiet[c] + 1'b1;
    end
  end

  assume property (@(posedge clk) int'(quiet[0]) < Retire && int'(quiet[1]) < Retire);

  // Count the cycles each context is held without a break
  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!unit_rst_n || !warp_hold[c]) hold_run[c] <= '0;
      else if (hold_run[c] != '1) hold_run[c] <= hold_run[c] + 1'b1;
    end
  end

  // The wait bound, as one clocked expression
  assert property (@(posedge clk) !unit_rst_n ||
      (int'(hold_run[0]) <= Bound && int'(hold_run[1]) <= Bound));

  // Lemmas that the weighed products follow their counts, with the weights
  // settled in the unit. They are proved with the bound and let PDR close
  // the proof, which without them ran past eight minutes. The planted-fault
  // run leaves them out, so that only the bound can catch its fault.
`ifndef SHARE_NO_LEMMAS
  logic [4:0] served_prev[2];
  logic       products_settled;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) served_prev[c] <= dut.served_reg[c];
    products_settled <= unit_rst_n && dut.weight_seen_reg == dut.weight_reg;
  end

  function automatic int weight_of(int c);
    return (c == 0) ? Weight0 : Weight1;
  endfunction

  always @(posedge clk) begin
    if (unit_rst_n && dut.weight_seen_reg == dut.weight_reg) begin
      for (int c = 0; c < 2; c++) begin
        for (int d = 0; d < 2; d++) begin
          assert (dut.product_reg[c*2+d] == 7'(dut.served_reg[c] * weight_of(d)));
          assert (dut.round_weighed_reg[c*2+d] == 7'(5'(weight_of(c) << 1) * weight_of(d)));
        end
      end
    end
    if (unit_rst_n && products_settled) begin
      for (int c = 0; c < 2; c++) begin
        for (int d = 0; d < 2; d++) begin
          assert (dut.weighed_reg[c*2+d] == 7'(served_prev[c] * weight_of(d)));
        end
      end
    end
  end
`endif

endmodule
