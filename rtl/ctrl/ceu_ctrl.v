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
    input  wire [`CEU_APB_ADDR_W-1:0] s_apb_paddr,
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
    output wire [`CEU_CONTEXTS*2-1:0] ctx_state,
    output wire [  `CEU_CONTEXTS-1:0] ctx_drain_kill,
    input  wire [  `CEU_CONTEXTS-1:0] ctx_live,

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

    // Dispatch status
    input wire [`CEU_CONTEXTS*5-1:0] ctx_headroom_warps,
    input wire [`CEU_CONTEXTS*9-1:0] ctx_headroom_blocks,
    input wire [  `CEU_CONTEXTS-1:0] drop_pulse,
    input wire [  `CEU_CONTEXTS-1:0] retire_pulse,

    // Message errors not tied to a context
    input wire msg_error,

    // Performance events
    input wire [           `CEU_PORTS-1:0] perf_grant_valid,
    input wire [`CEU_PORTS*`CEU_CTX_W-1:0] perf_grant_ctx,
    input wire                             perf_fpu_busy,
    input wire                             perf_int_busy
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
  localparam SLM_W = 17;
  localparam [31:0] ID_G = 32'h43455547;
  localparam [31:0] ID_C = 32'h43455543;
  localparam [7:0] CAPS_WARPS = `CEU_WARPS;
  localparam [7:0] CAPS_CONTEXTS = `CEU_CONTEXTS;
  localparam [4:0] QUOTA_WARPS_MAX = `CEU_WARPS;
  localparam [8:0] QUOTA_BLOCKS_MAX = `CEU_BLOCKS;
  localparam [31:0] SLM_MAX = `CEU_SLM_BYTES;
  localparam [7:0] RETRY_RESET = 8'd16;
  localparam [7:0] WEIGHT_RESET = 8'd1;
  localparam IRQ_BITS = `CEU_IRQ_MSG_ERROR + 1;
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
  reg  [         CTXS*2-1:0] state_reg;
  reg  [           CTXS-1:0] drain_kill_reg;
  reg  [           CTXS-1:0] enabling_reg;
  reg  [           CTXS-1:0] req_sent_reg;
  reg  [           CTXS-1:0] inval_req_reg;
  reg  [           CTXS-1:0] slm_zero_req_reg;
  reg  [           CTXS-1:0] fault_recorded_reg;
  reg  [         CTXS*8-1:0] fault_code_reg;
  reg  [         CTXS*4-1:0] fault_slot_reg;
  reg  [        CTXS*32-1:0] fault_pc_reg;
  reg  [        CTXS*32-1:0] fault_addr_reg;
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
  assign in_global = s_apb_paddr < `CEU_REG_CTX_BASE;
  assign in_ctx    = (s_apb_paddr >= `CEU_REG_CTX_BASE) &&
      (s_apb_paddr < (`CEU_REG_CTX_BASE + CTXS * `CEU_REG_CTX_STRIDE));
  assign sel_ctx = s_apb_paddr[7:6];
  assign sel_reg = {s_apb_paddr[5:2], 2'b00};
  assign strobe_ok = s_apb_pstrb == 4'hF;

  // State of the selected context
  wire [1:0] sel_state;
  wire       sel_enabling;
  wire       sel_stopped;
  wire [3:0] command;
  wire       command_one;
  wire       enable_ok;
  wire       kill_ok;
  wire       disable_ok;
  wire       command_ok;

  assign sel_state = state_reg[sel_ctx*2+:2];
  assign sel_enabling = enabling_reg[sel_ctx];
  assign sel_stopped  = ((sel_state == `CEU_CTX_DISABLED) || (sel_state == `CEU_CTX_HALTED)) &&
      !sel_enabling;
  assign command = s_apb_pwdata[3:0];
  assign command_one = (command != 4'd0) && ((command & (command - 4'd1)) == 4'd0);
  assign enable_ok = sel_stopped;
  assign kill_ok = sel_state == `CEU_CTX_ENABLED;
  assign disable_ok   = !sel_enabling && ((sel_state == `CEU_CTX_HALTED) ||
      ((sel_state == `CEU_CTX_ENABLED) && !ctx_live[sel_ctx]));
  assign command_ok   = command_one &&
      (!command[`CEU_CCTRL_ENABLE] || enable_ok) &&
      (!command[`CEU_CCTRL_KILL] || kill_ok) &&
      (!command[`CEU_CCTRL_DISABLE] || disable_ok);

  // Check a new SLM window against the other contexts
  wire [     31:0] window_value;
  wire             window_value_ok;
  wire [SLM_W-1:0] new_base;
  wire [SLM_W-1:0] new_limit;
  wire [ CTXS-1:0] window_clash;
  wire             window_ok;

  assign window_value = s_apb_pwdata;
  assign window_value_ok = (window_value <= SLM_MAX) && (window_value[6:0] == 7'd0);
  assign new_base        = (sel_reg == `CEU_REG_C_SLM_BASE) ? window_value[SLM_W-1:0] :
      slm_base_reg[sel_ctx*SLM_W+:SLM_W];
  assign new_limit       = (sel_reg == `CEU_REG_C_SLM_LIMIT) ? window_value[SLM_W-1:0] :
      slm_limit_reg[sel_ctx*SLM_W+:SLM_W];

  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_clash
      wire [SLM_W-1:0] other_base;
      wire [SLM_W-1:0] other_limit;

      assign other_base = slm_base_reg[ctx*SLM_W+:SLM_W];
      assign other_limit = slm_limit_reg[ctx*SLM_W+:SLM_W];
      assign window_clash[ctx] = (sel_ctx != ctx) && (new_base < new_limit) &&
          (other_base < other_limit) && (new_base < other_limit) && (other_base < new_limit);
    end
  endgenerate

  assign window_ok = sel_stopped && window_value_ok && (window_clash == {CTXS{1'b0}});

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
        default: wr_legal = 1'b0;
      endcase
    end
  end

  wire wr_accept;
  wire wr_error;
  reg write_ok_reg;
  wire perf_clear;
  wire irq_status_write;
  wire [CTXS-1:0] ctx_write;

  assign wr_accept        = wr_access && write_ok_reg;
  assign wr_error         = !(strobe_ok && wr_legal);
  assign perf_clear       = wr_accept && in_global && (word == `CEU_REG_PERF_CLEAR);
  assign irq_status_write = wr_accept && in_global && (word == `CEU_REG_IRQ_STATUS);
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_write
      assign ctx_write[ctx] = wr_accept && in_ctx && (sel_ctx == ctx);
    end
  endgenerate

  // Select the first fault of each context by source number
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

  // Context commands and state machine
  wire [CTXS-1:0] cmd_enable;
  wire [CTXS-1:0] cmd_kill;
  wire [CTXS-1:0] cmd_inval;
  wire [CTXS-1:0] cmd_disable;
  wire [CTXS-1:0] kill_done;
  wire [CTXS-1:0] fault_new;
  wire [CTXS-1:0] ctx_busy;

  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      wire [1:0] state;
      wire       control_write;
      wire       enable_done;

      assign state = state_reg[ctx*2+:2];
      assign control_write = ctx_write[ctx] && (sel_reg == `CEU_REG_C_CTRL);
      assign cmd_enable[ctx] = control_write && command[`CEU_CCTRL_ENABLE];
      assign cmd_kill[ctx] = control_write && command[`CEU_CCTRL_KILL];
      assign cmd_inval[ctx] = control_write && command[`CEU_CCTRL_INVAL];
      assign cmd_disable[ctx] = control_write && command[`CEU_CCTRL_DISABLE];
      assign fault_new[ctx] = fault_hit[ctx] && !fault_recorded_reg[ctx];
      assign ctx_busy[ctx] = ifetch_inval_busy[ctx] || lsu_inval_busy[ctx] || slm_zero_busy[ctx];
      assign enable_done = enabling_reg[ctx] && !req_sent_reg[ctx] && !ctx_busy[ctx];
      assign kill_done[ctx] = (state == `CEU_CTX_DRAINING) && !ctx_live[ctx] &&
          !ifetch_ctx_busy[ctx] && !lsu_ctx_busy[ctx];

      always @(posedge clk) begin
        if (!rst_n_reg) begin
          state_reg[ctx*2+:2]   <= `CEU_CTX_DISABLED;
          drain_kill_reg[ctx]   <= 1'b0;
          enabling_reg[ctx]     <= 1'b0;
          req_sent_reg[ctx]     <= 1'b0;
          inval_req_reg[ctx]    <= 1'b0;
          slm_zero_req_reg[ctx] <= 1'b0;
        end else begin
          inval_req_reg[ctx]    <= cmd_enable[ctx] || cmd_inval[ctx];
          slm_zero_req_reg[ctx] <= cmd_enable[ctx];
          req_sent_reg[ctx]     <= cmd_enable[ctx];
          case (state)
            `CEU_CTX_ENABLED: begin
              if (cmd_kill[ctx] || fault_hit[ctx]) begin
                state_reg[ctx*2+:2] <= `CEU_CTX_DRAINING;
                drain_kill_reg[ctx] <= cmd_kill[ctx];
              end else if (cmd_disable[ctx] && !ctx_live[ctx]) begin
                // A header accepted in the setup phase makes the context live after
                // DISABLE was judged legal, so the command is dropped without error.
                state_reg[ctx*2+:2] <= `CEU_CTX_DISABLED;
              end
            end
            `CEU_CTX_DRAINING: begin
              if (kill_done[ctx]) begin
                state_reg[ctx*2+:2] <= `CEU_CTX_HALTED;
              end
            end
            default: begin
              if (cmd_enable[ctx]) begin
                enabling_reg[ctx] <= 1'b1;
              end else if (enable_done) begin
                enabling_reg[ctx]   <= 1'b0;
                drain_kill_reg[ctx] <= 1'b0;
                state_reg[ctx*2+:2] <= `CEU_CTX_ENABLED;
              end else if (cmd_disable[ctx]) begin
                state_reg[ctx*2+:2] <= `CEU_CTX_DISABLED;
              end
            end
          endcase
        end
      end

      // Keep the first fault, or the kill, until the next enable
      always @(posedge clk) begin
        if (!rst_n_reg) begin
          fault_recorded_reg[ctx] <= 1'b0;
          fault_code_reg[ctx*8+:8] <= `CEU_FAULT_NONE;
          fault_slot_reg[ctx*4+:4] <= 4'd0;
          fault_pc_reg[ctx*32+:32] <= 32'd0;
          fault_addr_reg[ctx*32+:32] <= 32'd0;
        end else if (cmd_enable[ctx]) begin
          fault_recorded_reg[ctx] <= 1'b0;
          fault_code_reg[ctx*8+:8] <= `CEU_FAULT_NONE;
          fault_slot_reg[ctx*4+:4] <= 4'd0;
          fault_pc_reg[ctx*32+:32] <= 32'd0;
          fault_addr_reg[ctx*32+:32] <= 32'd0;
        end else if (fault_new[ctx]) begin
          fault_recorded_reg[ctx] <= 1'b1;
          fault_code_reg[ctx*8+:8] <= fault_pick[ctx*FREP_W+0+:8];
          fault_slot_reg[ctx*4+:4] <= fault_pick[ctx*FREP_W+10+:4];
          fault_pc_reg[ctx*32+:32] <= fault_pick[ctx*FREP_W+14+:32];
          fault_addr_reg[ctx*32+:32] <= fault_pick[ctx*FREP_W+46+:32];
        end else if (cmd_kill[ctx] && !fault_recorded_reg[ctx]) begin
          fault_recorded_reg[ctx] <= 1'b1;
          fault_code_reg[ctx*8+:8] <= `CEU_FAULT_KILL;
          fault_slot_reg[ctx*4+:4] <= 4'd0;
          fault_pc_reg[ctx*32+:32] <= 32'd0;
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
    end else if (wr_accept && in_global) begin
      if (word == `CEU_REG_MODE) begin
        mode_reg <= s_apb_pwdata[1:0];
      end
      if (word == `CEU_REG_RETRY) begin
        retry_reg <= s_apb_pwdata[7:0];
      end
      if (word == `CEU_REG_IRQ_ENABLE) begin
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
          case (sel_reg)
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
          {msg_error, kill_done, fault_new};
    end
  end

  // Count message errors, untouched by PERF_CLEAR
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      msg_errors_reg <= 32'd0;
    end else begin
      msg_errors_reg <= msg_errors_reg + {31'd0, msg_error};
    end
  end

  // Count events, cleared together by PERF_CLEAR
  reg [CTXS*3-1:0] ctx_grants;
  integer port;
  always @(*) begin
    ctx_grants = {CTXS * 3{1'b0}};
    for (index = 0; index < CTXS; index = index + 1) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (perf_grant_valid[port] && (perf_grant_ctx[port*CTX_W+:CTX_W] == index[CTX_W-1:0])) begin
          ctx_grants[index*3+:3] = ctx_grants[index*3+:3] + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg || perf_clear) begin
      counter_reg     <= {COUNTERS * 32{1'b0}};
      ctx_dropped_reg <= {CTXS * 32{1'b0}};
      ctx_issued_reg  <= {CTXS * 32{1'b0}};
      ctx_retired_reg <= {CTXS * 32{1'b0}};
    end else begin
      counter_reg[CNT_CYCLES*32+:32] <= counter_reg[CNT_CYCLES*32+:32] + 32'd1;
      counter_reg[CNT_FPU_BUSY*32+:32] <= counter_reg[CNT_FPU_BUSY*32+:32] + {31'd0, perf_fpu_busy};
      counter_reg[CNT_INT_BUSY*32+:32] <= counter_reg[CNT_INT_BUSY*32+:32] + {31'd0, perf_int_busy};
      for (port = 0; port < PORTS; port = port + 1) begin
        counter_reg[(CNT_ISSUED+port)*32+:32] <= counter_reg[(CNT_ISSUED+port)*32+:32] +
            {31'd0, perf_grant_valid[port]};
      end
      for (index = 0; index < CTXS; index = index + 1) begin
        ctx_dropped_reg[index*32+:32] <= ctx_dropped_reg[index*32+:32] + {31'd0, drop_pulse[index]};
        ctx_issued_reg[index*32+:32] <= ctx_issued_reg[index*32+:32] +
            {29'd0, ctx_grants[index*3+:3]};
        ctx_retired_reg[index*32+:32] <= ctx_retired_reg[index*32+:32] +
            {31'd0, retire_pulse[index]};
      end
    end
  end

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
        `CEU_REG_CTX_STATE: read_value = {{32 - CTXS * 2{1'b0}}, state_reg};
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
        read_value = {
          27'd0,
          enabling_reg[sel_ctx] || inval_req_reg[sel_ctx] || ctx_busy[sel_ctx],
          2'd0,
          sel_state
        };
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
        `CEU_REG_C_ISSUED: read_value = ctx_issued_reg[sel_ctx*32+:32];
        `CEU_REG_C_RETIRED: read_value = ctx_retired_reg[sel_ctx*32+:32];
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
  assign ctx_state        = state_reg;
  assign ctx_drain_kill   = drain_kill_reg;
  assign inval_req        = inval_req_reg;
  assign slm_zero_req     = slm_zero_req_reg;

endmodule
