// Restore landing buffer

`include "ceu_defs.vh"

module ceu_ctxsave_rs_land #(
    parameter RING_LINES = 128,
    parameter RING_W = 7,
    parameter LINES_W = 12
) (
    input wire clk,
    input wire rst_n,

    // Empty the ring at the start of a job
    input wire clear,

    // Landed lines
    input wire                   wr_valid,
    input wire [     RING_W-1:0] wr_entry,
    input wire                   wr_error,
    input wire [`CEU_LINE_W-1:0] wr_data,

    // Head of the ring, taken in image order
    output wire                   head_valid,
    output wire                   head_error,
    input  wire                   pop,
    output wire [`CEU_LINE_W-1:0] pop_data,
    output wire [    LINES_W-1:0] pop_count
);

  reg [RING_LINES-1:0] full_reg;
  reg [RING_LINES-1:0] error_reg;
  reg [LINES_W-1:0] pop_count_reg;

  wire [RING_W-1:0] head_entry = pop_count_reg[RING_W-1:0];

  // Track landed entries
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      full_reg <= {RING_LINES{1'b0}};
    end else begin
      if (wr_valid) begin
        full_reg[wr_entry] <= 1'b1;
      end
      if (pop) begin
        full_reg[head_entry] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      error_reg[wr_entry] <= wr_error;
    end
  end

  // Count lines taken since the job started
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pop_count_reg <= {LINES_W{1'b0}};
    end else if (pop) begin
      pop_count_reg <= pop_count_reg + 1'b1;
    end
  end

  ceu_ram_1r1w #(
      .DEPTH (RING_LINES),
      .WIDTH (`CEU_LINE_W),
      .ADDR_W(RING_W)
  ) u_ring (
      .clk    (clk),
      .wr_en  (wr_valid),
      .wr_addr(wr_entry),
      .wr_data(wr_data),
      .rd_en  (pop),
      .rd_addr(head_entry),
      .rd_data(pop_data)
  );

  assign head_valid = full_reg[head_entry];
  assign head_error = error_reg[head_entry];
  assign pop_count  = pop_count_reg;

endmodule
