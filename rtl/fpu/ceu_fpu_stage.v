// Optional pipeline register

module ceu_fpu_stage #(
    parameter WIDTH  = 1,
    parameter ENABLE = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The clock is left unused when the stage is a plain wire.
    input              clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  generate
    if (ENABLE != 0) begin : g_reg
      reg [WIDTH-1:0] q_reg;

      always @(posedge clk) begin
        q_reg <= d;
      end

      assign q = q_reg;
    end else begin : g_wire
      assign q = d;
    end
  endgenerate

endmodule
