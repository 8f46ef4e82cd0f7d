// Arbiter wait bound proof harness

module ceu_arbiter_formal #(
    parameter int Warps = 4,
    parameter int SlotW = 2,
    parameter logic [Warps-1:0] WarpCtx = 4'b1100,
    parameter int Weight0 = 2,
    parameter int Weight1 = 1,
    parameter int MaxCharge = 3
) (
    input logic             clk,
    input logic [Warps-1:0] req,
    input logic [      1:0] ctx_live,
    input logic             port_ready,
    input logic [      4:0] charge_cycles
);

  localparam int CountW = 10;
  localparam int Quantum0 = (Weight0 == 0) ? 1 : Weight0;
  localparam int Quantum1 = (Weight1 == 0) ? 1 : Weight1;
  localparam int Total = Quantum0 + Quantum1;
  localparam int Moves0 = 1 + (3 * (MaxCharge - 1) + Quantum0 - 1) / Quantum0;
  localparam int Moves1 = 1 + (3 * (MaxCharge - 1) + Quantum1 - 1) / Quantum1;
  localparam int Bound0 = Warps + Warps * Moves0 * 2 * (1 + Total);
  localparam int Bound1 = Warps + Warps * Moves1 * 2 * (1 + Total);

  logic              started = 1'b0;
  logic              rst_n;
  logic              grant_valid;
  logic [ SlotW-1:0] grant_slot;
  logic              charge_valid;
  logic [CountW-1:0] wait_count     [Warps];
  logic [ Warps-1:0] in_bound;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  ceu_arbiter #(
      .WARPS       (Warps),
      .SLOT_W      (SlotW),
      .CTXS        (2),
      .CTX_W       (1),
      .QUANTUM_UNIT(1),
      .DEFICIT_W   (9)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .warp_ctx     (WarpCtx),
      .cfg_weight   ({8'(Weight1), 8'(Weight0)}),
      .ctx_live     (ctx_live),
      .port_ready   (port_ready),
      .grant_valid  (grant_valid),
      .grant_slot   (grant_slot),
      .charge_valid (charge_valid),
      .charge_cycles(charge_cycles)
  );

  // Charge each grant one cycle later, as the issue stage does
  always_ff @(posedge clk) charge_valid <= rst_n && grant_valid;

  // Charges from 1 to MaxCharge
  assume property (@(posedge clk) !charge_valid || (charge_cycles >= 5'd1 &&
                                                    charge_cycles <= 5'(MaxCharge)));

  // Count the cycles each requester waits with the port ready
  always_ff @(posedge clk) begin
    for (int w = 0; w < Warps; w++) begin
      if (!rst_n || (grant_valid && int'(grant_slot) == w) || !req[w]) wait_count[w] <= '0;
      else if (port_ready) wait_count[w] <= wait_count[w] + 1'b1;
    end
  end

  always_comb begin
    for (int w = 0; w < Warps; w++)
    in_bound[w] = int'(wait_count[w]) <= (WarpCtx[w] ? Bound1 : Bound0);
  end

  // The bound of the arbiter checker
  always_comb if (rst_n) assert (&in_bound);

  // Prove the deficit range with the bound. Without it as a second property,
  // PDR took several minutes to find the invariant it needs.
  logic signed [8:0] deficit[2];
  assign deficit[0] = dut.deficit_reg[0];
  assign deficit[1] = dut.deficit_reg[1];

  always_comb begin
    if (rst_n) begin
      assert (deficit[0] <= 9'(Quantum0) && deficit[0] >= -9'(3 * MaxCharge));
      assert (deficit[1] <= 9'(Quantum1) && deficit[1] >= -9'(3 * MaxCharge));
    end
  end

endmodule
