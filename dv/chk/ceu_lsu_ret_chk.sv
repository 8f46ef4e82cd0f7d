// Load-store return checker

`include "ceu_defs.vh"

module ceu_lsu_ret_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       itab_free,
    input logic [    `CEU_ITAB_W-1:0] itab_free_id,
    input logic                       itab_alloc_valid,
    input logic [    `CEU_ITAB_W-1:0] itab_alloc_id,
    // Only the fields that name the instruction are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [     `CEU_ISS_W-1:0] itab_alloc_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [`CEU_CONTEXTS*2-1:0] ctx_state,
    input logic                       l1_piece_valid,
    input logic                       l1_piece_ready,
    input logic [      `CEU_LP_W-1:0] l1_piece_bus,
    input logic                       slm_piece_valid,
    input logic                       slm_piece_ready,
    input logic [      `CEU_LP_W-1:0] slm_piece_bus,
    input logic                       drop_piece_valid,
    input logic                       drop_piece_ready,
    input logic [      `CEU_LP_W-1:0] drop_piece_bus,
    input logic                       rf_wr_valid,
    input logic                       rf_wr_ready,
    input logic [                1:0] rf_wr_bank,
    input logic [     `CEU_ROW_W-1:0] rf_wr_row,
    input logic [  `CEU_CHANNELS-1:0] rf_wr_mask,
    input logic                       ret_valid,
    input logic                       last_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [     `CEU_RET_W-1:0] ret_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       rel_valid,
    input logic [    `CEU_SLOT_W-1:0] rel_slot,
    input logic                       mem_dec_valid,
    input logic [    `CEU_SLOT_W-1:0] mem_dec_slot,
    input logic [`CEU_CONTEXTS*3-1:0] unit_ctx_busy,
    input logic [  `CEU_CONTEXTS-1:0] ctx_busy,
    input logic                       s1_advance,
    input logic                       s1_err,
    input logic                       s1_move,
    input logic                       s1_write,
    input logic [    `CEU_ITAB_W-1:0] s1_itab
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int ENTRIES = `CEU_ITAB_ENTRIES;
  localparam int CTXS = `CEU_CONTEXTS;

  // Shadow of the table, kept from the ports
  logic [ENTRIES-1:0] busy;
  logic [`CEU_SLOT_W-1:0] slot_of[ENTRIES];
  logic [`CEU_SEQ_W-1:0] seq_of[ENTRIES];
  logic [1:0] ctx_of[ENTRIES];
  logic [`CEU_CHANNELS-1:0] exec_of[ENTRIES];
  logic [`CEU_CHANNELS-1:0] pending_of[ENTRIES];
  logic [`CEU_PHYS_W-1:0] pa_of[ENTRIES];
  logic [`CEU_PHYS_W-1:0] pb_of[ENTRIES];
  logic [ENTRIES-1:0] pair_of;
  logic [ENTRIES-1:0] dst_of;
  logic [ENTRIES-1:0] complete_of;
  logic [`CEU_CHANNELS-1:0] written_of[ENTRIES];
  logic [CTXS-1:0] err_seen;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [`CEU_INFO_W-1:0] alloc_info;
  /* verilator lint_on UNUSEDSIGNAL */
  assign alloc_info = itab_alloc_bus[`CEU_ISS_INFO];

  // Piece taken this cycle
  logic piece_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`CEU_LP_W-1:0] piece;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    piece_take = 1'b1;
    piece = l1_piece_bus;
    if (l1_piece_valid && l1_piece_ready) piece = l1_piece_bus;
    else if (slm_piece_valid && slm_piece_ready) piece = slm_piece_bus;
    else if (drop_piece_valid && drop_piece_ready) piece = drop_piece_bus;
    else piece_take = 1'b0;
  end

  wire [`CEU_ITAB_W-1:0] piece_itab = piece[`CEU_LP_ITAB];
  wire [`CEU_CHANNELS-1:0] piece_mask = piece[`CEU_LP_MASK];

  // Find the entry of a retire event by slot and sequence number
  logic [`CEU_ITAB_W-1:0] ret_entry;
  int ret_matches;

  always_comb begin
    ret_entry   = 0;
    ret_matches = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (busy[entry] && slot_of[entry] == ret_bus[`CEU_RET_SLOT] &&
          seq_of[entry] == ret_bus[`CEU_RET_SEQ]) begin
        ret_entry = `CEU_ITAB_W'(entry);
        ret_matches++;
      end
    end
  end

  wire ret_done = ret_valid && !ret_bus[`CEU_RET_PART];
  wire ret_write = ret_valid && ret_bus[`CEU_RET_DST_WR];

  // Update the shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      err_seen <= '0;
    end else begin
      if (ret_done && ret_matches == 1) busy[ret_entry] <= 1'b0;
      if (itab_alloc_valid) begin
        busy[itab_alloc_id] <= 1'b1;
        slot_of[itab_alloc_id] <= itab_alloc_bus[`CEU_ISS_SLOT];
        seq_of[itab_alloc_id] <= itab_alloc_bus[`CEU_ISS_SEQ];
        ctx_of[itab_alloc_id] <= itab_alloc_bus[`CEU_ISS_CTX];
        exec_of[itab_alloc_id] <= itab_alloc_bus[`CEU_ISS_EXEC];
        pending_of[itab_alloc_id] <= itab_alloc_bus[`CEU_ISS_EXEC];
        pa_of[itab_alloc_id] <= itab_alloc_bus[`CEU_ISS_DST_PA];
        pb_of[itab_alloc_id] <= itab_alloc_bus[`CEU_ISS_DST_PB];
        pair_of[itab_alloc_id] <= alloc_info[`CEU_INFO_DST_PAIR];
        dst_of[itab_alloc_id] <= alloc_info[`CEU_INFO_DST_WR];
        complete_of[itab_alloc_id] <= 1'b0;
        written_of[itab_alloc_id] <= '0;
      end
      if (piece_take) begin
        pending_of[piece_itab] <= pending_of[piece_itab] & ~piece_mask;
        if ((pending_of[piece_itab] & ~piece_mask) == '0) complete_of[piece_itab] <= 1'b1;
      end
      if (ret_write && ret_matches == 1)
        written_of[ret_entry] <= written_of[ret_entry] | ret_bus[`CEU_RET_WMASK];
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        if (s1_advance && s1_err && ctx_of[s1_itab] == 2'(ctx)) err_seen[ctx] <= 1'b1;
        else if (ctx_state[2*ctx+:2] inside {`CEU_CTX_HALTED, `CEU_CTX_DISABLED})
          err_seen[ctx] <= 1'b0;
      end
    end
  end

  // Occupancy: allocation names a free entry, and the table reports its own state
  a_alloc_free :
  assert property (@(posedge clk) disable iff (in_reset) itab_alloc_valid |-> !busy[itab_alloc_id]);

  // The address unit takes the entry offered in the cycle before
  logic offered;
  logic [`CEU_ITAB_W-1:0] offered_id;

  always_ff @(posedge clk) begin
    offered <= rst_n && itab_free;
    offered_id <= itab_free_id;
  end

  a_alloc_offered :
  assert property (@(posedge clk) disable iff (in_reset)
      itab_alloc_valid |-> offered && itab_alloc_id == offered_id);

  a_free_flag :
  assert property (@(posedge clk) disable iff (in_reset) itab_free == (busy != '1));

  a_free_id :
  assert property (@(posedge clk) disable iff (in_reset) itab_free |-> !busy[itab_free_id]);

  logic [CTXS-1:0] ctx_held;

  always_comb begin
    ctx_held = '0;
    for (int entry = 0; entry < ENTRIES; entry++) if (busy[entry]) ctx_held[ctx_of[entry]] = 1'b1;
  end

  // The other units' flags count from the cycle after they are seen
  logic [CTXS-1:0] units_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) units_busy <= '0;
    else units_busy <= unit_ctx_busy[CTXS-1:0] | unit_ctx_busy[2*CTXS-1:CTXS] |
        unit_ctx_busy[3*CTXS-1:2*CTXS];
  end

  a_ctx_busy :
  assert property (@(posedge clk) disable iff (in_reset) ctx_busy == (ctx_held | units_busy));

  // Pieces: only for a live entry, and only for channels still pending
  a_piece_live :
  assert property (@(posedge clk) disable iff (in_reset) piece_take |-> busy[piece_itab]);

  a_piece_pending :
  assert property (@(posedge clk) disable iff (in_reset)
      piece_take |-> ((piece_mask & ~pending_of[piece_itab]) == '0));

  // No piece follows the one that completes its entry
  a_piece_after_last :
  assert property (@(posedge clk) disable iff (in_reset) piece_take |-> !complete_of[piece_itab]);

  // One retirement per entry, after its last piece
  a_retire_one :
  assert property (@(posedge clk) disable iff (in_reset) ret_valid |-> ret_matches == 1);

  a_retire_complete :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_done |-> pending_of[ret_entry] == '0 && complete_of[ret_entry]);

  // No channel is written twice, and an entry that retires without a fault
  // has written every channel of its execution mask
  a_write_once :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_write |-> (ret_bus[`CEU_RET_WMASK] & written_of[ret_entry]) == '0);

  a_retire_written :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_done && dst_of[ret_entry] && !ret_bus[`CEU_RET_FAULT] |->
      (written_of[ret_entry] | (ret_write ? ret_bus[`CEU_RET_WMASK] : '0)) == exec_of[ret_entry]);

  // An entry retires within six cycles with the register file ready,
  // counted from the cycle after its last piece was taken
  logic [3:0] ready_wait_of[ENTRIES];
  logic retire_late;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!rst_n || !busy[entry] || !complete_of[entry]) ready_wait_of[entry] <= '0;
      else if (rf_wr_ready && ready_wait_of[entry] != 4'hf)
        ready_wait_of[entry] <= ready_wait_of[entry] + 1'b1;
    end
  end

  always_comb begin
    retire_late = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++)
    if (ready_wait_of[entry] > 4'd6) retire_late = 1'b1;
  end

  a_retire_bound :
  assert property (@(posedge clk) disable iff (in_reset) !retire_late);

  a_retire_dec :
  assert property (@(posedge clk) disable iff (in_reset)
      mem_dec_valid == ret_done && (!ret_done || mem_dec_slot == ret_bus[`CEU_RET_SLOT]));

  a_release_slot :
  assert property (@(posedge clk) disable iff (in_reset)
      rel_valid |-> ret_done && rel_slot == ret_bus[`CEU_RET_SLOT]);

  // Writes: each one reported in the next cycle, inside the execution mask,
  // to the entry's registers
  logic wrote_last;
  logic wrote_low;
  logic [`CEU_CHANNELS-1:0] wrote_mask;
  logic [`CEU_PHYS_W-1:0] wrote_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrote_last <= 1'b0;
      wrote_low  <= 1'b0;
    end else begin
      wrote_last <= rf_wr_valid && rf_wr_ready && last_write;
      wrote_low  <= rf_wr_valid && rf_wr_ready && !last_write;
    end
    wrote_mask   <= rf_wr_mask;
    wrote_target <= {rf_wr_bank, rf_wr_row};
  end

  a_write_reported :
  assert property (@(posedge clk) disable iff (in_reset) wrote_last == ret_write);

  // The low write of a pair is reported with the high one
  a_pair_low_quiet :
  assert property (@(posedge clk) disable iff (in_reset) wrote_low |-> !ret_valid);

  a_write_mask :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_write |-> wrote_mask != '0 && wrote_mask == ret_bus[`CEU_RET_WMASK] &&
                    (wrote_mask & ~exec_of[ret_entry]) == '0);

  a_write_target :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_write |-> wrote_target == pa_of[ret_entry] ||
                    (pair_of[ret_entry] && wrote_target == pb_of[ret_entry]));

  // A hold starts only in a cycle out of reset. After a reset of one cycle
  // the attempt begun in the reset cycle is not disabled, and it would see
  // the reset values.
  a_write_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rst_n && rf_wr_valid && !rf_wr_ready |=> rf_wr_valid && $stable(
      rf_wr_bank
  ) && $stable(
      rf_wr_row
  ) && $stable(
      rf_wr_mask
  ));

  a_no_fault_part :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_valid && ret_bus[`CEU_RET_PART] |-> ret_bus[`CEU_RET_DST_WR] && !ret_bus[`CEU_RET_FAULT]);

  // No write is decided for a context after one of its error pieces, in the
  // order the unit takes pieces
  a_no_write_after_err :
  assert property (@(posedge clk) disable iff (in_reset)
      s1_move && s1_write |-> !err_seen[ctx_of[s1_itab]] &&
                              ctx_state[2*ctx_of[s1_itab]+:2] == `CEU_CTX_ENABLED);

  c_pair_write :
  cover property (@(posedge clk) disable iff (in_reset) ret_write && ret_bus[`CEU_RET_DST_PAIR]);

  c_write_refused :
  cover property (@(posedge clk) disable iff (in_reset) rf_wr_valid && !rf_wr_ready);

  c_err_retire :
  cover property (@(posedge clk) disable iff (in_reset) ret_done && ret_bus[`CEU_RET_FAULT]);

endmodule

bind ceu_lsu_ret ceu_lsu_ret_chk u_lsu_ret_chk (
    .clk             (clk),
    .rst_n           (rst_n_reg),
    .itab_free       (itab_free),
    .itab_free_id    (itab_free_id),
    .itab_alloc_valid(itab_alloc_valid),
    .itab_alloc_id   (itab_alloc_id),
    .itab_alloc_bus  (itab_alloc_bus),
    .ctx_state       (ctx_state),
    .l1_piece_valid  (l1_piece_valid),
    .l1_piece_ready  (l1_piece_ready),
    .l1_piece_bus    (l1_piece_bus),
    .slm_piece_valid (slm_piece_valid),
    .slm_piece_ready (slm_piece_ready),
    .slm_piece_bus   (slm_piece_bus),
    .drop_piece_valid(drop_piece_valid),
    .drop_piece_ready(drop_piece_ready),
    .drop_piece_bus  (drop_piece_bus),
    .rf_wr_valid     (rf_wr_valid),
    .last_write      (last_write),
    .rf_wr_ready     (rf_wr_ready),
    .rf_wr_bank      (rf_wr_bank),
    .rf_wr_row       (rf_wr_row),
    .rf_wr_mask      (rf_wr_mask),
    .ret_valid       (ret_valid),
    .ret_bus         (ret_bus),
    .rel_valid       (rel_valid),
    .rel_slot        (rel_slot),
    .mem_dec_valid   (mem_dec_valid),
    .mem_dec_slot    (mem_dec_slot),
    .unit_ctx_busy   (unit_ctx_busy),
    .ctx_busy        (ctx_busy),
    .s1_advance      (s1_advance),
    .s1_err          (s1_err),
    .s1_move         (s1_move),
    .s1_write        (s1_write),
    .s1_itab         (s1_itab)
);
