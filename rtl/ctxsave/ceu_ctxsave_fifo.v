// Save engine queue

module ceu_ctxsave_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter PTR_W   = 2,
    parameter COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire [  WIDTH-1:0] head_data,
    output wire               empty,
    output wire               full,
    output wire [COUNT_W-1:0] count
);

  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_ENTRY[PTR_W-1:0];
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  // Store at the tail
  always @(posedge clk) begin
    if (do_push) begin
      entry_reg[tail_reg] <= push_data;
    end
  end

  // Move the pointers
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) begin
        tail_reg <= (tail_reg == LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
      end
      if (do_pop) begin
        head_reg <= (head_reg == LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
      end
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, do_push} - {{(COUNT_W - 1) {1'b0}}, do_pop};
    end
  end

  assign head_data = entry_reg[head_reg];
  assign empty = (count_reg == {COUNT_W{1'b0}});
  assign full = (count_reg == DEPTH_COUNT);
  assign count = count_reg;

endmodule
