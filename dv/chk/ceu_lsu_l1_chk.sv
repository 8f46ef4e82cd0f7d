// L1 data cache checker

`include "ceu_defs.vh"

module ceu_lsu_l1_chk #(
    parameter int Entries = `CEU_MISS_ENTRIES,
    parameter int Writes  = `CEU_WTAB_ENTRIES
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               req_valid,
    input logic                               req_ready,
    // Only the table entry of a request is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [              `CEU_LR_W-1:0] req_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [          `CEU_CONTEXTS-1:0] inval_busy,
    input logic                               piece_valid,
    input logic                               piece_ready,
    input logic [              `CEU_LP_W-1:0] piece_bus,
    input logic                               rd_cmd_valid,
    input logic                               rd_cmd_ready,
    input logic [         `CEU_AXI_TAG_W-1:0] rd_cmd_tag,
    input logic [        `CEU_AXI_ADDR_W-1:0] rd_cmd_addr,
    input logic                               rd_cmd_pair,
    input logic                               rd_cmd_excl,
    input logic [             `CEU_CTX_W-1:0] rd_cmd_ctx,
    input logic                               rd_rsp_valid,
    input logic                               rd_rsp_ready,
    input logic [         `CEU_AXI_TAG_W-1:0] rd_rsp_tag,
    input logic                               rd_rsp_half,
    input logic                               wr_cmd_valid,
    input logic                               wr_cmd_ready,
    input logic [         `CEU_AXI_TAG_W-1:0] wr_cmd_tag,
    input logic [        `CEU_AXI_ADDR_W-1:0] wr_cmd_addr,
    input logic [            `CEU_LINE_W-1:0] wr_cmd_data,
    input logic [        `CEU_LINE_BYTES-1:0] wr_cmd_strb,
    input logic                               wr_cmd_excl,
    input logic [             `CEU_CTX_W-1:0] wr_cmd_ctx,
    input logic                               wr_rsp_valid,
    input logic [         `CEU_AXI_TAG_W-1:0] wr_rsp_tag,
    // Internal state of the cache
    input logic                               install_now,
    input logic [                Entries-1:0] miss_valid,
    input logic [                 Writes-1:0] write_used,
    input logic [                 Writes-1:0] write_started,
    input logic [Writes*`CEU_LINE_ADDR_W-1:0] write_line,
    input logic [      Writes*`CEU_CTX_W-1:0] write_ctx,
    input logic                               fill_piece,
    input logic                               write_done_valid,
    input logic                               write_done_take,
    input logic [                        3:0] piece_count,
    input logic [                        2:0] rd_count,
    input logic [                        1:0] wr_count,
    input logic [                        2:0] queue_count,
    input logic [                        2:0] fill_count
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int Tags = 1 << `CEU_AXI_TAG_W;
  localparam int Itabs = `CEU_ITAB_ENTRIES;

  // Valid commands and pieces hold until taken. A hold starts only in a
  // cycle out of reset, because after a reset of one cycle the attempt begun
  // in the reset cycle is not disabled and would see the reset values.
  a_rd_cmd_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      (rst_n && rd_cmd_valid && !rd_cmd_ready) |=> (rd_cmd_valid && $stable(
      rd_cmd_tag
  ) && $stable(
      rd_cmd_addr
  ) && $stable(
      rd_cmd_pair
  ) && $stable(
      rd_cmd_excl
  ) && $stable(
      rd_cmd_ctx
  )));

  a_wr_cmd_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      (rst_n && wr_cmd_valid && !wr_cmd_ready) |=> (wr_cmd_valid && $stable(
      wr_cmd_tag
  ) && $stable(
      wr_cmd_addr
  ) && $stable(
      wr_cmd_data
  ) && $stable(
      wr_cmd_strb
  ) && $stable(
      wr_cmd_excl
  ) && $stable(
      wr_cmd_ctx
  )));

  a_piece_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      (rst_n && piece_valid && !piece_ready) |=> (piece_valid && $stable(
      piece_bus
  )));

  // Leave reset with nothing offered, so a transfer at the reset edge is lost
  a_reset_clear :
  assert property (@(posedge clk) !rst_n |=> !(piece_valid || rd_cmd_valid || wr_cmd_valid || (|miss_valid) || (|write_used)));

  // Commands are aligned, and exclusive tags name a sequence
  a_rd_align :
  assert property (@(posedge clk) disable iff (in_reset)
      rd_cmd_valid |-> ((rd_cmd_addr[5:0] == 6'd0) && (!rd_cmd_pair || !rd_cmd_addr[6])));

  a_rd_excl_tag :
  assert property (@(posedge clk) disable iff (in_reset)
      rd_cmd_valid |-> (rd_cmd_excl == rd_cmd_tag[7]) && (!rd_cmd_excl || !rd_cmd_pair));

  a_wr_align :
  assert property (@(posedge clk) disable iff (in_reset)
      wr_cmd_valid |-> ((wr_cmd_addr[5:0] == 6'd0) && (wr_cmd_excl == wr_cmd_tag[7]) && (wr_cmd_strb != '0)));

  // Outstanding reads, their lines and marks per tag and line of the
  // region, writes per tag, and pieces owed per table entry. A miss entry
  // can read one line of its region while the other line of an earlier
  // region read is still out under the same tag. A line read carries its
  // line in tag bit 6, and each line of a region read is told by its half.
  int unsigned        rd_out                                       [ Tags][2];
  int unsigned        wr_out                                       [ Tags];
  logic        [25:0] rd_line                                      [ Tags][2];
  logic        [ 1:0] rd_ctx                                       [ Tags][2];
  logic               rd_mark                                      [ Tags][2];
  int unsigned        owed                                         [Itabs];
  logic        [ 1:0] owed_kind                                    [Itabs];
  logic               rsp_ok;
  logic               wrsp_ok;
  logic               piece_ok;
  logic               rd_free;
  logic               rsp_marked;
  logic               rsp_fill;

  wire                rd_take = rd_cmd_valid && rd_cmd_ready;
  wire                rsp_take = rd_rsp_valid && rd_rsp_ready;
  wire                wr_take = wr_cmd_valid && wr_cmd_ready;
  wire                req_take = req_valid && req_ready;
  wire                piece_take = piece_valid && piece_ready;
  wire         [ 6:0] piece_itab = piece_bus[`CEU_LP_ITAB];
  wire         [ 6:0] req_itab = req_bus[`CEU_LR_ITAB];
  wire                rsp_half_index = rd_rsp_tag[6] | rd_rsp_half;
  wire                rd_half_index = rd_cmd_tag[6];

  // Lines a read command covers, by half
  logic        [ 1:0] rd_halves;
  always_comb begin
    rd_halves = 2'b00;
    if (rd_cmd_pair) rd_halves = 2'b11;
    else rd_halves[rd_half_index] = 1'b1;
  end

  assign rsp_ok = rd_out[rd_rsp_tag][rsp_half_index] != 0;
  assign wrsp_ok = wr_out[wr_rsp_tag] != 0;
  assign piece_ok = owed[piece_itab] != 0;
  assign rd_free = (!rd_halves[0] || rd_out[rd_cmd_tag][0] == 0) &&
                   (!rd_halves[1] || rd_out[rd_cmd_tag][1] == 0);
  assign rsp_fill = !rd_rsp_tag[7];
  assign rsp_marked = rd_mark[rd_rsp_tag][rsp_half_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < Tags; t++) begin
        wr_out[t] <= 0;
        for (int h = 0; h < 2; h++) begin
          rd_out[t][h]  <= 0;
          rd_mark[t][h] <= 1'b0;
        end
      end
      for (int i = 0; i < Itabs; i++) owed[i] <= 0;
    end else begin
      // Mark fill lines that a write or an invalidation overtakes
      for (int t = 0; t < Tags; t++) begin
        for (int h = 0; h < 2; h++) begin
          if ((rd_out[t][h] != 0) && !t[7]) begin
            if (wr_take && (wr_cmd_ctx == rd_ctx[t][h]) && (wr_cmd_addr[31:6] == rd_line[t][h])) begin
              rd_mark[t][h] <= 1'b1;
            end
            if (inval_busy[rd_ctx[t][h]]) begin
              rd_mark[t][h] <= 1'b1;
            end
          end
        end
      end

      if (rsp_take) begin
        rd_out[rd_rsp_tag][rsp_half_index]  <= rd_out[rd_rsp_tag][rsp_half_index] - 1;
        rd_mark[rd_rsp_tag][rsp_half_index] <= 1'b0;
      end
      if (rd_take) begin
        for (int h = 0; h < 2; h++) begin
          if (rd_halves[h]) begin
            rd_out[rd_cmd_tag][h]  <= rd_out[rd_cmd_tag][h] + 1;
            rd_line[rd_cmd_tag][h] <= rd_cmd_pair ? {rd_cmd_addr[31:7], h[0]} : rd_cmd_addr[31:6];
            rd_ctx[rd_cmd_tag][h]  <= rd_cmd_ctx;
            rd_mark[rd_cmd_tag][h] <= 1'b0;
          end
        end
      end
      if (wr_rsp_valid) wr_out[wr_rsp_tag] <= wr_out[wr_rsp_tag] - 1;
      if (wr_take) wr_out[wr_cmd_tag] <= wr_out[wr_cmd_tag] + 1;

      if (piece_take && !(req_take && (req_itab == piece_itab))) begin
        owed[piece_itab] <= owed[piece_itab] - 1;
      end
      if (req_take && !(piece_take && (req_itab == piece_itab))) begin
        owed[req_itab] <= owed[req_itab] + 1;
      end
      if (req_take) owed_kind[req_itab] <= req_bus[`CEU_LR_KIND];
    end
  end

  // Every response and piece belongs to something outstanding
  a_rd_rsp_tag :
  assert property (@(posedge clk) disable iff (in_reset) rsp_take |-> rsp_ok);

  a_wr_rsp_tag :
  assert property (@(posedge clk) disable iff (in_reset) wr_rsp_valid |-> wrsp_ok);

  a_piece_owed :
  assert property (@(posedge clk) disable iff (in_reset) piece_take |-> piece_ok);

  // A read reuses a tag only for a line that the tag does not have out
  a_rd_tag_free :
  assert property (@(posedge clk) disable iff (in_reset) rd_take |-> rd_free);

  a_rd_half_tag :
  assert property (@(posedge clk) disable iff (in_reset)
      rd_take && !rd_cmd_excl && !rd_cmd_pair |-> (rd_half_index == rd_cmd_addr[6]));

  // No fill is installed once a write or an invalidation overtook it; the
  // cache installs a line two cycles after it takes it
  a_no_marked_install :
  assert property (@(posedge clk) disable iff (in_reset) $past(
      rsp_take && rsp_fill && rsp_marked, 2
  ) |-> !install_now);

  // A store is never dropped by a drain, so its piece never carries the
  // kill code
  a_store_not_killed :
  assert property (@(posedge clk) disable iff (in_reset)
      piece_take && (owed_kind[piece_itab] == `CEU_MOP_ST) |->
      !(piece_bus[`CEU_LP_ERR] && (piece_bus[`CEU_LP_CODE] == `CEU_FAULT_KILL)));

  // A fill read keeps its miss entry, and a store keeps its table entry
  logic fill_entry_lost;
  logic store_entry_lost;
  always_comb begin
    fill_entry_lost  = 1'b0;
    store_entry_lost = 1'b0;
    for (int t = 0; t < Tags; t++) begin
      if (((rd_out[t][0] != 0) || (rd_out[t][1] != 0)) && !t[7] &&
          !(t[5:0] < Entries && miss_valid[t[5:0]]))
        fill_entry_lost = 1'b1;
      if ((wr_out[t] != 0) && !t[7] && !(t[6:0] < Writes && write_started[t[6:0]]))
        store_entry_lost = 1'b1;
    end
  end

  a_fill_entry_held :
  assert property (@(posedge clk) disable iff (in_reset) !fill_entry_lost);

  a_store_entry_held :
  assert property (@(posedge clk) disable iff (in_reset) !store_entry_lost);

  // At most one started write per line (rule 5)
  logic two_open;
  always_comb begin
    two_open = 1'b0;
    for (int i = 0; i < Writes; i++) begin
      for (int j = i + 1; j < Writes; j++) begin
        if (write_started[i] && write_started[j] && (write_ctx[2*i+:2] == write_ctx[2*j+:2]) &&
            (write_line[26*i+:26] == write_line[26*j+:26])) begin
          two_open = 1'b1;
        end
      end
    end
  end

  a_one_open_write :
  assert property (@(posedge clk) disable iff (in_reset) !two_open);

  a_started_used :
  assert property (@(posedge clk) disable iff (in_reset) (write_started & ~write_used) == 0);

  // Exclusive sequences in flight stay within the limit
  a_excl_reads :
  assert property (@(posedge clk) disable iff (in_reset)
      rd_take && rd_cmd_excl |-> (rd_cmd_tag[6:2] == 5'd0));

  // Queues and buffers stay within their depths
  a_piece_queue :
  assert property (@(posedge clk) disable iff (in_reset) piece_count <= 4'd4);

  a_read_queue :
  assert property (@(posedge clk) disable iff (in_reset) rd_count <= 3'd4);

  a_write_queue :
  assert property (@(posedge clk) disable iff (in_reset) wr_count <= 2'd2);

  a_replay_queue :
  assert property (@(posedge clk) disable iff (in_reset) queue_count <= 3'd4);

  a_fill_buffer :
  assert property (@(posedge clk) disable iff (in_reset) fill_count <= 3'd4);

  // A write completion that waited goes ahead of the lookup stage next cycle
  a_write_done_urgent :
  assert property (@(posedge clk) disable iff (in_reset)
      (rst_n && write_done_valid && !write_done_take) |=>
      (!write_done_valid || write_done_take || fill_piece || (piece_count >= 4'd4)));

endmodule

bind ceu_lsu_l1 ceu_lsu_l1_chk #(
    .Entries(MISS_ENTRIES),
    .Writes (WRITE_ENTRIES)
) u_l1_chk (
    .clk             (clk),
    .rst_n           (rst_n_reg),
    .req_valid       (req_valid),
    .req_ready       (req_ready),
    .req_bus         (req_bus),
    .inval_busy      (inval_busy),
    .piece_valid     (piece_valid),
    .piece_ready     (piece_ready),
    .piece_bus       (piece_bus),
    .rd_cmd_valid    (rd_cmd_valid),
    .rd_cmd_ready    (rd_cmd_ready),
    .rd_cmd_tag      (rd_cmd_tag),
    .rd_cmd_addr     (rd_cmd_addr),
    .rd_cmd_pair     (rd_cmd_pair),
    .rd_cmd_excl     (rd_cmd_excl),
    .rd_cmd_ctx      (rd_cmd_ctx),
    .rd_rsp_valid    (rd_rsp_valid),
    .rd_rsp_ready    (rd_rsp_ready),
    .rd_rsp_tag      (rd_rsp_tag),
    .rd_rsp_half     (rd_rsp_half),
    .wr_cmd_valid    (wr_cmd_valid),
    .wr_cmd_ready    (wr_cmd_ready),
    .wr_cmd_tag      (wr_cmd_tag),
    .wr_cmd_addr     (wr_cmd_addr),
    .wr_cmd_data     (wr_cmd_data),
    .wr_cmd_strb     (wr_cmd_strb),
    .wr_cmd_excl     (wr_cmd_excl),
    .wr_cmd_ctx      (wr_cmd_ctx),
    .wr_rsp_valid    (wr_rsp_valid),
    .wr_rsp_tag      (wr_rsp_tag),
    .install_now     (install_now),
    .miss_valid      (miss_entry_valid),
    .write_used      (wtab_entry_used),
    .write_started   (wtab_entry_started),
    .write_line      (wtab_entry_line_flat),
    .write_ctx       (wtab_entry_ctx_flat),
    .fill_piece      (fill_piece_valid),
    .write_done_valid(wtab_done_valid),
    .write_done_take (done_take),
    .piece_count     (piece_count),
    .rd_count        (rd_count),
    .wr_count        (wr_count),
    .queue_count     (queue_count),
    .fill_count      (fill_count)
);
