// Load-store port holds

`include "ceu_defs.vh"

module ceu_arbiter_share #(
    parameter WARPS = `CEU_WARPS,
    parameter SLOT_W = `CEU_SLOT_W,
    parameter CTXS = `CEU_CONTEXTS,
    parameter CTX_W = `CEU_CTX_W,
    parameter DONE_PORTS = 4,
    parameter COUNT_W = 8,
    parameter WEIGHT_W = 8,
    parameter POOL = `CEU_MISS_ENTRIES,
    parameter LEAD_SHIFT = 0,
    parameter ROUND_SHIFT = 4,
    parameter SERVED_W = 14,
    parameter SLM_CREDITS = 3,
    parameter GLB_CREDITS = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [           WARPS-1:0] req,
    input  wire [     WARPS*CTX_W-1:0] warp_ctx,
    input  wire [         WARPS*2-1:0] head_kind,
    input  wire [          CTXS*8-1:0] cfg_weight,
    input  wire                        grant_valid,
    input  wire [          SLOT_W-1:0] grant_slot,
    input  wire [      DONE_PORTS-1:0] done_valid,
    input  wire [      DONE_PORTS-1:0] done_part,
    input  wire [DONE_PORTS*CTX_W-1:0] done_ctx,
    input  wire                        issue_drop_valid,
    input  wire [          SLOT_W-1:0] issue_drop_slot,
    input  wire                        agu_drop_valid,
    input  wire [          SLOT_W-1:0] agu_drop_slot,
    input  wire                        msg_take_valid,
    input  wire [          SLOT_W-1:0] msg_take_slot,
    input  wire                        glb_leave,
    input  wire                        slm_leave,
    input  wire                        sample_room,
    input  wire                        rt_room,
    output wire [           WARPS-1:0] warp_hold
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam [1:0] KIND_GLB = 2'd0;
  localparam [1:0] KIND_SLM = 2'd1;
  localparam [1:0] KIND_SAMPLE = 2'd2;
  localparam [1:0] KIND_RT = 2'd3;

  localparam TOTAL_W = COUNT_W + 2;
  localparam WEIGHTS_W = WEIGHT_W + 2;
  localparam PRODUCT_W = COUNT_W + WEIGHTS_W + 1;
  localparam LEAD_W = SERVED_W + WEIGHT_W;
  localparam [TOTAL_W-1:0] POOL_FULL = POOL;
  localparam [TOTAL_W-1:0] POOL_RELEASE = POOL / 4;
  localparam CREDIT_W = 3;
  localparam [CREDIT_W-1:0] CREDITS = SLM_CREDITS[CREDIT_W-1:0];
  localparam GLB_CREDIT_W = 4;
  localparam [GLB_CREDIT_W-1:0] GLB_LIMIT = GLB_CREDITS[GLB_CREDIT_W-1:0];

  integer c;
  integer d;
  integer p;

  // Register the retirements, which come late in their cycle, without the
  // partial writes
  reg [DONE_PORTS-1:0] done_valid_reg;
  reg [DONE_PORTS*CTX_W-1:0] done_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      done_valid_reg <= {DONE_PORTS{1'b0}};
    end else begin
      done_valid_reg <= done_valid & ~done_part;
    end
    done_ctx_reg <= done_ctx;
  end

  // Find the context and destination of the grant
  wire [CTX_W-1:0] grant_ctx = warp_ctx[grant_slot*CTX_W+:CTX_W];
  wire [1:0] grant_kind = head_kind[grant_slot*2+:2];

  // Count the instructions in flight and find the waiting and active contexts
  reg [COUNT_W-1:0] count_reg[0:CTXS-1];
  reg [COUNT_W-1:0] count_next[0:CTXS-1];
  reg [TOTAL_W-1:0] total_next;
  reg [CTXS-1:0] waiting_next;
  reg [CTXS-1:0] active_next;
  reg [CTXS-1:0] grant_hit;
  reg [2:0] done_count;

  always @* begin
    total_next = {TOTAL_W{1'b0}};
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
      total_next = total_next + {{TOTAL_W - COUNT_W{1'b0}}, count_next[c]};
      waiting_next[c] = 1'b0;
      for (p = 0; p < WARPS; p = p + 1) begin
        if (req[p] && warp_ctx[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          waiting_next[c] = 1'b1;
        end
      end
      active_next[c] = waiting_next[c] || (count_next[c] != {COUNT_W{1'b0}});
    end
  end

  // Register the weights, a weight of 0 taken as 1, and sum those of the active contexts
  reg [CTXS*WEIGHT_W-1:0] weight_reg;
  reg [CTXS-1:0] active_reg;
  reg [WEIGHTS_W-1:0] weights_active;

  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      weight_reg[WEIGHT_W*c+:WEIGHT_W] <= (cfg_weight[8*c+:WEIGHT_W] == {WEIGHT_W{1'b0}}) ?
          {{WEIGHT_W - 1{1'b0}}, 1'b1} : cfg_weight[8*c+:WEIGHT_W];
    end
  end

  always @* begin
    weights_active = {WEIGHTS_W{1'b0}};
    for (c = 0; c < CTXS; c = c + 1) begin
      if (active_reg[c]) begin
        weights_active = weights_active +
            {{WEIGHTS_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*c+:WEIGHT_W]};
      end
    end
  end

  // Take part in the comparison from half the context's quota of the pool in
  // flight until it falls below a quarter, so that a light context never
  // holds a busy one
  reg [PRODUCT_W-1:0] product;
  reg [PRODUCT_W-1:0] quarter_quota;
  reg [CTXS-1:0] part_reg;
  reg [CTXS-1:0] part_next;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      product = {{WEIGHTS_W + 1{1'b0}}, count_next[c]} * {{COUNT_W + 1{1'b0}}, weights_active};
      quarter_quota = {{PRODUCT_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*c+:WEIGHT_W]} * (POOL / 4);
      part_next[c] = active_next[c] &&
          ((product >= {quarter_quota[PRODUCT_W-2:0], 1'b0}) ||
           (part_reg[c] && product >= quarter_quota));
    end
  end

  // Count the grants of each context under contention. Take a round off
  // every count once each context taking part has had one, and stop at 0, so
  // that a context cannot save up credit while it is light or idle. Clear
  // the counts while no context takes part or there is no contention.
  reg contended_reg;
  reg [CTXS-1:0] share_hold;
  reg [SERVED_W-1:0] served_reg[0:CTXS-1];
  reg [SERVED_W-1:0] served_next[0:CTXS-1];
  reg [SERVED_W-1:0] round[0:CTXS-1];
  reg round_done;

  always @* begin
    round_done = |part_reg;
    for (c = 0; c < CTXS; c = c + 1) begin
      round[c] = {{SERVED_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*c+:WEIGHT_W]} << ROUND_SHIFT;
      if (part_reg[c] && served_reg[c] < round[c]) begin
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
      if (!contended_reg || !(|part_reg)) begin
        served_next[c] = {SERVED_W{1'b0}};
      end
    end
  end

  // Weigh the counts, registered to keep the multipliers out of the hold path
  reg [LEAD_W-1:0] weighed_reg[0:CTXS*CTXS-1];
  reg [LEAD_W-1:0] margin_reg [0:CTXS*CTXS-1];

  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      for (d = 0; d < CTXS; d = d + 1) begin
        weighed_reg[c*CTXS+d] <= {{WEIGHT_W{1'b0}}, served_reg[c]} *
            {{LEAD_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*d+:WEIGHT_W]};
        margin_reg[c*CTXS+d] <=
            ({{LEAD_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*c+:WEIGHT_W]} << LEAD_SHIFT) *
            {{LEAD_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*d+:WEIGHT_W]};
      end
    end
  end

  // Hold, under contention, a context that leads a context taking part by
  // the lead per unit of weight
  reg [CTXS-1:0] hold_next;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      hold_next[c] = 1'b0;
      for (d = 0; d < CTXS; d = d + 1) begin
        if (d != c && contended_reg && part_reg[d] &&
            weighed_reg[c*CTXS+d] >= weighed_reg[d*CTXS+c] + margin_reg[c*CTXS+d]) begin
          hold_next[c] = 1'b1;
        end
      end
    end
  end

  // Apply the rule from the cycle in which the instructions in flight fill
  // the pool until they fall below a quarter of it
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        count_reg[c]  <= {COUNT_W{1'b0}};
        served_reg[c] <= {SERVED_W{1'b0}};
      end
      active_reg <= {CTXS{1'b0}};
      part_reg <= {CTXS{1'b0}};
      contended_reg <= 1'b0;
      share_hold <= {CTXS{1'b0}};
    end else begin
      for (c = 0; c < CTXS; c = c + 1) begin
        count_reg[c]  <= count_next[c];
        served_reg[c] <= served_next[c];
      end
      active_reg <= active_next;
      part_reg   <= part_next;
      if (total_next >= POOL_FULL) begin
        contended_reg <= 1'b1;
      end else if (total_next < POOL_RELEASE) begin
        contended_reg <= 1'b0;
      end
      share_hold <= hold_next;
    end
  end

  // Note the destination of each granted instruction until it leaves issue,
  // the address unit or the message unit's input
  reg [1:0] kind_reg[0:WARPS-1];

  always @(posedge clk) begin
    if (grant_valid) begin
      kind_reg[grant_slot] <= grant_kind;
    end
  end

  wire grant_glb = grant_valid && (grant_kind == KIND_GLB);
  wire grant_slm = grant_valid && (grant_kind == KIND_SLM);
  wire grant_sample = grant_valid && (grant_kind == KIND_SAMPLE);
  wire grant_rt = grant_valid && (grant_kind == KIND_RT);
  wire [1:0] issue_drop_kind = kind_reg[issue_drop_slot];
  wire [1:0] agu_drop_kind = kind_reg[agu_drop_slot];
  wire [1:0] msg_take_kind = kind_reg[msg_take_slot];

  // Count the SLM credits in use, from grant until the instruction leaves the
  // SLM's instruction stage, faults in the address unit or retires at issue
  reg [CREDIT_W-1:0] slm_used_reg;
  reg [CREDIT_W-1:0] slm_used_next;
  reg slm_full_reg;
  reg slm_almost_reg;

  always @* begin
    slm_used_next = slm_used_reg + {{CREDIT_W - 1{1'b0}}, grant_slm} -
        {{CREDIT_W - 1{1'b0}}, issue_drop_valid && (issue_drop_kind == KIND_SLM)} -
        {{CREDIT_W - 1{1'b0}}, agu_drop_valid && (agu_drop_kind == KIND_SLM)} -
        {{CREDIT_W - 1{1'b0}}, slm_leave};
  end

  // Count the global credits in use, from grant until the instruction leaves
  // the address unit's global queue, faults there or retires at issue
  reg [GLB_CREDIT_W-1:0] glb_used_reg;
  reg [GLB_CREDIT_W-1:0] glb_used_next;
  reg glb_full_reg;
  reg glb_almost_reg;

  always @* begin
    glb_used_next = glb_used_reg + {{GLB_CREDIT_W - 1{1'b0}}, grant_glb} -
        {{GLB_CREDIT_W - 1{1'b0}}, issue_drop_valid && (issue_drop_kind == KIND_GLB)} -
        {{GLB_CREDIT_W - 1{1'b0}}, agu_drop_valid && (agu_drop_kind == KIND_GLB)} -
        {{GLB_CREDIT_W - 1{1'b0}}, glb_leave};
  end

  // Mark a message in flight from grant until the message unit takes it
  reg sample_busy_reg;
  reg rt_busy_reg;
  wire sample_done = (msg_take_valid && (msg_take_kind == KIND_SAMPLE)) ||
      (issue_drop_valid && (issue_drop_kind == KIND_SAMPLE));
  wire rt_done = (msg_take_valid && (msg_take_kind == KIND_RT)) ||
      (issue_drop_valid && (issue_drop_kind == KIND_RT));

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      slm_used_reg <= {CREDIT_W{1'b0}};
      slm_full_reg <= 1'b0;
      glb_used_reg <= {GLB_CREDIT_W{1'b0}};
      glb_full_reg <= 1'b0;
      glb_almost_reg <= 1'b0;
      slm_almost_reg <= 1'b0;
      sample_busy_reg <= 1'b0;
      rt_busy_reg <= 1'b0;
    end else begin
      slm_used_reg <= slm_used_next;
      glb_used_reg <= glb_used_next;
      glb_full_reg <= (glb_used_next >= GLB_LIMIT);
      glb_almost_reg <= (glb_used_next + {{GLB_CREDIT_W - 1{1'b0}}, 1'b1} >= GLB_LIMIT);
      slm_full_reg <= (slm_used_next >= CREDITS);
      slm_almost_reg <= (slm_used_next + {{CREDIT_W - 1{1'b0}}, 1'b1} >= CREDITS);
      sample_busy_reg <= grant_sample || (sample_busy_reg && !sample_done);
      rt_busy_reg <= grant_rt || (rt_busy_reg && !rt_done);
    end
  end

  // Hold an instruction whose destination has no room for it
  wire glb_short = glb_full_reg || (grant_glb && glb_almost_reg);
  wire slm_short = slm_full_reg || (grant_slm && slm_almost_reg);
  wire sample_short = !sample_room || sample_busy_reg || grant_sample;
  wire rt_short = !rt_room || rt_busy_reg || grant_rt;

  genvar w;
  generate
    for (w = 0; w < WARPS; w = w + 1) begin : g_hold
      wire [1:0] kind = head_kind[w*2+:2];
      wire dest_hold = ((kind == KIND_GLB) && glb_short) || ((kind == KIND_SLM) && slm_short) ||
          ((kind == KIND_SAMPLE) && sample_short) || ((kind == KIND_RT) && rt_short);
      assign warp_hold[w] = share_hold[warp_ctx[w*CTX_W+:CTX_W]] || dest_hold;
    end
  endgenerate

endmodule
