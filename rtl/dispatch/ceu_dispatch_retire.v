// Warp retirement and completion beats

`include "ceu_defs.vh"

module ceu_dispatch_retire (
    input wire clk,
    input wire rst_n,

    // Warp table
    input wire [            `CEU_WARPS-1:0] slot_live,
    input wire [            `CEU_WARPS-1:0] slot_ended,
    input wire [            `CEU_WARPS-1:0] slot_stopped,
    input wire [            `CEU_WARPS-1:0] slot_saved,
    input wire [            `CEU_WARPS-1:0] slot_discard,
    input wire [ `CEU_WARPS*`CEU_CTX_W-1:0] slot_ctx,
    input wire [`CEU_WARPS*`CEU_NBLK_W-1:0] slot_blocks,
    input wire [         `CEU_WARPS*16-1:0] slot_tag,
    input wire [            `CEU_MAP_W-1:0] warp_map,
    input wire [            `CEU_WARPS-1:0] sb_idle,
    input wire [         `CEU_CONTEXTS-1:0] ctx_drain_kill,

    // Dropped warps
    input wire                  hdr_drop,
    input wire [`CEU_CTX_W-1:0] drop_ctx,
    input wire [          15:0] drop_tag,

    // Walk of the retiring warp's blocks
    output wire                    retire_load,
    output wire                    ret_release,
    output wire [`CEU_BLOCK_W-1:0] ret_block,
    output wire                    ret_finish,
    output wire [ `CEU_SLOT_W-1:0] ret_slot,
    output wire [  `CEU_CTX_W-1:0] ret_ctx,
    output wire [ `CEU_NBLK_W-1:0] ret_blocks,
    output wire                    free_valid,
    output wire [ `CEU_SLOT_W-1:0] free_slot,

    // Completion stream
    output wire                     done_free,
    output wire                     m_done_tvalid,
    input  wire                     m_done_tready,
    output wire [  `CEU_DONE_W-1:0] m_done_tdata,
    output wire [`CEU_CONTEXTS-1:0] ctx_beat,

    // Per-context pulses
    output wire [`CEU_CONTEXTS-1:0] drop_pulse,
    output wire [`CEU_CONTEXTS-1:0] retire_pulse
);

  localparam WARPS = `CEU_WARPS;
  localparam CTXS = `CEU_CONTEXTS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam BLOCK_W = `CEU_BLOCK_W;
  localparam NBLK_W = `CEU_NBLK_W;
  localparam MAP_ENTRIES = `CEU_MAP_ENTRIES;
  localparam MAP_INDEX_W = $clog2(`CEU_MAP_ENTRIES);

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

  reg                    ret_active_reg;
  reg  [     SLOT_W-1:0] ret_slot_reg;
  reg  [     NBLK_W-1:0] ret_index_reg;
  reg                    free_valid_reg;
  reg  [     SLOT_W-1:0] free_slot_reg;
  reg                    done_valid_reg;
  reg  [`CEU_DONE_W-1:0] done_data_reg;
  reg  [       CTXS-1:0] drop_pulse_reg;
  reg  [       CTXS-1:0] retire_pulse_reg;

  // Pick an idle warp that ended or whose context stopped, a saved warp, or
  // a placed warp whose resume ended
  // Saved warps may still wait at a barrier with their BAR outstanding in the
  // scoreboard, so they are freed without sb_idle.
  wire [      WARPS-1:0] retire_eligible;
  wire [     SLOT_W-1:0] retire_slot;
  wire [      CTX_W-1:0] retire_ctx;
  wire                   retire_saved;
  wire                   retire_beat;
  wire [            1:0] retire_status;

  assign retire_eligible = (slot_live & sb_idle & (slot_ended | slot_stopped)) |
      (slot_live & slot_saved) | slot_discard;
  assign retire_slot = lowest_set(retire_eligible);
  assign done_free = !done_valid_reg || m_done_tready;
  assign retire_load = !ret_active_reg && (retire_eligible != {WARPS{1'b0}}) && done_free;
  assign retire_ctx = slot_ctx[retire_slot*CTX_W+:CTX_W];
  assign retire_saved = slot_saved[retire_slot] && !slot_ended[retire_slot];
  assign retire_beat = slot_live[retire_slot];
  assign retire_status = (slot_ended[retire_slot] || retire_saved) ? `CEU_DONE_OK :
      (ctx_drain_kill[retire_ctx] ? `CEU_DONE_KILLED : `CEU_DONE_FAULTED);

  assign ret_blocks = slot_blocks[ret_slot_reg*NBLK_W+:NBLK_W];
  assign ret_ctx = slot_ctx[ret_slot_reg*CTX_W+:CTX_W];
  assign ret_release = ret_active_reg && (ret_index_reg < ret_blocks);
  assign ret_finish = ret_active_reg && (ret_index_reg == ret_blocks);
  assign ret_block = warp_map[(ret_slot_reg*MAP_ENTRIES+ret_index_reg[MAP_INDEX_W-1:0])*BLOCK_W+:BLOCK_W];
  assign ret_slot = ret_slot_reg;

  // Walk the block map of the retiring warp
  always @(posedge clk) begin
    if (!rst_n) begin
      ret_active_reg <= 1'b0;
      ret_slot_reg   <= {SLOT_W{1'b0}};
      ret_index_reg  <= {NBLK_W{1'b0}};
      free_valid_reg <= 1'b0;
      free_slot_reg  <= {SLOT_W{1'b0}};
    end else begin
      free_valid_reg <= ret_finish;
      if (ret_finish) begin
        ret_active_reg <= 1'b0;
        free_slot_reg  <= ret_slot_reg;
      end else if (ret_release) begin
        ret_index_reg <= ret_index_reg + 1'b1;
      end else if (retire_load) begin
        ret_active_reg <= 1'b1;
        ret_slot_reg   <= retire_slot;
        ret_index_reg  <= {NBLK_W{1'b0}};
      end
    end
  end

  assign free_valid = free_valid_reg;
  assign free_slot  = free_slot_reg;

  // Completion beats, freed warps ahead of dropped ones
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else if ((retire_load && retire_beat) || hdr_drop) begin
      done_valid_reg <= 1'b1;
    end else if (m_done_tready) begin
      done_valid_reg <= 1'b0;
    end
  end

  // Load the beat whenever the output register is free, so that the late
  // drop decision only sets the valid. Without a retire or a drop the valid
  // falls, and the data loaded is never seen.
  always @(posedge clk) begin
    if (done_free) begin
      if (retire_load) begin
        done_data_reg <= {
          7'd0, retire_saved, retire_slot, retire_status, retire_ctx, slot_tag[retire_slot*16+:16]
        };
      end else begin
        done_data_reg <= {8'd0, {SLOT_W{1'b0}}, `CEU_DONE_DROPPED, drop_ctx, drop_tag};
      end
    end
  end

  assign m_done_tvalid = done_valid_reg && rst_n;
  assign m_done_tdata  = done_data_reg;

  // Show the context of a warp's beat that waits in the output register
  integer index;
  reg [CTXS-1:0] ctx_beat_flags;
  always @(*) begin
    for (index = 0; index < CTXS; index = index + 1) begin
      ctx_beat_flags[index] = done_valid_reg &&
          (done_data_reg[`CEU_DONE_STATUS] != `CEU_DONE_DROPPED) &&
          (done_data_reg[`CEU_DONE_CTX] == index[CTX_W-1:0]);
    end
  end

  assign ctx_beat = ctx_beat_flags;

  // Per-context pulses
  // A saved warp's beat is not final, so it does not count as retired.
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_pulse_reg   <= {CTXS{1'b0}};
      retire_pulse_reg <= {CTXS{1'b0}};
    end else begin
      for (index = 0; index < CTXS; index = index + 1) begin
        drop_pulse_reg[index] <= hdr_drop && (drop_ctx == index[CTX_W-1:0]);
        retire_pulse_reg[index] <= retire_load && retire_beat && slot_ended[retire_slot] &&
            (retire_ctx == index[CTX_W-1:0]);
      end
    end
  end

  assign drop_pulse   = drop_pulse_reg;
  assign retire_pulse = retire_pulse_reg;

endmodule
