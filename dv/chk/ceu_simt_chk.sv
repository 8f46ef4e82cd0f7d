// SIMT control checker

`include "ceu_defs.vh"

module ceu_simt_chk #(
    parameter int DoneBound = 20
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    launch_valid,
    input logic [ `CEU_SLOT_W-1:0] launch_slot,
    input logic                    grant_valid,
    input logic [ `CEU_SLOT_W-1:0] grant_slot,
    input logic                    redirect_valid,
    input logic [ `CEU_SLOT_W-1:0] redirect_slot,
    input logic                    ctrl_done_valid,
    input logic [ `CEU_SLOT_W-1:0] ctrl_done_slot,
    input logic                    bar_arrive_valid,
    input logic [ `CEU_SLOT_W-1:0] bar_arrive_slot,
    input logic                    exit_valid,
    input logic [ `CEU_SLOT_W-1:0] exit_slot,
    input logic                    fault_valid,
    input logic                    ret_valid,
    // Only the slot and fault fields of the retire word are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  `CEU_RET_W-1:0] ret_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  `CEU_WARPS-1:0] bar_wait_reg,
    input logic [  `CEU_WARPS-1:0] pending_reg,
    input logic [`CEU_WARPS*5-1:0] depth_reg,
    input logic [`CEU_WARPS*5-1:0] loops_reg,
    input logic                    ex_valid_reg,
    input logic [ `CEU_SLOT_W-1:0] ex_slot_reg,
    input logic [  `CEU_WARPS-1:0] ex_done_reg
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int Warps = `CEU_WARPS;

  logic [Warps-1:0] outstanding;
  int unsigned age[Warps];
  logic [`CEU_SLOT_W-1:0] ret_slot;

  assign ret_slot = ret_bus[`CEU_RET_SLOT];

  // Track the control instruction in flight per warp
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      for (int w = 0; w < Warps; w++) age[w] <= 0;
    end else begin
      for (int w = 0; w < Warps; w++) begin
        if (ret_valid && int'(ret_slot) == w) begin
          outstanding[w] <= 1'b0;
          age[w] <= 0;
        end else if (grant_valid && int'(grant_slot) == w) begin
          outstanding[w] <= 1'b1;
          age[w] <= 0;
        end else if (outstanding[w] && !bar_wait_reg[w]) begin
          age[w] <= age[w] + 1;
        end
      end
    end
  end

  // At most one control instruction per warp
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (in_reset) grant_valid |-> !outstanding[grant_slot]);

  // Every granted instruction retires exactly once
  a_retire_once :
  assert property (@(posedge clk) disable iff (in_reset) ret_valid |-> outstanding[ret_slot]);

  a_done_with_retire :
  assert property (@(posedge clk) disable iff (in_reset)
      ctrl_done_valid == ret_valid && (!ret_valid || ctrl_done_slot == ret_slot));

  // Redirects, exits, arrivals and faults follow a grant
  a_redirect_after_grant :
  assert property (@(posedge clk) disable iff (in_reset)
      redirect_valid |-> ret_valid && redirect_slot == ret_slot && !ret_bus[`CEU_RET_FAULT]);

  a_exit_with_retire :
  assert property (@(posedge clk) disable iff (in_reset)
      exit_valid |-> ret_valid && exit_slot == ret_slot && !redirect_valid);

  a_fault_with_retire :
  assert property (@(posedge clk) disable iff (in_reset)
      fault_valid |-> ret_valid && ret_bus[`CEU_RET_FAULT] && !redirect_valid);

  a_arrive_after_grant :
  assert property (@(posedge clk) disable iff (in_reset)
      bar_arrive_valid |-> outstanding[bar_arrive_slot]);

  a_launch_quiet :
  assert property (@(posedge clk) disable iff (in_reset) launch_valid |-> !outstanding[launch_slot]);

  // The completion mark names the executing warp
  a_done_mark :
  assert property (@(posedge clk) disable iff (in_reset)
      ex_done_reg == '0 || (ex_valid_reg && ex_done_reg == (Warps'(1) << ex_slot_reg)));

  // The executing warp has no completion waiting in its holding registers
  a_hold_free :
  assert property (@(posedge clk) disable iff (in_reset) ex_valid_reg |-> !pending_reg[ex_slot_reg]);

  // Completion within the round-robin drain of all warps, except at a barrier
  generate
    for (genvar w = 0; w < Warps; w++) begin : g_warp
      a_done_bound :
      assert property (@(posedge clk) disable iff (in_reset) age[w] <= DoneBound);

      a_pending_outstanding :
      assert property (@(posedge clk) disable iff (in_reset) pending_reg[w] |-> outstanding[w]);

      a_depth_limit :
      assert property (@(posedge clk) disable iff (in_reset)
          depth_reg[5*w+:5] <= `CEU_STACK_DEPTH && loops_reg[5*w+:5] <= depth_reg[5*w+:5]);
    end
  endgenerate

endmodule

bind ceu_simt ceu_simt_chk u_simt_chk (
    .clk             (clk),
    .rst_n           (rst_n_reg),
    .launch_valid    (launch_valid),
    .launch_slot     (launch_slot),
    .grant_valid     (grant_valid),
    .grant_slot      (grant_slot),
    .redirect_valid  (redirect_valid),
    .redirect_slot   (redirect_slot),
    .ctrl_done_valid (ctrl_done_valid),
    .ctrl_done_slot  (ctrl_done_slot),
    .bar_arrive_valid(bar_arrive_valid),
    .bar_arrive_slot (bar_arrive_slot),
    .exit_valid      (exit_valid),
    .exit_slot       (exit_slot),
    .fault_valid     (fault_valid),
    .ret_valid       (ret_valid),
    .ret_bus         (ret_bus),
    .bar_wait_reg    (bar_wait_reg),
    .pending_reg     (pending_reg),
    .depth_reg       (depth_reg),
    .loops_reg       (loops_reg),
    .ex_valid_reg    (ex_valid_reg),
    .ex_slot_reg     (ex_slot_reg),
    .ex_done_reg     (ex_done_reg)
);
