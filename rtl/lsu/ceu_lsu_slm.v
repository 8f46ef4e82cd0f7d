// Shared local memory

`include "ceu_defs.vh"

module ceu_lsu_slm (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        in_valid,
    output wire                        in_ready,
    // The slot, space and reserved fields, and address bits above the SLM
    // size, are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `CEU_LI_W-1:0] in_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `CEU_CONTEXTS*2-1:0] ctx_state,
    input  wire [`CEU_CONTEXTS*17-1:0] cfg_slm_base,
    input  wire [`CEU_CONTEXTS*17-1:0] cfg_slm_limit,
    input  wire [   `CEU_CONTEXTS-1:0] slm_zero_req,
    output wire [   `CEU_CONTEXTS-1:0] slm_zero_busy,
    output wire                        piece_valid,
    input  wire                        piece_ready,
    output wire [       `CEU_LP_W-1:0] piece_bus,
    output wire [   `CEU_CONTEXTS-1:0] ctx_busy
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam CHANS = `CEU_CHANNELS;
  localparam BANKS = `CEU_SLM_BANKS;
  localparam ROW_W = 9;
  localparam ZROW_W = ROW_W + 1;
  localparam BANK_W = 5;
  localparam CTXS = `CEU_CONTEXTS;
  localparam CTX_W = `CEU_CTX_W;
  localparam ITAB_W = `CEU_ITAB_W;
  localparam WORD_W = `CEU_DATA_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam SLOTS = 4;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_PTR_W = 2;
  localparam FIFO_W = ITAB_W + CTX_W + CHANS + 2 + VEC_W;
  localparam BUSY_W = 4;

  // Pass kinds
  localparam [2:0] KIND_LOAD = 3'd0;
  localparam [2:0] KIND_STORE = 3'd1;
  localparam [2:0] KIND_PARTIAL = 3'd2;
  localparam [2:0] KIND_ATOM = 3'd3;
  localparam [2:0] KIND_KILL = 3'd4;
  localparam [2:0] KIND_ZERO = 3'd5;

  // Bank cycles that a partial store takes after its own read
  localparam [1:0] HOLD_PARTIAL = 2'd1;

  genvar c;
  genvar b;
  genvar k;
  integer                    i;
  integer                    j;

  // ---------------------------------------------------------------------
  // Instruction stage
  // ---------------------------------------------------------------------

  reg                        cur_valid_reg;
  reg                        cur_started_reg;
  reg     [      ITAB_W-1:0] cur_itab_reg;
  reg     [       CTX_W-1:0] cur_ctx_reg;
  reg     [             1:0] cur_op_reg;
  reg     [             2:0] cur_size_reg;
  reg     [             3:0] cur_func_reg;
  reg     [       CHANS-1:0] cur_remaining_reg;
  reg     [CHANS*BANK_W-1:0] cur_bank_reg;
  reg     [ CHANS*ROW_W-1:0] cur_row_reg;
  reg     [     CHANS*2-1:0] cur_offset_reg;
  reg     [     CHANS*4-1:0] cur_mask_reg;
  reg                        cur_b64_reg;
  reg     [ CHANS*CHANS-1:0] cur_conflict_reg;
  reg     [ CHANS*CHANS-1:0] cur_same_bank_reg;
  reg     [       VEC_W-1:0] cur_data0_reg;
  reg     [       VEC_W-1:0] cur_data1_reg;

  wire    [             1:0] in_op = in_bus[`CEU_LI_OP];
  wire    [             2:0] in_size = in_bus[`CEU_LI_SIZE];
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       VEC_W-1:0] in_addr = in_bus[`CEU_LI_ADDR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       in_b64 = (in_size == `CEU_SIZE_B64);

  wire    [CHANS*BANK_W-1:0] in_bank;
  wire    [ CHANS*ROW_W-1:0] in_row;
  wire    [     CHANS*2-1:0] in_offset;
  wire    [ CHANS*CHANS-1:0] in_conflict;
  wire    [ CHANS*CHANS-1:0] in_same_bank;

  // Split each channel address and compare every pair once. A channel
  // waits for an earlier one on its bank at another row.
  generate
    for (c = 0; c < CHANS; c = c + 1) begin : g_in_chan
      assign in_offset[c*2+:2] = in_addr[c*WORD_W+:2];
      assign in_bank[c*BANK_W+:BANK_W] = in_addr[c*WORD_W+2+:BANK_W];
      assign in_row[c*ROW_W+:ROW_W] = in_addr[c*WORD_W+7+:ROW_W];
      for (k = 0; k < CHANS; k = k + 1) begin : g_pair
        if (k < c) begin : g_earlier
          wire same_bank = in_b64 ?
              (in_addr[c*WORD_W+3+:BANK_W-1] == in_addr[k*WORD_W+3+:BANK_W-1]) :
              (in_addr[c*WORD_W+2+:BANK_W] == in_addr[k*WORD_W+2+:BANK_W]);
          wire same_row = (in_addr[c*WORD_W+7+:ROW_W] == in_addr[k*WORD_W+7+:ROW_W]);
          assign in_conflict[c*CHANS+k]  = same_bank && !same_row;
          assign in_same_bank[c*CHANS+k] = same_bank;
        end else begin : g_later
          assign in_conflict[c*CHANS+k]  = 1'b0;
          assign in_same_bank[c*CHANS+k] = 1'b0;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Arrival register
  // ---------------------------------------------------------------------

  // Hold the accepted instruction with its pair compares for a cycle, so
  // that the first pass is planned from registers and the ready output
  // comes from registers.
  reg arrival_valid_reg;
  reg [ITAB_W-1:0] arrival_itab_reg;
  reg [CTX_W-1:0] arrival_ctx_reg;
  reg [1:0] arrival_op_reg;
  reg [2:0] arrival_size_reg;
  reg [3:0] arrival_func_reg;
  reg [CHANS-1:0] arrival_exec_reg;
  reg [CHANS*BANK_W-1:0] arrival_bank_reg;
  reg [CHANS*ROW_W-1:0] arrival_row_reg;
  reg [CHANS*2-1:0] arrival_offset_reg;
  reg [CHANS*CHANS-1:0] arrival_conflict_reg;
  reg [CHANS*CHANS-1:0] arrival_same_bank_reg;
  reg [VEC_W-1:0] arrival_data0_reg;
  reg [VEC_W-1:0] arrival_data1_reg;

  wire in_accept = in_valid && in_ready;
  wire cur_leaving;
  wire arrival_move = arrival_valid_reg && (!cur_valid_reg || cur_leaving);

  // Take an instruction while either register is empty. An arrival never
  // waits while the instruction stage is empty, so a ready once shown stays
  // until an instruction is taken.
  assign in_ready = !arrival_valid_reg || !cur_valid_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      arrival_valid_reg <= 1'b0;
    end else if (in_accept) begin
      arrival_valid_reg <= 1'b1;
    end else if (arrival_move) begin
      arrival_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (in_accept) begin
      arrival_itab_reg <= in_bus[`CEU_LI_ITAB];
      arrival_ctx_reg <= in_bus[`CEU_LI_CTX];
      arrival_op_reg <= in_op;
      arrival_size_reg <= in_size;
      arrival_func_reg <= in_bus[`CEU_LI_FUNC];
      arrival_exec_reg <= in_bus[`CEU_LI_EXEC];
      arrival_bank_reg <= in_bank;
      arrival_row_reg <= in_row;
      arrival_offset_reg <= in_offset;
      arrival_conflict_reg <= in_conflict;
      arrival_same_bank_reg <= in_same_bank;
      arrival_data0_reg <= in_bus[`CEU_LI_DATA0];
      arrival_data1_reg <= in_bus[`CEU_LI_DATA1];
    end
  end

  // ---------------------------------------------------------------------
  // Pick the channels of this pass
  // ---------------------------------------------------------------------

  localparam PLAN_W = CHANS + SLOTS + SLOTS * 4 + SLOTS * CHANS;

  // Find the channels of a pass over the remaining channels, packed as
  // {leaders, eligible}. A channel is eligible when no earlier remaining
  // channel holds its bank at another row. The first remaining channel of a
  // bank leads it.
  function [2*CHANS-1:0] pass_channels;
    input [CHANS-1:0] remaining;
    input [CHANS*CHANS-1:0] conflict;
    input [CHANS*CHANS-1:0] same_bank;
    reg [CHANS-1:0] free;
    reg [CHANS-1:0] lead;
    integer m;
    begin
      for (m = 0; m < CHANS; m = m + 1) begin
        free[m] = remaining[m] && !(|(remaining & conflict[m*CHANS+:CHANS]));
        lead[m] = remaining[m] && !(|(remaining & same_bank[m*CHANS+:CHANS]));
      end
      pass_channels = {lead, free};
    end
  endfunction

  // Count the leaders below each channel, saturating at four, as a
  // thermometer code (bit k set for more than k leaders). The counts are a
  // prefix tree of saturating adds, because a running count over sixteen
  // channels took most of the period in the tops.
  function [3:0] rank_add;
    input [3:0] low;
    input [3:0] high;
    begin
      rank_add[0] = low[0] | high[0];
      rank_add[1] = low[1] | high[1] | (low[0] & high[0]);
      rank_add[2] = low[2] | high[2] | (low[1] & high[0]) | (low[0] & high[1]);
      rank_add[3] = low[3] | high[3] | (low[2] & high[0]) | (low[1] & high[1]) |
          (low[0] & high[2]);
    end
  endfunction

  function [CHANS*4-1:0] lead_ranks;
    input [CHANS-1:0] lead;
    reg [CHANS*4-1:0] level;
    reg [CHANS*4-1:0] next;
    integer m;
    integer span;
    begin
      for (m = 0; m < CHANS; m = m + 1) begin
        level[m*4+:4] = {3'b000, lead[m]};
      end
      for (span = 1; span < CHANS; span = span * 2) begin
        next = level;
        for (m = span; m < CHANS; m = m + 1) begin
          next[m*4+:4] = rank_add(level[(m-span)*4+:4], level[m*4+:4]);
        end
        level = next;
      end
      lead_ranks = {level[(CHANS-1)*4-1:0], 4'b0000};
    end
  endfunction

  // Plan a pass from its eligible channels and leaders. The first four
  // leaders start atomic chains, and each chain takes the eligible channels
  // of its leader's bank. The plan is packed as {chains, leaders, slots
  // used, served}.
  function [PLAN_W-1:0] pass_plan;
    input [CHANS-1:0] free;
    input [CHANS-1:0] lead;
    input [CHANS*BANK_W-1:0] bank;
    input atomic;
    reg [CHANS*CHANS-1:0] lead_chain;
    reg [CHANS*4-1:0] rank;
    reg [CHANS-1:0] chained;
    reg [SLOTS-1:0] used;
    reg [SLOTS*4-1:0] chan;
    reg [SLOTS*CHANS-1:0] chain;
    reg [4:0] at_least;
    reg pick;
    integer m;
    integer n;
    integer slot;
    begin
      // Channels each leader would chain
      for (m = 0; m < CHANS; m = m + 1) begin
        for (n = 0; n < CHANS; n = n + 1) begin
          lead_chain[m*CHANS+n] = lead[m] && free[n] &&
              (bank[n*BANK_W+:BANK_W] == bank[m*BANK_W+:BANK_W]);
        end
      end

      // Give the leader with j earlier leaders slot j. Each slot has at
      // most one leader, so the slot fields are ORed rather than muxed to
      // keep the counts off a priority chain.
      rank = lead_ranks(lead);
      used = {SLOTS{1'b0}};
      chan = {SLOTS * 4{1'b0}};
      chain = {SLOTS * CHANS{1'b0}};
      chained = {CHANS{1'b0}};
      for (m = 0; m < CHANS; m = m + 1) begin
        at_least = {rank[m*4+:4], 1'b1};
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          pick = lead[m] && at_least[slot] && !at_least[slot+1];
          used[slot] = used[slot] | pick;
          chan[slot*4+:4] = chan[slot*4+:4] | ({4{pick}} & m[3:0]);
          chain[slot*CHANS+:CHANS] = chain[slot*CHANS+:CHANS] |
              ({CHANS{pick}} & lead_chain[m*CHANS+:CHANS]);
        end
        if (!rank[m*4+3]) begin
          chained = chained | lead_chain[m*CHANS+:CHANS];
        end
      end
      pass_plan = {chain, chan, used, atomic ? chained : free};
    end
  endfunction

  // Find the channels of the first pass as an instruction arrives, which
  // leaves the arrival register the slot assignment alone
  reg  [  CHANS-1:0] arrival_free_reg;
  reg  [  CHANS-1:0] arrival_lead_reg;
  wire [2*CHANS-1:0] in_channels = pass_channels(in_bus[`CEU_LI_EXEC], in_conflict, in_same_bank);

  always @(posedge clk) begin
    if (in_accept) begin
      {arrival_lead_reg, arrival_free_reg} <= in_channels;
    end
  end

  // Plan the next pass a cycle ahead, from the arriving instruction or from
  // the channels this pass leaves. The bank merge, the write
  // enables and the atomic chains then start from registers, because the
  // planning alone fills most of the period.
  wire arrival_atomic = (arrival_op_reg == `CEU_MOP_ATOM);
  wire cur_atomic = (cur_op_reg == `CEU_MOP_ATOM);
  wire [PLAN_W-1:0] plan_first;
  wire [PLAN_W-1:0] plan_after;
  reg [CHANS-1:0] served_reg;
  reg [SLOTS-1:0] slot_used_reg;
  reg [SLOTS*4-1:0] slot_chan_reg;
  reg [SLOTS*CHANS-1:0] slot_chain_reg;
  reg [SLOTS*BANK_W-1:0] slot_bank;
  reg [SLOTS*ROW_W-1:0] slot_row;

  wire [2*CHANS-1:0] after_channels = pass_channels(
      cur_remaining_reg & ~served_reg, cur_conflict_reg, cur_same_bank_reg
  );

  assign plan_first = pass_plan(
      arrival_free_reg, arrival_lead_reg, arrival_bank_reg, arrival_atomic
  );
  assign plan_after = pass_plan(
      after_channels[0+:CHANS], after_channels[CHANS+:CHANS], cur_bank_reg, cur_atomic
  );

  // Look up each chain leader's word
  always @* begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      slot_bank[j*BANK_W+:BANK_W] = cur_bank_reg[slot_chan_reg[j*4+:4]*BANK_W+:BANK_W];
      slot_row[j*ROW_W+:ROW_W] = cur_row_reg[slot_chan_reg[j*4+:4]*ROW_W+:ROW_W];
    end
  end

  // Bank requests of the pass
  reg [BANKS-1:0] bank_used;
  reg [BANKS-1:0] bank_full;
  reg [BANKS*ROW_W-1:0] bank_row;
  reg [BANKS*WORD_W-1:0] bank_wdata;
  reg [BANKS*4-1:0] bank_mask;

  // Merge the served channels of each bank. They share one row, so the
  // rows are ORed, and a higher channel's byte overwrites a lower one's.
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank_req
      always @* begin
        bank_used[b] = 1'b0;
        bank_row[b*ROW_W+:ROW_W] = {ROW_W{1'b0}};
        bank_wdata[b*WORD_W+:WORD_W] = {WORD_W{1'b0}};
        bank_mask[b*4+:4] = 4'b0000;
        for (j = 0; j < CHANS; j = j + 1) begin
          if (served_reg[j] && (cur_bank_reg[j*BANK_W+:BANK_W] == b)) begin
            bank_used[b] = 1'b1;
            bank_row[b*ROW_W+:ROW_W] = bank_row[b*ROW_W+:ROW_W] | cur_row_reg[j*ROW_W+:ROW_W];
            bank_mask[b*4+:4] = bank_mask[b*4+:4] | cur_mask_reg[j*4+:4];
            if (cur_mask_reg[j*4+0]) bank_wdata[b*WORD_W+0+:8] = cur_data0_reg[j*WORD_W+0+:8];
            if (cur_mask_reg[j*4+1]) bank_wdata[b*WORD_W+8+:8] = cur_data0_reg[j*WORD_W+8+:8];
            if (cur_mask_reg[j*4+2]) bank_wdata[b*WORD_W+16+:8] = cur_data0_reg[j*WORD_W+16+:8];
            if (cur_mask_reg[j*4+3]) bank_wdata[b*WORD_W+24+:8] = cur_data0_reg[j*WORD_W+24+:8];
          end
          if (served_reg[j] && cur_b64_reg && ((cur_bank_reg[j*BANK_W+:BANK_W] | 5'd1) == b)) begin
            bank_used[b] = 1'b1;
            bank_row[b*ROW_W+:ROW_W] = bank_row[b*ROW_W+:ROW_W] | cur_row_reg[j*ROW_W+:ROW_W];
            bank_mask[b*4+:4] = 4'b1111;
            bank_wdata[b*WORD_W+:WORD_W] = cur_data1_reg[j*WORD_W+:WORD_W];
          end
        end
        bank_full[b] = !bank_used[b] || (bank_mask[b*4+:4] == 4'b1111);
      end
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------

  reg [1:0] hold_reg;
  wire atom_banks_free;
  reg [FIFO_PTR_W:0] fifo_count_reg;
  reg r_valid_reg;
  reg r_piece_reg;
  reg d_piece_reg;
  reg zero_active_reg;
  reg [CTXS-1:0] zero_pending_reg;

  // Register the draining contexts, so that the kill decision, which fans
  // out to the plan and every instruction stage register, starts from a
  // flop rather than from the port. A drain takes effect here one cycle
  // after the context state shows it.
  reg [CTXS-1:0] draining_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      draining_reg <= {CTXS{1'b0}};
    end else begin
      for (i = 0; i < CTXS; i = i + 1) begin
        draining_reg[i] <= (ctx_state[2*i+:2] == `CEU_CTX_DRAINING);
      end
    end
  end

  // Drop only a load of a draining context, and only before its first
  // access. Stores and atomics make every access.
  wire kill_now = !cur_started_reg && draining_reg[cur_ctx_reg] && (cur_op_reg == `CEU_MOP_LD);
  wire [FIFO_PTR_W:0]   in_flight = {{FIFO_PTR_W{1'b0}}, r_piece_reg} +
      {{FIFO_PTR_W{1'b0}}, d_piece_reg} + fifo_count_reg;
  wire credit = (in_flight < FIFO_DEPTH);
  wire banks_free = (hold_reg == 2'd0) && atom_banks_free;
  wire slot_free = banks_free && !zero_active_reg && !(|zero_pending_reg);
  wire issue = cur_valid_reg && slot_free && credit;
  wire rest_done = ((cur_remaining_reg & ~served_reg) == {CHANS{1'b0}});
  wire last_pass = kill_now || rest_done;
  assign cur_leaving = issue && last_pass;
  wire partial = !(&bank_full);
  wire [           2:0] pass_kind = kill_now ? KIND_KILL :
      (cur_op_reg == `CEU_MOP_LD) ? KIND_LOAD :
      ((cur_op_reg == `CEU_MOP_ATOM) && (served_reg != {CHANS{1'b0}})) ? KIND_ATOM :
      (partial && (cur_op_reg != `CEU_MOP_ATOM)) ? KIND_PARTIAL : KIND_STORE;
  // Place each channel's store bytes on its lanes before the instruction
  // stage, so that the bank merge starts from registers. The size decode
  // fanned out to every lane and took a third of the period there. An
  // atomic keeps its source words, which the merge never writes.
  reg [CHANS*4-1:0] arrival_mask;
  reg [VEC_W-1:0] arrival_lane;

  always @* begin
    for (i = 0; i < CHANS; i = i + 1) begin
      case (arrival_size_reg)
        `CEU_SIZE_U8, `CEU_SIZE_S8: begin
          arrival_mask[i*4+:4] = 4'b0001 << arrival_offset_reg[i*2+:2];
          arrival_lane[i*WORD_W+:WORD_W] = {4{arrival_data0_reg[i*WORD_W+:8]}};
        end
        `CEU_SIZE_U16, `CEU_SIZE_S16: begin
          arrival_mask[i*4+:4] = arrival_offset_reg[i*2+1] ? 4'b1100 : 4'b0011;
          arrival_lane[i*WORD_W+:WORD_W] = {2{arrival_data0_reg[i*WORD_W+:16]}};
        end
        default: begin
          arrival_mask[i*4+:4] = 4'b1111;
          arrival_lane[i*WORD_W+:WORD_W] = arrival_data0_reg[i*WORD_W+:WORD_W];
        end
      endcase
    end
  end

  // Load a new instruction, and retire channels as passes issue
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      cur_valid_reg <= 1'b0;
    end else if (arrival_move) begin
      cur_valid_reg <= 1'b1;
    end else if (cur_leaving) begin
      cur_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (arrival_move) begin
      cur_started_reg <= 1'b0;
      cur_itab_reg <= arrival_itab_reg;
      cur_ctx_reg <= arrival_ctx_reg;
      cur_op_reg <= arrival_op_reg;
      cur_size_reg <= arrival_size_reg;
      cur_func_reg <= arrival_func_reg;
      cur_remaining_reg <= arrival_exec_reg;
      cur_bank_reg <= arrival_bank_reg;
      cur_row_reg <= arrival_row_reg;
      cur_offset_reg <= arrival_offset_reg;
      cur_mask_reg <= arrival_mask;
      cur_b64_reg <= (arrival_size_reg == `CEU_SIZE_B64);
      cur_conflict_reg <= arrival_conflict_reg;
      cur_same_bank_reg <= arrival_same_bank_reg;
      cur_data0_reg <= arrival_atomic ? arrival_data0_reg : arrival_lane;
      cur_data1_reg <= arrival_data1_reg;
    end else if (issue) begin
      cur_started_reg   <= 1'b1;
      cur_remaining_reg <= cur_remaining_reg & ~served_reg;
    end
  end

  // Keep the late kill term off the enable. A last pass with no arrival
  // waiting loads the stale first plan, which is never read, because the
  // plan is read only while the instruction stage is valid.
  // The kill term picks last, between plans already chosen without it,
  // because it arrives late from the context state port.
  wire plan_load = (arrival_valid_reg && !cur_valid_reg) || issue;
  wire [PLAN_W-1:0] plan_next = (!cur_valid_reg || rest_done) ? plan_first : plan_after;

  always @(posedge clk) begin
    if (plan_load) begin
      {slot_chain_reg, slot_chan_reg, slot_used_reg, served_reg} <=
          kill_now ? plan_first : plan_next;
    end
  end

  // ---------------------------------------------------------------------
  // Zeroing
  // ---------------------------------------------------------------------

  reg [ CTX_W-1:0] zero_ctx_reg;
  reg [ZROW_W-1:0] zero_row_reg;
  reg [ZROW_W-1:0] zero_end_reg;
  reg [ CTX_W-1:0] zero_pick;
  reg              zero_any;

  // Take the lowest pending context once the banks are free
  always @* begin
    zero_any  = 1'b0;
    zero_pick = {CTX_W{1'b0}};
    for (i = CTXS - 1; i >= 0; i = i - 1) begin
      if (zero_pending_reg[i]) begin
        zero_any  = 1'b1;
        zero_pick = i[CTX_W-1:0];
      end
    end
  end

  wire [ZROW_W-1:0] pick_base = cfg_slm_base[zero_pick*17+7+:ZROW_W];
  wire [ZROW_W-1:0] pick_limit = cfg_slm_limit[zero_pick*17+7+:ZROW_W];
  wire zero_start = zero_any && !zero_active_reg && banks_free;
  wire zero_write = zero_active_reg && (zero_row_reg < zero_end_reg);
  wire zero_done = zero_active_reg && !zero_write;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      zero_pending_reg <= {CTXS{1'b0}};
      zero_active_reg  <= 1'b0;
    end else begin
      zero_pending_reg <= (zero_pending_reg & ~({CTXS{zero_done}} &
          ({{(CTXS - 1) {1'b0}}, 1'b1} << zero_ctx_reg))) | slm_zero_req;
      if (zero_start) begin
        zero_active_reg <= 1'b1;
      end else if (zero_done) begin
        zero_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (zero_start) begin
      zero_ctx_reg <= zero_pick;
      zero_row_reg <= pick_base;
      zero_end_reg <= pick_limit;
    end else if (zero_write) begin
      zero_row_reg <= zero_row_reg + 1'b1;
    end
  end

  assign slm_zero_busy = zero_pending_reg;

  // ---------------------------------------------------------------------
  // Bank request stage
  // ---------------------------------------------------------------------

  reg [             2:0] r_kind_reg;
  reg [       BANKS-1:0] r_en_reg;
  reg [       BANKS-1:0] r_we_reg;
  reg [ BANKS*ROW_W-1:0] r_row_reg;
  reg [BANKS*WORD_W-1:0] r_wdata_reg;
  reg [     BANKS*4-1:0] r_mask_reg;
  reg [      ITAB_W-1:0] r_itab_reg;
  reg [       CTX_W-1:0] r_ctx_reg;
  reg [       CHANS-1:0] r_served_reg;
  reg                    r_last_reg;
  reg [             2:0] r_size_reg;
  reg [CHANS*BANK_W-1:0] r_bank_reg;
  reg [     CHANS*2-1:0] r_offset_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      r_valid_reg <= 1'b0;
      r_piece_reg <= 1'b0;
      hold_reg <= 2'd0;
    end else begin
      r_valid_reg <= issue || zero_write;
      r_piece_reg <= issue && (pass_kind != KIND_ATOM);
      if (issue && (pass_kind == KIND_PARTIAL)) begin
        hold_reg <= HOLD_PARTIAL;
      end else if (hold_reg != 2'd0) begin
        hold_reg <= hold_reg - 2'd1;
      end
    end
  end

  // Latch the pass, or a zeroing row that writes every bank
  always @(posedge clk) begin
    if (zero_write) begin
      r_kind_reg <= KIND_ZERO;
      r_en_reg <= {BANKS{1'b1}};
      r_we_reg <= {BANKS{1'b1}};
      r_row_reg <= {BANKS{zero_row_reg[ROW_W-1:0]}};
      r_wdata_reg <= {BANKS * WORD_W{1'b0}};
      r_mask_reg <= {BANKS * 4{1'b1}};
    end else if (issue) begin
      r_kind_reg <= pass_kind;
      r_en_reg <= (pass_kind == KIND_KILL) ? {BANKS{1'b0}} : bank_used;
      r_we_reg <= (pass_kind == KIND_STORE) ? bank_used : {BANKS{1'b0}};
      r_row_reg <= bank_row;
      r_wdata_reg <= bank_wdata;
      r_mask_reg <= bank_mask;
      r_itab_reg <= cur_itab_reg;
      r_ctx_reg <= cur_ctx_reg;
      r_served_reg <= kill_now ? cur_remaining_reg : served_reg;
      r_last_reg <= last_pass;
      r_size_reg <= cur_size_reg;
      r_bank_reg <= cur_bank_reg;
      r_offset_reg <= cur_offset_reg;
    end
  end

  // ---------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------

  reg                     d_valid_reg;
  reg  [             2:0] d_kind_reg;
  wire                    atom_write;
  wire [       SLOTS-1:0] atom_used;
  wire [SLOTS*BANK_W-1:0] atom_bank;
  wire [ SLOTS*ROW_W-1:0] atom_row;
  wire [SLOTS*WORD_W-1:0] atom_value;
  wire [BANKS*WORD_W-1:0] rdata;
  wire                    d_partial = d_valid_reg && (d_kind_reg == KIND_PARTIAL);

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      reg              ram_en;
      reg              ram_we;
      reg [ ROW_W-1:0] ram_addr;
      reg [WORD_W-1:0] ram_wdata;

      // Atomic write-backs win, then merged partial stores, then the request
      // stage. The pass control keeps them in separate cycles.
      always @* begin
        ram_en = r_valid_reg && r_en_reg[b];
        ram_we = r_valid_reg && r_we_reg[b];
        ram_addr = r_row_reg[b*ROW_W+:ROW_W];
        ram_wdata = r_wdata_reg[b*WORD_W+:WORD_W];
        if (d_partial && r_en_reg[b]) begin
          ram_en = 1'b1;
          ram_we = 1'b1;
          for (j = 0; j < 4; j = j + 1) begin
            if (!r_mask_reg[b*4+j]) begin
              ram_wdata[j*8+:8] = rdata[b*WORD_W+j*8+:8];
            end
          end
        end
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (atom_write && atom_used[j] && (atom_bank[j*BANK_W+:BANK_W] == b)) begin
            ram_en = 1'b1;
            ram_we = 1'b1;
            ram_addr = atom_row[j*ROW_W+:ROW_W];
            ram_wdata = atom_value[j*WORD_W+:WORD_W];
          end
        end
      end

      ceu_ram_sp #(
          .DEPTH  (512),
          .WIDTH  (WORD_W),
          .SLICE_W(WORD_W),
          .ADDR_W (ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(rdata[b*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Data stage
  // ---------------------------------------------------------------------

  reg [      ITAB_W-1:0] d_itab_reg;
  reg [       CTX_W-1:0] d_ctx_reg;
  reg [       CHANS-1:0] d_served_reg;
  reg                    d_last_reg;
  reg [             2:0] d_size_reg;
  reg [CHANS*BANK_W-1:0] d_bank_reg;
  reg [     CHANS*2-1:0] d_offset_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      d_valid_reg <= 1'b0;
      d_piece_reg <= 1'b0;
    end else begin
      d_valid_reg <= r_valid_reg;
      d_piece_reg <= r_piece_reg;
    end
  end

  always @(posedge clk) begin
    if (r_valid_reg) begin
      d_kind_reg <= r_kind_reg;
      d_itab_reg <= r_itab_reg;
      d_ctx_reg <= r_ctx_reg;
      d_served_reg <= r_served_reg;
      d_last_reg <= r_last_reg;
      d_size_reg <= r_size_reg;
      d_bank_reg <= r_bank_reg;
      d_offset_reg <= r_offset_reg;
    end
  end

  // Extract and extend each channel's value
  reg [VEC_W-1:0] value_lo;
  reg [VEC_W-1:0] value_hi;
  reg [WORD_W-1:0] word;
  reg [15:0] half_word;
  reg [7:0] byte_value;
  reg [BANK_W-1:0] chan_bank;

  always @* begin
    for (i = 0; i < CHANS; i = i + 1) begin
      chan_bank = d_bank_reg[i*BANK_W+:BANK_W];
      word = rdata[chan_bank*WORD_W+:WORD_W];
      half_word = d_offset_reg[i*2+1] ? word[31:16] : word[15:0];
      byte_value = d_offset_reg[i*2] ? half_word[15:8] : half_word[7:0];
      case (d_size_reg)
        `CEU_SIZE_U8:  value_lo[i*WORD_W+:WORD_W] = {24'd0, byte_value};
        `CEU_SIZE_S8:  value_lo[i*WORD_W+:WORD_W] = {{24{byte_value[7]}}, byte_value};
        `CEU_SIZE_U16: value_lo[i*WORD_W+:WORD_W] = {16'd0, half_word};
        `CEU_SIZE_S16: value_lo[i*WORD_W+:WORD_W] = {{16{half_word[15]}}, half_word};
        default:       value_lo[i*WORD_W+:WORD_W] = word;
      endcase
      value_hi[i*WORD_W+:WORD_W] = (d_size_reg == `CEU_SIZE_B64) ?
          rdata[{chan_bank[BANK_W-1:1], 1'b1}*WORD_W+:WORD_W] : {WORD_W{1'b0}};
      if (d_kind_reg != KIND_LOAD) begin
        value_lo[i*WORD_W+:WORD_W] = {WORD_W{1'b0}};
        value_hi[i*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------
  // Atomic chains
  // ---------------------------------------------------------------------

  wire              atom_push;
  wire [ CHANS-1:0] atom_mask;
  wire [ VEC_W-1:0] atom_data;
  wire [ITAB_W-1:0] atom_itab;
  wire [ CTX_W-1:0] atom_ctx;
  wire              atom_last;

  ceu_lsu_slm_atom u_atom (
      .clk        (clk),
      .rst_n      (rst_n_reg),
      .start      (issue && (pass_kind == KIND_ATOM)),
      .start_used (slot_used_reg),
      .start_bank (slot_bank),
      .start_row  (slot_row),
      .start_chain(slot_chain_reg),
      .start_func (cur_func_reg),
      .start_src1 (cur_data0_reg),
      .start_src2 (cur_data1_reg),
      .start_itab (cur_itab_reg),
      .start_ctx  (cur_ctx_reg),
      .start_last (last_pass),
      .rdata      (rdata),
      .queue_room (fifo_count_reg < FIFO_DEPTH),
      .banks_free (atom_banks_free),
      .write_valid(atom_write),
      .slot_used  (atom_used),
      .slot_bank  (atom_bank),
      .slot_row   (atom_row),
      .slot_value (atom_value),
      .piece_push (atom_push),
      .piece_mask (atom_mask),
      .piece_data (atom_data),
      .piece_itab (atom_itab),
      .piece_ctx  (atom_ctx),
      .piece_last (atom_last)
  );

  // ---------------------------------------------------------------------
  // Piece queue
  // ---------------------------------------------------------------------

  // High words sit in an array of their own so that neither array passes
  // the 4,096-bit size up to which synthesis keeps an array in flops
  reg  [    FIFO_W-1:0] fifo_reg                              [0:FIFO_DEPTH-1];
  reg  [     VEC_W-1:0] fifo_hi_reg                           [0:FIFO_DEPTH-1];
  reg  [FIFO_PTR_W-1:0] fifo_head_reg;
  reg  [FIFO_PTR_W-1:0] fifo_tail_reg;
  wire                  fifo_push = d_piece_reg || atom_push;
  wire                  fifo_pop = piece_valid && piece_ready;
  wire                  d_kill = (d_kind_reg == KIND_KILL);
  wire [    FIFO_W-1:0] head = fifo_reg[fifo_head_reg];

  always @(posedge clk) begin
    if (fifo_push) begin
      if (atom_push) begin
        fifo_reg[fifo_tail_reg] <= {atom_data, atom_last, 1'b0, atom_mask, atom_ctx, atom_itab};
      end else begin
        fifo_reg[fifo_tail_reg] <= {
          value_lo, d_last_reg, d_kill, d_served_reg, d_ctx_reg, d_itab_reg
        };
      end
      fifo_hi_reg[fifo_tail_reg] <= atom_push ? {VEC_W{1'b0}} : value_hi;
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      fifo_head_reg  <= {FIFO_PTR_W{1'b0}};
      fifo_tail_reg  <= {FIFO_PTR_W{1'b0}};
      fifo_count_reg <= {(FIFO_PTR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_tail_reg <= fifo_tail_reg + 1'b1;
      end
      if (fifo_pop) begin
        fifo_head_reg <= fifo_head_reg + 1'b1;
      end
      fifo_count_reg <= fifo_count_reg + {{FIFO_PTR_W{1'b0}}, fifo_push} -
          {{FIFO_PTR_W{1'b0}}, fifo_pop};
    end
  end

  wire [ITAB_W-1:0] head_itab = head[ITAB_W-1:0];
  wire [ CTX_W-1:0] head_ctx = head[ITAB_W+:CTX_W];
  wire [ CHANS-1:0] head_mask = head[ITAB_W+CTX_W+:CHANS];
  wire              head_err = head[ITAB_W+CTX_W+CHANS];
  wire              head_last = head[ITAB_W+CTX_W+CHANS+1];
  wire [ VEC_W-1:0] head_lo = head[ITAB_W+CTX_W+CHANS+2+:VEC_W];
  wire [ VEC_W-1:0] head_hi = fifo_hi_reg[fifo_head_reg];

  assign piece_valid = (fifo_count_reg != 0);

  reg [`CEU_LP_W-1:0] piece;

  always @* begin
    piece = {`CEU_LP_W{1'b0}};
    piece[`CEU_LP_ITAB] = head_itab;
    piece[`CEU_LP_MASK] = head_mask;
    piece[`CEU_LP_ERR] = head_err;
    piece[`CEU_LP_CODE] = head_err ? `CEU_FAULT_KILL : `CEU_FAULT_NONE;
    piece[`CEU_LP_DATA_LO] = head_lo;
    piece[`CEU_LP_DATA_HI] = head_hi;
  end

  assign piece_bus = piece;

  // ---------------------------------------------------------------------
  // Instructions per context
  // ---------------------------------------------------------------------

  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_busy
      reg  [BUSY_W-1:0] count_reg;
      wire              up = in_accept && (in_bus[`CEU_LI_CTX] == c);
      wire              down = fifo_pop && head_last && (head_ctx == c);

      always @(posedge clk) begin
        if (!rst_n_reg) begin
          count_reg <= {BUSY_W{1'b0}};
        end else begin
          count_reg <= count_reg + {{(BUSY_W - 1) {1'b0}}, up} - {{(BUSY_W - 1) {1'b0}}, down};
        end
      end

      assign ctx_busy[c] = (count_reg != 0);
    end
  endgenerate

endmodule
