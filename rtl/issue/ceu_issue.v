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

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam CHANNELS = `CEU_CHANNELS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam REG_W = `CEU_REG_W;
  localparam PHYS_W = `CEU_PHYS_W;
  localparam BLOCK_W = `CEU_BLOCK_W;
  localparam LIMIT_W = REG_W + 1;
  localparam OPERANDS = 4;
  localparam OPERAND_DST = 3;
  localparam LSU = (PORT == `CEU_PORT_LSU);

  localparam WORD_W = `CEU_ISS_W - 1;
  localparam ENTRY_W = WORD_W + `CEU_NBLK_W;
  localparam DEPTH = 3;

  // Held entries, the oldest first, each an issued word and its block count
  reg held_reg;
  reg spare_reg;
  reg reserve_reg;
  reg fresh_reg;
  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];

  // Newest grant, for its charge
  reg [CHANNELS-1:0] last_exec_reg;
  reg [1:0] last_mode_reg;
  reg last_one_lane_reg;
  reg last_quarter_reg;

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

  // Fields of the granted head
  wire [`CEU_PC_W-1:0] grant_pc = head_pc[`CEU_PC_W*grant_slot+:`CEU_PC_W];
  wire [`CEU_INFO_W-1:0] grant_info = head_info[`CEU_INFO_W*grant_slot+:`CEU_INFO_W];
  wire [`CEU_SEQ_W-1:0] grant_seq = head_seq[`CEU_SEQ_W*grant_slot+:`CEU_SEQ_W];
  wire [`CEU_SB_ID_W-1:0] grant_sb_id = free_id[`CEU_SB_ID_W*grant_slot+:`CEU_SB_ID_W];
  wire [CHANNELS-1:0] grant_exec = grant_active & guard_mask;
  wire [`CEU_CTX_W-1:0] grant_ctx = warp_ctx[`CEU_CTX_W*grant_slot+:`CEU_CTX_W];
  wire [`CEU_NBLK_W-1:0] grant_blocks = warp_blocks[`CEU_NBLK_W*grant_slot+:`CEU_NBLK_W];

  // Translate every operand of the grant into its bank and row
  // The map of a warp is written before its launch and stays fixed while the
  // warp is live, so it is read at the grant rather than when the word leaves.
  wire grant_quad = LSU && grant_info[`CEU_INFO_QUAD];
  wire grant_quad_dst = grant_quad & grant_info[`CEU_INFO_DST_WR];
  wire grant_quad_src = grant_quad & ~grant_info[`CEU_INFO_DST_WR];
  wire [`CEU_MAP_ENTRIES*BLOCK_W-1:0] grant_map =
      warp_map[BLOCK_W*`CEU_MAP_ENTRIES*grant_slot+:BLOCK_W*`CEU_MAP_ENTRIES];

  // The second register of an operand falls into the next block only after
  // the last register of a block. The next block is looked up in a copy of
  // the map rotated by one entry, to keep the increment off the select path.
  wire [`CEU_MAP_ENTRIES*BLOCK_W-1:0] grant_map_next = {
    grant_map[BLOCK_W-1:0], grant_map[`CEU_MAP_ENTRIES*BLOCK_W-1:BLOCK_W]
  };

  reg [REG_W-1:0] grant_num[0:OPERANDS-1];
  reg [PHYS_W-1:0] grant_pa[0:OPERANDS-1];
  reg [PHYS_W-1:0] grant_pb[0:OPERANDS-1];
  reg [2:0] grant_second;
  reg [BLOCK_W-1:0] grant_block_second;
  integer operand;

  always @* begin
    grant_num[0] = grant_instr[`CEU_I_SRC0];
    grant_num[1] = grant_instr[`CEU_I_SRC1];
    grant_num[2] = grant_instr[`CEU_I_SRC2];
    grant_num[OPERAND_DST] = grant_instr[`CEU_I_DST];
    for (operand = 0; operand < OPERANDS; operand = operand + 1) begin
      grant_second = grant_num[operand][2:0] + 3'd1;
      grant_block_second = (&grant_num[operand][2:0]) ?
          grant_map_next[BLOCK_W*grant_num[operand][7:3]+:BLOCK_W] :
          grant_map[BLOCK_W*grant_num[operand][7:3]+:BLOCK_W];
      grant_pa[operand] = {
        grant_num[operand][1:0] + grant_slot[1:0],
        grant_map[BLOCK_W*grant_num[operand][7:3]+:BLOCK_W],
        grant_num[operand][2]
      };
      grant_pb[operand] = {
        grant_second[1:0] + grant_slot[1:0], grant_block_second, grant_second[2]
      };
    end
  end

  // Translate the upper half of a quad, which lies in the block of its first register
  wire [REG_W-3:0] quad_base =
      grant_quad_dst ? grant_num[OPERAND_DST][REG_W-1:2] : grant_num[0][REG_W-1:2];
  wire [BLOCK_W-1:0] quad_block = grant_map[BLOCK_W*quad_base[REG_W-3:1]+:BLOCK_W];
  wire [PHYS_W-1:0] quad_pa = {2'd2 + grant_slot[1:0], quad_block, quad_base[0]};
  wire [PHYS_W-1:0] quad_pb = {2'd3 + grant_slot[1:0], quad_block, quad_base[0]};

  // Form the entry of the grant
  reg [WORD_W-1:0] grant_word;

  always @* begin
    grant_word = {WORD_W{1'b0}};
    grant_word[`CEU_ISS_INSTR] = grant_instr;
    grant_word[`CEU_ISS_PC] = grant_pc;
    grant_word[`CEU_ISS_INFO] = grant_info;
    grant_word[`CEU_ISS_SLOT] = grant_slot;
    grant_word[`CEU_ISS_CTX] = grant_ctx;
    grant_word[`CEU_ISS_EXEC] = grant_exec;
    grant_word[`CEU_ISS_PSEL] = grant_psel;
    grant_word[`CEU_ISS_SB_ID] = grant_sb_id;
    grant_word[`CEU_ISS_SEQ] = grant_seq;
    grant_word[`CEU_ISS_MODE] = cfg_mode;
    grant_word[`CEU_ISS_SRC0_PA] = grant_pa[0];
    grant_word[`CEU_ISS_SRC1_PA] = grant_quad_src ? quad_pa : grant_pa[1];
    grant_word[`CEU_ISS_SRC2_PA] = grant_quad_dst ? quad_pa : grant_pa[2];
    grant_word[`CEU_ISS_DST_PA] = grant_pa[OPERAND_DST];
    grant_word[`CEU_ISS_SRC0_PB] = grant_pb[0];
    grant_word[`CEU_ISS_SRC1_PB] = grant_quad_src ? quad_pb : grant_pb[1];
    grant_word[`CEU_ISS_SRC2_PB] = grant_quad_dst ? quad_pb : grant_pb[2];
    grant_word[`CEU_ISS_DST_PB] = grant_pb[OPERAND_DST];
  end

  wire [ENTRY_W-1:0] grant_entry = {grant_blocks, grant_word};

  // Fields of the oldest entry
  // Only the operand, opcode and schedule fields are read here.
  wire [WORD_W-1:0] word = entry_reg[0][WORD_W-1:0];
  wire [`CEU_NBLK_W-1:0] blocks = entry_reg[0][ENTRY_W-1:WORD_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INSTR_W-1:0] instr = word[`CEU_ISS_INSTR];
  wire [`CEU_INFO_W-1:0] info = word[`CEU_ISS_INFO];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] slot = word[`CEU_ISS_SLOT];
  wire [`CEU_CTX_W-1:0] ctx = word[`CEU_ISS_CTX];
  wire [CHANNELS-1:0] exec = word[`CEU_ISS_EXEC];
  wire [`CEU_SB_ID_W-1:0] sb_id = word[`CEU_ISS_SB_ID];
  wire [`CEU_SEQ_W-1:0] seq = word[`CEU_ISS_SEQ];
  wire [`CEU_PC_W-1:0] pc = word[`CEU_ISS_PC];
  wire [1:0] mode = word[`CEU_ISS_MODE];

  // Decoded operand use
  wire [2:0] src_read = info[`CEU_INFO_SRC_RD];
  wire [2:0] src_pair = info[`CEU_INFO_SRC_PAIR];
  wire dst_write = info[`CEU_INFO_DST_WR];
  wire dst_pair = info[`CEU_INFO_DST_PAIR];
  wire writes_any = dst_write | info[`CEU_INFO_PRED_WR];

  // SAMPLE writes a quad destination and RTWRITE reads a quad source
  wire quad = LSU && info[`CEU_INFO_QUAD];
  wire quad_dst = quad & dst_write;
  wire quad_src = quad & ~dst_write;

  reg [REG_W-1:0] operand_reg_num[0:OPERANDS-1];
  reg [OPERANDS-1:0] operand_used;
  reg [OPERANDS-1:0] operand_pair;
  reg [OPERANDS-1:0] operand_fail;
  reg [LIMIT_W-1:0] limit;
  reg [LIMIT_W-1:0] second_num;
  reg [LIMIT_W-1:0] last_num;
  reg [OPERANDS-1:0] operand_quad;
  reg [REG_W-1:0] fault_reg_num;

  // Check the bounds of every operand
  always @* begin
    operand_reg_num[0] = instr[`CEU_I_SRC0];
    operand_reg_num[1] = instr[`CEU_I_SRC1];
    operand_reg_num[2] = instr[`CEU_I_SRC2];
    operand_reg_num[OPERAND_DST] = instr[`CEU_I_DST];
    operand_used = {dst_write, src_read};
    operand_pair = {dst_pair, src_pair};
    operand_quad = {quad_dst, 2'b00, quad_src};
    limit = {blocks, 3'b000};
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
    end
  end

  // Compaction schedule of the newest grant, for the charge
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
      .exec_mask  (last_exec_reg),
      .mode       (last_mode_reg),
      .one_lane   (last_one_lane_reg),
      .quarter    (last_quarter_reg),
      .cycles     (sched_cycles),
      .feed_cycles(sched_feed_cycles),
      .charge     (sched_charge),
      .swz_sel    (sched_swz_sel),
      .swz_en     (sched_swz_en),
      .quad_sel   (sched_quad_sel),
      .lane_en    (sched_lane_en),
      .chan       (sched_chan)
  );

  // Schedule of the oldest entry, for the charge its retire event reports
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
      .exec_mask  (exec),
      .mode       (mode),
      .one_lane   (info[`CEU_INFO_ONE_LANE]),
      .quarter    (info[`CEU_INFO_QUARTER]),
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
  wire exec_empty = ~|exec;
  wire retire_now = held_reg & (bounds_fail | exec_empty);
  wire leave = retire_now | (iss_valid & iss_ready);

  // Place a grant behind the entries that stay
  wire [1:0] stay_count = {1'b0, held_reg} + {1'b0, spare_reg} + {1'b0, reserve_reg} -
      {1'b0, leave};
  wire [1:0] fill_count = stay_count + {1'b0, grant_valid};

  // The arbiter registers its grant, so port_ready promises room for a grant in
  // the next cycle. On the ALU ports it comes from the entries alone: with at
  // most one held, a grant in this cycle and one in the next both fit in the
  // three entries. The load-store port promises room while at most one entry
  // stays filled after this cycle, because its collectors take about one
  // instruction every second cycle and a promise a cycle late moved the
  // context shares of the memory-bound weights test past their limit.
  assign port_ready = LSU ? ~fill_count[1] : ~spare_reg;
  assign charge_valid = fresh_reg;
  assign charge_cycles = LSU ? 5'd1 : sched_charge;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      held_reg    <= 1'b0;
      spare_reg   <= 1'b0;
      reserve_reg <= 1'b0;
      fresh_reg   <= 1'b0;
    end else begin
      held_reg    <= fill_count != 2'd0;
      spare_reg   <= fill_count[1];
      reserve_reg <= fill_count == 2'd3;
      fresh_reg   <= grant_valid;
    end
  end

  // Move the entries up on a leave and load the grant
  integer position;

  always @(posedge clk) begin
    for (position = 0; position < DEPTH; position = position + 1) begin
      if (grant_valid && stay_count == position[1:0]) begin
        entry_reg[position] <= grant_entry;
      end else if (leave && position < DEPTH - 1) begin
        entry_reg[position] <= entry_reg[position+1];
      end
    end
  end

  always @(posedge clk) begin
    if (grant_valid) begin
      last_exec_reg     <= grant_exec;
      last_mode_reg     <= cfg_mode;
      last_one_lane_reg <= grant_info[`CEU_INFO_ONE_LANE];
      last_quarter_reg  <= grant_info[`CEU_INFO_QUARTER];
    end
  end

  // Issued word to the collector
  assign iss_valid = held_reg & ~bounds_fail & ~exec_empty;
  assign iss_bus = {1'b0, word};

  // Release and source-done of an instruction that retires here
  assign rel_valid = retire_now & writes_any;
  assign rel_slot = slot;
  assign rel_id = sb_id;
  assign src_done_valid = retire_now;
  assign src_done_slot = slot;

  // Register-bounds fault, with the first failing register as the address
  assign fault_valid = held_reg & bounds_fail;
  assign fault_report[`CEU_FREP_CODE] = `CEU_FAULT_REG_BOUNDS;
  assign fault_report[`CEU_FREP_CTX] = ctx;
  assign fault_report[`CEU_FREP_SLOT] = slot;
  assign fault_report[`CEU_FREP_PC] = pc;
  assign fault_report[`CEU_FREP_ADDR] = {{(32 - REG_W) {1'b0}}, fault_reg_num};

  // Retire event
  reg [`CEU_RET_W-1:0] retire_word;
  always @* begin
    retire_word = {`CEU_RET_W{1'b0}};
    retire_word[`CEU_RET_SLOT] = slot;
    retire_word[`CEU_RET_CTX] = ctx;
    retire_word[`CEU_RET_SEQ] = seq;
    retire_word[`CEU_RET_PC] = pc;
    retire_word[`CEU_RET_OP] = instr[`CEU_I_OP];
    retire_word[`CEU_RET_EXEC] = exec;
    retire_word[`CEU_RET_DST] = instr[`CEU_I_DST];
    retire_word[`CEU_RET_DST_PAIR] = dst_pair;
    retire_word[`CEU_RET_PREG] = instr[`CEU_I_PREG];
    retire_word[`CEU_RET_FAULT] = bounds_fail;
    retire_word[`CEU_RET_CODE] = bounds_fail ? `CEU_FAULT_REG_BOUNDS : `CEU_FAULT_NONE;
    retire_word[`CEU_RET_CHARGE] = (bounds_fail || LSU) ? 5'd0 : head_charge;
  end

  assign ret_valid = retire_now;
  assign ret_bus   = retire_word;

endmodule
