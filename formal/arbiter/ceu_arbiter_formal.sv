// Arbiter wait bound proof harness

module ceu_arbiter_formal #(
    parameter int Warps = 4,
    parameter int SlotW = 2,
    parameter logic [Warps-1:0] WarpCtx = 4'b1100,
    parameter int Weight0 = 2,
    parameter int Weight1 = 1,
    parameter int MaxCharge = 3,
    parameter int Backlog = 3,
    parameter int WaitShift = 1
) (
    input logic             clk,
    input logic [Warps-1:0] req,
    input logic [Warps-1:0] hold,
    input logic [Warps*2-1:0] kind,
    input logic [      1:0] ctx_live,
    input logic             port_ready,
    input logic             feed_valid,
    input logic             feed_ready,
    input logic             skip_valid,
    input logic [      4:0] skip_cycles,
    input logic [      4:0] charge_cycles
);

  localparam int CountW = 9;
  localparam int Quantum0 = (Weight0 == 0) ? 1 : Weight0;
  localparam int Quantum1 = (Weight1 == 0) ? 1 : Weight1;
  localparam int Quanta0 = 1 + (3 * (MaxCharge - 1)) / Quantum0;
  localparam int Quanta1 = 1 + (3 * (MaxCharge - 1)) / Quantum1;
  localparam int WaitBudget = (Quantum0 + Quantum1) >> WaitShift;
  localparam int Bound0 = Warps * (3 + (Quanta0 + 1) * (3 * Quantum1 + 1 + WaitBudget));
  localparam int Bound1 = Warps * (3 + (Quanta1 + 1) * (3 * Quantum0 + 1 + WaitBudget));
  localparam int Floor0 = Quantum0 + 3 * (MaxCharge - 1);
  localparam int Floor1 = Quantum1 + 3 * (MaxCharge - 1);

  // Hold the block's reset for two cycles, so that the unit's own reset
  // register is low for one, and check from the cycle after it rises
  logic [1:0] age = 2'd0;
  logic rst_n;
  logic checking;

  always_ff @(posedge clk) if (age != 2'd3) age <= age + 2'd1;
  assign rst_n = age >= 2'd2;
  assign checking = age == 2'd3 && dut.rst_n_reg;

  logic              grant_valid;
  logic [ SlotW-1:0] grant_slot;
  logic              grant_ctx;
  logic              charge_valid;
  logic [CountW-1:0] wait_count     [Warps];
  logic [ Warps-1:0] in_bound;

  // The pipe counts as fed whenever the free feed input was high in the
  // cycle before. The arbiter waits or holds only in such cycles, and the
  // count of queued cycles only picks which of them, so every sequence of
  // decisions under any QUEUE_CYCLES and any count is one of these, and the
  // proof covers them all.
  ceu_arbiter #(
      .WARPS       (Warps),
      .SLOT_W      (SlotW),
      .CTXS        (2),
      .CTX_W       (1),
      .QUANTUM_UNIT  (1),
      .DEFICIT_W     (9),
      .BACKLOG_CYCLES(Backlog),
      .BACKLOG_W     (2),
      .QUEUE_CYCLES  (0),
      .WAIT_SHIFT    (WaitShift)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (req),
      .hold         (hold),
      .kind         (kind),
      .serial       ('0),
      .warp_ctx     (WarpCtx),
      .cfg_weight   ({8'(Weight1), 8'(Weight0)}),
      .ctx_live     (ctx_live),
      .port_ready   (port_ready),
      .feed_valid   (feed_valid),
      .feed_ready   (feed_ready),
      .skip_valid   (skip_valid),
      .skip_cycles  (skip_cycles),
      .grant_valid  (grant_valid),
      .grant_slot   (grant_slot),
      .grant_ctx    (grant_ctx),
      .charge_valid (charge_valid),
      .charge_cycles(charge_cycles)
  );

  // Charge each grant one cycle later, as the issue stage does
  always_ff @(posedge clk) charge_valid <= dut.rst_n_reg && grant_valid;

  // Charges from 0 to MaxCharge, where 0 is an instruction with no pipe cycle
  assume property (@(posedge clk) !charge_valid || charge_cycles <= 5'(MaxCharge));

  // A warp that requests belongs to a live context
  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      assume (!req[w] || ctx_live[WarpCtx[w]]);
    end
  end

  // Count the cycles each open warp waits with the port ready
  always_ff @(posedge clk) begin
    for (int w = 0; w < Warps; w++) begin
      if (!dut.rst_n_reg || (grant_valid && int'(grant_slot) == w) || !dut.open_req[w]) begin
        wait_count[w] <= '0;
      end else if (port_ready) begin
        wait_count[w] <= wait_count[w] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Warps; w++) begin
      in_bound[w] = int'(wait_count[w]) <= (WarpCtx[w] ? Bound1 : Bound0);
    end
  end

  // The bound of the arbiter checker
  always_comb if (checking) assert (&in_bound);

  // Prove the deficit range with the bound, as the checker states it
  logic signed [8:0] deficit[2];
  assign deficit[0] = dut.deficit[0];
  assign deficit[1] = dut.deficit[1];

  always_comb begin
    if (checking) begin
      assert (deficit[0] <= 9'(2 * Quantum0) && deficit[0] >= -9'(Floor0));
      assert (deficit[1] <= 9'(2 * Quantum1) && deficit[1] >= -9'(Floor1));
    end
  end

endmodule
