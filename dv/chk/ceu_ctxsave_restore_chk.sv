// Restore stream checker

`include "ceu_defs.vh"

module ceu_ctxsave_restore_chk #(
    parameter int WARPS = `CEU_WARPS,
    parameter int RING_LINES = 128
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [    `CEU_CONTEXTS-1:0] busy,
    input logic                         hdr_start,
    input logic                         rec_start,
    input logic                         hdr_done,
    input logic                         rec_done,
    input logic [    `CEU_CONTEXTS-1:0] resume_done,
    input logic                         fault_valid,
    input logic [      `CEU_FREP_W-1:0] fault_report,
    input logic                         cs_rd_cmd_valid,
    input logic                         cs_rd_cmd_ready,
    input logic [   `CEU_AXI_TAG_W-1:0] cs_rd_cmd_tag,
    input logic [  `CEU_AXI_ADDR_W-1:0] cs_rd_cmd_addr,
    input logic                         cs_rd_cmd_pair,
    input logic [       `CEU_CTX_W-1:0] cs_rd_cmd_ctx,
    input logic                         rs_resv_valid,
    input logic                         rs_resv_ready,
    input logic [       `CEU_CTX_W-1:0] rs_resv_ctx,
    input logic [                  4:0] rs_resv_warps,
    input logic [                  8:0] rs_resv_blocks,
    input logic                         rs_place_valid,
    input logic                         rs_place_ready,
    input logic [       `CEU_CTX_W-1:0] rs_place_ctx,
    input logic [      `CEU_NBLK_W-1:0] rs_place_blocks,
    input logic                         rs_place_first,
    input logic [                  4:0] rs_place_wg_warps,
    input logic                         rs_slot_valid,
    input logic [      `CEU_SLOT_W-1:0] rs_slot,
    input logic                         rs_reg_valid,
    input logic                         rs_reg_ready,
    input logic [      `CEU_SLOT_W-1:0] rs_reg_slot,
    input logic [       `CEU_REG_W-1:0] rs_reg_index,
    input logic [      `CEU_LINE_W-1:0] rs_reg_data,
    input logic                         rs_launch_valid,
    input logic                         rs_launch_ready,
    input logic [      `CEU_SLOT_W-1:0] rs_launch_slot,
    input logic [        `CEU_PC_W-1:0] rs_launch_pc,
    input logic [                 15:0] rs_launch_mask,
    input logic [                 15:0] rs_launch_tag,
    input logic                         st_ld_valid,
    input logic                         st_ld_ready,
    input logic [      `CEU_SLOT_W-1:0] st_ld_slot,
    input logic [                 63:0] st_ld_preds,
    input logic [                  4:0] st_ld_depth,
    input logic [                 15:0] st_ld_loop,
    input logic [                 15:0] st_ld_else,
    input logic [                255:0] st_ld_entry,
    input logic [                255:0] st_ld_other,
    // Internals
    input logic                         idle,
    input logic                         running,
    input logic                         rec_begin,
    input logic                         abort,
    input logic                         stop,
    input logic                         records_whole,
    input logic                         records_drained,
    input logic [       `CEU_CTX_W-1:0] job_ctx,
    input logic [                  4:0] job_warps,
    input logic [                 11:0] job_lines,
    input logic [`CEU_AXI_ADDR_W-7:0]   job_records,
    input logic [                 11:0] issue_count,
    input logic [                 11:0] ring_pop_count,
    input logic                         load_record,
    input logic [                 11:0] issue_step,
    input logic [$clog2(RING_LINES)-1:0] issue_entry,
    input logic [     $clog2(RING_LINES)+1:0] outstanding,
    input logic                         land_valid,
    input logic                         land_header,
    input logic [$clog2(RING_LINES)-1:0] land_entry,
    input logic                         record_landed,
    input logic [       RING_LINES-1:0] ring_full,
    input logic                         ring_pop,
    input logic [                  4:0] placed_count,
    input logic [                  4:0] slot_count
);

  // Check only once a reset has been seen and its first cycle is over,
  // because the block can start from any state before its first reset
  logic reset_seen = 1'b0;
  logic rst_n_prev;
  wire live = rst_n && rst_n_prev && reset_seen;

  always @(posedge clk) begin
    rst_n_prev <= rst_n;
    if (!rst_n) reset_seen <= 1'b1;
  end

  localparam int Slots = `CEU_WARPS;
  localparam int MaxLines = 4096;
  localparam int RingW = $clog2(RING_LINES);

  wire cmd_take = cs_rd_cmd_valid && cs_rd_cmd_ready;
  wire place_take = rs_place_valid && rs_place_ready;
  wire reg_take = rs_reg_valid && rs_reg_ready;
  wire launch_take = rs_launch_valid && rs_launch_ready;
  wire st_take = st_ld_valid && st_ld_ready;

  // Held requests keep their fields. Requests to dispatch and SIMT control
  // are withdrawn only by a stop, and image reads never.
  a_cmd_stable :
  assert property (@(posedge clk) live && cs_rd_cmd_valid && !cs_rd_cmd_ready |=>
      !live || cs_rd_cmd_valid && $stable(cs_rd_cmd_tag) && $stable(cs_rd_cmd_addr) &&
      $stable(cs_rd_cmd_pair) && $stable(cs_rd_cmd_ctx));
  a_resv_stable :
  assert property (@(posedge clk) live && rs_resv_valid && !rs_resv_ready |=>
      !live || abort || rs_resv_valid && $stable(rs_resv_ctx) && $stable(rs_resv_warps) &&
      $stable(rs_resv_blocks));
  a_place_stable :
  assert property (@(posedge clk) live && rs_place_valid && !rs_place_ready |=>
      !live || stop || rs_place_valid && $stable(rs_place_ctx) && $stable(rs_place_blocks) &&
      $stable(rs_place_first) && $stable(rs_place_wg_warps));
  a_reg_stable :
  assert property (@(posedge clk) live && rs_reg_valid && !rs_reg_ready |=>
      !live || stop || rs_reg_valid && $stable(rs_reg_slot) && $stable(rs_reg_index) &&
      $stable(rs_reg_data));
  a_launch_stable :
  assert property (@(posedge clk) live && rs_launch_valid && !rs_launch_ready |=>
      !live || stop || rs_launch_valid && $stable(rs_launch_slot) && $stable(rs_launch_pc) &&
      $stable(rs_launch_mask) && $stable(rs_launch_tag));
  a_st_stable :
  assert property (@(posedge clk) live && st_ld_valid && !st_ld_ready |=>
      !live || stop || st_ld_valid && $stable(st_ld_slot) && $stable(st_ld_preds) &&
      $stable(st_ld_depth) && $stable(st_ld_loop) && $stable(st_ld_else) &&
      $stable(st_ld_entry) && $stable(st_ld_other));

  // Nothing is offered from the first edge of reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !cs_rd_cmd_valid && !rs_resv_valid &&
      !rs_place_valid && !rs_reg_valid && !rs_launch_valid && !st_ld_valid && !fault_valid);

  // Jobs start only on an idle engine, and a read on its own context
  a_start_idle :
  assert property (@(posedge clk) live && (hdr_start || rec_start) |-> idle);
  a_one_start :
  assert property (@(posedge clk) live |-> !(hdr_start && rec_start));
  a_cmd_ctx :
  assert property (@(posedge clk) live && cs_rd_cmd_valid |-> cs_rd_cmd_ctx == job_ctx);
  a_busy :
  assert property (@(posedge clk) live && (outstanding != 0) |-> busy[job_ctx]);

  // Landing buffer: a read is issued only into free places, and never more
  // lines are held or expected than the buffer has
  a_reserve :
  assert property (@(posedge clk) live && load_record |->
      (issue_count - ring_pop_count) + issue_step <= RING_LINES);
  a_ring_bound :
  assert property (@(posedge clk) live && running |-> (issue_count - ring_pop_count) <=
      RING_LINES);
  a_land_empty :
  assert property (@(posedge clk) live && record_landed |-> !ring_full[land_entry]);
  a_pair_aligned :
  assert property (@(posedge clk) live && cs_rd_cmd_valid && cs_rd_cmd_pair |->
      cs_rd_cmd_addr[6:0] == 7'd0);

  // A job ends only when every read is answered
  a_done_answered :
  assert property (@(posedge clk) live && (hdr_done || rec_done) |-> outstanding == 0);
  a_stop_ends :
  assert property (@(posedge clk) live && records_drained |=> !live || idle && rec_done);
  a_abort_stops :
  assert property (@(posedge clk) live && running && abort |=> !live || stop || idle);
  a_land_in_job :
  assert property (@(posedge clk) live && land_valid |-> !idle);
  a_whole_ends :
  assert property (@(posedge clk) live && records_whole |=> !live || idle && rec_done);

  // Reservation only for a checked header with warps
  a_resv_warps :
  assert property (@(posedge clk) live && rs_resv_valid |->
      rs_resv_warps != 0 && rs_resv_warps <= WARPS && rs_resv_ctx == job_ctx);
  a_fault_code :
  assert property (@(posedge clk) live && fault_valid |->
      fault_report[`CEU_FREP_CODE] == `CEU_FAULT_RESTORE &&
      fault_report[`CEU_FREP_SLOT] == 0 && fault_report[`CEU_FREP_PC] == 0);

  // Per-job bookkeeping
  bit issued[MaxLines];
  int issued_lines;
  int popped_lines;
  bit reserved[RING_LINES];
  int faults;
  int place_blocks_q[$];
  bit slot_placed[Slots];
  bit slot_launched[Slots];
  bit slot_loaded[Slots];
  int slot_blocks[Slots];
  int slot_writes[Slots];
  bit written[Slots][256];
  bit job_rec;

  always @(posedge clk) begin
    if (!live) begin
      job_rec <= 1'b0;
      faults = 0;
      issued_lines = 0;
      popped_lines = 0;
      place_blocks_q.delete();
      for (int e = 0; e < RING_LINES; e++) reserved[e] = 1'b0;
      for (int s = 0; s < Slots; s++) begin
        slot_placed[s] = 1'b0;
        slot_launched[s] = 1'b0;
        slot_loaded[s] = 1'b0;
        slot_writes[s] = 0;
      end
    end else begin
      if (hdr_start || rec_start) begin
        faults = 0;
      end
      if (rec_begin) begin
        for (int e = 0; e < RING_LINES; e++) begin
          a_answered_at_start : assert (!reserved[e]);
        end
        for (int l = 0; l < MaxLines; l++) issued[l] = 1'b0;
        issued_lines = 0;
        popped_lines = 0;
        place_blocks_q.delete();
        for (int s = 0; s < Slots; s++) begin
          slot_placed[s] = 1'b0;
          slot_launched[s] = 1'b0;
          slot_loaded[s] = 1'b0;
          slot_writes[s] = 0;
          for (int r = 0; r < 256; r++) written[s][r] = 1'b0;
        end
      end

      // Every line of the image once
      if (load_record) begin
        for (int h = 0; h < issue_step; h++) begin
          automatic int e = (int'(issue_entry) + h) % RING_LINES;
          a_reserve_free : assert (!reserved[e]);
          reserved[e] = 1'b1;
        end
      end
      if (land_valid && !land_header) begin
        a_land_reserved : assert (reserved[land_entry]);
        reserved[land_entry] = 1'b0;
      end
      if (cmd_take && !cs_rd_cmd_tag[`CEU_AXI_TAG_W-1]) begin
        automatic int offset = int'(cs_rd_cmd_addr[`CEU_AXI_ADDR_W-1:6] - job_records);
        for (int h = 0; h <= int'(cs_rd_cmd_pair); h++) begin
          a_line_in_image : assert (offset + h < int'(job_lines));
          if (offset + h < MaxLines) begin
            a_line_once : assert (!issued[offset+h]);
            issued[offset+h] = 1'b1;
          end
          issued_lines++;
        end
      end
      if (ring_pop) popped_lines++;
      if (records_whole) begin
        a_all_lines_read : assert (issued_lines == int'(job_lines));
        a_all_lines_taken : assert (popped_lines == int'(job_lines));
      end

      // One fault per job
      if (fault_valid) begin
        faults++;
        a_one_fault : assert (faults == 1);
      end

      // Placement and its slots, in order
      if (place_take) place_blocks_q.push_back(int'(rs_place_blocks));
      if (rs_slot_valid) begin
        a_slot_asked : assert (place_blocks_q.size() != 0);
        if (place_blocks_q.size() != 0) begin
          a_slot_free : assert (!slot_placed[rs_slot]);
          slot_placed[rs_slot] = 1'b1;
          slot_blocks[rs_slot] = place_blocks_q.pop_front();
        end
      end

      // Each register once, before the launch of its warp
      if (reg_take) begin
        a_reg_placed : assert (slot_placed[rs_reg_slot] && !slot_launched[rs_reg_slot]);
        a_reg_in_range : assert (int'(rs_reg_index) < 8 * slot_blocks[rs_reg_slot]);
        a_reg_once : assert (!written[rs_reg_slot][rs_reg_index]);
        written[rs_reg_slot][rs_reg_index] = 1'b1;
        slot_writes[rs_reg_slot]++;
      end
      if (st_take) begin
        a_state_placed : assert (slot_placed[st_ld_slot] && !slot_launched[st_ld_slot]);
        a_state_once : assert (!slot_loaded[st_ld_slot]);
        slot_loaded[st_ld_slot] = 1'b1;
      end
      if (launch_take) begin
        a_launch_placed : assert (slot_placed[rs_launch_slot] && !slot_launched[rs_launch_slot]);
        a_launch_regs : assert (slot_writes[rs_launch_slot] == 8 * slot_blocks[rs_launch_slot]);
        a_launch_state : assert (slot_loaded[rs_launch_slot]);
        slot_launched[rs_launch_slot] = 1'b1;
      end
      job_rec <= rec_begin ? 1'b1 : (idle ? 1'b0 : job_rec);
    end
  end

  // Record requests only while the records phase runs
  a_place_in_job :
  assert property (@(posedge clk) live && (rs_place_valid || rs_reg_valid || st_ld_valid ||
      rs_launch_valid) |-> running && !stop);
  a_resume_one :
  assert property (@(posedge clk) live |-> $onehot0(resume_done));

endmodule

bind ceu_ctxsave_restore ceu_ctxsave_restore_chk #(
    .WARPS(WARPS),
    .RING_LINES(RING_LINES)
) u_restore_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .busy             (busy),
    .hdr_start        (hdr_start),
    .rec_start        (rec_start),
    .hdr_done         (hdr_done),
    .rec_done         (rec_done),
    .resume_done      (resume_done),
    .fault_valid      (fault_valid),
    .fault_report     (fault_report),
    .cs_rd_cmd_valid  (cs_rd_cmd_valid),
    .cs_rd_cmd_ready  (cs_rd_cmd_ready),
    .cs_rd_cmd_tag    (cs_rd_cmd_tag),
    .cs_rd_cmd_addr   (cs_rd_cmd_addr),
    .cs_rd_cmd_pair   (cs_rd_cmd_pair),
    .cs_rd_cmd_ctx    (cs_rd_cmd_ctx),
    .rs_resv_valid    (rs_resv_valid),
    .rs_resv_ready    (rs_resv_ready),
    .rs_resv_ctx      (rs_resv_ctx),
    .rs_resv_warps    (rs_resv_warps),
    .rs_resv_blocks   (rs_resv_blocks),
    .rs_place_valid   (rs_place_valid),
    .rs_place_ready   (rs_place_ready),
    .rs_place_ctx     (rs_place_ctx),
    .rs_place_blocks  (rs_place_blocks),
    .rs_place_first   (rs_place_first),
    .rs_place_wg_warps(rs_place_wg_warps),
    .rs_slot_valid    (rs_slot_valid),
    .rs_slot          (rs_slot),
    .rs_reg_valid     (rs_reg_valid),
    .rs_reg_ready     (rs_reg_ready),
    .rs_reg_slot      (rs_reg_slot),
    .rs_reg_index     (rs_reg_index),
    .rs_reg_data      (rs_reg_data),
    .rs_launch_valid  (rs_launch_valid),
    .rs_launch_ready  (rs_launch_ready),
    .rs_launch_slot   (rs_launch_slot),
    .rs_launch_pc     (rs_launch_pc),
    .rs_launch_mask   (rs_launch_mask),
    .rs_launch_tag    (rs_launch_tag),
    .st_ld_valid      (st_ld_valid),
    .st_ld_ready      (st_ld_ready),
    .st_ld_slot       (st_ld_slot),
    .st_ld_preds      (st_ld_preds),
    .st_ld_depth      (st_ld_depth),
    .st_ld_loop       (st_ld_loop),
    .st_ld_else       (st_ld_else),
    .st_ld_entry      (st_ld_entry),
    .st_ld_other      (st_ld_other),
    .idle             (idle),
    .running          (running),
    .rec_begin        (rec_begin_reg),
    .abort            (abort_reg),
    .stop             (stop_reg),
    .records_whole    (records_whole),
    .records_drained  (records_drained),
    .job_ctx          (job_ctx_reg),
    .job_warps        (job_warps_reg),
    .job_lines        (job_lines_reg),
    .job_records      (job_records_reg),
    .issue_count      (issue_count_reg),
    .ring_pop_count   (ring_pop_count),
    .load_record      (load_record),
    .issue_step       (issue_step),
    .issue_entry      (issue_entry),
    .outstanding      (outstanding_reg),
    .land_valid       (land_valid_reg),
    .land_header      (land_header_reg),
    .land_entry       (land_entry_reg),
    .record_landed    (record_landed),
    .ring_full        (u_land.full_reg),
    .ring_pop         (ring_pop),
    .placed_count     (placed_count),
    .slot_count       (slot_count)
);
