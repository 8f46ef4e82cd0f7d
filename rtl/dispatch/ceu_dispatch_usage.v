// Context usage and headroom

`include "ceu_defs.vh"

module ceu_dispatch_usage (
    input wire clk,
    input wire rst_n,

    // Quotas
    input wire [`CEU_CONTEXTS*5-1:0] cfg_quota_warps,
    input wire [`CEU_CONTEXTS*9-1:0] cfg_quota_blocks,

    // Warps and blocks held, and their changes in this cycle
    input wire [`CEU_CONTEXTS*5-1:0] live_warps,
    input wire [`CEU_CONTEXTS*9-1:0] held_blocks,
    input wire [  `CEU_CONTEXTS-1:0] ctx_fit,
    input wire [  `CEU_CONTEXTS-1:0] ctx_restore,
    input wire [  `CEU_CONTEXTS-1:0] ctx_finish,

    // Reservations of the open workgroup and of resumes
    input wire [     `CEU_CTX_W-1:0] pend_ctx,
    input wire [                4:0] pend_warps,
    input wire [               10:0] pend_blocks,
    input wire [`CEU_CONTEXTS*5-1:0] claim_warps,
    input wire [`CEU_CONTEXTS*9-1:0] claim_blocks,
    input wire [                4:0] free_slots,
    input wire [               10:0] free_blocks,

    output wire [  `CEU_CONTEXTS-1:0] ctx_live,
    output wire [`CEU_CONTEXTS*5-1:0] ctx_headroom_warps,
    output wire [`CEU_CONTEXTS*9-1:0] ctx_headroom_blocks
);

  localparam CTXS = `CEU_CONTEXTS;
  localparam QWARP_W = 5;
  localparam QBLK_W = 9;
  localparam NEED_W = 11;

  reg [CTXS-1:0] ctx_live_reg;
  reg [CTXS*QWARP_W-1:0] headroom_warps_reg;
  reg [CTXS*QBLK_W-1:0] headroom_blocks_reg;

  // Live warps per context, counting a header about to be placed
  // A header of a context with no live warp waits one cycle in which the
  // context already reads as live, so that ctx_live can come from a register.
  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      wire [QWARP_W-1:0] ctx_warps = live_warps[ctx*QWARP_W+:QWARP_W];
      wire [ QBLK_W-1:0] ctx_blocks = held_blocks[ctx*QBLK_W+:QBLK_W];
      wire [QWARP_W-1:0] used_warps;
      wire [ NEED_W-1:0] used_blocks;
      wire [QWARP_W-1:0] cap_warps;
      wire [ NEED_W-1:0] cap_blocks;
      wire [  QWARP_W:0] reach_warps;
      wire [   NEED_W:0] reach_blocks;
      wire [QWARP_W+1:0] room_warps;
      wire [ NEED_W+1:0] room_blocks;
      wire [QWARP_W+1:0] beyond_warps;
      wire [ NEED_W+1:0] beyond_blocks;
      wire               pend_here;

      always @(posedge clk) begin
        if (!rst_n) begin
          ctx_live_reg[ctx] <= 1'b0;
        end else begin
          ctx_live_reg[ctx] <= ctx_fit[ctx] || ctx_restore[ctx] || (ctx_warps > 5'd1) ||
              ((ctx_warps == 5'd1) && !ctx_finish[ctx]);
        end
      end

      // Headroom under the quota and the free resources
      // Claims of a resume count as used by its context.
      assign pend_here = pend_ctx == ctx;
      assign used_warps = ctx_warps + (pend_here ? pend_warps : {QWARP_W{1'b0}}) +
          claim_warps[ctx*QWARP_W+:QWARP_W];
      assign used_blocks = {2'b00, ctx_blocks} + (pend_here ? pend_blocks : {NEED_W{1'b0}}) +
          {2'b00, claim_blocks[ctx*QBLK_W+:QBLK_W]};
      assign cap_warps = cfg_quota_warps[ctx*QWARP_W+:QWARP_W];
      assign cap_blocks = {2'b00, cfg_quota_blocks[ctx*QBLK_W+:QBLK_W]};

      // Take the smaller of the room and the free resources
      // The room is below the free count exactly when the quota is below the
      // used and free counts together. That sum comes from registers, so both
      // differences from the late quota are formed side by side in prefix
      // adders, and their signs pick the result.
      assign reach_warps = {1'b0, used_warps} + {1'b0, free_slots};
      assign reach_blocks = {1'b0, used_blocks} + {1'b0, free_blocks};

      ceu_fpu_add #(
          .WIDTH(QWARP_W + 2)
      ) u_room_warps (
          .a       ({2'b00, cap_warps}),
          .b       (~{2'b00, used_warps}),
          .carry_in(1'b1),
          .sum     (room_warps)
      );

      ceu_fpu_add #(
          .WIDTH(QWARP_W + 2)
      ) u_beyond_warps (
          .a       ({2'b00, cap_warps}),
          .b       (~{1'b0, reach_warps}),
          .carry_in(1'b1),
          .sum     (beyond_warps)
      );

      ceu_fpu_add #(
          .WIDTH(NEED_W + 2)
      ) u_room_blocks (
          .a       ({2'b00, cap_blocks}),
          .b       (~{2'b00, used_blocks}),
          .carry_in(1'b1),
          .sum     (room_blocks)
      );

      ceu_fpu_add #(
          .WIDTH(NEED_W + 2)
      ) u_beyond_blocks (
          .a       ({2'b00, cap_blocks}),
          .b       (~{1'b0, reach_blocks}),
          .carry_in(1'b1),
          .sum     (beyond_blocks)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          headroom_warps_reg[ctx*QWARP_W+:QWARP_W] <= {QWARP_W{1'b0}};
          headroom_blocks_reg[ctx*QBLK_W+:QBLK_W]  <= {QBLK_W{1'b0}};
        end else begin
          headroom_warps_reg[ctx*QWARP_W+:QWARP_W] <= room_warps[QWARP_W+1] ? {QWARP_W{1'b0}} :
              beyond_warps[QWARP_W+1] ? room_warps[QWARP_W-1:0] : free_slots;
          headroom_blocks_reg[ctx*QBLK_W+:QBLK_W] <= room_blocks[NEED_W+1] ? {QBLK_W{1'b0}} :
              beyond_blocks[NEED_W+1] ? room_blocks[QBLK_W-1:0] : free_blocks[QBLK_W-1:0];
        end
      end
    end
  endgenerate

  assign ctx_live = ctx_live_reg;

  assign ctx_headroom_warps = headroom_warps_reg & {CTXS * QWARP_W{rst_n}};
  assign ctx_headroom_blocks = headroom_blocks_reg & {CTXS * QBLK_W{rst_n}};

endmodule
