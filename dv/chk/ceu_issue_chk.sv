// Issue stage checker

`include "ceu_defs.vh"

module ceu_issue_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  grant_valid,
    input logic                  port_ready,
    input logic                  charge_valid,
    input logic [           4:0] charge_cycles,
    input logic                  iss_valid,
    input logic                  iss_ready,
    input logic [`CEU_ISS_W-1:0] iss_bus,
    input logic                  rel_valid,
    input logic                  src_done_valid,
    input logic                  fault_valid,
    input logic                  ret_valid,
    // Only the retire fields that this stage decides are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`CEU_RET_W-1:0] ret_bus
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Instructions held in the stage: granted, not yet issued or retired
  logic [1:0] held_count;
  logic       promised;
  logic       leaves;

  assign leaves = (iss_valid && iss_ready) || ret_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      held_count <= held_count + 2'(grant_valid) - 2'(leaves);
    end
  end

  // The arbiter's grant follows a cycle in which the stage promised room
  always_ff @(posedge clk) begin
    if (!rst_n) promised <= 1'b0;
    else promised <= port_ready;
  end

  a_grant_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> promised);

  // At most two instructions are held, and each leaves exactly once
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (held_count + 2'(grant_valid)) <= 2'd2);

  a_leave_held :
  assert property (@(posedge clk) disable iff (!rst_n) leaves |-> (held_count != 2'd0));

  a_not_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(iss_valid && ret_valid));

  // The charge follows every grant by exactly one cycle
  a_charge_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |=> charge_valid);

  a_charge_only_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> $past(grant_valid));

  a_charge_bound :
  assert property (@(posedge clk) disable iff (!rst_n) charge_valid |-> (charge_cycles <= 5'd16));

  // The issued word is held until the collector takes it
  a_iss_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (iss_valid && !iss_ready) |=> (iss_valid && $stable(
      iss_bus
  )));

  // Only a non-empty instruction goes to the collector
  a_iss_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid |-> (|iss_bus[`CEU_ISS_EXEC]));

  // A retire here is a fault or an empty mask, and it completes its sources
  a_ret_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> (ret_bus[`CEU_RET_FAULT] || (ret_bus[`CEU_RET_EXEC] == '0)));

  a_ret_src_done :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid == src_done_valid);

  a_ret_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> (!ret_bus[`CEU_RET_DST_WR] && !ret_bus[`CEU_RET_PRED_WR] &&
                     (ret_bus[`CEU_RET_WMASK] == '0)));

  a_rel_with_ret :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> ret_valid);

  a_fault_with_ret :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid == (ret_valid && ret_bus[`CEU_RET_FAULT]));

  c_empty_retire :
  cover property (@(posedge clk) disable iff (!rst_n) ret_valid && !ret_bus[`CEU_RET_FAULT]);

  c_fault :
  cover property (@(posedge clk) disable iff (!rst_n) fault_valid);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) iss_valid && !iss_ready);

endmodule

bind ceu_issue ceu_issue_chk u_issue_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .grant_valid   (grant_valid),
    .port_ready    (port_ready),
    .charge_valid  (charge_valid),
    .charge_cycles (charge_cycles),
    .iss_valid     (iss_valid),
    .iss_ready     (iss_ready),
    .iss_bus       (iss_bus),
    .rel_valid     (rel_valid),
    .src_done_valid(src_done_valid),
    .fault_valid   (fault_valid),
    .ret_valid     (ret_valid),
    .ret_bus       (ret_bus)
);
