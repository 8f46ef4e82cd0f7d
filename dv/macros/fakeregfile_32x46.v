// ASAP7 fakeregfile_32x46 simulation model

module fakeregfile_32x46 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out
);

  localparam WORDS = 32;

  reg     [45:0] mem  [0:WORDS-1];
  integer        word;

  // Write the masked bits; an unknown enable or address spoils the array
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= {46{1'bx}};
      end
    end
  end

  // Read data holds for the one cycle after a read, X otherwise
  // A read of the word that the same edge writes returns the old data.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
