// Mask stack coverage

`include "ceu_defs.vh"

module ceu_simt_cov (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ex_valid_reg,
    input logic [             4:0] x_depth,
    input logic [             4:0] x_loops,
    input logic                    x_push_loop,
    input logic                    x_faulted,
    input logic [`CEU_FAULT_W-1:0] x_fault_code
);

  covergroup cg_simt_stack with function sample (int depth);
    depth_cp: coverpoint depth {bins depth[] = {[0 : 16]}; bins overflow_fault = {17};}
  endgroup

  covergroup cg_corner_simt with function sample (int kind);
    corner_cp: coverpoint kind {bins nested_loops_at_limit = {1};}
  endgroup

  cg_simt_stack  stack_cg = new();
  cg_corner_simt corner_cg = new();

  // Sample the stack depth each control instruction leaves behind
  always @(posedge clk) begin
    if (rst_n && ex_valid_reg) begin
      if (x_faulted && x_fault_code == `CEU_FAULT_STACK_OVER) begin
        stack_cg.sample(17);
      end else if (!x_faulted) begin
        stack_cg.sample(int'(x_depth));
        if (x_push_loop && x_depth == `CEU_STACK_DEPTH && x_loops >= 2) corner_cg.sample(1);
      end
    end
  end

endmodule

bind ceu_simt ceu_simt_cov u_simt_cov (
    .clk         (clk),
    .rst_n       (rst_n_reg),
    .ex_valid_reg(ex_valid_reg),
    .x_depth     (x_depth),
    .x_loops     (x_loops),
    .x_push_loop (x_push_loop),
    .x_faulted   (x_faulted),
    .x_fault_code(x_fault_code)
);
