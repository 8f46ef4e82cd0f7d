// Load-store unit

`include "ceu_defs.vh"

module ceu_lsu #(
    parameter GLB_QUEUE        = 8,
    parameter SLM_QUEUE        = 2,
    parameter L1_SETS          = `CEU_L1_SETS,
    parameter L1_MISS_ENTRIES  = `CEU_MISS_ENTRIES,
    parameter L1_WRITE_ENTRIES = `CEU_WTAB_ENTRIES
) (
    input wire clk,
    input wire rst_n,

    // Collected memory instructions
    input wire in_valid,
    output wire in_ready,
    input wire [`CEU_ISS_W-1:0] in_bus,
    input wire [`CEU_LSRC_N*`CEU_VEC_W-1:0] in_src,

    // Configuration and context state
    input wire [`CEU_CONTEXTS*17-1:0] cfg_slm_base,
    input wire [`CEU_CONTEXTS*17-1:0] cfg_slm_limit,
    input wire [7:0] cfg_retry_limit,
    input wire [`CEU_CONTEXTS*2-1:0] ctx_state,
    input wire [`CEU_CONTEXTS-1:0] inval_req,
    output wire [`CEU_CONTEXTS-1:0] lsu_inval_busy,
    input wire [`CEU_CONTEXTS-1:0] slm_zero_req,
    output wire [`CEU_CONTEXTS-1:0] slm_zero_busy,
    output wire [`CEU_CONTEXTS-1:0] lsu_ctx_busy,

    // Issue holds
    output wire glb_leave,
    output wire slm_leave,

    // Scoreboard
    output wire mem_inc_valid,
    output wire [`CEU_SLOT_W-1:0] mem_inc_slot,
    output wire mem_dec_valid,
    output wire [`CEU_SLOT_W-1:0] mem_dec_slot,
    output wire src_done_valid,
    output wire [`CEU_SLOT_W-1:0] src_done_slot,
    output wire agu_rel_valid,
    output wire [`CEU_SLOT_W-1:0] agu_rel_slot,
    output wire [`CEU_SB_ID_W-1:0] agu_rel_id,
    output wire wb_rel_valid,
    output wire [`CEU_SLOT_W-1:0] wb_rel_slot,
    output wire [`CEU_SB_ID_W-1:0] wb_rel_id,

    // Register file writer
    output wire rf_wr_valid,
    input wire rf_wr_ready,
    output wire [1:0] rf_wr_bank,
    output wire [`CEU_ROW_W-1:0] rf_wr_row,
    output wire [`CEU_VEC_W-1:0] rf_wr_data,
    output wire [`CEU_CHANNELS-1:0] rf_wr_mask,

    // Faults and retire events
    output wire agu_fault_valid,
    output wire [`CEU_FREP_W-1:0] agu_fault_report,
    output wire fault_valid,
    output wire [`CEU_FREP_W-1:0] fault_report,
    output wire agu_ret_valid,
    output wire [`CEU_RET_W-1:0] agu_ret_bus,
    output wire wb_ret_valid,
    output wire [`CEU_RET_W-1:0] wb_ret_bus,

    // Save engine reads and writes on the data master
    output wire cs_rd_cmd_ready,
    input wire cs_rd_cmd_valid,
    input wire [`CEU_AXI_TAG_W-1:0] cs_rd_cmd_tag,
    input wire [`CEU_AXI_ADDR_W-1:0] cs_rd_cmd_addr,
    input wire cs_rd_cmd_pair,
    input wire [`CEU_CTX_W-1:0] cs_rd_cmd_ctx,
    output wire cs_rd_rsp_valid,
    output wire [`CEU_AXI_TAG_W-1:0] cs_rd_rsp_tag,
    output wire cs_rd_rsp_half,
    output wire [`CEU_LINE_W-1:0] cs_rd_rsp_data,
    output wire [1:0] cs_rd_rsp_resp,
    input wire cs_wr_cmd_valid,
    output wire cs_wr_cmd_ready,
    input wire [`CEU_AXI_TAG_W-1:0] cs_wr_cmd_tag,
    input wire [`CEU_AXI_ADDR_W-1:0] cs_wr_cmd_addr,
    input wire [`CEU_LINE_W-1:0] cs_wr_cmd_data,
    input wire [`CEU_CTX_W-1:0] cs_wr_cmd_ctx,
    output wire cs_wr_rsp_valid,
    output wire [`CEU_AXI_TAG_W-1:0] cs_wr_rsp_tag,
    output wire [1:0] cs_wr_rsp_resp,

    // Data master
    output wire m_axi_mem_awvalid,
    input wire m_axi_mem_awready,
    output wire [`CEU_MEM_ID_W-1:0] m_axi_mem_awid,
    output wire [`CEU_AXI_ADDR_W-1:0] m_axi_mem_awaddr,
    output wire [7:0] m_axi_mem_awlen,
    output wire [2:0] m_axi_mem_awsize,
    output wire [1:0] m_axi_mem_awburst,
    output wire m_axi_mem_awlock,
    output wire [3:0] m_axi_mem_awcache,
    output wire [2:0] m_axi_mem_awprot,
    output wire [3:0] m_axi_mem_awqos,
    output wire [`CEU_AXI_USER_W-1:0] m_axi_mem_awuser,
    output wire m_axi_mem_wvalid,
    input wire m_axi_mem_wready,
    output wire [`CEU_MEM_DATA_W-1:0] m_axi_mem_wdata,
    output wire [`CEU_MEM_DATA_W/8-1:0] m_axi_mem_wstrb,
    output wire m_axi_mem_wlast,
    input wire m_axi_mem_bvalid,
    output wire m_axi_mem_bready,
    input wire [`CEU_MEM_ID_W-1:0] m_axi_mem_bid,
    input wire [1:0] m_axi_mem_bresp,
    output wire m_axi_mem_arvalid,
    input wire m_axi_mem_arready,
    output wire [`CEU_MEM_ID_W-1:0] m_axi_mem_arid,
    output wire [`CEU_AXI_ADDR_W-1:0] m_axi_mem_araddr,
    output wire [7:0] m_axi_mem_arlen,
    output wire [2:0] m_axi_mem_arsize,
    output wire [1:0] m_axi_mem_arburst,
    output wire m_axi_mem_arlock,
    output wire [3:0] m_axi_mem_arcache,
    output wire [2:0] m_axi_mem_arprot,
    output wire [3:0] m_axi_mem_arqos,
    output wire [`CEU_AXI_USER_W-1:0] m_axi_mem_aruser,
    input wire m_axi_mem_rvalid,
    output wire m_axi_mem_rready,
    input wire [`CEU_MEM_ID_W-1:0] m_axi_mem_rid,
    input wire [`CEU_MEM_DATA_W-1:0] m_axi_mem_rdata,
    input wire [1:0] m_axi_mem_rresp,
    input wire m_axi_mem_rlast
);

  localparam CTXS = `CEU_CONTEXTS;
  localparam TAG_W = `CEU_AXI_TAG_W;

  // Instruction table allocation
  wire itab_free;
  wire [`CEU_ITAB_W-1:0] itab_free_id;
  wire itab_alloc_valid;
  wire [`CEU_ITAB_W-1:0] itab_alloc_id;
  wire [`CEU_ISS_W-1:0] itab_alloc_bus;

  // Checked instructions
  wire glb_valid;
  wire glb_ready;
  wire [`CEU_LI_W-1:0] glb_bus;
  wire slm_valid;
  wire slm_ready;
  wire [`CEU_LI_W-1:0] slm_bus;

  // Line requests and pieces
  wire req_valid;
  wire req_ready;
  wire [`CEU_LR_W-1:0] req_bus;
  wire drop_valid;
  wire drop_ready;
  wire [`CEU_LP_W-1:0] drop_bus;
  wire l1_piece_valid;
  wire l1_piece_ready;
  wire [`CEU_LP_W-1:0] l1_piece_bus;
  wire slm_piece_valid;
  wire slm_piece_ready;
  wire [`CEU_LP_W-1:0] slm_piece_bus;

  // Memory commands and responses
  wire rd_cmd_valid;
  wire rd_cmd_ready;
  wire [TAG_W-1:0] rd_cmd_tag;
  wire [31:0] rd_cmd_addr;
  wire rd_cmd_pair;
  wire rd_cmd_excl;
  wire [1:0] rd_cmd_ctx;
  wire rd_rsp_valid;
  wire rd_rsp_ready;
  wire [TAG_W-1:0] rd_rsp_tag;
  wire rd_rsp_half;
  wire [`CEU_LINE_W-1:0] rd_rsp_data;
  wire [1:0] rd_rsp_resp;
  wire wr_cmd_valid;
  wire wr_cmd_ready;
  wire [TAG_W-1:0] wr_cmd_tag;
  wire [31:0] wr_cmd_addr;
  wire [`CEU_LINE_W-1:0] wr_cmd_data;
  wire [`CEU_LINE_BYTES-1:0] wr_cmd_strb;
  wire wr_cmd_excl;
  wire [1:0] wr_cmd_ctx;
  wire wr_rsp_valid;
  wire [TAG_W-1:0] wr_rsp_tag;
  wire [1:0] wr_rsp_resp;

  // Context busy per unit
  wire [CTXS-1:0] l1_ctx_busy;
  wire [CTXS-1:0] axi_ctx_busy;
  wire [CTXS-1:0] slm_ctx_busy;

  // Address check, table allocation and destination queues
  ceu_lsu_agu #(
      .GLB_QUEUE(GLB_QUEUE),
      .SLM_QUEUE(SLM_QUEUE)
  ) u_agu (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_bus(in_bus),
      .in_src(in_src),
      .cfg_slm_base(cfg_slm_base),
      .cfg_slm_limit(cfg_slm_limit),
      .itab_free(itab_free),
      .itab_free_id(itab_free_id),
      .itab_alloc_valid(itab_alloc_valid),
      .itab_alloc_id(itab_alloc_id),
      .itab_alloc_bus(itab_alloc_bus),
      .mem_inc_valid(mem_inc_valid),
      .mem_inc_slot(mem_inc_slot),
      .glb_valid(glb_valid),
      .glb_ready(glb_ready),
      .glb_bus(glb_bus),
      .glb_leave(glb_leave),
      .slm_valid(slm_valid),
      .slm_ready(slm_ready),
      .slm_bus(slm_bus),
      .slm_leave(slm_leave),
      .src_done_valid(src_done_valid),
      .src_done_slot(src_done_slot),
      .fault_valid(agu_fault_valid),
      .fault_report(agu_fault_report),
      .ret_valid(agu_ret_valid),
      .ret_bus(agu_ret_bus),
      .rel_valid(agu_rel_valid),
      .rel_slot(agu_rel_slot),
      .rel_id(agu_rel_id)
  );

  // Coalescer
  ceu_lsu_coal u_coal (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(glb_valid),
      .in_ready(glb_ready),
      .in_bus(glb_bus),
      .ctx_state(ctx_state),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_bus(req_bus),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_bus(drop_bus)
  );

  // L1 data cache
  ceu_lsu_l1 #(
      .SETS         (L1_SETS),
      .MISS_ENTRIES (L1_MISS_ENTRIES),
      .WRITE_ENTRIES(L1_WRITE_ENTRIES)
  ) u_l1 (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_bus(req_bus),
      .ctx_state(ctx_state),
      .cfg_retry_limit(cfg_retry_limit),
      .inval_req(inval_req),
      .inval_busy(lsu_inval_busy),
      .piece_valid(l1_piece_valid),
      .piece_ready(l1_piece_ready),
      .piece_bus(l1_piece_bus),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_tag(rd_cmd_tag),
      .rd_cmd_addr(rd_cmd_addr),
      .rd_cmd_pair(rd_cmd_pair),
      .rd_cmd_excl(rd_cmd_excl),
      .rd_cmd_ctx(rd_cmd_ctx),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp_tag(rd_rsp_tag),
      .rd_rsp_half(rd_rsp_half),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_resp(rd_rsp_resp),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd_tag(wr_cmd_tag),
      .wr_cmd_addr(wr_cmd_addr),
      .wr_cmd_data(wr_cmd_data),
      .wr_cmd_strb(wr_cmd_strb),
      .wr_cmd_excl(wr_cmd_excl),
      .wr_cmd_ctx(wr_cmd_ctx),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp_tag(wr_rsp_tag),
      .wr_rsp_resp(wr_rsp_resp),
      .ctx_busy(l1_ctx_busy)
  );

  // AXI master
  ceu_lsu_axi u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_tag(rd_cmd_tag),
      .rd_cmd_addr(rd_cmd_addr),
      .rd_cmd_pair(rd_cmd_pair),
      .rd_cmd_excl(rd_cmd_excl),
      .rd_cmd_ctx(rd_cmd_ctx),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp_tag(rd_rsp_tag),
      .rd_rsp_half(rd_rsp_half),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_resp(rd_rsp_resp),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd_tag(wr_cmd_tag),
      .wr_cmd_addr(wr_cmd_addr),
      .wr_cmd_data(wr_cmd_data),
      .wr_cmd_strb(wr_cmd_strb),
      .wr_cmd_excl(wr_cmd_excl),
      .wr_cmd_ctx(wr_cmd_ctx),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp_tag(wr_rsp_tag),
      .wr_rsp_resp(wr_rsp_resp),
      .ctx_busy(axi_ctx_busy),
      .cs_rd_cmd_valid(cs_rd_cmd_valid),
      .cs_rd_cmd_ready(cs_rd_cmd_ready),
      .cs_rd_cmd_tag(cs_rd_cmd_tag),
      .cs_rd_cmd_addr(cs_rd_cmd_addr),
      .cs_rd_cmd_pair(cs_rd_cmd_pair),
      .cs_rd_cmd_ctx(cs_rd_cmd_ctx),
      .cs_rd_rsp_valid(cs_rd_rsp_valid),
      .cs_rd_rsp_tag(cs_rd_rsp_tag),
      .cs_rd_rsp_half(cs_rd_rsp_half),
      .cs_rd_rsp_data(cs_rd_rsp_data),
      .cs_rd_rsp_resp(cs_rd_rsp_resp),
      .cs_wr_cmd_valid(cs_wr_cmd_valid),
      .cs_wr_cmd_ready(cs_wr_cmd_ready),
      .cs_wr_cmd_tag(cs_wr_cmd_tag),
      .cs_wr_cmd_addr(cs_wr_cmd_addr),
      .cs_wr_cmd_data(cs_wr_cmd_data),
      .cs_wr_cmd_ctx(cs_wr_cmd_ctx),
      .cs_wr_rsp_valid(cs_wr_rsp_valid),
      .cs_wr_rsp_tag(cs_wr_rsp_tag),
      .cs_wr_rsp_resp(cs_wr_rsp_resp),
      .m_axi_mem_awvalid(m_axi_mem_awvalid),
      .m_axi_mem_awready(m_axi_mem_awready),
      .m_axi_mem_awid(m_axi_mem_awid),
      .m_axi_mem_awaddr(m_axi_mem_awaddr),
      .m_axi_mem_awlen(m_axi_mem_awlen),
      .m_axi_mem_awsize(m_axi_mem_awsize),
      .m_axi_mem_awburst(m_axi_mem_awburst),
      .m_axi_mem_awlock(m_axi_mem_awlock),
      .m_axi_mem_awcache(m_axi_mem_awcache),
      .m_axi_mem_awprot(m_axi_mem_awprot),
      .m_axi_mem_awqos(m_axi_mem_awqos),
      .m_axi_mem_awuser(m_axi_mem_awuser),
      .m_axi_mem_wvalid(m_axi_mem_wvalid),
      .m_axi_mem_wready(m_axi_mem_wready),
      .m_axi_mem_wdata(m_axi_mem_wdata),
      .m_axi_mem_wstrb(m_axi_mem_wstrb),
      .m_axi_mem_wlast(m_axi_mem_wlast),
      .m_axi_mem_bvalid(m_axi_mem_bvalid),
      .m_axi_mem_bready(m_axi_mem_bready),
      .m_axi_mem_bid(m_axi_mem_bid),
      .m_axi_mem_bresp(m_axi_mem_bresp),
      .m_axi_mem_arvalid(m_axi_mem_arvalid),
      .m_axi_mem_arready(m_axi_mem_arready),
      .m_axi_mem_arid(m_axi_mem_arid),
      .m_axi_mem_araddr(m_axi_mem_araddr),
      .m_axi_mem_arlen(m_axi_mem_arlen),
      .m_axi_mem_arsize(m_axi_mem_arsize),
      .m_axi_mem_arburst(m_axi_mem_arburst),
      .m_axi_mem_arlock(m_axi_mem_arlock),
      .m_axi_mem_arcache(m_axi_mem_arcache),
      .m_axi_mem_arprot(m_axi_mem_arprot),
      .m_axi_mem_arqos(m_axi_mem_arqos),
      .m_axi_mem_aruser(m_axi_mem_aruser),
      .m_axi_mem_rvalid(m_axi_mem_rvalid),
      .m_axi_mem_rready(m_axi_mem_rready),
      .m_axi_mem_rid(m_axi_mem_rid),
      .m_axi_mem_rdata(m_axi_mem_rdata),
      .m_axi_mem_rresp(m_axi_mem_rresp),
      .m_axi_mem_rlast(m_axi_mem_rlast)
  );

  // Shared local memory
  ceu_lsu_slm u_slm (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(slm_valid),
      .in_ready(slm_ready),
      .in_bus(slm_bus),
      .ctx_state(ctx_state),
      .cfg_slm_base(cfg_slm_base),
      .cfg_slm_limit(cfg_slm_limit),
      .slm_zero_req(slm_zero_req),
      .slm_zero_busy(slm_zero_busy),
      .piece_valid(slm_piece_valid),
      .piece_ready(slm_piece_ready),
      .piece_bus(slm_piece_bus),
      .ctx_busy(slm_ctx_busy)
  );

  // Return and retirement
  ceu_lsu_ret u_ret (
      .clk(clk),
      .rst_n(rst_n),
      .itab_free(itab_free),
      .itab_free_id(itab_free_id),
      .itab_alloc_valid(itab_alloc_valid),
      .itab_alloc_id(itab_alloc_id),
      .itab_alloc_bus(itab_alloc_bus),
      .ctx_state(ctx_state),
      .l1_piece_valid(l1_piece_valid),
      .l1_piece_ready(l1_piece_ready),
      .l1_piece_bus(l1_piece_bus),
      .slm_piece_valid(slm_piece_valid),
      .slm_piece_ready(slm_piece_ready),
      .slm_piece_bus(slm_piece_bus),
      .drop_piece_valid(drop_valid),
      .drop_piece_ready(drop_ready),
      .drop_piece_bus(drop_bus),
      .rf_wr_valid(rf_wr_valid),
      .rf_wr_ready(rf_wr_ready),
      .rf_wr_bank(rf_wr_bank),
      .rf_wr_row(rf_wr_row),
      .rf_wr_data(rf_wr_data),
      .rf_wr_mask(rf_wr_mask),
      .ret_valid(wb_ret_valid),
      .ret_bus(wb_ret_bus),
      .rel_valid(wb_rel_valid),
      .rel_slot(wb_rel_slot),
      .rel_id(wb_rel_id),
      .mem_dec_valid(mem_dec_valid),
      .mem_dec_slot(mem_dec_slot),
      .fault_valid(fault_valid),
      .fault_report(fault_report),
      .unit_ctx_busy({slm_ctx_busy, axi_ctx_busy, l1_ctx_busy}),
      .ctx_busy(lsu_ctx_busy)
  );

endmodule
