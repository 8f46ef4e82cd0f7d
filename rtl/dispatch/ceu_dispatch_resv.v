// Resume reservations

`include "ceu_defs.vh"

module ceu_dispatch_resv (
    input wire clk,
    input wire rst_n,

    input wire [`CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,

    // Reservation requests
    input  wire                     rs_resv_valid,
    output wire                     rs_resv_ready,
    input  wire [   `CEU_CTX_W-1:0] rs_resv_ctx,
    input  wire [              4:0] rs_resv_warps,
    input  wire [              8:0] rs_resv_blocks,
    output wire [`CEU_CONTEXTS-1:0] rs_resv_whole,

    // Free resources before the claims of this cycle
    input wire [ 4:0] free_slots,
    input wire [10:0] free_blocks,

    // Warps placed from a reservation
    input wire                   place_valid,
    input wire [ `CEU_CTX_W-1:0] place_ctx,
    input wire [`CEU_NBLK_W-1:0] place_blocks,

    // Claims held, the claims of this cycle and what is left for the stream
    output wire [`CEU_CONTEXTS*5-1:0] claim_warps,
    output wire [`CEU_CONTEXTS*9-1:0] claim_blocks,
    output wire [`CEU_CONTEXTS*5-1:0] claim_used_warps,
    output wire [`CEU_CONTEXTS*9-1:0] claim_used_blocks,
    output wire [                4:0] claim_total_warps,
    output wire [                8:0] claim_total_blocks,
    output wire [                4:0] stream_free_slots,
    output wire [               10:0] stream_free_blocks
);

  localparam CTXS = `CEU_CONTEXTS;
  localparam PST_W = `CEU_PST_W;

  reg  [     CTXS-1:0] queued_reg;
  reg  [     CTXS-1:0] whole_reg;
  reg  [CTXS*CTXS-1:0] older_reg;
  reg  [          4:0] need_warps_reg  [0:CTXS-1];
  reg  [          8:0] need_blocks_reg [0:CTXS-1];
  reg  [          4:0] claim_warps_reg [0:CTXS-1];
  reg  [          8:0] claim_blocks_reg[0:CTXS-1];

  wire [     CTXS-1:0] resuming;
  wire [     CTXS-1:0] holding;
  wire [     CTXS-1:0] head;
  wire [     CTXS-1:0] request_here;
  wire                 request_take;

  // Take a request of a resuming context that holds none
  assign rs_resv_ready = rst_n;
  assign request_take  = rs_resv_valid && rs_resv_ready && resuming[rs_resv_ctx] &&
      !holding[rs_resv_ctx];

  // Find the oldest waiting request
  // older_reg[CTXS*i+j] is set when request i arrived before request j.
  genvar ctx;
  genvar other;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_head
      wire [CTXS-1:0] ahead;

      for (other = 0; other < CTXS; other = other + 1) begin : g_ahead
        assign ahead[other] = queued_reg[other] && older_reg[CTXS*other+ctx];
      end

      assign resuming[ctx] = ctx_pstate[ctx*PST_W+:PST_W] == `CEU_PST_RESUMING;
      assign holding[ctx] = queued_reg[ctx] || whole_reg[ctx] ||
          (claim_warps_reg[ctx] != 5'd0) || (claim_blocks_reg[ctx] != 9'd0);
      assign head[ctx] = queued_reg[ctx] && !(|ahead);
      assign request_here[ctx] = request_take && (rs_resv_ctx == ctx);
    end
  endgenerate

  // Claim for the oldest request up to what it still needs
  reg     [4:0] head_need_warps;
  reg     [8:0] head_need_blocks;
  wire    [4:0] take_warps;
  wire    [8:0] take_blocks;
  wire          warps_short;
  wire          blocks_short;

  integer       index;
  always @(*) begin
    head_need_warps  = 5'd0;
    head_need_blocks = 9'd0;
    for (index = 0; index < CTXS; index = index + 1) begin
      if (head[index]) begin
        head_need_warps  = need_warps_reg[index];
        head_need_blocks = need_blocks_reg[index];
      end
    end
  end

  assign warps_short = free_slots < head_need_warps;
  assign blocks_short = free_blocks < {2'b00, head_need_blocks};
  assign take_warps = warps_short ? free_slots : head_need_warps;
  assign take_blocks = blocks_short ? free_blocks[8:0] : head_need_blocks;
  assign stream_free_slots = warps_short ? 5'd0 : free_slots - head_need_warps;
  assign stream_free_blocks = blocks_short ? 11'd0 : free_blocks - {2'b00, head_need_blocks};

  // Update each context's request and claim
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      wire [4:0] add_warps = head[ctx] ? take_warps : 5'd0;
      wire [8:0] add_blocks = head[ctx] ? take_blocks : 9'd0;
      wire       placed = place_valid && (place_ctx == ctx);
      wire [4:0] sub_warps = placed ? 5'd1 : 5'd0;
      wire [8:0] sub_blocks = placed ? {3'b000, place_blocks} : 9'd0;
      wire [4:0] next_warps = claim_warps_reg[ctx] + add_warps - sub_warps;
      wire [8:0] next_blocks = claim_blocks_reg[ctx] + add_blocks - sub_blocks;
      wire [4:0] left_warps = need_warps_reg[ctx] - add_warps;
      wire [8:0] left_blocks = need_blocks_reg[ctx] - add_blocks;

      assign claim_used_warps[ctx*5+:5]  = claim_warps_reg[ctx] + add_warps;
      assign claim_used_blocks[ctx*9+:9] = claim_blocks_reg[ctx] + add_blocks;
      assign claim_warps[ctx*5+:5]       = claim_warps_reg[ctx];
      assign claim_blocks[ctx*9+:9]      = claim_blocks_reg[ctx];

      always @(posedge clk) begin
        if (!rst_n || !resuming[ctx]) begin
          queued_reg[ctx]       <= 1'b0;
          whole_reg[ctx]        <= 1'b0;
          need_warps_reg[ctx]   <= 5'd0;
          need_blocks_reg[ctx]  <= 9'd0;
          claim_warps_reg[ctx]  <= 5'd0;
          claim_blocks_reg[ctx] <= 9'd0;
        end else if (request_here[ctx]) begin
          queued_reg[ctx]       <= (rs_resv_warps != 5'd0) || (rs_resv_blocks != 9'd0);
          whole_reg[ctx]        <= (rs_resv_warps == 5'd0) && (rs_resv_blocks == 9'd0);
          need_warps_reg[ctx]   <= rs_resv_warps;
          need_blocks_reg[ctx]  <= rs_resv_blocks;
          claim_warps_reg[ctx]  <= 5'd0;
          claim_blocks_reg[ctx] <= 9'd0;
        end else begin
          claim_warps_reg[ctx]  <= next_warps;
          claim_blocks_reg[ctx] <= next_blocks;
          need_warps_reg[ctx]   <= left_warps;
          need_blocks_reg[ctx]  <= left_blocks;
          if (head[ctx] && (left_warps == 5'd0) && (left_blocks == 9'd0)) begin
            queued_reg[ctx] <= 1'b0;
            whole_reg[ctx]  <= 1'b1;
          end
        end
      end

      // Order a new request behind every waiting one
      for (other = 0; other < CTXS; other = other + 1) begin : g_order
        always @(posedge clk) begin
          if (!rst_n) begin
            older_reg[CTXS*other+ctx] <= 1'b0;
          end else if (request_here[ctx]) begin
            older_reg[CTXS*other+ctx] <= queued_reg[other];
          end else if (request_here[other]) begin
            older_reg[CTXS*other+ctx] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign rs_resv_whole = whole_reg;

  // Sum the claims held
  assign claim_total_warps = claim_warps_reg[0] + claim_warps_reg[1] + claim_warps_reg[2] +
      claim_warps_reg[3];
  assign claim_total_blocks = claim_blocks_reg[0] + claim_blocks_reg[1] + claim_blocks_reg[2] +
      claim_blocks_reg[3];

endmodule
