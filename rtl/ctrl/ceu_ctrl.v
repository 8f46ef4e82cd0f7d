// Control registers and context manager

`include "ceu_defs.vh"

module ceu_ctrl #(
    parameter VARIANT = `CEU_VARIANT_G
) (
    input wire clk,
    input wire rst_n,

    // APB slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    // Address bits 1:0 are ignored, because every register is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CEU_APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    // Protection is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq,

    // Configuration
    output wire [                 1:0] cfg_mode,
    output wire [                 7:0] cfg_retry_limit,
    output wire [ `CEU_CONTEXTS*8-1:0] cfg_weight,
    output wire [ `CEU_CONTEXTS*5-1:0] cfg_quota_warps,
    output wire [ `CEU_CONTEXTS*9-1:0] cfg_quota_blocks,
    output wire [`CEU_CONTEXTS*17-1:0] cfg_slm_base,
    output wire [`CEU_CONTEXTS*17-1:0] cfg_slm_limit,

    // Context state
    output wire [`CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,
    output wire [         `CEU_CONTEXTS*2-1:0] ctx_state,
    output wire [           `CEU_CONTEXTS-1:0] ctx_stop,
    output wire [           `CEU_CONTEXTS-1:0] ctx_drain_kill,
    input  wire [           `CEU_CONTEXTS-1:0] ctx_live,

    // Save engine
    output wire [ `CEU_CONTEXTS*32-1:0] cfg_save_base,
    output wire [    `CEU_CONTEXTS-1:0] cs_preempt_req,
    output wire [    `CEU_CONTEXTS-1:0] cs_resume_req,
    input  wire [    `CEU_CONTEXTS-1:0] cs_save_done,
    input  wire [`CEU_SAVE_BYTES_W-1:0] cs_save_bytes,
    input  wire [    `CEU_CONTEXTS-1:0] cs_resume_done,
    input  wire [    `CEU_CONTEXTS-1:0] cs_ctx_busy,

    // Faults
    input wire [            `CEU_FSRC-1:0] fault_valid,
    input wire [`CEU_FSRC*`CEU_FREP_W-1:0] fault_report,

    // Invalidation, SLM zeroing and outstanding fills
    output wire [`CEU_CONTEXTS-1:0] inval_req,
    input  wire [`CEU_CONTEXTS-1:0] ifetch_inval_busy,
    input  wire [`CEU_CONTEXTS-1:0] lsu_inval_busy,
    output wire [`CEU_CONTEXTS-1:0] slm_zero_req,
    input  wire [`CEU_CONTEXTS-1:0] slm_zero_busy,
    input  wire [`CEU_CONTEXTS-1:0] ifetch_ctx_busy,
    input  wire [`CEU_CONTEXTS-1:0] lsu_ctx_busy,
    input  wire [`CEU_CONTEXTS-1:0] msg_ctx_busy,

    // Dispatch status
    input wire [`CEU_CONTEXTS*5-1:0] ctx_headroom_warps,
    input wire [`CEU_CONTEXTS*9-1:0] ctx_headroom_blocks,
    input wire [  `CEU_CONTEXTS-1:0] drop_pulse,
    input wire [  `CEU_CONTEXTS-1:0] retire_pulse,
    input wire [  `CEU_CONTEXTS-1:0] ctx_header,

    // Message errors not tied to a context
    input wire msg_error,

    // Performance events
    input wire [            `CEU_PORTS-1:0] grant_valid,
    input wire [`CEU_PORTS*`CEU_SLOT_W-1:0] grant_slot,
    input wire [ `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input wire                              fpu_feed_valid,
    input wire                              fpu_feed_ready,
    input wire                              int_feed_valid,
    input wire                              int_feed_ready
);

  // Register the block's reset at its edge
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam CTXS = `CEU_CONTEXTS;
  localparam PORTS = `CEU_PORTS;
  localparam FSRC = `CEU_FSRC;
  localparam FREP_W = `CEU_FREP_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam SLM_W = 17;
  localparam [31:0] ID_G = 32'h43455547;
  localparam [31:0] ID_C = 32'h43455543;
  localparam [7:0] CAPS_WARPS = `CEU_WARPS;
  localparam [7:0] CAPS_CONTEXTS = `CEU_CONTEXTS;
  localparam [4:0] QUOTA_WARPS_MAX = `CEU_WARPS;
  localparam [8:0] QUOTA_BLOCKS_MAX = `CEU_BLOCKS;
  localparam [7:0] RETRY_RESET = 8'd16;
  localparam [7:0] WEIGHT_RESET = 8'd1;
  localparam IRQ_BITS = `CEU_IRQ_W;
  localparam PST_W = `CEU_PST_W;
  localparam BYTES_W = `CEU_SAVE_BYTES_W;
  localparam COUNTERS = 7;
  localparam CNT_CYCLES = 0;
  localparam CNT_FPU_BUSY = 1;
  localparam CNT_INT_BUSY = 2;
  localparam CNT_ISSUED = 3;
  localparam integer PORT_FPU = {30'd0, `CEU_PORT_FPU};
  localparam integer PORT_INT = {30'd0, `CEU_PORT_INT};
  localparam integer PORT_LSU = {30'd0, `CEU_PORT_LSU};
  localparam integer PORT_CTRL = {30'd0, `CEU_PORT_CTRL};

  genvar ctx;

  // Configuration registers
  reg  [                1:0] mode_reg;
  reg  [                7:0] retry_reg;
  reg  [         CTXS*8-1:0] weight_reg;
  reg  [         CTXS*5-1:0] quota_warps_reg;
  reg  [         CTXS*9-1:0] quota_blocks_reg;
  reg  [     CTXS*SLM_W-1:0] slm_base_reg;
  reg  [     CTXS*SLM_W-1:0] slm_limit_reg;

  // Context state and fault records
  wire [     CTXS*PST_W-1:0] pstate;
  wire [           CTXS-1:0] ctx_busy;
  reg  [           CTXS-1:0] fault_recorded_reg;
  reg  [         CTXS*8-1:0] fault_code_reg;
  reg  [         CTXS*4-1:0] fault_slot_reg;
  reg  [        CTXS*32-1:0] fault_pc_reg;
  reg  [        CTXS*32-1:0] fault_addr_reg;
  wire [   CTXS*BYTES_W-1:0] save_size;
  reg  [       IRQ_BITS-1:0] irq_status_reg;
  reg  [       IRQ_BITS-1:0] irq_enable_reg;

  // Counters
  reg  [    COUNTERS*32-1:0] counter_reg;
  reg  [        CTXS*32-1:0] ctx_dropped_reg;
  reg  [        CTXS*32-1:0] ctx_issued_reg;
  reg  [        CTXS*32-1:0] ctx_retired_reg;
  reg  [               31:0] msg_errors_reg;

  // Decode the access
  wire                       access;
  wire                       wr_access;
  wire [`CEU_APB_ADDR_W-1:0] word;
  wire                       in_global;
  wire                       in_ctx;
  wire [          CTX_W-1:0] sel_ctx;
  wire [                5:0] sel_reg;
  wire                       strobe_ok;

  assign access = rst_n_reg && s_apb_psel && s_apb_penable;
  assign wr_access = access && s_apb_pwrite;
  assign word = {s_apb_paddr[`CEU_APB_ADDR_W-1:2], 2'b00};
  assign in_global = s_apb_paddr[`CEU_APB_ADDR_W-1:8] == 4'h0;
  assign in_ctx = s_apb_paddr[`CEU_APB_ADDR_W-1:8] == 4'h1;
  assign sel_ctx = s_apb_paddr[7:6];
  assign sel_reg = {s_apb_paddr[5:2], 2'b00};
  assign strobe_ok = s_apb_pstrb == 4'hF;

  // Find the faults of each context
  reg [CTXS-1:0] fault_hit;
  // The context field of a picked report is not stored
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CTXS*FREP_W-1:0] fault_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  integer source;
  integer index;
  always @(*) begin
    fault_hit  = {CTXS{1'b0}};
    fault_pick = {CTXS * FREP_W{1'b0}};
    for (index = 0; index < CTXS; index = index + 1) begin
      for (source = FSRC - 1; source >= 0; source = source - 1) begin
        if (fault_valid[source] && (fault_report[source*FREP_W+8+:CTX_W] == index[CTX_W-1:0])) begin
          fault_hit[index] = 1'b1;
          fault_pick[index*FREP_W+:FREP_W] = fault_report[source*FREP_W+:FREP_W];
        end
      end
    end
  end

  // Judge the commands of every context
  // A DISABLE is refused while a header of the context waits in dispatch or a
  // fault of it is reported, because either can make the context live or
  // draining in the access cycle, after the response is registered.
  wire [CTXS-1:0] stopped;
  wire [CTXS-1:0] enable_ok;
  wire [CTXS-1:0] kill_ok;
  wire [CTXS-1:0] disable_ok;
  wire [CTXS-1:0] preempt_ok;
  wire [CTXS-1:0] resume_ok;
  wire [CTXS-1:0] save_base_ok;
  wire [     5:0] command;
  wire            command_one;
  wire            command_ok;
  wire            save_base_value_ok;

  assign command = s_apb_pwdata[5:0];
  assign command_one = (command != 6'd0) && ((command & (command - 6'd1)) == 6'd0);
  assign command_ok = command_one &&
      (!command[`CEU_CCTRL_ENABLE] || enable_ok[sel_ctx]) &&
      (!command[`CEU_CCTRL_KILL] || kill_ok[sel_ctx]) &&
      (!command[`CEU_CCTRL_DISABLE] || disable_ok[sel_ctx]) &&
      (!command[`CEU_CCTRL_PREEMPT] || preempt_ok[sel_ctx]) &&
      (!command[`CEU_CCTRL_RESUME] || resume_ok[sel_ctx]);
  assign save_base_value_ok = s_apb_pwdata[5:0] == 6'd0;

  // Check a new SLM window against the other contexts
  // Every context's base and limit write is judged in parallel, and the
  // address picks one result at the end to keep it off the compare chains.
  wire            window_value_ok;
  wire [CTXS-1:0] base_ok;
  wire [CTXS-1:0] limit_ok;
  wire            window_ok;

  ceu_ctrl_window u_window (
      .slm_base (slm_base_reg),
      .slm_limit(slm_limit_reg),
      .value    (s_apb_pwdata),
      .value_ok (window_value_ok),
      .base_ok  (base_ok),
      .limit_ok (limit_ok)
  );

  assign window_ok = stopped[sel_ctx] && window_value_ok &&
      ((sel_reg == `CEU_REG_C_SLM_BASE) ? base_ok[sel_ctx] : limit_ok[sel_ctx]);

  // Refuse writes that break a rule
  reg wr_legal;
  always @(*) begin
    wr_legal = 1'b0;
    if (in_global) begin
      case (word)
        `CEU_REG_MODE:       wr_legal = s_apb_pwdata[1:0] != 2'd3;
        `CEU_REG_RETRY:      wr_legal = 1'b1;
        `CEU_REG_IRQ_STATUS: wr_legal = 1'b1;
        `CEU_REG_IRQ_ENABLE: wr_legal = 1'b1;
        `CEU_REG_PERF_CLEAR: wr_legal = 1'b1;
        default:             wr_legal = 1'b0;
      endcase
    end else if (in_ctx) begin
      case (sel_reg)
        `CEU_REG_C_CTRL: wr_legal = command_ok;
        `CEU_REG_C_QUOTA:
        wr_legal = (s_apb_pwdata[4:0] <= QUOTA_WARPS_MAX) &&
            (s_apb_pwdata[24:16] <= QUOTA_BLOCKS_MAX);
        `CEU_REG_C_WEIGHT: wr_legal = 1'b1;
        `CEU_REG_C_SLM_BASE: wr_legal = window_ok;
        `CEU_REG_C_SLM_LIMIT: wr_legal = window_ok;
        `CEU_REG_C_SAVE_BASE: wr_legal = save_base_value_ok && save_base_ok[sel_ctx];
        default: wr_legal = 1'b0;
      endcase
    end
  end

  // Decode the write from the address taken in the setup phase
  // APB holds the address through the access phase, and the register takes
  // the address decode off the enables of the written registers.
  reg  [`CEU_APB_ADDR_W-1:2] write_addr_reg;
  reg                        write_ok_reg;
  wire [`CEU_APB_ADDR_W-1:0] write_word;
  wire                       write_global;
  wire                       write_in_ctx;
  wire [          CTX_W-1:0] write_ctx;
  wire [                5:0] write_reg;
  wire                       wr_accept;
  wire                       wr_error;
  wire                       perf_clear;
  wire                       irq_status_write;
  wire [           CTXS-1:0] ctx_write;

  assign write_word       = {write_addr_reg, 2'b00};
  assign write_global     = write_addr_reg[`CEU_APB_ADDR_W-1:8] == 4'h0;
  assign write_in_ctx     = write_addr_reg[`CEU_APB_ADDR_W-1:8] == 4'h1;
  assign write_ctx        = write_addr_reg[7:6];
  assign write_reg        = {write_addr_reg[5:2], 2'b00};
  assign wr_accept        = wr_access && write_ok_reg;
  assign wr_error         = !(strobe_ok && wr_legal);
  assign perf_clear       = wr_accept && write_global && (write_word == `CEU_REG_PERF_CLEAR);
  assign irq_status_write = wr_accept && write_global && (write_word == `CEU_REG_IRQ_STATUS);
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_write
      assign ctx_write[ctx] = wr_accept && write_in_ctx && (write_ctx == ctx);
    end
  endgenerate

  // Context commands and state machines
  wire [CTXS-1:0] cmd_enable;
  wire [CTXS-1:0] cmd_kill;
  wire [CTXS-1:0] cmd_inval;
  wire [CTXS-1:0] cmd_disable;
  wire [CTXS-1:0] cmd_preempt;
  wire [CTXS-1:0] cmd_resume;
  wire [CTXS-1:0] kill_done;
  wire [CTXS-1:0] preempt_done;
  wire [CTXS-1:0] fault_new;
  wire [CTXS-1:0] drain_busy;

  assign drain_busy = lsu_ctx_busy | msg_ctx_busy;

  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      wire control_write;
      wire save_base_write;

      assign control_write = ctx_write[ctx] && (write_reg == `CEU_REG_C_CTRL);
      assign save_base_write = ctx_write[ctx] && (write_reg == `CEU_REG_C_SAVE_BASE);
      assign cmd_enable[ctx] = control_write && command[`CEU_CCTRL_ENABLE];
      assign cmd_kill[ctx] = control_write && command[`CEU_CCTRL_KILL];
      assign cmd_inval[ctx] = control_write && command[`CEU_CCTRL_INVAL];
      assign cmd_disable[ctx] = control_write && command[`CEU_CCTRL_DISABLE];
      assign cmd_preempt[ctx] = control_write && command[`CEU_CCTRL_PREEMPT];
      assign cmd_resume[ctx] = control_write && command[`CEU_CCTRL_RESUME];

      ceu_ctrl_ctx u_ctx (
          .clk              (clk),
          .rst_n            (rst_n_reg),
          .cmd_enable       (cmd_enable[ctx]),
          .cmd_kill         (cmd_kill[ctx]),
          .cmd_inval        (cmd_inval[ctx]),
          .cmd_disable      (cmd_disable[ctx]),
          .cmd_preempt      (cmd_preempt[ctx]),
          .cmd_resume       (cmd_resume[ctx]),
          .save_base_write  (save_base_write),
          .save_base_data   (s_apb_pwdata[31:6]),
          .ctx_header       (ctx_header[ctx]),
          .stopped          (stopped[ctx]),
          .enable_ok        (enable_ok[ctx]),
          .kill_ok          (kill_ok[ctx]),
          .disable_ok       (disable_ok[ctx]),
          .preempt_ok       (preempt_ok[ctx]),
          .resume_ok        (resume_ok[ctx]),
          .save_base_ok     (save_base_ok[ctx]),
          .pstate           (pstate[ctx*PST_W+:PST_W]),
          .run_state        (ctx_state[ctx*2+:2]),
          .stop             (ctx_stop[ctx]),
          .drain_kill       (ctx_drain_kill[ctx]),
          .busy             (ctx_busy[ctx]),
          .ctx_live         (ctx_live[ctx]),
          .fault_hit        (fault_hit[ctx]),
          .inval_req        (inval_req[ctx]),
          .ifetch_inval_busy(ifetch_inval_busy[ctx]),
          .lsu_inval_busy   (lsu_inval_busy[ctx]),
          .slm_zero_req     (slm_zero_req[ctx]),
          .slm_zero_busy    (slm_zero_busy[ctx]),
          .ifetch_ctx_busy  (ifetch_ctx_busy[ctx]),
          .drain_busy       (drain_busy[ctx]),
          .preempt_req      (cs_preempt_req[ctx]),
          .resume_req       (cs_resume_req[ctx]),
          .save_done_pulse  (cs_save_done[ctx]),
          .save_bytes       (cs_save_bytes),
          .resume_done      (cs_resume_done[ctx]),
          .save_busy        (cs_ctx_busy[ctx]),
          .save_base        (cfg_save_base[ctx*32+:32]),
          .save_size        (save_size[ctx*BYTES_W+:BYTES_W]),
          .kill_done        (kill_done[ctx]),
          .preempt_done     (preempt_done[ctx])
      );

      // Keep the first fault, or the kill, until the next enable
      assign fault_new[ctx] = fault_hit[ctx] && !fault_recorded_reg[ctx];

      always @(posedge clk) begin
        if (!rst_n_reg || cmd_enable[ctx]) begin
          fault_recorded_reg[ctx]    <= 1'b0;
          fault_code_reg[ctx*8+:8]   <= `CEU_FAULT_NONE;
          fault_slot_reg[ctx*4+:4]   <= 4'd0;
          fault_pc_reg[ctx*32+:32]   <= 32'd0;
          fault_addr_reg[ctx*32+:32] <= 32'd0;
        end else if (fault_new[ctx]) begin
          fault_recorded_reg[ctx]    <= 1'b1;
          fault_code_reg[ctx*8+:8]   <= fault_pick[ctx*FREP_W+0+:8];
          fault_slot_reg[ctx*4+:4]   <= fault_pick[ctx*FREP_W+10+:4];
          fault_pc_reg[ctx*32+:32]   <= fault_pick[ctx*FREP_W+14+:32];
          fault_addr_reg[ctx*32+:32] <= fault_pick[ctx*FREP_W+46+:32];
        end else if (cmd_kill[ctx] && !fault_recorded_reg[ctx]) begin
          fault_recorded_reg[ctx]    <= 1'b1;
          fault_code_reg[ctx*8+:8]   <= `CEU_FAULT_KILL;
          fault_slot_reg[ctx*4+:4]   <= 4'd0;
          fault_pc_reg[ctx*32+:32]   <= 32'd0;
          fault_addr_reg[ctx*32+:32] <= 32'd0;
        end
      end
    end
  endgenerate

  // Configuration writes
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      mode_reg       <= `CEU_MODE_SCC;
      retry_reg      <= RETRY_RESET;
      irq_enable_reg <= {IRQ_BITS{1'b0}};
    end else if (wr_accept && write_global) begin
      if (write_word == `CEU_REG_MODE) begin
        mode_reg <= s_apb_pwdata[1:0];
      end
      if (write_word == `CEU_REG_RETRY) begin
        retry_reg <= s_apb_pwdata[7:0];
      end
      if (write_word == `CEU_REG_IRQ_ENABLE) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_BITS-1:0];
      end
    end
  end

  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_config
      always @(posedge clk) begin
        if (!rst_n_reg) begin
          weight_reg[ctx*8+:8]            <= WEIGHT_RESET;
          quota_warps_reg[ctx*5+:5]       <= QUOTA_WARPS_MAX;
          quota_blocks_reg[ctx*9+:9]      <= QUOTA_BLOCKS_MAX;
          slm_base_reg[ctx*SLM_W+:SLM_W]  <= {SLM_W{1'b0}};
          slm_limit_reg[ctx*SLM_W+:SLM_W] <= {SLM_W{1'b0}};
        end else if (ctx_write[ctx]) begin
          case (write_reg)
            `CEU_REG_C_QUOTA: begin
              quota_warps_reg[ctx*5+:5]  <= s_apb_pwdata[4:0];
              quota_blocks_reg[ctx*9+:9] <= s_apb_pwdata[24:16];
            end
            `CEU_REG_C_WEIGHT:    weight_reg[ctx*8+:8] <= s_apb_pwdata[7:0];
            `CEU_REG_C_SLM_BASE:  slm_base_reg[ctx*SLM_W+:SLM_W] <= s_apb_pwdata[SLM_W-1:0];
            `CEU_REG_C_SLM_LIMIT: slm_limit_reg[ctx*SLM_W+:SLM_W] <= s_apb_pwdata[SLM_W-1:0];
            default:              ;
          endcase
        end
      end
    end
  endgenerate

  // Interrupt status, set wins over clear
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      irq_status_reg <= {IRQ_BITS{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg &
          ~(irq_status_write ? s_apb_pwdata[IRQ_BITS-1:0] : {IRQ_BITS{1'b0}})) |
          {preempt_done, msg_error, kill_done, fault_new};
    end
  end

  // Count message errors, untouched by PERF_CLEAR
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      msg_errors_reg <= 32'd0;
    end else if (msg_error) begin
      msg_errors_reg <= msg_errors_reg + 32'd1;
    end
  end

  // Find the context of each port's grant
  reg [CTXS*3-1:0] ctx_grants;
  reg [CTX_W-1:0] grant_ctx;
  integer port;
  always @(*) begin
    ctx_grants = {CTXS * 3{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      grant_ctx = warp_ctx[grant_slot[port*SLOT_W+:SLOT_W]*CTX_W+:CTX_W];
      for (index = 0; index < CTXS; index = index + 1) begin
        if (grant_valid[port] && (grant_ctx == index[CTX_W-1:0])) begin
          ctx_grants[index*3+:3] = ctx_grants[index*3+:3] + 3'd1;
        end
      end
    end
  end

  // Count events, cleared together by PERF_CLEAR
  // The grants of a cycle are added to C_ISSUED a cycle later, and a read
  // adds the grants still held, so C_ISSUED reads as if counted at once.
  wire [COUNTERS-1:0] counter_event;
  reg  [  CTXS*3-1:0] ctx_grants_reg;
  wire [ CTXS*32-1:0] ctx_issued_view;

  assign counter_event[CNT_CYCLES] = 1'b1;
  assign counter_event[CNT_FPU_BUSY] = fpu_feed_valid && fpu_feed_ready;
  assign counter_event[CNT_INT_BUSY] = int_feed_valid && int_feed_ready;
  assign counter_event[CNT_ISSUED+:PORTS] = grant_valid;

  always @(posedge clk) begin
    if (!rst_n_reg || perf_clear) begin
      counter_reg     <= {COUNTERS * 32{1'b0}};
      ctx_dropped_reg <= {CTXS * 32{1'b0}};
      ctx_issued_reg  <= {CTXS * 32{1'b0}};
      ctx_retired_reg <= {CTXS * 32{1'b0}};
      ctx_grants_reg  <= {CTXS * 3{1'b0}};
    end else begin
      ctx_grants_reg <= ctx_grants;
      for (index = 0; index < COUNTERS; index = index + 1) begin
        if (counter_event[index]) begin
          counter_reg[index*32+:32] <= counter_reg[index*32+:32] + 32'd1;
        end
      end
      for (index = 0; index < CTXS; index = index + 1) begin
        if (drop_pulse[index]) begin
          ctx_dropped_reg[index*32+:32] <= ctx_dropped_reg[index*32+:32] + 32'd1;
        end
        if (retire_pulse[index]) begin
          ctx_retired_reg[index*32+:32] <= ctx_retired_reg[index*32+:32] + 32'd1;
        end
        ctx_issued_reg[index*32+:32] <= ctx_issued_view[index*32+:32];
      end
    end
  end

  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_issued
      assign ctx_issued_view[ctx*32+:32] = ctx_issued_reg[ctx*32+:32] +
          {29'd0, ctx_grants_reg[ctx*3+:3]};
    end
  endgenerate

  // Show each context's state in a nibble of CTX_STATE
  wire [31:0] ctx_state_view;

  generate
    for (ctx = 0; ctx < 8; ctx = ctx + 1) begin : g_state_view
      if (ctx < CTXS) begin : g_used
        assign ctx_state_view[ctx*4+:4] = {1'b0, pstate[ctx*PST_W+:PST_W]};
      end else begin : g_unused
        assign ctx_state_view[ctx*4+:4] = 4'd0;
      end
    end
  endgenerate

  // Read data
  reg [31:0] read_value;
  reg        read_legal;
  always @(*) begin
    read_value = 32'd0;
    read_legal = 1'b1;
    if (in_global) begin
      case (word)
        `CEU_REG_ID: read_value = (VARIANT == `CEU_VARIANT_C) ? ID_C : ID_G;
        `CEU_REG_CAPS:
        read_value = {
          8'd0, CAPS_CONTEXTS, CAPS_WARPS, 7'd0, (VARIANT == `CEU_VARIANT_C) ? 1'b1 : 1'b0
        };
        `CEU_REG_MODE: read_value = {30'd0, mode_reg};
        `CEU_REG_RETRY: read_value = {24'd0, retry_reg};
        `CEU_REG_IRQ_STATUS: read_value = {{32 - IRQ_BITS{1'b0}}, irq_status_reg};
        `CEU_REG_IRQ_ENABLE: read_value = {{32 - IRQ_BITS{1'b0}}, irq_enable_reg};
        `CEU_REG_CTX_STATE: read_value = ctx_state_view;
        `CEU_REG_CYCLES: read_value = counter_reg[CNT_CYCLES*32+:32];
        `CEU_REG_FPU_BUSY: read_value = counter_reg[CNT_FPU_BUSY*32+:32];
        `CEU_REG_INT_BUSY: read_value = counter_reg[CNT_INT_BUSY*32+:32];
        `CEU_REG_ISSUED_FPU: read_value = counter_reg[(CNT_ISSUED+PORT_FPU)*32+:32];
        `CEU_REG_ISSUED_INT: read_value = counter_reg[(CNT_ISSUED+PORT_INT)*32+:32];
        `CEU_REG_ISSUED_LSU: read_value = counter_reg[(CNT_ISSUED+PORT_LSU)*32+:32];
        `CEU_REG_ISSUED_CTRL: read_value = counter_reg[(CNT_ISSUED+PORT_CTRL)*32+:32];
        `CEU_REG_PERF_CLEAR: read_value = 32'd0;
        `CEU_REG_MSG_ERRORS: read_value = msg_errors_reg;
        default: read_legal = 1'b0;
      endcase
    end else if (in_ctx) begin
      case (sel_reg)
        `CEU_REG_C_CTRL:
        read_value = {27'd0, ctx_busy[sel_ctx], 1'b0, pstate[sel_ctx*PST_W+:PST_W]};
        `CEU_REG_C_QUOTA:
        read_value = {7'd0, quota_blocks_reg[sel_ctx*9+:9], 11'd0, quota_warps_reg[sel_ctx*5+:5]};
        `CEU_REG_C_WEIGHT: read_value = {24'd0, weight_reg[sel_ctx*8+:8]};
        `CEU_REG_C_SLM_BASE: read_value = {{32 - SLM_W{1'b0}}, slm_base_reg[sel_ctx*SLM_W+:SLM_W]};
        `CEU_REG_C_SLM_LIMIT:
        read_value = {{32 - SLM_W{1'b0}}, slm_limit_reg[sel_ctx*SLM_W+:SLM_W]};
        `CEU_REG_C_FCAUSE:
        read_value = {
          fault_recorded_reg[sel_ctx],
          19'd0,
          fault_slot_reg[sel_ctx*4+:4],
          fault_code_reg[sel_ctx*8+:8]
        };
        `CEU_REG_C_FPC: read_value = fault_pc_reg[sel_ctx*32+:32];
        `CEU_REG_C_FADDR: read_value = fault_addr_reg[sel_ctx*32+:32];
        `CEU_REG_C_HEADROOM:
        read_value = {
          7'd0, ctx_headroom_blocks[sel_ctx*9+:9], 11'd0, ctx_headroom_warps[sel_ctx*5+:5]
        };
        `CEU_REG_C_DROPPED: read_value = ctx_dropped_reg[sel_ctx*32+:32];
        `CEU_REG_C_ISSUED: read_value = ctx_issued_view[sel_ctx*32+:32];
        `CEU_REG_C_RETIRED: read_value = ctx_retired_reg[sel_ctx*32+:32];
        `CEU_REG_C_SAVE_BASE: read_value = cfg_save_base[sel_ctx*32+:32];
        `CEU_REG_C_SAVE_SIZE:
        read_value = {{32 - BYTES_W{1'b0}}, save_size[sel_ctx*BYTES_W+:BYTES_W]};
        default: read_legal = 1'b0;
      endcase
    end else begin
      read_legal = 1'b0;
    end
    if (!read_legal) begin
      read_value = 32'd0;
    end
  end

  // Register the response in the setup phase
  wire        setup;
  reg  [31:0] prdata_reg;
  reg         pslverr_reg;

  assign setup = rst_n_reg && s_apb_psel && !s_apb_penable;

  always @(posedge clk) begin
    if (!rst_n_reg || !setup) begin
      // A transfer set up in reset is refused, because nothing was decoded for it
      prdata_reg   <= 32'd0;
      pslverr_reg  <= !rst_n_reg && s_apb_psel && !s_apb_penable;
      write_ok_reg <= 1'b0;
    end else begin
      prdata_reg   <= s_apb_pwrite ? 32'd0 : read_value;
      pslverr_reg  <= s_apb_pwrite ? wr_error : !read_legal;
      write_ok_reg <= s_apb_pwrite && !wr_error;
    end
  end

  always @(posedge clk) begin
    if (setup) begin
      write_addr_reg <= s_apb_paddr[`CEU_APB_ADDR_W-1:2];
    end
  end

  // Refuse a transfer that met reset in either phase. Its access phase waits
  // for the end of reset, and the registers above were cleared meanwhile.
  reg refuse_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      refuse_reg <= s_apb_psel;
    end else if (!s_apb_psel || s_apb_penable) begin
      refuse_reg <= 1'b0;
    end
  end

  // APB response without wait states outside reset
  assign s_apb_pready     = rst_n_reg;
  assign s_apb_prdata     = rst_n_reg ? prdata_reg : 32'd0;
  assign s_apb_pslverr    = rst_n_reg && (pslverr_reg || refuse_reg);

  // Outputs
  assign irq              = rst_n_reg && |(irq_status_reg & irq_enable_reg);
  assign cfg_mode         = mode_reg;
  assign cfg_retry_limit  = retry_reg;
  assign cfg_weight       = weight_reg;
  assign cfg_quota_warps  = quota_warps_reg;
  assign cfg_quota_blocks = quota_blocks_reg;
  assign cfg_slm_base     = slm_base_reg;
  assign cfg_slm_limit    = slm_limit_reg;
  assign ctx_pstate       = pstate;

endmodule
