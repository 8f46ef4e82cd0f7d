// ASAP7 fakeram7_256x32 simulation model

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  localparam WORDS = 256;

  reg     [31:0] mem  [0:WORDS-1];
  integer        word;

  // One access per edge: a write of the whole word, or a read
  // Read data holds for the one cycle after a read, X otherwise. An unknown
  // enable or address on a write spoils the array.
  always @(posedge clk) begin
    rd_out <= {32{1'bx}};
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= {32{1'bx}};
      end
    end
  end

endmodule
