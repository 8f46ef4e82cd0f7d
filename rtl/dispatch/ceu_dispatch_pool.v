// Register block pool

`include "ceu_defs.vh"

module ceu_dispatch_pool (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    alloc_valid,
    output wire [`CEU_BLOCK_W-1:0] alloc_block,
    output wire                    alloc_any,
    input  wire                    restore_valid,
    output wire [`CEU_BLOCK_W-1:0] restore_block,
    input  wire                    release_valid,
    input  wire [`CEU_BLOCK_W-1:0] release_block,
    output wire [             8:0] free_count
);

  localparam BLOCKS = `CEU_BLOCKS;
  localparam GROUPS = 16;
  localparam GROUP_SIZE = 16;

  reg  [    BLOCKS-1:0] free_map_reg;
  reg  [           8:0] free_count_reg;
  wire [    GROUPS-1:0] group_any;
  wire [           3:0] first_group;
  wire [           3:0] first_in_group;
  wire [GROUP_SIZE-1:0] chosen_group;
  wire [           3:0] last_group;
  wire [           3:0] last_in_group;
  wire [GROUP_SIZE-1:0] top_group;

  // Lowest set bit of a 16-bit vector
  function [3:0] lowest_set;
    input [15:0] bits;
    integer i;
    begin
      lowest_set = 4'd0;
      for (i = 15; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          lowest_set = i[3:0];
        end
      end
    end
  endfunction

  // Highest set bit of a 16-bit vector
  function [3:0] highest_set;
    input [15:0] bits;
    integer i;
    begin
      highest_set = 4'd0;
      for (i = 0; i < 16; i = i + 1) begin
        if (bits[i]) begin
          highest_set = i[3:0];
        end
      end
    end
  endfunction

  // Find the lowest and the highest free block in two levels of 16
  // The stream takes the lowest and a restore the highest, so both can take
  // a block in one cycle. Each holds its own reservation, so two blocks are
  // free whenever both take one.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign group_any[group] = |free_map_reg[group*GROUP_SIZE+:GROUP_SIZE];
    end
  endgenerate

  assign first_group    = lowest_set(group_any);
  assign chosen_group   = free_map_reg[first_group*GROUP_SIZE+:GROUP_SIZE];
  assign first_in_group = lowest_set(chosen_group);
  assign alloc_block    = {first_group, first_in_group};
  assign alloc_any      = |group_any;

  assign last_group     = highest_set(group_any);
  assign top_group      = free_map_reg[last_group*GROUP_SIZE+:GROUP_SIZE];
  assign last_in_group  = highest_set(top_group);
  assign restore_block  = {last_group, last_in_group};

  assign free_count     = free_count_reg;

  // Update the free map
  always @(posedge clk) begin
    if (!rst_n) begin
      free_map_reg   <= {BLOCKS{1'b1}};
      free_count_reg <= BLOCKS[8:0];
    end else begin
      if (alloc_valid) begin
        free_map_reg[alloc_block] <= 1'b0;
      end
      if (restore_valid) begin
        free_map_reg[restore_block] <= 1'b0;
      end
      if (release_valid) begin
        free_map_reg[release_block] <= 1'b1;
      end
      free_count_reg <= free_count_reg + {8'd0, release_valid} - {8'd0, alloc_valid} -
          {8'd0, restore_valid};
    end
  end

endmodule
