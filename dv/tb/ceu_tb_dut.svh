// Clock, interfaces and the top under test, shared by the RTL and gate-level
// testbenches, each of which defines CEU_TB_DUT

  logic clk = 1'b0;

  // Run the core clock at 333 MHz
  always #1.5 clk = ~clk;

  ceu_ctl_if ctl (.clk(clk));
  ceu_stream_if dispatch (.clk(clk));
  ceu_stream_if done (.clk(clk));
  ceu_apb_if apb (.clk(clk));
  ceu_axi_if ifetch (.clk(clk));
  ceu_axi_if mem (.clk(clk));
  ceu_stream_if sampler_req (.clk(clk));
  ceu_stream_if sampler_rsp (.clk(clk));
  ceu_stream_if rt (.clk(clk));

  logic irq;
  logic [`CEU_CONTEXTS*5-1:0] headroom_warps;
  logic [`CEU_CONTEXTS*9-1:0] headroom_blocks;

  `CEU_TB_DUT u_dut (
      .clk                 (clk),
      .rst_n               (ctl.rst_n),
      .s_dispatch_tvalid   (dispatch.tvalid),
      .s_dispatch_tready   (dispatch.tready),
      .s_dispatch_tdata    (dispatch.tdata[127:0]),
      .s_dispatch_tlast    (dispatch.tlast),
      .m_done_tvalid       (done.tvalid),
      .m_done_tready       (done.tready),
      .m_done_tdata        (done.tdata[31:0]),
      .m_axi_ifetch_arvalid(ifetch.arvalid),
      .m_axi_ifetch_arready(ifetch.arready),
      .m_axi_ifetch_arid   (ifetch.arid[`CEU_IF_ID_W-1:0]),
      .m_axi_ifetch_araddr (ifetch.araddr),
      .m_axi_ifetch_arlen  (ifetch.arlen),
      .m_axi_ifetch_arsize (ifetch.arsize),
      .m_axi_ifetch_arburst(ifetch.arburst),
      .m_axi_ifetch_arlock (ifetch.arlock),
      .m_axi_ifetch_arcache(),
      .m_axi_ifetch_arprot (),
      .m_axi_ifetch_arqos  (),
      .m_axi_ifetch_aruser (ifetch.aruser),
      .m_axi_ifetch_rvalid (ifetch.rvalid),
      .m_axi_ifetch_rready (ifetch.rready),
      .m_axi_ifetch_rid    (ifetch.rid[`CEU_IF_ID_W-1:0]),
      .m_axi_ifetch_rdata  (ifetch.rdata[`CEU_IF_DATA_W-1:0]),
      .m_axi_ifetch_rresp  (ifetch.rresp),
      .m_axi_ifetch_rlast  (ifetch.rlast),
      .m_axi_mem_awvalid   (mem.awvalid),
      .m_axi_mem_awready   (mem.awready),
      .m_axi_mem_awid      (mem.awid),
      .m_axi_mem_awaddr    (mem.awaddr),
      .m_axi_mem_awlen     (mem.awlen),
      .m_axi_mem_awsize    (mem.awsize),
      .m_axi_mem_awburst   (mem.awburst),
      .m_axi_mem_awlock    (mem.awlock),
      .m_axi_mem_awcache   (),
      .m_axi_mem_awprot    (),
      .m_axi_mem_awqos     (),
      .m_axi_mem_awuser    (mem.awuser),
      .m_axi_mem_wvalid    (mem.wvalid),
      .m_axi_mem_wready    (mem.wready),
      .m_axi_mem_wdata     (mem.wdata),
      .m_axi_mem_wstrb     (mem.wstrb),
      .m_axi_mem_wlast     (mem.wlast),
      .m_axi_mem_bvalid    (mem.bvalid),
      .m_axi_mem_bready    (mem.bready),
      .m_axi_mem_bid       (mem.bid),
      .m_axi_mem_bresp     (mem.bresp),
      .m_axi_mem_arvalid   (mem.arvalid),
      .m_axi_mem_arready   (mem.arready),
      .m_axi_mem_arid      (mem.arid),
      .m_axi_mem_araddr    (mem.araddr),
      .m_axi_mem_arlen     (mem.arlen),
      .m_axi_mem_arsize    (mem.arsize),
      .m_axi_mem_arburst   (mem.arburst),
      .m_axi_mem_arlock    (mem.arlock),
      .m_axi_mem_arcache   (),
      .m_axi_mem_arprot    (),
      .m_axi_mem_arqos     (),
      .m_axi_mem_aruser    (mem.aruser),
      .m_axi_mem_rvalid    (mem.rvalid),
      .m_axi_mem_rready    (mem.rready),
      .m_axi_mem_rid       (mem.rid),
      .m_axi_mem_rdata     (mem.rdata),
      .m_axi_mem_rresp     (mem.rresp),
      .m_axi_mem_rlast     (mem.rlast),
      .s_apb_psel          (apb.psel),
      .s_apb_penable       (apb.penable),
      .s_apb_pwrite        (apb.pwrite),
      .s_apb_paddr         (apb.paddr),
      .s_apb_pwdata        (apb.pwdata),
      .s_apb_pstrb         (apb.pstrb),
      .s_apb_pprot         (apb.pprot),
      .s_apb_prdata        (apb.prdata),
      .s_apb_pready        (apb.pready),
      .s_apb_pslverr       (apb.pslverr),
      .irq                 (irq),
      .ctx_headroom_warps  (headroom_warps),
      .ctx_headroom_blocks (headroom_blocks)
`ifndef CEU_TB_C,
      .m_sampler_req_tvalid(sampler_req.tvalid),
      .m_sampler_req_tready(sampler_req.tready),
      .m_sampler_req_tdata (sampler_req.tdata),
      .m_sampler_req_tlast (sampler_req.tlast),
      .s_sampler_rsp_tvalid(sampler_rsp.tvalid),
      .s_sampler_rsp_tready(sampler_rsp.tready),
      .s_sampler_rsp_tdata (sampler_rsp.tdata),
      .s_sampler_rsp_tlast (sampler_rsp.tlast),
      .m_rt_tvalid         (rt.tvalid),
      .m_rt_tready         (rt.tready),
      .m_rt_tdata          (rt.tdata),
      .m_rt_tlast          (rt.tlast)
`endif
  );

  // Upper bits of the shared interfaces are unused by the narrower ports
  assign ifetch.arid[3:`CEU_IF_ID_W] = '0;
  assign done.tdata[255:32] = '0;
