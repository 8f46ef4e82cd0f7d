// Restore warp placement

`include "ceu_defs.vh"

module ceu_ctxsave_rs_place #(
    parameter WARPS = `CEU_WARPS
) (
    input wire clk,
    input wire rst_n,

    // Job
    input wire                         start,
    input wire                         stop,
    input wire [       `CEU_CTX_W-1:0] job_ctx,
    input wire [                  4:0] job_warps,
    input wire [WARPS*`CEU_NBLK_W-1:0] job_dir,
    input wire [            WARPS-1:0] job_first,

    // Placement requests and the slots they return
    output wire                   rs_place_valid,
    input  wire                   rs_place_ready,
    output wire [ `CEU_CTX_W-1:0] rs_place_ctx,
    output wire [`CEU_NBLK_W-1:0] rs_place_blocks,
    output wire                   rs_place_first,
    output wire [            4:0] rs_place_wg_warps,
    input  wire                   rs_slot_valid,
    input  wire [`CEU_SLOT_W-1:0] rs_slot,

    // Tables for the records
    output wire [                  4:0] placed_count,
    output wire [                  4:0] slot_count,
    output wire [WARPS*`CEU_SLOT_W-1:0] slot_table,
    output wire [          WARPS*5-1:0] wg_table
);

  localparam COUNT_W = 5;
  localparam NBLK_W = `CEU_NBLK_W;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam EDGE_W = WARPS + 1;
  localparam REC_W = (WARPS > 1) ? $clog2(WARPS) : 1;

  reg [COUNT_W-1:0] next_reg;
  reg [EDGE_W-1:0] above_reg;
  reg [4:0] wg_size_reg;
  reg place_valid_reg;
  reg [NBLK_W-1:0] place_blocks_reg;
  reg place_first_reg;
  reg [4:0] place_wg_reg;
  reg [COUNT_W-1:0] placed_reg;
  reg [COUNT_W-1:0] slot_count_reg;
  reg [SLOT_W-1:0] slot_reg[0:WARPS-1];
  reg [4:0] wg_reg[0:WARPS-1];

  // Lowest set bit
  function [COUNT_W-1:0] lowest_set;
    input [EDGE_W-1:0] bits;
    integer i;
    begin
      lowest_set = {COUNT_W{1'b0}};
      for (i = EDGE_W - 1; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          lowest_set = i[COUNT_W-1:0];
        end
      end
    end
  endfunction

  // Workgroup edges: every first record, and the end of the image
  wire [EDGE_W-1:0] warps_edge = {{(EDGE_W - 1) {1'b0}}, 1'b1} << job_warps;
  wire [EDGE_W-1:0] edges = {1'b0, job_first} | warps_edge;
  wire [REC_W-1:0] next_index = next_reg[REC_W-1:0];
  wire next_first = job_first[next_index];
  wire [COUNT_W-1:0] next_edge = lowest_set(edges & above_reg);
  wire [COUNT_W-1:0] next_size = next_edge - next_reg;
  wire [4:0] next_wg = next_first ? next_size : wg_size_reg;
  wire more = (next_reg != job_warps);
  wire place_free = !place_valid_reg || rs_place_ready;
  wire place_load = !stop && more && place_free;
  wire place_take = rs_place_valid && rs_place_ready;

  // Walk the records in image order
  always @(posedge clk) begin
    if (!rst_n) begin
      place_valid_reg <= 1'b0;
      next_reg <= {COUNT_W{1'b0}};
      above_reg <= {EDGE_W{1'b0}};
      wg_size_reg <= 5'd0;
    end else if (start) begin
      place_valid_reg <= 1'b0;
      next_reg <= {COUNT_W{1'b0}};
      above_reg <= {{(EDGE_W - 1) {1'b1}}, 1'b0};
      wg_size_reg <= 5'd0;
    end else if (stop) begin
      place_valid_reg <= 1'b0;
    end else if (place_free) begin
      place_valid_reg <= more;
      if (more) begin
        next_reg <= next_reg + 1'b1;
        above_reg <= {above_reg[EDGE_W-2:0], 1'b0};
        wg_size_reg <= next_wg;
      end
    end
  end

  always @(posedge clk) begin
    if (place_load) begin
      place_blocks_reg <= job_dir[NBLK_W*next_index+:NBLK_W];
      place_first_reg <= next_first;
      place_wg_reg <= next_wg;
      wg_reg[next_index] <= next_wg;
    end
  end

  // Count placements and collect their slots in order
  always @(posedge clk) begin
    if (!rst_n || start) begin
      placed_reg <= {COUNT_W{1'b0}};
      slot_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (place_take) begin
        placed_reg <= placed_reg + 1'b1;
      end
      if (rs_slot_valid) begin
        slot_count_reg <= slot_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rs_slot_valid) begin
      slot_reg[slot_count_reg[REC_W-1:0]] <= rs_slot;
    end
  end

  genvar warp;
  generate
    for (warp = 0; warp < WARPS; warp = warp + 1) begin : g_table
      assign slot_table[SLOT_W*warp+:SLOT_W] = slot_reg[warp];
      assign wg_table[5*warp+:5] = wg_reg[warp];
    end
  endgenerate

  assign rs_place_valid = place_valid_reg && !stop;
  assign rs_place_ctx = job_ctx;
  assign rs_place_blocks = place_blocks_reg;
  assign rs_place_first = place_first_reg;
  assign rs_place_wg_warps = place_wg_reg;
  assign placed_count = placed_reg;
  assign slot_count = slot_count_reg;

endmodule
