// Miss table checker

`include "ceu_defs.vh"

module ceu_lsu_miss_chk #(
    parameter int Entries = `CEU_MISS_ENTRIES
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        look_match,
    input logic                        alloc_valid,
    input logic                        add_valid,
    input logic [         Entries-1:0] entry_valid,
    input logic [      `CEU_CTX_W-1:0] entry_ctx   [Entries],
    input logic [`CEU_LINE_ADDR_W-2:0] entry_region[Entries]
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;


  // The lookup stage allocates only on a miss and adds a line only to the match
  a_alloc_on_miss :
  assert property (@(posedge clk) disable iff (in_reset) alloc_valid |-> !look_match);

  a_add_on_match :
  assert property (@(posedge clk) disable iff (in_reset) add_valid |-> look_match);

  // At most one entry in use per context and region
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      for (int f = e + 1; f < Entries; f++) begin
        if (entry_valid[e] && entry_valid[f] && entry_ctx[e] == entry_ctx[f] &&
            entry_region[e] == entry_region[f])
          duplicate = 1'b1;
      end
    end
  end

  a_one_entry_per_region :
  assert property (@(posedge clk) disable iff (in_reset) !duplicate);

  c_region_pair :
  cover property (@(posedge clk) disable iff (in_reset) add_valid);

endmodule

bind ceu_lsu_miss ceu_lsu_miss_chk #(
    .Entries(ENTRIES)
) u_lsu_miss_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .look_match  (look_match),
    .alloc_valid (alloc_valid),
    .add_valid   (add_valid),
    .entry_valid (entry_valid),
    .entry_ctx   (ctx_reg),
    .entry_region(region_reg)
);
