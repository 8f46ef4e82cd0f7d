// Load-store share limit

`include "ceu_defs.vh"

module ceu_arbiter_share #(
    parameter WARPS = `CEU_WARPS,
    parameter SLOT_W = `CEU_SLOT_W,
    parameter CTXS = `CEU_CONTEXTS,
    parameter CTX_W = `CEU_CTX_W,
    parameter DONE_PORTS = 4,
    parameter COUNT_W = 8,
    parameter ACTIVE_ENTRIES = `CEU_SB_ENTRIES,
    parameter LEAD_SHIFT = 2,
    parameter ROUND_SHIFT = 4,
    parameter SERVED_W = 14,
    parameter LINGER_W = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [           WARPS-1:0] req,
    input  wire [     WARPS*CTX_W-1:0] warp_ctx,
    input  wire [          CTXS*8-1:0] cfg_weight,
    input  wire                        grant_valid,
    input  wire [          SLOT_W-1:0] grant_slot,
    input  wire [      DONE_PORTS-1:0] done_valid,
    input  wire [DONE_PORTS*CTX_W-1:0] done_ctx,
    output wire [           WARPS-1:0] warp_hold
);

  localparam PRODUCT_W = SERVED_W + 8;
  localparam [COUNT_W-1:0] ACTIVE_COUNT = ACTIVE_ENTRIES;

  integer c;
  integer d;
  integer p;

  // Register the retirements, which come late in their cycle
  reg [DONE_PORTS-1:0] done_valid_reg;
  reg [DONE_PORTS*CTX_W-1:0] done_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= {DONE_PORTS{1'b0}};
    end else begin
      done_valid_reg <= done_valid;
    end
    done_ctx_reg <= done_ctx;
  end

  // Find the context of the grant
  wire [CTX_W-1:0] grant_ctx = warp_ctx[grant_slot*CTX_W+:CTX_W];

  // Count the instructions in flight and find the waiting contexts
  reg [COUNT_W-1:0] count_reg[0:CTXS-1];
  reg [COUNT_W-1:0] count_next[0:CTXS-1];
  reg [CTXS-1:0] waiting_reg;
  reg [CTXS-1:0] waiting_next;
  reg [CTXS-1:0] grant_hit;
  reg [2:0] done_count;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      grant_hit[c] = grant_valid && (grant_ctx == c[CTX_W-1:0]);
      done_count   = 3'd0;
      for (p = 0; p < DONE_PORTS; p = p + 1) begin
        if (done_valid_reg[p] && done_ctx_reg[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          done_count = done_count + 3'd1;
        end
      end
      count_next[c] = count_reg[c] + {{COUNT_W - 1{1'b0}}, grant_hit[c]} -
          {{COUNT_W - 3{1'b0}}, done_count};
      waiting_next[c] = 1'b0;
      for (p = 0; p < WARPS; p = p + 1) begin
        if (req[p] && warp_ctx[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          waiting_next[c] = 1'b1;
        end
      end
    end
  end

  // Register the weights, a weight of 0 taken as 1
  reg [CTXS*8-1:0] weight_reg;

  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      weight_reg[8*c+:8] <= (cfg_weight[8*c+:8] == 8'd0) ? 8'd1 : cfg_weight[8*c+:8];
    end
  end

  // Find the active contexts. A context whose warps wait only for their own
  // loads must stay in the comparison, so a warp's worth of entries in
  // flight makes it busy, but fewer do not, so that a context with a few
  // loads outstanding cannot slow the others down. Activity lingers for
  // 2**LINGER_W - 1 cycles to bridge the gaps that the address check leaves
  // between the requests of one warp.
  reg [CTXS-1:0] busy;
  reg [LINGER_W-1:0] linger_reg[0:CTXS-1];
  reg [CTXS-1:0] active;
  reg [7:0] weight[0:CTXS-1];
  reg [SERVED_W-1:0] round[0:CTXS-1];
  reg [SERVED_W-1:0] lead[0:CTXS-1];

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      busy[c]   = waiting_reg[c] || (count_reg[c] >= ACTIVE_COUNT);
      active[c] = busy[c] || (linger_reg[c] != {LINGER_W{1'b0}});
      weight[c] = weight_reg[8*c+:8];
      round[c]  = {{SERVED_W - 8{1'b0}}, weight[c]} << ROUND_SHIFT;
      lead[c]   = {{SERVED_W - 8{1'b0}}, weight[c]} << LEAD_SHIFT;
    end
  end

  // Count the grants of each context. Take a round off every count once
  // each active context has had one, and stop at 0, so that an idle context
  // cannot save up credit.
  reg [SERVED_W-1:0] served_reg[0:CTXS-1];
  reg [SERVED_W-1:0] served_next[0:CTXS-1];
  reg round_done;

  always @* begin
    round_done = |active;
    for (c = 0; c < CTXS; c = c + 1) begin
      if (active[c] && served_reg[c] < round[c]) begin
        round_done = 1'b0;
      end
    end
    for (c = 0; c < CTXS; c = c + 1) begin
      served_next[c] = served_reg[c];
      if (round_done) begin
        served_next[c] = (served_reg[c] > round[c]) ? served_reg[c] - round[c] : {SERVED_W{1'b0}};
      end
      if (grant_hit[c]) begin
        served_next[c] = served_next[c] + {{SERVED_W - 1{1'b0}}, 1'b1};
      end
    end
  end

  // Weigh the counts, registered to keep the multipliers out of the hold path
  reg [PRODUCT_W-1:0] weighed_reg[0:CTXS*CTXS-1];
  reg [PRODUCT_W-1:0] margin_reg [0:CTXS*CTXS-1];

  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      for (d = 0; d < CTXS; d = d + 1) begin
        weighed_reg[c*CTXS+d] <= {8'd0, served_reg[c]} * {{PRODUCT_W - 8{1'b0}}, weight[d]};
        margin_reg[c*CTXS+d]  <= {8'd0, lead[c]} * {{PRODUCT_W - 8{1'b0}}, weight[d]};
      end
    end
  end

  // Hold a context that leads another active one by the lead per unit of weight
  reg [CTXS-1:0] hold_next;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      hold_next[c] = 1'b0;
      for (d = 0; d < CTXS; d = d + 1) begin
        if (d != c && active[d] &&
            weighed_reg[c*CTXS+d] >= weighed_reg[d*CTXS+c] + margin_reg[c*CTXS+d]) begin
          hold_next[c] = 1'b1;
        end
      end
    end
  end

  reg [CTXS-1:0] hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        count_reg[c]  <= {COUNT_W{1'b0}};
        served_reg[c] <= {SERVED_W{1'b0}};
      end
      for (c = 0; c < CTXS; c = c + 1) begin
        linger_reg[c] <= {LINGER_W{1'b0}};
      end
      waiting_reg <= {CTXS{1'b0}};
      hold_reg <= {CTXS{1'b0}};
    end else begin
      for (c = 0; c < CTXS; c = c + 1) begin
        count_reg[c]  <= count_next[c];
        served_reg[c] <= served_next[c];
        if (busy[c]) begin
          linger_reg[c] <= {LINGER_W{1'b1}};
        end else if (linger_reg[c] != {LINGER_W{1'b0}}) begin
          linger_reg[c] <= linger_reg[c] - {{LINGER_W - 1{1'b0}}, 1'b1};
        end
      end
      waiting_reg <= waiting_next;
      hold_reg <= hold_next;
    end
  end

  // Hold every warp of a held context
  genvar w;
  generate
    for (w = 0; w < WARPS; w = w + 1) begin : g_hold
      assign warp_hold[w] = hold_reg[warp_ctx[w*CTX_W+:CTX_W]];
    end
  endgenerate

endmodule
