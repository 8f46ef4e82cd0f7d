// Workgroup barriers

`include "ceu_defs.vh"

module ceu_dispatch_bar (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `CEU_WARPS-1:0] slot_busy,
    input  wire [            `CEU_WARPS-1:0] slot_ended,
    input  wire [`CEU_WARPS*`CEU_SLOT_W-1:0] slot_bar,
    input  wire [            `CEU_WARPS-1:0] slot_drain,
    input  wire [            `CEU_WARPS-1:0] slot_clear,
    input  wire [            `CEU_WARPS-1:0] slot_withdraw,
    input  wire                              pend_valid,
    input  wire [           `CEU_SLOT_W-1:0] pend_bar,
    input  wire                              restore_pend_valid,
    input  wire [           `CEU_SLOT_W-1:0] restore_pend_bar,
    input  wire                              arrive_valid,
    input  wire [           `CEU_SLOT_W-1:0] arrive_slot,
    output wire [            `CEU_WARPS-1:0] bar_release,
    output wire [            `CEU_WARPS-1:0] bar_in_use,
    output wire [            `CEU_WARPS-1:0] withdrawn
);

  localparam WARPS = `CEU_WARPS;
  localparam BARS = `CEU_WARPS;
  localparam SLOT_W = `CEU_SLOT_W;

  reg  [WARPS-1:0] waiting_reg;
  reg  [WARPS-1:0] withdrawn_reg;
  reg  [WARPS-1:0] release_reg;
  wire [WARPS-1:0] release_next;
  wire [ BARS-1:0] bar_open;
  wire [WARPS-1:0] arrive_hit;

  // Members and arrivals of each barrier
  genvar bar;
  genvar slot;
  generate
    for (bar = 0; bar < BARS; bar = bar + 1) begin : g_bar
      wire [WARPS-1:0] members;
      wire [WARPS-1:0] owners;
      wire             pending;

      for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_slot
        assign owners[slot]  = slot_bar[slot*SLOT_W+:SLOT_W] == bar;
        assign members[slot] = owners[slot] & slot_busy[slot] & ~slot_ended[slot];
      end

      // A workgroup with warps still to be placed keeps its barrier closed
      assign pending = (pend_valid && (pend_bar == bar)) ||
          (restore_pend_valid && (restore_pend_bar == bar));
      assign bar_open[bar] = !pending && (members != {WARPS{1'b0}}) &&
          ((waiting_reg & members) == members);
      assign bar_in_use[bar] = |(owners & slot_busy) || pending;
    end

    // Decode the arrival
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_arrive
      assign arrive_hit[slot] = arrive_valid && (arrive_slot == slot);
    end

    // Release a waiting warp with its barrier or its drain
    // A withdrawn warp still waits in SIMT control, so only a drain releases it.
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_release
      assign release_next[slot] = (waiting_reg[slot] &&
          (bar_open[slot_bar[slot*SLOT_W+:SLOT_W]] || slot_drain[slot])) ||
          (withdrawn_reg[slot] && slot_drain[slot]);
    end
  endgenerate

  assign bar_release = release_reg;
  assign withdrawn   = withdrawn_reg;

  // Track waiting and withdrawn warps
  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg   <= {WARPS{1'b0}};
      withdrawn_reg <= {WARPS{1'b0}};
      release_reg   <= {WARPS{1'b0}};
    end else begin
      waiting_reg <= (waiting_reg & ~release_next & ~slot_clear & ~slot_withdraw) |
          (arrive_hit & slot_busy);
      withdrawn_reg <= (withdrawn_reg & ~release_next & ~slot_clear) |
          (waiting_reg & slot_withdraw & ~release_next & ~slot_clear);
      release_reg <= release_next;
    end
  end

endmodule
