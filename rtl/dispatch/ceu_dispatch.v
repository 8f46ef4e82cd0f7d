// Dispatch and warp table

`include "ceu_defs.vh"

module ceu_dispatch (
    input wire clk,
    input wire rst_n,

    // Dispatch stream
    input  wire         s_dispatch_tvalid,
    output wire         s_dispatch_tready,
    input  wire [127:0] s_dispatch_tdata,
    input  wire         s_dispatch_tlast,

    // Completion stream
    output wire                   m_done_tvalid,
    input  wire                   m_done_tready,
    output wire [`CEU_DONE_W-1:0] m_done_tdata,

    // Quotas and context state
    input wire [         `CEU_CONTEXTS*5-1:0] cfg_quota_warps,
    input wire [         `CEU_CONTEXTS*9-1:0] cfg_quota_blocks,
    input wire [         `CEU_CONTEXTS*2-1:0] ctx_state,
    input wire [`CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,
    input wire [           `CEU_CONTEXTS-1:0] ctx_drain_kill,

    // Register file write ports, writer b on bank b
    output wire [              `CEU_BANKS-1:0] rf_wr_valid,
    input  wire [              `CEU_BANKS-1:0] rf_wr_ready,
    output wire [            `CEU_BANKS*2-1:0] rf_wr_bank,
    output wire [   `CEU_BANKS*`CEU_ROW_W-1:0] rf_wr_row,
    output wire [   `CEU_BANKS*`CEU_VEC_W-1:0] rf_wr_data,
    output wire [`CEU_BANKS*`CEU_CHANNELS-1:0] rf_wr_mask,

    // Launch
    output wire                     launch_valid,
    output wire [  `CEU_SLOT_W-1:0] launch_slot,
    output wire [    `CEU_PC_W-1:0] launch_pc,
    output wire [`CEU_CHANNELS-1:0] launch_mask,
    output wire                     launch_restore,

    // Warp table
    output wire [            `CEU_WARPS-1:0] warp_valid,
    output wire [ `CEU_WARPS*`CEU_CTX_W-1:0] warp_ctx,
    output wire [`CEU_WARPS*`CEU_NBLK_W-1:0] warp_blocks,
    output wire [            `CEU_MAP_W-1:0] warp_map,
    output wire [         `CEU_WARPS*16-1:0] warp_tag,
    output wire [`CEU_WARPS*`CEU_SLOT_W-1:0] warp_wg,

    // Barriers, exit and free
    input  wire                     bar_arrive_valid,
    input  wire [  `CEU_SLOT_W-1:0] bar_arrive_slot,
    output wire [   `CEU_WARPS-1:0] bar_release,
    input  wire [`CEU_CONTEXTS-1:0] bar_withdraw,
    input  wire                     exit_valid,
    input  wire [  `CEU_SLOT_W-1:0] exit_slot,
    input  wire [   `CEU_WARPS-1:0] sb_idle,
    output wire                     free_valid,
    output wire [  `CEU_SLOT_W-1:0] free_slot,

    // Context status
    output wire [  `CEU_CONTEXTS-1:0] ctx_live,
    output wire [  `CEU_CONTEXTS-1:0] ctx_header,
    output wire [`CEU_CONTEXTS*5-1:0] ctx_headroom_warps,
    output wire [`CEU_CONTEXTS*9-1:0] ctx_headroom_blocks,
    output wire [  `CEU_CONTEXTS-1:0] drop_pulse,
    output wire [  `CEU_CONTEXTS-1:0] retire_pulse,
    output wire [  `CEU_CONTEXTS-1:0] disp_quiet,

    // Save engine: end of a save
    input wire [`CEU_CONTEXTS-1:0] cs_save_done,

    // Save engine: reservation of a resume
    input  wire                     rs_resv_valid,
    output wire                     rs_resv_ready,
    input  wire [   `CEU_CTX_W-1:0] rs_resv_ctx,
    input  wire [              4:0] rs_resv_warps,
    input  wire [              8:0] rs_resv_blocks,
    output wire [`CEU_CONTEXTS-1:0] rs_resv_whole,

    // Save engine: placement of restored warps
    input  wire                   rs_place_valid,
    output wire                   rs_place_ready,
    input  wire [ `CEU_CTX_W-1:0] rs_place_ctx,
    input  wire [            5:0] rs_place_blocks,
    input  wire                   rs_place_first,
    input  wire [            4:0] rs_place_wg_warps,
    output wire                   rs_slot_valid,
    output wire [`CEU_SLOT_W-1:0] rs_slot,

    // Save engine: restored registers
    input  wire                   rs_reg_valid,
    output wire                   rs_reg_ready,
    input  wire [`CEU_SLOT_W-1:0] rs_reg_slot,
    input  wire [            7:0] rs_reg_index,
    input  wire [ `CEU_VEC_W-1:0] rs_reg_data,

    // Save engine: launch of restored warps
    input  wire                     rs_launch_valid,
    output wire                     rs_launch_ready,
    input  wire [  `CEU_SLOT_W-1:0] rs_launch_slot,
    input  wire [    `CEU_PC_W-1:0] rs_launch_pc,
    input  wire [`CEU_CHANNELS-1:0] rs_launch_mask,
    input  wire [             15:0] rs_launch_tag,

    // Fault report and launch retire event
    output wire                   fault_valid,
    output wire [`CEU_FREP_W-1:0] fault_report,
    output wire                   ret_valid,
    output wire [ `CEU_RET_W-1:0] ret_bus
);

  // Register the block's reset at its edge
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  localparam WARPS = `CEU_WARPS;
  localparam CTXS = `CEU_CONTEXTS;
  localparam SLOT_W = `CEU_SLOT_W;
  localparam CTX_W = `CEU_CTX_W;
  localparam BLOCK_W = `CEU_BLOCK_W;
  localparam NBLK_W = `CEU_NBLK_W;
  localparam PST_W = `CEU_PST_W;
  localparam QWARP_W = 5;
  localparam QBLK_W = 9;
  localparam NEED_W = 11;
  localparam BEAT_DATA_W = 128;
  localparam [NBLK_W-1:0] MAX_BLOCKS = `CEU_MAP_ENTRIES;
  localparam [QWARP_W-1:0] WARP_COUNT = `CEU_WARPS;

  // Lowest set bit of a 16-bit vector
  function [3:0] lowest_set;
    input [15:0] bits;
    integer i;
    begin
      lowest_set = 4'd0;
      for (i = 15; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          lowest_set = i[3:0];
        end
      end
    end
  endfunction

  // Blocks of a whole workgroup, with a warp count of zero read as one
  function [10:0] group_need;
    input [4:0] warps;
    input [5:0] blocks;
    begin
      group_need = {6'd0, (warps == 5'd0) ? 5'd1 : warps} * {5'd0, blocks};
    end
  endfunction

  // Input buffer
  reg  [   BEAT_DATA_W:0] fifo_data_reg    [     0:1];
  reg                     fifo_wr_ptr_reg;
  reg                     fifo_rd_ptr_reg;
  reg  [             1:0] fifo_count_reg;
  reg                     field_ptr_reg;
  reg                     header_ptr_reg;
  reg  [      NEED_W-1:0] fifo_need_reg    [     0:1];
  wire                    fifo_push;
  wire                    fifo_pop;
  wire                    head_valid;
  wire [ BEAT_DATA_W-1:0] head_data;
  wire                    head_last;

  // Open workgroup
  reg                     wg_open_reg;
  reg                     wg_cancel_reg;
  reg  [       CTX_W-1:0] wg_ctx_reg;
  reg  [      NBLK_W-1:0] wg_blocks_reg;
  reg  [     QWARP_W-1:0] wg_left_reg;
  reg  [      SLOT_W-1:0] wg_bar_reg;
  reg  [      NEED_W-1:0] pend_blocks_reg;

  // Warp table
  reg  [       WARPS-1:0] slot_busy_reg;
  reg  [       WARPS-1:0] slot_live_reg;
  reg  [       WARPS-1:0] slot_ended_reg;
  reg  [       WARPS-1:0] slot_saved_reg;
  reg  [ WARPS*CTX_W-1:0] slot_ctx_reg;
  reg  [WARPS*NBLK_W-1:0] slot_blocks_reg;
  reg  [WARPS*SLOT_W-1:0] slot_bar_reg;
  reg  [    WARPS*16-1:0] slot_tag_reg;

  // Per-context usage
  reg  [     QWARP_W-1:0] live_warps_reg   [0:CTXS-1];
  reg  [      QBLK_W-1:0] held_blocks_reg  [0:CTXS-1];

  // Quota fault
  reg                     fault_valid_reg;
  reg  [ `CEU_FREP_W-1:0] fault_report_reg;

  // Buffer the stream so that tready comes from a register
  assign s_dispatch_tready = rst_n_reg && (fifo_count_reg != 2'd2);
  assign fifo_push = s_dispatch_tvalid && s_dispatch_tready;
  assign head_valid = fifo_count_reg != 2'd0;
  assign head_data = fifo_data_reg[fifo_rd_ptr_reg][BEAT_DATA_W-1:0];
  assign head_last = fifo_data_reg[fifo_rd_ptr_reg][BEAT_DATA_W];

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_data_reg[fifo_wr_ptr_reg] <= {s_dispatch_tlast, s_dispatch_tdata};
    end
  end

  always @(posedge clk) begin
    if (!rst_n_reg) begin
      fifo_wr_ptr_reg <= 1'b0;
      fifo_rd_ptr_reg <= 1'b0;
      fifo_count_reg  <= 2'd0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_reg <= ~fifo_wr_ptr_reg;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_reg <= ~fifo_rd_ptr_reg;
      end
      fifo_count_reg <= fifo_count_reg + {1'b0, fifo_push} - {1'b0, fifo_pop};
    end
  end

  // Keep more copies of the read pointer
  // The copy for the header fields drives only the few bits of the header
  // decision, while the data's drives every bit, and a third copy drives only
  // the context of ctx_header. The blocks of a workgroup are multiplied out
  // as the beat is written.
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      field_ptr_reg  <= 1'b0;
      header_ptr_reg <= 1'b0;
    end else if (fifo_pop) begin
      field_ptr_reg  <= ~field_ptr_reg;
      header_ptr_reg <= ~header_ptr_reg;
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_need_reg[fifo_wr_ptr_reg] <=
          group_need(s_dispatch_tdata[`CEU_DH_WARPS], s_dispatch_tdata[`CEU_DH_BLOCKS]);
    end
  end

  // Usage totals and free resources
  // Claims of resumes are not free. The oldest waiting resume claims ahead
  // of the header decision, so the stream sees what is left after it.
  wire [QWARP_W-1:0] pend_warps;
  wire [ NEED_W-1:0] pend_blocks;
  wire [QWARP_W-1:0] total_live;
  wire [ QBLK_W-1:0] total_held;
  wire [QWARP_W-1:0] claim_total_warps;
  wire [ QBLK_W-1:0] claim_total_blocks;
  wire [QWARP_W-1:0] unclaimed_slots;
  wire [ NEED_W-1:0] unclaimed_blocks;
  wire [QWARP_W-1:0] free_slots;
  wire [ NEED_W-1:0] free_blocks;

  assign pend_warps = (wg_open_reg && !wg_cancel_reg) ? wg_left_reg : {QWARP_W{1'b0}};
  // The blocks still reserved are zero while no workgroup holds a reservation,
  // so they need no select by the open state
  assign pend_blocks = pend_blocks_reg;
  assign total_live = live_warps_reg[0] + live_warps_reg[1] + live_warps_reg[2] + live_warps_reg[3];
  assign total_held  = held_blocks_reg[0] + held_blocks_reg[1] + held_blocks_reg[2] +
      held_blocks_reg[3];
  assign unclaimed_slots = WARP_COUNT - total_live - pend_warps - claim_total_warps;
  assign unclaimed_blocks = `CEU_BLOCKS - {2'b00, total_held} - pend_blocks -
      {2'b00, claim_total_blocks};

  // Decode the header at the head of the buffer
  // A first header needs the context ENABLED as software sees it, so a
  // preempted or resuming context drops it. A workgroup already open follows
  // the run state, in which PREEMPTING reads ENABLED, so it is completed.
  // A run state of ENABLED means ENABLED, PREEMPTING or RESUMING, and only
  // ENABLED has the top bit of the state clear, so the late state costs one
  // gate more than before.
  wire [  CTX_W-1:0] field_ctx;
  wire [ NBLK_W-1:0] field_blocks;
  wire [QWARP_W-1:0] field_warps;
  wire [QWARP_W-1:0] first_warps;
  wire [ NEED_W-1:0] first_need;
  wire [  CTX_W-1:0] hdr_ctx;
  wire [ NBLK_W-1:0] hdr_blocks;
  wire               hdr_running;
  wire               first_enabled;
  wire               hdr_enabled;
  wire               first_over;
  wire               first_fits;

  assign field_ctx = fifo_data_reg[field_ptr_reg][`CEU_DH_CTX];
  assign field_blocks = fifo_data_reg[field_ptr_reg][`CEU_DH_BLOCKS];
  assign field_warps = fifo_data_reg[field_ptr_reg][`CEU_DH_WARPS];
  assign first_warps = (field_warps == {QWARP_W{1'b0}}) ? 5'd1 : field_warps;
  assign first_need = fifo_need_reg[field_ptr_reg];
  assign hdr_ctx = wg_open_reg ? wg_ctx_reg : field_ctx;
  assign hdr_blocks = wg_open_reg ? wg_blocks_reg : field_blocks;
  assign hdr_running = ctx_state[wg_ctx_reg*2+:2] == `CEU_CTX_ENABLED;
  assign first_enabled = (ctx_state[field_ctx*2+:2] == `CEU_CTX_ENABLED) &&
      !ctx_pstate[field_ctx*PST_W+PST_W-1];
  assign hdr_enabled = wg_open_reg ? hdr_running : first_enabled;

  // Compare the first header with every context's quota
  // The quotas arrive late at the port, so each context is compared on its
  // own and the header's context only selects a result. Each comparison is
  // the sign of a difference from a prefix adder, because synthesis built
  // "<=" as a ripple chain.
  wire [CTXS-1:0] ctx_over;
  wire [CTXS-1:0] ctx_fits;

  genvar quota_ctx;
  generate
    for (quota_ctx = 0; quota_ctx < CTXS; quota_ctx = quota_ctx + 1) begin : g_quota
      wire [QWARP_W+1:0] quota_warps = {2'b00, cfg_quota_warps[quota_ctx*QWARP_W+:QWARP_W]};
      wire [ NEED_W+1:0] quota_blocks = {4'b0000, cfg_quota_blocks[quota_ctx*QBLK_W+:QBLK_W]};
      wire [QWARP_W+1:0] warps_after = {2'b00, live_warps_reg[quota_ctx]} + {2'b00, first_warps};
      wire [ NEED_W+1:0] blocks_after = {4'b0000, held_blocks_reg[quota_ctx]} + {2'b00, first_need};
      wire [QWARP_W+1:0] warps_spare;
      wire [ NEED_W+1:0] blocks_spare;
      wire [QWARP_W+1:0] warps_left;
      wire [ NEED_W+1:0] blocks_left;

      ceu_fpu_add #(
          .WIDTH(QWARP_W + 2)
      ) u_warps_spare (
          .a       (quota_warps),
          .b       (~{2'b00, first_warps}),
          .carry_in(1'b1),
          .sum     (warps_spare)
      );

      ceu_fpu_add #(
          .WIDTH(NEED_W + 2)
      ) u_blocks_spare (
          .a       (quota_blocks),
          .b       (~{2'b00, first_need}),
          .carry_in(1'b1),
          .sum     (blocks_spare)
      );

      ceu_fpu_add #(
          .WIDTH(QWARP_W + 2)
      ) u_warps_left (
          .a       (quota_warps),
          .b       (~warps_after),
          .carry_in(1'b1),
          .sum     (warps_left)
      );

      ceu_fpu_add #(
          .WIDTH(NEED_W + 2)
      ) u_blocks_left (
          .a       (quota_blocks),
          .b       (~blocks_after),
          .carry_in(1'b1),
          .sum     (blocks_left)
      );

      assign ctx_over[quota_ctx] = warps_spare[QWARP_W+1] || blocks_spare[NEED_W+1];
      assign ctx_fits[quota_ctx] = !warps_left[QWARP_W+1] && !blocks_left[NEED_W+1];
    end
  endgenerate

  assign first_over = ctx_over[field_ctx] || (field_blocks > MAX_BLOCKS);
  assign first_fits = ctx_fits[field_ctx] && (first_warps <= free_slots) &&
      (first_need <= free_blocks);

  // Build state and block pool
  wire                     build_in_packet;
  wire                     build_active;
  wire                     build_launch_soon;
  wire                     build_launch_valid;
  wire [       SLOT_W-1:0] build_launch_slot;
  wire [        CTX_W-1:0] build_launch_ctx;
  wire [    `CEU_PC_W-1:0] build_launch_pc;
  wire [`CEU_CHANNELS-1:0] build_launch_mask;
  wire                     body_take;
  wire                     pop_block;
  wire [      BLOCK_W-1:0] pool_block;
  // Pool status is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     pool_any;
  wire [              8:0] pool_free;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   `CEU_MAP_W-1:0] warp_map_flat;

  // Restore placement, writes and launch
  wire                     restore_place;
  wire [       SLOT_W-1:0] restore_slot;
  wire [        CTX_W-1:0] restore_ctx;
  wire [       NBLK_W-1:0] restore_blocks;
  wire [       SLOT_W-1:0] restore_bar;
  wire                     restore_wg_pend;
  wire [       SLOT_W-1:0] restore_wg_bar;
  wire                     restore_pool_take;
  wire [      BLOCK_W-1:0] restore_pool_block;
  wire                     restore_map_valid;
  wire [       SLOT_W-1:0] restore_map_slot;
  wire [       NBLK_W-1:0] restore_map_index;
  wire [      BLOCK_W-1:0] restore_map_block;
  wire [   `CEU_BANKS-1:0] restore_wait;
  wire [   `CEU_ROW_W-1:0] restore_row;
  wire [   `CEU_VEC_W-1:0] restore_data;
  wire [   `CEU_BANKS-1:0] restore_issue;
  wire [   `CEU_BANKS-1:0] restore_accept;
  wire                     restore_launch_valid;
  wire [       SLOT_W-1:0] restore_launch_slot;
  wire [    `CEU_PC_W-1:0] restore_launch_pc;
  wire [`CEU_CHANNELS-1:0] restore_launch_mask;
  wire [             15:0] restore_launch_tag;
  wire [        WARPS-1:0] restore_discard;
  wire [ CTXS*QWARP_W-1:0] claim_warps;
  wire [  CTXS*QBLK_W-1:0] claim_blocks;
  // Claims with those of this cycle are read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ CTXS*QWARP_W-1:0] claim_used_warps;
  wire [  CTXS*QBLK_W-1:0] claim_used_blocks;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decide on the header: drop, place or hold
  wire                     header_phase;
  wire                     header_here;
  wire                     done_free;
  wire                     retire_load;
  wire [         CTXS-1:0] ctx_held;
  wire                     drop_ok;
  wire                     later_drop;
  wire                     first_drop;
  wire                     first_place;
  wire                     hdr_drop;
  wire                     hdr_fit;
  wire                     hdr_place;
  wire                     hdr_take;
  wire                     hdr_fault;
  wire [       SLOT_W-1:0] new_slot;
  wire [        WARPS-1:0] bar_in_use;
  wire [       SLOT_W-1:0] new_bar;
  wire [         CTXS-1:0] ctx_running;

  assign header_phase = !build_in_packet && !build_active;
  assign header_here  = head_valid && header_phase;
  assign drop_ok      = done_free && !retire_load;
  assign later_drop   = wg_cancel_reg || !hdr_enabled;
  assign first_drop   = !hdr_enabled || first_over;
  // A fit is within both quotas, so the placement needs only the block limit
  assign first_place  = hdr_enabled && first_fits && (field_blocks <= MAX_BLOCKS);
  assign hdr_drop     = header_here && drop_ok && (wg_open_reg ? later_drop : first_drop);
  assign hdr_fit      = header_here && (wg_open_reg ? !later_drop : first_place);
  assign hdr_place    = hdr_fit && ctx_held[hdr_ctx];
  assign hdr_take     = hdr_drop || hdr_place;
  assign hdr_fault    = hdr_drop && !wg_open_reg && hdr_enabled;
  assign new_slot     = lowest_set(~slot_busy_reg);
  assign new_bar      = lowest_set(~bar_in_use);

  // Build and launch the placed warp

  ceu_dispatch_build u_build (
      .clk         (clk),
      .rst_n       (rst_n_reg),
      .head_valid  (head_valid),
      .head_data   (head_data),
      .head_last   (head_last),
      .hdr_take    (hdr_take),
      .hdr_drop    (hdr_drop),
      .hdr_place   (hdr_place),
      .place_slot  (new_slot),
      .place_ctx   (hdr_ctx),
      .place_blocks(hdr_blocks),
      .in_packet   (build_in_packet),
      .active      (build_active),
      .body_take   (body_take),
      .pop_block   (pop_block),
      .pool_block  (pool_block),
      .rs_wait     (restore_wait),
      .rs_row      (restore_row),
      .rs_data     (restore_data),
      .rs_issue    (restore_issue),
      .rs_accept   (restore_accept),
      .map_valid   (restore_map_valid),
      .map_slot    (restore_map_slot),
      .map_index   (restore_map_index),
      .map_block   (restore_map_block),
      .rf_wr_valid (rf_wr_valid),
      .rf_wr_ready (rf_wr_ready),
      .rf_wr_bank  (rf_wr_bank),
      .rf_wr_row   (rf_wr_row),
      .rf_wr_data  (rf_wr_data),
      .rf_wr_mask  (rf_wr_mask),
      .launch_soon (build_launch_soon),
      .launch_valid(build_launch_valid),
      .launch_slot (build_launch_slot),
      .launch_ctx  (build_launch_ctx),
      .launch_pc   (build_launch_pc),
      .launch_mask (build_launch_mask),
      .warp_map    (warp_map_flat)
  );

  assign fifo_pop = hdr_take || body_take;

  // Retirement of idle warps that ended or whose context stopped, of saved
  // warps, and of placed warps whose resume ended
  wire [  WARPS-1:0] slot_stopped;
  wire [  WARPS-1:0] slot_free_saved;
  wire [  WARPS-1:0] slot_withdraw;
  reg  [   CTXS-1:0] ctx_preempting_reg;
  reg  [   CTXS-1:0] ctx_stopped_reg;
  wire [  WARPS-1:0] slot_retire_stop;
  wire               ret_release;
  wire               ret_finish;
  wire [BLOCK_W-1:0] ret_block;
  wire [ SLOT_W-1:0] ret_slot;
  wire [  CTX_W-1:0] ret_ctx;
  wire [ NBLK_W-1:0] ret_blocks;
  wire [   CTXS-1:0] ctx_beat;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx_state
      assign ctx_running[ctx] = ctx_state[ctx*2+:2] == `CEU_CTX_ENABLED;
    end
  endgenerate

  // Register the context states that the retirement reads
  // The states arrive late, and the retirement picks a slot and forms its
  // beat behind them, so it sees a drain or a preemption one cycle later.
  // The barriers still see a drain in its own cycle.
  integer state_ctx;
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      ctx_preempting_reg <= {CTXS{1'b0}};
      ctx_stopped_reg    <= {CTXS{1'b0}};
    end else begin
      for (state_ctx = 0; state_ctx < CTXS; state_ctx = state_ctx + 1) begin
        ctx_preempting_reg[state_ctx] <= ctx_pstate[state_ctx*PST_W+:PST_W] == `CEU_PST_PREEMPTING;
      end
      ctx_stopped_reg <= ~ctx_running;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_slot_state
      wire [CTX_W-1:0] owner = slot_ctx_reg[slot*CTX_W+:CTX_W];

      assign slot_stopped[slot] = !ctx_running[owner];
      assign slot_retire_stop[slot] = ctx_stopped_reg[owner];
      assign slot_free_saved[slot] = slot_saved_reg[slot] && ctx_preempting_reg[owner] &&
          !ctx_stopped_reg[owner];
      assign slot_withdraw[slot] = slot_busy_reg[slot] && bar_withdraw[owner];
    end
  endgenerate

  ceu_dispatch_retire u_retire (
      .clk           (clk),
      .rst_n         (rst_n_reg),
      .slot_live     (slot_live_reg),
      .slot_ended    (slot_ended_reg),
      .slot_stopped  (slot_retire_stop),
      .slot_saved    (slot_free_saved),
      .slot_discard  (restore_discard),
      .slot_ctx      (slot_ctx_reg),
      .slot_blocks   (slot_blocks_reg),
      .slot_tag      (slot_tag_reg),
      .warp_map      (warp_map_flat),
      .sb_idle       (sb_idle),
      .ctx_drain_kill(ctx_drain_kill),
      .hdr_drop      (hdr_drop),
      .drop_ctx      (hdr_ctx),
      .drop_tag      (head_data[`CEU_DH_TAG]),
      .retire_load   (retire_load),
      .ret_release   (ret_release),
      .ret_block     (ret_block),
      .ret_finish    (ret_finish),
      .ret_slot      (ret_slot),
      .ret_ctx       (ret_ctx),
      .ret_blocks    (ret_blocks),
      .free_valid    (free_valid),
      .free_slot     (free_slot),
      .done_free     (done_free),
      .m_done_tvalid (m_done_tvalid),
      .m_done_tready (m_done_tready),
      .m_done_tdata  (m_done_tdata),
      .ctx_beat      (ctx_beat),
      .drop_pulse    (drop_pulse),
      .retire_pulse  (retire_pulse)
  );

  ceu_dispatch_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n_reg),
      .alloc_valid  (pop_block),
      .alloc_block  (pool_block),
      .alloc_any    (pool_any),
      .restore_valid(restore_pool_take),
      .restore_block(restore_pool_block),
      .release_valid(ret_release),
      .release_block(ret_block),
      .free_count   (pool_free)
  );

  // Barriers
  wire [WARPS-1:0] slot_clear;
  // Withdrawn waiters are read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WARPS-1:0] bar_withdrawn;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_clear
      assign slot_clear[slot] = ret_finish && (ret_slot == slot);
    end
  endgenerate

  ceu_dispatch_bar u_bar (
      .clk               (clk),
      .rst_n             (rst_n_reg),
      .slot_busy         (slot_busy_reg),
      .slot_ended        (slot_ended_reg),
      .slot_bar          (slot_bar_reg),
      .slot_drain        (slot_stopped),
      .slot_clear        (slot_clear),
      .slot_withdraw     (slot_withdraw),
      .pend_valid        (wg_open_reg && !wg_cancel_reg),
      .pend_bar          (wg_bar_reg),
      .restore_pend_valid(restore_wg_pend),
      .restore_pend_bar  (restore_wg_bar),
      .arrive_valid      (bar_arrive_valid),
      .arrive_slot       (bar_arrive_slot),
      .bar_release       (bar_release),
      .bar_in_use        (bar_in_use),
      .withdrawn         (bar_withdrawn)
  );

  // Resume reservations
  ceu_dispatch_resv u_resv (
      .clk               (clk),
      .rst_n             (rst_n_reg),
      .ctx_pstate        (ctx_pstate),
      .rs_resv_valid     (rs_resv_valid),
      .rs_resv_ready     (rs_resv_ready),
      .rs_resv_ctx       (rs_resv_ctx),
      .rs_resv_warps     (rs_resv_warps),
      .rs_resv_blocks    (rs_resv_blocks),
      .rs_resv_whole     (rs_resv_whole),
      .free_slots        (unclaimed_slots),
      .free_blocks       (unclaimed_blocks),
      .place_valid       (restore_place),
      .place_ctx         (restore_ctx),
      .place_blocks      (restore_blocks),
      .claim_warps       (claim_warps),
      .claim_blocks      (claim_blocks),
      .claim_used_warps  (claim_used_warps),
      .claim_used_blocks (claim_used_blocks),
      .claim_total_warps (claim_total_warps),
      .claim_total_blocks(claim_total_blocks),
      .stream_free_slots (free_slots),
      .stream_free_blocks(free_blocks)
  );

  // Restored warps
  ceu_dispatch_restore u_restore (
      .clk              (clk),
      .rst_n            (rst_n_reg),
      .ctx_pstate       (ctx_pstate),
      .claim_warps      (claim_warps),
      .claim_blocks     (claim_blocks),
      .slot_busy        (slot_busy_reg),
      .slot_ctx         (slot_ctx_reg),
      .slot_blocks      (slot_blocks_reg),
      .warp_map         (warp_map_flat),
      .bar_in_use       (bar_in_use),
      .rs_place_valid   (rs_place_valid),
      .rs_place_ready   (rs_place_ready),
      .rs_place_ctx     (rs_place_ctx),
      .rs_place_blocks  (rs_place_blocks),
      .rs_place_first   (rs_place_first),
      .rs_place_wg_warps(rs_place_wg_warps),
      .rs_slot_valid    (rs_slot_valid),
      .rs_slot          (rs_slot),
      .place_valid      (restore_place),
      .place_slot       (restore_slot),
      .place_ctx        (restore_ctx),
      .place_blocks     (restore_blocks),
      .place_bar        (restore_bar),
      .wg_pend_valid    (restore_wg_pend),
      .wg_pend_bar      (restore_wg_bar),
      .pool_take        (restore_pool_take),
      .pool_block       (restore_pool_block),
      .map_valid        (restore_map_valid),
      .map_slot         (restore_map_slot),
      .map_index        (restore_map_index),
      .map_block        (restore_map_block),
      .rs_reg_valid     (rs_reg_valid),
      .rs_reg_ready     (rs_reg_ready),
      .rs_reg_slot      (rs_reg_slot),
      .rs_reg_index     (rs_reg_index),
      .rs_reg_data      (rs_reg_data),
      .rs_wait          (restore_wait),
      .rs_row           (restore_row),
      .rs_data          (restore_data),
      .rs_issue         (restore_issue),
      .rs_accept        (restore_accept),
      .rs_launch_valid  (rs_launch_valid),
      .rs_launch_ready  (rs_launch_ready),
      .rs_launch_slot   (rs_launch_slot),
      .rs_launch_pc     (rs_launch_pc),
      .rs_launch_mask   (rs_launch_mask),
      .rs_launch_tag    (rs_launch_tag),
      .build_launch_soon(build_launch_soon),
      .launch_valid     (restore_launch_valid),
      .launch_slot      (restore_launch_slot),
      .launch_pc        (restore_launch_pc),
      .launch_mask      (restore_launch_mask),
      .launch_tag       (restore_launch_tag),
      .slot_clear       (slot_clear),
      .discard          (restore_discard)
  );

  // Track the open workgroup and its reservation
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      wg_open_reg     <= 1'b0;
      wg_cancel_reg   <= 1'b0;
      wg_ctx_reg      <= {CTX_W{1'b0}};
      wg_blocks_reg   <= {NBLK_W{1'b0}};
      wg_left_reg     <= {QWARP_W{1'b0}};
      wg_bar_reg      <= {SLOT_W{1'b0}};
      pend_blocks_reg <= {NEED_W{1'b0}};
    end else if (hdr_take && !wg_open_reg) begin
      wg_open_reg     <= first_warps != 5'd1;
      wg_cancel_reg   <= hdr_drop;
      wg_ctx_reg      <= field_ctx;
      wg_blocks_reg   <= field_blocks;
      wg_left_reg     <= first_warps - 5'd1;
      wg_bar_reg      <= new_bar;
      pend_blocks_reg <= hdr_drop ? {NEED_W{1'b0}} : first_need - {5'd0, field_blocks};
    end else if (hdr_take) begin
      wg_open_reg     <= wg_left_reg != 5'd1;
      wg_left_reg     <= wg_left_reg - 5'd1;
      wg_cancel_reg   <= wg_cancel_reg || hdr_drop;
      pend_blocks_reg <= hdr_drop ? {NEED_W{1'b0}} : pend_blocks_reg - {5'd0, wg_blocks_reg};
    end else if (wg_open_reg && !hdr_enabled) begin
      // Release the reservation as soon as the context stops
      wg_cancel_reg   <= 1'b1;
      pend_blocks_reg <= {NEED_W{1'b0}};
    end
  end

  // Warp table
  integer index;
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      slot_busy_reg   <= {WARPS{1'b0}};
      slot_live_reg   <= {WARPS{1'b0}};
      slot_ended_reg  <= {WARPS{1'b0}};
      slot_saved_reg  <= {WARPS{1'b0}};
      slot_ctx_reg    <= {WARPS * CTX_W{1'b0}};
      slot_blocks_reg <= {WARPS * NBLK_W{1'b0}};
      slot_bar_reg    <= {WARPS * SLOT_W{1'b0}};
    end else begin
      if (hdr_place) begin
        slot_busy_reg[new_slot]                  <= 1'b1;
        slot_ctx_reg[new_slot*CTX_W+:CTX_W]      <= hdr_ctx;
        slot_blocks_reg[new_slot*NBLK_W+:NBLK_W] <= hdr_blocks;
        slot_bar_reg[new_slot*SLOT_W+:SLOT_W]    <= wg_open_reg ? wg_bar_reg : new_bar;
      end
      if (restore_place) begin
        slot_busy_reg[restore_slot]                  <= 1'b1;
        slot_ctx_reg[restore_slot*CTX_W+:CTX_W]      <= restore_ctx;
        slot_blocks_reg[restore_slot*NBLK_W+:NBLK_W] <= restore_blocks;
        slot_bar_reg[restore_slot*SLOT_W+:SLOT_W]    <= restore_bar;
      end
      if (launch_valid) begin
        slot_live_reg[launch_slot] <= 1'b1;
      end
      if (exit_valid && slot_live_reg[exit_slot]) begin
        slot_ended_reg[exit_slot] <= 1'b1;
      end

      // Mark every warp of a saved context for its PREEMPTED beat
      for (index = 0; index < WARPS; index = index + 1) begin
        if (slot_busy_reg[index] && cs_save_done[slot_ctx_reg[index*CTX_W+:CTX_W]]) begin
          slot_saved_reg[index] <= 1'b1;
        end
      end

      if (ret_finish) begin
        slot_busy_reg[ret_slot]  <= 1'b0;
        slot_live_reg[ret_slot]  <= 1'b0;
        slot_ended_reg[ret_slot] <= 1'b0;
        slot_saved_reg[ret_slot] <= 1'b0;
      end
    end
  end

  // Take the tag from the header, or from the save image at a restored launch
  always @(posedge clk) begin
    if (hdr_place) begin
      slot_tag_reg[new_slot*16+:16] <= head_data[`CEU_DH_TAG];
    end
    if (restore_launch_valid) begin
      slot_tag_reg[restore_launch_slot*16+:16] <= restore_launch_tag;
    end
  end

  // Count warps and blocks held by each context
  // The sums are formed ahead and the late placement only selects one.
  reg [CTXS-1:0] ctx_add;
  reg [CTXS-1:0] ctx_sub;
  reg [CTXS-1:0] ctx_fit;
  reg [CTXS-1:0] ctx_restore;

  always @(*) begin
    for (index = 0; index < CTXS; index = index + 1) begin
      ctx_fit[index] = hdr_fit && (hdr_ctx == index[CTX_W-1:0]);
      ctx_restore[index] = restore_place && (restore_ctx == index[CTX_W-1:0]);
      ctx_add[index] = (hdr_place && (hdr_ctx == index[CTX_W-1:0])) || ctx_restore[index];
      ctx_sub[index] = ret_finish && (ret_ctx == index[CTX_W-1:0]);
    end
  end

  genvar count_ctx;
  generate
    for (count_ctx = 0; count_ctx < CTXS; count_ctx = count_ctx + 1) begin : g_count
      wire [ NBLK_W-1:0] add_blocks = ctx_restore[count_ctx] ? restore_blocks : hdr_blocks;
      wire [QWARP_W-1:0] warps_up = live_warps_reg[count_ctx] + 1'b1;
      wire [QWARP_W-1:0] warps_down = live_warps_reg[count_ctx] - 1'b1;
      wire [ QBLK_W-1:0] blocks_up;
      wire [ QBLK_W-1:0] blocks_down;
      wire [ QBLK_W-1:0] blocks_both;

      // Form every next count in its own adder, so that synthesis does not
      // fold the late placement into the operands of a shared one
      ceu_fpu_add #(
          .WIDTH(QBLK_W)
      ) u_blocks_up (
          .a       (held_blocks_reg[count_ctx]),
          .b       ({3'b000, add_blocks}),
          .carry_in(1'b0),
          .sum     (blocks_up)
      );

      ceu_fpu_add #(
          .WIDTH(QBLK_W)
      ) u_blocks_down (
          .a       (held_blocks_reg[count_ctx]),
          .b       (~{3'b000, ret_blocks}),
          .carry_in(1'b1),
          .sum     (blocks_down)
      );

      ceu_fpu_add #(
          .WIDTH(QBLK_W)
      ) u_blocks_both (
          .a       (blocks_up),
          .b       (~{3'b000, ret_blocks}),
          .carry_in(1'b1),
          .sum     (blocks_both)
      );

      always @(posedge clk) begin
        if (!rst_n_reg) begin
          live_warps_reg[count_ctx]  <= {QWARP_W{1'b0}};
          held_blocks_reg[count_ctx] <= {QBLK_W{1'b0}};
        end else begin
          case ({
            ctx_add[count_ctx], ctx_sub[count_ctx]
          })
            2'b10: begin
              live_warps_reg[count_ctx]  <= warps_up;
              held_blocks_reg[count_ctx] <= blocks_up;
            end
            2'b01: begin
              live_warps_reg[count_ctx]  <= warps_down;
              held_blocks_reg[count_ctx] <= blocks_down;
            end
            2'b11: begin
              held_blocks_reg[count_ctx] <= blocks_both;
            end
            default: ;
          endcase
        end
      end
    end
  endgenerate

  // Quota fault
  always @(posedge clk) begin
    if (!rst_n_reg) begin
      fault_valid_reg <= 1'b0;
    end else begin
      fault_valid_reg <= hdr_fault;
    end
  end

  // Load the report from every first header that waits, so that the late
  // drop decision only sets the valid
  always @(posedge clk) begin
    if (header_here && !wg_open_reg) begin
      fault_report_reg <= {
        head_data[31:0], head_data[`CEU_DH_PC], {SLOT_W{1'b0}}, field_ctx, `CEU_FAULT_QUOTA
      };
    end
  end

  assign fault_valid  = fault_valid_reg;
  assign fault_report = fault_report_reg;

  // Live warps and headroom per context
  ceu_dispatch_usage u_usage (
      .clk(clk),
      .rst_n(rst_n_reg),
      .cfg_quota_warps(cfg_quota_warps),
      .cfg_quota_blocks(cfg_quota_blocks),
      .live_warps({live_warps_reg[3], live_warps_reg[2], live_warps_reg[1], live_warps_reg[0]}),
      .held_blocks({
        held_blocks_reg[3], held_blocks_reg[2], held_blocks_reg[1], held_blocks_reg[0]
      }),
      .ctx_fit(ctx_fit),
      .ctx_restore(ctx_restore),
      .ctx_finish(ctx_sub),
      .pend_ctx(wg_ctx_reg),
      .pend_warps(pend_warps),
      .pend_blocks(pend_blocks),
      .claim_warps(claim_warps),
      .claim_blocks(claim_blocks),
      .free_slots(unclaimed_slots),
      .free_blocks(unclaimed_blocks),
      .ctx_live(ctx_held),
      .ctx_headroom_warps(ctx_headroom_warps),
      .ctx_headroom_blocks(ctx_headroom_blocks)
  );

  // Keep a context live until the beat of its last warp has been taken
  // A beat cannot be withdrawn once valid, so a drain or a save must not end
  // while one of the context's beats still waits at the port.
  assign ctx_live = ctx_held | ctx_beat;

  // Show a waiting header, from registers alone, for the DISABLE check
  // Report a context quiet for its save when it has no open workgroup and
  // no warp still to be launched or freed after its end.
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      wire [WARPS-1:0] owned;

      for (slot = 0; slot < WARPS; slot = slot + 1) begin : g_owned
        assign owned[slot] = slot_ctx_reg[slot*CTX_W+:CTX_W] == ctx;
      end

      assign ctx_header[ctx] = header_here && (wg_open_reg ? (wg_ctx_reg == ctx) :
          (fifo_data_reg[header_ptr_reg][`CEU_DH_CTX] == ctx));
      assign disp_quiet[ctx] = !(wg_open_reg && !wg_cancel_reg && (wg_ctx_reg == ctx)) &&
          !(|(owned & slot_busy_reg & (~slot_live_reg | slot_ended_reg)));
    end
  endgenerate

  // Warp table outputs
  assign warp_valid  = slot_live_reg;
  assign warp_ctx    = slot_ctx_reg;
  assign warp_blocks = slot_blocks_reg;
  assign warp_map    = warp_map_flat;
  assign warp_tag    = slot_tag_reg;
  assign warp_wg     = slot_bar_reg;

  // Launch from the build or from a restore, never both in one cycle
  wire [CTX_W-1:0] launch_ctx;
  wire [     15:0] launch_tag;

  assign launch_valid = build_launch_valid || restore_launch_valid;
  assign launch_slot = restore_launch_valid ? restore_launch_slot : build_launch_slot;
  assign launch_pc = restore_launch_valid ? restore_launch_pc : build_launch_pc;
  assign launch_mask = restore_launch_valid ? restore_launch_mask : build_launch_mask;
  assign launch_restore = restore_launch_valid;
  assign launch_ctx = restore_launch_valid ?
      slot_ctx_reg[restore_launch_slot*CTX_W+:CTX_W] : build_launch_ctx;
  assign launch_tag = restore_launch_valid ? restore_launch_tag :
      slot_tag_reg[build_launch_slot*16+:16];

  // Launch retire event
  reg [`CEU_RET_W-1:0] launch_event;
  always @(*) begin
    launch_event = {`CEU_RET_W{1'b0}};
    launch_event[`CEU_RET_SLOT] = launch_slot;
    launch_event[`CEU_RET_CTX] = launch_ctx;
    launch_event[`CEU_RET_PC] = launch_pc;
    launch_event[`CEU_RET_OP] = `CEU_RET_OP_LAUNCH;
    launch_event[`CEU_RET_EXEC] = launch_mask;
    launch_event[`CEU_RET_RESTORE] = launch_restore;
    launch_event[`CEU_RET_TAG] = launch_tag;
  end

  assign ret_valid = launch_valid;
  assign ret_bus   = launch_event;

endmodule
