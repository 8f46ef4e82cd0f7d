// Preemption phases, errors and races

`include "ceu_defs.vh"

module ceu_preempt_flow_cov (
    input logic                                      clk,
    input logic                                      rst_n,
    // Core ports
    input logic                                      s_apb_psel,
    input logic                                      s_apb_penable,
    input logic                                      s_apb_pwrite,
    input logic [                 `CEU_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                                31:0] s_apb_pwdata,
    input logic                                      s_apb_pready,
    input logic                                      s_apb_pslverr,
    input logic                                      s_dispatch_tvalid,
    input logic                                      s_dispatch_tready,
    input logic [                               127:0] s_dispatch_tdata,
    input logic                                      s_dispatch_tlast,
    input logic                                      m_axi_mem_arvalid,
    input logic                                      m_axi_mem_arready,
    input logic [                 `CEU_AXI_ADDR_W-1:0] m_axi_mem_araddr,
    input logic                                      m_axi_mem_awvalid,
    input logic                                      m_axi_mem_awready,
    input logic [                 `CEU_AXI_ADDR_W-1:0] m_axi_mem_awaddr,
    // Control block
    input logic [      `CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,
    input logic [ `CEU_CONTEXTS*`CEU_AXI_ADDR_W-1:0] cfg_save_base,
    input logic [                 `CEU_CONTEXTS*5-1:0] cfg_quota_warps,
    input logic [                 `CEU_CONTEXTS*9-1:0] cfg_quota_blocks,
    input logic [                   `CEU_CONTEXTS-1:0] inval_req,
    input logic [                   `CEU_CONTEXTS-1:0] ifetch_inval_busy,
    input logic [                   `CEU_CONTEXTS-1:0] lsu_inval_busy,
    input logic [                       `CEU_FSRC-1:0] fault_valid,
    input logic [           `CEU_FSRC*`CEU_FREP_W-1:0] fault_report,
    // Save engine
    input logic [                   `CEU_CONTEXTS-1:0] disp_quiet,
    input logic [          `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input logic                                      cs_rd_cmd_valid,
    input logic                                      cs_rd_cmd_ready,
    input logic [                  `CEU_AXI_TAG_W-1:0] cs_rd_cmd_tag,
    input logic [                 `CEU_AXI_ADDR_W-1:0] cs_rd_cmd_addr,
    input logic                                      cs_rd_cmd_pair,
    input logic [                      `CEU_CTX_W-1:0] cs_rd_cmd_ctx,
    input logic                                      cs_rd_rsp_valid,
    input logic [                  `CEU_AXI_TAG_W-1:0] cs_rd_rsp_tag,
    input logic                                      cs_rd_rsp_half,
    input logic [                     `CEU_LINE_W-1:0] cs_rd_rsp_data,
    input logic [                                 1:0] cs_rd_rsp_resp,
    input logic                                      cs_wr_cmd_valid,
    input logic                                      cs_wr_cmd_ready,
    input logic [                  `CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag,
    input logic [                 `CEU_AXI_ADDR_W-1:0] cs_wr_cmd_addr,
    input logic [                      `CEU_CTX_W-1:0] cs_wr_cmd_ctx,
    input logic                                      cs_wr_rsp_valid,
    input logic [                  `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    input logic                                      rs_resv_valid,
    input logic                                      rs_resv_ready,
    input logic [                      `CEU_CTX_W-1:0] rs_resv_ctx,
    input logic [                   `CEU_CONTEXTS-1:0] rs_resv_whole,
    input logic                                      rs_launch_valid,
    input logic                                      rs_launch_ready,
    input logic [                     `CEU_SLOT_W-1:0] rs_launch_slot
);

  localparam int CTXS = `CEU_CONTEXTS;
  localparam int IMAGE_MAX_BYTES = 133184;

  typedef enum int {
    PHASE_NONE,
    PHASE_STOP,
    PHASE_QUIESCE,
    PHASE_WRITE,
    PHASE_SAVED,
    PHASE_HEADER,
    PHASE_WAIT,
    PHASE_STREAM,
    PHASE_LAUNCH
  } phase_e;

  typedef enum int {
    ERROR_SAVE_WRITE,
    ERROR_READ_HEADER,
    ERROR_READ_RECORD,
    ERROR_FORMAT,
    ERROR_CONTEXT,
    ERROR_WARPS,
    ERROR_BLOCKS,
    ERROR_BYTES,
    ERROR_DIR_ENTRY,
    ERROR_DIR_BEYOND,
    ERROR_DIR_SUM,
    ERROR_FIRST_CLEAR,
    ERROR_FIRST_BEYOND,
    ERROR_WORKGROUPS,
    ERROR_QUOTA_WARPS,
    ERROR_QUOTA_BLOCKS,
    ERROR_RECORD_DEPTH,
    ERROR_RECORD_BLOCKS,
    ERROR_RECORD_WG_WARPS
  } error_e;

  typedef enum int {
    RACE_PREEMPT_FAULT_SETUP,
    RACE_PREEMPT_FAULT_ACCESS,
    RACE_FAULT_PREEMPTING,
    RACE_PREEMPT_ENABLE,
    RACE_PREEMPT_INVAL,
    RACE_RESUME_INVAL,
    RACE_INVAL_PREEMPTING,
    RACE_INVAL_PREEMPTED,
    RACE_INVAL_RESUMING,
    RACE_PREEMPT_OPEN_WORKGROUP,
    RACE_KILL_WRITES_IN_FLIGHT,
    RACE_KILL_READS_IN_FLIGHT,
    RACE_ERROR_READS_IN_FLIGHT,
    RACE_QUOTA_PREEMPTED,
    RACE_SAVE_BASE_PREEMPTED,
    RACE_SHADER_SAVE_AREA,
    RACE_RESET_SAVE,
    RACE_RESET_RESTORE
  } race_e;

  // Each phase of a save and a restore that a context enters
  covergroup cg_preempt_phase with function sample (phase_e phase);
    phase_cp: coverpoint phase {
      bins stop = {PHASE_STOP};
      bins quiesce = {PHASE_QUIESCE};
      bins write = {PHASE_WRITE};
      bins wait_room = {PHASE_WAIT};
      bins stream = {PHASE_STREAM};
      bins launch = {PHASE_LAUNCH};
    }
  endgroup

  // An accepted KILL by the phase of its context
  covergroup cg_preempt_kill_phase with function sample (phase_e phase);
    phase_cp: coverpoint phase {
      bins stop = {PHASE_STOP};
      bins quiesce = {PHASE_QUIESCE};
      bins write = {PHASE_WRITE};
      bins saved = {PHASE_SAVED};
      bins wait_room = {PHASE_WAIT};
      bins stream = {PHASE_STREAM};
      bins launch = {PHASE_LAUNCH};
    }
  endgroup

  // Save and restore faults by their cause
  covergroup cg_preempt_error with function sample (error_e cause);
    cause_cp: coverpoint cause {
      bins save_write = {ERROR_SAVE_WRITE};
      bins read_header = {ERROR_READ_HEADER};
      bins read_record = {ERROR_READ_RECORD};
      bins format = {ERROR_FORMAT};
      bins ctx = {ERROR_CONTEXT};
      bins warps = {ERROR_WARPS};
      bins blocks = {ERROR_BLOCKS};
      bins bytes = {ERROR_BYTES};
      bins dir_entry = {ERROR_DIR_ENTRY};
      bins dir_beyond = {ERROR_DIR_BEYOND};
      bins dir_sum = {ERROR_DIR_SUM};
      bins first_clear = {ERROR_FIRST_CLEAR};
      bins first_beyond = {ERROR_FIRST_BEYOND};
      bins workgroups = {ERROR_WORKGROUPS};
      bins quota_warps = {ERROR_QUOTA_WARPS};
      bins quota_blocks = {ERROR_QUOTA_BLOCKS};
      bins record_depth = {ERROR_RECORD_DEPTH};
      bins record_blocks = {ERROR_RECORD_BLOCKS};
      bins record_wg_warps = {ERROR_RECORD_WG_WARPS};
    }
  endgroup

  // Requests that meet a save or a restore
  covergroup cg_preempt_race with function sample (race_e race);
    race_cp: coverpoint race {
      bins preempt_fault_setup = {RACE_PREEMPT_FAULT_SETUP};
      bins preempt_fault_access = {RACE_PREEMPT_FAULT_ACCESS};
      bins fault_preempting = {RACE_FAULT_PREEMPTING};
      bins preempt_enable = {RACE_PREEMPT_ENABLE};
      bins preempt_inval = {RACE_PREEMPT_INVAL};
      bins resume_inval = {RACE_RESUME_INVAL};
      bins inval_preempting = {RACE_INVAL_PREEMPTING};
      bins inval_preempted = {RACE_INVAL_PREEMPTED};
      bins inval_resuming = {RACE_INVAL_RESUMING};
      bins preempt_open_workgroup = {RACE_PREEMPT_OPEN_WORKGROUP};
      bins kill_writes_in_flight = {RACE_KILL_WRITES_IN_FLIGHT};
      bins kill_reads_in_flight = {RACE_KILL_READS_IN_FLIGHT};
      bins error_reads_in_flight = {RACE_ERROR_READS_IN_FLIGHT};
      bins quota_preempted = {RACE_QUOTA_PREEMPTED};
      bins save_base_preempted = {RACE_SAVE_BASE_PREEMPTED};
      bins shader_save_area = {RACE_SHADER_SAVE_AREA};
      bins reset_save = {RACE_RESET_SAVE};
      bins reset_restore = {RACE_RESET_RESTORE};
    }
  endgroup

  cg_preempt_phase phase_cg = new();
  cg_preempt_kill_phase kill_phase_cg = new();
  cg_preempt_error error_cg = new();
  cg_preempt_race race_cg = new();

  // Progress and image traffic of each context
  phase_e phase[CTXS];
  bit writes_started[CTXS];
  bit resv_asked[CTXS];
  bit launched[CTXS];
  bit enabling[CTXS];
  bit fault_at_setup[CTXS];
  bit inval_at_setup[CTXS];
  int reads_open[CTXS];
  int writes_open[CTXS];
  logic [`CEU_LINE_W-1:0] header_line[CTXS];
  logic [4:0] header_quota_warps[CTXS];
  logic [8:0] header_quota_blocks[CTXS];

  // Context and address of each image tag
  logic [`CEU_CTX_W-1:0] rd_tag_ctx[1<<`CEU_AXI_TAG_W];
  logic [`CEU_AXI_ADDR_W-1:0] rd_tag_addr[1<<`CEU_AXI_TAG_W];
  logic [`CEU_CTX_W-1:0] wr_tag_ctx[1<<`CEU_AXI_TAG_W];

  // Error flag and record fields of each received image line
  logic [24:0] line_info[logic [`CEU_AXI_ADDR_W-1:0]];

  // Image commands not yet seen at the data master
  int image_ar[logic [`CEU_AXI_ADDR_W-1:0]];
  int image_aw[logic [`CEU_AXI_ADDR_W-1:0]];

  // Open workgroup at the dispatch port
  bit in_packet;
  int wg_left;
  logic [`CEU_CTX_W-1:0] wg_ctx;
  logic rst_n_before;

  function automatic logic [2:0] pstate(int ctx);
    return ctx_pstate[`CEU_PST_W*ctx+:`CEU_PST_W];
  endfunction

  function automatic bit inval_busy(int ctx);
    return inval_req[ctx] || ifetch_inval_busy[ctx] || lsu_inval_busy[ctx];
  endfunction

  function automatic bit fault_of(int ctx, bit engine_too);
    for (int source = 0; source < `CEU_FSRC; source++)
      if (fault_valid[source] && fault_report[source*`CEU_FREP_W+8+:`CEU_CTX_W] == ctx &&
          (engine_too || source != `CEU_FSRC_CTXSAVE))
        return 1;
    return 0;
  endfunction

  function automatic bit in_save(phase_e value);
    return value inside {PHASE_STOP, PHASE_QUIESCE, PHASE_WRITE};
  endfunction

  function automatic bit in_restore(phase_e value);
    return value inside {PHASE_HEADER, PHASE_WAIT, PHASE_STREAM, PHASE_LAUNCH};
  endfunction

  // Phase of each context from its state and the engine's traffic
  function automatic phase_e phase_now(int ctx);
    case (pstate(ctx))
      `CEU_PST_PREEMPTING:
      return writes_started[ctx] ? PHASE_WRITE : disp_quiet[ctx] ? PHASE_QUIESCE : PHASE_STOP;
      `CEU_PST_PREEMPTED: return PHASE_SAVED;
      `CEU_PST_RESUMING:
      return launched[ctx] ? PHASE_LAUNCH : !resv_asked[ctx] ? PHASE_HEADER :
          rs_resv_whole[ctx] ? PHASE_STREAM : PHASE_WAIT;
      default: return PHASE_NONE;
    endcase
  endfunction

  // Sample every field check that a restore fault's header line fails
  function automatic void header_checks(int ctx);
    logic [`CEU_LINE_W-1:0] line = header_line[ctx];
    logic [7:0] warps = line[`CEU_SH_WARPS];
    logic [15:0] blocks = line[`CEU_SH_BLOCKS];
    logic [15:0] first = line[`CEU_SH_FIRST];
    int dir_total = 0;
    int first_count = 0;
    bit entry_high = 0;
    bit entry_beyond = 0;

    for (int k = 0; k < 16; k++) begin
      logic [7:0] entry = line[128+8*k+:8];
      dir_total += entry;
      first_count += first[k];
      if (k < warps && entry > 8'd32) entry_high = 1;
      if (k >= warps && entry != 8'd0) entry_beyond = 1;
    end
    if (line[`CEU_SH_FORMAT] != `CEU_SAVE_FORMAT) error_cg.sample(ERROR_FORMAT);
    if (line[`CEU_SH_CTX] != ctx) error_cg.sample(ERROR_CONTEXT);
    if (warps > 8'd16) error_cg.sample(ERROR_WARPS);
    if (blocks > 16'd256) error_cg.sample(ERROR_BLOCKS);
    if (line[`CEU_SH_BYTES] != 64 + 128 * int'(warps) + 512 * int'(blocks))
      error_cg.sample(ERROR_BYTES);
    if (entry_high) error_cg.sample(ERROR_DIR_ENTRY);
    if (entry_beyond) error_cg.sample(ERROR_DIR_BEYOND);
    if (dir_total != blocks) error_cg.sample(ERROR_DIR_SUM);
    if (warps != 0 && !first[0]) error_cg.sample(ERROR_FIRST_CLEAR);
    if (warps < 16 && (first >> warps) != 16'd0) error_cg.sample(ERROR_FIRST_BEYOND);
    if (line[`CEU_SH_WGS] != first_count) error_cg.sample(ERROR_WORKGROUPS);
    if (warps <= 8'd16 && warps > header_quota_warps[ctx]) error_cg.sample(ERROR_QUOTA_WARPS);
    if (blocks <= 16'd256 && blocks > header_quota_blocks[ctx]) error_cg.sample(ERROR_QUOTA_BLOCKS);
  endfunction

  // Sample the checks of the record whose first state line is at the address
  function automatic void record_checks(int ctx, logic [`CEU_AXI_ADDR_W-1:0] addr);
    logic [`CEU_LINE_W-1:0] line = header_line[ctx];
    logic [`CEU_AXI_ADDR_W-1:0] start = cfg_save_base[`CEU_AXI_ADDR_W*ctx+:`CEU_AXI_ADDR_W] + 64;
    int warps = line[`CEU_SH_WARPS];
    logic [24:0] info;

    if (!line_info.exists(addr)) return;
    info = line_info[addr];
    for (int k = 0; k < warps && k < 16; k++) begin
      if (start == addr) begin
        int group_warps = 1;
        int group_first = k;
        while (group_first > 0 && !line[256+group_first]) group_first--;
        while (group_first + group_warps < warps && !line[256+group_first+group_warps])
          group_warps++;
        if (info[7:0] > 8'd16) error_cg.sample(ERROR_RECORD_DEPTH);
        if (info[15:8] != line[128+8*k+:8]) error_cg.sample(ERROR_RECORD_BLOCKS);
        if (info[23:16] != group_warps) error_cg.sample(ERROR_RECORD_WG_WARPS);
        return;
      end
      start += 128 + 512 * line[128+8*k+:8];
    end
  endfunction

  // Values of the sampled cycle
  bit saving;
  bit restoring;
  logic [11:0] offset;
  int ctx;
  bit context_reg;
  bit apb_done;
  bit accepted;
  bit refused;
  logic [2:0] state_at_setup[CTXS];
  logic [`CEU_FREP_W-1:0] report;
  int report_ctx;
  logic [`CEU_AXI_ADDR_W-1:0] report_addr;
  bit header_hit;
  int rsp_ctx;
  logic [`CEU_AXI_ADDR_W-1:0] rsp_addr;
  phase_e next;

  always @(posedge clk) begin
    rst_n_before <= rst_n;

    // Sample a reset in a save or a restore
    if (rst_n_before && !rst_n) begin
      saving = 0;
      restoring = 0;
      for (int c = 0; c < CTXS; c++) begin
        saving |= in_save(phase[c]);
        restoring |= in_restore(phase[c]);
      end
      if (saving) race_cg.sample(RACE_RESET_SAVE);
      if (restoring) race_cg.sample(RACE_RESET_RESTORE);
    end

    if (!rst_n) begin
      for (int c = 0; c < CTXS; c++) begin
        phase[c] = PHASE_NONE;
        writes_started[c] = 0;
        resv_asked[c] = 0;
        launched[c] = 0;
        enabling[c] = 0;
        fault_at_setup[c] = 0;
        inval_at_setup[c] = 0;
        reads_open[c] = 0;
        writes_open[c] = 0;
      end
      line_info.delete();
      image_ar.delete();
      image_aw.delete();
      in_packet = 0;
      wg_left = 0;
    end else begin
      offset = {s_apb_paddr[11:2], 2'b00};
      ctx = int'(offset[7:6]);
      context_reg = offset[11:8] == 4'h1;
      apb_done = s_apb_psel && s_apb_penable && s_apb_pready;
      accepted = apb_done && s_apb_pwrite && !s_apb_pslverr;
      refused = apb_done && s_apb_pwrite && s_apb_pslverr;

      // Sample commands and writes in PREEMPTED
      if (s_apb_psel && !s_apb_penable) begin
        fault_at_setup[ctx] = fault_of(ctx, 1);
        inval_at_setup[ctx] = inval_busy(ctx);
        state_at_setup[ctx] = pstate(ctx);
      end
      if (context_reg && offset[5:0] == `CEU_REG_C_CTRL) begin
        if (s_apb_pwdata == (32'd1 << `CEU_CCTRL_PREEMPT)) begin
          if (refused && enabling[ctx]) race_cg.sample(RACE_PREEMPT_ENABLE);
          if (refused && state_at_setup[ctx] == `CEU_PST_ENABLED && !enabling[ctx]) begin
            if (fault_at_setup[ctx]) race_cg.sample(RACE_PREEMPT_FAULT_SETUP);
            if (inval_at_setup[ctx] || inval_busy(ctx)) race_cg.sample(RACE_PREEMPT_INVAL);
          end
          if (accepted && fault_of(ctx, 1)) race_cg.sample(RACE_PREEMPT_FAULT_ACCESS);
          if (accepted && wg_left > 0 && wg_ctx == ctx)
            race_cg.sample(RACE_PREEMPT_OPEN_WORKGROUP);
        end
        if (s_apb_pwdata == (32'd1 << `CEU_CCTRL_RESUME) && refused &&
            pstate(ctx) == `CEU_PST_PREEMPTED && (inval_at_setup[ctx] || inval_busy(ctx)))
          race_cg.sample(RACE_RESUME_INVAL);
        if (s_apb_pwdata == (32'd1 << `CEU_CCTRL_INVAL) && accepted)
          case (pstate(ctx))
            `CEU_PST_PREEMPTING: race_cg.sample(RACE_INVAL_PREEMPTING);
            `CEU_PST_PREEMPTED: race_cg.sample(RACE_INVAL_PREEMPTED);
            `CEU_PST_RESUMING: race_cg.sample(RACE_INVAL_RESUMING);
            default: ;
          endcase
        if (s_apb_pwdata == (32'd1 << `CEU_CCTRL_KILL) && accepted) begin
          if (phase[ctx] != PHASE_NONE && phase[ctx] != PHASE_HEADER)
            kill_phase_cg.sample(phase[ctx]);
          if (pstate(ctx) == `CEU_PST_PREEMPTING && writes_open[ctx] > 0)
            race_cg.sample(RACE_KILL_WRITES_IN_FLIGHT);
          if (pstate(ctx) == `CEU_PST_RESUMING && reads_open[ctx] > 0)
            race_cg.sample(RACE_KILL_READS_IN_FLIGHT);
        end
        if (s_apb_pwdata == (32'd1 << `CEU_CCTRL_ENABLE) && accepted) enabling[ctx] = 1;
      end
      if (context_reg && accepted && pstate(ctx) == `CEU_PST_PREEMPTED) begin
        if (offset[5:0] == `CEU_REG_C_QUOTA) race_cg.sample(RACE_QUOTA_PREEMPTED);
        if (offset[5:0] == `CEU_REG_C_SAVE_BASE) race_cg.sample(RACE_SAVE_BASE_PREEMPTED);
      end

      // Sample unit faults of a saving context
      for (int c = 0; c < CTXS; c++) begin
        if (pstate(c) == `CEU_PST_ENABLED) enabling[c] = 0;
        if (pstate(c) == `CEU_PST_PREEMPTING && fault_of(c, 0)) race_cg.sample(RACE_FAULT_PREEMPTING);
      end

      // Sample save and restore faults
      if (fault_valid[`CEU_FSRC_CTXSAVE]) begin
        report = fault_report[`CEU_FSRC_CTXSAVE*`CEU_FREP_W+:`CEU_FREP_W];
        report_ctx = int'(report[`CEU_FREP_CTX]);
        report_addr = report[`CEU_FREP_ADDR];
        if (report[`CEU_FREP_CODE] == `CEU_FAULT_SAVE) error_cg.sample(ERROR_SAVE_WRITE);
        if (report[`CEU_FREP_CODE] == `CEU_FAULT_RESTORE) begin
          header_hit = report_addr == cfg_save_base[`CEU_AXI_ADDR_W*report_ctx+:`CEU_AXI_ADDR_W];
          if (line_info.exists(report_addr) && line_info[report_addr][24])
            error_cg.sample(header_hit ? ERROR_READ_HEADER : ERROR_READ_RECORD);
          else if (header_hit) header_checks(report_ctx);
          else record_checks(report_ctx, report_addr);
          if (reads_open[report_ctx] > 0) race_cg.sample(RACE_ERROR_READS_IN_FLIGHT);
        end
      end

      // Track image commands and responses
      if (cs_rd_cmd_valid && cs_rd_cmd_ready) begin
        rd_tag_ctx[cs_rd_cmd_tag] = cs_rd_cmd_ctx;
        rd_tag_addr[cs_rd_cmd_tag] = cs_rd_cmd_addr;
        reads_open[cs_rd_cmd_ctx] += cs_rd_cmd_pair ? 2 : 1;
        image_ar[cs_rd_cmd_addr] = image_ar.exists(cs_rd_cmd_addr) ? image_ar[cs_rd_cmd_addr] + 1 : 1;
      end
      if (cs_rd_rsp_valid) begin
        rsp_ctx = int'(rd_tag_ctx[cs_rd_rsp_tag]);
        rsp_addr = rd_tag_addr[cs_rd_rsp_tag] + (cs_rd_rsp_half ? 64 : 0);
        if (reads_open[rsp_ctx] > 0) reads_open[rsp_ctx]--;
        line_info[rsp_addr] = {
          cs_rd_rsp_resp[1],
          cs_rd_rsp_data[`CEU_SS_WG_WARPS],
          cs_rd_rsp_data[`CEU_SS_BLOCKS],
          cs_rd_rsp_data[`CEU_SS_DEPTH]
        };
        if (rsp_addr == cfg_save_base[`CEU_AXI_ADDR_W*rsp_ctx+:`CEU_AXI_ADDR_W]) begin
          header_line[rsp_ctx] = cs_rd_rsp_data;
          header_quota_warps[rsp_ctx] = cfg_quota_warps[5*rsp_ctx+:5];
          header_quota_blocks[rsp_ctx] = cfg_quota_blocks[9*rsp_ctx+:9];
        end
      end
      if (cs_wr_cmd_valid && cs_wr_cmd_ready) begin
        wr_tag_ctx[cs_wr_cmd_tag] = cs_wr_cmd_ctx;
        writes_open[cs_wr_cmd_ctx]++;
        image_aw[cs_wr_cmd_addr] = image_aw.exists(cs_wr_cmd_addr) ? image_aw[cs_wr_cmd_addr] + 1 : 1;
        if (pstate(cs_wr_cmd_ctx) == `CEU_PST_PREEMPTING) writes_started[cs_wr_cmd_ctx] = 1;
      end
      if (cs_wr_rsp_valid && writes_open[wr_tag_ctx[cs_wr_rsp_tag]] > 0)
        writes_open[wr_tag_ctx[cs_wr_rsp_tag]]--;

      // Sample shader accesses to a save area. The engine's own are told apart by
      // address, because its commands are seen before they reach the data master.
      if (m_axi_mem_arvalid && m_axi_mem_arready) begin
        if (image_ar.exists(m_axi_mem_araddr)) begin
          image_ar[m_axi_mem_araddr] = image_ar[m_axi_mem_araddr] - 1;
          if (image_ar[m_axi_mem_araddr] == 0) image_ar.delete(m_axi_mem_araddr);
        end else if (in_save_area(m_axi_mem_araddr)) race_cg.sample(RACE_SHADER_SAVE_AREA);
      end
      if (m_axi_mem_awvalid && m_axi_mem_awready) begin
        if (image_aw.exists(m_axi_mem_awaddr)) begin
          image_aw[m_axi_mem_awaddr] = image_aw[m_axi_mem_awaddr] - 1;
          if (image_aw[m_axi_mem_awaddr] == 0) image_aw.delete(m_axi_mem_awaddr);
        end else if (in_save_area(m_axi_mem_awaddr)) race_cg.sample(RACE_SHADER_SAVE_AREA);
      end

      // Track reservations and launches
      if (rs_resv_valid && rs_resv_ready) resv_asked[rs_resv_ctx] = 1;
      if (rs_launch_valid && rs_launch_ready)
        launched[warp_ctx[`CEU_CTX_W*rs_launch_slot+:`CEU_CTX_W]] = 1;

      // Track workgroups at the dispatch port
      if (s_dispatch_tvalid && s_dispatch_tready) begin
        if (!in_packet) begin
          if (wg_left == 0) begin
            wg_ctx = s_dispatch_tdata[1:0];
            wg_left = (s_dispatch_tdata[20:16] == 0) ? 0 : int'(s_dispatch_tdata[20:16]) - 1;
          end else begin
            wg_left--;
          end
        end
        in_packet = !s_dispatch_tlast;
      end

      // Enter the next phase
      for (int c = 0; c < CTXS; c++) begin
        if (pstate(c) != `CEU_PST_PREEMPTING) writes_started[c] = 0;
        if (pstate(c) != `CEU_PST_RESUMING) begin
          resv_asked[c] = 0;
          launched[c] = 0;
        end
        next = phase_now(c);
        if (next != phase[c] && next != PHASE_NONE && next != PHASE_SAVED && next != PHASE_HEADER)
          phase_cg.sample(next);
        phase[c] = next;
      end
    end
  end

  function automatic bit in_save_area(logic [`CEU_AXI_ADDR_W-1:0] addr);
    for (int c = 0; c < CTXS; c++) begin
      logic [`CEU_AXI_ADDR_W-1:0] base = cfg_save_base[`CEU_AXI_ADDR_W*c+:`CEU_AXI_ADDR_W];
      if (pstate(c) inside {`CEU_PST_PREEMPTING, `CEU_PST_PREEMPTED, `CEU_PST_RESUMING} &&
          addr >= base && {1'b0, addr} < {1'b0, base} + IMAGE_MAX_BYTES)
        return 1;
    end
    return 0;
  endfunction

endmodule

bind ceu_core ceu_preempt_flow_cov u_preempt_flow_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pwrite     (s_apb_pwrite),
    .s_apb_paddr      (s_apb_paddr),
    .s_apb_pwdata     (s_apb_pwdata),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pslverr    (s_apb_pslverr),
    .s_dispatch_tvalid(s_dispatch_tvalid),
    .s_dispatch_tready(s_dispatch_tready),
    .s_dispatch_tdata (s_dispatch_tdata),
    .s_dispatch_tlast (s_dispatch_tlast),
    .m_axi_mem_arvalid(m_axi_mem_arvalid),
    .m_axi_mem_arready(m_axi_mem_arready),
    .m_axi_mem_araddr (m_axi_mem_araddr),
    .m_axi_mem_awvalid(m_axi_mem_awvalid),
    .m_axi_mem_awready(m_axi_mem_awready),
    .m_axi_mem_awaddr (m_axi_mem_awaddr),
    .ctx_pstate       (ctx_pstate),
    .cfg_save_base    (cfg_save_base),
    .cfg_quota_warps  (cfg_quota_warps),
    .cfg_quota_blocks (cfg_quota_blocks),
    .inval_req        (inval_req),
    .ifetch_inval_busy(ifetch_inval_busy),
    .lsu_inval_busy   (lsu_inval_busy),
    .fault_valid      (fault_valid),
    .fault_report     (fault_report),
    .disp_quiet       (disp_quiet),
    .warp_ctx         (warp_ctx),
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
    .cs_wr_cmd_valid  (cs_wr_cmd_valid),
    .cs_wr_cmd_ready  (cs_wr_cmd_ready),
    .cs_wr_cmd_tag    (cs_wr_cmd_tag),
    .cs_wr_cmd_addr   (cs_wr_cmd_addr),
    .cs_wr_cmd_ctx    (cs_wr_cmd_ctx),
    .cs_wr_rsp_valid  (cs_wr_rsp_valid),
    .cs_wr_rsp_tag    (cs_wr_rsp_tag),
    .rs_resv_valid    (rs_resv_valid),
    .rs_resv_ready    (rs_resv_ready),
    .rs_resv_ctx      (rs_resv_ctx),
    .rs_resv_whole    (rs_resv_whole),
    .rs_launch_valid  (rs_launch_valid),
    .rs_launch_ready  (rs_launch_ready),
    .rs_launch_slot   (rs_launch_slot)
);
