// Issue stage checker

`include "ceu_defs.vh"

module ceu_issue_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lsu_port,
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

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  // Instructions held in the stage: granted, not yet issued or retired
  logic [2:0] held_count;
  logic       promised;
  logic       leaves;

  assign leaves = (iss_valid && iss_ready) || ret_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      held_count <= held_count + 3'(grant_valid) - 3'(leaves);
    end
  end

  // The arbiter's grant follows a cycle in which the stage promised room
  always_ff @(posedge clk) begin
    if (!rst_n) promised <= 1'b0;
    else promised <= port_ready;
  end

  a_grant_when_ready :
  assert property (@(posedge clk) disable iff (in_reset) grant_valid |-> promised);

  // Promise room whenever at most one instruction is held, so that a
  // collector that takes one instruction a cycle lets the port grant every
  // cycle
  a_ready_with_room :
  assert property (@(posedge clk) disable iff (in_reset) !lsu_port && held_count <= 3'd1 |-> port_ready);

  // The load-store port promises room exactly while at most one instruction
  // stays held after this cycle
  a_lsu_ready_after :
  assert property (@(posedge clk) disable iff (in_reset)
      lsu_port |-> port_ready == ((held_count + 3'(grant_valid) - 3'(leaves)) <= 3'd1));

  // At most three instructions are held, and each leaves exactly once
  a_held_bound :
  assert property (@(posedge clk) disable iff (in_reset) (held_count + 3'(grant_valid)) <= 3'd3);

  a_leave_held :
  assert property (@(posedge clk) disable iff (in_reset) leaves |-> (held_count != 3'd0));

  a_not_both :
  assert property (@(posedge clk) disable iff (in_reset) !(iss_valid && ret_valid));

  // The charge follows every grant by exactly one cycle
  a_charge_after_grant :
  assert property (@(posedge clk) disable iff (in_reset) rst_n && grant_valid |=> charge_valid);

  a_charge_only_after_grant :
  assert property (@(posedge clk) disable iff (in_reset) charge_valid |-> $past(grant_valid));

  a_charge_bound :
  assert property (@(posedge clk) disable iff (in_reset) charge_valid |-> (charge_cycles <= 5'd16));

  // The issued word is held until the collector takes it. The sampled rst_n is repeated
  // because disable iff sees the value after the edge, which misses a one-cycle reset.
  a_iss_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      (rst_n && iss_valid && !iss_ready) |=> (iss_valid && $stable(
      iss_bus
  )));

  // Only a non-empty instruction goes to the collector
  a_iss_nonempty :
  assert property (@(posedge clk) disable iff (in_reset) iss_valid |-> (|iss_bus[`CEU_ISS_EXEC]));

  // A retire here is a fault or an empty mask, and it completes its sources
  a_ret_kind :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_valid |-> (ret_bus[`CEU_RET_FAULT] || (ret_bus[`CEU_RET_EXEC] == '0)));

  a_ret_src_done :
  assert property (@(posedge clk) disable iff (in_reset) ret_valid == src_done_valid);

  a_ret_no_write :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_valid |-> (!ret_bus[`CEU_RET_DST_WR] && !ret_bus[`CEU_RET_PRED_WR] &&
                     (ret_bus[`CEU_RET_WMASK] == '0)));

  a_rel_with_ret :
  assert property (@(posedge clk) disable iff (in_reset) rel_valid |-> ret_valid);

  a_fault_with_ret :
  assert property (@(posedge clk) disable iff (in_reset)
      fault_valid == (ret_valid && ret_bus[`CEU_RET_FAULT]));

  // The load-store port charges one cycle per instruction
  a_lsu_charge :
  assert property (@(posedge clk) disable iff (in_reset)
      lsu_port && charge_valid |-> charge_cycles == 5'd1);

  // A quad lies in one block, so its upper pair shares the row two banks on
  function automatic logic quad_ok(logic [`CEU_ISS_W-1:0] word);
    logic [`CEU_INFO_W-1:0] info;
    logic [`CEU_PHYS_W-1:0] base;
    logic [`CEU_PHYS_W-1:0] upper_a;
    logic [`CEU_PHYS_W-1:0] upper_b;
    info = word[`CEU_ISS_INFO];
    if (!info[`CEU_INFO_QUAD]) return 1'b1;
    if (info[`CEU_INFO_DST_WR]) begin
      base = word[`CEU_ISS_DST_PA];
      upper_a = word[`CEU_ISS_SRC2_PA];
      upper_b = word[`CEU_ISS_SRC2_PB];
    end else begin
      base = word[`CEU_ISS_SRC0_PA];
      upper_a = word[`CEU_ISS_SRC1_PA];
      upper_b = word[`CEU_ISS_SRC1_PB];
    end
    return (upper_a == {2'(base[`CEU_PHYS_W-1-:2] + 2'd2), base[`CEU_ROW_W-1:0]}) &&
        (upper_b == {2'(base[`CEU_PHYS_W-1-:2] + 2'd3), base[`CEU_ROW_W-1:0]});
  endfunction

  a_quad_phys :
  assert property (@(posedge clk) disable iff (in_reset) iss_valid |-> quad_ok(iss_bus));

  logic [`CEU_INFO_W-1:0] iss_info;
  assign iss_info = iss_bus[`CEU_ISS_INFO];

  a_quad_lsu_only :
  assert property (@(posedge clk) disable iff (in_reset)
      iss_valid && iss_info[`CEU_INFO_QUAD] |-> lsu_port);

  c_empty_retire :
  cover property (@(posedge clk) disable iff (in_reset) ret_valid && !ret_bus[`CEU_RET_FAULT]);

  c_fault :
  cover property (@(posedge clk) disable iff (in_reset) fault_valid);

  c_backpressure :
  cover property (@(posedge clk) disable iff (in_reset) iss_valid && !iss_ready);

endmodule

bind ceu_issue ceu_issue_chk u_issue_chk (
    .clk           (clk),
    .rst_n         (rst_n_reg),
    .lsu_port      (PORT == `CEU_PORT_LSU),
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
