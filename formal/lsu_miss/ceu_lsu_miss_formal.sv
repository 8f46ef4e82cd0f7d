// Miss table ownership proof harness

`include "ceu_defs.vh"

module ceu_lsu_miss_formal (
    input logic                        clk,
    input logic [      `CEU_CTX_W-1:0] read_ctx,
    input logic [`CEU_LINE_ADDR_W-2:0] read_region,
    input logic                        read_half,
    input logic                        alloc_valid,
    input logic                        alloc_pair,
    input logic                        add_valid,
    input logic                        link_valid,
    input logic                        mark_valid,
    input logic [   `CEU_CONTEXTS-1:0] inval_now,
    input logic                        fill_valid,
    input logic [  `CEU_MISS_ID_W-1:0] fill_entry,
    input logic                        fill_half,
    input logic [  `CEU_MISS_ID_W-1:0] lead_entry,
    input logic                        lead_half,
    input logic                        serve_read_valid,
    input logic [                 6:0] serve_read_slot,
    input logic                        serve_release_valid,
    input logic [                 6:0] serve_release_slot
);

  localparam int Entries = `CEU_MISS_ENTRIES;

  logic                         started = 1'b0;
  logic                         rst_n;
  logic                         look_match;
  logic [   `CEU_MISS_ID_W-1:0] look_entry;
  logic [                  1:0] look_out;
  logic [                  1:0] look_mark;
  logic [                  1:0] look_wait;
  logic                         free_valid;
  logic [   `CEU_MISS_ID_W-1:0] free_entry;
  logic                         slot_free_valid;
  logic                         fill_wait;
  logic [                  6:0] fill_head;
  logic [                  6:0] fill_tail;
  logic                         lead_out;
  logic                         lead_mark;
  logic [       `CEU_CTX_W-1:0] lead_ctx;
  logic [ `CEU_LINE_ADDR_W-2:0] lead_region;
  logic [                  6:0] serve_next;
  logic [                  0:0] serve_payload;
  logic [`CEU_MISS_ENTRIES-1:0] entry_valid;
  logic [                127:0] slot_valid;
  logic [    `CEU_CONTEXTS-1:0] ctx_busy;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // The payload is one bit wide, since ownership does not depend on it
  ceu_lsu_miss #(
      .PAY_W(1)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .read_ctx           (read_ctx),
      .read_region        (read_region),
      .read_half          (read_half),
      .look_match         (look_match),
      .look_entry         (look_entry),
      .look_out           (look_out),
      .look_mark          (look_mark),
      .look_wait          (look_wait),
      .free_valid         (free_valid),
      .free_entry         (free_entry),
      .slot_free_valid    (slot_free_valid),
      .alloc_valid        (alloc_valid),
      .alloc_pair         (alloc_pair),
      .add_valid          (add_valid),
      .link_valid         (link_valid),
      .link_payload       (1'b0),
      .mark_valid         (mark_valid),
      .inval_now          (inval_now),
      .fill_valid         (fill_valid),
      .fill_entry         (fill_entry),
      .fill_half          (fill_half),
      .fill_wait          (fill_wait),
      .fill_head          (fill_head),
      .fill_tail          (fill_tail),
      .lead_entry         (lead_entry),
      .lead_half          (lead_half),
      .lead_out           (lead_out),
      .lead_mark          (lead_mark),
      .lead_ctx           (lead_ctx),
      .lead_region        (lead_region),
      .serve_read_valid   (serve_read_valid),
      .serve_read_slot    (serve_read_slot),
      .serve_next         (serve_next),
      .serve_payload      (serve_payload),
      .serve_release_valid(serve_release_valid),
      .serve_release_slot (serve_release_slot),
      .entry_valid        (entry_valid),
      .slot_valid         (slot_valid),
      .ctx_busy           (ctx_busy)
  );

  // The table compares the key it registered from the tag stage
  wire [      `CEU_CTX_W-1:0] look_ctx = dut.look_ctx_reg;
  wire [`CEU_LINE_ADDR_W-2:0] look_region = dut.look_region_reg;

  // Allocate only on a miss of every entry, and add a line only to the match,
  // as the L1 lookup stage does
  always_comb assume (!alloc_valid || !look_match);
  always_comb assume (!add_valid || look_match);

  // Use four regions, which keeps the state small. The table compares
  // regions only for equality, so four values stand for any number.
  localparam int RegionW = `CEU_LINE_ADDR_W - 1;
  always_comb assume (look_region < RegionW'(4));

  logic high_clear;

  always_comb begin
    high_clear = 1'b1;
    for (int e = 0; e < Entries; e++) if (dut.region_reg[e] >= RegionW'(4)) high_clear = 1'b0;
  end

  always_comb if (rst_n) assert (high_clear);

  // Two entries, chosen freely and then fixed, never both hold one context
  // and region while in use
  logic [`CEU_MISS_ID_W-1:0] one;
  logic [`CEU_MISS_ID_W-1:0] two;

  always_ff @(posedge clk) begin
    one <= one;
    two <= two;
  end

  always_comb assume (one != two);

  wire same_key = dut.ctx_reg[one] == dut.ctx_reg[two] && dut.region_reg[one] == dut.region_reg[two];

  always_comb if (rst_n) assert (!(entry_valid[one] && entry_valid[two] && same_key));

  // Record the entry that each key was last allocated to. Every entry in use
  // is its key's recorded owner, which makes the property inductive.
  localparam int Keys = `CEU_CONTEXTS * 4;
  logic [`CEU_MISS_ID_W-1:0] owner[Keys];
  logic [Keys-1:0] owned;
  wire [$clog2(Keys)-1:0] look_key = {look_ctx, look_region[1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else if (alloc_valid) begin
      owned[look_key] <= 1'b1;
      owner[look_key] <= free_entry;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < Entries; e++) begin
        automatic int k = int'({dut.ctx_reg[e], dut.region_reg[e][1:0]});
        assert (!entry_valid[e] || (owned[k] && owner[k] == `CEU_MISS_ID_W'(e)));
      end
    end
  end

endmodule
