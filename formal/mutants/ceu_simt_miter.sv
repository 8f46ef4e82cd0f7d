// SIMT control miter for mutants M02 and M26

`include "ceu_defs.vh"

module ceu_simt_miter #(
    parameter bit LaunchRule = 1'b0
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           launch_valid,
    input logic [                        `CEU_SLOT_W-1:0] launch_slot,
    input logic [                      `CEU_CHANNELS-1:0] launch_mask,
    input logic                                           grant_valid,
    input logic [                        `CEU_SLOT_W-1:0] grant_slot,
    input logic [            `CEU_WARPS*`CEU_INSTR_W-1:0] head_instr,
    input logic [               `CEU_WARPS*`CEU_PC_W-1:0] head_pc,
    input logic [             `CEU_WARPS*`CEU_INFO_W-1:0] head_info,
    input logic [              `CEU_WARPS*`CEU_SEQ_W-1:0] head_seq,
    input logic [              `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input logic [                      `CEU_PW_PORTS-1:0] pw_valid,
    input logic [          `CEU_PW_PORTS*`CEU_SLOT_W-1:0] pw_slot,
    input logic [                    `CEU_PW_PORTS*2-1:0] pw_preg,
    input logic [        `CEU_PW_PORTS*`CEU_CHANNELS-1:0] pw_mask,
    input logic [        `CEU_PW_PORTS*`CEU_CHANNELS-1:0] pw_value,
    input logic [                         `CEU_WARPS-1:0] bar_release,
    input logic                                           launch_restore,
    input logic                                           st_rd_valid,
    input logic [                        `CEU_SLOT_W-1:0] st_rd_slot,
    input logic                                           st_ld_valid,
    input logic [                        `CEU_SLOT_W-1:0] st_ld_slot,
    input logic [          `CEU_PREDS*`CEU_CHANNELS-1:0] st_ld_preds,
    input logic [                                    4:0] st_ld_depth,
    input logic [                   `CEU_STACK_DEPTH-1:0] st_ld_loop,
    input logic [                   `CEU_STACK_DEPTH-1:0] st_ld_else,
    input logic [    `CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_ld_entry,
    input logic [    `CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_ld_other
);

  localparam int Warps = `CEU_WARPS;
  localparam int Ch = `CEU_CHANNELS;
  localparam int StackWords = `CEU_WARPS * `CEU_STACK_DEPTH;
  localparam int OutW = Warps * Ch + Warps * `CEU_PREDS * Ch + 4 * `CEU_SLOT_W + `CEU_PC_W + 6 +
      `CEU_FREP_W + `CEU_RET_W;

  localparam int FramesW = `CEU_STACK_DEPTH * Ch;
  localparam int StateW = 2 * Warps + 3 + Ch + `CEU_PREDS * Ch + 5 + 2 * `CEU_STACK_DEPTH +
      2 * FramesW + 1 + `CEU_PC_W;

  logic [OutW-1:0] gold_out;
  logic [OutW-1:0] gate_out;
  logic [StateW-1:0] gold_state;
  logic [StateW-1:0] gate_state;

`define SIMT_PORTS(side, state) \
      .clk(clk), \
      .rst_n(rst_n), \
      .launch_valid(launch_valid), \
      .launch_slot(launch_slot), \
      .launch_mask(launch_mask), \
      .grant_valid(grant_valid), \
      .grant_slot(grant_slot), \
      .head_instr(head_instr), \
      .head_pc(head_pc), \
      .head_info(head_info), \
      .head_seq(head_seq), \
      .warp_ctx(warp_ctx), \
      .active_mask(side[0+:Warps*Ch]), \
      .pred_file(side[Warps*Ch+:Warps*`CEU_PREDS*Ch]), \
      .pw_valid(pw_valid), \
      .pw_slot(pw_slot), \
      .pw_preg(pw_preg), \
      .pw_mask(pw_mask), \
      .pw_value(pw_value), \
      .redirect_valid(side[OutW-1]), \
      .redirect_slot(side[OutW-2-:`CEU_SLOT_W]), \
      .redirect_pc(side[OutW-6-:`CEU_PC_W]), \
      .ctrl_done_valid(side[OutW-38]), \
      .ctrl_done_slot(side[OutW-39-:`CEU_SLOT_W]), \
      .bar_arrive_valid(side[OutW-43]), \
      .bar_arrive_slot(side[OutW-44-:`CEU_SLOT_W]), \
      .bar_release(bar_release), \
      .exit_valid(side[OutW-48]), \
      .exit_slot(side[OutW-49-:`CEU_SLOT_W]), \
      .fault_valid(side[OutW-53]), \
      .fault_report(side[OutW-54-:`CEU_FREP_W]), \
      .ret_valid(side[OutW-54-`CEU_FREP_W]), \
      .ret_bus(side[OutW-55-`CEU_FREP_W-:`CEU_RET_W]), \
      .launch_restore(launch_restore), \
      .bar_wait(state[0+:Warps]), \
      .ctrl_hold(state[Warps+:Warps]), \
      .st_rd_valid(st_rd_valid), \
      .st_rd_ready(state[2*Warps]), \
      .st_rd_slot(st_rd_slot), \
      .st_rd_done(state[2*Warps+1]), \
      .st_active(state[2*Warps+2+:Ch]), \
      .st_preds(state[2*Warps+2+Ch+:`CEU_PREDS*Ch]), \
      .st_depth(state[2*Warps+2+Ch+`CEU_PREDS*Ch+:5]), \
      .st_loop(state[2*Warps+7+Ch+`CEU_PREDS*Ch+:`CEU_STACK_DEPTH]), \
      .st_else(state[2*Warps+7+Ch+`CEU_PREDS*Ch+`CEU_STACK_DEPTH+:`CEU_STACK_DEPTH]), \
      .st_entry(state[2*Warps+7+Ch+`CEU_PREDS*Ch+2*`CEU_STACK_DEPTH+:FramesW]), \
      .st_other(state[2*Warps+7+Ch+`CEU_PREDS*Ch+2*`CEU_STACK_DEPTH+FramesW+:FramesW]), \
      .st_bar(state[2*Warps+7+Ch+`CEU_PREDS*Ch+2*`CEU_STACK_DEPTH+2*FramesW]), \
      .st_bar_pc(state[2*Warps+8+Ch+`CEU_PREDS*Ch+2*`CEU_STACK_DEPTH+2*FramesW+:`CEU_PC_W]), \
      .st_ld_valid(st_ld_valid), \
      .st_ld_ready(state[StateW-1]), \
      .st_ld_slot(st_ld_slot), \
      .st_ld_preds(st_ld_preds), \
      .st_ld_depth(st_ld_depth), \
      .st_ld_loop(st_ld_loop), \
      .st_ld_else(st_ld_else), \
      .st_ld_entry(st_ld_entry), \
      .st_ld_other(st_ld_other)

  // Both units take the same inputs
  ceu_simt gold (`SIMT_PORTS(gold_out, gold_state));
  mut_simt gate (`SIMT_PORTS(gate_out, gate_state));

  // Start with two cycles of reset
  logic [1:0] boot = 2'd0;
  wire started = (boot == 2'd2);
  always_ff @(posedge clk) if (!started) boot <= boot + 2'd1;
  always_comb if (!started) assume (!rst_n);

  // Track the slots launched or loaded since reset, as the unit's own reset
  // register sees them, because a grant in the first cycle of reset still
  // executes. A load sets the state that a launch would clear, in the cycle
  // after it is taken.
  logic [Warps-1:0] launched_reg;
  always_ff @(posedge clk) begin
    if (!gold.rst_n_reg) launched_reg <= '0;
    else begin
      if (launch_valid) launched_reg[launch_slot] <= 1'b1;
      if (gold.load_apply) launched_reg[gold.load_apply_slot] <= 1'b1;
    end
  end

  // The arbiter grants only a warp that was launched in an earlier cycle, a
  // restore launches only a loaded slot, and the save engine reads only live
  // warps
  always_comb begin
    if (LaunchRule && gold.rst_n_reg && grant_valid) assume (launched_reg[grant_slot]);
    if (LaunchRule && launch_valid && launch_restore) assume (launched_reg[launch_slot]);
    if (LaunchRule && st_rd_valid) assume (launched_reg[st_rd_slot]);
  end

  // Equivalence at the ports
  always_comb begin
    if (rst_n && started) assert (gold_out == gate_out && gold_state == gate_state);
  end

  // Strengthening for induction: both units power up in the same state,
  // which is assumed in the first cycle, and keep every state equal. Under
  // the launch rule, removed_reg of a slot not launched since reset is
  // left out, and no such slot executes.
`define SAME(name) \
  if (boot == 2'd0) assume (gold.name == gate.name); \
  else assert (gold.name == gate.name);

  genvar word;
  for (word = 0; word < StackWords; word++) begin : g_word
    always_comb begin
      `SAME(u_stack.g_flops.mem[word])
    end
  end

  genvar slot;
  for (slot = 0; slot < Warps; slot++) begin : g_slot
    always_comb begin
      if (boot == 2'd0 || !LaunchRule) begin
        `SAME(removed_reg[slot*Ch+:Ch])
      end else if (launched_reg[slot]) begin
        assert (gold.removed_reg[slot*Ch+:Ch] == gate.removed_reg[slot*Ch+:Ch]);
      end
    end
  end

  always_comb begin
    `SAME(u_stack.g_flops.rd_data_reg)
    `SAME(active_reg)
    `SAME(alive_reg)
    `SAME(cont_reg)
    `SAME(depth_reg)
    `SAME(loops_reg)
    `SAME(pred_reg)
    `SAME(bar_wait_reg)
    `SAME(pending_reg)
    `SAME(turn_reg)
    `SAME(hold_pc_reg)
    `SAME(hold_seq_reg)
    `SAME(hold_op_reg)
    `SAME(hold_exec_reg)
    `SAME(hold_next_pc_reg)
    `SAME(hold_code_reg)
    `SAME(hold_ended_reg)
    `SAME(ex_valid_reg)
    `SAME(ex_done_reg)
    `SAME(ex_slot_reg)
    `SAME(ex_op_reg)
    `SAME(ex_illegal_reg)
    `SAME(ex_fetch_error_reg)
    `SAME(ex_gen_reg)
    `SAME(ex_gneg_reg)
    `SAME(ex_active_reg)
    `SAME(ex_alive_reg)
    `SAME(ex_cont_reg)
    `SAME(ex_depth_reg)
    `SAME(ex_loops_reg)
    `SAME(ex_gpred_reg)
    `SAME(ex_preds_reg)
    `SAME(ex_pc_reg)
    `SAME(ex_target_reg)
    `SAME(ex_seq_reg)
    `SAME(ret_slot_reg)
    `SAME(ret_ctx_reg)
    `SAME(ret_seq_reg)
    `SAME(ret_pc_reg)
    `SAME(ret_op_reg)
    `SAME(ret_exec_reg)
    `SAME(ret_active_reg)
    `SAME(ret_next_pc_reg)
    `SAME(ret_fault_reg)
    `SAME(ret_code_reg)
    `SAME(ret_depth_reg)
    `SAME(ctrl_done_valid)
    `SAME(ctrl_done_slot)
    `SAME(redirect_valid)
    `SAME(redirect_slot)
    `SAME(redirect_pc)
    `SAME(bar_arrive_valid)
    `SAME(bar_arrive_slot)
    `SAME(exit_valid)
    `SAME(exit_slot)
    `SAME(fault_valid)
    `SAME(ret_valid)
    `SAME(rst_n_reg)
    `SAME(u_port.rd_busy_reg)
    `SAME(u_port.rd_slot_reg)
    `SAME(u_port.rd_level_reg)
    `SAME(u_port.rd_data_reg)
    `SAME(u_port.rd_data_level_reg)
    `SAME(u_port.rd_alive_reg)
    `SAME(u_port.rd_removed_reg)
    `SAME(u_port.rd_cont_reg)
    `SAME(u_port.rd_wait_reg)
    `SAME(u_port.ld_busy_reg)
    `SAME(u_port.ld_slot_reg)
    `SAME(u_port.ld_depth_reg)
    `SAME(u_port.ld_level_reg)
    `SAME(u_port.ld_loop_reg)
    `SAME(u_port.ld_else_reg)
    `SAME(u_port.ld_entry_reg)
    `SAME(u_port.ld_other_reg)
    `SAME(u_port.ld_last_other_reg)
    `SAME(u_port.ld_wait_reg)
    `SAME(u_port.load_apply)
    `SAME(u_port.load_apply_slot)
    `SAME(u_port.load_preds)
    `SAME(u_port.st_rd_done)
    `SAME(u_port.st_active)
    `SAME(u_port.st_preds)
    `SAME(u_port.st_depth)
    `SAME(u_port.st_loop)
    `SAME(u_port.st_else)
    `SAME(u_port.st_entry)
    `SAME(u_port.st_other)
    `SAME(u_port.st_bar)
    `SAME(u_port.st_bar_pc)
    `SAME(u_port.ctrl_hold)
    if (boot == 2'd0 || !LaunchRule) begin
      `SAME(ex_removed_reg)
    end else if (gold.ex_valid_reg) begin
      assert (gold.ex_removed_reg == gate.ex_removed_reg);
    end
    if (LaunchRule && boot != 2'd0) begin
      if (gold.ex_valid_reg) assert (launched_reg[gold.ex_slot_reg]);
    end
    if (boot != 2'd0) begin
      assert (gold.ex_done_reg == '0 ||
              (gold.ex_valid_reg && gold.ex_done_reg == (Warps'(1) << gold.ex_slot_reg)));
    end
  end

endmodule
