// Dispatch checker

`include "ceu_defs.vh"

module ceu_dispatch_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_dispatch_tvalid,
    input logic                              s_dispatch_tready,
    input logic                              m_done_tvalid,
    input logic                              m_done_tready,
    input logic [           `CEU_DONE_W-1:0] m_done_tdata,
    input logic [            `CEU_BANKS-1:0] rf_wr_valid,
    input logic [            `CEU_BANKS-1:0] rf_wr_ready,
    input logic [          `CEU_BANKS*2-1:0] rf_wr_bank,
    input logic [ `CEU_BANKS*`CEU_ROW_W-1:0] rf_wr_row,
    input logic [ `CEU_BANKS*`CEU_VEC_W-1:0] rf_wr_data,
    input logic [            `CEU_BANKS-1:0] wr_payload_reg,
    input logic [            `CEU_BANKS-1:0] wr_restore_reg,
    input logic                              launch_valid,
    input logic [           `CEU_SLOT_W-1:0] launch_slot,
    input logic                              launch_restore,
    input logic                              build_launch_valid,
    input logic                              restore_launch_valid,
    input logic                              free_valid,
    input logic [           `CEU_SLOT_W-1:0] free_slot,
    input logic [            `CEU_WARPS-1:0] warp_valid,
    input logic [            `CEU_WARPS-1:0] slot_busy_reg,
    input logic [ `CEU_WARPS*`CEU_CTX_W-1:0] slot_ctx_reg,
    input logic [`CEU_WARPS*`CEU_NBLK_W-1:0] slot_blocks_reg,
    input logic [            `CEU_WARPS-1:0] slot_ended_reg,
    input logic [            `CEU_WARPS-1:0] slot_stopped,
    input logic [            `CEU_MAP_W-1:0] warp_map,
    input logic [                       1:0] fifo_count_reg,
    input logic                              fifo_rd_ptr_reg,
    input logic                              field_ptr_reg,
    input logic                              header_ptr_reg,
    input logic [                     127:0] head_data,
    input logic [                      10:0] first_need,
    input logic                              pop_block,
    input logic [          `CEU_BLOCK_W-1:0] pool_block,
    input logic                              pool_any,
    input logic [                       8:0] pool_free,
    input logic                              restore_pool_take,
    input logic [          `CEU_BLOCK_W-1:0] restore_pool_block,
    input logic                              ret_release,
    input logic [          `CEU_BLOCK_W-1:0] ret_block,
    input logic                              ret_finish,
    input logic [           `CEU_SLOT_W-1:0] ret_slot,
    input logic                              cur_active_reg,
    input logic [           `CEU_NBLK_W-1:0] cur_blocks_reg,
    input logic [           `CEU_NBLK_W-1:0] cur_popped_reg,
    input logic                              restore_active_reg,
    input logic [           `CEU_NBLK_W-1:0] restore_blocks_reg,
    input logic [           `CEU_NBLK_W-1:0] restore_popped_reg,
    input logic                              ret_active_reg,
    input logic [           `CEU_NBLK_W-1:0] ret_index_reg,
    input logic                              hdr_place,
    input logic [           `CEU_SLOT_W-1:0] new_slot,
    input logic                              wg_open_reg,
    input logic                              wg_cancel_reg,
    input logic [           `CEU_SLOT_W-1:0] new_bar,
    input logic                              restore_place,
    input logic [           `CEU_SLOT_W-1:0] restore_slot,
    input logic [            `CEU_CTX_W-1:0] restore_ctx,
    input logic [           `CEU_NBLK_W-1:0] restore_blocks,
    input logic                              restore_first,
    input logic [           `CEU_SLOT_W-1:0] restore_bar,
    input logic [       `CEU_CONTEXTS*5-1:0] live_warps_flat,
    input logic [       `CEU_CONTEXTS*9-1:0] held_blocks_flat,
    input logic [                       4:0] pend_warps,
    input logic [                      10:0] pend_blocks,

    // Preemption
    input logic [`CEU_CONTEXTS*`CEU_PST_W-1:0] ctx_pstate,
    input logic [           `CEU_CONTEXTS-1:0] ctx_live,
    input logic [           `CEU_CONTEXTS-1:0] cs_save_done,
    input logic [           `CEU_CONTEXTS-1:0] bar_withdraw,
    input logic                                bar_arrive_valid,
    input logic [             `CEU_SLOT_W-1:0] bar_arrive_slot,
    input logic [              `CEU_WARPS-1:0] bar_release,
    input logic [              `CEU_WARPS-1:0] bar_waiting,
    input logic [              `CEU_WARPS-1:0] bar_withdrawn,

    // Reservations
    input logic                       rs_resv_valid,
    input logic                       rs_resv_ready,
    input logic [     `CEU_CTX_W-1:0] rs_resv_ctx,
    input logic [                4:0] rs_resv_warps,
    input logic [                8:0] rs_resv_blocks,
    input logic [  `CEU_CONTEXTS-1:0] resv_queued,
    input logic [  `CEU_CONTEXTS-1:0] resv_whole,
    input logic [`CEU_CONTEXTS*5-1:0] need_warps_flat,
    input logic [`CEU_CONTEXTS*9-1:0] need_blocks_flat,
    input logic [`CEU_CONTEXTS*5-1:0] claim_warps_flat,
    input logic [`CEU_CONTEXTS*9-1:0] claim_blocks_flat,
    input logic [`CEU_CONTEXTS*5-1:0] claim_used_warps_flat,
    input logic [`CEU_CONTEXTS*9-1:0] claim_used_blocks_flat,
    input logic [                4:0] unclaimed_slots,
    input logic [               10:0] unclaimed_blocks,
    input logic [                4:0] free_slots,
    input logic [               10:0] free_blocks,

    // Restore placement, writes and launch
    input logic                              rs_place_valid,
    input logic                              rs_place_ready,
    input logic [            `CEU_CTX_W-1:0] rs_place_ctx,
    input logic [                       5:0] rs_place_blocks,
    input logic                              rs_place_first,
    input logic [                       4:0] rs_place_wg_warps,
    input logic                              rs_slot_valid,
    input logic                              rs_reg_valid,
    input logic                              rs_reg_ready,
    input logic [           `CEU_SLOT_W-1:0] rs_reg_slot,
    input logic [                       7:0] rs_reg_index,
    input logic                              head_pop,
    input logic [                       1:0] reg_buffer_count,
    input logic                              head_target,
    input logic [           `CEU_SLOT_W-1:0] head_slot,
    input logic                              rs_launch_valid,
    input logic                              rs_launch_ready,
    input logic [           `CEU_SLOT_W-1:0] rs_launch_slot,
    input logic [            `CEU_WARPS-1:0] restore_held,
    input logic [            `CEU_WARPS-1:0] restore_write_pending,
    input logic [            `CEU_BANKS-1:0] restore_pend,
    input logic [`CEU_BANKS*`CEU_SLOT_W-1:0] restore_pend_slot
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam WARPS = `CEU_WARPS;
  localparam CTXS = `CEU_CONTEXTS;
  localparam BLOCKS = `CEU_BLOCKS;
  localparam BANKS = `CEU_BANKS;
  localparam PST_W = `CEU_PST_W;

  logic        [BLOCKS-1:0] owned;
  logic        [ WARPS-1:0] warp_valid_last;
  int unsigned              busy_blocks;
  int unsigned              in_flight;
  int unsigned              ctx_warps       [CTXS];
  int unsigned              ctx_blocks      [CTXS];

  function automatic logic [2:0] pstate_of(int c);
    return ctx_pstate[c*PST_W+:PST_W];
  endfunction

  // Sum the warp table
  always_comb begin
    busy_blocks = 0;
    for (int c = 0; c < CTXS; c++) begin
      ctx_warps[c]  = 0;
      ctx_blocks[c] = 0;
    end
    for (int s = 0; s < WARPS; s++) begin
      if (slot_busy_reg[s]) begin
        busy_blocks += slot_blocks_reg[s*`CEU_NBLK_W+:`CEU_NBLK_W];
        ctx_warps[slot_ctx_reg[s*`CEU_CTX_W+:`CEU_CTX_W]] += 1;
        ctx_blocks[slot_ctx_reg[s*`CEU_CTX_W+:`CEU_CTX_W]] +=
            slot_blocks_reg[s*`CEU_NBLK_W+:`CEU_NBLK_W];
      end
    end
    in_flight = busy_blocks - (cur_active_reg ? cur_blocks_reg - cur_popped_reg : 0) -
        (restore_active_reg ? restore_blocks_reg - restore_popped_reg : 0) -
        (ret_active_reg ? ret_index_reg : 0);
  end

  always_ff @(posedge clk) begin
    warp_valid_last <= warp_valid;
  end

  // Track block ownership to catch a block in two maps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      if (pop_block) begin
        a_pop_unowned :
        assert (!owned[pool_block])
        else $error("block %0d allocated twice", pool_block);
        owned[pool_block] <= 1'b1;
      end
      if (restore_pool_take) begin
        a_restore_pop_unowned :
        assert (!owned[restore_pool_block] && !(pop_block && pool_block == restore_pool_block))
        else $error("block %0d allocated twice by a restore", restore_pool_block);
        owned[restore_pool_block] <= 1'b1;
      end
      if (ret_release) begin
        a_release_owned :
        assert (owned[ret_block])
        else $error("block %0d released but not owned", ret_block);
        owned[ret_block] <= 1'b0;
      end
    end
  end

  // Stream handshakes
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_dispatch_tready);
  a_done_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      m_done_tvalid && !m_done_tready |=> m_done_tvalid && $stable(
      m_done_tdata
  ));
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (in_reset) fifo_count_reg <= 2'd2);

  // Copies of the read pointer and the workgroup's blocks at the head
  a_pointer_copies :
  assert property (@(posedge clk) disable iff (in_reset)
      (field_ptr_reg == fifo_rd_ptr_reg) && (header_ptr_reg == fifo_rd_ptr_reg));
  a_head_need :
  assert property (@(posedge clk) disable iff (in_reset)
      fifo_count_reg != 2'd0 |-> first_need ==
      ((head_data[`CEU_DH_WARPS] == 5'd0) ? 11'd1 : 11'(head_data[`CEU_DH_WARPS])) *
      11'(head_data[`CEU_DH_BLOCKS]))
  else $error("head needs %0d blocks, buffer holds %0d", first_need, head_data[`CEU_DH_BLOCKS]);
  // Hold each bank writer's request until it is taken
  for (genvar bank = 0; bank < `CEU_BANKS; bank++) begin : g_rf_bank
    a_rf_stable :
    assert property (@(posedge clk) disable iff (in_reset)
        rf_wr_valid[bank] && !rf_wr_ready[bank] |=>
        rf_wr_valid[bank] && $stable(
        rf_wr_row[bank*`CEU_ROW_W+:`CEU_ROW_W]
    ) && $stable(
        rf_wr_data[bank*`CEU_VEC_W+:`CEU_VEC_W]
    ));
    a_rf_own_bank :
    assert property (@(posedge clk) disable iff (in_reset) rf_wr_bank[bank*2+:2] == bank);
  end

  // No blocks are reserved without an open workgroup that holds them
  a_pend_idle_zero :
  assert property (@(posedge clk) disable iff (in_reset)
      !(wg_open_reg && !wg_cancel_reg) |-> pend_blocks == 11'd0);

  // At most one payload register is in flight
  a_one_payload :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(rf_wr_valid & wr_payload_reg));

  // Pool conservation
  a_pool_conserved :
  assert property (@(posedge clk) disable iff (in_reset) pool_free == BLOCKS - in_flight)
  else $error("pool free %0d, blocks in maps %0d", pool_free, in_flight);
  a_pool_nonempty :
  assert property (@(posedge clk) disable iff (in_reset) pop_block |-> pool_any);
  a_restore_pool_nonempty :
  assert property (@(posedge clk) disable iff (in_reset)
      restore_pool_take |-> pool_free >= (pop_block ? 9'd2 : 9'd1));
  a_usage_counts :
  assert property (@(posedge clk) disable iff (in_reset)
      (live_warps_flat[0+:5] == ctx_warps[0]) && (live_warps_flat[5+:5] == ctx_warps[1]) &&
      (live_warps_flat[10+:5] == ctx_warps[2]) && (live_warps_flat[15+:5] == ctx_warps[3]) &&
      (held_blocks_flat[0+:9] == ctx_blocks[0]) && (held_blocks_flat[9+:9] == ctx_blocks[1]) &&
      (held_blocks_flat[18+:9] == ctx_blocks[2]) && (held_blocks_flat[27+:9] == ctx_blocks[3]));

  // Slot lifetime
  a_place_has_slot :
  assert property (@(posedge clk) disable iff (in_reset) hdr_place |-> !(&slot_busy_reg));
  a_restore_place_has_slot :
  assert property (@(posedge clk) disable iff (in_reset)
      restore_place |-> !slot_busy_reg[restore_slot] && !(hdr_place && new_slot == restore_slot));
  a_restore_bar_apart :
  assert property (@(posedge clk) disable iff (in_reset)
      hdr_place && !wg_open_reg && restore_place && restore_first |-> new_bar != restore_bar);
  a_launch_once :
  assert property (@(posedge clk) disable iff (in_reset)
      launch_valid |-> !warp_valid[launch_slot] && slot_busy_reg[launch_slot]);
  a_launch_sources_apart :
  assert property (@(posedge clk) disable iff (in_reset)
      !(build_launch_valid && restore_launch_valid));
  a_launch_written :
  assert property (@(posedge clk) disable iff (in_reset)
      build_launch_valid |-> !(rf_wr_valid & ~wr_restore_reg));
  a_launch_free_apart :
  assert property (@(posedge clk) disable iff (in_reset)
      launch_valid && free_valid |-> launch_slot != free_slot);

  // A freed slot was launched, or it was a placed warp of a resume that ended
  logic finish_live;
  logic finish_held;
  always_ff @(posedge clk) begin
    if (ret_finish) begin
      finish_live <= warp_valid[ret_slot];
      finish_held <= restore_held[ret_slot] && pstate_of(
          slot_ctx_reg[ret_slot*`CEU_CTX_W+:`CEU_CTX_W]
      ) != `CEU_PST_RESUMING;
    end
  end

  a_free_live :
  assert property (@(posedge clk) disable iff (in_reset)
      free_valid |-> !slot_busy_reg[free_slot] && (finish_live || finish_held) &&
      (warp_valid_last[free_slot] == finish_live));

  // ---------------------------------------------------------------------------
  // Save
  // ---------------------------------------------------------------------------
  // A PREEMPTED beat of a context comes only after its save is done
  logic [CTXS-1:0] save_done_seen;
  logic [CTXS-1:0] preempting_last;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTXS; c++) begin
      preempting_last[c] <= pstate_of(c) == `CEU_PST_PREEMPTING;
      if (!rst_n) begin
        save_done_seen[c] <= 1'b0;
      end else if (cs_save_done[c]) begin
        save_done_seen[c] <= 1'b1;
      end else if (pstate_of(c) == `CEU_PST_PREEMPTING && !preempting_last[c]) begin
        save_done_seen[c] <= 1'b0;
      end
    end
  end

  a_preempted_after_save :
  assert property (@(posedge clk) disable iff (in_reset)
      m_done_tvalid && m_done_tdata[`CEU_DONE_PREEMPTED] |->
      save_done_seen[m_done_tdata[`CEU_DONE_CTX]])
  else $error("PREEMPTED beat of context %0d before its save is done", m_done_tdata[`CEU_DONE_CTX]);
  a_preempted_ok :
  assert property (@(posedge clk) disable iff (in_reset)
      m_done_tvalid && m_done_tdata[`CEU_DONE_PREEMPTED] |->
      m_done_tdata[`CEU_DONE_STATUS] == `CEU_DONE_OK);

  // No beat of a warp after its context's kill-done or PREEMPTED
  // The context stays live while the beat waits, which holds back kill-done
  // and PREEMPTED. HALTED and PREEMPTED are read in the cycle after kill-done.
  wire beat_of_warp = m_done_tvalid && (m_done_tdata[`CEU_DONE_STATUS] != `CEU_DONE_DROPPED);
  wire [`CEU_CTX_W-1:0] beat_ctx = m_done_tdata[`CEU_DONE_CTX];

  a_beat_keeps_live :
  assert property (@(posedge clk) disable iff (in_reset) beat_of_warp |-> ctx_live[beat_ctx])
  else $error("beat of context %0d waits while the context is not live", beat_ctx);
  a_beat_before_kill_done :
  assert property (@(posedge clk) disable iff (in_reset)
      beat_of_warp |-> !(pstate_of(beat_ctx) inside {`CEU_PST_HALTED, `CEU_PST_PREEMPTED}))
  else $error("beat of context %0d after its kill-done or save", beat_ctx);

  // The save finds no warp that has still to be launched or freed after its end
  for (genvar c = 0; c < CTXS; c++) begin : g_save_ctx
    logic [WARPS-1:0] owned_slots;
    always_comb begin
      for (int s = 0; s < WARPS; s++)
      owned_slots[s] = slot_busy_reg[s] && slot_ctx_reg[s*`CEU_CTX_W+:`CEU_CTX_W] == c;
    end

    a_save_done_launched :
    assert property (@(posedge clk) disable iff (in_reset)
        cs_save_done[c] |-> !(|(owned_slots & (~warp_valid | slot_ended_reg))));

    // Withdrawal clears every recorded arrival of the context
    a_withdraw_clears :
    assert property (@(posedge clk) disable iff (in_reset)
        bar_withdraw[c] && !bar_arrive_valid |=> !(|(bar_waiting & $past(
        owned_slots
    ))));
  end

  // A withdrawn warp is released by a drain of its context
  for (genvar s = 0; s < WARPS; s++) begin : g_withdrawn
    a_withdrawn_drained :
    assert property (@(posedge clk) disable iff (in_reset)
        bar_withdrawn[s] && slot_stopped[s] |=> bar_release[s]);
    a_withdrawn_held :
    assert property (@(posedge clk) disable iff (in_reset)
        bar_withdrawn[s] && !slot_stopped[s] |=> !bar_release[s]);
  end

  // ---------------------------------------------------------------------------
  // Reservations
  // ---------------------------------------------------------------------------
  // The checker keeps its own record of each request: what was asked, what
  // has been placed since, and the order of arrival
  int unsigned            requested_warps [CTXS];
  int unsigned            requested_blocks[CTXS];
  int unsigned            placed_warps    [CTXS];
  int unsigned            placed_blocks   [CTXS];
  int unsigned            arrival         [CTXS];
  int unsigned            arrivals;
  logic        [CTXS-1:0] waiting;
  logic        [CTXS-1:0] holding;

  function automatic int unsigned field5(logic [CTXS*5-1:0] flat, int c);
    return flat[c*5+:5];
  endfunction

  function automatic int unsigned field9(logic [CTXS*9-1:0] flat, int c);
    return flat[c*9+:9];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting  <= '0;
      holding  <= '0;
      arrivals <= 0;
    end else begin
      for (int c = 0; c < CTXS; c++) begin
        if (pstate_of(c) != `CEU_PST_RESUMING) begin
          waiting[c] <= 1'b0;
          holding[c] <= 1'b0;
        end else if (rs_resv_valid && rs_resv_ready && rs_resv_ctx == c && !holding[c]) begin
          requested_warps[c] <= rs_resv_warps;
          requested_blocks[c] <= rs_resv_blocks;
          placed_warps[c] <= 0;
          placed_blocks[c] <= 0;
          arrival[c] <= arrivals;
          waiting[c] <= (rs_resv_warps != 0) || (rs_resv_blocks != 0);
          holding[c] <= 1'b1;
        end else begin
          if (restore_place && restore_ctx == c) begin
            placed_warps[c]  <= placed_warps[c] + 1;
            placed_blocks[c] <= placed_blocks[c] + restore_blocks;
          end
          if (resv_whole[c]) waiting[c] <= 1'b0;
        end
      end
      if (rs_resv_valid && rs_resv_ready) arrivals <= arrivals + 1;
    end
  end

  for (genvar c = 0; c < CTXS; c++) begin : g_resv_ctx
    wire claiming = (field5(
        claim_used_warps_flat, c
    ) != field5(
        claim_warps_flat, c
    )) || (field9(
        claim_used_blocks_flat, c
    ) != field9(
        claim_blocks_flat, c
    ));
    logic older_waiting;
    logic oldest;

    always_comb begin
      older_waiting = 1'b0;
      for (int j = 0; j < CTXS; j++)
      if (j != c && waiting[j] && !resv_whole[j] && arrival[j] < arrival[c]) older_waiting = 1'b1;
      oldest = waiting[c] && !resv_whole[c] && !older_waiting;
    end

    // Claims never exceed the request
    a_claim_within_request :
    assert property (@(posedge clk) disable iff (in_reset) holding[c] |-> field5(
        need_warps_flat, c
    ) + field5(
        claim_warps_flat, c
    ) + placed_warps[c] == requested_warps[c] && field9(
        need_blocks_flat, c
    ) + field9(
        claim_blocks_flat, c
    ) + placed_blocks[c] == requested_blocks[c])
    else
      $error(
          "context %0d: need %0d, claim %0d and placed %0d warps against a request of %0d",
          c,
          field5(
              need_warps_flat, c
          ),
          field5(
              claim_warps_flat, c
          ),
          placed_warps[c],
          requested_warps[c]
      );
    a_claim_none_without_request :
    assert property (@(posedge clk) disable iff (in_reset) !holding[c] |-> field5(
        claim_warps_flat, c
    ) == 0 && field9(
        claim_blocks_flat, c
    ) == 0);

    // Only the oldest waiting resume claims, and it takes whatever is free
    a_claim_oldest :
    assert property (@(posedge clk) disable iff (in_reset) claiming |-> oldest)
    else $error("context %0d claims while an older resume waits", c);
    a_claim_progress :
    assert property (@(posedge clk) disable iff (in_reset) oldest && ((field5(
        need_warps_flat, c
    ) != 0 && unclaimed_slots != 0) || (field9(
        need_blocks_flat, c
    ) != 0 && unclaimed_blocks != 0)) |-> claiming)
    else $error("oldest resume of context %0d does not claim free room", c);
    a_whole_order :
    assert property (@(posedge clk) disable iff (in_reset) $rose(
        resv_whole[c]
    ) && (requested_warps[c] + requested_blocks[c] != 0) |-> !older_waiting);
  end

  // Claims never exceed the free resources
  int unsigned used_slots;
  int unsigned used_blocks;
  int unsigned claims_slots;
  int unsigned claims_blocks;
  always_comb begin
    used_slots = pend_warps;
    used_blocks = pend_blocks;
    claims_slots = 0;
    claims_blocks = 0;
    for (int c = 0; c < CTXS; c++) begin
      used_slots += ctx_warps[c];
      used_blocks += ctx_blocks[c];
      claims_slots += field5(claim_used_warps_flat, c);
      claims_blocks += field9(claim_used_blocks_flat, c);
    end
  end

  a_claim_within_free :
  assert property (@(posedge clk) disable iff (in_reset)
      used_slots + claims_slots + free_slots == WARPS &&
      used_blocks + claims_blocks + free_blocks == BLOCKS)
  else $error("%0d slots used, %0d claimed, %0d free", used_slots, claims_slots, free_slots);

  // ---------------------------------------------------------------------------
  // Restore
  // ---------------------------------------------------------------------------
  // Each placement is answered two cycles after it is taken
  a_slot_answer :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_place_valid && rs_place_ready |=> ##1 rs_slot_valid);
  a_slot_asked :
  assert property (@(posedge clk) disable iff (in_reset) rs_slot_valid |-> $past(
      rs_place_valid && rs_place_ready, 2
  ));

  // The engine holds each request until it is taken, or withdraws it when
  // its restore stops, which a fault or a kill of the resuming context does.
  // The context then leaves RESUMING within a few cycles.
  logic [`CEU_CTX_W-1:0] restore_ctx_reg;
  always_ff @(posedge clk) if (rs_place_valid) restore_ctx_reg <= rs_place_ctx;

  a_place_held :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_place_valid && !rs_place_ready ##1 rs_place_valid |-> $stable(
      {rs_place_ctx, rs_place_blocks, rs_place_first, rs_place_wg_warps}
  ));
  a_reg_held :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_reg_valid && !rs_reg_ready ##1 rs_reg_valid |-> $stable(
      {rs_reg_slot, rs_reg_index}
  ));
  a_launch_held :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_launch_valid && !rs_launch_ready ##1 rs_launch_valid |-> $stable(
      rs_launch_slot
  ));
  a_place_withdrawn :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_place_valid && !rs_place_ready ##1 !rs_place_valid
      |-> ##[0:4] pstate_of(restore_ctx_reg) != `CEU_PST_RESUMING);
  a_reg_withdrawn :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_reg_valid && !rs_reg_ready ##1 !rs_reg_valid
      |-> ##[0:4] pstate_of(restore_ctx_reg) != `CEU_PST_RESUMING);
  a_launch_withdrawn :
  assert property (@(posedge clk) disable iff (in_reset)
      rs_launch_valid && !rs_launch_ready ##1 !rs_launch_valid
      |-> ##[0:4] pstate_of(restore_ctx_reg) != `CEU_PST_RESUMING);

  // No restore request is taken in reset, and the register buffer holds two
  a_restore_ready_reset :
  assert property (@(posedge clk)
      !rst_n |-> !rs_resv_ready && !rs_place_ready && !rs_reg_ready && !rs_launch_ready);
  a_reg_buffer_bound :
  assert property (@(posedge clk) disable iff (in_reset) reg_buffer_count <= 2'd2);
  a_reg_buffer_full :
  assert property (@(posedge clk) disable iff (in_reset)
      reg_buffer_count == 2'd2 |-> !rs_reg_ready);
  a_reg_buffer_count :
  assert property (@(posedge clk) disable iff (in_reset) reg_buffer_count == $past(
      reg_buffer_count
  ) + 2'($past(
      rs_reg_valid && rs_reg_ready
  )) - 2'($past(
      head_pop
  )));
  a_pop_valid :
  assert property (@(posedge clk) disable iff (in_reset) head_pop |-> reg_buffer_count != 2'd0);

  // A placed warp is not seen as live before its launch
  a_held_not_live :
  assert property (@(posedge clk) disable iff (in_reset) !(|(restore_held & warp_valid)));

  // Restored writes land only in rows of the warp's own map
  for (genvar b = 0; b < BANKS; b++) begin : g_restore_bank
    wire [`CEU_SLOT_W-1:0] owner = restore_pend_slot[b*`CEU_SLOT_W+:`CEU_SLOT_W];
    wire [`CEU_ROW_W-1:0] row = rf_wr_row[b*`CEU_ROW_W+:`CEU_ROW_W];
    logic in_map;

    always_comb begin
      in_map = 1'b0;
      for (int e = 0; e < `CEU_MAP_ENTRIES; e++)
      if (e < slot_blocks_reg[owner*`CEU_NBLK_W+:`CEU_NBLK_W] &&
            warp_map[(owner*`CEU_MAP_ENTRIES+e)*`CEU_BLOCK_W+:`CEU_BLOCK_W] == row[8:1] &&
            owned[row[8:1]])
        in_map = 1'b1;
    end

    a_restore_pending :
    assert property (@(posedge clk) disable iff (in_reset)
        rf_wr_valid[b] && wr_restore_reg[b] |-> restore_pend[b]);
    a_restore_in_map :
    assert property (@(posedge clk) disable iff (in_reset)
        rf_wr_valid[b] && wr_restore_reg[b] && rf_wr_ready[b] && restore_held[owner] |-> in_map)
    else $error("restored write to bank %0d row %0d outside the map of slot %0d", b, row, owner);
  end

  // A restored launch follows every register write of its warp
  int outstanding[WARPS];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < WARPS; s++) outstanding[s] <= 0;
    end else begin
      for (int s = 0; s < WARPS; s++) begin
        automatic int delta = 0;
        if (rs_reg_valid && rs_reg_ready && rs_reg_slot == s) delta++;
        if (head_pop && !head_target && head_slot == s) delta--;
        for (int b = 0; b < BANKS; b++)
        if (rf_wr_valid[b] && wr_restore_reg[b] && rf_wr_ready[b] &&
              restore_pend_slot[b*`CEU_SLOT_W+:`CEU_SLOT_W] == s)
          delta--;
        outstanding[s] <= outstanding[s] + delta;
      end
    end
  end

  a_restore_launch_written :
  assert property (@(posedge clk) disable iff (in_reset)
      restore_launch_valid |-> outstanding[launch_slot] == 0 &&
      !restore_write_pending[launch_slot])
  else
    $error(
        "slot %0d launched with %0d restored writes outstanding",
        $sampled(
            launch_slot
        ),
        $sampled(
            outstanding[launch_slot]
        )
    );
  a_restore_launch_flag :
  assert property (@(posedge clk) disable iff (in_reset)
      launch_valid |-> launch_restore == restore_launch_valid);

endmodule

bind ceu_dispatch ceu_dispatch_chk u_dispatch_chk (
    .clk(clk),
    .rst_n(rst_n_reg),
    .s_dispatch_tvalid(s_dispatch_tvalid),
    .s_dispatch_tready(s_dispatch_tready),
    .m_done_tvalid(m_done_tvalid),
    .m_done_tready(m_done_tready),
    .m_done_tdata(m_done_tdata),
    .rf_wr_valid(rf_wr_valid),
    .rf_wr_ready(rf_wr_ready),
    .rf_wr_bank(rf_wr_bank),
    .rf_wr_row(rf_wr_row),
    .rf_wr_data(rf_wr_data),
    .wr_payload_reg(u_build.wr_payload_reg),
    .wr_restore_reg(u_build.wr_restore_reg),
    .launch_valid(launch_valid),
    .launch_slot(launch_slot),
    .launch_restore(launch_restore),
    .build_launch_valid(build_launch_valid),
    .restore_launch_valid(restore_launch_valid),
    .free_valid(free_valid),
    .free_slot(free_slot),
    .warp_valid(warp_valid),
    .slot_busy_reg(slot_busy_reg),
    .slot_ctx_reg(slot_ctx_reg),
    .slot_blocks_reg(slot_blocks_reg),
    .slot_ended_reg(slot_ended_reg),
    .slot_stopped(slot_stopped),
    .warp_map(warp_map),
    .fifo_count_reg(fifo_count_reg),
    .fifo_rd_ptr_reg(fifo_rd_ptr_reg),
    .field_ptr_reg(field_ptr_reg),
    .header_ptr_reg(header_ptr_reg),
    .head_data(head_data),
    .first_need(first_need),
    .pop_block(pop_block),
    .pool_block(pool_block),
    .pool_any(pool_any),
    .pool_free(pool_free),
    .restore_pool_take(restore_pool_take),
    .restore_pool_block(restore_pool_block),
    .ret_release(ret_release),
    .ret_block(ret_block),
    .ret_finish(ret_finish),
    .ret_slot(ret_slot),
    .cur_active_reg(u_build.cur_active_reg),
    .cur_blocks_reg(u_build.cur_blocks_reg),
    .cur_popped_reg(u_build.cur_popped_reg),
    .restore_active_reg(u_restore.active_reg),
    .restore_blocks_reg(u_restore.active_blocks_reg),
    .restore_popped_reg(u_restore.active_popped_reg),
    .ret_active_reg(u_retire.ret_active_reg),
    .ret_index_reg(u_retire.ret_index_reg),
    .hdr_place(hdr_place),
    .new_slot(new_slot),
    .wg_open_reg(wg_open_reg),
    .wg_cancel_reg(wg_cancel_reg),
    .new_bar(new_bar),
    .restore_place(restore_place),
    .restore_slot(restore_slot),
    .restore_ctx(restore_ctx),
    .restore_blocks(restore_blocks),
    .restore_first(u_restore.place_first),
    .restore_bar(restore_bar),
    .live_warps_flat({live_warps_reg[3], live_warps_reg[2], live_warps_reg[1], live_warps_reg[0]}),
    .held_blocks_flat({
      held_blocks_reg[3], held_blocks_reg[2], held_blocks_reg[1], held_blocks_reg[0]
    }),
    .pend_warps(pend_warps),
    .pend_blocks(pend_blocks),
    .ctx_pstate(ctx_pstate),
    .ctx_live(ctx_live),
    .cs_save_done(cs_save_done),
    .bar_withdraw(bar_withdraw),
    .bar_arrive_valid(bar_arrive_valid),
    .bar_arrive_slot(bar_arrive_slot),
    .bar_release(bar_release),
    .bar_waiting(u_bar.waiting_reg),
    .bar_withdrawn(u_bar.withdrawn_reg),
    .rs_resv_valid(rs_resv_valid),
    .rs_resv_ready(rs_resv_ready),
    .rs_resv_ctx(rs_resv_ctx),
    .rs_resv_warps(rs_resv_warps),
    .rs_resv_blocks(rs_resv_blocks),
    .resv_queued(u_resv.queued_reg),
    .resv_whole(u_resv.whole_reg),
    .need_warps_flat({
      u_resv.need_warps_reg[3],
      u_resv.need_warps_reg[2],
      u_resv.need_warps_reg[1],
      u_resv.need_warps_reg[0]
    }),
    .need_blocks_flat({
      u_resv.need_blocks_reg[3],
      u_resv.need_blocks_reg[2],
      u_resv.need_blocks_reg[1],
      u_resv.need_blocks_reg[0]
    }),
    .claim_warps_flat(claim_warps),
    .claim_blocks_flat(claim_blocks),
    .claim_used_warps_flat(claim_used_warps),
    .claim_used_blocks_flat(claim_used_blocks),
    .unclaimed_slots(unclaimed_slots),
    .unclaimed_blocks(unclaimed_blocks),
    .free_slots(free_slots),
    .free_blocks(free_blocks),
    .rs_place_valid(rs_place_valid),
    .rs_place_ready(rs_place_ready),
    .rs_place_ctx(rs_place_ctx),
    .rs_place_blocks(rs_place_blocks),
    .rs_place_first(rs_place_first),
    .rs_place_wg_warps(rs_place_wg_warps),
    .rs_slot_valid(rs_slot_valid),
    .rs_reg_valid(rs_reg_valid),
    .rs_reg_ready(rs_reg_ready),
    .rs_reg_slot(rs_reg_slot),
    .rs_reg_index(rs_reg_index),
    .head_pop(u_restore.in_pop),
    .reg_buffer_count(u_restore.in_count_reg),
    .head_target(u_restore.head_target),
    .head_slot(u_restore.head_slot),
    .rs_launch_valid(rs_launch_valid),
    .rs_launch_ready(rs_launch_ready),
    .rs_launch_slot(rs_launch_slot),
    .restore_held(u_restore.held_reg),
    .restore_write_pending(u_restore.write_pending),
    .restore_pend(u_restore.pend_reg),
    .restore_pend_slot({
      u_restore.pend_slot_reg[3],
      u_restore.pend_slot_reg[2],
      u_restore.pend_slot_reg[1],
      u_restore.pend_slot_reg[0]
    })
);
