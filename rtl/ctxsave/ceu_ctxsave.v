// Context save and restore engine

`include "ceu_defs.vh"

module ceu_ctxsave (
    input wire clk,
    input wire rst_n,

    // Control block
    input  wire [     `CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,
    input  wire [`CEU_CONTEXTS*`CEU_AXI_ADDR_W-1:0] cfg_save_base,
    input  wire [              `CEU_CONTEXTS*5-1:0] cfg_quota_warps,
    input  wire [              `CEU_CONTEXTS*9-1:0] cfg_quota_blocks,
    input  wire [                `CEU_CONTEXTS-1:0] cs_preempt_req,
    input  wire [                `CEU_CONTEXTS-1:0] cs_resume_req,
    output wire [                `CEU_CONTEXTS-1:0] cs_save_done,
    output wire [            `CEU_SAVE_BYTES_W-1:0] cs_save_bytes,
    output wire [                `CEU_CONTEXTS-1:0] cs_resume_done,
    output wire [                `CEU_CONTEXTS-1:0] cs_ctx_busy,
    output wire                                     fault_valid,
    output wire [                  `CEU_FREP_W-1:0] fault_report,

    // Quiescence
    input  wire [   `CEU_WARPS-1:0] sb_idle,
    input  wire [   `CEU_WARPS-1:0] sb_quiet,
    input  wire [   `CEU_WARPS-1:0] bar_wait,
    input  wire [`CEU_CONTEXTS-1:0] lsu_ctx_busy,
    input  wire [`CEU_CONTEXTS-1:0] msg_ctx_busy,
    input  wire [`CEU_CONTEXTS-1:0] fetch_busy,
    input  wire [`CEU_CONTEXTS-1:0] disp_quiet,
    output wire [`CEU_CONTEXTS-1:0] bar_withdraw,

    // Warp table
    input wire [            `CEU_WARPS-1:0] warp_valid,
    input wire [ `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input wire [`CEU_WARPS*`CEU_NBLK_W-1:0] warp_blocks,
    input wire [            `CEU_MAP_W-1:0] warp_map,
    input wire [         `CEU_WARPS*16-1:0] warp_tag,
    input wire [          `CEU_WARPS*4-1:0] warp_wg,
    input wire [            `CEU_WARPS-1:0] head_valid,
    input wire [  `CEU_WARPS*`CEU_PC_W-1:0] head_pc,
    input wire [  `CEU_WARPS*`CEU_PC_W-1:0] warp_pc,

    // SIMT control read port
    output wire                     st_rd_valid,
    input  wire                     st_rd_ready,
    output wire [  `CEU_SLOT_W-1:0] st_rd_slot,
    input  wire                     st_rd_done,
    input  wire [`CEU_CHANNELS-1:0] st_active,
    input  wire [             63:0] st_preds,
    input  wire [              4:0] st_depth,
    input  wire [             15:0] st_loop,
    input  wire [             15:0] st_else,
    input  wire [            255:0] st_entry,
    input  wire [            255:0] st_other,
    input  wire                     st_bar,
    input  wire [    `CEU_PC_W-1:0] st_bar_pc,

    // SIMT control load port
    output wire                   st_ld_valid,
    input  wire                   st_ld_ready,
    output wire [`CEU_SLOT_W-1:0] st_ld_slot,
    output wire [           63:0] st_ld_preds,
    output wire [            4:0] st_ld_depth,
    output wire [           15:0] st_ld_loop,
    output wire [           15:0] st_ld_else,
    output wire [          255:0] st_ld_entry,
    output wire [          255:0] st_ld_other,

    // Register save reads
    output wire                             sv_rd_req,
    output wire [                      1:0] sv_rd_bank,
    output wire [           `CEU_ROW_W-1:0] sv_rd_row,
    input  wire [           `CEU_BANKS-1:0] rf_rd_gnt,
    input  wire [`CEU_BANKS*`CEU_VEC_W-1:0] rf_rd_data,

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
    input  wire [                1:0] cs_rd_rsp_resp,

    // Image writes
    output wire                       cs_wr_cmd_valid,
    input  wire                       cs_wr_cmd_ready,
    output wire [ `CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag,
    output wire [`CEU_AXI_ADDR_W-1:0] cs_wr_cmd_addr,
    output wire [    `CEU_LINE_W-1:0] cs_wr_cmd_data,
    output wire [     `CEU_CTX_W-1:0] cs_wr_cmd_ctx,
    input  wire                       cs_wr_rsp_valid,
    input  wire [ `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    input  wire [                1:0] cs_wr_rsp_resp,

    // Restore to dispatch
    output wire                     rs_resv_valid,
    input  wire                     rs_resv_ready,
    output wire [   `CEU_CTX_W-1:0] rs_resv_ctx,
    output wire [              4:0] rs_resv_warps,
    output wire [              8:0] rs_resv_blocks,
    input  wire [`CEU_CONTEXTS-1:0] rs_resv_whole,
    output wire                     rs_place_valid,
    input  wire                     rs_place_ready,
    output wire [   `CEU_CTX_W-1:0] rs_place_ctx,
    output wire [  `CEU_NBLK_W-1:0] rs_place_blocks,
    output wire                     rs_place_first,
    output wire [              4:0] rs_place_wg_warps,
    input  wire                     rs_slot_valid,
    input  wire [  `CEU_SLOT_W-1:0] rs_slot,
    output wire                     rs_reg_valid,
    input  wire                     rs_reg_ready,
    output wire [  `CEU_SLOT_W-1:0] rs_reg_slot,
    output wire [   `CEU_REG_W-1:0] rs_reg_index,
    output wire [   `CEU_VEC_W-1:0] rs_reg_data,
    output wire                     rs_launch_valid,
    input  wire                     rs_launch_ready,
    output wire [  `CEU_SLOT_W-1:0] rs_launch_slot,
    output wire [    `CEU_PC_W-1:0] rs_launch_pc,
    output wire [`CEU_CHANNELS-1:0] rs_launch_mask,
    output wire [             15:0] rs_launch_tag
);

  localparam CTXS = `CEU_CONTEXTS;
  localparam CTX_W = `CEU_CTX_W;
  localparam WARPS = `CEU_WARPS;
  localparam PST_W = `CEU_PST_W;
  localparam ADDR_W = `CEU_AXI_ADDR_W;
  localparam FREP_W = `CEU_FREP_W;

  // Job kinds
  localparam [1:0] JOB_SAVE = 2'd0;
  localparam [1:0] JOB_HEADER = 2'd1;
  localparam [1:0] JOB_RECORDS = 2'd2;

  // Register the reset
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  // ---------------------------------------------------------------------
  // Context states
  // ---------------------------------------------------------------------

  wire [CTXS-1:0] preempting;
  wire [CTXS-1:0] resuming;
  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_state
      assign preempting[ctx] = (ctx_pstate[PST_W*ctx+:PST_W] == `CEU_PST_PREEMPTING);
      assign resuming[ctx]   = (ctx_pstate[PST_W*ctx+:PST_W] == `CEU_PST_RESUMING);
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Quiescence
  // ---------------------------------------------------------------------

  wire [WARPS-1:0] warp_quiet = sb_idle | (sb_quiet & bar_wait);
  wire [ CTXS-1:0] quiet_now;
  wire [ CTXS-1:0] save_waiting;
  reg  [ CTXS-1:0] quiet_reg;
  reg  [ CTXS-1:0] quiet_prev_reg;

  genvar warp;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_quiet
      wire [WARPS-1:0] warp_loud;

      for (warp = 0; warp < WARPS; warp = warp + 1) begin : g_warp
        assign warp_loud[warp] = warp_valid[warp] &&
            (warp_ctx[CTX_W*warp+:CTX_W] == ctx) && !warp_quiet[warp];
      end
      assign quiet_now[ctx] = (warp_loud == {WARPS{1'b0}}) && !lsu_ctx_busy[ctx] &&
          !msg_ctx_busy[ctx] && !fetch_busy[ctx] && disp_quiet[ctx];
    end
  endgenerate

  // Sample only while a save of the context waits, two cycles in a row
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      quiet_reg      <= {CTXS{1'b0}};
      quiet_prev_reg <= {CTXS{1'b0}};
    end else begin
      quiet_reg      <= quiet_now & save_waiting;
      quiet_prev_reg <= quiet_reg & save_waiting;
    end
  end

  wire [CTXS-1:0] quiescent = quiet_reg & quiet_prev_reg;

  // ---------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------

  // One job per context at most, so each context holds its own entry.
  // older_reg[CTXS*c+d] is set when the job of context d is older than
  // that of context c.
  reg [CTXS-1:0] pending_reg;
  reg [2*CTXS-1:0] kind_reg;
  reg [CTXS*CTXS-1:0] older_reg;
  reg [CTXS-1:0] await_records_reg;
  reg active_reg;
  reg [CTX_W-1:0] active_ctx_reg;
  reg [1:0] active_kind_reg;

  wire save_end;
  wire save_ok;
  wire [`CEU_SAVE_BYTES_W-1:0] save_bytes;
  wire header_done;
  wire records_done;
  wire [CTXS-1:0] restore_busy;

  wire [CTXS-1:0] push_records = await_records_reg & rs_resv_whole & resuming & ~pending_reg;
  wire [CTXS-1:0] push = (cs_preempt_req | cs_resume_req | push_records) & ~pending_reg;
  wire [CTXS-1:0] active_mask = {{(CTXS - 1) {1'b0}}, active_reg} << active_ctx_reg;
  wire [CTXS-1:0] stale;
  wire [CTXS-1:0] head;
  wire [CTXS-1:0] head_ready;

  wire finish = active_reg && ((active_kind_reg == JOB_SAVE) ? save_end :
      (active_kind_reg == JOB_HEADER) ? header_done : records_done);
  wire [CTXS-1:0] finish_mask = {{(CTXS - 1) {1'b0}}, finish} << active_ctx_reg;

  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_job
      wire [1:0] kind = kind_reg[2*ctx+:2];

      // Drop a queued job whose context has left the state it was queued for
      assign stale[ctx] = pending_reg[ctx] && !active_mask[ctx] &&
          ((kind == JOB_SAVE) ? !preempting[ctx] : !resuming[ctx]);
      assign save_waiting[ctx] = pending_reg[ctx] && !active_mask[ctx] && (kind == JOB_SAVE);
      assign head[ctx] = pending_reg[ctx] && ((pending_reg & older_reg[CTXS*ctx+:CTXS]) == {CTXS{1'b0}});
      assign head_ready[ctx] = head[ctx] && !stale[ctx] && ((kind != JOB_SAVE) || quiescent[ctx]);
    end
  endgenerate

  // Enter and leave the queue
  integer entry;
  integer other;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      pending_reg <= {CTXS{1'b0}};
      kind_reg    <= {(2 * CTXS) {1'b0}};
      older_reg   <= {(CTXS * CTXS) {1'b0}};
    end else begin
      for (entry = 0; entry < CTXS; entry = entry + 1) begin
        if (push[entry]) begin
          pending_reg[entry] <= 1'b1;
          kind_reg[2*entry+:2] <= cs_preempt_req[entry] ? JOB_SAVE :
              cs_resume_req[entry] ? JOB_HEADER : JOB_RECORDS;
          for (other = 0; other < CTXS; other = other + 1) begin
            older_reg[CTXS*entry+other] <= pending_reg[other] || (push[other] && (other < entry));
          end
        end else begin
          if (stale[entry] || finish_mask[entry]) begin
            pending_reg[entry] <= 1'b0;
          end
          for (other = 0; other < CTXS; other = other + 1) begin
            if (push[other]) begin
              older_reg[CTXS*entry+other] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Pick the head once it may start
  reg [CTX_W-1:0] head_ctx;
  integer pick;

  always @* begin
    head_ctx = {CTX_W{1'b0}};
    for (pick = CTXS - 1; pick >= 0; pick = pick - 1) begin
      if (head_ready[pick]) begin
        head_ctx = pick[CTX_W-1:0];
      end
    end
  end

  wire begin_job = !active_reg && (head_ready != {CTXS{1'b0}});
  wire [1:0] head_kind = kind_reg[2*head_ctx+:2];

  reg save_start_reg;
  reg header_start_reg;
  reg records_start_reg;
  reg [CTXS-1:0] bar_withdraw_reg;

  // Start one job at a time
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      active_reg        <= 1'b0;
      active_ctx_reg    <= {CTX_W{1'b0}};
      active_kind_reg   <= JOB_SAVE;
      save_start_reg    <= 1'b0;
      header_start_reg  <= 1'b0;
      records_start_reg <= 1'b0;
      bar_withdraw_reg  <= {CTXS{1'b0}};
    end else begin
      save_start_reg    <= begin_job && (head_kind == JOB_SAVE);
      header_start_reg  <= begin_job && (head_kind == JOB_HEADER);
      records_start_reg <= begin_job && (head_kind == JOB_RECORDS);
      bar_withdraw_reg  <= (begin_job && (head_kind == JOB_SAVE)) ? head_ready : {CTXS{1'b0}};
      if (begin_job) begin
        active_reg      <= 1'b1;
        active_ctx_reg  <= head_ctx;
        active_kind_reg <= head_kind;
      end else if (finish) begin
        active_reg <= 1'b0;
      end
    end
  end

  // Wait for the reservation after a header
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      await_records_reg <= {CTXS{1'b0}};
    end else begin
      await_records_reg <= (await_records_reg | ((finish && (active_kind_reg == JOB_HEADER)) ?
          finish_mask : {CTXS{1'b0}})) & ~push_records & resuming;
    end
  end

  assign bar_withdraw = bar_withdraw_reg;

  // ---------------------------------------------------------------------
  // Save stream
  // ---------------------------------------------------------------------

  wire [ADDR_W-1:0] active_base = cfg_save_base[ADDR_W*active_ctx_reg+:ADDR_W];
  reg save_stop_reg;

  // Register the stop, which would otherwise reach the write command enables
  // from the control block's state in one cycle
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      save_stop_reg <= 1'b0;
    end else begin
      save_stop_reg <= active_reg && (active_kind_reg == JOB_SAVE) && !preempting[active_ctx_reg];
    end
  end
  wire save_fault_valid;
  wire [FREP_W-1:0] save_fault_report;
  // The job's busy level is the engine's own active flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire save_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Promise a save read in a cycle in which its bank takes reads. The
  // request comes from a register and the grants from the register file's
  // registers, so the promise is formed here rather than in a unit upstream.
  wire save_read_promised = sv_rd_req & rf_rd_gnt[sv_rd_bank];

  ceu_ctxsave_save u_save (
      .clk            (clk),
      .rst_n          (rst_n_reg),
      .start          (save_start_reg),
      .start_ctx      (active_ctx_reg),
      .start_base     (active_base),
      .stop           (save_stop_reg),
      .job_end        (save_end),
      .job_ok         (save_ok),
      .job_bytes      (save_bytes),
      .busy           (save_busy),
      .fault_valid    (save_fault_valid),
      .fault_report   (save_fault_report),
      .warp_valid     (warp_valid),
      .warp_ctx       (warp_ctx),
      .warp_blocks    (warp_blocks),
      .warp_map       (warp_map),
      .warp_tag       (warp_tag),
      .warp_wg        (warp_wg),
      .head_valid     (head_valid),
      .head_pc        (head_pc),
      .warp_pc        (warp_pc),
      .st_rd_valid    (st_rd_valid),
      .st_rd_ready    (st_rd_ready),
      .st_rd_slot     (st_rd_slot),
      .st_rd_done     (st_rd_done),
      .st_active      (st_active),
      .st_preds       (st_preds),
      .st_depth       (st_depth),
      .st_loop        (st_loop),
      .st_else        (st_else),
      .st_entry       (st_entry),
      .st_other       (st_other),
      .st_bar         (st_bar),
      .st_bar_pc      (st_bar_pc),
      .sv_rd_req      (sv_rd_req),
      .sv_rd_bank     (sv_rd_bank),
      .sv_rd_row      (sv_rd_row),
      .sv_rd_gnt      (save_read_promised),
      .rf_rd_data     (rf_rd_data),
      .cs_wr_cmd_valid(cs_wr_cmd_valid),
      .cs_wr_cmd_ready(cs_wr_cmd_ready),
      .cs_wr_cmd_tag  (cs_wr_cmd_tag),
      .cs_wr_cmd_addr (cs_wr_cmd_addr),
      .cs_wr_cmd_data (cs_wr_cmd_data),
      .cs_wr_cmd_ctx  (cs_wr_cmd_ctx),
      .cs_wr_rsp_valid(cs_wr_rsp_valid),
      .cs_wr_rsp_tag  (cs_wr_rsp_tag),
      .cs_wr_rsp_resp (cs_wr_rsp_resp)
  );

  // Report a finished save to the control block
  reg [CTXS-1:0] save_done_reg;
  reg [`CEU_SAVE_BYTES_W-1:0] save_bytes_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      save_done_reg  <= {CTXS{1'b0}};
      save_bytes_reg <= {`CEU_SAVE_BYTES_W{1'b0}};
    end else begin
      // A save whose context leaves PREEMPTING in its last cycle has lost to a kill
      save_done_reg <= (active_reg && (active_kind_reg == JOB_SAVE) && save_ok &&
          preempting[active_ctx_reg]) ? finish_mask : {CTXS{1'b0}};
      if (save_ok) begin
        save_bytes_reg <= save_bytes;
      end
    end
  end

  assign cs_save_done  = save_done_reg;
  assign cs_save_bytes = save_bytes_reg;

  // ---------------------------------------------------------------------
  // Restore stream
  // ---------------------------------------------------------------------

  wire restore_fault_valid;
  wire [FREP_W-1:0] restore_fault_report;

  ceu_ctxsave_restore u_restore (
      .clk              (clk),
      .rst_n            (rst_n_reg),
      .ctx_pstate       (ctx_pstate),
      .hdr_start        (header_start_reg),
      .hdr_ctx          (active_ctx_reg),
      .hdr_base         (active_base),
      .hdr_quota_warps  (cfg_quota_warps[5*active_ctx_reg+:5]),
      .hdr_quota_blocks (cfg_quota_blocks[9*active_ctx_reg+:9]),
      .hdr_done         (header_done),
      .rec_start        (records_start_reg),
      .rec_ctx          (active_ctx_reg),
      .rec_done         (records_done),
      .resume_done      (cs_resume_done),
      .busy             (restore_busy),
      .fault_valid      (restore_fault_valid),
      .fault_report     (restore_fault_report),
      .cs_rd_cmd_valid  (cs_rd_cmd_valid),
      .cs_rd_cmd_ready  (cs_rd_cmd_ready),
      .cs_rd_cmd_tag    (cs_rd_cmd_tag),
      .cs_rd_cmd_addr   (cs_rd_cmd_addr),
      .cs_rd_cmd_pair   (cs_rd_cmd_pair),
      .cs_rd_cmd_ctx    (cs_rd_cmd_ctx),
      .cs_rd_rsp_valid  (cs_rd_rsp_valid),
      .cs_rd_rsp_tag    (cs_rd_rsp_tag),
      .cs_rd_rsp_half   (cs_rd_rsp_half),
      .cs_rd_rsp_data   (cs_rd_rsp_data),
      .cs_rd_rsp_resp   (cs_rd_rsp_resp),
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
      .st_ld_other      (st_ld_other)
  );

  // ---------------------------------------------------------------------
  // Busy levels and fault reports
  // ---------------------------------------------------------------------

  assign cs_ctx_busy = pending_reg | restore_busy;

  // Register one report per cycle, the save stream's first. Each stream
  // reports only while its own job is active, so the two never meet.
  reg fault_valid_reg;
  reg [FREP_W-1:0] fault_report_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      fault_valid_reg  <= 1'b0;
      fault_report_reg <= {FREP_W{1'b0}};
    end else begin
      fault_valid_reg  <= save_fault_valid || restore_fault_valid;
      fault_report_reg <= save_fault_valid ? save_fault_report : restore_fault_report;
    end
  end

  assign fault_valid  = fault_valid_reg;
  assign fault_report = fault_report_reg;

endmodule
