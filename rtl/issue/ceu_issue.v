// Issue stage

`include "ceu_defs.vh"

module ceu_issue #(
    parameter PORT = `CEU_PORT_FPU
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire                                           grant_valid,
    input  wire [                        `CEU_SLOT_W-1:0] grant_slot,
    output wire                                           port_ready,
    input  wire [            `CEU_WARPS*`CEU_INSTR_W-1:0] head_instr,
    input  wire [               `CEU_WARPS*`CEU_PC_W-1:0] head_pc,
    input  wire [             `CEU_WARPS*`CEU_INFO_W-1:0] head_info,
    input  wire [              `CEU_WARPS*`CEU_SEQ_W-1:0] head_seq,
    input  wire [            `CEU_WARPS*`CEU_SB_ID_W-1:0] free_id,
    input  wire [           `CEU_WARPS*`CEU_CHANNELS-1:0] active_mask,
    input  wire [`CEU_WARPS*`CEU_PREDS*`CEU_CHANNELS-1:0] pred_file,
    input  wire [              `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input  wire [             `CEU_WARPS*`CEU_NBLK_W-1:0] warp_blocks,
    input  wire [                         `CEU_MAP_W-1:0] warp_map,
    input  wire [                                    1:0] cfg_mode,
    output wire                                           charge_valid,
    output wire [                                    4:0] charge_cycles,
    output wire                                           iss_valid,
    input  wire                                           iss_ready,
    output wire [                         `CEU_ISS_W-1:0] iss_bus,
    output wire                                           rel_valid,
    output wire [                        `CEU_SLOT_W-1:0] rel_slot,
    output wire [                       `CEU_SB_ID_W-1:0] rel_id,
    output wire                                           src_done_valid,
    output wire [                        `CEU_SLOT_W-1:0] src_done_slot,
    output wire                                           fault_valid,
    output wire [                        `CEU_FREP_W-1:0] fault_report,
    output wire                                           ret_valid,
    output wire [                         `CEU_RET_W-1:0] ret_bus
);

  localparam CHANNELS = `CEU_CHANNELS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam REG_W = `CEU_REG_W;
  localparam PHYS_W = `CEU_PHYS_W;
  localparam BLOCK_W = `CEU_BLOCK_W;
  localparam LIMIT_W = REG_W + 1;
  localparam OPERANDS = 4;
  localparam OPERAND_DST = 3;
  localparam LSU = (PORT == `CEU_PORT_LSU);

  // Issue register, loaded on a grant
  reg held_reg;
  reg fresh_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [`CEU_INSTR_W-1:0] instr_reg;
  reg [`CEU_PC_W-1:0] pc_reg;
  reg [`CEU_INFO_W-1:0] info_reg;
  reg [`CEU_SEQ_W-1:0] seq_reg;
  reg [`CEU_SB_ID_W-1:0] sb_id_reg;
  reg [CHANNELS-1:0] exec_reg;
  reg [CHANNELS-1:0] psel_reg;
  reg [`CEU_CTX_W-1:0] ctx_reg;
  reg [`CEU_NBLK_W-1:0] blocks_reg;
  reg [1:0] mode_reg;

  // Spare entry for a grant that arrives behind a held instruction
  reg spare_reg;
  reg fresh_spare_reg;
  reg [SLOT_W-1:0] spare_slot_reg;
  reg [`CEU_INSTR_W-1:0] spare_instr_reg;
  reg [`CEU_PC_W-1:0] spare_pc_reg;
  reg [`CEU_INFO_W-1:0] spare_info_reg;
  reg [`CEU_SEQ_W-1:0] spare_seq_reg;
  reg [`CEU_SB_ID_W-1:0] spare_sb_id_reg;
  reg [CHANNELS-1:0] spare_exec_reg;
  reg [CHANNELS-1:0] spare_psel_reg;
  reg [`CEU_CTX_W-1:0] spare_ctx_reg;
  reg [`CEU_NBLK_W-1:0] spare_blocks_reg;
  reg [1:0] spare_mode_reg;

  // Guard and predicate operand of the granted warp
  wire [`CEU_INSTR_W-1:0] grant_instr = head_instr[`CEU_INSTR_W*grant_slot+:`CEU_INSTR_W];
  wire [`CEU_PREDS*CHANNELS-1:0] grant_preds =
      pred_file[`CEU_PREDS*CHANNELS*grant_slot+:`CEU_PREDS*CHANNELS];
  wire [CHANNELS-1:0] grant_active = active_mask[CHANNELS*grant_slot+:CHANNELS];
  wire [CHANNELS-1:0] guard_pred = grant_preds[CHANNELS*grant_instr[`CEU_I_GPRED]+:CHANNELS];
  wire [      CHANNELS-1:0] guard_mask =
      grant_instr[`CEU_I_GEN] ? (guard_pred ^ {CHANNELS{grant_instr[`CEU_I_GNEG]}}) :
      {CHANNELS{1'b1}};
  wire [      CHANNELS-1:0] grant_psel =
      grant_preds[CHANNELS*grant_instr[`CEU_I_PREG]+:CHANNELS] ^
      {CHANNELS{grant_instr[`CEU_I_PNEG]}};

  // Decoded operand use
  wire [2:0] src_read = info_reg[`CEU_INFO_SRC_RD];
  wire [2:0] src_pair = info_reg[`CEU_INFO_SRC_PAIR];
  wire dst_write = info_reg[`CEU_INFO_DST_WR];
  wire dst_pair = info_reg[`CEU_INFO_DST_PAIR];
  wire writes_any = dst_write | info_reg[`CEU_INFO_PRED_WR];

  // SAMPLE writes a quad destination and RTWRITE reads a quad source
  wire quad = LSU && info_reg[`CEU_INFO_QUAD];
  wire quad_dst = quad & dst_write;
  wire quad_src = quad & ~dst_write;

  reg [REG_W-1:0] operand_reg_num[0:OPERANDS-1];
  reg [OPERANDS-1:0] operand_used;
  reg [OPERANDS-1:0] operand_pair;
  reg [OPERANDS-1:0] operand_fail;
  reg [PHYS_W-1:0] operand_pa[0:OPERANDS-1];
  reg [PHYS_W-1:0] operand_pb[0:OPERANDS-1];
  reg [LIMIT_W-1:0] limit;
  reg [LIMIT_W-1:0] second_num;
  reg [LIMIT_W-1:0] last_num;
  reg [OPERANDS-1:0] operand_quad;
  reg [BLOCK_W-1:0] map_block;
  reg [BLOCK_W-1:0] map_block_second;
  reg [REG_W-1:0] fault_reg_num;
  integer operand;

  // Check bounds and translate every operand
  always @* begin
    operand_reg_num[0] = instr_reg[`CEU_I_SRC0];
    operand_reg_num[1] = instr_reg[`CEU_I_SRC1];
    operand_reg_num[2] = instr_reg[`CEU_I_SRC2];
    operand_reg_num[OPERAND_DST] = instr_reg[`CEU_I_DST];
    operand_used = {dst_write, src_read};
    operand_pair = {dst_pair, src_pair};
    operand_quad = {quad_dst, 2'b00, quad_src};
    limit = {blocks_reg, 3'b000};
    fault_reg_num = {REG_W{1'b0}};
    for (operand = OPERANDS - 1; operand >= 0; operand = operand - 1) begin
      second_num = {1'b0, operand_reg_num[operand]} + {{REG_W{1'b0}}, 1'b1};
      last_num = {1'b0, operand_reg_num[operand]} + {{(REG_W - 1) {1'b0}}, 2'd3};
      operand_fail[operand] = operand_used[operand] &&
          (({1'b0, operand_reg_num[operand]} >= limit) ||
           (operand_pair[operand] && (second_num >= limit)) ||
           (operand_quad[operand] && (last_num >= limit)));
      if (operand_fail[operand]) begin
        fault_reg_num = operand_reg_num[operand];
      end
      map_block = warp_map[BLOCK_W*(`CEU_MAP_ENTRIES*slot_reg+operand_reg_num[operand][7:3])+:
                           BLOCK_W];
      map_block_second = warp_map[BLOCK_W*(`CEU_MAP_ENTRIES*slot_reg+second_num[7:3])+:BLOCK_W];
      operand_pa[operand] = {
        operand_reg_num[operand][1:0] + slot_reg[1:0], map_block, operand_reg_num[operand][2]
      };
      operand_pb[operand] = {second_num[1:0] + slot_reg[1:0], map_block_second, second_num[2]};
    end
  end

  // Translate the upper half of a quad, which lies in the block of its first register
  wire [REG_W-3:0] quad_base =
      quad_dst ? operand_reg_num[OPERAND_DST][REG_W-1:2] : operand_reg_num[0][REG_W-1:2];
  wire [BLOCK_W-1:0] quad_block =
      warp_map[BLOCK_W*(`CEU_MAP_ENTRIES*slot_reg+quad_base[REG_W-3:1])+:BLOCK_W];
  wire [PHYS_W-1:0] quad_pa = {2'd2 + slot_reg[1:0], quad_block, quad_base[0]};
  wire [PHYS_W-1:0] quad_pb = {2'd3 + slot_reg[1:0], quad_block, quad_base[0]};

  // Compaction schedule of the newest grant, for the charge
  wire [CHANNELS-1:0] charge_exec = fresh_spare_reg ? spare_exec_reg : exec_reg;
  wire [1:0] charge_mode = fresh_spare_reg ? spare_mode_reg : mode_reg;
  wire charge_one_lane =
      fresh_spare_reg ? spare_info_reg[`CEU_INFO_ONE_LANE] : info_reg[`CEU_INFO_ONE_LANE];
  wire charge_quarter =
      fresh_spare_reg ? spare_info_reg[`CEU_INFO_QUARTER] : info_reg[`CEU_INFO_QUARTER];

  // Only the charge of the schedule is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] sched_cycles;
  wire [4:0] sched_feed_cycles;
  wire [4:0] sched_charge;
  wire [`CEU_CHANNELS*2-1:0] sched_swz_sel;
  wire [`CEU_CHANNELS-1:0] sched_swz_en;
  wire [`CEU_CHANNELS*2-1:0] sched_quad_sel;
  wire [`CEU_CHANNELS-1:0] sched_lane_en;
  wire [`CEU_CHANNELS*4-1:0] sched_chan;
  /* verilator lint_on UNUSEDSIGNAL */

  ceu_compact_sched u_sched (
      .exec_mask  (charge_exec),
      .mode       (charge_mode),
      .one_lane   (charge_one_lane),
      .quarter    (charge_quarter),
      .cycles     (sched_cycles),
      .feed_cycles(sched_feed_cycles),
      .charge     (sched_charge),
      .swz_sel    (sched_swz_sel),
      .swz_en     (sched_swz_en),
      .quad_sel   (sched_quad_sel),
      .lane_en    (sched_lane_en),
      .chan       (sched_chan)
  );

  // Schedule of the head, for the charge its retire event reports
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] head_cycles;
  wire [4:0] head_feed_cycles;
  wire [4:0] head_charge;
  wire [`CEU_CHANNELS*2-1:0] head_swz_sel;
  wire [`CEU_CHANNELS-1:0] head_swz_en;
  wire [`CEU_CHANNELS*2-1:0] head_quad_sel;
  wire [`CEU_CHANNELS-1:0] head_lane_en;
  wire [`CEU_CHANNELS*4-1:0] head_chan;
  /* verilator lint_on UNUSEDSIGNAL */

  ceu_compact_sched u_head_sched (
      .exec_mask  (exec_reg),
      .mode       (mode_reg),
      .one_lane   (info_reg[`CEU_INFO_ONE_LANE]),
      .quarter    (info_reg[`CEU_INFO_QUARTER]),
      .cycles     (head_cycles),
      .feed_cycles(head_feed_cycles),
      .charge     (head_charge),
      .swz_sel    (head_swz_sel),
      .swz_en     (head_swz_en),
      .quad_sel   (head_quad_sel),
      .lane_en    (head_lane_en),
      .chan       (head_chan)
  );

  // Route the instruction
  wire bounds_fail = |operand_fail;
  wire exec_empty = ~|exec_reg;
  wire retire_now = held_reg & (bounds_fail | exec_empty);
  wire leave = retire_now | (iss_valid & iss_ready);

  // The arbiter registers its grant, so port_ready promises room for a grant in the next
  // cycle. The spare entry keeps that promise while the held instruction waits for a unit.
  wire head_after = leave ? spare_reg : held_reg;
  wire spare_after = ~leave & spare_reg;
  wire grant_to_head = grant_valid & ~head_after;
  wire grant_to_spare = grant_valid & head_after;
  wire spare_to_head = leave & spare_reg;

  assign port_ready = ~(head_after & (spare_after | grant_valid));
  assign charge_valid = fresh_reg;
  assign charge_cycles = LSU ? 5'd1 : sched_charge;

  // Fields of the granted head
  wire [`CEU_PC_W-1:0] grant_pc = head_pc[`CEU_PC_W*grant_slot+:`CEU_PC_W];
  wire [`CEU_INFO_W-1:0] grant_info = head_info[`CEU_INFO_W*grant_slot+:`CEU_INFO_W];
  wire [`CEU_SEQ_W-1:0] grant_seq = head_seq[`CEU_SEQ_W*grant_slot+:`CEU_SEQ_W];
  wire [`CEU_SB_ID_W-1:0] grant_sb_id = free_id[`CEU_SB_ID_W*grant_slot+:`CEU_SB_ID_W];
  wire [CHANNELS-1:0] grant_exec = grant_active & guard_mask;
  wire [`CEU_CTX_W-1:0] grant_ctx = warp_ctx[`CEU_CTX_W*grant_slot+:`CEU_CTX_W];
  wire [`CEU_NBLK_W-1:0] grant_blocks = warp_blocks[`CEU_NBLK_W*grant_slot+:`CEU_NBLK_W];

  // Track the held and spare entries
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg        <= 1'b0;
      spare_reg       <= 1'b0;
      fresh_reg       <= 1'b0;
      fresh_spare_reg <= 1'b0;
    end else begin
      held_reg        <= head_after | grant_valid;
      spare_reg       <= spare_after | grant_to_spare;
      fresh_reg       <= grant_valid;
      fresh_spare_reg <= grant_to_spare;
    end
  end

  // Load the held entry from the grant or from the spare entry
  always @(posedge clk) begin
    if (grant_to_head) begin
      slot_reg   <= grant_slot;
      instr_reg  <= grant_instr;
      pc_reg     <= grant_pc;
      info_reg   <= grant_info;
      seq_reg    <= grant_seq;
      sb_id_reg  <= grant_sb_id;
      exec_reg   <= grant_exec;
      psel_reg   <= grant_psel;
      ctx_reg    <= grant_ctx;
      blocks_reg <= grant_blocks;
      mode_reg   <= cfg_mode;
    end else if (spare_to_head) begin
      slot_reg   <= spare_slot_reg;
      instr_reg  <= spare_instr_reg;
      pc_reg     <= spare_pc_reg;
      info_reg   <= spare_info_reg;
      seq_reg    <= spare_seq_reg;
      sb_id_reg  <= spare_sb_id_reg;
      exec_reg   <= spare_exec_reg;
      psel_reg   <= spare_psel_reg;
      ctx_reg    <= spare_ctx_reg;
      blocks_reg <= spare_blocks_reg;
      mode_reg   <= spare_mode_reg;
    end
  end

  always @(posedge clk) begin
    if (grant_to_spare) begin
      spare_slot_reg   <= grant_slot;
      spare_instr_reg  <= grant_instr;
      spare_pc_reg     <= grant_pc;
      spare_info_reg   <= grant_info;
      spare_seq_reg    <= grant_seq;
      spare_sb_id_reg  <= grant_sb_id;
      spare_exec_reg   <= grant_exec;
      spare_psel_reg   <= grant_psel;
      spare_ctx_reg    <= grant_ctx;
      spare_blocks_reg <= grant_blocks;
      spare_mode_reg   <= cfg_mode;
    end
  end

  // Issued word to the collector
  assign iss_valid = held_reg & ~bounds_fail & ~exec_empty;

  assign iss_bus[`CEU_ISS_INSTR] = instr_reg;
  assign iss_bus[`CEU_ISS_PC] = pc_reg;
  assign iss_bus[`CEU_ISS_INFO] = info_reg;
  assign iss_bus[`CEU_ISS_SLOT] = slot_reg;
  assign iss_bus[`CEU_ISS_CTX] = ctx_reg;
  assign iss_bus[`CEU_ISS_EXEC] = exec_reg;
  assign iss_bus[`CEU_ISS_PSEL] = psel_reg;
  assign iss_bus[`CEU_ISS_SB_ID] = sb_id_reg;
  assign iss_bus[`CEU_ISS_SEQ] = seq_reg;
  assign iss_bus[`CEU_ISS_MODE] = mode_reg;
  assign iss_bus[`CEU_ISS_SRC0_PA] = operand_pa[0];
  assign iss_bus[`CEU_ISS_SRC1_PA] = quad_src ? quad_pa : operand_pa[1];
  assign iss_bus[`CEU_ISS_SRC2_PA] = quad_dst ? quad_pa : operand_pa[2];
  assign iss_bus[`CEU_ISS_DST_PA] = operand_pa[OPERAND_DST];
  assign iss_bus[`CEU_ISS_SRC0_PB] = operand_pb[0];
  assign iss_bus[`CEU_ISS_SRC1_PB] = quad_src ? quad_pb : operand_pb[1];
  assign iss_bus[`CEU_ISS_SRC2_PB] = quad_dst ? quad_pb : operand_pb[2];
  assign iss_bus[`CEU_ISS_DST_PB] = operand_pb[OPERAND_DST];
  assign iss_bus[`CEU_ISS_RSVD] = 1'b0;

  // Release and source-done of an instruction that retires here
  assign rel_valid = retire_now & writes_any;
  assign rel_slot = slot_reg;
  assign rel_id = sb_id_reg;
  assign src_done_valid = retire_now;
  assign src_done_slot = slot_reg;

  // Register-bounds fault, with the first failing register as the address
  assign fault_valid = held_reg & bounds_fail;
  assign fault_report[`CEU_FREP_CODE] = `CEU_FAULT_REG_BOUNDS;
  assign fault_report[`CEU_FREP_CTX] = ctx_reg;
  assign fault_report[`CEU_FREP_SLOT] = slot_reg;
  assign fault_report[`CEU_FREP_PC] = pc_reg;
  assign fault_report[`CEU_FREP_ADDR] = {{(32 - REG_W) {1'b0}}, fault_reg_num};

  // Retire event
  reg [`CEU_RET_W-1:0] retire_word;
  always @* begin
    retire_word = {`CEU_RET_W{1'b0}};
    retire_word[`CEU_RET_SLOT] = slot_reg;
    retire_word[`CEU_RET_CTX] = ctx_reg;
    retire_word[`CEU_RET_SEQ] = seq_reg;
    retire_word[`CEU_RET_PC] = pc_reg;
    retire_word[`CEU_RET_OP] = instr_reg[`CEU_I_OP];
    retire_word[`CEU_RET_EXEC] = exec_reg;
    retire_word[`CEU_RET_DST] = instr_reg[`CEU_I_DST];
    retire_word[`CEU_RET_DST_PAIR] = dst_pair;
    retire_word[`CEU_RET_PREG] = instr_reg[`CEU_I_PREG];
    retire_word[`CEU_RET_FAULT] = bounds_fail;
    retire_word[`CEU_RET_CODE] = bounds_fail ? `CEU_FAULT_REG_BOUNDS : `CEU_FAULT_NONE;
    retire_word[`CEU_RET_CHARGE] = (bounds_fail || LSU) ? 5'd0 : head_charge;
  end

  assign ret_valid = retire_now;
  assign ret_bus   = retire_word;

endmodule
