// L1 small FIFO checker

module ceu_lsu_l1_fifo_chk #(
    parameter int LoadFree = 0
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic tail_valid
);

  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  // A queue that loads its free tail slot in every cycle takes no push while full
  if (LoadFree != 0) begin : g_load_free
    a_push_free_slot :
    assert property (@(posedge clk) disable iff (in_reset) push |-> !tail_valid);
  end

endmodule

bind ceu_lsu_l1_fifo ceu_lsu_l1_fifo_chk #(
    .LoadFree(LOAD_FREE)
) u_lsu_l1_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .tail_valid(valid_reg[tail_reg])
);
