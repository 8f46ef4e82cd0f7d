// SLM atomic chains

`include "ceu_defs.vh"

module ceu_lsu_slm_atom (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  start,
    input  wire [                           3:0] start_used,
    input  wire [                          19:0] start_bank,
    input  wire [                          35:0] start_row,
    input  wire [           4*`CEU_CHANNELS-1:0] start_chain,
    input  wire [                           3:0] start_func,
    input  wire [                `CEU_VEC_W-1:0] start_src1,
    input  wire [                `CEU_VEC_W-1:0] start_src2,
    input  wire [               `CEU_ITAB_W-1:0] start_itab,
    input  wire [                `CEU_CTX_W-1:0] start_ctx,
    input  wire                                  start_last,
    input  wire [`CEU_SLM_BANKS*`CEU_DATA_W-1:0] rdata,
    input  wire                                  queue_room,
    output wire                                  banks_free,
    output wire                                  write_valid,
    output wire [                           3:0] slot_used,
    output wire [                          19:0] slot_bank,
    output wire [                          35:0] slot_row,
    output wire [                         127:0] slot_value,
    output wire                                  piece_push,
    output reg  [             `CEU_CHANNELS-1:0] piece_mask,
    output reg  [                `CEU_VEC_W-1:0] piece_data,
    output wire [               `CEU_ITAB_W-1:0] piece_itab,
    output wire [                `CEU_CTX_W-1:0] piece_ctx,
    output wire                                  piece_last
);

  localparam CHANS = `CEU_CHANNELS;
  localparam SLOTS = 4;
  localparam BANK_W = 5;
  localparam ROW_W = 9;
  localparam WORD_W = `CEU_DATA_W;
  localparam VEC_W = `CEU_VEC_W;

  // Phases after the pass is picked
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_READ = 3'd1;
  localparam [2:0] PHASE_LATCH = 3'd2;
  localparam [2:0] PHASE_APPLY = 3'd3;
  localparam [2:0] PHASE_WRITE = 3'd4;

  reg     [             2:0] phase_reg;
  reg     [       SLOTS-1:0] used_reg;
  reg     [SLOTS*BANK_W-1:0] bank_reg;
  reg     [ SLOTS*ROW_W-1:0] row_reg;
  reg     [ SLOTS*CHANS-1:0] chain_reg;
  reg     [SLOTS*WORD_W-1:0] value_reg;
  reg     [SLOTS*WORD_W-1:0] next_src1_reg;
  reg     [SLOTS*WORD_W-1:0] next_src2_reg;
  reg     [             3:0] func_reg;
  reg     [       VEC_W-1:0] src1_reg;
  reg     [       VEC_W-1:0] src2_reg;
  reg     [ `CEU_ITAB_W-1:0] itab_reg;
  reg     [  `CEU_CTX_W-1:0] ctx_reg;
  reg                        last_reg;
  reg     [             1:0] wait_reg;

  wire    [SLOTS*WORD_W-1:0] alu_new;
  reg     [ SLOTS*CHANS-1:0] current;
  reg     [ SLOTS*CHANS-1:0] rest;
  reg     [ SLOTS*CHANS-1:0] following;
  reg     [SLOTS*WORD_W-1:0] current_src1;
  reg     [SLOTS*WORD_W-1:0] current_src2;
  reg     [SLOTS*WORD_W-1:0] following_src1;
  reg     [SLOTS*WORD_W-1:0] following_src2;

  wire                       float_add = (func_reg == `CEU_ATOM_FADD);
  wire                       result_ready = !float_add || (wait_reg == 2'd2);
  wire                       apply = (phase_reg == PHASE_APPLY) && result_ready && queue_room;
  wire                       chains_done = (rest == {SLOTS * CHANS{1'b0}});
  wire                       pass_free = (phase_reg == PHASE_IDLE) || (phase_reg == PHASE_WRITE);

  integer                    s;
  integer                    c;

  // Lowest waiting channel of each chain, and the one after it
  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      current[s*CHANS+:CHANS] = chain_reg[s*CHANS+:CHANS] & (~chain_reg[s*CHANS+:CHANS] + 1'b1);
      rest[s*CHANS+:CHANS] = chain_reg[s*CHANS+:CHANS] & ~current[s*CHANS+:CHANS];
      following[s*CHANS+:CHANS] = rest[s*CHANS+:CHANS] & (~rest[s*CHANS+:CHANS] + 1'b1);
      current_src1[s*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      current_src2[s*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      following_src1[s*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      following_src2[s*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      for (c = 0; c < CHANS; c = c + 1) begin
        if (current[s*CHANS+c]) begin
          current_src1[s*WORD_W+:WORD_W] = src1_reg[c*WORD_W+:WORD_W];
          current_src2[s*WORD_W+:WORD_W] = src2_reg[c*WORD_W+:WORD_W];
        end
        if (following[s*CHANS+c]) begin
          following_src1[s*WORD_W+:WORD_W] = src1_reg[c*WORD_W+:WORD_W];
          following_src2[s*WORD_W+:WORD_W] = src2_reg[c*WORD_W+:WORD_W];
        end
      end
    end
  end

  // Step through the phases. An apply waits for room in the piece queue,
  // and for an FP32 add also two cycles for the ALU result, because the
  // next channel on a word takes that result as its old value.
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_IDLE;
      wait_reg  <= 2'd0;
    end else begin
      if ((phase_reg != PHASE_APPLY) || apply) begin
        wait_reg <= 2'd0;
      end else if (!result_ready) begin
        wait_reg <= wait_reg + 2'd1;
      end

      case (phase_reg)
        PHASE_READ: phase_reg <= PHASE_LATCH;
        PHASE_LATCH: phase_reg <= PHASE_APPLY;
        PHASE_APPLY: phase_reg <= (apply && chains_done) ? PHASE_WRITE : PHASE_APPLY;
        default: phase_reg <= start ? PHASE_READ : PHASE_IDLE;
      endcase
    end
  end

  // Take the pass. The registers follow the inputs in every cycle in which
  // a pass can start, so that the late start term drives no enable.
  always @(posedge clk) begin
    if (pass_free) begin
      used_reg  <= start_used;
      bank_reg  <= start_bank;
      row_reg   <= start_row;
      chain_reg <= start_chain;
      func_reg  <= start_func;
      src1_reg  <= start_src1;
      src2_reg  <= start_src2;
      itab_reg  <= start_itab;
      ctx_reg   <= start_ctx;
      last_reg  <= start_last;
    end else if (apply) begin
      chain_reg <= rest;
    end
  end

  // Pick the first sources of each chain in the read phase, from registers,
  // because the chains and the start arrive late from the bank check. No
  // pass starts in the read or apply phase.
  always @(posedge clk) begin
    if (phase_reg == PHASE_READ) begin
      next_src1_reg <= current_src1;
      next_src2_reg <= current_src2;
    end else if (apply) begin
      next_src1_reg <= following_src1;
      next_src2_reg <= following_src2;
    end
  end

  // Read each word once, then feed each result to the next channel. A
  // chain that has ended keeps its value for the write-back.
  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (phase_reg == PHASE_LATCH) begin
        value_reg[s*WORD_W+:WORD_W] <= rdata[bank_reg[s*BANK_W+:BANK_W]*WORD_W+:WORD_W];
      end else if (apply && (chain_reg[s*CHANS+:CHANS] != {CHANS{1'b0}})) begin
        value_reg[s*WORD_W+:WORD_W] <= alu_new[s*WORD_W+:WORD_W];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_alu
      ceu_lsu_atom_alu u_alu (
          .clk      (clk),
          .func     (func_reg),
          .old_value(value_reg[g*WORD_W+:WORD_W]),
          .src1     (next_src1_reg[g*WORD_W+:WORD_W]),
          .src2     (next_src2_reg[g*WORD_W+:WORD_W]),
          .new_value(alu_new[g*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Return each applied channel's old value
  always @* begin
    piece_mask = {CHANS{1'b0}};
    piece_data = {VEC_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      piece_mask = piece_mask | current[s*CHANS+:CHANS];
      for (c = 0; c < CHANS; c = c + 1) begin
        if (current[s*CHANS+c]) begin
          piece_data[c*WORD_W+:WORD_W] = value_reg[s*WORD_W+:WORD_W];
        end
      end
    end
  end

  assign piece_push = apply;
  assign piece_itab = itab_reg;
  assign piece_ctx = ctx_reg;
  assign piece_last = last_reg && chains_done;

  assign banks_free = pass_free;
  assign write_valid = (phase_reg == PHASE_WRITE);
  assign slot_used = used_reg;
  assign slot_bank = bank_reg;
  assign slot_row = row_reg;
  assign slot_value = value_reg;

endmodule
