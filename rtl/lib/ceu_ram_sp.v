// Single-port RAM wrapper

module ceu_ram_sp #(
    parameter DEPTH = 512,
    parameter WIDTH = 512,
    parameter SLICE_W = 32,
    parameter ADDR_W = 9
) (
    input  wire                       clk,
    input  wire                       en,
    input  wire [WIDTH/SLICE_W-1:0]   we,
    input  wire [ADDR_W-1:0]          addr,
    input  wire [WIDTH-1:0]           wdata,
    output wire [WIDTH-1:0]           rdata
);

  localparam SLICES = WIDTH / SLICE_W;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;
  integer         slice;

  // Write enabled slices, or read the whole word
  always @(posedge clk) begin
    if (en) begin
      if (|we) begin
        for (slice = 0; slice < SLICES; slice = slice + 1) begin
          if (we[slice]) begin
            mem[addr][slice*SLICE_W+:SLICE_W] <= wdata[slice*SLICE_W+:SLICE_W];
          end
        end
      end else begin
        rdata_reg <= mem[addr];
      end
    end
  end

  assign rdata = rdata_reg;

endmodule
