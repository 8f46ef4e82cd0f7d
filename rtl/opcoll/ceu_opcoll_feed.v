// Collector feed of one pipe

`include "ceu_defs.vh"

module ceu_opcoll_feed #(
    parameter UNITS = `CEU_ALU_COLLECTORS
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [                UNITS-1:0] unit_ready,
    input  wire [          UNITS*UNITS-1:0] unit_older,
    input  wire [     UNITS*`CEU_ISS_W-1:0] unit_word,
    input  wire [UNITS*`CEU_CHANNELS*2-1:0] unit_quad_sel,
    input  wire [                UNITS-1:0] unit_sched_load,
    input  wire [                      7:0] sched_first_sel,
    input  wire [  UNITS*`CEU_CHANNELS-1:0] unit_lane_en,
    input  wire [UNITS*`CEU_CHANNELS*4-1:0] unit_chan,
    input  wire [              UNITS*5-1:0] unit_feed_cycles,
    input  wire [   UNITS*3*`CEU_VEC_W-1:0] unit_src_lo,
    input  wire [   UNITS*3*`CEU_VEC_W-1:0] unit_src_hi,
    output wire [                UNITS-1:0] unit_release,
    input  wire [        `CEU_WQ_DEPTH-1:0] buf_free,
    output wire                             alloc_valid,
    output wire [        `CEU_WQ_ID_W-1:0] alloc_buf,
    output wire [           `CEU_ISS_W-1:0] alloc_bus,
    output wire                             feed_valid,
    input  wire                             feed_ready,
    output wire [           `CEU_POP_W-1:0] feed_op,
    output wire [                      3:0] feed_lane_en,
    output wire [          `CEU_QUAD_W-1:0] feed_a,
    output wire [          `CEU_QUAD_W-1:0] feed_b,
    output wire [          `CEU_QUAD_W-1:0] feed_c,
    output reg  [                      3:0] feed_pred,
    output wire [          `CEU_PTAG_W-1:0] feed_tag
);

  localparam VEC_W = `CEU_VEC_W;
  localparam QUAD_W = `CEU_QUAD_W;
  localparam WORD = `CEU_DATA_W;
  localparam CHANNELS = `CEU_CHANNELS;
  localparam UNIT_W = (UNITS > 1) ? $clog2(UNITS) : 1;
  localparam SOURCES = 3;

  // Feed state
  reg                  busy_reg;
  reg     [UNIT_W-1:0] unit_reg;
  reg     [       3:0] step_reg;
  reg     [`CEU_WQ_ID_W-1:0] buf_reg;
  reg     [       7:0] sel_reg;
  reg     [ UNITS-1:0] unit_hot_reg;
  reg                  narrow_reg;

  // Pick the oldest collected unit other than the one feeding
  reg     [ UNITS-1:0] candidate;
  reg     [ UNITS-1:0] oldest;
  reg     [UNIT_W-1:0] oldest_index;
  integer              unit;
  always @* begin
    candidate = unit_ready;
    if (busy_reg) begin
      candidate[unit_reg] = 1'b0;
    end
    oldest_index = {UNIT_W{1'b0}};
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      oldest[unit] = candidate[unit] & ~|(candidate & unit_older[UNITS*unit+:UNITS]);
      if (oldest[unit]) begin
        oldest_index = unit[UNIT_W-1:0];
      end
    end
  end

  // Current instruction, of which the feed needs only some fields
  wire    [   `CEU_ISS_W-1:0] word = unit_word[`CEU_ISS_W*unit_reg+:`CEU_ISS_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ `CEU_INSTR_W-1:0] instr = word[`CEU_ISS_INSTR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [     CHANNELS-1:0] psel = word[`CEU_ISS_PSEL];
  wire    [              4:0] feed_cycles = unit_feed_cycles[5*unit_reg+:5];
  wire    [   CHANNELS*2-1:0] quad_sel = unit_quad_sel[CHANNELS*2*unit_reg+:CHANNELS*2];
  wire    [     CHANNELS-1:0] lane_en = unit_lane_en[CHANNELS*unit_reg+:CHANNELS];
  wire    [   CHANNELS*4-1:0] chan = unit_chan[CHANNELS*4*unit_reg+:CHANNELS*4];
  wire                        narrow = narrow_reg;
  wire    [              1:0] cycle = narrow ? step_reg[3:2] : step_reg[1:0];
  wire    [              1:0] sub_lane = step_reg[1:0];
  wire                        last = ({1'b0, step_reg} + 5'd1) == feed_cycles;
  wire                        first = (step_reg == 4'd0);

  // Width and first quad selects of the unit to be fed next. A unit can be
  // picked in the cycle its schedule is loaded, so its selects are then taken
  // from the schedule itself.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   `CEU_ISS_W-1:0] oldest_word = unit_word[`CEU_ISS_W*oldest_index+:`CEU_ISS_W];
  wire    [  `CEU_INFO_W-1:0] oldest_info = oldest_word[`CEU_ISS_INFO];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        oldest_narrow =
      oldest_info[`CEU_INFO_ONE_LANE] | oldest_info[`CEU_INFO_QUARTER];
  wire    [              7:0] oldest_sel = unit_sched_load[oldest_index] ? sched_first_sel :
      unit_quad_sel[CHANNELS*2*oldest_index+:8];

  // Quad selects of the next step of the current unit
  wire    [              3:0] next_step = step_reg + 4'd1;
  wire    [              1:0] next_cycle = narrow ? next_step[3:2] : next_step[1:0];
  wire    [              7:0] next_sel = quad_sel[8*next_cycle+:8];

  // Result buffers seen free a cycle ago, less the one taken since, so that
  // no output depends on the writeback's free flags in the same cycle
  reg     [`CEU_WQ_DEPTH-1:0] free_reg;
  reg                         allocated_reg;

  // Take the lowest free result buffer on the first cycle
  reg     [ `CEU_WQ_ID_W-1:0] free_index;
  integer                     entry;
  always @* begin
    free_index = {`CEU_WQ_ID_W{1'b0}};
    for (entry = `CEU_WQ_DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (free_reg[entry]) begin
        free_index = entry[`CEU_WQ_ID_W-1:0];
      end
    end
  end

  // Allocate the buffer when the first cycle is offered, whether or not the
  // pipe takes it then
  assign alloc_valid = busy_reg & first & ~allocated_reg & (|free_reg);
  assign feed_valid  = busy_reg & (~first | allocated_reg | (|free_reg));
  wire fire = feed_valid & feed_ready;
  wire done = fire & last;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      unit_reg      <= {UNIT_W{1'b0}};
      step_reg      <= 4'd0;
      buf_reg       <= {`CEU_WQ_ID_W{1'b0}};
      allocated_reg <= 1'b0;
      free_reg      <= {`CEU_WQ_DEPTH{1'b0}};
      sel_reg       <= 8'd0;
      narrow_reg    <= 1'b0;
      unit_hot_reg  <= {UNITS{1'b0}};
    end else begin
      if (!busy_reg || done) begin
        busy_reg      <= |candidate;
        unit_reg      <= oldest_index;
        step_reg      <= 4'd0;
        allocated_reg <= 1'b0;
        sel_reg       <= oldest_sel;
        narrow_reg    <= oldest_narrow;
        unit_hot_reg  <= {{(UNITS - 1) {1'b0}}, 1'b1} << oldest_index;
      end else begin
        if (fire) begin
          step_reg <= next_step;
          sel_reg  <= next_sel;
        end
        if (alloc_valid) begin
          allocated_reg <= 1'b1;
        end
      end
      if (alloc_valid) begin
        buf_reg <= free_index;
      end
      free_reg <= buf_free & ~({{(`CEU_WQ_DEPTH - 1) {1'b0}}, alloc_valid} << free_index);
    end
  end

  genvar g_unit;
  generate
    for (g_unit = 0; g_unit < UNITS; g_unit = g_unit + 1) begin : g_release
      assign unit_release[g_unit] = done && (unit_reg == g_unit);
    end
  endgenerate

  // Result buffer word
  assign alloc_buf = free_index;
  assign alloc_bus = word;

  // Take the current unit's sources by its one-hot copy, because the
  // binary index would be decoded again behind a fan-out of some 3,000 pins
  reg  [ SOURCES*VEC_W-1:0] src_lo;
  reg  [ SOURCES*VEC_W-1:0] src_hi;
  integer source_unit;
  always @* begin
    src_lo = {(SOURCES * VEC_W) {1'b0}};
    src_hi = {(SOURCES * VEC_W) {1'b0}};
    for (source_unit = 0; source_unit < UNITS; source_unit = source_unit + 1) begin
      src_lo = src_lo |
          ({(SOURCES * VEC_W) {unit_hot_reg[source_unit]}} &
           unit_src_lo[SOURCES*VEC_W*source_unit+:SOURCES*VEC_W]);
      src_hi = src_hi |
          ({(SOURCES * VEC_W) {unit_hot_reg[source_unit]}} &
           unit_src_hi[SOURCES*VEC_W*source_unit+:SOURCES*VEC_W]);
    end
  end

  // Select the lanes of this cycle from every source
  wire [SOURCES*QUAD_W-1:0] quad_lo;
  wire [SOURCES*QUAD_W-1:0] quad_hi;
  reg  [SOURCES*QUAD_W-1:0] operand;

  genvar g_source;
  generate
    for (g_source = 0; g_source < SOURCES; g_source = g_source + 1) begin : g_sel
      ceu_compact_sel u_sel_lo (
          .in_data (src_lo[VEC_W*g_source+:VEC_W]),
          .quad_sel(sel_reg),
          .out_data(quad_lo[QUAD_W*g_source+:QUAD_W])
      );
      ceu_compact_sel u_sel_hi (
          .in_data (src_hi[VEC_W*g_source+:VEC_W]),
          .quad_sel(sel_reg),
          .out_data(quad_hi[QUAD_W*g_source+:QUAD_W])
      );
    end
  endgenerate

  // Narrow operations take one channel on lane 0, with the high word on lane 1
  integer source;
  always @* begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (narrow) begin
        operand[QUAD_W*source+:QUAD_W] = {
          {(QUAD_W - 2 * WORD) {1'b0}},
          quad_hi[QUAD_W*source+WORD*sub_lane+:WORD],
          quad_lo[QUAD_W*source+WORD*sub_lane+:WORD]
        };
      end else begin
        operand[QUAD_W*source+:QUAD_W] = quad_lo[QUAD_W*source+:QUAD_W];
      end
    end
  end

  assign feed_a = operand[0+:QUAD_W];
  assign feed_b = operand[QUAD_W+:QUAD_W];
  assign feed_c = operand[2*QUAD_W+:QUAD_W];
  assign feed_lane_en = narrow ? {3'b000, lane_en[step_reg]} : lane_en[4*cycle+:4];

  // Predicate operand per lane
  integer lane;
  always @* begin
    for (lane = 0; lane < `CEU_LANES; lane = lane + 1) begin
      feed_pred[lane] = psel[chan[16*cycle+4*lane+:4]];
    end
  end

  // Operation word and tag
  assign feed_op[`CEU_POP_OP] = instr[`CEU_I_OP];
  assign feed_op[`CEU_POP_FUNC] = instr[`CEU_I_FUNC];
  assign feed_op[`CEU_POP_NEG] = instr[`CEU_I_NEG];
  assign feed_op[`CEU_POP_ABS] = instr[`CEU_I_ABS];
  assign feed_op[`CEU_POP_IMM] = instr[`CEU_I_IMMEN];
  assign feed_op[`CEU_POP_RSVD] = 5'd0;

  assign feed_tag[`CEU_PTAG_BUF] = allocated_reg ? buf_reg : free_index;
  assign feed_tag[`CEU_PTAG_CYCLE] = step_reg;
  assign feed_tag[`CEU_PTAG_FIRST] = first;
  assign feed_tag[`CEU_PTAG_LAST] = last;

endmodule
