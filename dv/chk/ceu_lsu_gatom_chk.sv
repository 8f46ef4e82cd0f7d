// Global atomic sequence checker

module ceu_lsu_gatom_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       busy,
    input logic [1:0] phase,
    input logic       load_valid,
    input logic       result_pending,
    input logic       done_valid
);

  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  // The registered result is merged in a read step, which the bypass covers
  a_merge_in_read :
  assert property (@(posedge clk) disable iff (in_reset)
      result_pending |-> busy && phase == 2'd0 && !load_valid);

  // The line is complete once the sequence reports it done
  a_done_merged :
  assert property (@(posedge clk) disable iff (in_reset) done_valid |-> !result_pending);

endmodule

bind ceu_lsu_gatom ceu_lsu_gatom_chk u_lsu_gatom_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy          (busy_reg),
    .phase         (phase_reg),
    .load_valid    (load_valid),
    .result_pending(result_pending_reg),
    .done_valid    (done_valid)
);
