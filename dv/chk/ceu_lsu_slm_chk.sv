// Shared local memory checker

`include "ceu_defs.vh"

module ceu_lsu_slm_chk (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   in_valid,
    input logic                                   in_ready,
    input logic [                  `CEU_LI_W-1:0] in_bus,
    input logic [           `CEU_CONTEXTS*17-1:0] cfg_slm_base,
    input logic [           `CEU_CONTEXTS*17-1:0] cfg_slm_limit,
    input logic [              `CEU_CONTEXTS-1:0] slm_zero_req,
    input logic [              `CEU_CONTEXTS-1:0] slm_zero_busy,
    input logic                                   piece_valid,
    input logic                                   piece_ready,
    input logic [                  `CEU_LP_W-1:0] piece_bus,
    input logic [              `CEU_CONTEXTS-1:0] ctx_busy,
    // Pass, queue and zeroing state of the unit
    input logic                                   issue,
    input logic [              `CEU_CHANNELS-1:0] served,
    input logic [            4*`CEU_CHANNELS-1:0] slot_chain_reg,
    input logic [                            3:0] slot_used_reg,
    input logic [                           15:0] slot_chan_reg,
    input logic [                            1:0] cur_op_reg,
    input logic [`CEU_CHANNELS*`CEU_CHANNELS-1:0] cur_conflict_reg,
    input logic [`CEU_CHANNELS*`CEU_CHANNELS-1:0] cur_same_bank_reg,
    input logic [            `CEU_CHANNELS*5-1:0] cur_bank_reg,
    input logic [              `CEU_CHANNELS-1:0] cur_remaining_reg,
    input logic                                   cur_valid_reg,
    input logic [                 `CEU_CTX_W-1:0] cur_ctx_reg,
    input logic [                            2:0] fifo_count_reg,
    input logic                                   d_piece_reg,
    input logic                                   atom_push,
    input logic                                   head_last,
    input logic                                   zero_write,
    input logic [                            9:0] zero_row_reg,
    input logic [                 `CEU_CTX_W-1:0] zero_ctx_reg
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int CTXS = `CEU_CONTEXTS;
  localparam int FIFO_DEPTH = 4;

  logic piece_fire;
  logic [`CEU_CHANNELS-1:0] piece_seen;
  logic [16:0] zero_addr;
  logic [16:0] zero_base;
  logic [16:0] zero_limit;

  assign piece_fire = piece_valid && piece_ready;
  assign zero_addr  = {zero_row_reg, 7'd0};
  assign zero_base  = cfg_slm_base[17*zero_ctx_reg+:17];
  assign zero_limit = cfg_slm_limit[17*zero_ctx_reg+:17];

  // Channels already completed for the instruction at the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_seen <= '0;
    end else if (piece_fire) begin
      piece_seen <= head_last ? '0 : (piece_seen | piece_bus[`CEU_LP_MASK]);
    end
  end

  // Handshakes
  // The load-store unit tracks the instruction stage from the handshake, so
  // a ready once shown must stay until an instruction is taken
  a_ready_kept :
  assert property (@(posedge clk) disable iff (in_reset) in_ready && !in_valid |=> in_ready);
  // A hold starts only in a cycle out of reset. After a reset of one cycle
  // the attempt begun in the reset cycle is not disabled, and it would see
  // the reset values.
  a_in_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && in_valid && !in_ready |=> in_valid && $stable(
      in_bus
  ));
  a_piece_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && piece_valid && !piece_ready |=> piece_valid && $stable(
      piece_bus
  ));

  // Piece queue occupancy
  a_queue_bound :
  assert property (@(posedge clk) disable iff (in_reset) fifo_count_reg <= FIFO_DEPTH);
  a_queue_push_room :
  assert property (@(posedge clk) disable iff (in_reset)
      d_piece_reg || atom_push |-> fifo_count_reg < FIFO_DEPTH);
  a_queue_one_push :
  assert property (@(posedge clk) disable iff (in_reset) !(d_piece_reg && atom_push));
  a_queue_valid :
  assert property (@(posedge clk) disable iff (in_reset) piece_valid == (fifo_count_reg != 0));

  // No channel is served twice
  a_served_once :
  assert property (@(posedge clk) disable iff (in_reset)
      issue |-> (served & ~cur_remaining_reg) == '0);

  // Plan of the pass, recomputed from the remaining channels
  localparam int CHANS = `CEU_CHANNELS;
  logic [CHANS-1:0] want_served;
  logic [3:0] want_used;
  logic [15:0] want_chan;
  logic [4*CHANS-1:0] want_chain;

  always_comb begin
    logic [CHANS-1:0] ready;
    logic [CHANS-1:0] first;
    int slots;
    for (int ch = 0; ch < CHANS; ch++) begin
      ready[ch] = cur_remaining_reg[ch] &&
          ((cur_remaining_reg & cur_conflict_reg[ch*CHANS+:CHANS]) == '0);
      first[ch] = cur_remaining_reg[ch] &&
          ((cur_remaining_reg & cur_same_bank_reg[ch*CHANS+:CHANS]) == '0);
    end
    want_used = '0;
    want_chan = '0;
    want_chain = '0;
    slots = 0;
    for (int ch = 0; ch < CHANS; ch++) begin
      if (first[ch] && slots < 4) begin
        want_used[slots] = 1'b1;
        want_chan[slots*4+:4] = 4'(ch);
        for (int other = 0; other < CHANS; other++) begin
          want_chain[slots*CHANS+other] = ready[other] &&
              (cur_bank_reg[other*5+:5] == cur_bank_reg[ch*5+:5]);
        end
        slots++;
      end
    end
    want_served = ready;
    if (cur_op_reg == `CEU_MOP_ATOM) begin
      want_served = want_chain[0+:CHANS] | want_chain[CHANS+:CHANS] |
          want_chain[2*CHANS+:CHANS] | want_chain[3*CHANS+:CHANS];
    end
  end

  // The plan registered a cycle ahead matches it
  a_plan_ahead :
  assert property (@(posedge clk) disable iff (in_reset)
      cur_valid_reg |-> served == want_served && slot_used_reg == want_used &&
          slot_chan_reg == want_chan && slot_chain_reg == want_chain);
  a_piece_once :
  assert property (@(posedge clk) disable iff (in_reset)
      piece_fire |-> (piece_bus[`CEU_LP_MASK] & piece_seen) == '0);
  // Only a load of a draining context ends with the kill code here. Stores
  // and atomics make every access, and the return unit drops their results.
  logic [1:0] op_of[`CEU_ITAB_ENTRIES];

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) op_of[in_bus[`CEU_LI_ITAB]] <= in_bus[`CEU_LI_OP];
  end

  a_kill_loads_only :
  assert property (@(posedge clk) disable iff (in_reset)
      piece_fire && piece_bus[`CEU_LP_ERR] |-> op_of[piece_bus[`CEU_LP_ITAB]] == `CEU_MOP_LD);

  a_piece_not_raw :
  assert property (@(posedge clk) disable iff (in_reset) piece_valid |-> !piece_bus[`CEU_LP_RAW]);

  // Zeroing writes only inside the window, and is seen as busy
  a_zero_window :
  assert property (@(posedge clk) disable iff (in_reset)
      zero_write |-> (zero_addr >= zero_base) && (zero_addr < zero_limit));
  a_zero_busy :
  assert property (@(posedge clk) disable iff (in_reset) zero_write |-> slm_zero_busy[zero_ctx_reg]);

  generate
    for (genvar c = 0; c < CTXS; c++) begin : g_ctx
      a_zero_req_busy :
      assert property (@(posedge clk) disable iff (in_reset) slm_zero_req[c] |=> slm_zero_busy[c]);
      a_ctx_busy :
      assert property (@(posedge clk) disable iff (in_reset)
          cur_valid_reg && (cur_ctx_reg == c) |-> ctx_busy[c]);
    end
  endgenerate

  // Cases the tests must reach
  c_replay :
  cover property (@(posedge clk) disable iff (in_reset) issue && (cur_remaining_reg & ~served) != '0);
  c_kill_piece :
  cover property (@(posedge clk) disable iff (in_reset) piece_fire && piece_bus[`CEU_LP_ERR]);
  c_zero_under_traffic :
  cover property (@(posedge clk) disable iff (in_reset) zero_write && cur_valid_reg);
  c_atom_chain :
  cover property (@(posedge clk) disable iff (in_reset) atom_push [* 8]);
  c_queue_full :
  cover property (@(posedge clk) disable iff (in_reset) fifo_count_reg == FIFO_DEPTH);

endmodule

bind ceu_lsu_slm ceu_lsu_slm_chk u_lsu_slm_chk (
    .clk              (clk),
    .rst_n            (rst_n_reg),
    .in_valid         (in_valid),
    .in_ready         (in_ready),
    .in_bus           (in_bus),
    .cfg_slm_base     (cfg_slm_base),
    .cfg_slm_limit    (cfg_slm_limit),
    .slm_zero_req     (slm_zero_req),
    .slm_zero_busy    (slm_zero_busy),
    .piece_valid      (piece_valid),
    .piece_ready      (piece_ready),
    .piece_bus        (piece_bus),
    .ctx_busy         (ctx_busy),
    .issue            (issue),
    .served           (served_reg),
    .slot_chain_reg   (slot_chain_reg),
    .slot_used_reg    (slot_used_reg),
    .slot_chan_reg    (slot_chan_reg),
    .cur_op_reg       (cur_op_reg),
    .cur_conflict_reg (cur_conflict_reg),
    .cur_same_bank_reg(cur_same_bank_reg),
    .cur_bank_reg     (cur_bank_reg),
    .cur_remaining_reg(cur_remaining_reg),
    .cur_valid_reg    (cur_valid_reg),
    .cur_ctx_reg      (cur_ctx_reg),
    .fifo_count_reg   (fifo_count_reg),
    .d_piece_reg      (d_piece_reg),
    .atom_push        (atom_push),
    .head_last        (head_last),
    .zero_write       (zero_write),
    .zero_row_reg     (zero_row_reg),
    .zero_ctx_reg     (zero_ctx_reg)
);
