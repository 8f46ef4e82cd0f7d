// Load-store return unit

`include "ceu_defs.vh"

module ceu_lsu_ret (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       itab_free,
    output reg  [    `CEU_ITAB_W-1:0] itab_free_id,
    input  wire                       itab_alloc_valid,
    input  wire [    `CEU_ITAB_W-1:0] itab_alloc_id,
    // The table keeps only the fields that retirement needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `CEU_ISS_W-1:0] itab_alloc_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`CEU_CONTEXTS*2-1:0] ctx_state,
    input  wire                       l1_piece_valid,
    output wire                       l1_piece_ready,
    input  wire [      `CEU_LP_W-1:0] l1_piece_bus,
    input  wire                       slm_piece_valid,
    output wire                       slm_piece_ready,
    input  wire [      `CEU_LP_W-1:0] slm_piece_bus,
    input  wire                       drop_piece_valid,
    output wire                       drop_piece_ready,
    input  wire [      `CEU_LP_W-1:0] drop_piece_bus,
    output wire                       rf_wr_valid,
    input  wire                       rf_wr_ready,
    output wire [                1:0] rf_wr_bank,
    output wire [     `CEU_ROW_W-1:0] rf_wr_row,
    output wire [     `CEU_VEC_W-1:0] rf_wr_data,
    output wire [  `CEU_CHANNELS-1:0] rf_wr_mask,
    output wire                       ret_valid,
    output reg  [     `CEU_RET_W-1:0] ret_bus,
    output wire                       rel_valid,
    output wire [    `CEU_SLOT_W-1:0] rel_slot,
    output wire [   `CEU_SB_ID_W-1:0] rel_id,
    output wire                       mem_dec_valid,
    output wire [    `CEU_SLOT_W-1:0] mem_dec_slot,
    output wire                       fault_valid,
    output wire [    `CEU_FREP_W-1:0] fault_report,
    input  wire [`CEU_CONTEXTS*3-1:0] unit_ctx_busy,
    output wire [  `CEU_CONTEXTS-1:0] ctx_busy
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam ENTRIES = `CEU_ITAB_ENTRIES;
  localparam ITAB_W = `CEU_ITAB_W;
  localparam CHANNELS = `CEU_CHANNELS;
  localparam CTXS = `CEU_CONTEXTS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam PHYS_W = `CEU_PHYS_W;
  localparam ROW_W = `CEU_ROW_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam COUNT_W = ITAB_W + 1;
  localparam SOURCES = 3;
  localparam GROUP = 8;
  localparam GROUPS = ENTRIES / GROUP;
  localparam GROUP_W = 4;
  localparam MEMBER_W = 3;

  // Piece fields kept in the stage 1 register
  localparam P_ITAB = 0;
  localparam P_MASK = P_ITAB + ITAB_W;
  localparam P_RAW = P_MASK + CHANNELS;
  localparam P_ERR = P_RAW + 1;
  localparam P_CODE = P_ERR + 1;
  localparam P_ADDR = P_CODE + `CEU_FAULT_W;
  localparam P_OFFS = P_ADDR + 32;
  localparam P_LO = P_OFFS + CHANNELS * 6;
  localparam P_HI = P_LO + VEC_W;
  localparam PIECE_W = P_HI + VEC_W;

  // Table word fields
  localparam T_SLOT = 0;
  localparam T_CTX = T_SLOT + SLOT_W;
  localparam T_SEQ = T_CTX + `CEU_CTX_W;
  localparam T_PC = T_SEQ + `CEU_SEQ_W;
  localparam T_OP = T_PC + `CEU_PC_W;
  localparam T_SIZE = T_OP + 8;
  localparam T_EXEC = T_SIZE + 3;
  localparam T_DST = T_EXEC + CHANNELS;
  localparam T_DST_WR = T_DST + `CEU_REG_W;
  localparam T_PAIR = T_DST_WR + 1;
  localparam T_SB_ID = T_PAIR + 1;
  localparam T_PA = T_SB_ID + `CEU_SB_ID_W;
  localparam T_PB = T_PA + PHYS_W;
  localparam TABLE_W = T_PB + PHYS_W;

  // Entry state
  reg     [        ENTRIES-1:0] busy_reg;
  reg     [       CHANNELS-1:0] pending_reg  [0:ENTRIES-1];
  reg     [        ENTRIES-1:0] err_reg;
  reg     [   `CEU_FAULT_W-1:0] code_reg     [0:ENTRIES-1];
  reg     [        COUNT_W-1:0] ctx_count_reg[   0:CTXS-1];
  reg     [           CTXS-1:0] ctx_drop_reg;

  // Pick the lowest free entry, eight entries per group. Every group picks
  // its own member beside the group pick, and the first free group selects
  // one of them, to keep the two picks off one chain.
  reg     [         GROUPS-1:0] group_free;
  reg     [         GROUPS-1:0] group_first;
  reg     [GROUPS*MEMBER_W-1:0] member_of;
  reg     [         GROUPS-1:0] group_seen;
  integer                       group;
  integer                       member;

  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_free[group] = ~&busy_reg[GROUP*group+:GROUP];
      member_of[MEMBER_W*group+:MEMBER_W] = {MEMBER_W{1'b0}};
      for (member = GROUP - 1; member >= 0; member = member - 1) begin
        if (!busy_reg[GROUP*group+member]) begin
          member_of[MEMBER_W*group+:MEMBER_W] = member[MEMBER_W-1:0];
        end
      end
    end
    group_seen[0] = 1'b0;
    for (group = 1; group < GROUPS; group = group + 1) begin
      group_seen[group] = group_seen[group-1] | group_free[group-1];
    end
    group_first  = group_free & ~group_seen;
    itab_free_id = {ITAB_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      itab_free_id = itab_free_id | ({ITAB_W{group_first[group]}} &
          {group[GROUP_W-1:0], member_of[MEMBER_W*group+:MEMBER_W]});
    end
  end

  assign itab_free = ~&busy_reg;

  // Stage 0: take one piece from the source granted last cycle. Valids hold
  // until taken, so the grant is decided a cycle ahead. A piece is taken
  // while stage 1 or stage 2 is empty, because stage 1 then moves on in the
  // same cycle, so the ready outputs depend on flops only.
  reg           s1_valid_reg;
  reg           s2_valid_reg;
  wire          s1_advance;
  wire          s0_take = ~s1_valid_reg | ~s2_valid_reg;
  wire    [3:0] source_valid = {1'b0, drop_piece_valid, slm_piece_valid, l1_piece_valid};
  reg     [1:0] grant_reg;
  reg     [1:0] grant_next;
  reg     [2:0] rotated;
  reg     [1:0] candidate;
  integer       step;

  wire          grant_valid = source_valid[grant_reg];

  // Move the grant round robin to another waiting source, or keep it
  always @* begin
    grant_next = grant_reg;
    rotated = 3'd0;
    candidate = 2'd0;
    if (!(grant_valid && !s0_take)) begin
      for (step = SOURCES - 1; step >= 1; step = step - 1) begin
        rotated   = {1'b0, grant_reg} + step[2:0];
        candidate = (rotated >= SOURCES) ? rotated[1:0] - 2'd3 : rotated[1:0];
        if (source_valid[candidate]) begin
          grant_next = candidate;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      grant_reg <= 2'd0;
    end else begin
      grant_reg <= grant_next;
    end
  end

  wire accept = s0_take & grant_valid;
  // Reserved piece fields are not read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_LP_W-1:0] pick_bus = (grant_reg == 2'd0) ? l1_piece_bus :
      (grant_reg == 2'd1) ? slm_piece_bus : drop_piece_bus;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PIECE_W-1:0] pick_piece = {
    pick_bus[`CEU_LP_DATA_HI],
    pick_bus[`CEU_LP_DATA_LO],
    pick_bus[`CEU_LP_OFFS],
    pick_bus[`CEU_LP_ADDR],
    pick_bus[`CEU_LP_CODE],
    pick_bus[`CEU_LP_ERR],
    pick_bus[`CEU_LP_RAW],
    pick_bus[`CEU_LP_MASK],
    pick_bus[`CEU_LP_ITAB]
  };

  assign l1_piece_ready   = s0_take & (grant_reg == 2'd0);
  assign slm_piece_ready  = s0_take & (grant_reg == 2'd1);
  assign drop_piece_ready = s0_take & (grant_reg == 2'd2);

  // Load stage 1 from the picked source
  reg [PIECE_W-1:0] s1_piece_reg;
  wire s1_room = ~s1_valid_reg | s1_advance;
  wire s1_load = s1_room & accept;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_room) begin
      s1_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    if (s1_load) begin
      s1_piece_reg <= pick_piece;
    end
  end

  wire [ITAB_W-1:0] s1_itab = s1_piece_reg[P_ITAB+:ITAB_W];
  wire [CHANNELS-1:0] s1_mask = s1_piece_reg[P_MASK+:CHANNELS];
  wire s1_raw = s1_piece_reg[P_RAW];
  wire s1_err = s1_piece_reg[P_ERR];
  wire [`CEU_FAULT_W-1:0] s1_code = s1_piece_reg[P_CODE+:`CEU_FAULT_W];
  wire [31:0] s1_addr = s1_piece_reg[P_ADDR+:32];
  wire [CHANNELS*6-1:0] s1_offs = s1_piece_reg[P_OFFS+:CHANNELS*6];
  wire [VEC_W-1:0] s1_data_lo = s1_piece_reg[P_LO+:VEC_W];
  wire [VEC_W-1:0] s1_data_hi = s1_piece_reg[P_HI+:VEC_W];

  // Instruction table, written at allocation and read for each piece. A held
  // stage 1 reads its own entry again, because a RAM macro keeps its output
  // only for the cycle after a read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INFO_W-1:0] alloc_info = itab_alloc_bus[`CEU_ISS_INFO];
  wire [`CEU_INSTR_W-1:0] alloc_instr = itab_alloc_bus[`CEU_ISS_INSTR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TABLE_W-1:0] alloc_word = {
    itab_alloc_bus[`CEU_ISS_DST_PB],
    itab_alloc_bus[`CEU_ISS_DST_PA],
    itab_alloc_bus[`CEU_ISS_SB_ID],
    alloc_info[`CEU_INFO_DST_PAIR],
    alloc_info[`CEU_INFO_DST_WR],
    alloc_instr[`CEU_I_DST],
    itab_alloc_bus[`CEU_ISS_EXEC],
    alloc_instr[`CEU_I_SIZE],
    alloc_instr[`CEU_I_OP],
    itab_alloc_bus[`CEU_ISS_PC],
    itab_alloc_bus[`CEU_ISS_SEQ],
    itab_alloc_bus[`CEU_ISS_CTX],
    itab_alloc_bus[`CEU_ISS_SLOT]
  };
  wire s1_hold = s1_valid_reg & ~s1_advance;
  wire [TABLE_W-1:0] entry_word;

  ceu_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (TABLE_W),
      .ADDR_W(ITAB_W)
  ) u_table (
      .clk    (clk),
      .wr_en  (itab_alloc_valid),
      .wr_addr(itab_alloc_id),
      .wr_data(alloc_word),
      .rd_en  (s1_load | s1_hold),
      .rd_addr(s1_hold ? s1_itab : pick_piece[P_ITAB+:ITAB_W]),
      .rd_data(entry_word)
  );

  wire [SLOT_W-1:0] entry_slot = entry_word[T_SLOT+:SLOT_W];
  wire [`CEU_CTX_W-1:0] entry_ctx = entry_word[T_CTX+:`CEU_CTX_W];
  wire [2:0] entry_size = entry_word[T_SIZE+:3];
  wire entry_dst_wr = entry_word[T_DST_WR];

  // Extract RAW line data
  wire [VEC_W-1:0] raw_lo;
  wire [VEC_W-1:0] raw_hi;

  ceu_lsu_extract u_extract (
      .line   (s1_data_lo),
      .offs   (s1_offs),
      .size   (entry_size),
      .data_lo(raw_lo),
      .data_hi(raw_hi)
  );

  // Decide the piece's write and whether it completes the instruction
  wire [CHANNELS-1:0] pending = pending_reg[s1_itab];
  wire [CHANNELS-1:0] pending_next = pending & ~s1_mask;
  wire s1_final = (pending_next == {CHANNELS{1'b0}});
  wire entry_err = err_reg[s1_itab];
  wire ctx_enabled = (ctx_state[2*entry_ctx+:2] == `CEU_CTX_ENABLED);
  wire s1_drop = s1_err | entry_err | ~ctx_enabled | ctx_drop_reg[entry_ctx];
  wire s1_write = entry_dst_wr & ~s1_drop & (s1_mask != {CHANNELS{1'b0}});
  wire s1_send = s1_write | s1_final;
  wire err_next = entry_err | s1_err | (entry_dst_wr & s1_drop);
  wire [`CEU_FAULT_W-1:0] code_next = entry_err ? code_reg[s1_itab] :
      s1_err ? s1_code : `CEU_FAULT_KILL;

  // Stage 2 holds one piece's register writes and its retire event
  wire s2_done;
  wire s2_take = ~s2_valid_reg | s2_done;
  assign s1_advance = s1_valid_reg & (~s1_send | s2_take);
  wire s1_move = s1_advance & s1_send;

  // Entry updates
  integer entry;
  wire retire;
  reg [ITAB_W-1:0] s2_itab_reg;
  reg [ITAB_W-1:0] report_itab_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      busy_reg <= {ENTRIES{1'b0}};
      err_reg  <= {ENTRIES{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        pending_reg[entry] <= {CHANNELS{1'b0}};
      end
    end else begin
      if (s1_advance) begin
        pending_reg[s1_itab] <= pending_next;
        err_reg[s1_itab] <= err_next;
      end
      if (retire) begin
        busy_reg[report_itab_reg] <= 1'b0;
      end
      if (itab_alloc_valid) begin
        busy_reg[itab_alloc_id] <= 1'b1;
        pending_reg[itab_alloc_id] <= itab_alloc_bus[`CEU_ISS_EXEC];
        err_reg[itab_alloc_id] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_advance) begin
      code_reg[s1_itab] <= code_next;
    end
  end

  // Stage 2 register. Its control loads whenever stage 2 can take a piece,
  // which keeps the stage 1 decision off its enable.
  wire s2_fill = s2_take & s1_valid_reg;
  reg s2_second_reg;
  reg s2_write_reg;
  reg s2_final_reg;
  reg s2_fault_reg;
  reg [`CEU_FAULT_W-1:0] s2_code_reg;
  reg [TABLE_W-1:0] s2_entry_reg;
  reg [CHANNELS-1:0] s2_mask_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      s2_valid_reg  <= 1'b0;
      s2_second_reg <= 1'b0;
    end else begin
      if (s1_move) begin
        s2_valid_reg <= 1'b1;
      end else if (s2_done) begin
        s2_valid_reg <= 1'b0;
      end
      if (s2_done) begin
        s2_second_reg <= 1'b0;
      end else if (rf_wr_valid && rf_wr_ready) begin
        s2_second_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s2_fill) begin
      s2_itab_reg  <= s1_itab;
      s2_write_reg <= s1_write;
      s2_final_reg <= s1_final;
      s2_fault_reg <= err_next;
      s2_code_reg  <= code_next;
      s2_entry_reg <= entry_word;
      s2_mask_reg  <= s1_mask;
    end
  end

  // Keep piece data in two buffers. Stage 1 writes its data in every cycle
  // into the one that stage 2 does not use, so no enable of the wide data
  // flops depends on rf_wr_ready. A buffer that stage 2 leaves is kept for
  // the next cycle, in which its report reads it.
  reg s2_buffer_reg;
  reg [VEC_W-1:0] data_lo_reg[0:1];
  reg [VEC_W-1:0] data_hi_reg[0:1];
  wire [VEC_W-1:0] piece_lo = s1_raw ? raw_lo : s1_data_lo;
  wire [VEC_W-1:0] piece_hi = s1_raw ? raw_hi : s1_data_hi;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      s2_buffer_reg <= 1'b0;
    end else if (s1_move) begin
      s2_buffer_reg <= ~s2_buffer_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg && s2_buffer_reg) begin
      data_lo_reg[0] <= piece_lo;
      data_hi_reg[0] <= piece_hi;
    end
    if (s1_valid_reg && !s2_buffer_reg) begin
      data_lo_reg[1] <= piece_lo;
      data_hi_reg[1] <= piece_hi;
    end
  end

  // Register writes, low register first
  wire s2_pair = s2_entry_reg[T_PAIR];
  wire [PHYS_W-1:0] s2_phys = s2_second_reg ? s2_entry_reg[T_PB+:PHYS_W] :
      s2_entry_reg[T_PA+:PHYS_W];
  wire write_fire = rf_wr_valid & rf_wr_ready;
  wire last_write = ~s2_pair | s2_second_reg;

  assign rf_wr_valid = s2_valid_reg & s2_write_reg;
  assign rf_wr_bank = s2_phys[ROW_W+:2];
  assign rf_wr_row = s2_phys[ROW_W-1:0];
  assign rf_wr_data = s2_second_reg ? data_hi_reg[s2_buffer_reg] : data_lo_reg[s2_buffer_reg];
  assign rf_wr_mask = s2_mask_reg;

  assign s2_done = s2_valid_reg & (~s2_write_reg | (write_fire & last_write));

  // Report each piece in the cycle after its writes are made, a pair's two
  // writes as one event. The report comes from registers so that no output
  // depends on rf_wr_ready, and the piece that completes the entry retires it
  // there.
  wire report = s2_done;
  reg report_valid_reg;
  reg report_write_reg;
  reg report_final_reg;
  reg report_fault_reg;
  reg [`CEU_FAULT_W-1:0] report_code_reg;
  reg [TABLE_W-1:0] report_entry_reg;
  reg [CHANNELS-1:0] report_mask_reg;
  reg report_buffer_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      report_valid_reg <= 1'b0;
    end else begin
      report_valid_reg <= report;
    end
  end

  always @(posedge clk) begin
    if (report) begin
      report_write_reg  <= s2_write_reg;
      report_final_reg  <= s2_final_reg;
      report_fault_reg  <= s2_fault_reg;
      report_code_reg   <= s2_code_reg;
      report_itab_reg   <= s2_itab_reg;
      report_entry_reg  <= s2_entry_reg;
      report_mask_reg   <= s2_mask_reg;
      report_buffer_reg <= s2_buffer_reg;
    end
  end

  wire [`CEU_SEQ_W-1:0] report_seq = report_entry_reg[T_SEQ+:`CEU_SEQ_W];
  wire [SLOT_W-1:0] report_slot = report_entry_reg[T_SLOT+:SLOT_W];
  wire [`CEU_CTX_W-1:0] report_ctx = report_entry_reg[T_CTX+:`CEU_CTX_W];
  wire part = ~report_final_reg;
  assign ret_valid = report_valid_reg;
  assign retire = report_valid_reg & ~part;

  always @* begin
    ret_bus = {`CEU_RET_W{1'b0}};
    ret_bus[`CEU_RET_SLOT] = report_slot;
    ret_bus[`CEU_RET_CTX] = report_ctx;
    ret_bus[`CEU_RET_SEQ] = report_seq;
    ret_bus[`CEU_RET_PC] = report_entry_reg[T_PC+:`CEU_PC_W];
    ret_bus[`CEU_RET_OP] = report_entry_reg[T_OP+:8];
    ret_bus[`CEU_RET_EXEC] = report_entry_reg[T_EXEC+:CHANNELS];
    ret_bus[`CEU_RET_DST] = report_entry_reg[T_DST+:`CEU_REG_W];
    ret_bus[`CEU_RET_DST_WR] = report_write_reg;
    ret_bus[`CEU_RET_DST_PAIR] = report_entry_reg[T_PAIR];
    ret_bus[`CEU_RET_WMASK] = report_write_reg ? report_mask_reg : {CHANNELS{1'b0}};
    ret_bus[`CEU_RET_FAULT] = report_fault_reg & ~part;
    ret_bus[`CEU_RET_CODE] = (report_fault_reg & ~part) ? report_code_reg : `CEU_FAULT_NONE;
    ret_bus[`CEU_RET_PART] = part;
    ret_bus[`CEU_RET_DATA] = data_lo_reg[report_buffer_reg];
    ret_bus[`CEU_RET_DATA_HI] = data_hi_reg[report_buffer_reg];
  end

  // Retirement frees the entry, the scoreboard entry and one memory count
  assign rel_valid     = retire & report_entry_reg[T_DST_WR];
  assign rel_slot      = report_slot;
  assign rel_id        = report_entry_reg[T_SB_ID+:`CEU_SB_ID_W];
  assign mem_dec_valid = retire;
  assign mem_dec_slot  = report_slot;

  // Count entries per context
  genvar ctx_index;

  generate
    for (ctx_index = 0; ctx_index < CTXS; ctx_index = ctx_index + 1) begin : g_ctx
      wire alloc_here = itab_alloc_valid & (itab_alloc_bus[`CEU_ISS_CTX] == ctx_index);
      wire retire_here = retire & (report_ctx == ctx_index);
      wire [1:0] state = ctx_state[2*ctx_index+:2];
      wire stopped = (state == `CEU_CTX_HALTED) | (state == `CEU_CTX_DISABLED);

      always @(posedge clk) begin
        if (!rst_n_reg) begin
          ctx_count_reg[ctx_index] <= {COUNT_W{1'b0}};
        end else if (alloc_here != retire_here) begin
          ctx_count_reg[ctx_index] <= alloc_here ? ctx_count_reg[ctx_index] + 1'b1 :
              ctx_count_reg[ctx_index] - 1'b1;
        end
      end

      // Join the busy flags of the SLM, the L1 and the AXI master
      assign ctx_busy[ctx_index] = (ctx_count_reg[ctx_index] != {COUNT_W{1'b0}}) |
          unit_ctx_busy[ctx_index] | unit_ctx_busy[CTXS+ctx_index] |
          unit_ctx_busy[2*CTXS+ctx_index];

      // Once an error piece of a context is taken, no later piece of that
      // context writes. The context state lags the fault report by a few
      // cycles, so the flag holds until the drain has halted the context.
      always @(posedge clk) begin
        if (!rst_n_reg) begin
          ctx_drop_reg[ctx_index] <= 1'b0;
        end else if (s1_advance && s1_err && (entry_ctx == ctx_index)) begin
          ctx_drop_reg[ctx_index] <= 1'b1;
        end else if (stopped) begin
          ctx_drop_reg[ctx_index] <= 1'b0;
        end
      end
    end
  endgenerate

  // Report error pieces other than drops as faults of the context
  reg fault_valid_reg;
  reg [`CEU_FREP_W-1:0] fault_report_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      fault_valid_reg <= 1'b0;
    end else begin
      fault_valid_reg <= s1_advance & s1_err & (s1_code != `CEU_FAULT_KILL);
    end
  end

  always @(posedge clk) begin
    if (s1_advance) begin
      fault_report_reg[`CEU_FREP_CODE] <= s1_code;
      fault_report_reg[`CEU_FREP_CTX]  <= entry_ctx;
      fault_report_reg[`CEU_FREP_SLOT] <= entry_slot;
      fault_report_reg[`CEU_FREP_PC]   <= entry_word[T_PC+:`CEU_PC_W];
      fault_report_reg[`CEU_FREP_ADDR] <= s1_addr;
    end
  end

  assign fault_valid  = fault_valid_reg;
  assign fault_report = fault_report_reg;

endmodule
