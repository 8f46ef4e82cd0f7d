// ALU writeback buffers

`include "ceu_defs.vh"

// Both ports share this logic, so PORT only names the instance
/* verilator lint_off UNUSEDPARAM */
module ceu_wb #(
    parameter PORT = `CEU_PORT_FPU
) (
    /* verilator lint_on UNUSEDPARAM */
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     alloc_valid,
    input  wire [ `CEU_WQ_ID_W-1:0] alloc_buf,
    input  wire [   `CEU_ISS_W-1:0] alloc_bus,
    output wire [`CEU_WQ_DEPTH-1:0] buf_free,
    input  wire                     res_valid,
    input  wire [              3:0] res_lane_en,
    input  wire [  `CEU_QUAD_W-1:0] res_data,
    // The first-cycle flag of the tag is not needed to place a result
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `CEU_PTAG_W-1:0] res_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     rf_wr_valid,
    input  wire                     rf_wr_ready,
    output wire [              1:0] rf_wr_bank,
    output wire [   `CEU_ROW_W-1:0] rf_wr_row,
    output wire [   `CEU_VEC_W-1:0] rf_wr_data,
    output wire [`CEU_CHANNELS-1:0] rf_wr_mask,
    output wire                     pw_valid,
    output wire [  `CEU_SLOT_W-1:0] pw_slot,
    output wire [              1:0] pw_preg,
    output wire [`CEU_CHANNELS-1:0] pw_mask,
    output reg  [`CEU_CHANNELS-1:0] pw_value,
    output wire                     rel_valid,
    output wire [  `CEU_SLOT_W-1:0] rel_slot,
    output wire [ `CEU_SB_ID_W-1:0] rel_id,
    output wire                     ret_valid,
    output wire [   `CEU_RET_W-1:0] ret_bus
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam DEPTH = `CEU_WQ_DEPTH;
  localparam CHANNELS = `CEU_CHANNELS;
  localparam WORD = `CEU_DATA_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam ROW_W = `CEU_ROW_W;
  localparam CHAN_W = 4 * `CEU_CHANNELS;
  localparam ID_W = `CEU_WQ_ID_W;
  localparam COUNT_W = ID_W + 1;

  // Buffer state
  reg [     DEPTH-1:0] busy_reg;
  reg [`CEU_ISS_W-1:0] word_reg        [0:DEPTH-1];
  reg [    CHAN_W-1:0] chan_reg        [0:DEPTH-1];
  reg [     VEC_W-1:0] data_lo_reg     [0:DEPTH-1];
  reg [     VEC_W-1:0] data_hi_reg     [0:DEPTH-1];

  // Completion order of buffers waiting to write
  reg [      ID_W-1:0] order_reg       [0:DEPTH-1];
  reg [      ID_W-1:0] order_head_reg;
  reg [      ID_W-1:0] order_tail_reg;
  reg [   COUNT_W-1:0] order_count_reg;
  reg                  second_reg;

  assign buf_free = ~busy_reg;

  // Channel map of the instruction allocated in the previous cycle. The
  // schedule is taken from the stored word a cycle after allocation to keep
  // it off the path from the port, and the first result comes later still.
  reg       chan_load_reg;
  reg [ID_W-1:0] chan_buf_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      chan_load_reg <= 1'b0;
      chan_buf_reg  <= {ID_W{1'b0}};
    end else begin
      chan_load_reg <= alloc_valid;
      chan_buf_reg  <= alloc_buf;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_ISS_W-1:0] chan_word = word_reg[chan_buf_reg];
  wire [`CEU_INFO_W-1:0] chan_info = chan_word[`CEU_ISS_INFO];
  wire [2:0] chan_cycles;
  wire [4:0] chan_feed_cycles;
  wire [4:0] chan_charge;
  wire [`CEU_CHANNELS*2-1:0] chan_swz_sel;
  wire [`CEU_CHANNELS-1:0] chan_swz_en;
  wire [`CEU_CHANNELS*2-1:0] chan_quad_sel;
  wire [`CEU_CHANNELS-1:0] chan_lane_en;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHAN_W-1:0] chan_map;

  ceu_compact_sched u_sched (
      .exec_mask  (chan_word[`CEU_ISS_EXEC]),
      .mode       (chan_word[`CEU_ISS_MODE]),
      .one_lane   (chan_info[`CEU_INFO_ONE_LANE]),
      .quarter    (chan_info[`CEU_INFO_QUARTER]),
      .cycles     (chan_cycles),
      .feed_cycles(chan_feed_cycles),
      .charge     (chan_charge),
      .swz_sel    (chan_swz_sel),
      .swz_en     (chan_swz_en),
      .quad_sel   (chan_quad_sel),
      .lane_en    (chan_lane_en),
      .chan       (chan_map)
  );

  // Locate the result in its buffer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ID_W-1:0] res_buf = res_tag[`CEU_PTAG_BUF];
  wire [3:0] res_cycle = res_tag[`CEU_PTAG_CYCLE];
  wire [`CEU_ISS_W-1:0] res_word = word_reg[res_buf];
  wire [`CEU_INFO_W-1:0] res_info = res_word[`CEU_ISS_INFO];
  /* verilator lint_on UNUSEDSIGNAL */
  wire res_narrow = res_info[`CEU_INFO_ONE_LANE] | res_info[`CEU_INFO_QUARTER];
  wire [1:0] res_step = res_narrow ? res_cycle[3:2] : res_cycle[1:0];
  wire [15:0] res_chan = chan_reg[res_buf][16*res_step+:16];
  wire [3:0] narrow_lane = 4'b0001 << res_cycle[1:0];

  // Narrow results arrive on lane 0 and are placed as lane cycle%4
  wire [`CEU_QUAD_W-1:0] place_data = res_narrow ? {4{res_data[WORD-1:0]}} : res_data;
  wire [3:0] place_lane_en = res_narrow ? (narrow_lane & {4{res_lane_en[0]}}) : res_lane_en;
  wire [VEC_W-1:0] place_lo;
  wire [CHANNELS-1:0] place_wen;
  wire [VEC_W-1:0] place_hi = {CHANNELS{res_data[2*WORD-1:WORD]}};

  ceu_compact_inv u_inv (
      .in_data (place_data),
      .lane_en (place_lane_en),
      .chan    (res_chan),
      .out_data(place_lo),
      .out_wen (place_wen)
  );

  // Write buffer contents
  integer entry;
  integer channel;
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (alloc_valid && (alloc_buf == entry[ID_W-1:0])) begin
        word_reg[entry] <= alloc_bus;
      end
      if (chan_load_reg && (chan_buf_reg == entry[ID_W-1:0])) begin
        chan_reg[entry] <= chan_map;
      end
      if (res_valid && (res_buf == entry[ID_W-1:0])) begin
        for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
          if (place_wen[channel]) begin
            data_lo_reg[entry][WORD*channel+:WORD] <= place_lo[WORD*channel+:WORD];
            data_hi_reg[entry][WORD*channel+:WORD] <= place_hi[WORD*channel+:WORD];
          end
        end
      end
    end
  end

  // Head buffer of the completion order, which writes the register
  /* verilator lint_off UNUSEDSIGNAL */
  wire head_valid = (order_count_reg != {COUNT_W{1'b0}});
  wire [ID_W-1:0] head_buf = order_reg[order_head_reg];
  wire [`CEU_ISS_W-1:0] head_word = word_reg[head_buf];
  wire [`CEU_INFO_W-1:0] head_info = head_word[`CEU_ISS_INFO];
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_dst_write = head_info[`CEU_INFO_DST_WR];
  wire head_pair = head_info[`CEU_INFO_DST_PAIR];
  wire [CHANNELS-1:0] head_exec = head_word[`CEU_ISS_EXEC];
  wire [`CEU_PHYS_W-1:0] head_phys = second_reg ? head_word[`CEU_ISS_DST_PB] :
      head_word[`CEU_ISS_DST_PA];
  wire write_done = rf_wr_valid & rf_wr_ready;
  wire finish = head_valid & (~head_dst_write | (write_done & (~head_pair | second_reg)));

  // Register write
  assign rf_wr_valid = head_valid & head_dst_write;
  assign rf_wr_bank  = head_phys[ROW_W+:2];
  assign rf_wr_row   = head_phys[ROW_W-1:0];
  assign rf_wr_data  = second_reg ? data_hi_reg[head_buf] : data_lo_reg[head_buf];
  assign rf_wr_mask  = head_exec;

  // Retire in the cycle after the last write was accepted, from the buffer
  // that wrote it, so that no output depends on the register file's ready.
  // The buffer is free from that cycle, but a new instruction writes its
  // word only at the end of the cycle and its results later still.
  reg       retire_reg;
  reg [ID_W-1:0] retire_buf_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      retire_reg     <= 1'b0;
      retire_buf_reg <= {ID_W{1'b0}};
    end else begin
      retire_reg     <= finish;
      retire_buf_reg <= head_buf;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_ISS_W-1:0] done_word = word_reg[retire_buf_reg];
  wire [`CEU_INFO_W-1:0] done_info = done_word[`CEU_ISS_INFO];
  wire [`CEU_INSTR_W-1:0] done_instr = done_word[`CEU_ISS_INSTR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire done_dst_write = done_info[`CEU_INFO_DST_WR];
  wire done_pair = done_info[`CEU_INFO_DST_PAIR];
  wire done_pred_write = done_info[`CEU_INFO_PRED_WR];
  wire [CHANNELS-1:0] done_exec = done_word[`CEU_ISS_EXEC];

  // Predicate write of a compare, with its retirement
  integer pred_channel;
  always @* begin
    for (pred_channel = 0; pred_channel < CHANNELS; pred_channel = pred_channel + 1) begin
      pw_value[pred_channel] = data_lo_reg[retire_buf_reg][WORD*pred_channel] &
          done_exec[pred_channel];
    end
  end

  assign pw_valid = retire_reg & done_pred_write;
  assign pw_slot  = done_word[`CEU_ISS_SLOT];
  assign pw_preg  = done_instr[`CEU_I_PREG];
  assign pw_mask  = done_exec;

  // Track buffers, completion order and pair writes
  wire landed = res_valid & res_tag[`CEU_PTAG_LAST];
  integer busy_entry;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      busy_reg        <= {DEPTH{1'b0}};
      order_head_reg  <= {ID_W{1'b0}};
      order_tail_reg  <= {ID_W{1'b0}};
      order_count_reg <= {COUNT_W{1'b0}};
      second_reg      <= 1'b0;
    end else begin
      for (busy_entry = 0; busy_entry < DEPTH; busy_entry = busy_entry + 1) begin
        if (alloc_valid && (alloc_buf == busy_entry[ID_W-1:0])) begin
          busy_reg[busy_entry] <= 1'b1;
        end else if (finish && (head_buf == busy_entry[ID_W-1:0])) begin
          busy_reg[busy_entry] <= 1'b0;
        end
      end
      if (landed) begin
        order_tail_reg <= order_tail_reg + {{(ID_W - 1) {1'b0}}, 1'b1};
      end
      if (finish) begin
        order_head_reg <= order_head_reg + {{(ID_W - 1) {1'b0}}, 1'b1};
      end
      order_count_reg <= order_count_reg + {{(COUNT_W - 1) {1'b0}}, landed} -
          {{(COUNT_W - 1) {1'b0}}, finish};
      if (finish) begin
        second_reg <= 1'b0;
      end else if (write_done && head_pair) begin
        second_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (landed) begin
      order_reg[order_tail_reg] <= res_buf;
    end
  end

  // Release and retire
  reg [`CEU_RET_W-1:0] retire_word;
  always @* begin
    retire_word = {`CEU_RET_W{1'b0}};
    retire_word[`CEU_RET_SLOT] = done_word[`CEU_ISS_SLOT];
    retire_word[`CEU_RET_CTX] = done_word[`CEU_ISS_CTX];
    retire_word[`CEU_RET_SEQ] = done_word[`CEU_ISS_SEQ];
    retire_word[`CEU_RET_PC] = done_word[`CEU_ISS_PC];
    retire_word[`CEU_RET_OP] = done_instr[`CEU_I_OP];
    retire_word[`CEU_RET_EXEC] = done_exec;
    retire_word[`CEU_RET_DST] = done_instr[`CEU_I_DST];
    retire_word[`CEU_RET_DST_WR] = done_dst_write;
    retire_word[`CEU_RET_DST_PAIR] = done_pair;
    retire_word[`CEU_RET_WMASK] = done_dst_write ? done_exec : {CHANNELS{1'b0}};
    retire_word[`CEU_RET_PRED_WR] = done_pred_write;
    retire_word[`CEU_RET_PREG] = done_instr[`CEU_I_PREG];
    retire_word[`CEU_RET_PMASK] = pw_value;
    retire_word[`CEU_RET_DATA] = data_lo_reg[retire_buf_reg];
    retire_word[`CEU_RET_DATA_HI] = data_hi_reg[retire_buf_reg];
  end

  assign rel_valid = retire_reg & (done_dst_write | done_pred_write);
  assign rel_slot = done_word[`CEU_ISS_SLOT];
  assign rel_id = done_word[`CEU_ISS_SB_ID];
  assign ret_valid = retire_reg;
  assign ret_bus = retire_word;

endmodule
