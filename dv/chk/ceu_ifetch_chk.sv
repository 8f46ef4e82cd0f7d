// Instruction fetch checker

`include "ceu_defs.vh"

module ceu_ifetch_chk #(
    parameter int WAYS  = 4,
    parameter int TAG_W = 20,
    parameter int CTX_W = `CEU_CTX_W
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            m_axi_ifetch_arvalid,
    input logic                            m_axi_ifetch_arready,
    input logic [        `CEU_IF_ID_W-1:0] m_axi_ifetch_arid,
    input logic [     `CEU_AXI_ADDR_W-1:0] m_axi_ifetch_araddr,
    input logic [                     7:0] m_axi_ifetch_arlen,
    input logic [                     2:0] m_axi_ifetch_arsize,
    input logic [                     1:0] m_axi_ifetch_arburst,
    input logic [                     3:0] m_axi_ifetch_arcache,
    input logic [                     2:0] m_axi_ifetch_arprot,
    input logic [     `CEU_AXI_USER_W-1:0] m_axi_ifetch_aruser,
    input logic                            m_axi_ifetch_rvalid,
    input logic                            m_axi_ifetch_rready,
    input logic [        `CEU_IF_ID_W-1:0] m_axi_ifetch_rid,
    input logic                            m_axi_ifetch_rlast,
    input logic                            launch_valid,
    input logic [         `CEU_SLOT_W-1:0] launch_slot,
    input logic                            redirect_valid,
    input logic [         `CEU_SLOT_W-1:0] redirect_slot,
    input logic                            free_valid,
    input logic [         `CEU_SLOT_W-1:0] free_slot,
    input logic [          `CEU_WARPS-1:0] warp_valid,
    input logic [        `CEU_WARPS*2-1:0] ibuf_count,
    input logic                            fetch_valid,
    input logic [         `CEU_SLOT_W-1:0] fetch_slot,
    // Only the alignment bits and the opcode classes are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           `CEU_PC_W-1:0] fetch_pc,
    input logic [      2*`CEU_INSTR_W-1:0] fetch_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            fetch_second,
    input logic                            fetch_error,
    input logic [       `CEU_CONTEXTS-1:0] inval_req,
    input logic [       `CEU_CONTEXTS-1:0] inval_busy,
    input logic [       `CEU_CONTEXTS-1:0] ctx_busy,
    // Lookup copies of the ways, beside the arrays at the lookup's set
    input logic                            s1_valid,
    input logic [                WAYS-1:0] s1_way_valid,
    input logic [          WAYS*CTX_W-1:0] s1_way_ctx,
    input logic [          WAYS*TAG_W-1:0] s1_tags,
    input logic [                WAYS-1:0] set_valid,
    input logic [          WAYS*CTX_W-1:0] set_ctx,
    input logic [          WAYS*TAG_W-1:0] set_tags,
    // Preemption
    input logic [    `CEU_WARPS*CTX_W-1:0] warp_ctx,
    input logic [       `CEU_CONTEXTS-1:0] ctx_stop,
    input logic [       `CEU_CONTEXTS-1:0] fetch_busy,
    input logic [`CEU_WARPS*`CEU_PC_W-1:0] warp_pc,
    input logic [           `CEU_PC_W-1:0] redirect_pc,
    input logic [           `CEU_PC_W-1:0] launch_pc,
    input logic                            pick_fire,
    input logic [         `CEU_SLOT_W-1:0] pick_slot,
    input logic                            s0_valid,
    input logic [         `CEU_SLOT_W-1:0] s0_slot,
    input logic [         `CEU_SLOT_W-1:0] s1_slot
);

  // Also skip attempts that sample the cycle in which the reset register is low, because the
  // state is cleared only at the edge that ends it, where the register is high again
  logic rst_n_prev;
  wire  in_reset = !rst_n || !rst_n_prev;

  always @(posedge clk) rst_n_prev <= rst_n;

  localparam int WARPS = `CEU_WARPS;
  localparam int IDS = 1 << `CEU_IF_ID_W;
  localparam int CTXS = `CEU_CONTEXTS;

  logic ar_fire;
  logic r_fire;
  logic [IDS-1:0] burst_open;
  logic [`CEU_CTX_W-1:0] burst_ctx[IDS];
  logic [1:0] burst_beats[IDS];
  logic [WARPS-1:0] fetch_open;
  logic [WARPS-1:0] fetch_stopped;
  logic [WARPS-1:0] warp_touch;
  logic [2:0] first_class;
  logic [2:0] second_class;
  logic pair_stops;

  assign ar_fire = m_axi_ifetch_arvalid && m_axi_ifetch_arready;
  assign r_fire = m_axi_ifetch_rvalid && m_axi_ifetch_rready;
  assign first_class = fetch_instr[7:5];
  assign second_class = fetch_instr[`CEU_INSTR_W+7:`CEU_INSTR_W+5];

  // A class that decode sends to the control port whatever the variant
  // Memory and message classes go to the control port only when illegal,
  // which the class alone cannot tell, so only the classes that always stop
  // fetch are counted here
  function automatic logic ctrl_class(input logic [2:0] op_class);
    return (op_class == `CEU_CLASS_CTRL) || (op_class > `CEU_CLASS_MSG);
  endfunction

  assign pair_stops = fetch_error || ctrl_class(
      first_class
  ) || (fetch_second && ctrl_class(
      second_class
  ));

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      warp_touch[w] = (launch_valid && (launch_slot == w[`CEU_SLOT_W-1:0])) ||
          (redirect_valid && (redirect_slot == w[`CEU_SLOT_W-1:0])) || (free_valid && (free_slot == w[`CEU_SLOT_W-1:0]));
    end
  end

  // Track open bursts and each warp's outstanding fetch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open    <= '0;
      fetch_open    <= '0;
      fetch_stopped <= '0;
    end else begin
      if (ar_fire) begin
        burst_open[m_axi_ifetch_arid]  <= 1'b1;
        burst_ctx[m_axi_ifetch_arid]   <= m_axi_ifetch_aruser;
        burst_beats[m_axi_ifetch_arid] <= 2'd0;
      end
      if (r_fire) begin
        burst_beats[m_axi_ifetch_rid] <= burst_beats[m_axi_ifetch_rid] + 2'd1;
        if (m_axi_ifetch_rlast) begin
          burst_open[m_axi_ifetch_rid] <= 1'b0;
        end
      end
      for (int w = 0; w < WARPS; w++) begin
        if (warp_touch[w]) begin
          fetch_open[w]    <= 1'b0;
          fetch_stopped[w] <= 1'b0;
        end else if (fetch_valid && (fetch_slot == w[`CEU_SLOT_W-1:0])) begin
          fetch_open[w]    <= 1'b1;
          fetch_stopped[w] <= pair_stops;
        end else if (ibuf_count[2*w+:2] != 2'd0) begin
          fetch_open[w] <= 1'b0;
        end
      end
    end
  end

  // AXI read address channel
  property p_ar_hold;
    @(posedge clk) disable iff (in_reset)
    m_axi_ifetch_arvalid && !m_axi_ifetch_arready |=> m_axi_ifetch_arvalid &&
        $stable(
        m_axi_ifetch_arid
    ) && $stable(
        m_axi_ifetch_araddr
    ) && $stable(
        m_axi_ifetch_aruser
    ) && $stable(
        m_axi_ifetch_arlen
    );
  endproperty
  a_ar_hold :
  assert property (p_ar_hold);

  a_no_ar_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_ifetch_arvalid);
  a_no_r_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_ifetch_rready);

  a_ar_burst :
  assert property (@(posedge clk) disable iff (in_reset)
      m_axi_ifetch_arvalid |-> (m_axi_ifetch_arlen == 8'd3) && (m_axi_ifetch_arsize == 3'd4) &&
      (m_axi_ifetch_arburst == 2'b01) && (m_axi_ifetch_araddr[5:0] == 6'd0));

  a_ar_attr :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_ifetch_arvalid |-> $stable(
      m_axi_ifetch_arcache
  ) && $stable(
      m_axi_ifetch_arprot
  ));

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (in_reset) ar_fire |-> !burst_open[m_axi_ifetch_arid]);

  // AXI read data channel, as the fabric must behave
  a_r_open :
  assert property (@(posedge clk) disable iff (in_reset) r_fire |-> burst_open[m_axi_ifetch_rid]);

  a_r_last :
  assert property (@(posedge clk) disable iff (in_reset)
      r_fire |-> (m_axi_ifetch_rlast == (burst_beats[m_axi_ifetch_rid] == 2'd3)));

  // Fetch return
  a_fetch_live :
  assert property (@(posedge clk) disable iff (in_reset)
      fetch_valid && !(free_valid && (free_slot == fetch_slot)) |-> warp_valid[fetch_slot]);

  a_fetch_empty :
  assert property (@(posedge clk) disable iff (in_reset)
      fetch_valid |-> (ibuf_count[2*fetch_slot+:2] == 2'd0));

  a_fetch_once :
  assert property (@(posedge clk) disable iff (in_reset)
      fetch_valid |-> !fetch_open[fetch_slot] && !fetch_stopped[fetch_slot]);

  a_fetch_second :
  assert property (@(posedge clk) disable iff (in_reset)
      fetch_valid && fetch_second |-> !fetch_pc[4] && !fetch_error);

  a_fetch_aligned :
  assert property (@(posedge clk) disable iff (in_reset) fetch_valid |-> (fetch_pc[3:0] == 4'd0));

  // Invalidation and outstanding fills
  generate
    for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_ctx
      a_inval_busy :
      assert property (@(posedge clk) disable iff (in_reset) inval_req[ctx] |=> inval_busy[ctx]);

      for (genvar id = 0; id < IDS; id++) begin : g_id
        a_ctx_busy :
        assert property (@(posedge clk) disable iff (in_reset)
            burst_open[id] && (burst_ctx[id] == ctx) |-> ctx_busy[ctx]);
      end
    end
  endgenerate

  // Context stop and fetch busy
  // A pick reads the stop of the cycle before, so a stopped context's warp
  // is never picked from the second cycle of the stop on.
  function automatic logic [CTX_W-1:0] ctx_of(input logic [`CEU_SLOT_W-1:0] slot);
    return warp_ctx[CTX_W*slot+:CTX_W];
  endfunction

  logic [CTXS-1:0] stop_prev;

  always_ff @(posedge clk) stop_prev <= ctx_stop;

  a_no_pick_stopped :
  assert property (@(posedge clk) disable iff (in_reset) pick_fire |-> !stop_prev[ctx_of(
      pick_slot
  )]);

  // Every stage of a fetch, up to the write into the buffer, shows as busy
  // The report is registered, so each stage shows in the cycle after it.
  a_busy_pick :
  assert property (@(posedge clk) disable iff (in_reset) pick_fire |=> fetch_busy[$past(
      ctx_of(pick_slot)
  )]);

  a_busy_access :
  assert property (@(posedge clk) disable iff (in_reset)
      s0_valid && warp_valid[s0_slot] |=> fetch_busy[$past(
      ctx_of(s0_slot)
  )]);

  a_busy_lookup :
  assert property (@(posedge clk) disable iff (in_reset)
      s1_valid && warp_valid[s1_slot] |=> fetch_busy[$past(
      ctx_of(s1_slot)
  )]);

  a_busy_return :
  assert property (@(posedge clk) disable iff (in_reset)
      fetch_valid && warp_valid[fetch_slot] |=> fetch_busy[$past(
      ctx_of(fetch_slot)
  )]);

  // Once low after the first cycle of a stop, the report stays low, which
  // is what lets the save engine read it a cycle late
  generate
    for (genvar c = 0; c < CTXS; c++) begin : g_busy_stop
      a_busy_stays_low :
      assert property (@(posedge clk) disable iff (in_reset)
          stop_prev[c] && ctx_stop[c] && !fetch_busy[c] |=> !fetch_busy[c]);
    end
  endgenerate

  // The next fetch address follows the pair that reaches the buffer
  a_pc_after_pair :
  assert property (@(posedge clk) disable iff (in_reset)
      fetch_valid && !warp_touch[fetch_slot] |->
      warp_pc[`CEU_PC_W*fetch_slot+:`CEU_PC_W] ==
      fetch_pc + (fetch_error ? 32'd0 : (fetch_second ? 32'd32 : 32'd16)));

  a_pc_redirect :
  assert property (@(posedge clk) disable iff (in_reset)
      redirect_valid && !(launch_valid && launch_slot == redirect_slot) |=>
      warp_pc[`CEU_PC_W*$past(
      redirect_slot
  )+:`CEU_PC_W] == {$past(
      redirect_pc[`CEU_PC_W-1:4]
  ), 4'd0});

  a_pc_launch :
  assert property (@(posedge clk) disable iff (in_reset) launch_valid |=> warp_pc[`CEU_PC_W*$past(
      launch_slot
  )+:`CEU_PC_W] == {$past(
      launch_pc[`CEU_PC_W-1:4]
  ), 4'd0});

  c_stop_in_flight :
  cover property (@(posedge clk) disable iff (in_reset) |(ctx_stop & fetch_busy));

  // Lookup copies of the ways
  // The lookup compares registered copies of the ways read a cycle earlier,
  // which must match the arrays at its own set in the lookup cycle
  a_lookup_valid :
  assert property (@(posedge clk) disable iff (in_reset) s1_valid |-> s1_way_valid == set_valid);

  generate
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      a_lookup_way :
      assert property (@(posedge clk) disable iff (in_reset)
          s1_valid && set_valid[way] |-> (s1_way_ctx[CTX_W*way+:CTX_W] == set_ctx[CTX_W*way+:CTX_W])
          && (s1_tags[TAG_W*way+:TAG_W] == set_tags[TAG_W*way+:TAG_W]));
    end
  endgenerate

  // Coverage of the cases the unit must handle
  c_fetch_error :
  cover property (@(posedge clk) disable iff (in_reset) fetch_valid && fetch_error);
  c_ar_stall :
  cover property (@(posedge clk) disable iff (in_reset)
      m_axi_ifetch_arvalid && !m_axi_ifetch_arready);
  c_all_ids :
  cover property (@(posedge clk) disable iff (in_reset) &burst_open);
  c_pair :
  cover property (@(posedge clk) disable iff (in_reset) fetch_valid && fetch_second);

endmodule

bind ceu_ifetch ceu_ifetch_chk #(
    .WAYS (WAYS),
    .TAG_W(TAG_W),
    .CTX_W(CTX_W)
) u_ifetch_chk (
    .clk(clk),
    .rst_n(rst_n_reg),
    .m_axi_ifetch_arvalid(m_axi_ifetch_arvalid),
    .m_axi_ifetch_arready(m_axi_ifetch_arready),
    .m_axi_ifetch_arid(m_axi_ifetch_arid),
    .m_axi_ifetch_araddr(m_axi_ifetch_araddr),
    .m_axi_ifetch_arlen(m_axi_ifetch_arlen),
    .m_axi_ifetch_arsize(m_axi_ifetch_arsize),
    .m_axi_ifetch_arburst(m_axi_ifetch_arburst),
    .m_axi_ifetch_arcache(m_axi_ifetch_arcache),
    .m_axi_ifetch_arprot(m_axi_ifetch_arprot),
    .m_axi_ifetch_aruser(m_axi_ifetch_aruser),
    .m_axi_ifetch_rvalid(m_axi_ifetch_rvalid),
    .m_axi_ifetch_rready(m_axi_ifetch_rready),
    .m_axi_ifetch_rid(m_axi_ifetch_rid),
    .m_axi_ifetch_rlast(m_axi_ifetch_rlast),
    .launch_valid(launch_valid),
    .launch_slot(launch_slot),
    .redirect_valid(redirect_valid),
    .redirect_slot(redirect_slot),
    .free_valid(free_valid),
    .free_slot(free_slot),
    .warp_valid(warp_valid),
    .ibuf_count(ibuf_count),
    .fetch_valid(fetch_valid),
    .fetch_slot(fetch_slot),
    .fetch_pc(fetch_pc),
    .fetch_instr(fetch_instr),
    .fetch_second(fetch_second),
    .fetch_error(fetch_error),
    .inval_req(inval_req),
    .inval_busy(inval_busy),
    .ctx_busy(ctx_busy),
    .s1_valid(s1_valid_reg),
    .s1_way_valid(s1_way_valid_reg),
    .s1_way_ctx(s1_way_ctx_reg),
    .s1_tags(s1_tag_reg),
    .set_valid(line_valid_reg[WAYS*s1_set+:WAYS]),
    .set_ctx({
      line_ctx_reg[WAYS*s1_set+3],
      line_ctx_reg[WAYS*s1_set+2],
      line_ctx_reg[WAYS*s1_set+1],
      line_ctx_reg[WAYS*s1_set]
    }),
    .set_tags({
      g_tag[3].tag_reg[s1_set],
      g_tag[2].tag_reg[s1_set],
      g_tag[1].tag_reg[s1_set],
      g_tag[0].tag_reg[s1_set]
    }),
    .warp_ctx(warp_ctx),
    .ctx_stop(ctx_stop),
    .fetch_busy(fetch_busy),
    .warp_pc(warp_pc),
    .redirect_pc(redirect_pc),
    .launch_pc(launch_pc),
    .pick_fire(pick_fire),
    .pick_slot(pick_slot),
    .s0_valid(s0_valid_reg),
    .s0_slot(s0_slot_reg),
    .s1_slot(s1_slot_reg)
);
