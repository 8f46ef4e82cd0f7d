// Operand collector

`include "ceu_defs.vh"

module ceu_opcoll (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              fpu_iss_valid,
    output wire                              fpu_iss_ready,
    input  wire [            `CEU_ISS_W-1:0] fpu_iss_bus,
    input  wire                              int_iss_valid,
    output wire                              int_iss_ready,
    input  wire [            `CEU_ISS_W-1:0] int_iss_bus,
    output wire [            `CEU_BANKS-1:0] rd_req,
    output wire [ `CEU_BANKS*`CEU_ROW_W-1:0] rd_row,
    input  wire [            `CEU_BANKS-1:0] rd_gnt,
    input  wire [ `CEU_BANKS*`CEU_VEC_W-1:0] rd_data,
    input  wire                              sv_rd_req,
    input  wire [                       1:0] sv_rd_bank,
    output wire                              fpu_feed_valid,
    input  wire                              fpu_feed_ready,
    output wire [            `CEU_POP_W-1:0] fpu_feed_op,
    output wire [                       3:0] fpu_feed_lane_en,
    output wire [           `CEU_QUAD_W-1:0] fpu_feed_a,
    output wire [           `CEU_QUAD_W-1:0] fpu_feed_b,
    output wire [           `CEU_QUAD_W-1:0] fpu_feed_c,
    output wire [           `CEU_PTAG_W-1:0] fpu_feed_tag,
    output wire                              int_feed_valid,
    input  wire                              int_feed_ready,
    output wire [            `CEU_POP_W-1:0] int_feed_op,
    output wire [                       3:0] int_feed_lane_en,
    output wire [           `CEU_QUAD_W-1:0] int_feed_a,
    output wire [           `CEU_QUAD_W-1:0] int_feed_b,
    output wire [           `CEU_QUAD_W-1:0] int_feed_c,
    output wire [                       3:0] int_feed_pred,
    output wire [           `CEU_PTAG_W-1:0] int_feed_tag,
    output wire                              fpu_alloc_valid,
    output wire [         `CEU_WQ_ID_W-1:0] fpu_alloc_buf,
    output wire [            `CEU_ISS_W-1:0] fpu_alloc_bus,
    input  wire [         `CEU_WQ_DEPTH-1:0] fpu_buf_free,
    output wire                              int_alloc_valid,
    output wire [         `CEU_WQ_ID_W-1:0] int_alloc_buf,
    output wire [            `CEU_ISS_W-1:0] int_alloc_bus,
    input  wire [         `CEU_WQ_DEPTH-1:0] int_buf_free,
    output wire                              fpu_src_done_valid,
    output wire [           `CEU_SLOT_W-1:0] fpu_src_done_slot,
    output wire                              int_src_done_valid,
    output wire [           `CEU_SLOT_W-1:0] int_src_done_slot,
    input  wire                              lsu_iss_valid,
    output wire                              lsu_iss_ready,
    input  wire [            `CEU_ISS_W-1:0] lsu_iss_bus,
    output wire                              lsu_coll_valid,
    input  wire                              lsu_coll_ready,
    output wire                              msg_coll_valid,
    input  wire                              msg_coll_ready,
    output wire [            `CEU_ISS_W-1:0] lsu_coll_bus,
    output wire [`CEU_LSRC_N*`CEU_VEC_W-1:0] lsu_coll_src
);

  // Register the block's reset for this unit
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam PORTS = 2;
  localparam PORT_UNITS = `CEU_ALU_COLLECTORS;
  localparam ALU_UNITS = PORTS * PORT_UNITS;
  localparam LSU_UNITS = `CEU_LSU_COLLECTORS;
  localparam UNITS = ALU_UNITS + LSU_UNITS;
  localparam PORT_UNIT_W = $clog2(PORT_UNITS);
  localparam BANKS = `CEU_BANKS;
  localparam ROW_W = `CEU_ROW_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam CHANNELS = `CEU_CHANNELS;
  localparam ISS_W = `CEU_ISS_W;
  localparam LSRC = `CEU_LSRC_N;
  localparam [CHANNELS*2-1:0] IDENTITY_SEL = {`CEU_QUADS{8'hE4}};

  // Issue ports, index 0 is the FPU port and wins age ties
  wire [      PORTS-1:0] iss_valid = {int_iss_valid, fpu_iss_valid};
  wire [PORTS*ISS_W-1:0] iss_bus = {int_iss_bus, fpu_iss_bus};
  wire [      PORTS-1:0] iss_ready;
  assign fpu_iss_ready = iss_ready[0];
  assign int_iss_ready = iss_ready[1];

  // Unit outputs
  wire [               UNITS-1:0] unit_valid;
  wire [     ALU_UNITS*ISS_W-1:0] unit_word;
  wire [ALU_UNITS*CHANNELS*2-1:0] unit_quad_sel;
  wire [  ALU_UNITS*CHANNELS-1:0] unit_lane_en;
  wire [ALU_UNITS*CHANNELS*4-1:0] unit_chan;
  wire [         ALU_UNITS*5-1:0] unit_feed_cycles;
  wire [         UNITS*BANKS-1:0] unit_req;
  wire [   UNITS*BANKS*ROW_W-1:0] unit_row;
  wire [         UNITS*BANKS-1:0] unit_grant;
  wire [           ALU_UNITS-1:0] unit_collected;
  wire [           ALU_UNITS-1:0] unit_sd_pending;
  wire [           ALU_UNITS-1:0] unit_sd_ack;
  wire [   ALU_UNITS*3*VEC_W-1:0] unit_src_lo;
  wire [   ALU_UNITS*3*VEC_W-1:0] unit_src_hi;
  wire [               UNITS-1:0] unit_release;
  wire [               UNITS-1:0] unit_alloc;
  wire [         UNITS*UNITS-1:0] unit_older;

  // Schedule of the instruction that each port took a cycle ago
  wire [    PORTS*CHANNELS*2-1:0] iss_swz_sel;
  wire [      PORTS*CHANNELS-1:0] iss_swz_en;
  wire [    PORTS*CHANNELS*2-1:0] iss_quad_sel;
  wire [      PORTS*CHANNELS-1:0] iss_lane_en;
  wire [    PORTS*CHANNELS*4-1:0] iss_chan;
  wire [             PORTS*5-1:0] iss_feed_cycles;

  // Schedule loads, one cycle after each allocation
  reg [UNITS-1:0] sched_load_reg;

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      sched_load_reg <= {UNITS{1'b0}};
    end else begin
      sched_load_reg <= unit_alloc;
    end
  end

  genvar g_port;
  genvar g_unit;
  generate
    for (g_port = 0; g_port < PORTS; g_port = g_port + 1) begin : g_ports
      // The schedule needs only the mask, mode and operation width
      /* verilator lint_off UNUSEDSIGNAL */
      wire [      ISS_W-1:0] bus = iss_bus[ISS_W*g_port+:ISS_W];
      wire [`CEU_INFO_W-1:0] info = bus[`CEU_ISS_INFO];
      wire [            2:0] cycles;
      wire [            4:0] charge;
      /* verilator lint_on UNUSEDSIGNAL */

      // Register the schedule's inputs off the issue bus, because the rank
      // logic behind them does not fit in the half period that the port
      // budget leaves. Nothing reads a unit's schedule before the cycle after
      // the load.
      reg [CHANNELS-1:0] exec_mask_reg;
      reg [         1:0] mode_reg;
      reg                one_lane_reg;
      reg                quarter_reg;

      always @(posedge clk) begin
        exec_mask_reg <= bus[`CEU_ISS_EXEC];
        mode_reg      <= bus[`CEU_ISS_MODE];
        one_lane_reg  <= info[`CEU_INFO_ONE_LANE];
        quarter_reg   <= info[`CEU_INFO_QUARTER];
      end

      ceu_compact_sched u_sched (
          .exec_mask  (exec_mask_reg),
          .mode       (mode_reg),
          .one_lane   (one_lane_reg),
          .quarter    (quarter_reg),
          .cycles     (cycles),
          .feed_cycles(iss_feed_cycles[5*g_port+:5]),
          .charge     (charge),
          .swz_sel    (iss_swz_sel[2*CHANNELS*g_port+:2*CHANNELS]),
          .swz_en     (iss_swz_en[CHANNELS*g_port+:CHANNELS]),
          .quad_sel   (iss_quad_sel[2*CHANNELS*g_port+:2*CHANNELS]),
          .lane_en    (iss_lane_en[CHANNELS*g_port+:CHANNELS]),
          .chan       (iss_chan[4*CHANNELS*g_port+:4*CHANNELS])
      );

      // Take the lowest free unit of the port
      wire [PORT_UNITS-1:0] free = ~unit_valid[PORT_UNITS*g_port+:PORT_UNITS];
      reg [PORT_UNIT_W-1:0] free_index;
      integer unit;
      always @* begin
        free_index = {PORT_UNIT_W{1'b0}};
        for (unit = PORT_UNITS - 1; unit >= 0; unit = unit - 1) begin
          if (free[unit]) begin
            free_index = unit[PORT_UNIT_W-1:0];
          end
        end
      end

      assign iss_ready[g_port] = |free;

      for (g_unit = 0; g_unit < PORT_UNITS; g_unit = g_unit + 1) begin : g_alloc
        assign unit_alloc[PORT_UNITS*g_port+g_unit] =
            iss_valid[g_port] & iss_ready[g_port] & (free_index == g_unit);
      end
    end
  endgenerate

  // Take the lowest free load-store unit
  wire [LSU_UNITS-1:0] lsu_free = ~unit_valid[ALU_UNITS+:LSU_UNITS];
  reg [LSU_UNITS-1:0] lsu_pick_free;
  integer free_unit;
  always @* begin
    lsu_pick_free = {LSU_UNITS{1'b0}};
    for (free_unit = LSU_UNITS - 1; free_unit >= 0; free_unit = free_unit - 1) begin
      if (lsu_free[free_unit]) begin
        lsu_pick_free = {LSU_UNITS{1'b0}};
        lsu_pick_free[free_unit] = 1'b1;
      end
    end
  end

  assign lsu_iss_ready = |lsu_free;
  assign unit_alloc[ALU_UNITS+:LSU_UNITS] = {LSU_UNITS{lsu_iss_valid}} & lsu_pick_free;

  // Age order of all units, for bank and feed arbitration
  reg [UNITS*UNITS-1:0] older_reg;
  integer row;
  integer column;
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      older_reg <= {(UNITS * UNITS) {1'b0}};
    end else begin
      for (row = 0; row < UNITS; row = row + 1) begin
        for (column = 0; column < UNITS; column = column + 1) begin
          if (unit_alloc[row]) begin
            older_reg[UNITS*row+column] <= unit_valid[column] |
                (unit_alloc[column] && ((column / PORT_UNITS) < (row / PORT_UNITS)));
          end else if (unit_alloc[column]) begin
            older_reg[UNITS*row+column] <= 1'b0;
          end
        end
      end
    end
  end

  assign unit_older = older_reg;

  // Bank scheduler. A save read has its own path to the register file,
  // which serves it first, so only its bank is needed here.
  wire [BANKS*UNITS-1:0] land_unit;
  wire [      BANKS-1:0] save_bank = {{(BANKS - 1) {1'b0}}, sv_rd_req} << sv_rd_bank;

  ceu_opcoll_bank_sched #(
      .UNITS(UNITS)
  ) u_bank_sched (
      .clk       (clk),
      .rst_n     (rst_n_reg),
      .unit_req  (unit_req),
      .unit_row  (unit_row),
      .unit_older(unit_older),
      .unit_grant(unit_grant),
      .rd_req    (rd_req),
      .rd_row    (rd_row),
      .rd_gnt    (rd_gnt),
      .save_bank (save_bank),
      .land_unit (land_unit)
  );

  // Swizzle each bank's read data for the unit it returns to
  reg [CHANNELS*2-1:0] swz_sel_reg[0:ALU_UNITS-1];
  reg [CHANNELS-1:0] swz_en_reg[0:ALU_UNITS-1];
  integer unit_index;
  always @(posedge clk) begin
    for (unit_index = 0; unit_index < ALU_UNITS; unit_index = unit_index + 1) begin
      if (sched_load_reg[unit_index]) begin
        swz_sel_reg[unit_index] <= iss_swz_sel[2*CHANNELS*(unit_index/PORT_UNITS)+:2*CHANNELS];
        swz_en_reg[unit_index]  <= iss_swz_en[CHANNELS*(unit_index/PORT_UNITS)+:CHANNELS];
      end
    end
  end

  wire [BANKS*VEC_W-1:0] land_data;
  reg  [ CHANNELS*2-1:0] land_swz_sel[0:BANKS-1];
  reg  [   CHANNELS-1:0] land_swz_en [0:BANKS-1];
  integer bank;
  integer land_index;
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      land_swz_sel[bank] = {(2 * CHANNELS) {1'b0}};
      land_swz_en[bank]  = {CHANNELS{1'b0}};
      for (land_index = 0; land_index < ALU_UNITS; land_index = land_index + 1) begin
        if (land_unit[UNITS*bank+land_index]) begin
          land_swz_sel[bank] = land_swz_sel[bank] | swz_sel_reg[land_index];
          land_swz_en[bank]  = land_swz_en[bank] | swz_en_reg[land_index];
        end
      end

      // Load-store operands stay in channel order
      for (land_index = ALU_UNITS; land_index < UNITS; land_index = land_index + 1) begin
        if (land_unit[UNITS*bank+land_index]) begin
          land_swz_sel[bank] = land_swz_sel[bank] | IDENTITY_SEL;
          land_swz_en[bank]  = land_swz_en[bank] | {CHANNELS{1'b1}};
        end
      end
    end
  end

  genvar g_bank;
  generate
    for (g_bank = 0; g_bank < BANKS; g_bank = g_bank + 1) begin : g_land
      ceu_compact_swz u_swz (
          .in_data (rd_data[VEC_W*g_bank+:VEC_W]),
          .swz_sel (land_swz_sel[g_bank]),
          .swz_en  (land_swz_en[g_bank]),
          .out_data(land_data[VEC_W*g_bank+:VEC_W])
      );
    end
  endgenerate

  // Collector units of the ALU ports
  generate
    for (g_unit = 0; g_unit < ALU_UNITS; g_unit = g_unit + 1) begin : g_units
      localparam UNIT_PORT = g_unit / PORT_UNITS;

      // The feed reads the latches a cycle after the last landing
      /* verilator lint_off UNUSEDSIGNAL */
      wire latched;
      /* verilator lint_on UNUSEDSIGNAL */

      ceu_opcoll_unit #(
          .PAIRS(UNIT_PORT == 0 ? 1 : 0),
          .QUADS(0)
      ) u_unit (
          .clk              (clk),
          .rst_n            (rst_n_reg),
          .alloc            (unit_alloc[g_unit]),
          .alloc_word       (iss_bus[ISS_W*UNIT_PORT+:ISS_W]),
          .sched_load       (sched_load_reg[g_unit]),
          .sched_swz_sel    (iss_swz_sel[2*CHANNELS*UNIT_PORT+:2*CHANNELS]),
          .sched_quad_sel   (iss_quad_sel[2*CHANNELS*UNIT_PORT+:2*CHANNELS]),
          .sched_lane_en    (iss_lane_en[CHANNELS*UNIT_PORT+:CHANNELS]),
          .sched_chan       (iss_chan[4*CHANNELS*UNIT_PORT+:4*CHANNELS]),
          .sched_feed_cycles(iss_feed_cycles[5*UNIT_PORT+:5]),
          .release_unit     (unit_release[g_unit]),
          .valid            (unit_valid[g_unit]),
          .word             (unit_word[ISS_W*g_unit+:ISS_W]),
          .quad_sel         (unit_quad_sel[2*CHANNELS*g_unit+:2*CHANNELS]),
          .lane_en          (unit_lane_en[CHANNELS*g_unit+:CHANNELS]),
          .chan             (unit_chan[4*CHANNELS*g_unit+:4*CHANNELS]),
          .feed_cycles      (unit_feed_cycles[5*g_unit+:5]),
          .rd_req           (unit_req[BANKS*g_unit+:BANKS]),
          .rd_row           (unit_row[BANKS*ROW_W*g_unit+:BANKS*ROW_W]),
          .rd_grant         (unit_grant[BANKS*g_unit+:BANKS]),
          .land_data        (land_data),
          .collected        (unit_collected[g_unit]),
          .latched          (latched),
          .sd_pending       (unit_sd_pending[g_unit]),
          .sd_ack           (unit_sd_ack[g_unit]),
          .src_lo           (unit_src_lo[3*VEC_W*g_unit+:3*VEC_W]),
          .src_hi           (unit_src_hi[3*VEC_W*g_unit+:3*VEC_W])
      );
    end
  endgenerate

  // Collector units of the load-store port, which neither swizzle nor feed a pipe
  wire [           LSU_UNITS-1:0] lsu_latched;
  wire [     LSU_UNITS*ISS_W-1:0] lsu_word;
  wire [LSU_UNITS*LSRC*VEC_W-1:0] lsu_src;

  generate
    for (g_unit = 0; g_unit < LSU_UNITS; g_unit = g_unit + 1) begin : g_lsu_units
      localparam UNIT = ALU_UNITS + g_unit;

      // Schedule outputs and source-done state are not used on this port
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CHANNELS*2-1:0] quad_sel;
      wire [  CHANNELS-1:0] lane_en;
      wire [CHANNELS*4-1:0] chan;
      wire [           4:0] feed_cycles;
      wire                  collected;
      wire                  sd_pending;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [   3*VEC_W-1:0] src_lo;
      wire [   3*VEC_W-1:0] src_hi;

      ceu_opcoll_unit #(
          .PAIRS(1),
          .QUADS(1)
      ) u_unit (
          .clk              (clk),
          .rst_n            (rst_n_reg),
          .alloc            (unit_alloc[UNIT]),
          .alloc_word       (lsu_iss_bus),
          .sched_load       (sched_load_reg[UNIT]),
          .sched_swz_sel    (IDENTITY_SEL),
          .sched_quad_sel   ({(2 * CHANNELS) {1'b0}}),
          .sched_lane_en    ({CHANNELS{1'b0}}),
          .sched_chan       ({(4 * CHANNELS) {1'b0}}),
          .sched_feed_cycles(5'd0),
          .release_unit     (unit_release[UNIT]),
          .valid            (unit_valid[UNIT]),
          .word             (lsu_word[ISS_W*g_unit+:ISS_W]),
          .quad_sel         (quad_sel),
          .lane_en          (lane_en),
          .chan             (chan),
          .feed_cycles      (feed_cycles),
          .rd_req           (unit_req[BANKS*UNIT+:BANKS]),
          .rd_row           (unit_row[BANKS*ROW_W*UNIT+:BANKS*ROW_W]),
          .rd_grant         (unit_grant[BANKS*UNIT+:BANKS]),
          .land_data        (land_data),
          .collected        (collected),
          .latched          (lsu_latched[g_unit]),
          .sd_pending       (sd_pending),
          .sd_ack           (1'b0),
          .src_lo           (src_lo),
          .src_hi           (src_hi)
      );

      // Interleave low and high registers in CEU_LSRC order
      genvar g_source;
      for (g_source = 0; g_source < 3; g_source = g_source + 1) begin : g_lsrc
        assign lsu_src[VEC_W*(LSRC*g_unit+2*g_source)+:VEC_W]   = src_lo[VEC_W*g_source+:VEC_W];
        assign lsu_src[VEC_W*(LSRC*g_unit+2*g_source+1)+:VEC_W] = src_hi[VEC_W*g_source+:VEC_W];
      end
    end
  endgenerate

  // Offer the oldest latched unit, and keep offering it until it is taken
  localparam LSU_UNIT_W = (LSU_UNITS > 1) ? $clog2(LSU_UNITS) : 1;

  reg                      lsu_hold_reg;
  reg     [LSU_UNIT_W-1:0] lsu_hold_unit_reg;
  reg     [LSU_UNIT_W-1:0] lsu_pick;
  integer                  lsu_row;
  integer                  lsu_column;
  reg                      lsu_oldest;

  always @* begin
    lsu_pick = {LSU_UNIT_W{1'b0}};
    for (lsu_row = 0; lsu_row < LSU_UNITS; lsu_row = lsu_row + 1) begin
      lsu_oldest = lsu_latched[lsu_row];
      for (lsu_column = 0; lsu_column < LSU_UNITS; lsu_column = lsu_column + 1) begin
        if (lsu_column != lsu_row && lsu_latched[lsu_column] &&
            unit_older[UNITS*(ALU_UNITS+lsu_row)+ALU_UNITS+lsu_column]) begin
          lsu_oldest = 1'b0;
        end
      end
      if (lsu_oldest) begin
        lsu_pick = lsu_row[LSU_UNIT_W-1:0];
      end
    end
  end

  wire [LSU_UNIT_W-1:0] lsu_unit = lsu_hold_reg ? lsu_hold_unit_reg : lsu_pick;

  // Offer a message instruction to the message unit and any other to the
  // load-store unit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEU_INFO_W-1:0] lsu_info = lsu_coll_bus[`CEU_ISS_INFO];
  /* verilator lint_on UNUSEDSIGNAL */
  wire lsu_offer = lsu_hold_reg | (|lsu_latched);
  wire lsu_to_msg = lsu_info[`CEU_INFO_MSG];
  wire lsu_take = lsu_offer & (lsu_to_msg ? msg_coll_ready : lsu_coll_ready);

  assign lsu_coll_valid = lsu_offer & ~lsu_to_msg;
  assign msg_coll_valid = lsu_offer & lsu_to_msg;

  // Select the offered unit's word and sources, with no index past the last unit
  reg     [           ISS_W-1:0] lsu_offer_bus;
  reg     [      LSRC*VEC_W-1:0] lsu_offer_src;
  integer                        offer_unit;
  always @* begin
    lsu_offer_bus = {ISS_W{1'b0}};
    lsu_offer_src = {(LSRC * VEC_W) {1'b0}};
    for (offer_unit = 0; offer_unit < LSU_UNITS; offer_unit = offer_unit + 1) begin
      if (lsu_unit == offer_unit[LSU_UNIT_W-1:0]) begin
        lsu_offer_bus = lsu_word[ISS_W*offer_unit+:ISS_W];
        lsu_offer_src = lsu_src[LSRC*VEC_W*offer_unit+:LSRC*VEC_W];
      end
    end
  end

  assign lsu_coll_bus = lsu_offer_bus;
  assign lsu_coll_src = lsu_offer_src;

  generate
    for (g_unit = 0; g_unit < LSU_UNITS; g_unit = g_unit + 1) begin : g_lsu_release
      assign unit_release[ALU_UNITS+g_unit] = lsu_take & (lsu_unit == g_unit);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      lsu_hold_reg      <= 1'b0;
      lsu_hold_unit_reg <= {LSU_UNIT_W{1'b0}};
    end else begin
      lsu_hold_reg      <= lsu_offer & ~lsu_take;
      lsu_hold_unit_reg <= lsu_unit;
    end
  end

  // Source-done, one unit per port and cycle
  wire [ALU_UNITS*`CEU_SLOT_W-1:0] unit_slot;

  generate
    for (g_unit = 0; g_unit < ALU_UNITS; g_unit = g_unit + 1) begin : g_slot
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ISS_W-1:0] word = unit_word[ISS_W*g_unit+:ISS_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign unit_slot[`CEU_SLOT_W*g_unit+:`CEU_SLOT_W] = word[`CEU_ISS_SLOT];
    end
  endgenerate

  wire [            PORTS-1:0] sd_valid;
  wire [PORTS*`CEU_SLOT_W-1:0] sd_slot;

  generate
    for (g_port = 0; g_port < PORTS; g_port = g_port + 1) begin : g_done
      wire [PORT_UNITS-1:0] pending = unit_sd_pending[PORT_UNITS*g_port+:PORT_UNITS];
      reg [PORT_UNITS-1:0] pick;
      reg [`CEU_SLOT_W-1:0] slot;
      integer unit;
      integer other_unit;

      // Report the oldest instruction first
      always @* begin
        pick = {PORT_UNITS{1'b0}};
        slot = {`CEU_SLOT_W{1'b0}};
        for (unit = 0; unit < PORT_UNITS; unit = unit + 1) begin
          pick[unit] = pending[unit];
          for (other_unit = 0; other_unit < PORT_UNITS; other_unit = other_unit + 1) begin
            if (pending[other_unit] &&
                unit_older[UNITS*(PORT_UNITS*g_port+unit)+PORT_UNITS*g_port+other_unit]) begin
              pick[unit] = 1'b0;
            end
          end
          if (pick[unit]) begin
            slot = unit_slot[`CEU_SLOT_W*(PORT_UNITS*g_port+unit)+:`CEU_SLOT_W];
          end
        end
      end
      assign unit_sd_ack[PORT_UNITS*g_port+:PORT_UNITS] = pick;
      assign sd_valid[g_port] = |pending;
      assign sd_slot[`CEU_SLOT_W*g_port+:`CEU_SLOT_W] = slot;
    end
  endgenerate

  assign fpu_src_done_valid = sd_valid[0];
  assign fpu_src_done_slot  = sd_slot[0+:`CEU_SLOT_W];
  assign int_src_done_valid = sd_valid[1];
  assign int_src_done_slot  = sd_slot[`CEU_SLOT_W+:`CEU_SLOT_W];

  // Feed each pipe from its units, the FPU taking no predicate operand
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] fpu_feed_pred;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ALU_UNITS-1:0] feed_ready_unit = unit_collected & (~unit_sd_pending | unit_sd_ack);

  generate
    for (g_port = 0; g_port < PORTS; g_port = g_port + 1) begin : g_feed
      localparam BASE = PORT_UNITS * g_port;
      reg [PORT_UNITS*PORT_UNITS-1:0] older;
      integer row_local;
      integer column_local;
      always @* begin
        for (row_local = 0; row_local < PORT_UNITS; row_local = row_local + 1) begin
          for (column_local = 0; column_local < PORT_UNITS; column_local = column_local + 1) begin
            older[PORT_UNITS*row_local+column_local] =
                unit_older[UNITS*(BASE+row_local)+BASE+column_local];
          end
        end
      end
    end
  endgenerate

  ceu_opcoll_feed #(
      .UNITS(PORT_UNITS)
  ) u_feed_fpu (
      .clk             (clk),
      .rst_n           (rst_n_reg),
      .unit_ready      (feed_ready_unit[0+:PORT_UNITS]),
      .unit_older      (g_feed[0].older),
      .unit_word       (unit_word[0+:PORT_UNITS*ISS_W]),
      .unit_quad_sel   (unit_quad_sel[0+:PORT_UNITS*2*CHANNELS]),
      .unit_sched_load (sched_load_reg[0+:PORT_UNITS]),
      .sched_first_sel (iss_quad_sel[0+:8]),
      .unit_lane_en    (unit_lane_en[0+:PORT_UNITS*CHANNELS]),
      .unit_chan       (unit_chan[0+:PORT_UNITS*4*CHANNELS]),
      .unit_feed_cycles(unit_feed_cycles[0+:PORT_UNITS*5]),
      .unit_src_lo     (unit_src_lo[0+:PORT_UNITS*3*VEC_W]),
      .unit_src_hi     (unit_src_hi[0+:PORT_UNITS*3*VEC_W]),
      .unit_release    (unit_release[0+:PORT_UNITS]),
      .buf_free        (fpu_buf_free),
      .alloc_valid     (fpu_alloc_valid),
      .alloc_buf       (fpu_alloc_buf),
      .alloc_bus       (fpu_alloc_bus),
      .feed_valid      (fpu_feed_valid),
      .feed_ready      (fpu_feed_ready),
      .feed_op         (fpu_feed_op),
      .feed_lane_en    (fpu_feed_lane_en),
      .feed_a          (fpu_feed_a),
      .feed_b          (fpu_feed_b),
      .feed_c          (fpu_feed_c),
      .feed_pred       (fpu_feed_pred),
      .feed_tag        (fpu_feed_tag)
  );

  ceu_opcoll_feed #(
      .UNITS(PORT_UNITS)
  ) u_feed_int (
      .clk             (clk),
      .rst_n           (rst_n_reg),
      .unit_ready      (feed_ready_unit[PORT_UNITS+:PORT_UNITS]),
      .unit_older      (g_feed[1].older),
      .unit_word       (unit_word[PORT_UNITS*ISS_W+:PORT_UNITS*ISS_W]),
      .unit_quad_sel   (unit_quad_sel[PORT_UNITS*2*CHANNELS+:PORT_UNITS*2*CHANNELS]),
      .unit_sched_load (sched_load_reg[PORT_UNITS+:PORT_UNITS]),
      .sched_first_sel (iss_quad_sel[2*CHANNELS+:8]),
      .unit_lane_en    (unit_lane_en[PORT_UNITS*CHANNELS+:PORT_UNITS*CHANNELS]),
      .unit_chan       (unit_chan[PORT_UNITS*4*CHANNELS+:PORT_UNITS*4*CHANNELS]),
      .unit_feed_cycles(unit_feed_cycles[PORT_UNITS*5+:PORT_UNITS*5]),
      .unit_src_lo     (unit_src_lo[PORT_UNITS*3*VEC_W+:PORT_UNITS*3*VEC_W]),
      .unit_src_hi     (unit_src_hi[PORT_UNITS*3*VEC_W+:PORT_UNITS*3*VEC_W]),
      .unit_release    (unit_release[PORT_UNITS+:PORT_UNITS]),
      .buf_free        (int_buf_free),
      .alloc_valid     (int_alloc_valid),
      .alloc_buf       (int_alloc_buf),
      .alloc_bus       (int_alloc_bus),
      .feed_valid      (int_feed_valid),
      .feed_ready      (int_feed_ready),
      .feed_op         (int_feed_op),
      .feed_lane_en    (int_feed_lane_en),
      .feed_a          (int_feed_a),
      .feed_b          (int_feed_b),
      .feed_c          (int_feed_c),
      .feed_pred       (int_feed_pred),
      .feed_tag        (int_feed_tag)
  );

endmodule
