// Context state machine

`include "ceu_defs.vh"

module ceu_ctrl_ctx (
    input wire clk,
    input wire rst_n,

    // Commands taken in the access cycle
    input wire cmd_enable,
    input wire cmd_kill,
    input wire cmd_inval,
    input wire cmd_disable,
    input wire cmd_preempt,
    input wire cmd_resume,
    input wire save_base_write,
    input wire [31:6] save_base_data,

    // Judgement in the setup cycle
    input  wire ctx_header,
    output wire stopped,
    output wire enable_ok,
    output wire kill_ok,
    output wire disable_ok,
    output wire preempt_ok,
    output wire resume_ok,
    output wire save_base_ok,

    // State
    output wire [`CEU_PST_W-1:0] pstate,
    output wire [           1:0] run_state,
    output wire                  stop,
    output wire                  drain_kill,
    output wire                  busy,
    input  wire                  ctx_live,

    // Faults
    input wire fault_hit,

    // Invalidation, SLM zeroing and drain
    output wire inval_req,
    input  wire ifetch_inval_busy,
    input  wire lsu_inval_busy,
    output wire slm_zero_req,
    input  wire slm_zero_busy,
    input  wire ifetch_ctx_busy,
    input  wire drain_busy,

    // Save engine
    output wire                         preempt_req,
    output wire                         resume_req,
    input  wire                         save_done_pulse,
    input  wire [`CEU_SAVE_BYTES_W-1:0] save_bytes,
    input  wire                         resume_done,
    input  wire                         save_busy,
    output wire [                 31:0] save_base,
    output wire [`CEU_SAVE_BYTES_W-1:0] save_size,

    // Interrupt events
    output wire kill_done,
    output wire preempt_done
);

  localparam PST_W = `CEU_PST_W;
  localparam BYTES_W = `CEU_SAVE_BYTES_W;
  localparam LINE_SHIFT = 6;
  localparam BASE_W = 32 - LINE_SHIFT;

  reg  [  PST_W-1:0] pstate_reg;
  reg  [  PST_W-1:0] pstate_next;
  reg  [        1:0] run_state_reg;
  reg  [        1:0] run_state_next;
  reg                stop_reg;
  reg                drain_kill_reg;
  reg                enabling_reg;
  reg                req_sent_reg;
  reg                inval_req_reg;
  reg                slm_zero_req_reg;
  reg                resume_wait_reg;
  reg                save_done_reg;
  reg                preempt_req_reg;
  reg                resume_req_reg;
  reg  [ BASE_W-1:0] save_base_reg;
  reg  [BYTES_W-1:0] save_bytes_reg;
  reg  [BYTES_W-1:0] save_size_reg;

  // Decode the state
  wire               in_disabled;
  wire               in_enabled;
  wire               in_draining;
  wire               in_halted;
  wire               in_preempting;
  wire               in_preempted;
  wire               in_resuming;

  assign in_disabled   = pstate_reg == `CEU_PST_DISABLED;
  assign in_enabled    = pstate_reg == `CEU_PST_ENABLED;
  assign in_draining   = pstate_reg == `CEU_PST_DRAINING;
  assign in_halted     = pstate_reg == `CEU_PST_HALTED;
  assign in_preempting = pstate_reg == `CEU_PST_PREEMPTING;
  assign in_preempted  = pstate_reg == `CEU_PST_PREEMPTED;
  assign in_resuming   = pstate_reg == `CEU_PST_RESUMING;

  // Track invalidation and drain
  wire inval_active;
  wire enable_busy;
  wire enable_done;
  wire resume_go;
  wire drain_done;

  assign inval_active = inval_req_reg || ifetch_inval_busy || lsu_inval_busy;
  assign enable_busy = ifetch_inval_busy || lsu_inval_busy || slm_zero_busy;
  assign enable_done = enabling_reg && !req_sent_reg && !enable_busy;
  assign resume_go = resume_wait_reg && !inval_active && (pstate_next == `CEU_PST_RESUMING);
  assign drain_done = in_draining && !ctx_live && !ifetch_ctx_busy && !drain_busy && !save_busy;

  // Judge commands against the state
  // A PREEMPT is refused for a fault reported in its setup cycle, because the
  // fault drains the context in the access cycle after the response is set.
  assign stopped = (in_disabled || in_halted) && !enabling_reg;
  assign enable_ok = stopped;
  assign kill_ok = in_enabled || in_preempting || in_preempted || in_resuming;
  assign disable_ok = !enabling_reg && !ctx_header && !fault_hit &&
      (in_halted || (in_enabled && !ctx_live));
  assign preempt_ok = in_enabled && !fault_hit && !enabling_reg && !inval_active;
  assign resume_ok = in_preempted && !inval_active;
  assign save_base_ok = !in_preempting && !in_resuming;

  // Choose the next state
  always @(*) begin
    pstate_next = pstate_reg;
    case (pstate_reg)
      `CEU_PST_ENABLED: begin
        if (cmd_kill || fault_hit) begin
          pstate_next = `CEU_PST_DRAINING;
        end else if (cmd_disable) begin
          pstate_next = `CEU_PST_DISABLED;
        end else if (cmd_preempt) begin
          pstate_next = `CEU_PST_PREEMPTING;
        end
      end
      `CEU_PST_DRAINING: begin
        if (drain_done) begin
          pstate_next = `CEU_PST_HALTED;
        end
      end
      `CEU_PST_PREEMPTING: begin
        if (cmd_kill || fault_hit) begin
          pstate_next = `CEU_PST_DRAINING;
        end else if (save_done_reg && !ctx_live) begin
          pstate_next = `CEU_PST_PREEMPTED;
        end
      end
      `CEU_PST_PREEMPTED: begin
        if (cmd_kill) begin
          pstate_next = `CEU_PST_HALTED;
        end else if (cmd_resume) begin
          pstate_next = `CEU_PST_RESUMING;
        end
      end
      `CEU_PST_RESUMING: begin
        if (cmd_kill || fault_hit) begin
          pstate_next = `CEU_PST_DRAINING;
        end else if (resume_done) begin
          pstate_next = `CEU_PST_ENABLED;
        end
      end
      default: begin
        if (enable_done) begin
          pstate_next = `CEU_PST_ENABLED;
        end else if (cmd_disable) begin
          pstate_next = `CEU_PST_DISABLED;
        end
      end
    endcase
  end

  // Map to the run state of the execution units
  always @(*) begin
    case (pstate_next)
      `CEU_PST_PREEMPTING: run_state_next = `CEU_CTX_ENABLED;
      `CEU_PST_RESUMING:   run_state_next = `CEU_CTX_ENABLED;
      `CEU_PST_PREEMPTED:  run_state_next = `CEU_CTX_HALTED;
      default:             run_state_next = pstate_next[1:0];
    endcase
  end

  // Register the state and its requests
  always @(posedge clk) begin
    if (!rst_n) begin
      pstate_reg       <= `CEU_PST_DISABLED;
      run_state_reg    <= `CEU_CTX_DISABLED;
      stop_reg         <= 1'b0;
      drain_kill_reg   <= 1'b0;
      enabling_reg     <= 1'b0;
      req_sent_reg     <= 1'b0;
      inval_req_reg    <= 1'b0;
      slm_zero_req_reg <= 1'b0;
      resume_wait_reg  <= 1'b0;
      save_done_reg    <= 1'b0;
      preempt_req_reg  <= 1'b0;
      resume_req_reg   <= 1'b0;
    end else begin
      pstate_reg <= pstate_next;
      run_state_reg <= run_state_next;
      stop_reg <= (pstate_next == `CEU_PST_PREEMPTING) || (pstate_next == `CEU_PST_PREEMPTED);
      inval_req_reg <= cmd_enable || cmd_inval || cmd_resume;
      slm_zero_req_reg <= cmd_enable;
      req_sent_reg <= cmd_enable;
      preempt_req_reg <= in_enabled && (pstate_next == `CEU_PST_PREEMPTING);
      resume_req_reg <= resume_go;

      if ((in_enabled || in_preempting || in_resuming) && (pstate_next == `CEU_PST_DRAINING)) begin
        drain_kill_reg <= cmd_kill;
      end else if (in_preempted && cmd_kill) begin
        drain_kill_reg <= 1'b1;
      end else if (enable_done) begin
        drain_kill_reg <= 1'b0;
      end

      if (cmd_enable) begin
        enabling_reg <= 1'b1;
      end else if (enable_done) begin
        enabling_reg <= 1'b0;
      end

      if (in_preempted && (pstate_next == `CEU_PST_RESUMING)) begin
        resume_wait_reg <= 1'b1;
      end else if (resume_go || (pstate_next != `CEU_PST_RESUMING)) begin
        resume_wait_reg <= 1'b0;
      end

      if (pstate_next != `CEU_PST_PREEMPTING) begin
        save_done_reg <= 1'b0;
      end else if (save_done_pulse) begin
        save_done_reg <= 1'b1;
      end
    end
  end

  // Keep the save base and the size of the last image
  always @(posedge clk) begin
    if (!rst_n) begin
      save_base_reg  <= {BASE_W{1'b0}};
      save_bytes_reg <= {BYTES_W{1'b0}};
      save_size_reg  <= {BYTES_W{1'b0}};
    end else begin
      if (save_base_write) begin
        save_base_reg <= save_base_data;
      end
      if (in_preempting && save_done_pulse) begin
        save_bytes_reg <= save_bytes;
      end
      if (in_preempting && (pstate_next == `CEU_PST_PREEMPTED)) begin
        save_size_reg <= save_bytes_reg;
      end
    end
  end

  // Outputs
  assign pstate       = pstate_reg;
  assign run_state    = run_state_reg;
  assign stop         = stop_reg;
  assign drain_kill   = drain_kill_reg;
  assign busy         = enabling_reg || resume_wait_reg || inval_req_reg || enable_busy;
  assign inval_req    = inval_req_reg;
  assign slm_zero_req = slm_zero_req_reg;
  assign preempt_req  = preempt_req_reg;
  assign resume_req   = resume_req_reg;
  assign save_base    = {save_base_reg, {LINE_SHIFT{1'b0}}};
  assign save_size    = save_size_reg;
  assign kill_done    = drain_done || (in_preempted && cmd_kill);
  assign preempt_done = in_preempting && (pstate_next == `CEU_PST_PREEMPTED);

endmodule
