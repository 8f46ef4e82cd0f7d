// Load-store unit checker

`include "ceu_defs.vh"

module ceu_lsu_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic                                 in_ready,
    input logic [              `CEU_ISS_W-1:0] in_bus,
    input logic [ `CEU_LSRC_N*`CEU_VEC_W-1:0] in_src,
    input logic [       `CEU_CONTEXTS*2-1:0]  ctx_state,
    input logic [         `CEU_CONTEXTS-1:0]  inval_req,
    input logic [         `CEU_CONTEXTS-1:0]  lsu_inval_busy,
    input logic [         `CEU_CONTEXTS-1:0]  slm_zero_req,
    input logic [         `CEU_CONTEXTS-1:0]  slm_zero_busy,
    input logic [         `CEU_CONTEXTS-1:0]  lsu_ctx_busy,
    input logic                                 src_done_valid,
    input logic [           `CEU_SLOT_W-1:0]  src_done_slot,
    input logic                                 rf_wr_valid,
    input logic                                 rf_wr_ready,
    input logic [                        1:0]  rf_wr_bank,
    input logic [            `CEU_ROW_W-1:0]  rf_wr_row,
    input logic [            `CEU_VEC_W-1:0]  rf_wr_data,
    input logic [         `CEU_CHANNELS-1:0]  rf_wr_mask,
    input logic                                 agu_ret_valid,
    input logic [            `CEU_RET_W-1:0]  agu_ret_bus,
    input logic                                 wb_ret_valid,
    input logic [            `CEU_RET_W-1:0]  wb_ret_bus,
    input logic                                 m_axi_mem_awvalid,
    input logic                                 m_axi_mem_awready,
    input logic [         `CEU_MEM_ID_W-1:0]  m_axi_mem_awid,
    input logic [       `CEU_AXI_ADDR_W-1:0]  m_axi_mem_awaddr,
    input logic [                        7:0]  m_axi_mem_awlen,
    input logic [                        2:0]  m_axi_mem_awsize,
    input logic [                        1:0]  m_axi_mem_awburst,
    input logic                                 m_axi_mem_awlock,
    input logic [                        3:0]  m_axi_mem_awcache,
    input logic [                        2:0]  m_axi_mem_awprot,
    input logic [                        3:0]  m_axi_mem_awqos,
    input logic [       `CEU_AXI_USER_W-1:0]  m_axi_mem_awuser,
    input logic                                 m_axi_mem_wvalid,
    input logic                                 m_axi_mem_wready,
    input logic [       `CEU_MEM_DATA_W-1:0]  m_axi_mem_wdata,
    input logic [     `CEU_MEM_DATA_W/8-1:0]  m_axi_mem_wstrb,
    input logic                                 m_axi_mem_wlast,
    input logic                                 m_axi_mem_bvalid,
    input logic                                 m_axi_mem_bready,
    input logic [         `CEU_MEM_ID_W-1:0]  m_axi_mem_bid,
    input logic [                        1:0]  m_axi_mem_bresp,
    input logic                                 m_axi_mem_arvalid,
    input logic                                 m_axi_mem_arready,
    input logic [         `CEU_MEM_ID_W-1:0]  m_axi_mem_arid,
    input logic [       `CEU_AXI_ADDR_W-1:0]  m_axi_mem_araddr,
    input logic [                        7:0]  m_axi_mem_arlen,
    input logic [                        2:0]  m_axi_mem_arsize,
    input logic [                        1:0]  m_axi_mem_arburst,
    input logic                                 m_axi_mem_arlock,
    input logic [                        3:0]  m_axi_mem_arcache,
    input logic [                        2:0]  m_axi_mem_arprot,
    input logic [                        3:0]  m_axi_mem_arqos,
    input logic [       `CEU_AXI_USER_W-1:0]  m_axi_mem_aruser,
    input logic                                 m_axi_mem_rvalid,
    input logic                                 m_axi_mem_rready,
    input logic [         `CEU_MEM_ID_W-1:0]  m_axi_mem_rid,
    input logic [       `CEU_MEM_DATA_W-1:0]  m_axi_mem_rdata,
    input logic [                        1:0]  m_axi_mem_rresp,
    input logic                                 m_axi_mem_rlast
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int Ids = 1 << `CEU_MEM_ID_W;
  localparam int Slots = `CEU_WARPS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] BeatSize = 3'd5;
  localparam int FirstExclusiveId = Ids - `CEU_XSEQS;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic b_take;
  logic r_take;
  logic in_take;
  logic wb_final;

  assign aw_take = m_axi_mem_awvalid && m_axi_mem_awready;
  assign w_take = m_axi_mem_wvalid && m_axi_mem_wready;
  assign ar_take = m_axi_mem_arvalid && m_axi_mem_arready;
  assign b_take = m_axi_mem_bvalid && m_axi_mem_bready;
  assign r_take = m_axi_mem_rvalid && m_axi_mem_rready;
  assign in_take = in_valid && in_ready;
  assign wb_final = wb_ret_valid && !wb_ret_bus[`CEU_RET_PART];

  // Fields of the instruction taken and of the retire events
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`CEU_INFO_W-1:0] in_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [`CEU_SLOT_W-1:0] in_slot;
  logic [`CEU_SEQ_W-1:0] in_seq;
  logic [`CEU_CTX_W-1:0] in_ctx;
  logic [`CEU_SLOT_W-1:0] agu_slot;
  logic [`CEU_SEQ_W-1:0] agu_seq;
  logic [`CEU_SLOT_W-1:0] wb_slot;
  logic [`CEU_SEQ_W-1:0] wb_seq;

  assign in_info = in_bus[`CEU_ISS_INFO];
  assign in_slot = in_bus[`CEU_ISS_SLOT];
  assign in_seq = in_bus[`CEU_ISS_SEQ];
  assign in_ctx = in_bus[`CEU_ISS_CTX];
  assign agu_slot = agu_ret_bus[`CEU_RET_SLOT];
  assign agu_seq = agu_ret_bus[`CEU_RET_SEQ];
  assign wb_slot = wb_ret_bus[`CEU_RET_SLOT];
  assign wb_seq = wb_ret_bus[`CEU_RET_SEQ];

  // ---------------------------------------------------------------------------
  // Instructions in flight
  // ---------------------------------------------------------------------------
  logic [255:0] in_flight[Slots];
  logic [10:0] flight_pa[Slots][256];
  logic [10:0] flight_pb[Slots][256];
  logic flight_pair[Slots][256];
  logic flight_writes[Slots][256];
  logic [`CEU_CTX_W-1:0] flight_ctx[Slots][256];
  logic [`CEU_CHANNELS-1:0] reg_exec[2048];
  int ctx_live[Ctxs];
  int src_pending[Slots];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        in_flight[s] <= '0;
        src_pending[s] <= 0;
      end
      for (int p = 0; p < 2048; p++) reg_exec[p] <= '0;
      for (int c = 0; c < Ctxs; c++) ctx_live[c] <= 0;
    end else begin
      int live_next[Ctxs];
      for (int c = 0; c < Ctxs; c++) live_next[c] = ctx_live[c];

      // Take an instruction
      if (in_take) begin
        in_flight[in_slot][in_seq] <= 1'b1;
        flight_pa[in_slot][in_seq] <= in_bus[`CEU_ISS_DST_PA];
        flight_pb[in_slot][in_seq] <= in_bus[`CEU_ISS_DST_PB];
        flight_pair[in_slot][in_seq] <= in_info[`CEU_INFO_DST_PAIR];
        flight_writes[in_slot][in_seq] <= in_info[`CEU_INFO_DST_WR];
        flight_ctx[in_slot][in_seq] <= in_ctx;
        live_next[in_ctx]++;
        if (in_info[`CEU_INFO_DST_WR]) begin
          reg_exec[in_bus[`CEU_ISS_DST_PA]] <= in_bus[`CEU_ISS_EXEC];
          if (in_info[`CEU_INFO_DST_PAIR]) reg_exec[in_bus[`CEU_ISS_DST_PB]] <= in_bus[`CEU_ISS_EXEC];
        end
      end

      // Retire one
      if (agu_ret_valid && in_flight[agu_slot][agu_seq]) begin
        in_flight[agu_slot][agu_seq] <= 1'b0;
        live_next[flight_ctx[agu_slot][agu_seq]]--;
        if (flight_writes[agu_slot][agu_seq]) reg_exec[flight_pa[agu_slot][agu_seq]] <= '0;
      end
      if (wb_final && in_flight[wb_slot][wb_seq]) begin
        in_flight[wb_slot][wb_seq] <= 1'b0;
        live_next[flight_ctx[wb_slot][wb_seq]]--;
        if (flight_writes[wb_slot][wb_seq]) begin
          reg_exec[flight_pa[wb_slot][wb_seq]] <= '0;
          if (flight_pair[wb_slot][wb_seq]) reg_exec[flight_pb[wb_slot][wb_seq]] <= '0;
        end
      end
      for (int c = 0; c < Ctxs; c++) ctx_live[c] <= live_next[c];

      for (int s = 0; s < Slots; s++) begin
        src_pending[s] <= src_pending[s] + ((in_take && in_slot == s) ? 1 : 0) -
            ((src_done_valid && src_done_slot == s) ? 1 : 0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts in flight, per ID
  // ---------------------------------------------------------------------------
  int rd_open[Ids];
  int wr_open[Ids];
  int rd_beat[Ids];
  int rd_len[Ids][$];
  int aw_len[int];
  int w_len[int];
  int aw_count;
  int w_count;
  int w_beat;
  logic w_shape_bad;
  logic r_shape_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < Ids; id++) begin
        rd_open[id] <= 0;
        wr_open[id] <= 0;
        rd_beat[id] <= 0;
        rd_len[id].delete();
      end
      aw_len.delete();
      w_len.delete();
      aw_count <= 0;
      w_count <= 0;
      w_beat <= 0;
      w_shape_bad <= 1'b0;
      r_shape_bad <= 1'b0;
    end else begin
      logic w_bad;
      logic r_bad;
      w_bad = 1'b0;
      r_bad = 1'b0;

      // Write data against its address, whichever comes first
      if (aw_take) begin
        aw_len[aw_count] = int'(m_axi_mem_awlen);
        if (w_len.exists(aw_count) && w_len[aw_count] != int'(m_axi_mem_awlen)) w_bad = 1'b1;
        if (aw_count == w_count && w_beat > int'(m_axi_mem_awlen)) w_bad = 1'b1;
        aw_count <= aw_count + 1;
      end
      if (w_take) begin
        if (aw_len.exists(w_count) && (m_axi_mem_wlast != (w_beat == aw_len[w_count]))) w_bad = 1'b1;
        if (aw_take && aw_count == w_count && (m_axi_mem_wlast != (w_beat == int'(m_axi_mem_awlen)))) w_bad = 1'b1;
        if (m_axi_mem_wlast) begin
          w_len[w_count] = w_beat;
          w_count <= w_count + 1;
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      // Read data beats, in order per ID
      if (ar_take) rd_len[m_axi_mem_arid].push_back(int'(m_axi_mem_arlen));
      if (r_take && rd_len[m_axi_mem_rid].size() != 0) begin
        if (m_axi_mem_rlast != (rd_beat[m_axi_mem_rid] == rd_len[m_axi_mem_rid][0])) r_bad = 1'b1;
        if (m_axi_mem_rlast) begin
          void'(rd_len[m_axi_mem_rid].pop_front());
          rd_beat[m_axi_mem_rid] <= 0;
        end else begin
          rd_beat[m_axi_mem_rid] <= rd_beat[m_axi_mem_rid] + 1;
        end
      end

      for (int id = 0; id < Ids; id++) begin
        rd_open[id] <= rd_open[id] + ((ar_take && m_axi_mem_arid == id) ? 1 : 0) -
            ((r_take && m_axi_mem_rlast && m_axi_mem_rid == id) ? 1 : 0);
        wr_open[id] <= wr_open[id] + ((aw_take && m_axi_mem_awid == id) ? 1 : 0) -
            ((b_take && m_axi_mem_bid == id) ? 1 : 0);
      end
      w_shape_bad <= w_bad;
      r_shape_bad <= r_bad;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid held until ready, payload stable meanwhile
  // ---------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_awvalid && !m_axi_mem_awready |=> m_axi_mem_awvalid &&
      $stable({m_axi_mem_awid, m_axi_mem_awaddr, m_axi_mem_awlen, m_axi_mem_awsize, m_axi_mem_awburst,
               m_axi_mem_awlock, m_axi_mem_awcache, m_axi_mem_awprot, m_axi_mem_awqos, m_axi_mem_awuser}));

  a_w_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_wvalid && !m_axi_mem_wready |=> m_axi_mem_wvalid &&
      $stable({m_axi_mem_wdata, m_axi_mem_wstrb, m_axi_mem_wlast}));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_arvalid && !m_axi_mem_arready |=> m_axi_mem_arvalid &&
      $stable({m_axi_mem_arid, m_axi_mem_araddr, m_axi_mem_arlen, m_axi_mem_arsize, m_axi_mem_arburst,
               m_axi_mem_arlock, m_axi_mem_arcache, m_axi_mem_arprot, m_axi_mem_arqos, m_axi_mem_aruser}));

  a_b_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_bvalid && !m_axi_mem_bready |=> m_axi_mem_bvalid && $stable({m_axi_mem_bid, m_axi_mem_bresp}));

  a_r_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_rvalid && !m_axi_mem_rready |=> m_axi_mem_rvalid &&
      $stable({m_axi_mem_rid, m_axi_mem_rdata, m_axi_mem_rresp, m_axi_mem_rlast}));

  // One 64-byte line of two beats, or a 128-byte region of four; a write may
  // also be the one 32-byte half that its strobes touch
  a_ar_shape :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_arvalid |-> m_axi_mem_arburst == BurstIncr && m_axi_mem_arsize == BeatSize &&
      (m_axi_mem_arlen == 8'd1 && m_axi_mem_araddr[5:0] == 6'd0 ||
       m_axi_mem_arlen == 8'd3 && m_axi_mem_araddr[6:0] == 7'd0 && !m_axi_mem_arlock));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_awvalid |-> m_axi_mem_awburst == BurstIncr && m_axi_mem_awsize == BeatSize &&
      (m_axi_mem_awlen == 8'd1 && m_axi_mem_awaddr[5:0] == 6'd0 ||
       m_axi_mem_awlen == 8'd0 && m_axi_mem_awaddr[4:0] == 5'd0));

  // Exclusive sequences on the top IDs, everything else below them
  a_ar_excl_id :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_arvalid |-> m_axi_mem_arlock == (int'(m_axi_mem_arid) >= FirstExclusiveId));

  a_aw_excl_id :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_awvalid |-> m_axi_mem_awlock == (int'(m_axi_mem_awid) >= FirstExclusiveId));

  // Beat counts and last flags
  a_w_beats :
  assert property (@(posedge clk) disable iff (in_reset) !w_shape_bad);

  a_r_last :
  assert property (@(posedge clk) disable iff (in_reset) !r_shape_bad);

  // Responses only for IDs with a burst open
  a_r_open :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_mem_rvalid |-> rd_open[m_axi_mem_rid] != 0);

  a_b_open :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_mem_bvalid |-> wr_open[m_axi_mem_bid] != 0);

  // Every request carries a context with an instruction or a command in the
  // unit. A store may retire before its write goes out, so busy counts too.
  a_aruser :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_arvalid |-> ctx_live[m_axi_mem_aruser] != 0 || lsu_ctx_busy[m_axi_mem_aruser]);

  a_awuser :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_mem_awvalid |-> ctx_live[m_axi_mem_awuser] != 0 || lsu_ctx_busy[m_axi_mem_awuser]);

  // ---------------------------------------------------------------------------
  // Collector side, register writes and retirement
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      in_valid && !in_ready |=> in_valid && $stable({in_bus, in_src}));

  a_in_fresh :
  assert property (@(posedge clk) disable iff (in_reset) in_take |-> !in_flight[in_slot][in_seq]);

  a_rf_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      rf_wr_valid && !rf_wr_ready |=> rf_wr_valid && $stable({rf_wr_bank, rf_wr_row, rf_wr_data, rf_wr_mask}));

  a_rf_exec :
  assert property (@(posedge clk) disable iff (in_reset)
      rf_wr_valid |-> (rf_wr_mask & ~reg_exec[{rf_wr_bank, rf_wr_row}]) == '0);

  a_agu_retire_once :
  assert property (@(posedge clk) disable iff (in_reset) agu_ret_valid |-> in_flight[agu_slot][agu_seq]);

  a_wb_retire_once :
  assert property (@(posedge clk) disable iff (in_reset) wb_ret_valid |-> in_flight[wb_slot][wb_seq]);

  a_retire_one_path :
  assert property (@(posedge clk) disable iff (in_reset)
      agu_ret_valid && wb_final |-> {agu_slot, agu_seq} != {wb_slot, wb_seq});

  a_src_done_once :
  assert property (@(posedge clk) disable iff (in_reset) src_done_valid |-> src_pending[src_done_slot] != 0);

  // Busy follows each invalidation and zeroing request from the next cycle
  for (genvar c = 0; c < Ctxs; c++) begin : g_ctx
    a_inval_busy :
    assert property (@(posedge clk) disable iff (in_reset) inval_req[c] |=> lsu_inval_busy[c]);

    a_zero_busy :
    assert property (@(posedge clk) disable iff (in_reset) slm_zero_req[c] |=> slm_zero_busy[c]);
  end

  // Ready outputs low at once in reset, valid outputs from its first edge
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !m_axi_mem_rready && !m_axi_mem_bready);

  a_reset_valid :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |->
      !m_axi_mem_arvalid && !m_axi_mem_awvalid && !m_axi_mem_wvalid && !rf_wr_valid && !agu_ret_valid &&
      !wb_ret_valid && !src_done_valid);

  // The context state and the write data are read by the testbench, not here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{ctx_state, rf_wr_data, m_axi_mem_wdata, m_axi_mem_wstrb, m_axi_mem_bresp, m_axi_mem_rdata,
                    m_axi_mem_rresp};
  /* verilator lint_on UNUSEDSIGNAL */

  c_region_burst :
  cover property (@(posedge clk) disable iff (in_reset) ar_take && m_axi_mem_arlen == 8'd3);

  c_exclusive_write :
  cover property (@(posedge clk) disable iff (in_reset) aw_take && m_axi_mem_awlock);

  c_write_data_first :
  cover property (@(posedge clk) disable iff (in_reset) w_take && w_count == aw_count);

endmodule

bind ceu_lsu ceu_lsu_chk u_lsu_chk (
    .clk              (clk),
    .rst_n            (u_agu.rst_n_reg),
    .in_valid         (in_valid),
    .in_ready         (in_ready),
    .in_bus           (in_bus),
    .in_src           (in_src),
    .ctx_state        (ctx_state),
    .inval_req        (inval_req),
    .lsu_inval_busy   (lsu_inval_busy),
    .slm_zero_req     (slm_zero_req),
    .slm_zero_busy    (slm_zero_busy),
    .lsu_ctx_busy     (lsu_ctx_busy),
    .src_done_valid   (src_done_valid),
    .src_done_slot    (src_done_slot),
    .rf_wr_valid      (rf_wr_valid),
    .rf_wr_ready      (rf_wr_ready),
    .rf_wr_bank       (rf_wr_bank),
    .rf_wr_row        (rf_wr_row),
    .rf_wr_data       (rf_wr_data),
    .rf_wr_mask       (rf_wr_mask),
    .agu_ret_valid    (agu_ret_valid),
    .agu_ret_bus      (agu_ret_bus),
    .wb_ret_valid     (wb_ret_valid),
    .wb_ret_bus       (wb_ret_bus),
    .m_axi_mem_awvalid(m_axi_mem_awvalid),
    .m_axi_mem_awready(m_axi_mem_awready),
    .m_axi_mem_awid   (m_axi_mem_awid),
    .m_axi_mem_awaddr (m_axi_mem_awaddr),
    .m_axi_mem_awlen  (m_axi_mem_awlen),
    .m_axi_mem_awsize (m_axi_mem_awsize),
    .m_axi_mem_awburst(m_axi_mem_awburst),
    .m_axi_mem_awlock (m_axi_mem_awlock),
    .m_axi_mem_awcache(m_axi_mem_awcache),
    .m_axi_mem_awprot (m_axi_mem_awprot),
    .m_axi_mem_awqos  (m_axi_mem_awqos),
    .m_axi_mem_awuser (m_axi_mem_awuser),
    .m_axi_mem_wvalid (m_axi_mem_wvalid),
    .m_axi_mem_wready (m_axi_mem_wready),
    .m_axi_mem_wdata  (m_axi_mem_wdata),
    .m_axi_mem_wstrb  (m_axi_mem_wstrb),
    .m_axi_mem_wlast  (m_axi_mem_wlast),
    .m_axi_mem_bvalid (m_axi_mem_bvalid),
    .m_axi_mem_bready (m_axi_mem_bready),
    .m_axi_mem_bid    (m_axi_mem_bid),
    .m_axi_mem_bresp  (m_axi_mem_bresp),
    .m_axi_mem_arvalid(m_axi_mem_arvalid),
    .m_axi_mem_arready(m_axi_mem_arready),
    .m_axi_mem_arid   (m_axi_mem_arid),
    .m_axi_mem_araddr (m_axi_mem_araddr),
    .m_axi_mem_arlen  (m_axi_mem_arlen),
    .m_axi_mem_arsize (m_axi_mem_arsize),
    .m_axi_mem_arburst(m_axi_mem_arburst),
    .m_axi_mem_arlock (m_axi_mem_arlock),
    .m_axi_mem_arcache(m_axi_mem_arcache),
    .m_axi_mem_arprot (m_axi_mem_arprot),
    .m_axi_mem_arqos  (m_axi_mem_arqos),
    .m_axi_mem_aruser (m_axi_mem_aruser),
    .m_axi_mem_rvalid (m_axi_mem_rvalid),
    .m_axi_mem_rready (m_axi_mem_rready),
    .m_axi_mem_rid    (m_axi_mem_rid),
    .m_axi_mem_rdata  (m_axi_mem_rdata),
    .m_axi_mem_rresp  (m_axi_mem_rresp),
    .m_axi_mem_rlast  (m_axi_mem_rlast)
);
