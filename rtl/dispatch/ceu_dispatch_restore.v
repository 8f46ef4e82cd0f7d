// Restore placement, register writes and launch

`include "ceu_defs.vh"

module ceu_dispatch_restore (
    input wire clk,
    input wire rst_n,

    // Context state and reservations
    input wire [`CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,
    input wire [         `CEU_CONTEXTS*5-1:0] claim_warps,
    input wire [         `CEU_CONTEXTS*9-1:0] claim_blocks,

    // Warp table
    input wire [            `CEU_WARPS-1:0] slot_busy,
    input wire [ `CEU_WARPS*`CEU_CTX_W-1:0] slot_ctx,
    input wire [`CEU_WARPS*`CEU_NBLK_W-1:0] slot_blocks,
    input wire [            `CEU_MAP_W-1:0] warp_map,
    input wire [            `CEU_WARPS-1:0] bar_in_use,

    // Placement requests and answers
    input  wire                   rs_place_valid,
    output wire                   rs_place_ready,
    input  wire [ `CEU_CTX_W-1:0] rs_place_ctx,
    input  wire [            5:0] rs_place_blocks,
    input  wire                   rs_place_first,
    input  wire [            4:0] rs_place_wg_warps,
    output wire                   rs_slot_valid,
    output wire [`CEU_SLOT_W-1:0] rs_slot,

    // Placement into the warp table
    output wire                   place_valid,
    output wire [`CEU_SLOT_W-1:0] place_slot,
    output wire [ `CEU_CTX_W-1:0] place_ctx,
    output wire [`CEU_NBLK_W-1:0] place_blocks,
    output wire [`CEU_SLOT_W-1:0] place_bar,
    output wire                   wg_pend_valid,
    output wire [`CEU_SLOT_W-1:0] wg_pend_bar,

    // Block pool and map
    output wire                    pool_take,
    input  wire [`CEU_BLOCK_W-1:0] pool_block,
    output wire                    map_valid,
    output wire [ `CEU_SLOT_W-1:0] map_slot,
    output wire [ `CEU_NBLK_W-1:0] map_index,
    output wire [`CEU_BLOCK_W-1:0] map_block,

    // Restored registers
    input  wire                   rs_reg_valid,
    output wire                   rs_reg_ready,
    input  wire [`CEU_SLOT_W-1:0] rs_reg_slot,
    input  wire [            7:0] rs_reg_index,
    input  wire [ `CEU_VEC_W-1:0] rs_reg_data,

    // Register file writers
    output wire [`CEU_BANKS-1:0] rs_wait,
    output wire [`CEU_ROW_W-1:0] rs_row,
    output wire [`CEU_VEC_W-1:0] rs_data,
    input  wire [`CEU_BANKS-1:0] rs_issue,
    input  wire [`CEU_BANKS-1:0] rs_accept,

    // Launch requests
    input  wire                     rs_launch_valid,
    output wire                     rs_launch_ready,
    input  wire [  `CEU_SLOT_W-1:0] rs_launch_slot,
    input  wire [    `CEU_PC_W-1:0] rs_launch_pc,
    input  wire [`CEU_CHANNELS-1:0] rs_launch_mask,
    input  wire [             15:0] rs_launch_tag,
    input  wire                     build_launch_soon,

    // Restored launch
    output wire                     launch_valid,
    output wire [  `CEU_SLOT_W-1:0] launch_slot,
    output wire [    `CEU_PC_W-1:0] launch_pc,
    output wire [`CEU_CHANNELS-1:0] launch_mask,
    output wire [             15:0] launch_tag,

    // Placed warps freed without a beat
    input  wire [`CEU_WARPS-1:0] slot_clear,
    output wire [`CEU_WARPS-1:0] discard
);

  localparam WARPS = `CEU_WARPS;
  localparam CTXS = `CEU_CONTEXTS;
  localparam BANKS = `CEU_BANKS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam NBLK_W = `CEU_NBLK_W;
  localparam BLOCK_W = `CEU_BLOCK_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam PST_W = `CEU_PST_W;
  localparam MAP_ENTRIES = `CEU_MAP_ENTRIES;
  localparam [NBLK_W-1:0] MAX_BLOCKS = `CEU_MAP_ENTRIES;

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

  // Contexts that are resuming
  // The requests are judged against a registered copy, because the state
  // arrives late. A launch also needs the state of its own cycle.
  wire [CTXS-1:0] resuming;
  reg  [CTXS-1:0] resuming_reg;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_resuming
      assign resuming[ctx] = ctx_pstate[ctx*PST_W+:PST_W] == `CEU_PST_RESUMING;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      resuming_reg <= {CTXS{1'b0}};
    end else begin
      resuming_reg <= resuming;
    end
  end

  // Placement request, warp being placed and open workgroup
  reg               request_valid_reg;
  reg  [ CTX_W-1:0] request_ctx_reg;
  reg  [NBLK_W-1:0] request_blocks_reg;
  reg               request_first_reg;
  reg  [       4:0] request_wg_warps_reg;
  reg               active_reg;
  reg  [SLOT_W-1:0] active_slot_reg;
  reg  [NBLK_W-1:0] active_blocks_reg;
  reg  [NBLK_W-1:0] active_popped_reg;
  reg               slot_valid_reg;
  reg  [SLOT_W-1:0] slot_reg;
  reg  [       4:0] wg_left_reg;
  reg  [SLOT_W-1:0] wg_bar_reg;
  reg  [ CTX_W-1:0] wg_ctx_reg;

  // Placed warps not yet launched
  reg  [ WARPS-1:0] held_reg;

  // Take a placement request into a register and decide on it there
  wire [       4:0] request_claim_warps;
  wire [       8:0] request_claim_blocks;
  wire              request_fits;
  wire              place_first;
  wire [SLOT_W-1:0] free_slot;
  wire [SLOT_W-1:0] free_bar;

  assign rs_place_ready = rst_n && !request_valid_reg && !active_reg;
  assign request_claim_warps = claim_warps[request_ctx_reg*5+:5];
  assign request_claim_blocks = claim_blocks[request_ctx_reg*9+:9];
  assign request_fits = resuming_reg[request_ctx_reg] && (request_claim_warps != 5'd0) &&
      ({3'b000, request_blocks_reg} <= request_claim_blocks) && (request_blocks_reg <= MAX_BLOCKS);
  assign place_valid = request_valid_reg && request_fits;
  assign place_first = request_first_reg || (wg_left_reg == 5'd0) ||
      (wg_ctx_reg != request_ctx_reg);

  // Take the highest free slot and barrier, because the stream takes the lowest
  assign free_slot = highest_set(~slot_busy);
  assign free_bar = highest_set(~bar_in_use);

  assign place_slot = free_slot;
  assign place_ctx = request_ctx_reg;
  assign place_blocks = request_blocks_reg;
  assign place_bar = place_first ? free_bar : wg_bar_reg;
  assign wg_pend_valid = (wg_left_reg != 5'd0) && resuming_reg[wg_ctx_reg];
  assign wg_pend_bar = wg_bar_reg;

  // Take the warp's blocks one a cycle
  assign pool_take = active_reg && (active_popped_reg < active_blocks_reg);
  assign map_valid = pool_take;
  assign map_slot = active_slot_reg;
  assign map_index = active_popped_reg;
  assign map_block = pool_block;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
      active_reg        <= 1'b0;
      active_slot_reg   <= {SLOT_W{1'b0}};
      active_blocks_reg <= {NBLK_W{1'b0}};
      active_popped_reg <= {NBLK_W{1'b0}};
      slot_valid_reg    <= 1'b0;
      slot_reg          <= {SLOT_W{1'b0}};
      wg_left_reg       <= 5'd0;
      wg_bar_reg        <= {SLOT_W{1'b0}};
      wg_ctx_reg        <= {CTX_W{1'b0}};
    end else begin
      request_valid_reg <= rs_place_valid && rs_place_ready;

      // Answer every request, with slot 0 for one that is not placed
      slot_valid_reg <= request_valid_reg;
      if (request_valid_reg) begin
        slot_reg <= place_valid ? free_slot : {SLOT_W{1'b0}};
      end

      if (place_valid) begin
        active_reg        <= request_blocks_reg != {NBLK_W{1'b0}};
        active_slot_reg   <= free_slot;
        active_blocks_reg <= request_blocks_reg;
        active_popped_reg <= {NBLK_W{1'b0}};
      end else if (pool_take) begin
        active_popped_reg <= active_popped_reg + 1'b1;
        active_reg        <= active_popped_reg + 1'b1 != active_blocks_reg;
      end

      // Open a workgroup with its first warp, or count the warp into it
      if (place_valid && place_first) begin
        wg_left_reg <= (request_wg_warps_reg == 5'd0) ? 5'd0 : request_wg_warps_reg - 5'd1;
        wg_bar_reg  <= free_bar;
        wg_ctx_reg  <= request_ctx_reg;
      end else if (place_valid) begin
        wg_left_reg <= wg_left_reg - 5'd1;
      end else if (!resuming_reg[wg_ctx_reg]) begin
        wg_left_reg <= 5'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (rs_place_ready) begin
      request_ctx_reg      <= rs_place_ctx;
      request_blocks_reg   <= rs_place_blocks;
      request_first_reg    <= rs_place_first;
      request_wg_warps_reg <= rs_place_wg_warps;
    end
  end

  assign rs_slot_valid = slot_valid_reg;
  assign rs_slot = slot_reg;

  // Restored registers wait in a two-entry buffer, so that the ready
  // output comes from a register and a register can be taken every cycle
  reg  [ VEC_W-1:0] in_data_reg   [0:1];
  reg  [SLOT_W-1:0] in_slot_reg   [0:1];
  reg  [       7:0] in_index_reg  [0:1];
  reg               in_wr_ptr_reg;
  reg               in_rd_ptr_reg;
  reg  [       1:0] in_count_reg;
  wire              in_push;
  wire              in_pop;
  wire              head_valid;
  wire [SLOT_W-1:0] head_slot;
  wire [       7:0] head_index;

  assign rs_reg_ready = rst_n && (in_count_reg != 2'd2);
  assign in_push = rs_reg_valid && rs_reg_ready;
  assign head_valid = in_count_reg != 2'd0;
  assign head_slot = in_slot_reg[in_rd_ptr_reg];
  assign head_index = in_index_reg[in_rd_ptr_reg];

  always @(posedge clk) begin
    if (in_push) begin
      in_data_reg[in_wr_ptr_reg]  <= rs_reg_data;
      in_slot_reg[in_wr_ptr_reg]  <= rs_reg_slot;
      in_index_reg[in_wr_ptr_reg] <= rs_reg_index;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_wr_ptr_reg <= 1'b0;
      in_rd_ptr_reg <= 1'b0;
      in_count_reg  <= 2'd0;
    end else begin
      if (in_push) begin
        in_wr_ptr_reg <= ~in_wr_ptr_reg;
      end
      if (in_pop) begin
        in_rd_ptr_reg <= ~in_rd_ptr_reg;
      end
      in_count_reg <= in_count_reg + {1'b0, in_push} - {1'b0, in_pop};
    end
  end

  // Offer the head to the writer of its bank, which takes it ahead of the
  // build of a warp from the stream
  reg  [  BANKS-1:0] pend_reg;
  reg  [ SLOT_W-1:0] pend_slot_reg    [0:BANKS-1];
  wire [        1:0] head_bank;
  wire [  CTX_W-1:0] head_ctx;
  wire [ NBLK_W-1:0] head_slot_blocks;
  wire               head_target;
  wire               head_unmapped;
  wire               head_issue;
  wire [BLOCK_W-1:0] head_block;

  assign head_bank = head_index[1:0] + head_slot[1:0];
  assign head_ctx = slot_ctx[head_slot*CTX_W+:CTX_W];
  assign head_slot_blocks = slot_blocks[head_slot*NBLK_W+:NBLK_W];

  // Write only inside the allocation of a held warp of a resuming context
  assign head_target = held_reg[head_slot] && resuming_reg[head_ctx] &&
      ({1'b0, head_index[7:3]} < head_slot_blocks);
  assign head_unmapped = active_reg && (head_slot == active_slot_reg) &&
      ({1'b0, head_index[7:3]} >= active_popped_reg);
  assign head_block = warp_map[(head_slot*MAP_ENTRIES+head_index[7:3])*BLOCK_W+:BLOCK_W];

  genvar out_bank;
  generate
    for (out_bank = 0; out_bank < BANKS; out_bank = out_bank + 1) begin : g_wait
      assign rs_wait[out_bank] = head_valid && head_target && !head_unmapped &&
          (head_bank == out_bank);
    end
  endgenerate

  assign rs_row = {head_block, head_index[2]};
  assign rs_data = in_data_reg[in_rd_ptr_reg];
  assign head_issue = |rs_issue;
  assign in_pop = head_valid && (!head_target || head_issue);

  // Track each writer's restored write until the register file accepts it
  integer bank;
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= {BANKS{1'b0}};
    end else begin
      pend_reg <= (pend_reg & ~rs_accept) | rs_issue;
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (rs_issue[bank]) begin
        pend_slot_reg[bank] <= head_slot;
      end
    end
  end

  // Slots with a restored write in the buffer or not yet accepted
  wire [WARPS-1:0] write_pending;
  wire [      1:0] in_full;

  assign in_full[0] = (in_count_reg == 2'd2) || ((in_count_reg == 2'd1) && !in_rd_ptr_reg);
  assign in_full[1] = (in_count_reg == 2'd2) || ((in_count_reg == 2'd1) && in_rd_ptr_reg);

  genvar slot;
  generate
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_pending
      wire [BANKS-1:0] hits;
      wire [      1:0] in_hits;
      for (out_bank = 0; out_bank < BANKS; out_bank = out_bank + 1) begin : g_hit
        assign hits[out_bank] = pend_reg[out_bank] && (pend_slot_reg[out_bank] == slot);
      end
      assign in_hits[0] = in_full[0] && (in_slot_reg[0] == slot);
      assign in_hits[1] = in_full[1] && (in_slot_reg[1] == slot);
      assign write_pending[slot] = (|hits) || (|in_hits);
    end
  endgenerate

  // Launch requests wait in one register for their writes
  reg                      hold_valid_reg;
  reg  [       SLOT_W-1:0] hold_slot_reg;
  reg  [    `CEU_PC_W-1:0] hold_pc_reg;
  reg  [`CEU_CHANNELS-1:0] hold_mask_reg;
  reg  [             15:0] hold_tag_reg;
  reg                      launch_valid_reg;
  reg  [       SLOT_W-1:0] launch_slot_reg;
  reg  [    `CEU_PC_W-1:0] launch_pc_reg;
  reg  [`CEU_CHANNELS-1:0] launch_mask_reg;
  reg  [             15:0] launch_tag_reg;
  wire                     launch_take;
  wire                     launch_target;
  wire [        CTX_W-1:0] hold_ctx;
  wire                     hold_alive;
  wire                     hold_fire;

  assign rs_launch_ready = rst_n && !hold_valid_reg;
  assign launch_take = rs_launch_valid && rs_launch_ready;
  assign launch_target = held_reg[rs_launch_slot] &&
      resuming_reg[slot_ctx[rs_launch_slot*CTX_W+:CTX_W]];
  assign hold_ctx = slot_ctx[hold_slot_reg*CTX_W+:CTX_W];
  assign hold_alive = held_reg[hold_slot_reg] && resuming_reg[hold_ctx];

  // Launch once every write is accepted and the blocks are mapped, in a
  // cycle in which the context still resumes and the build does not launch
  assign hold_fire = hold_valid_reg && hold_alive && resuming[hold_ctx] &&
      !write_pending[hold_slot_reg] && !(active_reg && (active_slot_reg == hold_slot_reg)) &&
      !build_launch_soon;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg   <= 1'b0;
      launch_valid_reg <= 1'b0;
    end else begin
      if (launch_take) begin
        hold_valid_reg <= launch_target;
      end else if (hold_fire || !hold_alive) begin
        hold_valid_reg <= 1'b0;
      end
      launch_valid_reg <= hold_fire;
    end
  end

  always @(posedge clk) begin
    if (launch_take) begin
      hold_slot_reg <= rs_launch_slot;
      hold_pc_reg   <= rs_launch_pc;
      hold_mask_reg <= rs_launch_mask;
      hold_tag_reg  <= rs_launch_tag;
    end
    if (hold_fire) begin
      launch_slot_reg <= hold_slot_reg;
      launch_pc_reg   <= hold_pc_reg;
      launch_mask_reg <= hold_mask_reg;
      launch_tag_reg  <= hold_tag_reg;
    end
  end

  assign launch_valid = launch_valid_reg;
  assign launch_slot  = launch_slot_reg;
  assign launch_pc    = launch_pc_reg;
  assign launch_mask  = launch_mask_reg;
  assign launch_tag   = launch_tag_reg;

  // Track held warps from placement to launch or free
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {WARPS{1'b0}};
    end else begin
      for (index = 0; index < WARPS; index = index + 1) begin
        if (place_valid && (free_slot == index[SLOT_W-1:0])) begin
          held_reg[index] <= 1'b1;
        end else if ((hold_fire && (hold_slot_reg == index[SLOT_W-1:0])) || slot_clear[index]) begin
          held_reg[index] <= 1'b0;
        end
      end
    end
  end

  // Free a held warp without a beat once its context leaves RESUMING
  // The warp waits for its blocks and its last restored write, so no write
  // lands in a block that has been returned to the pool.
  generate
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_discard
      assign discard[slot] = held_reg[slot] && !resuming_reg[slot_ctx[slot*CTX_W+:CTX_W]] &&
          !write_pending[slot] && !(active_reg && (active_slot_reg == slot));
    end
  endgenerate

endmodule
