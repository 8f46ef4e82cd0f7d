// Engine kill proof harness

`include "ceu_defs.vh"

module ceu_ctxsave_formal #(
    // Bound of the save stream's stop, from its own proof
    parameter int StopBound = 11,
    // Proved bound in cycles
    parameter int IdleBound = 13
) (
    input logic clk,
    input logic [     `CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,
    input logic [`CEU_CONTEXTS*`CEU_AXI_ADDR_W-1:0] cfg_save_base,
    input logic [              `CEU_CONTEXTS*5-1:0] cfg_quota_warps,
    input logic [              `CEU_CONTEXTS*9-1:0] cfg_quota_blocks,
    input logic [                `CEU_CONTEXTS-1:0] cs_preempt_req,
    input logic [                `CEU_CONTEXTS-1:0] cs_resume_req,
    input logic [   `CEU_WARPS-1:0] sb_idle,
    input logic [   `CEU_WARPS-1:0] sb_quiet,
    input logic [   `CEU_WARPS-1:0] bar_wait,
    input logic [`CEU_CONTEXTS-1:0] lsu_ctx_busy,
    input logic [`CEU_CONTEXTS-1:0] msg_ctx_busy,
    input logic [`CEU_CONTEXTS-1:0] fetch_busy,
    input logic [`CEU_CONTEXTS-1:0] disp_quiet,
    input logic [            `CEU_WARPS-1:0] warp_valid,
    input logic [ `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input logic [`CEU_WARPS*`CEU_NBLK_W-1:0] warp_blocks,
    input logic [            `CEU_MAP_W-1:0] warp_map,
    input logic [         `CEU_WARPS*16-1:0] warp_tag,
    input logic [          `CEU_WARPS*4-1:0] warp_wg,
    input logic [            `CEU_WARPS-1:0] head_valid,
    input logic [  `CEU_WARPS*`CEU_PC_W-1:0] head_pc,
    input logic [  `CEU_WARPS*`CEU_PC_W-1:0] warp_pc,
    input logic  st_rd_ready,
    input logic  st_rd_done,
    input logic [`CEU_CHANNELS-1:0] st_active,
    input logic [             63:0] st_preds,
    input logic [              4:0] st_depth,
    input logic [             15:0] st_loop,
    input logic [             15:0] st_else,
    input logic [            255:0] st_entry,
    input logic [            255:0] st_other,
    input logic  st_bar,
    input logic [    `CEU_PC_W-1:0] st_bar_pc,
    input logic  st_ld_ready,
    input logic [           `CEU_BANKS-1:0] rf_rd_gnt,
    input logic [`CEU_BANKS*`CEU_VEC_W-1:0] rf_rd_data,
    input logic  cs_rd_cmd_ready,
    input logic  cs_rd_rsp_valid,
    input logic [ `CEU_AXI_TAG_W-1:0] cs_rd_rsp_tag,
    input logic  cs_rd_rsp_half,
    input logic [    `CEU_LINE_W-1:0] cs_rd_rsp_data,
    input logic [                1:0] cs_rd_rsp_resp,
    input logic  cs_wr_cmd_ready,
    input logic  cs_wr_rsp_valid,
    input logic [ `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    input logic [                1:0] cs_wr_rsp_resp,
    input logic  rs_resv_ready,
    input logic [`CEU_CONTEXTS-1:0] rs_resv_whole,
    input logic  rs_place_ready,
    input logic  rs_slot_valid,
    input logic [  `CEU_SLOT_W-1:0] rs_slot,
    input logic  rs_reg_ready,
    input logic  rs_launch_ready
);

  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int PstW = `CEU_PST_W;

  // Hold reset for the first cycle. The engine registers it, so check from
  // the cycle after its own reset register has risen.
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic [                `CEU_CONTEXTS-1:0] cs_save_done;
  logic [            `CEU_SAVE_BYTES_W-1:0] cs_save_bytes;
  logic [                `CEU_CONTEXTS-1:0] cs_resume_done;
  logic [                `CEU_CONTEXTS-1:0] cs_ctx_busy;
  logic  fault_valid;
  logic [                  `CEU_FREP_W-1:0] fault_report;
  logic [`CEU_CONTEXTS-1:0] bar_withdraw;
  logic  st_rd_valid;
  logic [  `CEU_SLOT_W-1:0] st_rd_slot;
  logic  st_ld_valid;
  logic [`CEU_SLOT_W-1:0] st_ld_slot;
  logic [           63:0] st_ld_preds;
  logic [            4:0] st_ld_depth;
  logic [           15:0] st_ld_loop;
  logic [           15:0] st_ld_else;
  logic [          255:0] st_ld_entry;
  logic [          255:0] st_ld_other;
  logic  sv_rd_req;
  logic [                      1:0] sv_rd_bank;
  logic [           `CEU_ROW_W-1:0] sv_rd_row;
  logic  cs_rd_cmd_valid;
  logic [ `CEU_AXI_TAG_W-1:0] cs_rd_cmd_tag;
  logic [`CEU_AXI_ADDR_W-1:0] cs_rd_cmd_addr;
  logic  cs_rd_cmd_pair;
  logic [     `CEU_CTX_W-1:0] cs_rd_cmd_ctx;
  logic  cs_wr_cmd_valid;
  logic [ `CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag;
  logic [`CEU_AXI_ADDR_W-1:0] cs_wr_cmd_addr;
  logic [    `CEU_LINE_W-1:0] cs_wr_cmd_data;
  logic [     `CEU_CTX_W-1:0] cs_wr_cmd_ctx;
  logic  rs_resv_valid;
  logic [   `CEU_CTX_W-1:0] rs_resv_ctx;
  logic [              4:0] rs_resv_warps;
  logic [              8:0] rs_resv_blocks;
  logic  rs_place_valid;
  logic [   `CEU_CTX_W-1:0] rs_place_ctx;
  logic [  `CEU_NBLK_W-1:0] rs_place_blocks;
  logic  rs_place_first;
  logic [              4:0] rs_place_wg_warps;
  logic  rs_reg_valid;
  logic [  `CEU_SLOT_W-1:0] rs_reg_slot;
  logic [   `CEU_REG_W-1:0] rs_reg_index;
  logic [   `CEU_VEC_W-1:0] rs_reg_data;
  logic  rs_launch_valid;
  logic [  `CEU_SLOT_W-1:0] rs_launch_slot;
  logic [    `CEU_PC_W-1:0] rs_launch_pc;
  logic [`CEU_CHANNELS-1:0] rs_launch_mask;
  logic [             15:0] rs_launch_tag;

  ceu_ctxsave dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_pstate(ctx_pstate),
      .cfg_save_base(cfg_save_base),
      .cfg_quota_warps(cfg_quota_warps),
      .cfg_quota_blocks(cfg_quota_blocks),
      .cs_preempt_req(cs_preempt_req),
      .cs_resume_req(cs_resume_req),
      .sb_idle(sb_idle),
      .sb_quiet(sb_quiet),
      .bar_wait(bar_wait),
      .lsu_ctx_busy(lsu_ctx_busy),
      .msg_ctx_busy(msg_ctx_busy),
      .fetch_busy(fetch_busy),
      .disp_quiet(disp_quiet),
      .warp_valid(warp_valid),
      .warp_ctx(warp_ctx),
      .warp_blocks(warp_blocks),
      .warp_map(warp_map),
      .warp_tag(warp_tag),
      .warp_wg(warp_wg),
      .head_valid(head_valid),
      .head_pc(head_pc),
      .warp_pc(warp_pc),
      .st_rd_ready(st_rd_ready),
      .st_rd_done(st_rd_done),
      .st_active(st_active),
      .st_preds(st_preds),
      .st_depth(st_depth),
      .st_loop(st_loop),
      .st_else(st_else),
      .st_entry(st_entry),
      .st_other(st_other),
      .st_bar(st_bar),
      .st_bar_pc(st_bar_pc),
      .st_ld_ready(st_ld_ready),
      .rf_rd_gnt(rf_rd_gnt),
      .rf_rd_data(rf_rd_data),
      .cs_rd_cmd_ready(cs_rd_cmd_ready),
      .cs_rd_rsp_valid(cs_rd_rsp_valid),
      .cs_rd_rsp_tag(cs_rd_rsp_tag),
      .cs_rd_rsp_half(cs_rd_rsp_half),
      .cs_rd_rsp_data(cs_rd_rsp_data),
      .cs_rd_rsp_resp(cs_rd_rsp_resp),
      .cs_wr_cmd_ready(cs_wr_cmd_ready),
      .cs_wr_rsp_valid(cs_wr_rsp_valid),
      .cs_wr_rsp_tag(cs_wr_rsp_tag),
      .cs_wr_rsp_resp(cs_wr_rsp_resp),
      .rs_resv_ready(rs_resv_ready),
      .rs_resv_whole(rs_resv_whole),
      .rs_place_ready(rs_place_ready),
      .rs_slot_valid(rs_slot_valid),
      .rs_slot(rs_slot),
      .rs_reg_ready(rs_reg_ready),
      .rs_launch_ready(rs_launch_ready),
      .cs_save_done(cs_save_done),
      .cs_save_bytes(cs_save_bytes),
      .cs_resume_done(cs_resume_done),
      .cs_ctx_busy(cs_ctx_busy),
      .fault_valid(fault_valid),
      .fault_report(fault_report),
      .bar_withdraw(bar_withdraw),
      .st_rd_valid(st_rd_valid),
      .st_rd_slot(st_rd_slot),
      .st_ld_valid(st_ld_valid),
      .st_ld_slot(st_ld_slot),
      .st_ld_preds(st_ld_preds),
      .st_ld_depth(st_ld_depth),
      .st_ld_loop(st_ld_loop),
      .st_ld_else(st_ld_else),
      .st_ld_entry(st_ld_entry),
      .st_ld_other(st_ld_other),
      .sv_rd_req(sv_rd_req),
      .sv_rd_bank(sv_rd_bank),
      .sv_rd_row(sv_rd_row),
      .cs_rd_cmd_valid(cs_rd_cmd_valid),
      .cs_rd_cmd_tag(cs_rd_cmd_tag),
      .cs_rd_cmd_addr(cs_rd_cmd_addr),
      .cs_rd_cmd_pair(cs_rd_cmd_pair),
      .cs_rd_cmd_ctx(cs_rd_cmd_ctx),
      .cs_wr_cmd_valid(cs_wr_cmd_valid),
      .cs_wr_cmd_tag(cs_wr_cmd_tag),
      .cs_wr_cmd_addr(cs_wr_cmd_addr),
      .cs_wr_cmd_data(cs_wr_cmd_data),
      .cs_wr_cmd_ctx(cs_wr_cmd_ctx),
      .rs_resv_valid(rs_resv_valid),
      .rs_resv_ctx(rs_resv_ctx),
      .rs_resv_warps(rs_resv_warps),
      .rs_resv_blocks(rs_resv_blocks),
      .rs_place_valid(rs_place_valid),
      .rs_place_ctx(rs_place_ctx),
      .rs_place_blocks(rs_place_blocks),
      .rs_place_first(rs_place_first),
      .rs_place_wg_warps(rs_place_wg_warps),
      .rs_reg_valid(rs_reg_valid),
      .rs_reg_slot(rs_reg_slot),
      .rs_reg_index(rs_reg_index),
      .rs_reg_data(rs_reg_data),
      .rs_launch_valid(rs_launch_valid),
      .rs_launch_slot(rs_launch_slot),
      .rs_launch_pc(rs_launch_pc),
      .rs_launch_mask(rs_launch_mask),
      .rs_launch_tag(rs_launch_tag)
  );

  wire running = dut.rst_n_reg;

  logic [Ctxs-1:0] preempting;
  logic [Ctxs-1:0] resuming;

  always_comb begin
    for (int c = 0; c < Ctxs; c++) begin
      preempting[c] = ctx_pstate[PstW*c+:PstW] == `CEU_PST_PREEMPTING;
      resuming[c]   = ctx_pstate[PstW*c+:PstW] == `CEU_PST_RESUMING;
    end
  end

  // ---------------------------------------------------------------------
  // Control block
  // ---------------------------------------------------------------------

  // A PREEMPT reaches the engine only for a context in PREEMPTING that has
  // no job, and no RESUME is sent
  always_comb begin
    assume ((cs_preempt_req & ~preempting) == '0);
    assume ((cs_preempt_req & dut.pending_reg) == '0);
    assume (cs_resume_req == '0);
  end

  // ---------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------

  // The save stream ends a job only while it runs one, and within the stop
  // bound of the first cycle of its stop, as its own proof shows
  logic save_active;
  logic save_stopped;
  logic [7:0] stop_wait;

  always_ff @(posedge clk) begin
    if (!running) begin
      save_active  <= 1'b0;
      save_stopped <= 1'b0;
      stop_wait    <= '0;
    end else if (dut.save_start_reg) begin
      save_active  <= 1'b1;
      save_stopped <= 1'b0;
      stop_wait    <= '0;
    end else if (save_active && !dut.save_end) begin
      if (dut.save_stop_reg) save_stopped <= 1'b1;
      if ((save_stopped || dut.save_stop_reg) && stop_wait != 8'hff) stop_wait <= stop_wait + 1'b1;
    end else if (dut.save_end) begin
      save_active <= 1'b0;
    end
  end

  always_comb begin
    if (dut.save_end) assume (save_active && !dut.save_start_reg);
    if (dut.save_ok) assume (dut.save_end);
    assume (stop_wait < 8'(StopBound));
  end

  // The restore stream runs no job
  always_comb begin
    assume (dut.restore_busy == '0);
    assume (!dut.header_done && !dut.records_done);
  end

  // ---------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------

  // A context outside PREEMPTING and RESUMING leaves the engine within the
  // bound: no job of it is queued or active, and cs_ctx_busy is low
  logic [7:0] idle_wait[Ctxs];

  always_ff @(posedge clk) begin
    for (int c = 0; c < Ctxs; c++) begin
      if (!running || !cs_ctx_busy[c] || preempting[c] || resuming[c]) idle_wait[c] <= '0;
      else if (idle_wait[c] != 8'hff) idle_wait[c] <= idle_wait[c] + 1'b1;
    end
  end

  always_comb begin
    if (started && running) begin
      for (int c = 0; c < Ctxs; c++) assert (idle_wait[c] < 8'(IdleBound));
    end
  end

endmodule
