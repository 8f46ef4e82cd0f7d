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
    input logic                              launch_valid,
    input logic [           `CEU_SLOT_W-1:0] launch_slot,
    input logic                              free_valid,
    input logic [           `CEU_SLOT_W-1:0] free_slot,
    input logic [            `CEU_WARPS-1:0] warp_valid,
    input logic [            `CEU_WARPS-1:0] slot_busy_reg,
    input logic [ `CEU_WARPS*`CEU_CTX_W-1:0] slot_ctx_reg,
    input logic [`CEU_WARPS*`CEU_NBLK_W-1:0] slot_blocks_reg,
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
    input logic                              ret_release,
    input logic [          `CEU_BLOCK_W-1:0] ret_block,
    input logic                              cur_active_reg,
    input logic [           `CEU_SLOT_W-1:0] cur_slot_reg,
    input logic [           `CEU_NBLK_W-1:0] cur_blocks_reg,
    input logic [           `CEU_NBLK_W-1:0] cur_popped_reg,
    input logic                              ret_active_reg,
    input logic [           `CEU_NBLK_W-1:0] ret_index_reg,
    input logic                              hdr_place,
    input logic [       `CEU_CONTEXTS*5-1:0] live_warps_flat,
    input logic [       `CEU_CONTEXTS*9-1:0] held_blocks_flat
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam WARPS = `CEU_WARPS;
  localparam CTXS = `CEU_CONTEXTS;
  localparam BLOCKS = `CEU_BLOCKS;

  logic        [BLOCKS-1:0] owned;
  logic        [ WARPS-1:0] warp_valid_last;
  int unsigned              busy_blocks;
  int unsigned              in_flight;
  int unsigned              ctx_warps       [CTXS];
  int unsigned              ctx_blocks      [CTXS];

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
    assert property (@(posedge clk) disable iff (in_reset)
        rf_wr_bank[bank*2+:2] == bank);
  end

  // At most one payload register is in flight
  a_one_payload :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(rf_wr_valid & wr_payload_reg));

  // Pool conservation
  a_pool_conserved :
  assert property (@(posedge clk) disable iff (in_reset) pool_free == BLOCKS - in_flight)
  else $error("pool free %0d, blocks in maps %0d", pool_free, in_flight);
  a_pool_nonempty :
  assert property (@(posedge clk) disable iff (in_reset) pop_block |-> pool_any);
  a_usage_counts :
  assert property (@(posedge clk) disable iff (in_reset)
      (live_warps_flat[0+:5] == ctx_warps[0]) && (live_warps_flat[5+:5] == ctx_warps[1]) &&
      (live_warps_flat[10+:5] == ctx_warps[2]) && (live_warps_flat[15+:5] == ctx_warps[3]) &&
      (held_blocks_flat[0+:9] == ctx_blocks[0]) && (held_blocks_flat[9+:9] == ctx_blocks[1]) &&
      (held_blocks_flat[18+:9] == ctx_blocks[2]) && (held_blocks_flat[27+:9] == ctx_blocks[3]));

  // Slot lifetime
  a_place_has_slot :
  assert property (@(posedge clk) disable iff (in_reset) hdr_place |-> !(&slot_busy_reg));
  a_launch_once :
  assert property (@(posedge clk) disable iff (in_reset)
      launch_valid |-> !warp_valid[launch_slot] && slot_busy_reg[launch_slot]);
  a_launch_written :
  assert property (@(posedge clk) disable iff (in_reset) launch_valid |-> !rf_wr_valid);
  a_free_live :
  assert property (@(posedge clk) disable iff (in_reset)
      free_valid |-> warp_valid_last[free_slot] && !slot_busy_reg[free_slot]);
  a_launch_free_apart :
  assert property (@(posedge clk) disable iff (in_reset)
      launch_valid && free_valid |-> launch_slot != free_slot);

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
    .launch_valid(launch_valid),
    .launch_slot(launch_slot),
    .free_valid(free_valid),
    .free_slot(free_slot),
    .warp_valid(warp_valid),
    .slot_busy_reg(slot_busy_reg),
    .slot_ctx_reg(slot_ctx_reg),
    .slot_blocks_reg(slot_blocks_reg),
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
    .ret_release(ret_release),
    .ret_block(ret_block),
    .cur_active_reg(u_build.cur_active_reg),
    .cur_slot_reg(u_build.cur_slot_reg),
    .cur_blocks_reg(u_build.cur_blocks_reg),
    .cur_popped_reg(u_build.cur_popped_reg),
    .ret_active_reg(u_retire.ret_active_reg),
    .ret_index_reg(u_retire.ret_index_reg),
    .hdr_place(hdr_place),
    .live_warps_flat({live_warps_reg[3], live_warps_reg[2], live_warps_reg[1], live_warps_reg[0]}),
    .held_blocks_flat({
      held_blocks_reg[3], held_blocks_reg[2], held_blocks_reg[1], held_blocks_reg[0]
    })
);
