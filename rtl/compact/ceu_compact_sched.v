// Compaction schedule

`include "ceu_defs.vh"

module ceu_compact_sched (
    input  wire [  `CEU_CHANNELS-1:0] exec_mask,
    input  wire [                1:0] mode,
    input  wire                       one_lane,
    input  wire                       quarter,
    output reg  [                2:0] cycles,
    output reg  [                4:0] feed_cycles,
    output reg  [                4:0] charge,
    output reg  [`CEU_CHANNELS*2-1:0] swz_sel,
    output reg  [  `CEU_CHANNELS-1:0] swz_en,
    output reg  [`CEU_CHANNELS*2-1:0] quad_sel,
    output reg  [  `CEU_CHANNELS-1:0] lane_en,
    output reg  [`CEU_CHANNELS*4-1:0] chan
);

  localparam LANES = `CEU_LANES;
  localparam QUADS = `CEU_QUADS;
  localparam STEPS = `CEU_QUADS;

  // Position of the set bit of a given rank in a 4-bit group, with a found flag
  function [2:0] ranked_bit;
    input [3:0] bits;
    input [1:0] rank;
    integer i;
    reg [2:0] seen;
    begin
      ranked_bit = 3'b000;
      seen = 3'd0;
      for (i = 0; i < 4; i = i + 1) begin
        if (bits[i] && (seen == {1'b0, rank})) begin
          ranked_bit = {1'b1, i[1:0]};
        end
        seen = seen + {2'b00, bits[i]};
      end
    end
  endfunction

  reg [3:0] quad_mask [0:QUADS-1];
  reg [2:0] quad_count[0:QUADS-1];
  reg [1:0] rotate   [0:QUADS-1];
  reg [3:0] quad_any;
  reg [4:0] active_count;
  reg [2:0] nonempty_count;
  reg [2:0] rank_hit;
  reg [1:0] rank;
  reg [2:0] pick_hit;
  reg [3:0] column;
  reg [1:0] pick;
  reg [4:0] slot;
  integer q;
  integer l;
  integer k;

  // Count channels per quad
  always @* begin
    active_count   = 5'd0;
    nonempty_count = 3'd0;
    for (q = 0; q < QUADS; q = q + 1) begin
      quad_mask[q] = exec_mask[4*q+:4];
      quad_count[q] = {2'b00, quad_mask[q][0]} + {2'b00, quad_mask[q][1]} +
          {2'b00, quad_mask[q][2]} + {2'b00, quad_mask[q][3]};
      quad_any[q] = |quad_mask[q];
      rotate[q] = active_count[1:0];
      active_count = active_count + {2'b00, quad_count[q]};
      nonempty_count = nonempty_count + {2'b00, quad_any[q]};
    end
  end

  // Select cycle counts
  always @* begin
    case (mode)
      `CEU_MODE_SCC: cycles = active_count[4:2] + {2'b00, |active_count[1:0]};
      `CEU_MODE_BCC: cycles = nonempty_count;
      default: cycles = (|exec_mask) ? 3'd4 : 3'd0;
    endcase

    if (one_lane && (mode == `CEU_MODE_SCC)) begin
      feed_cycles = active_count;
    end else if (one_lane || quarter) begin
      feed_cycles = {cycles, 2'b00};
    end else begin
      feed_cycles = {2'b00, cycles};
    end

    // Hold the issue slot for an empty mask except under BCC
    if (|exec_mask) begin
      charge = feed_cycles;
    end else begin
      charge = (mode == `CEU_MODE_BCC) ? 5'd0 : 5'd1;
    end
  end

  // Build the per-quad swizzle
  always @* begin
    for (q = 0; q < QUADS; q = q + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (mode == `CEU_MODE_SCC) begin
          rank = l[1:0] - rotate[q];
          rank_hit = ranked_bit(quad_mask[q], rank);
          swz_en[4*q+l] = rank_hit[2];
          swz_sel[8*q+2*l+:2] = rank_hit[2] ? rank_hit[1:0] : l[1:0];
        end else begin
          rank = 2'd0;
          rank_hit = 3'd0;
          swz_en[4*q+l] = quad_mask[q][l];
          swz_sel[8*q+2*l+:2] = l[1:0];
        end
      end
    end
  end

  // Pick one quad per lane and cycle
  always @* begin
    for (k = 0; k < STEPS; k = k + 1) begin
      for (l = 0; l < LANES; l = l + 1) begin
        column = {swz_en[12+l], swz_en[8+l], swz_en[4+l], swz_en[l]};
        slot   = 5'd4 * k[4:0] + l[4:0];
        case (mode)
          `CEU_MODE_SCC: begin
            pick_hit = ranked_bit(column, k[1:0]);
            pick = pick_hit[2] ? pick_hit[1:0] : k[1:0];
            lane_en[4*k+l] = slot < active_count;
          end
          `CEU_MODE_BCC: begin
            pick_hit = ranked_bit(quad_any, k[1:0]);
            pick = pick_hit[2] ? pick_hit[1:0] : k[1:0];
            lane_en[4*k+l] = pick_hit[2] & exec_mask[4*pick+l];
          end
          default: begin
            pick_hit = 3'd0;
            pick = k[1:0];
            lane_en[4*k+l] = exec_mask[4*k+l];
          end
        endcase
        quad_sel[8*k+2*l+:2] = pick;
        chan[16*k+4*l+:4] = {pick, swz_sel[8*pick+2*l+:2]};
      end
    end
  end

endmodule
