// Operand collector unit

`include "ceu_defs.vh"

module ceu_opcoll_unit #(
    parameter PAIRS = 1,
    parameter QUADS = 0
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             alloc,
    input  wire [           `CEU_ISS_W-1:0] alloc_word,
    input  wire                             sched_load,
    input  wire [      `CEU_CHANNELS*2-1:0] sched_swz_sel,
    input  wire [      `CEU_CHANNELS*2-1:0] sched_quad_sel,
    input  wire [        `CEU_CHANNELS-1:0] sched_lane_en,
    input  wire [      `CEU_CHANNELS*4-1:0] sched_chan,
    input  wire [                      4:0] sched_feed_cycles,
    input  wire                             release_unit,
    output wire                             valid,
    output wire [           `CEU_ISS_W-1:0] word,
    output wire [      `CEU_CHANNELS*2-1:0] quad_sel,
    output wire [        `CEU_CHANNELS-1:0] lane_en,
    output wire [      `CEU_CHANNELS*4-1:0] chan,
    output wire [                      4:0] feed_cycles,
    output reg  [           `CEU_BANKS-1:0] rd_req,
    output reg  [`CEU_BANKS*`CEU_ROW_W-1:0] rd_row,
    input  wire [           `CEU_BANKS-1:0] rd_grant,
    input  wire [`CEU_BANKS*`CEU_VEC_W-1:0] land_data,
    output wire                             collected,
    output wire                             latched,
    output wire                             sd_pending,
    input  wire                             sd_ack,
    output wire [         3*`CEU_VEC_W-1:0] src_lo,
    output wire [         3*`CEU_VEC_W-1:0] src_hi
);

  localparam VEC_W = `CEU_VEC_W;
  localparam ROW_W = `CEU_ROW_W;
  localparam BANKS = `CEU_BANKS;
  localparam CHANNELS = `CEU_CHANNELS;
  localparam WORD = `CEU_DATA_W;
  localparam SOURCES = 3;
  localparam READS = 2 * SOURCES;
  localparam READ_W = 3;

  // Instruction, schedule and read state
  reg                        valid_reg;
  reg     [  `CEU_ISS_W-1:0] word_reg;
  reg     [  CHANNELS*2-1:0] quad_sel_reg;
  reg     [    CHANNELS-1:0] lane_en_reg;
  reg     [  CHANNELS*4-1:0] chan_reg;
  reg     [             4:0] feed_cycles_reg;
  reg     [       READS-1:0] need_reg;
  reg     [       READS-1:0] access_reg;
  reg     [       READS-1:0] land_reg;
  reg                        sd_sent_reg;
  reg     [       VEC_W-1:0] latch_reg                                           [0:READS-1];

  // Only some fields of the issued word matter to the unit
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ `CEU_INFO_W-1:0] alloc_info = alloc_word[`CEU_ISS_INFO];
  wire    [`CEU_INSTR_W-1:0] alloc_instr = alloc_word[`CEU_ISS_INSTR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       alloc_imm = alloc_instr[`CEU_I_IMMEN];

  // Reads wanted by a new instruction
  wire    [     SOURCES-1:0] alloc_src_read = alloc_info[`CEU_INFO_SRC_RD];
  wire    [     SOURCES-1:0] alloc_src_pair = alloc_info[`CEU_INFO_SRC_PAIR];
  reg     [       READS-1:0] alloc_need;
  integer                    source;
  always @* begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      alloc_need[2*source]   = alloc_src_read[source];
      alloc_need[2*source+1] = (PAIRS != 0) && alloc_src_read[source] && alloc_src_pair[source];
    end
    if (alloc_imm) begin
      alloc_need[3:2] = 2'b00;
    end

    // A quad source reads its upper pair through the src1 latches
    if ((QUADS != 0) && alloc_info[`CEU_INFO_QUAD] && alloc_src_pair[0]) begin
      alloc_need[3:2] = 2'b11;
    end
  end

  // Physical address of each read
  reg [`CEU_PHYS_W-1:0] read_phys[0:READS-1];
  always @* begin
    read_phys[0] = word_reg[`CEU_ISS_SRC0_PA];
    read_phys[1] = word_reg[`CEU_ISS_SRC0_PB];
    read_phys[2] = word_reg[`CEU_ISS_SRC1_PA];
    read_phys[3] = word_reg[`CEU_ISS_SRC1_PB];
    read_phys[4] = word_reg[`CEU_ISS_SRC2_PA];
    read_phys[5] = word_reg[`CEU_ISS_SRC2_PB];
  end

  // Offer the first wanted read of every bank
  reg [READ_W-1:0] pick[0:BANKS-1];
  reg [READS-1:0] granted;
  integer bank;
  integer read;
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      rd_req[bank] = 1'b0;
      pick[bank]   = {READ_W{1'b0}};
      for (read = READS - 1; read >= 0; read = read - 1) begin
        if (need_reg[read] && (read_phys[read][ROW_W+:2] == bank[1:0])) begin
          rd_req[bank] = 1'b1;
          pick[bank]   = read[READ_W-1:0];
        end
      end
      rd_row[ROW_W*bank+:ROW_W] = read_phys[pick[bank]][ROW_W-1:0];
    end
  end

  // Mark the reads granted this cycle
  integer grant_bank;
  always @* begin
    granted = {READS{1'b0}};
    for (grant_bank = 0; grant_bank < BANKS; grant_bank = grant_bank + 1) begin
      if (rd_req[grant_bank] && rd_grant[grant_bank]) begin
        granted[pick[grant_bank]] = 1'b1;
      end
    end
  end

  // Constant source vectors, already in swizzled lane order. The schedule of
  // an instruction arrives a cycle after it, so the S2R vector is built from
  // the held word then.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INSTR_W-1:0] instr = word_reg[`CEU_ISS_INSTR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire s2r = (instr[`CEU_I_OP] == `CEU_OP_S2R);
  reg [VEC_W-1:0] imm_vector;
  reg [VEC_W-1:0] s2r_vector;
  integer channel;
  always @* begin
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      imm_vector[WORD*channel+:WORD] = alloc_instr[`CEU_I_IMM];
      case (instr[`CEU_I_FUNC])
        `CEU_S2R_SLOT:
        s2r_vector[WORD*channel+:WORD] = {{(WORD - `CEU_SLOT_W) {1'b0}}, word_reg[`CEU_ISS_SLOT]};
        `CEU_S2R_CONTEXT:
        s2r_vector[WORD*channel+:WORD] = {{(WORD - `CEU_CTX_W) {1'b0}}, word_reg[`CEU_ISS_CTX]};
        default:
        s2r_vector[WORD*channel+:WORD] = {
          {(WORD - 4) {1'b0}}, channel[3:2], sched_swz_sel[2*channel+:2]
        };
      endcase
    end
  end

  // Count the unit collected while its last read lands, because the feed reads
  // the latch a cycle later
  assign collected  = valid_reg & ~|need_reg & ~|access_reg;
  assign latched    = collected & ~|land_reg;

  // Report the sources done once every read is promised. The register file
  // makes a promised read before any write accepted from the promise on, so
  // a younger instruction of the warp can no longer overwrite a source.
  assign sd_pending = valid_reg & ~|need_reg & ~sd_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= 1'b0;
      need_reg    <= {READS{1'b0}};
      access_reg  <= {READS{1'b0}};
      land_reg    <= {READS{1'b0}};
      sd_sent_reg <= 1'b0;
    end else begin
      if (alloc) begin
        valid_reg   <= 1'b1;
        need_reg    <= alloc_need;
        sd_sent_reg <= 1'b0;
      end else begin
        if (release_unit) begin
          valid_reg <= 1'b0;
        end
        need_reg <= need_reg & ~granted;
        if (sd_ack) begin
          sd_sent_reg <= 1'b1;
        end
      end
      access_reg <= granted;
      land_reg   <= access_reg;
    end
  end

  // Hold the instruction
  always @(posedge clk) begin
    if (alloc) begin
      word_reg <= alloc_word;
    end
  end

  // Hold its schedule, one cycle later
  always @(posedge clk) begin
    if (sched_load) begin
      quad_sel_reg    <= sched_quad_sel;
      lane_en_reg     <= sched_lane_en;
      chan_reg        <= sched_chan;
      feed_cycles_reg <= sched_feed_cycles;
    end
  end

  assign valid = valid_reg;
  assign word = word_reg;
  assign quad_sel = quad_sel_reg;
  assign lane_en = lane_en_reg;
  assign chan = chan_reg;
  assign feed_cycles = feed_cycles_reg;

  // Operand latches
  integer latch;
  always @(posedge clk) begin
    for (latch = 0; latch < READS; latch = latch + 1) begin
      if (land_reg[latch] && ((PAIRS != 0) || (latch[0] == 1'b0))) begin
        latch_reg[latch] <= land_data[VEC_W*read_phys[latch][ROW_W+:2]+:VEC_W];
      end
    end
    if (alloc && alloc_imm) begin
      latch_reg[2] <= imm_vector;
    end
    if (sched_load && s2r) begin
      latch_reg[0] <= s2r_vector;
    end
  end

  genvar g_source;
  generate
    for (g_source = 0; g_source < SOURCES; g_source = g_source + 1) begin : g_out
      assign src_lo[VEC_W*g_source+:VEC_W] = latch_reg[2*g_source];
      if (PAIRS != 0) begin : g_pair
        assign src_hi[VEC_W*g_source+:VEC_W] = latch_reg[2*g_source+1];
      end else begin : g_single
        assign src_hi[VEC_W*g_source+:VEC_W] = {VEC_W{1'b0}};
      end
    end
  endgenerate

endmodule
