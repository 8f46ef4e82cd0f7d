// SIMT state read and load ports

`include "ceu_defs.vh"

module ceu_simt_port (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      st_rd_valid,
    output wire                                      st_rd_ready,
    input  wire [                   `CEU_SLOT_W-1:0] st_rd_slot,
    output reg                                       st_rd_done,
    output reg  [                 `CEU_CHANNELS-1:0] st_active,
    output reg  [      `CEU_PREDS*`CEU_CHANNELS-1:0] st_preds,
    output reg  [                               4:0] st_depth,
    output reg  [              `CEU_STACK_DEPTH-1:0] st_loop,
    output reg  [              `CEU_STACK_DEPTH-1:0] st_else,
    output reg  [`CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_entry,
    output reg  [`CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_other,
    output reg                                       st_bar,
    output reg  [                     `CEU_PC_W-1:0] st_bar_pc,
    input  wire [                 `CEU_CHANNELS-1:0] slot_active,
    input  wire [                 `CEU_CHANNELS-1:0] slot_alive,
    input  wire [                 `CEU_CHANNELS-1:0] slot_removed,
    input  wire [                 `CEU_CHANNELS-1:0] slot_cont,
    input  wire [                               4:0] slot_depth,
    input  wire [      `CEU_PREDS*`CEU_CHANNELS-1:0] slot_preds,
    input  wire                                      slot_bar,
    input  wire [                     `CEU_PC_W-1:0] slot_bar_pc,
    input  wire                                      st_ld_valid,
    output wire                                      st_ld_ready,
    input  wire [                   `CEU_SLOT_W-1:0] st_ld_slot,
    input  wire [      `CEU_PREDS*`CEU_CHANNELS-1:0] st_ld_preds,
    input  wire [                               4:0] st_ld_depth,
    input  wire [              `CEU_STACK_DEPTH-1:0] st_ld_loop,
    input  wire [              `CEU_STACK_DEPTH-1:0] st_ld_else,
    input  wire [`CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_ld_entry,
    input  wire [`CEU_STACK_DEPTH*`CEU_CHANNELS-1:0] st_ld_other,
    output reg                                       load_apply,
    output reg  [                   `CEU_SLOT_W-1:0] load_apply_slot,
    output reg  [      `CEU_PREDS*`CEU_CHANNELS-1:0] load_preds,
    output wire [                               4:0] load_depth,
    output reg  [                               4:0] load_loops,
    output reg  [                 `CEU_CHANNELS-1:0] load_cont,
    output reg  [                 `CEU_CHANNELS-1:0] load_alive,
    input  wire                                      grant_valid,
    input  wire                                      ex_valid,
    output wire                                      frame_rd_en,
    output wire [                               7:0] frame_rd_addr,
    input  wire [             3*`CEU_CHANNELS+2-1:0] frame_rd_data,
    output wire                                      frame_wr_en,
    output wire [                               7:0] frame_wr_addr,
    output wire [             3*`CEU_CHANNELS+2-1:0] frame_wr_data,
    output reg  [                    `CEU_WARPS-1:0] ctrl_hold
);

  localparam WARPS = `CEU_WARPS;
  localparam CH = `CEU_CHANNELS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam FRAMES = `CEU_STACK_DEPTH;
  localparam DEPTH_W = 5;
  localparam LEVEL_W = 4;
  localparam FRAME_LOOP = 3 * CH;
  localparam FRAME_ELSE = 3 * CH + 1;
  localparam WAIT_W = 4;

  // Cycles an access may wait on the stack RAM before it holds the control
  // port. The hold reaches the RAM three cycles later, so an access ends at
  // most WAIT + 22 cycles after it is taken.
  localparam [WAIT_W-1:0] WAIT = 4'd8;

  integer                 f;

  // Read state
  reg                     rd_busy_reg;
  reg     [   SLOT_W-1:0] rd_slot_reg;
  reg     [  DEPTH_W-1:0] rd_level_reg;
  reg                     rd_data_reg;
  reg     [  LEVEL_W-1:0] rd_data_level_reg;
  reg     [       CH-1:0] rd_alive_reg;
  reg     [       CH-1:0] rd_removed_reg;
  reg     [       CH-1:0] rd_cont_reg;
  reg     [   WAIT_W-1:0] rd_wait_reg;

  // Load state
  reg                     ld_busy_reg;
  reg     [   SLOT_W-1:0] ld_slot_reg;
  reg     [  DEPTH_W-1:0] ld_depth_reg;
  reg     [  DEPTH_W-1:0] ld_level_reg;
  reg     [   FRAMES-1:0] ld_loop_reg;
  reg     [   FRAMES-1:0] ld_else_reg;
  reg     [FRAMES*CH-1:0] ld_entry_reg;
  reg     [FRAMES*CH-1:0] ld_other_reg;
  reg     [       CH-1:0] ld_last_other_reg;
  reg     [   WAIT_W-1:0] ld_wait_reg;
  wire                    ld_writing;

  // Handshakes
  wire                    read_take = st_rd_valid & st_rd_ready;
  wire                    load_take = st_ld_valid & st_ld_ready;

  // A read waits for a load still writing registers or frames, which may be
  // of its slot when a restored context is stopped again at once.
  assign st_rd_ready = rst_n & ~rd_busy_reg & ~load_apply & ~ld_writing;
  assign st_ld_ready = rst_n & ~ld_busy_reg;

  // Read frames top down in cycles without a control grant
  wire               rd_issue = rd_busy_reg & (rd_level_reg != 5'd0) & ~grant_valid;
  wire [DEPTH_W-1:0] rd_issue_level = rd_level_reg - 5'd1;
  wire               rd_finish = rd_busy_reg & (rd_level_reg == 5'd0) & ~rd_data_reg;

  assign frame_rd_en   = rd_issue;
  assign frame_rd_addr = {rd_slot_reg, rd_issue_level[LEVEL_W-1:0]};

  // Translate a frame into the image's masks
  // A LOOP frame keeps the masks of the loop around it, so the continue mask
  // of a loop comes from the loop above it, or from the warp for the
  // innermost one. Channels that BREAK or CONTINUE removed are cleared from
  // the IF frames above each loop with the removed mask of that loop.
  wire [CH-1:0] frame_entry = frame_rd_data[0+:CH];
  wire [CH-1:0] frame_second = frame_rd_data[CH+:CH];
  wire [CH-1:0] frame_third = frame_rd_data[2*CH+:CH];
  wire frame_loop = frame_rd_data[FRAME_LOOP];
  wire frame_else = frame_rd_data[FRAME_ELSE];
  wire [CH-1:0] image_entry = frame_loop ? (frame_entry & rd_alive_reg) :
      (frame_entry & rd_alive_reg & ~rd_removed_reg);
  wire [CH-1:0] image_other = frame_loop ? (rd_cont_reg & rd_alive_reg) :
      (frame_second & rd_alive_reg & ~rd_removed_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_reg <= 1'b0;
      rd_data_reg <= 1'b0;
      rd_wait_reg <= {WAIT_W{1'b0}};
      st_rd_done  <= 1'b0;
    end else begin
      st_rd_done  <= rd_finish;
      rd_data_reg <= rd_issue;
      if (read_take) begin
        rd_busy_reg <= 1'b1;
        rd_wait_reg <= {WAIT_W{1'b0}};
      end else begin
        if (rd_finish) begin
          rd_busy_reg <= 1'b0;
        end
        if (rd_busy_reg && rd_wait_reg != WAIT) begin
          rd_wait_reg <= rd_wait_reg + 1'b1;
        end
      end
    end
  end

  // Take the warp registers at the read, then fill in the frames
  always @(posedge clk) begin
    if (read_take) begin
      rd_slot_reg <= st_rd_slot;
      rd_level_reg <= slot_depth;
      rd_alive_reg <= slot_alive;
      rd_removed_reg <= slot_removed;
      rd_cont_reg <= slot_cont;
      st_active <= slot_active;
      st_preds <= slot_preds;
      st_depth <= slot_depth;
      st_bar <= slot_bar;
      st_bar_pc <= slot_bar_pc;
      st_loop <= {FRAMES{1'b0}};
      st_else <= {FRAMES{1'b0}};
      st_entry <= {FRAMES * CH{1'b0}};
      st_other <= {FRAMES * CH{1'b0}};
    end else begin
      if (rd_issue) begin
        rd_level_reg <= rd_issue_level;
        rd_data_level_reg <= rd_issue_level[LEVEL_W-1:0];
      end
      if (rd_data_reg) begin
        st_loop[rd_data_level_reg] <= frame_loop;
        st_else[rd_data_level_reg] <= frame_else & ~frame_loop;
        st_entry[rd_data_level_reg*CH+:CH] <= image_entry;
        st_other[rd_data_level_reg*CH+:CH] <= image_other;
        if (frame_loop) begin
          rd_cont_reg <= frame_second;
          rd_removed_reg <= frame_third;
        end
      end
    end
  end

  // Find the warp registers that the loaded frames imply
  // The innermost loop's continue mask sits in the warp, and every channel
  // still alive appears in the active mask or in a frame. The scan reads the
  // fields registered at the take, and the warp registers are written in the
  // next cycle, because the frames arrive too late in the take cycle.
  always @* begin
    load_loops = {DEPTH_W{1'b0}};
    load_cont  = {CH{1'b0}};
    load_alive = {CH{1'b0}};
    for (f = 0; f < FRAMES; f = f + 1) begin
      if (f < ld_depth_reg) begin
        load_alive = load_alive | ld_entry_reg[f*CH+:CH] | ld_other_reg[f*CH+:CH];
        if (ld_loop_reg[f]) begin
          load_loops = load_loops + 5'd1;
          load_cont  = ld_other_reg[f*CH+:CH];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      load_apply <= 1'b0;
    end else begin
      load_apply <= load_take;
    end
  end

  always @(posedge clk) begin
    if (load_take) begin
      load_apply_slot <= st_ld_slot;
      load_preds <= st_ld_preds;
    end
  end

  assign load_depth = ld_depth_reg;

  // Write frames bottom up in cycles without a control instruction executing
  assign ld_writing = ld_busy_reg & (ld_level_reg != ld_depth_reg);
  wire ld_write = ld_writing & ~ex_valid;
  wire [LEVEL_W-1:0] ld_level = ld_level_reg[LEVEL_W-1:0];
  wire ld_frame_loop = ld_loop_reg[ld_level];
  wire [CH-1:0] ld_frame_other = ld_other_reg[ld_level*CH+:CH];

  assign frame_wr_en = ld_write;
  assign frame_wr_addr = {ld_slot_reg, ld_level};
  assign frame_wr_data = {
    ld_else_reg[ld_level] & ~ld_frame_loop,
    ld_frame_loop,
    {CH{1'b0}},
    ld_frame_loop ? ld_last_other_reg : ld_frame_other,
    ld_entry_reg[ld_level*CH+:CH]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_busy_reg <= 1'b0;
      ld_wait_reg <= {WAIT_W{1'b0}};
    end else begin
      if (load_take) begin
        ld_busy_reg <= 1'b1;
        ld_wait_reg <= {WAIT_W{1'b0}};
      end else begin
        if (ld_busy_reg && ld_level_reg == ld_depth_reg) begin
          ld_busy_reg <= 1'b0;
        end
        if (ld_busy_reg && ld_wait_reg != WAIT) begin
          ld_wait_reg <= ld_wait_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load_take) begin
      ld_slot_reg <= st_ld_slot;
      ld_depth_reg <= st_ld_depth;
      ld_level_reg <= {DEPTH_W{1'b0}};
      ld_loop_reg <= st_ld_loop;
      ld_else_reg <= st_ld_else;
      ld_entry_reg <= st_ld_entry;
      ld_other_reg <= st_ld_other;
      ld_last_other_reg <= {CH{1'b0}};
    end else if (ld_write) begin
      ld_level_reg <= ld_level_reg + 5'd1;
      if (ld_frame_loop) begin
        ld_last_other_reg <= ld_frame_other;
      end
    end
  end

  // Hold the control port
  // Every warp is held once an access has waited WAIT cycles, so that it
  // gets the RAM within a bound. The slot being loaded is held until its
  // frames are written, because a restore may launch it before then.
  wire starved = (rd_busy_reg && rd_wait_reg == WAIT) || (ld_busy_reg && ld_wait_reg == WAIT);
  wire load_open = load_take || ld_writing;
  wire [SLOT_W-1:0] hold_slot = load_take ? st_ld_slot : ld_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_hold <= {WARPS{1'b0}};
    end else begin
      ctrl_hold <= {WARPS{starved}} |
          (load_open ? ({{(WARPS - 1) {1'b0}}, 1'b1} << hold_slot) : {WARPS{1'b0}});
    end
  end

endmodule
