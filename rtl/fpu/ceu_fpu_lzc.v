// Leading zero count

module ceu_fpu_lzc #(
    parameter WIDTH   = 32,
    parameter COUNT_W = 6
) (
    input      [  WIDTH-1:0] value,
    output reg [COUNT_W-1:0] count
);

  integer bit_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // The scan counts in an integer, of which only COUNT_W bits are kept.
  integer zeros;
  /* verilator lint_on UNUSEDSIGNAL */

  // Scan upwards so that the highest set bit wins
  always @* begin
    zeros = WIDTH;
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (value[bit_index]) begin
        zeros = WIDTH - 1 - bit_index;
      end
    end
    count = zeros[COUNT_W-1:0];
  end

endmodule
