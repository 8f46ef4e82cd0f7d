// Load-store address unit

`include "ceu_defs.vh"

module ceu_lsu_agu #(
    parameter GLB_QUEUE = 8,
    parameter SLM_QUEUE = 2
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              in_valid,
    output wire                              in_ready,
    input  wire [            `CEU_ISS_W-1:0] in_bus,
    // The src2 high latch is never needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CEU_LSRC_N*`CEU_VEC_W-1:0] in_src,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `CEU_CONTEXTS*17-1:0] cfg_slm_base,
    input  wire [      `CEU_CONTEXTS*17-1:0] cfg_slm_limit,
    input  wire                              itab_free,
    input  wire [           `CEU_ITAB_W-1:0] itab_free_id,
    output wire                              itab_alloc_valid,
    output wire [           `CEU_ITAB_W-1:0] itab_alloc_id,
    output wire [            `CEU_ISS_W-1:0] itab_alloc_bus,
    output wire                              mem_inc_valid,
    output wire [           `CEU_SLOT_W-1:0] mem_inc_slot,
    output wire                              glb_valid,
    input  wire                              glb_ready,
    output wire [             `CEU_LI_W-1:0] glb_bus,
    output wire                              glb_leave,
    output wire                              slm_valid,
    input  wire                              slm_ready,
    output wire [             `CEU_LI_W-1:0] slm_bus,
    output wire                              slm_leave,
    output wire                              src_done_valid,
    output wire [           `CEU_SLOT_W-1:0] src_done_slot,
    output wire                              fault_valid,
    output wire [           `CEU_FREP_W-1:0] fault_report,
    output wire                              ret_valid,
    output wire [            `CEU_RET_W-1:0] ret_bus,
    output wire                              rel_valid,
    output wire [           `CEU_SLOT_W-1:0] rel_slot,
    output wire [          `CEU_SB_ID_W-1:0] rel_id
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam CHANNELS = `CEU_CHANNELS;
  localparam WORD = `CEU_DATA_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam ISS_W = `CEU_ISS_W;
  localparam LI_W = `CEU_LI_W;
  localparam WINDOW_W = 17;
  localparam ROOM_W = WINDOW_W + 1;

  // ---------------------------------------------------------------------------
  // Stage 1: channel addresses
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INSTR_W-1:0] in_instr = in_bus[`CEU_ISS_INSTR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CEU_CTX_W-1:0] in_ctx = in_bus[`CEU_ISS_CTX];
  wire in_atom = (in_instr[`CEU_I_OP] == `CEU_OP_ATOM);

  reg s1_valid_reg;
  reg [ISS_W-1:0] s1_iss_reg;
  reg [CHANNELS*WORD-1:0] s1_addr_reg;
  reg [CHANNELS-1:0] s1_carry_reg;
  reg [VEC_W-1:0] s1_data0_reg;
  reg [VEC_W-1:0] s1_data1_reg;
  reg [WINDOW_W-1:0] s1_base_reg;
  reg [ROOM_W-1:0] s1_span_reg;

  wire s1_move;
  reg s2_valid_reg;
  wire s1_load = in_valid & in_ready;
  // Take an instruction while either stage is empty and the unit is out of
  // reset. The ready then comes from registers, and stage 1 always moves on
  // when stage 2 is empty.
  assign in_ready = rst_n_reg & (~s1_valid_reg | ~s2_valid_reg);

  // Look up the window. Its span is formed for every context a cycle ahead
  // in a register, and the access size is taken off in the next stage, so
  // that the select is the only logic behind in_bus here. A window changes
  // only while its context has no live warp, so the span a cycle late is
  // never seen by an instruction.
  reg [`CEU_CONTEXTS*ROOM_W-1:0] span_of;
  integer window;
  always @(posedge clk) begin
    for (window = 0; window < `CEU_CONTEXTS; window = window + 1) begin
      span_of[ROOM_W*window+:ROOM_W] <= {1'b0, cfg_slm_limit[WINDOW_W*window+:WINDOW_W]} -
          {1'b0, cfg_slm_base[WINDOW_W*window+:WINDOW_W]};
    end
  end
  wire [WINDOW_W-1:0] in_base = cfg_slm_base[WINDOW_W*in_ctx+:WINDOW_W];
  wire [ROOM_W-1:0] in_span = span_of[ROOM_W*in_ctx+:ROOM_W];

  // Add the offset to the low bits of every channel here and the high bits in the next
  // stage, because a whole 32-bit add behind the collector's mux does not fit one cycle
  // The high bits of the offset are added in the next stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD-1:0] in_imm = in_instr[`CEU_I_IMM];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CHANNELS*WORD-1:0] in_addr;
  reg [CHANNELS-1:0] in_carry;
  reg [WORD-1:0] src0;
  integer channel;
  always @* begin
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      src0 = in_src[VEC_W*`CEU_LSRC_SRC0_LO+WORD*channel+:WORD];
      {in_carry[channel], in_addr[WORD*channel+:WINDOW_W]} =
          {1'b0, src0[WINDOW_W-1:0]} + {1'b0, in_imm[WINDOW_W-1:0]};
      in_addr[WORD*channel+WINDOW_W+:WORD-WINDOW_W] = src0[WORD-1:WINDOW_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_load) begin
      s1_valid_reg <= 1'b1;
    end else if (s1_move) begin
      s1_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s1_load) begin
      s1_iss_reg <= in_bus;
      s1_addr_reg <= in_addr;
      s1_carry_reg <= in_carry;
      s1_data0_reg <= in_src[VEC_W*`CEU_LSRC_SRC1_LO+:VEC_W];
      s1_data1_reg <= in_atom ? in_src[VEC_W*`CEU_LSRC_SRC2_LO+:VEC_W] :
          in_src[VEC_W*`CEU_LSRC_SRC1_HI+:VEC_W];
      s1_base_reg <= in_base;
      s1_span_reg <= in_span;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: alignment and window check, then fault or hand-off
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INSTR_W-1:0] s1_instr = s1_iss_reg[`CEU_ISS_INSTR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHANNELS-1:0] s1_exec = s1_iss_reg[`CEU_ISS_EXEC];
  wire [2:0] s1_size = s1_instr[`CEU_I_SIZE];
  wire s1_slm = s1_instr[`CEU_I_SPACE];
  wire s1_half = (s1_size == `CEU_SIZE_U16) || (s1_size == `CEU_SIZE_S16);
  wire s1_word = (s1_size == `CEU_SIZE_B32);
  wire s1_double = (s1_size == `CEU_SIZE_B64);
  reg [3:0] s1_bytes;
  always @* begin
    case (s1_size)
      `CEU_SIZE_U8, `CEU_SIZE_S8: s1_bytes = 4'd1;
      `CEU_SIZE_U16, `CEU_SIZE_S16: s1_bytes = 4'd2;
      `CEU_SIZE_B32: s1_bytes = 4'd4;
      default: s1_bytes = 4'd8;
    endcase
  end
  wire [ROOM_W-1:0] s1_room = s1_span_reg - {{(ROOM_W - 4) {1'b0}}, s1_bytes};
  wire s1_room_empty = s1_room[ROOM_W-1];

  // Finish the high bits of every address
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD-1:0] s1_imm = s1_instr[`CEU_I_IMM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD-WINDOW_W-1:0] s1_imm_high = s1_imm[WORD-1:WINDOW_W];
  reg [CHANNELS*WORD-1:0] s1_addr;
  integer high;
  always @* begin
    s1_addr = s1_addr_reg;
    for (high = 0; high < CHANNELS; high = high + 1) begin
      s1_addr[WORD*high+WINDOW_W+:WORD-WINDOW_W] =
          s1_addr_reg[WORD*high+WINDOW_W+:WORD-WINDOW_W] + s1_imm_high +
          {{(WORD - WINDOW_W - 1) {1'b0}}, s1_carry_reg[high]};
    end
  end

  reg [CHANNELS-1:0] misaligned;
  reg [CHANNELS-1:0] outside;
  reg [CHANNELS*WORD-1:0] li_addr;
  reg [WORD-1:0] addr;
  reg [WINDOW_W-1:0] slm_addr;
  integer check;
  always @* begin
    for (check = 0; check < CHANNELS; check = check + 1) begin
      addr = s1_addr[WORD*check+:WORD];
      misaligned[check] = s1_exec[check] &
          (((s1_half | s1_word | s1_double) & addr[0]) | ((s1_word | s1_double) & addr[1]) |
           (s1_double & addr[2]));
      outside[check] = s1_exec[check] & s1_slm &
          ((|addr[WORD-1:WINDOW_W]) | s1_room_empty |
           (addr[WINDOW_W-1:0] > s1_room[WINDOW_W-1:0]));
      slm_addr = s1_base_reg + addr[WINDOW_W-1:0];
      li_addr[WORD*check+:WORD] = s1_slm ? {{(WORD - WINDOW_W) {1'b0}}, slm_addr} : addr;
    end
  end

  // Report the lowest failing channel of the winning kind, misaligned first
  wire any_misaligned = |misaligned;
  wire [CHANNELS-1:0] failing = any_misaligned ? misaligned : outside;
  reg [WORD-1:0] fail_addr;
  integer pick;
  always @* begin
    fail_addr = {WORD{1'b0}};
    for (pick = CHANNELS - 1; pick >= 0; pick = pick - 1) begin
      if (failing[pick]) begin
        fail_addr = s1_addr[WORD*pick+:WORD];
      end
    end
  end

  // Memory operation kind
  reg [1:0] s1_mop;
  always @* begin
    case (s1_instr[`CEU_I_OP])
      `CEU_OP_ST: s1_mop = `CEU_MOP_ST;
      `CEU_OP_ATOM: s1_mop = `CEU_MOP_ATOM;
      default: s1_mop = `CEU_MOP_LD;
    endcase
  end

  // Instruction word for the coalescer or SLM, table entry filled in at hand-off
  reg [LI_W-1:0] s1_li;
  always @* begin
    s1_li = {LI_W{1'b0}};
    s1_li[`CEU_LI_CTX] = s1_iss_reg[`CEU_ISS_CTX];
    s1_li[`CEU_LI_SLOT] = s1_iss_reg[`CEU_ISS_SLOT];
    s1_li[`CEU_LI_OP] = s1_mop;
    s1_li[`CEU_LI_SIZE] = s1_size;
    s1_li[`CEU_LI_FUNC] = s1_instr[`CEU_I_FUNC];
    s1_li[`CEU_LI_SPACE] = s1_slm;
    s1_li[`CEU_LI_EXEC] = s1_exec;
    s1_li[`CEU_LI_ADDR] = li_addr;
    s1_li[`CEU_LI_DATA0] = s1_data0_reg;
    s1_li[`CEU_LI_DATA1] = s1_data1_reg;
  end

  reg s2_fault_reg;
  reg [`CEU_FAULT_W-1:0] s2_code_reg;
  reg [WORD-1:0] s2_fault_addr_reg;
  reg [ISS_W-1:0] s2_iss_reg;
  reg [LI_W-1:0] s2_li_reg;
  reg s2_alloc_reg;
  reg [`CEU_ITAB_W-1:0] s2_itab_reg;

  wire s2_leave;
  wire s2_alloc;
  assign s1_move = s1_valid_reg & (~s2_valid_reg | s2_leave);

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      s2_valid_reg <= 1'b0;
    end else if (s1_move) begin
      s2_valid_reg <= 1'b1;
    end else if (s2_leave) begin
      s2_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s1_move) begin
      s2_fault_reg      <= any_misaligned | (|outside);
      s2_code_reg       <= any_misaligned ? `CEU_FAULT_MISALIGNED : `CEU_FAULT_SLM_BOUNDS;
      s2_fault_addr_reg <= fail_addr;
      s2_iss_reg        <= s1_iss_reg;
      s2_li_reg         <= s1_li;
    end
  end

  // Keep the table's offer of a free entry for a cycle. Only this unit
  // allocates, so the entry is still free unless it was taken in the cycle
  // of the offer.
  reg entry_free_reg;
  reg entry_taken_reg;
  reg [`CEU_ITAB_W-1:0] entry_id_reg;
  wire entry_ready = entry_free_reg & ~entry_taken_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      entry_free_reg  <= 1'b0;
      entry_taken_reg <= 1'b0;
    end else begin
      entry_free_reg  <= itab_free;
      entry_taken_reg <= s2_alloc;
    end
  end

  always @(posedge clk) begin
    entry_id_reg <= itab_free_id;
  end

  // Take a table entry once, then offer the word until the next unit takes it
  wire s2_pass = s2_valid_reg & ~s2_fault_reg;
  wire s2_slm = s2_li_reg[`CEU_LI_SPACE];
  assign s2_alloc = s2_pass & ~s2_alloc_reg & entry_ready;
  wire s2_offer = s2_pass & (s2_alloc_reg | entry_ready);
  wire pass_glb_valid;
  wire pass_glb_ready;
  wire pass_slm_valid;
  wire pass_slm_ready;
  wire s2_taken = (pass_glb_valid & pass_glb_ready) | (pass_slm_valid & pass_slm_ready);
  wire s2_drop = s2_valid_reg & s2_fault_reg;
  assign s2_leave = s2_drop | s2_taken;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      s2_alloc_reg <= 1'b0;
    end else if (s2_leave) begin
      s2_alloc_reg <= 1'b0;
    end else if (s2_alloc) begin
      s2_alloc_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s2_alloc) begin
      s2_itab_reg <= entry_id_reg;
    end
  end

  wire [`CEU_ITAB_W-1:0] s2_itab = s2_alloc_reg ? s2_itab_reg : entry_id_reg;
  reg [LI_W-1:0] out_word;
  always @* begin
    out_word = s2_li_reg;
    out_word[`CEU_LI_ITAB] = s2_itab;
  end

  assign pass_glb_valid = s2_offer & ~s2_slm;
  assign pass_slm_valid = s2_offer & s2_slm;

  assign itab_alloc_valid = s2_alloc;
  assign itab_alloc_id = entry_id_reg;
  assign itab_alloc_bus = s2_iss_reg;

  // Memory count, source-done, and the precise fault of a failing instruction
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INSTR_W-1:0] s2_instr = s2_iss_reg[`CEU_ISS_INSTR];
  wire [ `CEU_INFO_W-1:0] s2_info = s2_iss_reg[`CEU_ISS_INFO];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ `CEU_SLOT_W-1:0] s2_slot = s2_iss_reg[`CEU_ISS_SLOT];

  assign mem_inc_valid = s2_alloc;
  assign mem_inc_slot = s2_slot;
  assign src_done_valid = s2_alloc | s2_drop;
  assign src_done_slot = s2_slot;

  assign rel_valid = s2_drop & s2_info[`CEU_INFO_DST_WR];
  assign rel_slot = s2_slot;
  assign rel_id = s2_iss_reg[`CEU_ISS_SB_ID];

  assign fault_valid = s2_drop;
  assign fault_report[`CEU_FREP_CODE] = s2_code_reg;
  assign fault_report[`CEU_FREP_CTX] = s2_iss_reg[`CEU_ISS_CTX];
  assign fault_report[`CEU_FREP_SLOT] = s2_slot;
  assign fault_report[`CEU_FREP_PC] = s2_iss_reg[`CEU_ISS_PC];
  assign fault_report[`CEU_FREP_ADDR] = s2_fault_addr_reg;

  reg [`CEU_RET_W-1:0] retire_word;
  always @* begin
    retire_word = {`CEU_RET_W{1'b0}};
    retire_word[`CEU_RET_SLOT] = s2_slot;
    retire_word[`CEU_RET_CTX] = s2_iss_reg[`CEU_ISS_CTX];
    retire_word[`CEU_RET_SEQ] = s2_iss_reg[`CEU_ISS_SEQ];
    retire_word[`CEU_RET_PC] = s2_iss_reg[`CEU_ISS_PC];
    retire_word[`CEU_RET_OP] = s2_instr[`CEU_I_OP];
    retire_word[`CEU_RET_EXEC] = s2_iss_reg[`CEU_ISS_EXEC];
    retire_word[`CEU_RET_DST] = s2_instr[`CEU_I_DST];
    retire_word[`CEU_RET_DST_PAIR] = s2_info[`CEU_INFO_DST_PAIR];
    retire_word[`CEU_RET_FAULT] = 1'b1;
    retire_word[`CEU_RET_CODE] = s2_code_reg;
  end

  assign ret_valid = s2_drop;
  assign ret_bus   = retire_word;

  // ---------------------------------------------------------------------------
  // Global queue
  // ---------------------------------------------------------------------------
  // Issue grants a global instruction only while fewer than GLB_QUEUE are
  // between their grant and the coalescer, so this queue always has room, and
  // a global instruction that the L1 cannot take waits here and never holds
  // the address unit or a collector.
  localparam GLB_COUNT_W = $clog2(GLB_QUEUE + 1);
  localparam [GLB_COUNT_W-1:0] GLB_FULL = GLB_QUEUE;
  localparam [GLB_COUNT_W-1:0] GLB_EMPTY = 0;

  reg [LI_W-1:0] glb_queue_reg[0:GLB_QUEUE-1];
  reg [GLB_COUNT_W-1:0] glb_count_reg;
  reg glb_leave_reg;

  // Pass an instruction straight on while the queue is empty
  wire glb_empty = (glb_count_reg == GLB_EMPTY);
  wire glb_bypass = glb_empty & pass_glb_valid & glb_ready;
  wire glb_store = pass_glb_valid & pass_glb_ready & ~glb_bypass;
  wire glb_pop = ~glb_empty & glb_ready;

  assign pass_glb_ready = (glb_count_reg != GLB_FULL);
  assign glb_valid = ~glb_empty | pass_glb_valid;
  assign glb_bus = glb_empty ? out_word : glb_queue_reg[0];

  // Return the credit in the cycle after the instruction leaves
  assign glb_leave = glb_leave_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      glb_count_reg <= GLB_EMPTY;
      glb_leave_reg <= 1'b0;
    end else begin
      glb_count_reg <= glb_count_reg + {{GLB_COUNT_W - 1{1'b0}}, glb_store} -
          {{GLB_COUNT_W - 1{1'b0}}, glb_pop};
      glb_leave_reg <= glb_valid & glb_ready;
    end
  end

  // Shift the queue on a pop and write behind the entries that stay
  wire [GLB_COUNT_W-1:0] glb_write_at = glb_count_reg - {{GLB_COUNT_W - 1{1'b0}}, glb_pop};

  genvar glb_entry;
  generate
    for (glb_entry = 0; glb_entry < GLB_QUEUE; glb_entry = glb_entry + 1) begin : g_glb_queue
      wire [LI_W-1:0] behind;
      if (glb_entry < GLB_QUEUE - 1) begin : g_shift
        assign behind = glb_queue_reg[glb_entry+1];
      end else begin : g_last
        assign behind = out_word;
      end

      localparam [GLB_COUNT_W-1:0] INDEX = glb_entry;

      always @(posedge clk) begin
        if (glb_store && (glb_write_at == INDEX)) begin
          glb_queue_reg[glb_entry] <= out_word;
        end else if (glb_pop) begin
          glb_queue_reg[glb_entry] <= behind;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // SLM queue
  // ---------------------------------------------------------------------------
  // Issue grants an SLM instruction only while this queue and the SLM's
  // instruction stage have room for every SLM instruction in flight, so the
  // address unit never waits here and a slow SLM holds no global instruction.
  localparam SLM_COUNT_W = $clog2(SLM_QUEUE + 1);
  localparam [SLM_COUNT_W-1:0] SLM_FULL = SLM_QUEUE;
  localparam [SLM_COUNT_W-1:0] SLM_EMPTY = 0;

  reg [LI_W-1:0] slm_queue_reg[0:SLM_QUEUE-1];
  reg [SLM_COUNT_W-1:0] slm_count_reg;
  reg slm_busy_reg;

  // Track the SLM's instruction stage, which takes a new instruction when it is
  // empty or its instruction leaves in that cycle
  wire slm_push = pass_slm_valid & pass_slm_ready;
  wire slm_pop = slm_valid & slm_ready;
  wire slm_pop_sure = ~slm_busy_reg & (slm_count_reg != SLM_EMPTY);

  assign pass_slm_ready = (slm_count_reg != SLM_FULL) | slm_pop_sure;
  assign slm_valid = (slm_count_reg != SLM_EMPTY);
  assign slm_bus = slm_queue_reg[0];

  // Return the credit a cycle late, which keeps the SLM's pass logic off the
  // path to issue
  reg slm_leave_reg;
  assign slm_leave = slm_leave_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      slm_count_reg <= SLM_EMPTY;
      slm_busy_reg  <= 1'b0;
      slm_leave_reg <= 1'b0;
    end else begin
      slm_count_reg <= slm_count_reg + {{SLM_COUNT_W - 1{1'b0}}, slm_push} -
          {{SLM_COUNT_W - 1{1'b0}}, slm_pop};
      slm_busy_reg <= slm_pop | (slm_busy_reg & ~slm_ready);
      slm_leave_reg <= slm_busy_reg & slm_ready;
    end
  end

  // Shift the queue on a pop and write behind the entries that stay
  wire [SLM_COUNT_W-1:0] slm_write_at = slm_count_reg - {{SLM_COUNT_W - 1{1'b0}}, slm_pop};

  genvar entry;
  generate
    for (entry = 0; entry < SLM_QUEUE; entry = entry + 1) begin : g_slm_queue
      wire [LI_W-1:0] behind;
      if (entry < SLM_QUEUE - 1) begin : g_shift
        assign behind = slm_queue_reg[entry+1];
      end else begin : g_last
        assign behind = out_word;
      end

      localparam [SLM_COUNT_W-1:0] INDEX = entry;

      always @(posedge clk) begin
        if (slm_push && (slm_write_at == INDEX)) begin
          slm_queue_reg[entry] <= out_word;
        end else if (slm_pop) begin
          slm_queue_reg[entry] <= behind;
        end
      end
    end
  endgenerate

endmodule
