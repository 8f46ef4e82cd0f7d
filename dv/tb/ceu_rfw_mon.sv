// Register-file write monitor

`include "ceu_defs.vh"

module ceu_rfw_mon (
    input logic clk,
    input logic rst_n,
    input logic [`CEU_RF_WRITERS-1:0] wr_valid,
    input logic [`CEU_RF_WRITERS-1:0] wr_ready,
    input logic [`CEU_RF_WRITERS*2-1:0] wr_bank,
    input logic [`CEU_RF_WRITERS*`CEU_ROW_W-1:0] wr_row,
    input logic [`CEU_RF_WRITERS*`CEU_CHANNELS-1:0] wr_mask
);

  import ceu_tb_pkg::*;

  // Record every accepted write; writes in flight at reset are dropped with their instructions.
  // Writes before the first reset come from the state at power-up, which nothing observes.
  // The logic is in reset up to the first cycle with rst_n high, so a write there is dropped too.
  bit seen_reset = 0;
  logic rst_seen = 1'b0;
  always @(posedge clk) rst_seen <= rst_n;

  always @(posedge clk) begin
    if (!rst_n || !rst_seen) begin
      ceu_rfw_check::clear();
      seen_reset = 1;
    end else if (seen_reset) begin
      for (int w = 0; w < `CEU_RF_WRITERS; w++) begin
        if (wr_valid[w] && wr_ready[w])
          ceu_rfw_check::write(w, wr_bank[2*w+:2], wr_row[`CEU_ROW_W*w+:`CEU_ROW_W],
                               wr_mask[`CEU_CHANNELS*w+:`CEU_CHANNELS]);
      end
    end
  end

endmodule

// Block maps of the live warps
module ceu_rfw_map (
    input logic [`CEU_WARPS-1:0] warp_valid,
    input logic [`CEU_WARPS*`CEU_NBLK_W-1:0] warp_blocks,
    input logic [`CEU_MAP_W-1:0] warp_map
);

  import ceu_tb_pkg::*;

  always @(warp_valid or warp_blocks or warp_map) begin
    for (int s = 0; s < `CEU_WARPS; s++) begin
      ceu_rfw_check::warp_valid[s]  = warp_valid[s];
      ceu_rfw_check::warp_blocks[s] = warp_blocks[`CEU_NBLK_W*s+:`CEU_NBLK_W];
      for (int e = 0; e < `CEU_MAP_ENTRIES; e++)
        ceu_rfw_check::warp_map[s][e] = warp_map[`CEU_BLOCK_W*(`CEU_MAP_ENTRIES*s+e)+:`CEU_BLOCK_W];
    end
  end

endmodule

bind ceu_regfile ceu_rfw_mon u_rfw_mon (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_bank (wr_bank),
    .wr_row  (wr_row),
    .wr_mask (wr_mask)
);

bind ceu_dispatch ceu_rfw_map u_rfw_map (
    .warp_valid (warp_valid),
    .warp_blocks(warp_blocks),
    .warp_map   (warp_map)
);
