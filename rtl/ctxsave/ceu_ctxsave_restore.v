// Context restore stream

`include "ceu_defs.vh"

module ceu_ctxsave_restore #(
    parameter WARPS = `CEU_WARPS,
    parameter RING_LINES = 128
) (
    input wire clk,
    input wire rst_n,

    input wire [`CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,

    // Header phase
    input  wire                       hdr_start,
    input  wire [     `CEU_CTX_W-1:0] hdr_ctx,
    // The image is line aligned, so the low six bits of the base are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CEU_AXI_ADDR_W-1:0] hdr_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                4:0] hdr_quota_warps,
    input  wire [                8:0] hdr_quota_blocks,
    output wire                       hdr_done,

    // Records phase
    input  wire                  rec_start,
    input  wire [`CEU_CTX_W-1:0] rec_ctx,
    output wire                  rec_done,

    output wire [`CEU_CONTEXTS-1:0] resume_done,
    output wire [`CEU_CONTEXTS-1:0] busy,
    output wire                     fault_valid,
    output wire [  `CEU_FREP_W-1:0] fault_report,

    // Image reads
    output wire                       cs_rd_cmd_valid,
    input  wire                       cs_rd_cmd_ready,
    output wire [ `CEU_AXI_TAG_W-1:0] cs_rd_cmd_tag,
    output wire [`CEU_AXI_ADDR_W-1:0] cs_rd_cmd_addr,
    output wire                       cs_rd_cmd_pair,
    output wire [     `CEU_CTX_W-1:0] cs_rd_cmd_ctx,
    input  wire                       cs_rd_rsp_valid,
    input  wire [ `CEU_AXI_TAG_W-1:0] cs_rd_rsp_tag,
    input  wire                       cs_rd_rsp_half,
    input  wire [    `CEU_LINE_W-1:0] cs_rd_rsp_data,
    // Bit 1 alone tells an error response
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                1:0] cs_rd_rsp_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Dispatch
    output wire                   rs_resv_valid,
    input  wire                   rs_resv_ready,
    output wire [ `CEU_CTX_W-1:0] rs_resv_ctx,
    output wire [            4:0] rs_resv_warps,
    output wire [            8:0] rs_resv_blocks,
    output wire                   rs_place_valid,
    input  wire                   rs_place_ready,
    output wire [ `CEU_CTX_W-1:0] rs_place_ctx,
    output wire [`CEU_NBLK_W-1:0] rs_place_blocks,
    output wire                   rs_place_first,
    output wire [            4:0] rs_place_wg_warps,
    input  wire                   rs_slot_valid,
    input  wire [`CEU_SLOT_W-1:0] rs_slot,
    output wire                   rs_reg_valid,
    input  wire                   rs_reg_ready,
    output wire [`CEU_SLOT_W-1:0] rs_reg_slot,
    output wire [ `CEU_REG_W-1:0] rs_reg_index,
    output wire [`CEU_LINE_W-1:0] rs_reg_data,
    output wire                   rs_launch_valid,
    input  wire                   rs_launch_ready,
    output wire [`CEU_SLOT_W-1:0] rs_launch_slot,
    output wire [  `CEU_PC_W-1:0] rs_launch_pc,
    output wire [           15:0] rs_launch_mask,
    output wire [           15:0] rs_launch_tag,

    // SIMT control
    output wire                   st_ld_valid,
    input  wire                   st_ld_ready,
    output wire [`CEU_SLOT_W-1:0] st_ld_slot,
    output wire [           63:0] st_ld_preds,
    output wire [            4:0] st_ld_depth,
    output wire [           15:0] st_ld_loop,
    output wire [           15:0] st_ld_else,
    output wire [          255:0] st_ld_entry,
    output wire [          255:0] st_ld_other
);

  localparam CTXS = `CEU_CONTEXTS;
  localparam CTX_W = `CEU_CTX_W;
  localparam PST_W = `CEU_PST_W;
  localparam NBLK_W = `CEU_NBLK_W;
  localparam DIR_W = WARPS * NBLK_W;
  localparam TAG_W = `CEU_AXI_TAG_W;
  localparam RING_W = $clog2(RING_LINES);
  localparam LINES_W = 12;
  localparam LINE_ADDR_W = `CEU_AXI_ADDR_W - 6;
  localparam OUT_W = RING_W + 2;
  localparam LAUNCH = 4;
  localparam LAUNCH_W = 2;
  localparam [TAG_W-1:0] HEADER_TAG = {1'b1, {(TAG_W - 1) {1'b0}}};
  localparam [LINES_W-1:0] ONE_LINE = 1;
  localparam [LINES_W-1:0] TWO_LINES = 2;
  localparam [LINES_W-1:0] RING_ONE_FREE = RING_LINES[LINES_W-1:0] - ONE_LINE;
  localparam [LINES_W-1:0] RING_TWO_FREE = RING_LINES[LINES_W-1:0] - TWO_LINES;

  // Job states
  localparam [2:0] JOB_IDLE = 3'd0;
  localparam [2:0] JOB_HDR_READ = 3'd1;
  localparam [2:0] JOB_HDR_CHECK = 3'd2;
  localparam [2:0] JOB_HDR_RESV = 3'd3;
  localparam [2:0] JOB_REC = 3'd4;

  reg [2:0] job_state_reg;
  reg [CTX_W-1:0] job_ctx_reg;
  reg [LINE_ADDR_W-1:0] job_header_reg;
  reg [4:0] job_quota_warps_reg;
  reg [8:0] job_quota_blocks_reg;
  reg [4:0] job_warps_reg;
  reg [DIR_W-1:0] job_dir_reg;
  reg [WARPS-1:0] job_first_reg;
  reg [LINES_W-1:0] job_lines_reg;
  reg [LINE_ADDR_W-1:0] job_records_reg;
  reg rec_begin_reg;
  reg abort_reg;
  reg stop_reg;
  reg halt_reg;
  reg hdr_issue_reg;

  reg hdr_done_reg;
  reg rec_done_reg;
  reg [CTXS-1:0] resume_done_reg;
  reg fault_valid_reg;
  reg [CTX_W-1:0] fault_ctx_reg;
  reg [`CEU_AXI_ADDR_W-1:0] fault_addr_reg;

  // Kept header data of each context between its two phases
  reg [4:0] ctx_warps_reg[0:CTXS-1];
  reg [DIR_W-1:0] ctx_dir_reg[0:CTXS-1];
  reg [WARPS-1:0] ctx_first_reg[0:CTXS-1];
  reg [LINES_W-1:0] ctx_lines_reg[0:CTXS-1];
  reg [LINE_ADDR_W-1:0] ctx_records_reg[0:CTXS-1];

  wire hdr_check_done;
  wire hdr_check_ok;
  wire [4:0] hdr_warps;
  wire [8:0] hdr_blocks;
  wire [DIR_W-1:0] hdr_dir;
  wire [WARPS-1:0] hdr_first;
  wire [LINES_W-1:0] hdr_lines;

  wire ring_head_valid;
  wire ring_head_error;
  wire ring_pop;
  wire [`CEU_LINE_W-1:0] ring_pop_data;
  wire [LINES_W-1:0] ring_pop_count;

  wire [4:0] placed_count;
  wire [4:0] slot_count;
  wire [WARPS*`CEU_SLOT_W-1:0] slot_table;
  wire [WARPS*5-1:0] wg_table;

  wire drain_fault;
  wire [LINES_W-1:0] drain_fault_line;
  wire launched_all;

  wire idle = (job_state_reg == JOB_IDLE);
  wire running = (job_state_reg == JOB_REC) && !rec_begin_reg;
  wire [PST_W-1:0] job_pstate = ctx_pstate[PST_W*job_ctx_reg+:PST_W];

  // -----------------------------------------------------------------------
  // Landing register
  // -----------------------------------------------------------------------

  reg land_valid_reg;
  reg land_header_reg;
  reg land_error_reg;
  reg [RING_W-1:0] land_entry_reg;
  reg [`CEU_LINE_W-1:0] land_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      land_valid_reg <= 1'b0;
    end else begin
      land_valid_reg <= cs_rd_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (cs_rd_rsp_valid) begin
      land_header_reg <= cs_rd_rsp_tag[TAG_W-1];
      land_error_reg  <= cs_rd_rsp_resp[1];
      land_entry_reg  <= cs_rd_rsp_tag[RING_W-1:0] + {{(RING_W - 1) {1'b0}}, cs_rd_rsp_half};
      land_data_reg   <= cs_rd_rsp_data;
    end
  end

  wire header_landed = land_valid_reg && land_header_reg && (job_state_reg == JOB_HDR_READ);
  wire record_landed = land_valid_reg && !land_header_reg && running && !stop_reg;

  // -----------------------------------------------------------------------
  // Read issue
  // -----------------------------------------------------------------------

  reg [1:0] cmd_count_reg;
  reg [TAG_W-1:0] cmd_tag_reg[0:1];
  reg [LINE_ADDR_W-1:0] cmd_line_reg[0:1];
  reg [1:0] cmd_pair_reg;
  reg [LINES_W-1:0] issue_count_reg;
  reg [LINE_ADDR_W-1:0] issue_line_reg;
  reg [OUT_W-1:0] outstanding_reg;

  // Queue two commands, so that the walker decides from registers and not
  // from cs_rd_cmd_ready
  wire [LINES_W-1:0] lines_left = job_lines_reg - issue_count_reg;
  wire [LINES_W-1:0] ring_used = issue_count_reg - ring_pop_count;
  wire issue_pair = !issue_line_reg[0] && (lines_left > 1);
  wire issue_room = issue_pair ? (ring_used <= RING_TWO_FREE) : (ring_used <= RING_ONE_FREE);
  wire issue_go = running && !stop_reg && !halt_reg && (lines_left != 0) && issue_room;
  wire cmd_free = (cmd_count_reg != 2'd2);
  wire load_header = hdr_issue_reg && cmd_free;
  wire load_record = issue_go && cmd_free && !hdr_issue_reg;
  wire cmd_push = load_header || load_record;
  wire cmd_take = cs_rd_cmd_valid && cs_rd_cmd_ready;
  wire [1:0] cmd_left = cmd_count_reg - {1'b0, cmd_take};
  wire [RING_W-1:0] issue_entry = issue_count_reg[RING_W-1:0];
  wire [LINES_W-1:0] issue_step = issue_pair ? TWO_LINES : ONE_LINE;
  wire [TAG_W-1:0] push_tag = load_header ? HEADER_TAG : {{(TAG_W - RING_W) {1'b0}}, issue_entry};
  wire [LINE_ADDR_W-1:0] push_line = load_header ? job_header_reg : issue_line_reg;
  wire push_pair = !load_header && issue_pair;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_count_reg <= 2'd0;
    end else begin
      cmd_count_reg <= cmd_left + {1'b0, cmd_push};
    end
  end

  always @(posedge clk) begin
    if (cmd_push && (cmd_left == 2'd0)) begin
      cmd_tag_reg[0]  <= push_tag;
      cmd_line_reg[0] <= push_line;
      cmd_pair_reg[0] <= push_pair;
    end else if (cmd_take) begin
      cmd_tag_reg[0]  <= cmd_tag_reg[1];
      cmd_line_reg[0] <= cmd_line_reg[1];
      cmd_pair_reg[0] <= cmd_pair_reg[1];
    end
    if (cmd_push && (cmd_left == 2'd1)) begin
      cmd_tag_reg[1]  <= push_tag;
      cmd_line_reg[1] <= push_line;
      cmd_pair_reg[1] <= push_pair;
    end
  end

  // Step through the record lines
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_count_reg <= {LINES_W{1'b0}};
    end else if (rec_start && idle) begin
      issue_count_reg <= {LINES_W{1'b0}};
    end else if (load_record) begin
      issue_count_reg <= issue_count_reg + issue_step;
    end
  end

  always @(posedge clk) begin
    if (rec_start && idle) begin
      issue_line_reg <= ctx_records_reg[rec_ctx];
    end else if (load_record) begin
      issue_line_reg <= issue_line_reg + {{(LINE_ADDR_W - LINES_W) {1'b0}}, issue_step};
    end
  end

  // Count lines from the load of their command, which is never withdrawn
  wire [OUT_W-1:0] lines_requested = load_header ? {{(OUT_W - 1) {1'b0}}, 1'b1} :
      (load_record ? issue_step[OUT_W-1:0] : {OUT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {OUT_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + lines_requested - {{(OUT_W - 1) {1'b0}}, land_valid_reg};
    end
  end

  assign cs_rd_cmd_valid = (cmd_count_reg != 2'd0);
  assign cs_rd_cmd_tag   = cmd_tag_reg[0];
  assign cs_rd_cmd_addr  = {cmd_line_reg[0], 6'd0};
  assign cs_rd_cmd_pair  = cmd_pair_reg[0];
  assign cs_rd_cmd_ctx   = job_ctx_reg;

  // -----------------------------------------------------------------------
  // Job control
  // -----------------------------------------------------------------------

  wire header_fault = header_landed && land_error_reg && !abort_reg;
  wire check_fault = (job_state_reg == JOB_HDR_CHECK) && hdr_check_done && !hdr_check_ok &&
      !abort_reg;
  wire check_pass = (job_state_reg == JOB_HDR_CHECK) && hdr_check_done && hdr_check_ok &&
      !abort_reg;
  wire record_fault = running && !stop_reg && drain_fault;
  wire resv_take = rs_resv_valid && rs_resv_ready;
  wire header_end = (header_landed && (land_error_reg || abort_reg)) ||
      ((job_state_reg == JOB_HDR_CHECK) && hdr_check_done &&
      (abort_reg || !hdr_check_ok || (hdr_warps == 5'd0))) ||
      ((job_state_reg == JOB_HDR_RESV) && (resv_take || abort_reg));
  wire records_whole = running && !stop_reg && !abort_reg && launched_all;
  wire records_drained = running && stop_reg && (outstanding_reg == {OUT_W{1'b0}}) &&
      (slot_count == placed_count);
  wire records_end = records_whole || records_drained;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_state_reg <= JOB_IDLE;
    end else begin
      case (job_state_reg)
        JOB_IDLE: begin
          if (hdr_start) begin
            job_state_reg <= JOB_HDR_READ;
          end else if (rec_start) begin
            job_state_reg <= JOB_REC;
          end
        end
        JOB_HDR_READ: begin
          if (header_end) begin
            job_state_reg <= JOB_IDLE;
          end else if (header_landed) begin
            job_state_reg <= JOB_HDR_CHECK;
          end
        end
        JOB_HDR_CHECK: begin
          if (header_end) begin
            job_state_reg <= JOB_IDLE;
          end else if (check_pass) begin
            job_state_reg <= JOB_HDR_RESV;
          end
        end
        JOB_HDR_RESV: begin
          if (header_end) begin
            job_state_reg <= JOB_IDLE;
          end
        end
        JOB_REC: begin
          if (records_end) begin
            job_state_reg <= JOB_IDLE;
          end
        end
        default: job_state_reg <= JOB_IDLE;
      endcase
    end
  end

  // Take the job's fields
  always @(posedge clk) begin
    if (idle && hdr_start) begin
      job_ctx_reg <= hdr_ctx;
      job_header_reg <= hdr_base[`CEU_AXI_ADDR_W-1:6];
      job_quota_warps_reg <= hdr_quota_warps;
      job_quota_blocks_reg <= hdr_quota_blocks;
    end else if (idle && rec_start) begin
      job_ctx_reg <= rec_ctx;
      job_warps_reg <= ctx_warps_reg[rec_ctx];
      job_dir_reg <= ctx_dir_reg[rec_ctx];
      job_first_reg <= ctx_first_reg[rec_ctx];
      job_lines_reg <= ctx_lines_reg[rec_ctx];
      job_records_reg <= ctx_records_reg[rec_ctx];
    end
  end

  // Stop when the context leaves RESUMING or a line fails. The state is
  // compared in a register, so the stop follows a state change by two cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_reg <= 1'b0;
      stop_reg <= 1'b0;
      halt_reg <= 1'b0;
      rec_begin_reg <= 1'b0;
      hdr_issue_reg <= 1'b0;
    end else begin
      abort_reg <= !idle && (job_pstate != `CEU_PST_RESUMING);
      rec_begin_reg <= idle && !hdr_start && rec_start;
      if (idle && (hdr_start || rec_start)) begin
        stop_reg <= 1'b0;
        halt_reg <= 1'b0;
      end else begin
        if (running && (abort_reg || drain_fault)) begin
          stop_reg <= 1'b1;
        end
        if (record_landed && land_error_reg) begin
          halt_reg <= 1'b1;
        end
      end
      if (idle && hdr_start) begin
        hdr_issue_reg <= 1'b1;
      end else if (load_header) begin
        hdr_issue_reg <= 1'b0;
      end
    end
  end

  // Keep the checked header for the records phase
  integer ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin
        ctx_warps_reg[ctx] <= 5'd0;
      end
    end else if (check_pass) begin
      ctx_warps_reg[job_ctx_reg] <= hdr_warps;
    end
  end

  always @(posedge clk) begin
    if (check_pass) begin
      ctx_dir_reg[job_ctx_reg] <= hdr_dir;
      ctx_first_reg[job_ctx_reg] <= hdr_first;
      ctx_lines_reg[job_ctx_reg] <= hdr_lines;
      ctx_records_reg[job_ctx_reg] <= job_header_reg + 1'b1;
    end
  end

  // Done pulses and the fault report
  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_done_reg <= 1'b0;
      rec_done_reg <= 1'b0;
      resume_done_reg <= {CTXS{1'b0}};
      fault_valid_reg <= 1'b0;
    end else begin
      hdr_done_reg <= !idle && (job_state_reg != JOB_REC) && header_end;
      rec_done_reg <= (job_state_reg == JOB_REC) && records_end;
      resume_done_reg <= {CTXS{1'b0}};
      if (check_pass && (hdr_warps == 5'd0)) begin
        resume_done_reg[job_ctx_reg] <= 1'b1;
      end
      if (records_whole && (job_warps_reg != 5'd0)) begin
        resume_done_reg[job_ctx_reg] <= 1'b1;
      end
      fault_valid_reg <= header_fault || check_fault || record_fault;
    end
  end

  wire [LINE_ADDR_W-1:0] record_fault_line = job_records_reg +
      {{(LINE_ADDR_W - LINES_W) {1'b0}}, drain_fault_line};

  always @(posedge clk) begin
    if (header_fault || check_fault) begin
      fault_ctx_reg  <= job_ctx_reg;
      fault_addr_reg <= {job_header_reg, 6'd0};
    end else if (record_fault) begin
      fault_ctx_reg  <= job_ctx_reg;
      fault_addr_reg <= {record_fault_line, 6'd0};
    end
  end

  assign hdr_done = hdr_done_reg;
  assign rec_done = rec_done_reg;
  assign resume_done = resume_done_reg;
  assign fault_valid = fault_valid_reg;
  assign fault_report[`CEU_FREP_CODE] = `CEU_FAULT_RESTORE;
  assign fault_report[`CEU_FREP_CTX] = fault_ctx_reg;
  assign fault_report[`CEU_FREP_SLOT] = {`CEU_SLOT_W{1'b0}};
  assign fault_report[`CEU_FREP_PC] = {`CEU_PC_W{1'b0}};
  assign fault_report[`CEU_FREP_ADDR] = fault_addr_reg;

  genvar owner;
  generate
    for (owner = 0; owner < CTXS; owner = owner + 1) begin : g_busy
      assign busy[owner] = !idle && (job_ctx_reg == owner);
    end
  endgenerate

  // Reservation request
  assign rs_resv_valid  = (job_state_reg == JOB_HDR_RESV) && !abort_reg;
  assign rs_resv_ctx    = job_ctx_reg;
  assign rs_resv_warps  = hdr_warps;
  assign rs_resv_blocks = hdr_blocks;

  // -----------------------------------------------------------------------
  // Parts
  // -----------------------------------------------------------------------

  ceu_ctxsave_rs_hdr #(
      .WARPS  (WARPS),
      .LINES_W(LINES_W)
  ) u_hdr (
      .clk         (clk),
      .rst_n       (rst_n),
      .line_valid  (header_landed && !land_error_reg && !abort_reg),
      .line_data   (land_data_reg),
      .line_ctx    (job_ctx_reg),
      .quota_warps (job_quota_warps_reg),
      .quota_blocks(job_quota_blocks_reg),
      .check_done  (hdr_check_done),
      .check_ok    (hdr_check_ok),
      .hdr_warps   (hdr_warps),
      .hdr_blocks  (hdr_blocks),
      .hdr_dir     (hdr_dir),
      .hdr_first   (hdr_first),
      .hdr_lines   (hdr_lines)
  );

  ceu_ctxsave_rs_land #(
      .RING_LINES(RING_LINES),
      .RING_W    (RING_W),
      .LINES_W   (LINES_W)
  ) u_land (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (rec_begin_reg),
      .wr_valid  (record_landed),
      .wr_entry  (land_entry_reg),
      .wr_error  (land_error_reg),
      .wr_data   (land_data_reg),
      .head_valid(ring_head_valid),
      .head_error(ring_head_error),
      .pop       (ring_pop),
      .pop_data  (ring_pop_data),
      .pop_count (ring_pop_count)
  );

  ceu_ctxsave_rs_place #(
      .WARPS(WARPS)
  ) u_place (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (rec_begin_reg),
      .stop             (stop_reg || !running),
      .job_ctx          (job_ctx_reg),
      .job_warps        (job_warps_reg),
      .job_dir          (job_dir_reg),
      .job_first        (job_first_reg),
      .rs_place_valid   (rs_place_valid),
      .rs_place_ready   (rs_place_ready),
      .rs_place_ctx     (rs_place_ctx),
      .rs_place_blocks  (rs_place_blocks),
      .rs_place_first   (rs_place_first),
      .rs_place_wg_warps(rs_place_wg_warps),
      .rs_slot_valid    (rs_slot_valid),
      .rs_slot          (rs_slot),
      .placed_count     (placed_count),
      .slot_count       (slot_count),
      .slot_table       (slot_table),
      .wg_table         (wg_table)
  );

  ceu_ctxsave_rs_drain #(
      .WARPS   (WARPS),
      .LAUNCH  (LAUNCH),
      .LAUNCH_W(LAUNCH_W),
      .LINES_W (LINES_W)
  ) u_drain (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (rec_begin_reg),
      .stop           (stop_reg || !running),
      .job_warps      (job_warps_reg),
      .job_dir        (job_dir_reg),
      .slot_count     (slot_count),
      .slot_table     (slot_table),
      .wg_table       (wg_table),
      .head_valid     (ring_head_valid),
      .head_error     (ring_head_error),
      .pop            (ring_pop),
      .pop_data       (ring_pop_data),
      .fault          (drain_fault),
      .fault_line     (drain_fault_line),
      .rs_reg_valid   (rs_reg_valid),
      .rs_reg_ready   (rs_reg_ready),
      .rs_reg_slot    (rs_reg_slot),
      .rs_reg_index   (rs_reg_index),
      .rs_reg_data    (rs_reg_data),
      .st_ld_valid    (st_ld_valid),
      .st_ld_ready    (st_ld_ready),
      .st_ld_slot     (st_ld_slot),
      .st_ld_preds    (st_ld_preds),
      .st_ld_depth    (st_ld_depth),
      .st_ld_loop     (st_ld_loop),
      .st_ld_else     (st_ld_else),
      .st_ld_entry    (st_ld_entry),
      .st_ld_other    (st_ld_other),
      .rs_launch_valid(rs_launch_valid),
      .rs_launch_ready(rs_launch_ready),
      .rs_launch_slot (rs_launch_slot),
      .rs_launch_pc   (rs_launch_pc),
      .rs_launch_mask (rs_launch_mask),
      .rs_launch_tag  (rs_launch_tag),
      .launched_all   (launched_all)
  );

endmodule
