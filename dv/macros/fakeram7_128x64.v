// ASAP7 fakeram7_128x64 simulation model

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  localparam WORDS = 128;

  reg     [63:0] mem  [0:WORDS-1];
  integer        word;

  // One access per edge: a write of the whole word, or a read
  // Read data holds for the one cycle after a read, X otherwise. An unknown
  // enable or address on a write spoils the array.
  always @(posedge clk) begin
    rd_out <= {64{1'bx}};
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= {64{1'bx}};
      end
    end
  end

endmodule
