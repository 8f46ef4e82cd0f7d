// Preemption coverage at the ports

`include "ceu_defs.vh"

module ceu_preempt_cov (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       m_done_tvalid,
    input logic                       m_done_tready,
    input logic [    `CEU_DONE_W-1:0] m_done_tdata,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [`CEU_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [               31:0] s_apb_pwdata,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic [               31:0] s_apb_prdata
);

  typedef enum int {
    KILL_PREEMPTING,
    KILL_PREEMPTED,
    KILL_RESUMING
  } kill_state_e;

  typedef enum int {
    REFUSED_PREEMPT,
    REFUSED_RESUME,
    REFUSED_SAVE_BASE,
    REFUSED_SAVE_SIZE
  } refused_e;

  typedef enum int {
    BEAT_PREEMPTED,
    BEAT_FINAL_AFTER_SAVE
  } beat_e;

  // A KILL by the state that the context last read as
  covergroup cg_preempt_kill with function sample (kill_state_e state);
    state_cp: coverpoint state {
      bins preempting = {KILL_PREEMPTING};
      bins preempted = {KILL_PREEMPTED};
      bins resuming = {KILL_RESUMING};
    }
  endgroup

  // A write refused with PSLVERR, by register and command
  covergroup cg_preempt_refused with function sample (refused_e kind);
    kind_cp: coverpoint kind {
      bins preempt = {REFUSED_PREEMPT};
      bins resume = {REFUSED_RESUME};
      bins save_base = {REFUSED_SAVE_BASE};
      bins save_size = {REFUSED_SAVE_SIZE};
    }
  endgroup

  // Completion beats of saved warps
  covergroup cg_preempt_beat with function sample (beat_e kind);
    kind_cp: coverpoint kind {
      bins preempted = {BEAT_PREEMPTED};
      bins final_after_save = {BEAT_FINAL_AFTER_SAVE};
    }
  endgroup

  // Save and restore faults as C_FCAUSE reads them
  covergroup cg_preempt_fault with function sample (logic [7:0] code);
    code_cp: coverpoint code {
      bins save = {`CEU_FAULT_SAVE};
      bins restore = {`CEU_FAULT_RESTORE};
    }
  endgroup

  cg_preempt_kill kill_cg = new();
  cg_preempt_refused refused_cg = new();
  cg_preempt_beat beat_cg = new();
  cg_preempt_fault fault_cg = new();

  logic [2:0] last_state[`CEU_CONTEXTS];
  bit saved_tags[int unsigned];

  // Sample the transfers that complete at this edge
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (last_state[c]) last_state[c] = `CEU_PST_DISABLED;
      saved_tags.delete();
    end else begin
      if (s_apb_psel && s_apb_penable && s_apb_pready) begin
        logic [11:0] offset;
        int ctx;
        bit context_reg;
        offset = {s_apb_paddr[11:2], 2'b00};
        ctx = offset[7:6];
        context_reg = offset[11:8] == 4'h1;

        if (!s_apb_pwrite && offset == `CEU_REG_CTX_STATE)
          for (int c = 0; c < `CEU_CONTEXTS; c++) last_state[c] = s_apb_prdata[4*c+:3];
        if (!s_apb_pwrite && context_reg && offset[5:0] == `CEU_REG_C_CTRL)
          last_state[ctx] = s_apb_prdata[2:0];
        if (!s_apb_pwrite && context_reg && offset[5:0] == `CEU_REG_C_FCAUSE && s_apb_prdata[31] &&
            s_apb_prdata[7:0] inside {`CEU_FAULT_SAVE, `CEU_FAULT_RESTORE})
          fault_cg.sample(s_apb_prdata[7:0]);

        if (s_apb_pwrite && context_reg && offset[5:0] == `CEU_REG_C_CTRL && !s_apb_pslverr &&
            s_apb_pwdata == (32'd1 << `CEU_CCTRL_KILL))
          case (last_state[ctx])
            `CEU_PST_PREEMPTING: kill_cg.sample(KILL_PREEMPTING);
            `CEU_PST_PREEMPTED: kill_cg.sample(KILL_PREEMPTED);
            `CEU_PST_RESUMING: kill_cg.sample(KILL_RESUMING);
            default: ;
          endcase

        if (s_apb_pwrite && context_reg && s_apb_pslverr)
          case (offset[5:0])
            `CEU_REG_C_CTRL: begin
              if (s_apb_pwdata == (32'd1 << `CEU_CCTRL_PREEMPT)) refused_cg.sample(REFUSED_PREEMPT);
              if (s_apb_pwdata == (32'd1 << `CEU_CCTRL_RESUME)) refused_cg.sample(REFUSED_RESUME);
            end
            `CEU_REG_C_SAVE_BASE: refused_cg.sample(REFUSED_SAVE_BASE);
            `CEU_REG_C_SAVE_SIZE: refused_cg.sample(REFUSED_SAVE_SIZE);
            default: ;
          endcase
      end

      if (m_done_tvalid && m_done_tready) begin
        int unsigned tag;
        tag = m_done_tdata[`CEU_DONE_TAG];
        if (m_done_tdata[`CEU_DONE_PREEMPTED]) begin
          saved_tags[tag] = 1;
          beat_cg.sample(BEAT_PREEMPTED);
        end else if (saved_tags.exists(tag)) begin
          saved_tags.delete(tag);
          beat_cg.sample(BEAT_FINAL_AFTER_SAVE);
        end
      end
    end
  end

endmodule

bind ceu_g_top ceu_preempt_cov u_preempt_cov (.*);
bind ceu_c_top ceu_preempt_cov u_preempt_cov (.*);
