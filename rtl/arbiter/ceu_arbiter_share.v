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
    parameter GLB_CREDITS = 8,
    parameter INSTR_W = `CEU_INSTR_W
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [           WARPS-1:0] req,
    input  wire [     WARPS*CTX_W-1:0] warp_ctx,
    // Only the operation and space fields of the heads are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   WARPS*INSTR_W-1:0] head_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          CTXS*8-1:0] cfg_weight,
    input  wire                        grant_valid,
    input  wire [          SLOT_W-1:0] grant_slot,
    input  wire [            CTXS-1:0] grant_ctx_onehot,
    input  wire [           WARPS-1:0] grant_onehot,
    input  wire [                 1:0] grant_kind,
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
    input  wire [           WARPS-1:0] sample_full,
    output wire [           WARPS-1:0] warp_hold,
    output wire [           WARPS-1:0] serial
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

  // Register the retirements, which come late in their cycle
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

  // Find the destination of each head: global, SLM, sampler or render target
  reg [WARPS*2-1:0] head_kind;
  reg [7:0] opcode;

  always @* begin
    for (p = 0; p < WARPS; p = p + 1) begin
      opcode = head_instr[p*INSTR_W+:8];
      if ((opcode == `CEU_OP_LD || opcode == `CEU_OP_ST || opcode == `CEU_OP_ATOM) &&
          head_instr[p*INSTR_W+`CEU_I_SPACE]) begin
        head_kind[p*2+:2] = KIND_SLM;
      end else if (opcode == `CEU_OP_SAMPLE) begin
        head_kind[p*2+:2] = KIND_SAMPLE;
      end else if (opcode == `CEU_OP_RTWRITE) begin
        head_kind[p*2+:2] = KIND_RT;
      end else begin
        head_kind[p*2+:2] = KIND_GLB;
      end
    end
  end

  // Find the context and destination of the grant

  // Count the instructions in flight and find the waiting and active contexts
  reg [COUNT_W-1:0] count_reg[0:CTXS-1];
  reg [COUNT_W-1:0] count_settled[0:CTXS-1];
  reg [COUNT_W-1:0] count_next[0:CTXS-1];
  reg [TOTAL_W-1:0] total_settled;
  reg [CTXS-1:0] waiting_next;
  reg [CTXS-1:0] active_next;
  reg [CTXS-1:0] grant_hit;
  reg [2:0] done_count;

  always @* begin
    total_settled = {TOTAL_W{1'b0}};
    for (c = 0; c < CTXS; c = c + 1) begin
      grant_hit[c] = grant_ctx_onehot[c];
      done_count   = 3'd0;
      for (p = 0; p < DONE_PORTS; p = p + 1) begin
        if (done_valid_reg[p] && done_ctx_reg[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          done_count = done_count + 3'd1;
        end
      end
      count_settled[c] = count_reg[c] - {{COUNT_W - 3{1'b0}}, done_count};
      count_next[c] = count_settled[c] + {{COUNT_W - 1{1'b0}}, grant_hit[c]};
      total_settled = total_settled + {{TOTAL_W - COUNT_W{1'b0}}, count_settled[c]};
      waiting_next[c] = 1'b0;
      for (p = 0; p < WARPS; p = p + 1) begin
        if (req[p] && !grant_onehot[p] && warp_ctx[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          waiting_next[c] = 1'b1;
        end
      end
      active_next[c] = waiting_next[c] || (count_settled[c] != {COUNT_W{1'b0}}) || grant_hit[c];
    end
  end

  // Find the contention of the next cycle, a grant adding one to the total
  wire full_settled = total_settled >= POOL_FULL;
  wire full_granted = total_settled + {{TOTAL_W - 1{1'b0}}, 1'b1} >= POOL_FULL;
  wire low_settled = total_settled < POOL_RELEASE;
  wire low_granted = total_settled + {{TOTAL_W - 1{1'b0}}, 1'b1} < POOL_RELEASE;
  wire pool_full = grant_valid ? full_granted : full_settled;
  wire pool_low = grant_valid ? low_granted : low_settled;

  // Register the weights, a weight of 0 taken as 1, and the sum of those of
  // the active contexts, formed a cycle ahead from the next active contexts
  localparam SETS = 1 << CTXS;

  reg [CTXS*WEIGHT_W-1:0] weight_fixed;
  reg [CTXS*WEIGHT_W-1:0] weight_reg;
  reg [WEIGHTS_W-1:0] weights_active_reg;
  wire [WEIGHTS_W-1:0] weights_active_next;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      weight_fixed[WEIGHT_W*c+:WEIGHT_W] = (cfg_weight[8*c+:WEIGHT_W] == {WEIGHT_W{1'b0}}) ?
          {{WEIGHT_W - 1{1'b0}}, 1'b1} : cfg_weight[8*c+:WEIGHT_W];
    end
  end

  always @(posedge clk) begin
    weight_reg <= weight_fixed;
  end

  // Keep the weight sum of every set of contexts in a table loaded with the
  // weights, because the active contexts come late. They only select an
  // entry, so the adders stay off the grant path.
  reg [WEIGHTS_W-1:0] weight_sum_reg[0:SETS-1];
  reg [WEIGHTS_W-1:0] weight_sum_next[0:SETS-1];
  integer set_index;

  always @* begin
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
      weight_sum_next[set_index] = {WEIGHTS_W{1'b0}};
      for (c = 0; c < CTXS; c = c + 1) begin
        if (set_index[c]) begin
          weight_sum_next[set_index] = weight_sum_next[set_index] +
              {{WEIGHTS_W - WEIGHT_W{1'b0}}, weight_fixed[WEIGHT_W*c+:WEIGHT_W]};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
      weight_sum_reg[set_index] <= weight_sum_next[set_index];
    end
  end

  assign weights_active_next = weight_sum_reg[active_next];

  // Take part in the comparison from half the context's quota of the pool in
  // flight until it falls below a quarter, so that a light context never
  // holds a busy one. The count is settled with the retirements first. A
  // grant adds the active weights to the product, so it is compared against
  // thresholds lowered by them, and the grant, which comes late, only
  // selects between the two results.
  reg [PRODUCT_W-1:0] product;
  reg [PRODUCT_W-1:0] weights_wide;
  reg [PRODUCT_W-1:0] quarter_quota;
  reg [PRODUCT_W-1:0] half_quota;
  reg [PRODUCT_W-1:0] quarter_granted;
  reg [PRODUCT_W-1:0] half_granted;
  reg [CTXS-1:0] part_reg;
  reg [CTXS-1:0] part_next;
  reg [CTXS-1:0] part_settled;
  reg [CTXS-1:0] part_granted;

  always @* begin
    weights_wide = {{COUNT_W + 1{1'b0}}, weights_active_reg};
    for (c = 0; c < CTXS; c = c + 1) begin
      product = {{WEIGHTS_W + 1{1'b0}}, count_settled[c]} * weights_wide;
      quarter_quota = {{PRODUCT_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*c+:WEIGHT_W]} * (POOL / 4);
      half_quota = {quarter_quota[PRODUCT_W-2:0], 1'b0};
      quarter_granted = (weights_wide >= quarter_quota) ? {PRODUCT_W{1'b0}} :
          quarter_quota - weights_wide;
      half_granted = (weights_wide >= half_quota) ? {PRODUCT_W{1'b0}} : half_quota - weights_wide;
      part_settled[c] = (product >= half_quota) || (part_reg[c] && product >= quarter_quota);
      part_granted[c] = (product >= half_granted) || (part_reg[c] && product >= quarter_granted);
      part_next[c] = active_next[c] &&
          ((grant_hit[c] && part_granted[c]) || (!grant_hit[c] && part_settled[c]));
    end
  end

  // Leave out of the lead a grant decided while the share rule held its
  // context. The rule holds only global heads, so such a grant is an SLM or
  // message instruction, and it must not keep the context's global heads
  // held. The hold register stands in for the grant's kind, which comes
  // too late for the weighed counts.
  reg [CTXS-1:0] share_hold_reg;
  reg [CTXS-1:0] held_decision_reg;
  wire [CTXS-1:0] counted = grant_ctx_onehot & ~held_decision_reg;

  // Count the grants of each context under contention. Take a round off
  // every count once each context taking part has had one, and stop at 0, so
  // that a context cannot save up credit while it is light or idle. Clear
  // the counts while no context takes part or there is no contention, and
  // in the cycle in which a weight changes.
  reg contended_reg;
  reg [SERVED_W-1:0] served_reg[0:CTXS-1];
  reg [SERVED_W-1:0] served_next[0:CTXS-1];
  reg [SERVED_W-1:0] served_base[0:CTXS-1];
  reg [SERVED_W-1:0] round[0:CTXS-1];
  reg [CTXS-1:0] round_taken;
  reg round_done;
  reg [CTXS*WEIGHT_W-1:0] weight_seen_reg;
  wire counts_clear = !contended_reg || !(|part_reg) || (weight_reg != weight_seen_reg);

  always @* begin
    round_done = |part_reg;
    for (c = 0; c < CTXS; c = c + 1) begin
      round[c] = {{SERVED_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*c+:WEIGHT_W]} << ROUND_SHIFT;
      if (part_reg[c] && served_reg[c] < round[c]) begin
        round_done = 1'b0;
      end
    end
    for (c = 0; c < CTXS; c = c + 1) begin
      round_taken[c] = round_done && (served_reg[c] > round[c]);
      served_base[c] = served_reg[c];
      if (round_done) begin
        served_base[c] = round_taken[c] ? served_reg[c] - round[c] : {SERVED_W{1'b0}};
      end
      served_next[c] = served_base[c];
      if (counted[c]) begin
        served_next[c] = served_base[c] + {{SERVED_W - 1{1'b0}}, 1'b1};
      end
      if (counts_clear) begin
        served_next[c] = {SERVED_W{1'b0}};
      end
    end
  end

  // Weigh the counts. Each product served[c] * weight[d] is kept in a
  // register and follows its count by additions, because a multiplier fed
  // by the weight registers, which drive about 80 loads, missed the period
  // in the synthesis of the tops. A weight change clears the counts, which
  // keeps every product exact. The round's product comes from a register a
  // cycle behind the weights, and the clear covers that cycle.
  reg [LEAD_W-1:0] product_reg[0:CTXS*CTXS-1];
  reg [LEAD_W-1:0] product_next[0:CTXS*CTXS-1];
  reg [LEAD_W-1:0] round_weighed_reg[0:CTXS*CTXS-1];
  reg [LEAD_W-1:0] weighed_reg[0:CTXS*CTXS-1];
  reg [LEAD_W-1:0] margin_reg [0:CTXS*CTXS-1];
  reg [LEAD_W-1:0] weight_wide;
  reg [LEAD_W-1:0] kept_granted;
  reg [LEAD_W-1:0] taken_only;
  reg [LEAD_W-1:0] taken_granted;
  reg [SERVED_W-1:0] served_taken;
  reg kept_wraps;
  reg taken_wraps;

  // Form every outcome from registers and pick one late, because the round
  // decision and the grant arrive late
  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      served_taken = served_reg[c] - round[c];
      kept_wraps = &served_reg[c];
      taken_wraps = &served_taken;
      for (d = 0; d < CTXS; d = d + 1) begin
        weight_wide = {{LEAD_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*d+:WEIGHT_W]};
        kept_granted = product_reg[c*CTXS+d] + weight_wide;
        taken_only = product_reg[c*CTXS+d] - round_weighed_reg[c*CTXS+d];
        taken_granted = product_reg[c*CTXS+d] - round_weighed_reg[c*CTXS+d] + weight_wide;

        // Wrap with the count at its top value
        if (counts_clear) begin
          product_next[c*CTXS+d] = {LEAD_W{1'b0}};
        end else if (!round_done) begin
          product_next[c*CTXS+d] = !counted[c] ? product_reg[c*CTXS+d] :
              kept_wraps ? {LEAD_W{1'b0}} : kept_granted;
        end else if (round_taken[c]) begin
          product_next[c*CTXS+d] = !counted[c] ? taken_only :
              taken_wraps ? {LEAD_W{1'b0}} : taken_granted;
        end else begin
          product_next[c*CTXS+d] = counted[c] ? weight_wide : {LEAD_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      weight_seen_reg <= {CTXS * WEIGHT_W{1'b0}};
      for (c = 0; c < CTXS * CTXS; c = c + 1) begin
        product_reg[c] <= {LEAD_W{1'b0}};
      end
    end else begin
      weight_seen_reg <= weight_reg;
      for (c = 0; c < CTXS * CTXS; c = c + 1) begin
        product_reg[c] <= product_next[c];
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < CTXS; c = c + 1) begin
      for (d = 0; d < CTXS; d = d + 1) begin
        weighed_reg[c*CTXS+d] <= product_reg[c*CTXS+d];
        round_weighed_reg[c*CTXS+d] <= {{WEIGHT_W{1'b0}}, round[c]} *
            {{LEAD_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*d+:WEIGHT_W]};
        margin_reg[c*CTXS+d] <=
            ({{LEAD_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*c+:WEIGHT_W]} << LEAD_SHIFT) *
            {{LEAD_W - WEIGHT_W{1'b0}}, weight_reg[WEIGHT_W*d+:WEIGHT_W]};
      end
    end
  end

  // Hold, under contention, the global heads of a context that leads a
  // context taking part by the lead per unit of weight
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
      weights_active_reg <= {WEIGHTS_W{1'b0}};
      part_reg <= {CTXS{1'b0}};
      contended_reg <= 1'b0;
      share_hold_reg <= {CTXS{1'b0}};
      held_decision_reg <= {CTXS{1'b0}};
    end else begin
      share_hold_reg <= hold_next;
      held_decision_reg <= share_hold_reg;
      for (c = 0; c < CTXS; c = c + 1) begin
        count_reg[c]  <= count_next[c];
        served_reg[c] <= served_next[c];
      end
      weights_active_reg <= weights_active_next;
      part_reg <= part_next;
      if (pool_full) begin
        contended_reg <= 1'b1;
      end else if (pool_low) begin
        contended_reg <= 1'b0;
      end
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
  // SLM's instruction stage, faults in the address unit or retires at issue.
  // The count is settled with the returns first, and the grant only selects
  // between the compares.
  reg [CREDIT_W-1:0] slm_used_reg;
  reg [CREDIT_W-1:0] slm_settled;
  reg [CREDIT_W-1:0] slm_used_next;

  always @* begin
    slm_settled = slm_used_reg -
        {{CREDIT_W - 1{1'b0}}, issue_drop_valid && (issue_drop_kind == KIND_SLM)} -
        {{CREDIT_W - 1{1'b0}}, agu_drop_valid && (agu_drop_kind == KIND_SLM)} -
        {{CREDIT_W - 1{1'b0}}, slm_leave};
    slm_used_next = slm_settled + {{CREDIT_W - 1{1'b0}}, grant_slm};
  end

  wire slm_settled_full = slm_settled >= CREDITS;
  wire slm_settled_almost = slm_settled + {{CREDIT_W - 1{1'b0}}, 1'b1} >= CREDITS;
  wire slm_settled_tight = slm_settled + {{CREDIT_W - 2{1'b0}}, 2'd2} >= CREDITS;

  // Count the global credits in use, from grant until the instruction leaves
  // the address unit's global queue, faults there or retires at issue
  reg [GLB_CREDIT_W-1:0] glb_used_reg;
  reg [GLB_CREDIT_W-1:0] glb_settled;
  reg [GLB_CREDIT_W-1:0] glb_used_next;

  always @* begin
    glb_settled = glb_used_reg -
        {{GLB_CREDIT_W - 1{1'b0}}, issue_drop_valid && (issue_drop_kind == KIND_GLB)} -
        {{GLB_CREDIT_W - 1{1'b0}}, agu_drop_valid && (agu_drop_kind == KIND_GLB)} -
        {{GLB_CREDIT_W - 1{1'b0}}, glb_leave};
    glb_used_next = glb_settled + {{GLB_CREDIT_W - 1{1'b0}}, grant_glb};
  end

  wire glb_settled_full = glb_settled >= GLB_LIMIT;
  wire glb_settled_almost = glb_settled + {{GLB_CREDIT_W - 1{1'b0}}, 1'b1} >= GLB_LIMIT;
  wire glb_settled_tight = glb_settled + {{GLB_CREDIT_W - 2{1'b0}}, 2'd2} >= GLB_LIMIT;

  // Mark a message in flight from grant until the message unit takes it
  reg sample_busy_reg;
  reg rt_busy_reg;
  wire sample_done = (msg_take_valid && (msg_take_kind == KIND_SAMPLE)) ||
      (issue_drop_valid && (issue_drop_kind == KIND_SAMPLE));
  wire rt_done = (msg_take_valid && (msg_take_kind == KIND_RT)) ||
      (issue_drop_valid && (issue_drop_kind == KIND_RT));
  wire sample_busy_next = grant_sample || (sample_busy_reg && !sample_done);
  wire rt_busy_next = grant_rt || (rt_busy_reg && !rt_done);

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      slm_used_reg <= {CREDIT_W{1'b0}};
      glb_used_reg <= {GLB_CREDIT_W{1'b0}};
      sample_busy_reg <= 1'b0;
      rt_busy_reg <= 1'b0;
    end else begin
      slm_used_reg <= slm_used_next;
      glb_used_reg <= glb_used_next;
      sample_busy_reg <= sample_busy_next;
      rt_busy_reg <= rt_busy_next;
    end
  end

  // Hold, from the next cycle, an instruction whose destination has no room
  // for it. The grant of that cycle is not known yet, so the arbiter holds a
  // warp in the cycle after a grant of its kind while serial marks the kind
  // short by one.
  // The rooms and the sampler tags are taken a cycle late. Each falls only
  // when the message unit takes a message, which the busy flag covers until
  // the take is seen.
  wire slm_full_next = (grant_slm && slm_settled_almost) || (!grant_slm && slm_settled_full);
  wire slm_almost_next = (grant_slm && slm_settled_tight) || (!grant_slm && slm_settled_almost);
  wire glb_full_next = (grant_glb && glb_settled_almost) || (!grant_glb && glb_settled_full);
  wire glb_almost_next = (grant_glb && glb_settled_tight) || (!grant_glb && glb_settled_almost);
  wire sample_short_next = !sample_room || sample_busy_next;
  wire rt_short_next = !rt_room || rt_busy_next;
  reg [WARPS-1:0] warp_hold_reg;
  reg [WARPS-1:0] warp_hold_next;
  reg [WARPS-1:0] serial_reg;
  reg [WARPS-1:0] serial_next;
  reg [1:0] kind;

  always @* begin
    for (p = 0; p < WARPS; p = p + 1) begin
      kind = head_kind[p*2+:2];
      warp_hold_next[p] = ((kind == KIND_GLB) && hold_next[warp_ctx[p*CTX_W+:CTX_W]]) ||
          ((kind == KIND_GLB) && glb_full_next) || ((kind == KIND_SLM) && slm_full_next) ||
          ((kind == KIND_SAMPLE) && (sample_short_next || sample_full[p])) ||
          ((kind == KIND_RT) && rt_short_next);
      serial_next[p] = ((kind == KIND_GLB) && glb_almost_next) ||
          ((kind == KIND_SLM) && slm_almost_next) || (kind == KIND_SAMPLE) || (kind == KIND_RT);
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      warp_hold_reg <= {WARPS{1'b0}};
      serial_reg <= {WARPS{1'b0}};
    end else begin
      warp_hold_reg <= warp_hold_next;
      serial_reg <= serial_next;
    end
  end

  assign warp_hold = warp_hold_reg;
  assign serial = serial_reg;

endmodule
