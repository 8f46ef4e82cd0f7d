// L1 request input buffer

`include "ceu_defs.vh"

module ceu_lsu_l1_input (
    input  wire                     clk,
    input  wire                     rst_n,
    // Requests from the coalescer
    input  wire                     req_valid,
    output wire                     req_ready,
    input  wire [    `CEU_LR_W-1:0] req_bus,
    // Head request, taken by the tag stage
    output wire                     head_valid,
    output wire [    `CEU_LR_W-1:0] head_bus,
    input  wire                     head_take,
    // Contexts with a buffered request
    output wire [`CEU_CONTEXTS-1:0] ctx_busy
);

  localparam LR_W = `CEU_LR_W;
  localparam CTXS = `CEU_CONTEXTS;

  // The head sits in a fixed register and the second request waits behind
  // it, so that the tag stage reads the head without a pointer mux
  reg             head_valid_reg;
  reg  [LR_W-1:0] head_reg;
  reg             spare_valid_reg;
  reg  [LR_W-1:0] spare_reg;

  wire            push = req_valid && req_ready;
  wire            pop = head_take && head_valid_reg;

  assign req_ready = !spare_valid_reg;

  // Advance the head and the spare
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else if (pop || !head_valid_reg) begin
      head_valid_reg  <= spare_valid_reg || push;
      spare_valid_reg <= 1'b0;
    end else if (push) begin
      spare_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pop || !head_valid_reg) begin
      head_reg <= spare_valid_reg ? spare_reg : req_bus;
    end
    if (push && head_valid_reg && !pop) begin
      spare_reg <= req_bus;
    end
  end

  // Report the contexts of buffered requests
  reg [CTXS-1:0] busy;
  always @(*) begin
    busy = {CTXS{1'b0}};
    if (head_valid_reg) begin
      busy[head_reg[`CEU_LR_CTX]] = 1'b1;
    end
    if (spare_valid_reg) begin
      busy[spare_reg[`CEU_LR_CTX]] = 1'b1;
    end
  end

  assign head_valid = head_valid_reg;
  assign head_bus   = head_reg;
  assign ctx_busy   = busy;

endmodule
