// Coalescer checker

`include "ceu_defs.vh"

module ceu_lsu_coal_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [      `CEU_LI_W-1:0] in_bus,
    input logic [`CEU_CONTEXTS*2-1:0] ctx_state,
    input logic                       req_valid,
    input logic                       req_ready,
    input logic [      `CEU_LR_W-1:0] req_bus,
    input logic                       drop_valid,
    input logic                       drop_ready,
    input logic [      `CEU_LP_W-1:0] drop_bus
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int CHANNELS = `CEU_CHANNELS;
  localparam int ENTRIES = `CEU_ITAB_ENTRIES;

  // Instructions accepted and the channels of each not yet sent or dropped
  logic [`CEU_LI_W-1:0] words[ENTRIES];
  logic [CHANNELS-1:0] left[ENTRIES];
  logic [ENTRIES-1:0] open;
  logic [ENTRIES-1:0] dropped;
  int open_count;

  logic in_take;
  logic req_take;
  logic drop_take;
  assign in_take   = in_valid && in_ready;
  assign req_take  = req_valid && req_ready;
  assign drop_take = drop_valid && drop_ready;

  logic [`CEU_ITAB_W-1:0] req_itab;
  logic [`CEU_ITAB_W-1:0] drop_itab;
  logic [`CEU_ITAB_W-1:0] in_itab;
  logic [CHANNELS-1:0] req_mask;
  logic [CHANNELS-1:0] drop_mask;
  assign req_itab  = req_bus[`CEU_LR_ITAB];
  assign drop_itab = drop_bus[`CEU_LP_ITAB];
  assign in_itab   = in_bus[`CEU_LI_ITAB];
  assign req_mask  = req_bus[`CEU_LR_MASK];
  assign drop_mask = drop_bus[`CEU_LP_MASK];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      open_count <= 0;
    end else begin
      // A request and a drop piece of one instruction can leave in the same cycle
      for (int e = 0; e < ENTRIES; e++) begin
        logic [CHANNELS-1:0] done;
        done = '0;
        if (req_take && req_itab == e) done |= req_mask;
        if (drop_take && drop_itab == e) begin
          done |= drop_mask;
          dropped[e] <= 1'b1;
        end
        if (open[e] && done != '0) begin
          left[e] <= left[e] & ~done;
          if ((left[e] & ~done) == '0) open[e] <= 1'b0;
        end
      end
      if (in_take) begin
        words[in_itab] <= in_bus;
        left[in_itab] <= in_bus[`CEU_LI_EXEC];
        open[in_itab] <= 1'b1;
        dropped[in_itab] <= 1'b0;
      end
      open_count <= $countones(open);
    end
  end

  // Expected request from the rules for a line request
  // A request split before a drop of its instruction's other channels carries no LAST
  function automatic logic req_matches(logic [`CEU_LR_W-1:0] req, logic [`CEU_LI_W-1:0] word,
                                       logic [CHANNELS-1:0] channels_left, logic was_dropped);
    logic [`CEU_VEC_W-1:0] addrs;
    logic [`CEU_VEC_W-1:0] data0;
    logic [`CEU_VEC_W-1:0] data1;
    logic [`CEU_VEC_W-1:0] req_data0;
    logic [`CEU_VEC_W-1:0] req_data1;
    logic [16*6-1:0] offs;
    logic [CHANNELS-1:0] mask;
    logic [25:0] line;
    logic [CHANNELS-1:0] rest;
    logic [63:0] strb;
    logic [511:0] data;
    int lowest_left;
    int lowest_mask;
    int bytes;
    addrs = word[`CEU_LI_ADDR];
    data0 = word[`CEU_LI_DATA0];
    data1 = word[`CEU_LI_DATA1];
    req_data0 = req[`CEU_LR_DATA0];
    req_data1 = req[`CEU_LR_DATA1];
    offs = req[`CEU_LR_OFFS];
    mask = req[`CEU_LR_MASK];
    line = req[`CEU_LR_LINE];
    rest = channels_left & ~mask;
    if (mask == '0 || (mask & ~channels_left) != '0) return 1'b0;
    if (req[`CEU_LR_KIND] != word[`CEU_LI_OP] || req[`CEU_LR_CTX] != word[`CEU_LI_CTX] ||
        req[`CEU_LR_SLOT] != word[`CEU_LI_SLOT] || req[`CEU_LR_SIZE] != word[`CEU_LI_SIZE] ||
        req[`CEU_LR_FUNC] != word[`CEU_LI_FUNC])
      return 1'b0;
    if (req[`CEU_LR_LAST] != ((rest == '0) && !was_dropped)) return 1'b0;
    lowest_left = -1;
    lowest_mask = -1;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (channels_left[c]) lowest_left = c;
      if (mask[c]) lowest_mask = c;
    end
    if (lowest_left != lowest_mask) return 1'b0;
    case (word[`CEU_LI_SIZE])
      `CEU_SIZE_U8, `CEU_SIZE_S8: bytes = 1;
      `CEU_SIZE_U16, `CEU_SIZE_S16: bytes = 2;
      `CEU_SIZE_B32: bytes = 4;
      default: bytes = 8;
    endcase
    strb = '0;
    data = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      logic [31:0] addr;
      logic [63:0] value;
      addr  = addrs[32*c+:32];
      value = {data1[32*c+:32], data0[32*c+:32]};
      if (channels_left[c] && ((addr[31:6] == line) != mask[c])) return 1'b0;
      if (mask[c]) begin
        if (offs[6*c+:6] != addr[5:0]) return 1'b0;
        for (int b = 0; b < bytes; b++) begin
          strb[addr[5:0]+b] = 1'b1;
          data[8*(addr[5:0]+b)+:8] = value[8*b+:8];
        end
        if (word[`CEU_LI_OP] == `CEU_MOP_ATOM &&
            (req_data0[32*c+:32] != data0[32*c+:32] || req_data1[32*c+:32] != data1[32*c+:32]))
          return 1'b0;
      end
    end
    if (word[`CEU_LI_OP] == `CEU_MOP_ST &&
        (req[`CEU_LR_STRB] != strb || req[`CEU_LR_DATA0] != data))
      return 1'b0;
    if (req[`CEU_LR_FULL] != (word[`CEU_LI_OP] == `CEU_MOP_LD && strb == '1)) return 1'b0;
    return 1'b1;
  endfunction

  logic req_ok;
  logic drop_ok;
  always_comb begin
    req_ok = open[req_itab] &&
        req_matches(req_bus, words[req_itab], left[req_itab], dropped[req_itab]);
    drop_ok = open[drop_itab] && drop_mask != '0 && (drop_mask & ~left[drop_itab]) == '0 &&
        drop_bus[`CEU_LP_ERR] && drop_bus[`CEU_LP_CODE] == `CEU_FAULT_KILL &&
        ctx_state[2*words[drop_itab][`CEU_LI_CTX]+:2] == `CEU_CTX_DRAINING &&
        words[drop_itab][`CEU_LI_OP] == `CEU_MOP_LD;
  end

  // Handshakes hold until taken. A hold starts only in a cycle out of reset,
  // because after a reset of one cycle the attempt begun in the reset cycle
  // is not disabled and would see the reset values.
  a_in_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && in_valid && !in_ready |=> in_valid && $stable(
      in_bus
  ));

  a_req_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && req_valid && !req_ready |=> req_valid && $stable(
      req_bus
  ));

  a_drop_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && drop_valid && !drop_ready |=> drop_valid && $stable(
      drop_bus
  ));

  // Only global instructions with channels, each on a table entry not in use
  a_in_global :
  assert property (@(posedge clk) disable iff (in_reset)
      in_valid |-> !in_bus[`CEU_LI_SPACE] && in_bus[`CEU_LI_EXEC] != '0);

  a_in_fresh :
  assert property (@(posedge clk) disable iff (in_reset) in_take |-> !open[in_itab]);

  // Every channel goes out in exactly one request or drop piece, lines in order
  a_req_content :
  assert property (@(posedge clk) disable iff (in_reset) req_valid |-> req_ok);

  a_drop_content :
  assert property (@(posedge clk) disable iff (in_reset) drop_valid |-> drop_ok);

  a_one_owner :
  assert property (@(posedge clk) disable iff (in_reset)
      req_take && drop_take && req_itab == drop_itab |-> (req_mask & drop_mask) == '0);

  c_two_lines :
  cover property (@(posedge clk) disable iff (in_reset) req_take && !req_bus[`CEU_LR_LAST]);

  c_full :
  cover property (@(posedge clk) disable iff (in_reset) req_take && req_bus[`CEU_LR_FULL]);

  c_drop :
  cover property (@(posedge clk) disable iff (in_reset) drop_take);

  c_stall :
  cover property (@(posedge clk) disable iff (in_reset) req_valid && !req_ready);

endmodule

bind ceu_lsu_coal ceu_lsu_coal_chk u_lsu_coal_chk (
    .clk       (clk),
    .rst_n     (rst_n_reg),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_bus    (in_bus),
    .ctx_state (ctx_state),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .req_bus   (req_bus),
    .drop_valid(drop_valid),
    .drop_ready(drop_ready),
    .drop_bus  (drop_bus)
);
