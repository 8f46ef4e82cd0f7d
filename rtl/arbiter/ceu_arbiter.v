// Warp arbiter for one issue port

`include "ceu_defs.vh"

module ceu_arbiter #(
    parameter WARPS = `CEU_WARPS,
    parameter SLOT_W = `CEU_SLOT_W,
    parameter CTXS = `CEU_CONTEXTS,
    parameter CTX_W = `CEU_CTX_W,
    parameter QUANTUM_UNIT = 16,
    parameter DEFICIT_W = 16
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [      WARPS-1:0] req,
    input  wire [WARPS*CTX_W-1:0] warp_ctx,
    input  wire [     CTXS*8-1:0] cfg_weight,
    input  wire [       CTXS-1:0] ctx_live,
    input  wire                   port_ready,
    output reg                    grant_valid,
    output reg  [     SLOT_W-1:0] grant_slot,
    input  wire                   charge_valid,
    input  wire [            4:0] charge_cycles
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam signed [DEFICIT_W-1:0] ONE = 1;
  localparam signed [DEFICIT_W-1:0] ZERO = 0;

  integer                      c;
  integer                      i;
  integer                      j;
  integer                      k;

  // Deficit round robin state
  reg signed [  DEFICIT_W-1:0] deficit_reg    [0:CTXS-1];
  reg signed [  DEFICIT_W-1:0] deficit_next   [0:CTXS-1];
  reg        [      CTX_W-1:0] current_reg;
  reg        [      CTX_W-1:0] current_next;
  reg        [      CTX_W-1:0] mover_reg;
  reg        [      CTX_W-1:0] mover_next;
  reg        [      CTX_W-1:0] grant_ctx_reg;
  reg        [      CTX_W-1:0] charge_ctx_reg;

  // Age order, older_reg[i*WARPS+j] set when warp i was granted before warp j
  reg        [WARPS*WARPS-1:0] older_reg;
  reg        [WARPS*WARPS-1:0] older_next;

  // Drop the warp granted in this cycle, whose request is still registered
  // in the scoreboard, with the one-hot of the decision that granted it
  reg        [      WARPS-1:0] granted_reg;
  wire       [      WARPS-1:0] open_req;

  assign open_req = req & ~granted_reg;

  // Group the requests by context
  reg        [     CTXS-1:0] ctx_req;
  reg        [    WARPS-1:0] in_ctx  [0:CTXS-1];
  reg signed [DEFICIT_W-1:0] quantum [0:CTXS-1];
  reg        [          7:0] weight;

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      for (i = 0; i < WARPS; i = i + 1) begin
        in_ctx[c][i] = open_req[i] && (warp_ctx[i*CTX_W+:CTX_W] == c[CTX_W-1:0]);
      end
      ctx_req[c] = |in_ctx[c];
      weight = (cfg_weight[8*c+:8] == 8'd0) ? 8'd1 : cfg_weight[8*c+:8];
      quantum[c] = $signed({{DEFICIT_W - 8{1'b0}}, weight}) * QUANTUM_UNIT;
    end
  end

  // Pick the least recently granted requester of each context
  reg [ WARPS-1:0] pick_onehot[0:CTXS-1];
  reg [SLOT_W-1:0] pick_slot  [0:CTXS-1];

  always @* begin
    for (c = 0; c < CTXS; c = c + 1) begin
      pick_slot[c] = {SLOT_W{1'b0}};
      for (i = 0; i < WARPS; i = i + 1) begin
        pick_onehot[c][i] = in_ctx[c][i];
        for (j = 0; j < WARPS; j = j + 1) begin
          if (j != i && in_ctx[c][j] && !older_reg[i*WARPS+j]) begin
            pick_onehot[c][i] = 1'b0;
          end
        end
        if (pick_onehot[c][i]) begin
          pick_slot[c] = i[SLOT_W-1:0];
        end
      end
    end
  end

  // Stay on the served context, resume one that kept a positive deficit, or
  // move to the next requesting context in round-robin order and add its
  // quantum. The move order has its own pointer, so resumes cannot make the
  // rounds skip a context.
  reg [CTX_W-1:0] resume_ctx;
  reg resume_found;
  reg [CTX_W-1:0] next_ctx;
  reg next_found;
  reg [CTX_W-1:0] probe;
  reg stay;
  reg resume;
  reg move;
  reg decide;
  reg [CTX_W-1:0] chosen;
  reg signed [DEFICIT_W-1:0] arrival;

  always @* begin
    resume_ctx = current_reg;
    resume_found = 1'b0;
    next_ctx = mover_reg;
    next_found = 1'b0;
    for (k = CTXS; k >= 1; k = k - 1) begin
      probe = current_reg + k[CTX_W-1:0];
      if (ctx_req[probe] && deficit_reg[probe] > ZERO) begin
        resume_ctx   = probe;
        resume_found = 1'b1;
      end
      probe = mover_reg + k[CTX_W-1:0];
      if (ctx_req[probe]) begin
        next_ctx   = probe;
        next_found = 1'b1;
      end
    end

    stay = port_ready && ctx_req[current_reg] && deficit_reg[current_reg] > ZERO;
    resume = port_ready && !stay && resume_found;
    move = port_ready && !stay && !resume_found && next_found;
    arrival = deficit_reg[next_ctx] + quantum[next_ctx];
    decide = stay || resume || (move && arrival > ZERO);
    chosen = stay ? current_reg : (resume ? resume_ctx : next_ctx);
    current_next = chosen;
    if (!port_ready || !(stay || resume || move)) begin
      current_next = current_reg;
    end
    mover_next = move ? next_ctx : mover_reg;
  end

  // Update the deficits
  // Each grant is charged one cycle when it is made and the rest when the
  // issue stage reports its cycles, two cycles later. A grant costs at least
  // one cycle, so that a run of empty instructions cannot hold the port.
  reg signed [DEFICIT_W-1:0] correction;
  reg signed [DEFICIT_W-1:0] level;

  always @* begin
    correction = (charge_cycles == 5'd0) ? ZERO :
        $signed({{DEFICIT_W - 5{1'b0}}, charge_cycles}) - ONE;
    for (c = 0; c < CTXS; c = c + 1) begin
      level = deficit_reg[c];
      if (charge_valid && charge_ctx_reg == c[CTX_W-1:0]) begin
        level = level - correction;
      end
      if (move && next_ctx == c[CTX_W-1:0]) begin
        level = level + quantum[c];
      end
      if (decide && chosen == c[CTX_W-1:0]) begin
        level = level - ONE;
      end
      if (!ctx_req[c]) begin
        if (!ctx_live[c]) begin
          level = ZERO;
        end else if (level > quantum[c]) begin
          level = quantum[c];
        end
      end
      deficit_next[c] = level;
    end
  end

  // Age the granted warp
  always @* begin
    older_next = older_reg;
    if (decide) begin
      for (i = 0; i < WARPS; i = i + 1) begin
        if (i[SLOT_W-1:0] != pick_slot[chosen]) begin
          older_next[{{32-SLOT_W{1'b0}}, pick_slot[chosen]}*WARPS+i] = 1'b0;
          older_next[i*WARPS+{{32-SLOT_W{1'b0}}, pick_slot[chosen]}] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        deficit_reg[c] <= ZERO;
      end
      current_reg <= {CTX_W{1'b0}};
      mover_reg   <= {CTX_W{1'b0}} - 1'b1;
      for (i = 0; i < WARPS; i = i + 1) begin
        for (j = 0; j < WARPS; j = j + 1) begin
          older_reg[i*WARPS+j] <= (i < j);
        end
      end
      grant_valid <= 1'b0;
      granted_reg <= {WARPS{1'b0}};
    end else begin
      for (c = 0; c < CTXS; c = c + 1) begin
        deficit_reg[c] <= deficit_next[c];
      end
      current_reg <= current_next;
      mover_reg   <= mover_next;
      older_reg   <= older_next;
      grant_valid <= decide;
      granted_reg <= decide ? pick_onehot[chosen] : {WARPS{1'b0}};
    end
  end

  always @(posedge clk) begin
    grant_slot <= pick_slot[chosen];
    grant_ctx_reg <= chosen;
    charge_ctx_reg <= grant_ctx_reg;
  end

endmodule
