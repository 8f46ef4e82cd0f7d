// SLM window check

`include "ceu_defs.vh"

module ceu_ctrl_window (
    input  wire [`CEU_CONTEXTS*17-1:0] slm_base,
    input  wire [`CEU_CONTEXTS*17-1:0] slm_limit,
    input  wire [                31:0] value,
    output wire                        value_ok,
    output wire [   `CEU_CONTEXTS-1:0] base_ok,
    output wire [   `CEU_CONTEXTS-1:0] limit_ok
);

  localparam CTXS = `CEU_CONTEXTS;
  localparam SLM_W = 17;
  localparam [31:0] SLM_MAX = `CEU_SLM_BYTES;

  genvar ctx;
  genvar other;

  // Compare the value with every window
  wire [CTXS-1:0] value_below_limit;
  wire [CTXS-1:0] value_above_base;
  wire [CTXS-1:0] window_set;

  assign value_ok = (value <= SLM_MAX) && (value[6:0] == 7'd0);

  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_window
      wire [SLM_W-1:0] base = slm_base[ctx*SLM_W+:SLM_W];
      wire [SLM_W-1:0] limit = slm_limit[ctx*SLM_W+:SLM_W];

      assign value_below_limit[ctx] = value[SLM_W-1:0] < limit;
      assign value_above_base[ctx] = base < value[SLM_W-1:0];
      assign window_set[ctx] = base < limit;
    end

    // Judge a new base or limit of each context against the others
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_clash
      wire [CTXS-1:0] base_clash;
      wire [CTXS-1:0] limit_clash;

      for (other = 0; other < CTXS; other = other + 1) begin : g_other
        if (other == ctx) begin : g_self
          assign base_clash[other]  = 1'b0;
          assign limit_clash[other] = 1'b0;
        end else begin : g_pair
          wire [SLM_W-1:0] own_base = slm_base[ctx*SLM_W+:SLM_W];
          wire [SLM_W-1:0] own_limit = slm_limit[ctx*SLM_W+:SLM_W];
          wire [SLM_W-1:0] other_base = slm_base[other*SLM_W+:SLM_W];
          wire [SLM_W-1:0] other_limit = slm_limit[other*SLM_W+:SLM_W];

          // New base against the own limit, or the own base against a new limit
          assign base_clash[other] = value_below_limit[ctx] && window_set[other] &&
              value_below_limit[other] && (other_base < own_limit);
          assign limit_clash[other] = value_above_base[ctx] && window_set[other] &&
              (own_base < other_limit) && value_above_base[other];
        end
      end

      assign base_ok[ctx]  = base_clash == {CTXS{1'b0}};
      assign limit_ok[ctx] = limit_clash == {CTXS{1'b0}};
    end
  endgenerate

endmodule
