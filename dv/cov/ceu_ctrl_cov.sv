// Fault record coverage

`include "ceu_defs.vh"

module ceu_ctrl_cov (
    input logic                       clk,
    input logic                       rst_n,
    input logic [  `CEU_CONTEXTS-1:0] fault_recorded_reg,
    input logic [`CEU_CONTEXTS*8-1:0] fault_code_reg
);

  covergroup cg_fault_record with function sample (logic [7:0] code);
    code_cp: coverpoint code {
      bins reg_bounds = {`CEU_FAULT_REG_BOUNDS};
      bins slm_bounds = {`CEU_FAULT_SLM_BOUNDS};
      bins stack_over = {`CEU_FAULT_STACK_OVER};
      bins stack_under = {`CEU_FAULT_STACK_UNDER};
      bins stack_frame = {`CEU_FAULT_STACK_FRAME};
      bins illegal = {`CEU_FAULT_ILLEGAL};
      bins misaligned = {`CEU_FAULT_MISALIGNED};
      bins fetch = {`CEU_FAULT_FETCH};
      bins data = {`CEU_FAULT_DATA};
      bins no_excl = {`CEU_FAULT_NO_EXCL};
      bins retry = {`CEU_FAULT_RETRY};
      bins quota = {`CEU_FAULT_QUOTA};
      bins kill = {`CEU_FAULT_KILL};
      bins msg = {`CEU_FAULT_MSG};
    }
  endgroup

  cg_fault_record record_cg = new();
  logic [`CEU_CONTEXTS-1:0] recorded_before;

  // Sample each record as it is made
  always @(posedge clk) begin
    if (!rst_n) begin
      recorded_before <= '0;
    end else begin
      for (int ctx = 0; ctx < `CEU_CONTEXTS; ctx++)
      if (fault_recorded_reg[ctx] && !recorded_before[ctx])
        record_cg.sample(fault_code_reg[ctx*8+:8]);
      recorded_before <= fault_recorded_reg;
    end
  end

endmodule

bind ceu_ctrl ceu_ctrl_cov u_ctrl_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .fault_recorded_reg(fault_recorded_reg),
    .fault_code_reg    (fault_code_reg)
);
