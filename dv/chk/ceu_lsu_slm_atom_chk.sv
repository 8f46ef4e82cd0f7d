// SLM atomic unit checker

module ceu_lsu_slm_atom_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       banks_free,
    input logic       piece_push,
    input logic       float_add,
    input logic [1:0] wait_reg
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  // The pass registers load in every free cycle, so a start comes only then
  a_start_free :
  assert property (@(posedge clk) disable iff (in_reset) start |-> banks_free);

  // An FP32 add step takes the ALU result two cycles after its operands
  a_wait_bound :
  assert property (@(posedge clk) disable iff (in_reset) wait_reg <= 2'd2);
  a_float_wait :
  assert property (@(posedge clk) disable iff (in_reset) piece_push && float_add |-> wait_reg == 2'd2);

endmodule

bind ceu_lsu_slm_atom ceu_lsu_slm_atom_chk u_atom_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .banks_free(banks_free),
    .piece_push(piece_push),
    .float_add (float_add),
    .wait_reg  (wait_reg)
);
