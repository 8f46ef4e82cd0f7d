// Writeback checker

`include "ceu_defs.vh"

module ceu_wb_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     alloc_valid,
    input logic [ `CEU_WQ_ID_W-1:0] alloc_buf,
    // Only the fields that decide the write are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [   `CEU_ISS_W-1:0] alloc_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [`CEU_WQ_DEPTH-1:0] buf_free,
    input logic                     res_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  `CEU_PTAG_W-1:0] res_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     rf_wr_valid,
    input logic                     rf_wr_ready,
    input logic [              1:0] rf_wr_bank,
    input logic [   `CEU_ROW_W-1:0] rf_wr_row,
    input logic [   `CEU_VEC_W-1:0] rf_wr_data,
    input logic [`CEU_CHANNELS-1:0] rf_wr_mask,
    input logic                     pw_valid,
    input logic [`CEU_CHANNELS-1:0] pw_mask,
    input logic                     rel_valid,
    input logic                     ret_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [   `CEU_RET_W-1:0] ret_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ `CEU_WQ_ID_W-1:0] head_buf,
    input logic [ `CEU_WQ_ID_W-1:0] retire_buf
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int DEPTH = `CEU_WQ_DEPTH;

  // Last result landed, per buffer
  logic [DEPTH-1:0] landed;
  logic [`CEU_CHANNELS-1:0] exec_of[DEPTH];
  logic [DEPTH-1:0] pred_of;
  logic [DEPTH-1:0] write_of;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landed <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (alloc_valid && alloc_buf == `CEU_WQ_ID_W'(entry)) landed[entry] <= 1'b0;
        else if (res_valid && res_tag[`CEU_PTAG_LAST] && res_tag[`CEU_PTAG_BUF] == `CEU_WQ_ID_W'(entry))
          landed[entry] <= 1'b1;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [`CEU_INFO_W-1:0] alloc_info;
  /* verilator lint_on UNUSEDSIGNAL */
  assign alloc_info = alloc_bus[`CEU_ISS_INFO];

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      exec_of[alloc_buf]  <= alloc_bus[`CEU_ISS_EXEC];
      pred_of[alloc_buf]  <= alloc_info[`CEU_INFO_PRED_WR];
      write_of[alloc_buf] <= alloc_info[`CEU_INFO_DST_WR];
    end
  end

  // Allocation only of a free buffer, and results only into a live one
  a_alloc_free :
  assert property (@(posedge clk) disable iff (in_reset) alloc_valid |-> buf_free[alloc_buf]);

  a_result_live :
  assert property (@(posedge clk) disable iff (in_reset)
      res_valid |-> !buf_free[res_tag[`CEU_PTAG_BUF]]);

  a_result_before_last :
  assert property (@(posedge clk) disable iff (in_reset)
      res_valid |-> !landed[res_tag[`CEU_PTAG_BUF]]);

  // A buffer writes only after its last result, and retires in the next
  // cycle, when it is free again
  a_write_after_last :
  assert property (@(posedge clk) disable iff (in_reset)
      rf_wr_valid |-> (landed[head_buf] && !buf_free[head_buf]));

  a_retire_after_last :
  assert property (@(posedge clk) disable iff (in_reset)
      (pw_valid || ret_valid) |-> (landed[retire_buf] && buf_free[retire_buf]));

  a_free_only_by_retire :
  assert property (@(posedge clk) disable iff (in_reset) (!ret_valid && !$past(
      !rst_n
  )) |-> ((buf_free & ~$past(
      buf_free
  )) == '0));

  a_retire_after_write :
  assert property (@(posedge clk) disable iff (in_reset)
      (rf_wr_valid && rf_wr_ready) |=> (ret_valid || rf_wr_valid));

  // Register write handshake holds its request
  a_write_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      (rf_wr_valid && !rf_wr_ready) |=>
      (rf_wr_valid && $stable(
      rf_wr_bank
  ) && $stable(
      rf_wr_row
  ) && $stable(
      rf_wr_data
  ) && $stable(
      rf_wr_mask
  )));

  // Write and predicate masks are the execution mask
  a_write_mask :
  assert property (@(posedge clk) disable iff (in_reset)
      rf_wr_valid |-> (rf_wr_mask == exec_of[head_buf] && rf_wr_mask != '0));

  a_pred_mask :
  assert property (@(posedge clk) disable iff (in_reset) pw_valid |-> (pw_mask == exec_of[retire_buf]));

  a_pred_retire :
  assert property (@(posedge clk) disable iff (in_reset) pw_valid |-> ret_valid);

  a_ret_wmask :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_valid |-> (ret_bus[`CEU_RET_WMASK] ==
                     (ret_bus[`CEU_RET_DST_WR] ? ret_bus[`CEU_RET_EXEC] : '0)) &&
                    (ret_bus[`CEU_RET_EXEC] == exec_of[retire_buf]) && !ret_bus[`CEU_RET_FAULT]);

  a_ret_kind :
  assert property (@(posedge clk) disable iff (in_reset)
      ret_valid |-> (ret_bus[`CEU_RET_PRED_WR] == pred_of[retire_buf]) &&
                    (ret_bus[`CEU_RET_DST_WR] == write_of[retire_buf]));

  a_rel_with_ret :
  assert property (@(posedge clk) disable iff (in_reset) rel_valid |-> ret_valid);

  c_write_refused :
  cover property (@(posedge clk) disable iff (in_reset) rf_wr_valid && !rf_wr_ready);

  c_all_busy :
  cover property (@(posedge clk) disable iff (in_reset) buf_free == '0);

endmodule

bind ceu_wb ceu_wb_chk u_wb_chk (
    .clk        (clk),
    .rst_n      (rst_n_reg),
    .alloc_valid(alloc_valid),
    .alloc_buf  (alloc_buf),
    .alloc_bus  (alloc_bus),
    .buf_free   (buf_free),
    .res_valid  (res_valid),
    .res_tag    (res_tag),
    .rf_wr_valid(rf_wr_valid),
    .rf_wr_ready(rf_wr_ready),
    .rf_wr_bank (rf_wr_bank),
    .rf_wr_row  (rf_wr_row),
    .rf_wr_data (rf_wr_data),
    .rf_wr_mask (rf_wr_mask),
    .pw_valid   (pw_valid),
    .pw_mask    (pw_mask),
    .rel_valid  (rel_valid),
    .ret_valid  (ret_valid),
    .ret_bus    (ret_bus),
    .head_buf   (head_buf),
    .retire_buf (retire_buf_reg)
);
