// Context save stream

`include "ceu_defs.vh"

module ceu_ctxsave_save #(
    parameter WARPS        = `CEU_WARPS,
    parameter TAGS         = 128,
    parameter TAG_INDEX_W  = 7,
    parameter DATA_DEPTH   = 8,
    parameter DATA_PTR_W   = 3,
    parameter DATA_COUNT_W = 4,
    parameter LINE_W       = 12
) (
    input wire clk,
    input wire rst_n,

    // Job control
    input  wire                         start,
    input  wire [       `CEU_CTX_W-1:0] start_ctx,
    input  wire [  `CEU_AXI_ADDR_W-1:0] start_base,
    input  wire                         stop,
    output wire                         job_end,
    output wire                         job_ok,
    output wire [`CEU_SAVE_BYTES_W-1:0] job_bytes,
    output wire                         busy,

    // Fault report
    output wire                   fault_valid,
    output wire [`CEU_FREP_W-1:0] fault_report,

    // Warp table
    input wire [                              WARPS-1:0] warp_valid,
    input wire [                   WARPS*`CEU_CTX_W-1:0] warp_ctx,
    input wire [                  WARPS*`CEU_NBLK_W-1:0] warp_blocks,
    input wire [WARPS*`CEU_MAP_ENTRIES*`CEU_BLOCK_W-1:0] warp_map,
    input wire [                           WARPS*16-1:0] warp_tag,
    input wire [                            WARPS*4-1:0] warp_wg,
    input wire [                              WARPS-1:0] head_valid,
    input wire [                    WARPS*`CEU_PC_W-1:0] head_pc,
    input wire [                    WARPS*`CEU_PC_W-1:0] warp_pc,

    // SIMT control read port
    output wire                     st_rd_valid,
    input  wire                     st_rd_ready,
    output wire [  `CEU_SLOT_W-1:0] st_rd_slot,
    input  wire                     st_rd_done,
    input  wire [`CEU_CHANNELS-1:0] st_active,
    input  wire [             63:0] st_preds,
    input  wire [              4:0] st_depth,
    input  wire [             15:0] st_loop,
    input  wire [             15:0] st_else,
    input  wire [            255:0] st_entry,
    input  wire [            255:0] st_other,
    input  wire                     st_bar,
    input  wire [    `CEU_PC_W-1:0] st_bar_pc,

    // Register save reads
    output wire                             sv_rd_req,
    output wire [                      1:0] sv_rd_bank,
    output wire [           `CEU_ROW_W-1:0] sv_rd_row,
    input  wire                             sv_rd_gnt,
    input  wire [`CEU_BANKS*`CEU_VEC_W-1:0] rf_rd_data,

    // Image writes
    output wire                       cs_wr_cmd_valid,
    input  wire                       cs_wr_cmd_ready,
    output wire [ `CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag,
    output wire [`CEU_AXI_ADDR_W-1:0] cs_wr_cmd_addr,
    output wire [    `CEU_LINE_W-1:0] cs_wr_cmd_data,
    output wire [     `CEU_CTX_W-1:0] cs_wr_cmd_ctx,
    input  wire                       cs_wr_rsp_valid,
    // Tags above the table and the EXOKAY bit are never seen
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    input  wire [                1:0] cs_wr_rsp_resp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam SLOT_W = `CEU_SLOT_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam PC_W = `CEU_PC_W;
  localparam NBLK_W = `CEU_NBLK_W;
  localparam BLOCK_W = `CEU_BLOCK_W;
  localparam MAP_ENTRIES = `CEU_MAP_ENTRIES;
  localparam ROW_W = `CEU_ROW_W;
  localparam VEC_W = `CEU_VEC_W;
  localparam ADDR_W = `CEU_AXI_ADDR_W;
  localparam AXI_TAG_W = `CEU_AXI_TAG_W;
  localparam BYTES_W = `CEU_SAVE_BYTES_W;
  localparam WG_W = 4;
  localparam DTAG_W = 16;
  localparam REG_W = `CEU_REG_W;

  // Image sizes: 16 records of up to 32 blocks, 2081 lines at most
  localparam RECORDS = 16;
  localparam COUNT_W = 5;
  localparam TOTAL_W = 9;
  localparam INFLIGHT_W = TAG_INDEX_W + 1;

  // Record: first line, slot, blocks, first of its workgroup, live warps of the workgroup
  localparam REC_W = LINE_W + SLOT_W + NBLK_W + 1 + COUNT_W;

  // Walk states
  localparam [1:0] WALK_PICK = 2'd0;
  localparam [1:0] WALK_COUNT = 2'd1;
  localparam [1:0] WALK_EMIT = 2'd2;
  localparam [1:0] WALK_DONE = 2'd3;

  localparam [LINE_W-1:0] LINE_TWO = 2;
  localparam [INFLIGHT_W-1:0] INFLIGHT_ZERO = {INFLIGHT_W{1'b0}};
  localparam [DATA_COUNT_W-1:0] DATA_FULL = DATA_DEPTH[DATA_COUNT_W-1:0];

  // Lowest set bit of a slot mask
  function [SLOT_W-1:0] lowest_slot;
    input [WARPS-1:0] mask;
    integer bit_index;
    begin
      lowest_slot = {SLOT_W{1'b0}};
      for (bit_index = WARPS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (mask[bit_index]) begin
          lowest_slot = bit_index[SLOT_W-1:0];
        end
      end
    end
  endfunction

  function [COUNT_W-1:0] count_ones;
    input [WARPS-1:0] mask;
    integer bit_index;
    begin
      count_ones = {COUNT_W{1'b0}};
      for (bit_index = 0; bit_index < WARPS; bit_index = bit_index + 1) begin
        count_ones = count_ones + {{(COUNT_W - 1) {1'b0}}, mask[bit_index]};
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------

  reg active_reg;
  reg halt_reg;
  reg [CTX_W-1:0] ctx_reg;
  reg [ADDR_W-1:0] base_reg;
  reg error_seen_reg;

  wire rsp_error = cs_wr_rsp_valid && cs_wr_rsp_resp[1];
  wire run = active_reg && !halt_reg && !stop && !rsp_error;
  wire clear;

  // Slots of the job's context
  wire [WARPS-1:0] start_live;
  genvar slot;
  generate
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_live
      assign start_live[slot] = warp_valid[slot] && (warp_ctx[CTX_W*slot+:CTX_W] == start_ctx);
    end
  endgenerate

  // Track the job and its halt
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      halt_reg   <= 1'b0;
      ctx_reg    <= {CTX_W{1'b0}};
      base_reg   <= {ADDR_W{1'b0}};
    end else if (start) begin
      active_reg <= 1'b1;
      halt_reg   <= 1'b0;
      ctx_reg    <= start_ctx;
      base_reg   <= start_base;
    end else if (job_end) begin
      active_reg <= 1'b0;
      halt_reg   <= 1'b0;
    end else if (active_reg && (stop || rsp_error)) begin
      halt_reg <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Warp walk in image order
  // ---------------------------------------------------------------------

  reg [1:0] walk_state_reg;
  reg [WARPS-1:0] remaining_reg;
  reg [WG_W-1:0] group_wg_reg;
  reg [WARPS-1:0] group_left_reg;
  reg [COUNT_W-1:0] group_warps_reg;
  reg group_first_reg;
  reg [COUNT_W-1:0] record_count_reg;
  reg [COUNT_W-1:0] group_count_reg;
  reg [TOTAL_W-1:0] block_total_reg;
  reg [RECORDS*NBLK_W-1:0] dir_reg;
  reg [RECORDS-1:0] first_bits_reg;
  reg [LINE_W-1:0] record_line_reg;

  wire [WARPS-1:0] group_match;
  generate
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_group
      assign group_match[slot] = (warp_wg[WG_W*slot+:WG_W] == group_wg_reg);
    end
  endgenerate

  wire [WARPS-1:0] group_left = remaining_reg & group_match;
  wire [SLOT_W-1:0] pick_slot = lowest_slot(remaining_reg);
  wire [SLOT_W-1:0] emit_slot = lowest_slot(group_left_reg);
  wire [WARPS-1:0] emit_mask = {{(WARPS - 1) {1'b0}}, 1'b1} << emit_slot;
  wire [NBLK_W-1:0] emit_blocks = warp_blocks[NBLK_W*emit_slot+:NBLK_W];
  wire [LINE_W-1:0] emit_lines = {{(LINE_W - NBLK_W - 3) {1'b0}}, emit_blocks, 3'b000} + LINE_TWO;
  wire record_room;
  wire emit = run && (walk_state_reg == WALK_EMIT) && record_room;
  wire [REC_W-1:0] emit_record = {
    record_line_reg, emit_slot, emit_blocks, group_first_reg, group_warps_reg
  };

  // Step through workgroups by lowest slot, then their warps by slot
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      walk_state_reg   <= WALK_DONE;
      remaining_reg    <= {WARPS{1'b0}};
      group_wg_reg     <= {WG_W{1'b0}};
      group_left_reg   <= {WARPS{1'b0}};
      group_warps_reg  <= {COUNT_W{1'b0}};
      group_first_reg  <= 1'b0;
      record_count_reg <= {COUNT_W{1'b0}};
      group_count_reg  <= {COUNT_W{1'b0}};
      block_total_reg  <= {TOTAL_W{1'b0}};
      dir_reg          <= {(RECORDS * NBLK_W) {1'b0}};
      first_bits_reg   <= {RECORDS{1'b0}};
      record_line_reg  <= {{(LINE_W - 1) {1'b0}}, 1'b1};
    end else if (start) begin
      walk_state_reg <= WALK_PICK;
      remaining_reg  <= start_live;
    end else if (run) begin
      case (walk_state_reg)
        WALK_PICK: begin
          if (remaining_reg == {WARPS{1'b0}}) begin
            walk_state_reg <= WALK_DONE;
          end else begin
            group_wg_reg   <= warp_wg[WG_W*pick_slot+:WG_W];
            walk_state_reg <= WALK_COUNT;
          end
        end
        WALK_COUNT: begin
          group_left_reg  <= group_left;
          group_warps_reg <= count_ones(group_left);
          group_first_reg <= 1'b1;
          group_count_reg <= group_count_reg + 1'b1;
          walk_state_reg  <= WALK_EMIT;
        end
        WALK_EMIT: begin
          if (record_room) begin
            remaining_reg <= remaining_reg & ~emit_mask;
            group_left_reg <= group_left_reg & ~emit_mask;
            group_first_reg <= 1'b0;
            record_count_reg <= record_count_reg + 1'b1;
            block_total_reg <= block_total_reg + {{(TOTAL_W - NBLK_W) {1'b0}}, emit_blocks};
            dir_reg[NBLK_W*record_count_reg[3:0]+:NBLK_W] <= emit_blocks;
            first_bits_reg[record_count_reg[3:0]] <= group_first_reg;
            record_line_reg <= record_line_reg + emit_lines;
            if ((group_left_reg & ~emit_mask) == {WARPS{1'b0}}) begin
              walk_state_reg <= WALK_PICK;
            end
          end
        end
        default: begin
          walk_state_reg <= WALK_DONE;
        end
      endcase
    end
  end

  wire walk_done = (walk_state_reg == WALK_DONE);

  // Queue every record for the state reader and for the register reader
  wire [REC_W-1:0] state_rec;
  wire state_rec_empty;
  wire state_rec_full;
  wire state_rec_pop;
  wire [REC_W-1:0] reg_rec;
  wire reg_rec_empty;
  wire reg_rec_full;
  wire reg_rec_pop;
  // Occupancy is read through empty and full
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] state_rec_count;
  wire [1:0] reg_rec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign record_room = !state_rec_full && !reg_rec_full;

  ceu_ctxsave_fifo #(
      .WIDTH  (REC_W),
      .DEPTH  (2),
      .PTR_W  (1),
      .COUNT_W(2)
  ) u_state_rec (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (emit),
      .push_data(emit_record),
      .pop      (state_rec_pop),
      .head_data(state_rec),
      .empty    (state_rec_empty),
      .full     (state_rec_full),
      .count    (state_rec_count)
  );

  ceu_ctxsave_fifo #(
      .WIDTH  (REC_W),
      .DEPTH  (2),
      .PTR_W  (1),
      .COUNT_W(2)
  ) u_reg_rec (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (emit),
      .push_data(emit_record),
      .pop      (reg_rec_pop),
      .head_data(reg_rec),
      .empty    (reg_rec_empty),
      .full     (reg_rec_full),
      .count    (reg_rec_count)
  );

  // ---------------------------------------------------------------------
  // State lines
  // ---------------------------------------------------------------------

  wire [LINE_W-1:0] state_rec_line;
  wire [SLOT_W-1:0] state_rec_slot;
  wire [NBLK_W-1:0] state_rec_blocks;
  // The first flag goes to the header only
  /* verilator lint_off UNUSEDSIGNAL */
  wire state_rec_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COUNT_W-1:0] state_rec_wg_warps;

  assign {state_rec_line, state_rec_slot, state_rec_blocks, state_rec_first, state_rec_wg_warps} =
      state_rec;

  reg st_rd_valid_reg;
  reg [SLOT_W-1:0] st_rd_slot_reg;
  reg st_wait_reg;
  reg [LINE_W-1:0] state_line_reg;
  reg [NBLK_W-1:0] state_blocks_reg;
  reg [COUNT_W-1:0] state_wg_warps_reg;
  reg line_a_pending_reg;
  reg line_b_pending_reg;
  reg [VEC_W-1:0] line_a_reg;
  reg [VEC_W-1:0] line_b_reg;

  wire state_issue = run && !st_rd_valid_reg && !st_wait_reg && !line_a_pending_reg &&
      !line_b_pending_reg && !state_rec_empty;
  wire state_capture = st_wait_reg && st_rd_done;
  wire take_line_a;
  wire take_line_b;

  assign state_rec_pop = state_issue;

  // Resume PC: the BAR of a waiting warp, else the head, else the fetch PC
  wire [PC_W-1:0] resume_pc = st_bar ? st_bar_pc :
      head_valid[st_rd_slot_reg] ? head_pc[PC_W*st_rd_slot_reg+:PC_W] :
      warp_pc[PC_W*st_rd_slot_reg+:PC_W];

  reg [VEC_W-1:0] line_a_next;
  reg [VEC_W-1:0] line_b_next;

  // Assemble the two state lines
  always @* begin
    line_a_next = {VEC_W{1'b0}};
    line_a_next[`CEU_SS_PC] = resume_pc;
    line_a_next[`CEU_SS_ACTIVE] = st_active;
    line_a_next[`CEU_SS_TAG] = warp_tag[DTAG_W*st_rd_slot_reg+:DTAG_W];
    line_a_next[`CEU_SS_PREDS] = st_preds;
    line_a_next[`CEU_SS_DEPTH] = {3'b000, st_depth};
    line_a_next[`CEU_SS_BLOCKS] = {2'b00, state_blocks_reg};
    line_a_next[`CEU_SS_WG_WARPS] = {3'b000, state_wg_warps_reg};
    line_a_next[`CEU_SS_LOOP] = st_loop;
    line_a_next[`CEU_SS_ELSE] = st_else;
    line_b_next = {VEC_W{1'b0}};
    line_b_next[`CEU_SS_ENTRY] = st_entry;
    line_b_next[`CEU_SS_OTHER] = st_other;
  end

  // Read the slot's SIMT state, one record at a time
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      st_rd_valid_reg    <= 1'b0;
      st_rd_slot_reg     <= {SLOT_W{1'b0}};
      st_wait_reg        <= 1'b0;
      state_line_reg     <= {LINE_W{1'b0}};
      state_blocks_reg   <= {NBLK_W{1'b0}};
      state_wg_warps_reg <= {COUNT_W{1'b0}};
      line_a_pending_reg <= 1'b0;
      line_b_pending_reg <= 1'b0;
    end else begin
      if (state_issue) begin
        st_rd_valid_reg    <= 1'b1;
        st_rd_slot_reg     <= state_rec_slot;
        state_line_reg     <= state_rec_line;
        state_blocks_reg   <= state_rec_blocks;
        state_wg_warps_reg <= state_rec_wg_warps;
      end else if (st_rd_valid_reg && st_rd_ready) begin
        st_rd_valid_reg <= 1'b0;
        st_wait_reg     <= 1'b1;
      end else if (state_capture) begin
        st_wait_reg        <= 1'b0;
        line_a_pending_reg <= 1'b1;
        line_b_pending_reg <= 1'b1;
      end else begin
        if (take_line_a) begin
          line_a_pending_reg <= 1'b0;
        end
        if (take_line_b) begin
          line_b_pending_reg <= 1'b0;
        end
      end
    end
  end

  // Hold the captured lines
  always @(posedge clk) begin
    if (state_capture) begin
      line_a_reg <= line_a_next;
      line_b_reg <= line_b_next;
    end
  end

  assign st_rd_valid = st_rd_valid_reg;
  assign st_rd_slot  = st_rd_slot_reg;

  // ---------------------------------------------------------------------
  // Register lines
  // ---------------------------------------------------------------------

  wire [LINE_W-1:0] reg_rec_line;
  wire [SLOT_W-1:0] reg_rec_slot;
  wire [NBLK_W-1:0] reg_rec_blocks;
  // The register reader needs neither workgroup field
  /* verilator lint_off UNUSEDSIGNAL */
  wire reg_rec_first;
  wire [COUNT_W-1:0] reg_rec_wg_warps;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {reg_rec_line, reg_rec_slot, reg_rec_blocks, reg_rec_first, reg_rec_wg_warps} = reg_rec;

  reg sv_rd_req_reg;
  reg [1:0] sv_rd_bank_reg;
  reg [ROW_W-1:0] sv_rd_row_reg;
  reg [LINE_W-1:0] req_line_reg;
  reg [REG_W-1:0] reg_index_reg;
  reg [DATA_COUNT_W-1:0] reserved_reg;
  reg land_early_valid_reg;
  reg [1:0] land_early_bank_reg;
  reg [LINE_W-1:0] land_early_line_reg;
  reg land_valid_reg;
  reg [1:0] land_bank_reg;
  reg [LINE_W-1:0] land_line_reg;

  wire data_pop;
  wire granted = sv_rd_req_reg && sv_rd_gnt;
  wire [REG_W:0] reg_count = {reg_rec_blocks, 3'b000};
  wire reg_last = ({1'b0, reg_index_reg} + 1'b1) == reg_count;
  wire reg_none = (reg_rec_blocks == {NBLK_W{1'b0}});
  wire reg_load = run && (!sv_rd_req_reg || sv_rd_gnt) && !reg_rec_empty && !reg_none &&
      (reserved_reg != DATA_FULL);
  wire reg_skip = run && !reg_rec_empty && reg_none;

  assign reg_rec_pop = reg_skip || (reg_load && reg_last);

  // Bank by register and slot, row by block map entry
  wire [MAP_ENTRIES*BLOCK_W-1:0] reg_map = warp_map[MAP_ENTRIES*BLOCK_W*reg_rec_slot+:MAP_ENTRIES*BLOCK_W];
  wire [BLOCK_W-1:0] reg_block = reg_map[BLOCK_W*reg_index_reg[7:3]+:BLOCK_W];
  wire [1:0] reg_bank = reg_index_reg[1:0] + reg_rec_slot[1:0];
  wire [LINE_W-1:0] reg_line = reg_rec_line + {{(LINE_W - REG_W) {1'b0}}, reg_index_reg} + LINE_TWO;

  // Request registers in order, each with a reserved data entry
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      sv_rd_req_reg  <= 1'b0;
      sv_rd_bank_reg <= 2'b00;
      sv_rd_row_reg  <= {ROW_W{1'b0}};
      req_line_reg   <= {LINE_W{1'b0}};
      reg_index_reg  <= {REG_W{1'b0}};
    end else if (reg_load) begin
      sv_rd_req_reg  <= 1'b1;
      sv_rd_bank_reg <= reg_bank;
      sv_rd_row_reg  <= {reg_block, reg_index_reg[2]};
      req_line_reg   <= reg_line;
      reg_index_reg  <= reg_last ? {REG_W{1'b0}} : reg_index_reg + 1'b1;
    end else if (granted) begin
      sv_rd_req_reg <= 1'b0;
    end
  end

  // Count reserved entries
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      reserved_reg <= {DATA_COUNT_W{1'b0}};
    end else begin
      reserved_reg <= reserved_reg + {{(DATA_COUNT_W - 1) {1'b0}}, reg_load} -
          {{(DATA_COUNT_W - 1) {1'b0}}, data_pop};
    end
  end

  // Follow each granted read to its data, two cycles later
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      land_early_valid_reg <= 1'b0;
      land_early_bank_reg  <= 2'b00;
      land_early_line_reg  <= {LINE_W{1'b0}};
      land_valid_reg       <= 1'b0;
      land_bank_reg        <= 2'b00;
      land_line_reg        <= {LINE_W{1'b0}};
    end else begin
      land_early_valid_reg <= granted;
      land_early_bank_reg  <= sv_rd_bank_reg;
      land_early_line_reg  <= req_line_reg;
      land_valid_reg       <= land_early_valid_reg;
      land_bank_reg        <= land_early_bank_reg;
      land_line_reg        <= land_early_line_reg;
    end
  end

  assign sv_rd_req  = sv_rd_req_reg;
  assign sv_rd_bank = sv_rd_bank_reg;
  assign sv_rd_row  = sv_rd_row_reg;

  // Queue landed lines with their line numbers
  wire [VEC_W-1:0] land_data = rf_rd_data[VEC_W*land_bank_reg+:VEC_W];
  wire [VEC_W-1:0] data_head;
  wire [LINE_W-1:0] data_head_line;
  wire data_empty;
  // Reservations keep both queues from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_full;
  wire line_full;
  wire line_empty;
  wire [DATA_COUNT_W-1:0] data_count;
  wire [DATA_COUNT_W-1:0] line_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ceu_ctxsave_fifo #(
      .WIDTH  (VEC_W),
      .DEPTH  (DATA_DEPTH),
      .PTR_W  (DATA_PTR_W),
      .COUNT_W(DATA_COUNT_W)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (land_valid_reg),
      .push_data(land_data),
      .pop      (data_pop),
      .head_data(data_head),
      .empty    (data_empty),
      .full     (data_full),
      .count    (data_count)
  );

  ceu_ctxsave_fifo #(
      .WIDTH  (LINE_W),
      .DEPTH  (DATA_DEPTH),
      .PTR_W  (DATA_PTR_W),
      .COUNT_W(DATA_COUNT_W)
  ) u_data_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (land_valid_reg),
      .push_data(land_line_reg),
      .pop      (data_pop),
      .head_data(data_head_line),
      .empty    (line_empty),
      .full     (line_full),
      .count    (line_count)
  );

  // ---------------------------------------------------------------------
  // Header line
  // ---------------------------------------------------------------------

  wire [BYTES_W-1:0] image_bytes = {block_total_reg, 9'd0} + {{(BYTES_W - COUNT_W - 7) {1'b0}}, record_count_reg, 7'd0} + 18'd64;

  reg [VEC_W-1:0] header_line;
  integer record;

  always @* begin
    header_line = {VEC_W{1'b0}};
    header_line[`CEU_SH_FORMAT] = `CEU_SAVE_FORMAT;
    header_line[`CEU_SH_CTX] = {{(8 - CTX_W) {1'b0}}, ctx_reg};
    header_line[`CEU_SH_WGS] = {3'b000, group_count_reg};
    header_line[`CEU_SH_WARPS] = {3'b000, record_count_reg};
    header_line[`CEU_SH_BLOCKS] = {7'd0, block_total_reg};
    header_line[`CEU_SH_BYTES] = {14'd0, image_bytes};
    for (record = 0; record < RECORDS; record = record + 1) begin
      header_line[128+8*record+:8] = {2'b00, dir_reg[NBLK_W*record+:NBLK_W]};
    end
    header_line[`CEU_SH_FIRST] = first_bits_reg;
  end

  // ---------------------------------------------------------------------
  // Write commands
  // ---------------------------------------------------------------------

  reg out_valid_reg;
  reg [TAG_INDEX_W-1:0] out_tag_reg;
  reg [ADDR_W-1:0] out_addr_reg;
  reg [VEC_W-1:0] out_data_reg;
  reg [TAG_INDEX_W-1:0] next_tag_reg;
  reg [TAGS-1:0] tag_busy_reg;
  reg [INFLIGHT_W-1:0] inflight_reg;
  reg header_sent_reg;

  wire rsp_taken = cs_wr_rsp_valid && active_reg;
  wire [TAG_INDEX_W-1:0] rsp_index = cs_wr_rsp_tag[TAG_INDEX_W-1:0];
  wire header_ready = walk_done && !header_sent_reg;
  wire pick_a = line_a_pending_reg;
  wire pick_b = !line_a_pending_reg && line_b_pending_reg;
  wire pick_data = !line_a_pending_reg && !line_b_pending_reg && !data_empty;
  wire pick_header = !line_a_pending_reg && !line_b_pending_reg && data_empty && header_ready;
  wire out_free = !out_valid_reg || cs_wr_cmd_ready;
  wire issue = run && out_free && !tag_busy_reg[next_tag_reg] &&
      (pick_a || pick_b || pick_data || pick_header);

  assign take_line_a = issue && pick_a;
  assign take_line_b = issue && pick_b;
  assign data_pop = issue && pick_data;

  reg [ VEC_W-1:0] issue_data;
  reg [LINE_W-1:0] issue_line;

  // Choose the state lines first, then registers, then the header
  always @* begin
    if (pick_a) begin
      issue_data = line_a_reg;
      issue_line = state_line_reg;
    end else if (pick_b) begin
      issue_data = line_b_reg;
      issue_line = state_line_reg + 1'b1;
    end else if (pick_data) begin
      issue_data = data_head;
      issue_line = data_head_line;
    end else begin
      issue_data = header_line;
      issue_line = {LINE_W{1'b0}};
    end
  end

  wire [ADDR_W-1:0] issue_addr = base_reg + {{(ADDR_W - LINE_W - 6) {1'b0}}, issue_line, 6'd0};

  // Hold the command until the master takes it
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid_reg   <= 1'b0;
      out_tag_reg     <= {TAG_INDEX_W{1'b0}};
      out_addr_reg    <= {ADDR_W{1'b0}};
      header_sent_reg <= 1'b0;
    end else if (issue) begin
      out_valid_reg <= 1'b1;
      out_tag_reg   <= next_tag_reg;
      out_addr_reg  <= issue_addr;
      if (pick_header) begin
        header_sent_reg <= 1'b1;
      end
    end else if (cs_wr_cmd_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      out_data_reg <= issue_data;
    end
  end

  // Tags go out in turn. A tag still outstanding after a full turn holds the
  // stream until its response, because responses return out of order.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      next_tag_reg <= {TAG_INDEX_W{1'b0}};
      tag_busy_reg <= {TAGS{1'b0}};
      inflight_reg <= INFLIGHT_ZERO;
    end else begin
      if (issue) begin
        next_tag_reg <= next_tag_reg + 1'b1;
        tag_busy_reg[next_tag_reg] <= 1'b1;
      end
      if (rsp_taken) begin
        tag_busy_reg[rsp_index] <= 1'b0;
      end
      inflight_reg <= inflight_reg + {{(INFLIGHT_W - 1) {1'b0}}, issue} -
          {{(INFLIGHT_W - 1) {1'b0}}, rsp_taken};
    end
  end

  assign cs_wr_cmd_valid = out_valid_reg;
  assign cs_wr_cmd_tag   = {{(AXI_TAG_W - TAG_INDEX_W) {1'b0}}, out_tag_reg};
  assign cs_wr_cmd_addr  = out_addr_reg;
  assign cs_wr_cmd_data  = out_data_reg;
  assign cs_wr_cmd_ctx   = ctx_reg;

  // ---------------------------------------------------------------------
  // Write errors
  // ---------------------------------------------------------------------

  wire [LINE_W-1:0] error_line;
  wire first_error = rsp_error && active_reg && !error_seen_reg;
  reg error_read_reg;
  reg fault_valid_reg;
  reg [ADDR_W-1:0] fault_addr_reg;

  // Line of every tag in flight
  ceu_ram_1r1w #(
      .DEPTH (TAGS),
      .WIDTH (LINE_W),
      .ADDR_W(TAG_INDEX_W)
  ) u_tag_line (
      .clk    (clk),
      .wr_en  (issue),
      .wr_addr(next_tag_reg),
      .wr_data(issue_line),
      .rd_en  (first_error),
      .rd_addr(rsp_index),
      .rd_data(error_line)
  );

  // Report the first failing line once
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      error_seen_reg  <= 1'b0;
      error_read_reg  <= 1'b0;
      fault_valid_reg <= 1'b0;
      fault_addr_reg  <= {ADDR_W{1'b0}};
    end else begin
      if (first_error) begin
        error_seen_reg <= 1'b1;
      end
      error_read_reg  <= first_error;
      fault_valid_reg <= error_read_reg;
      if (error_read_reg) begin
        fault_addr_reg <= base_reg + {{(ADDR_W - LINE_W - 6) {1'b0}}, error_line, 6'd0};
      end
    end
  end

  reg [`CEU_FREP_W-1:0] report;

  always @* begin
    report = {`CEU_FREP_W{1'b0}};
    report[`CEU_FREP_CODE] = `CEU_FAULT_SAVE;
    report[`CEU_FREP_CTX] = ctx_reg;
    report[`CEU_FREP_ADDR] = fault_addr_reg;
  end

  assign fault_valid  = fault_valid_reg;
  assign fault_report = report;

  // ---------------------------------------------------------------------
  // Job end
  // ---------------------------------------------------------------------

  wire answered = !out_valid_reg && (inflight_reg == INFLIGHT_ZERO) && !sv_rd_req_reg &&
      !land_early_valid_reg && !land_valid_reg && !st_rd_valid_reg && !st_wait_reg &&
      !error_read_reg && !fault_valid_reg;
  wire written = walk_done && header_sent_reg && state_rec_empty && reg_rec_empty &&
      !line_a_pending_reg && !line_b_pending_reg && data_empty;

  assign job_end = active_reg && answered && (halt_reg || written);
  assign job_ok = job_end && !halt_reg;
  assign job_bytes = image_bytes;
  assign busy = active_reg;
  assign clear = job_end;

endmodule
