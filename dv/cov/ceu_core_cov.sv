// Port, reset and kill coverage

`include "ceu_defs.vh"

module ceu_core_cov (
    input logic                       clk,
    input logic                       rst_n,
    // Ports
    input logic                       s_dispatch_tvalid,
    input logic                       s_dispatch_tready,
    input logic                       s_dispatch_tlast,
    input logic                       s_apb_psel,
    input logic                       m_axi_ifetch_arvalid,
    input logic                       m_axi_ifetch_arready,
    input logic                       m_axi_ifetch_rvalid,
    input logic                       m_axi_ifetch_rready,
    input logic                       m_axi_ifetch_rlast,
    input logic [                1:0] m_axi_ifetch_rresp,
    input logic                       m_axi_mem_arvalid,
    input logic                       m_axi_mem_arready,
    input logic                       m_axi_mem_rvalid,
    input logic                       m_axi_mem_rready,
    input logic                       m_axi_mem_rlast,
    input logic [                1:0] m_axi_mem_rresp,
    input logic                       m_axi_mem_awvalid,
    input logic                       m_axi_mem_awready,
    input logic                       m_axi_mem_bvalid,
    input logic                       m_axi_mem_bready,
    input logic [                1:0] m_axi_mem_bresp,
    input logic                       m_sampler_req_tvalid,
    input logic                       m_sampler_req_tready,
    input logic                       m_sampler_req_tlast,
    input logic                       s_sampler_rsp_tvalid,
    input logic                       s_sampler_rsp_tready,
    input logic                       s_sampler_rsp_tlast,
    input logic                       m_rt_tvalid,
    // Kill and the work a context has outstanding
    input logic [`CEU_CONTEXTS*2-1:0] ctx_state,
    input logic [  `CEU_CONTEXTS-1:0] cmd_kill,
    input logic [  `CEU_CONTEXTS-1:0] load_busy,
    input logic [  `CEU_CONTEXTS-1:0] store_open,
    input logic [  `CEU_CONTEXTS-1:0] atom_open,
    input logic [  `CEU_CONTEXTS-1:0] slm_busy,
    input logic [  `CEU_CONTEXTS-1:0] msg_busy,
    input logic [  `CEU_CONTEXTS-1:0] slm_atom_bank_recent
);

  covergroup cg_axi_response @(posedge clk iff rst_n);
    ifetch_r: coverpoint m_axi_ifetch_rresp iff (m_axi_ifetch_rvalid && m_axi_ifetch_rready) {
      bins okay = {`CEU_RESP_OKAY};
      bins slverr = {`CEU_RESP_SLVERR};
      bins decerr = {`CEU_RESP_DECERR};
    }
    mem_r: coverpoint m_axi_mem_rresp iff (m_axi_mem_rvalid && m_axi_mem_rready) {
      bins okay = {`CEU_RESP_OKAY};
      bins exokay = {`CEU_RESP_EXOKAY};
      bins slverr = {`CEU_RESP_SLVERR};
      bins decerr = {`CEU_RESP_DECERR};
    }
    mem_b: coverpoint m_axi_mem_bresp iff (m_axi_mem_bvalid && m_axi_mem_bready) {
      bins okay = {`CEU_RESP_OKAY};
      bins exokay = {`CEU_RESP_EXOKAY};
      bins slverr = {`CEU_RESP_SLVERR};
      bins decerr = {`CEU_RESP_DECERR};
    }
  endgroup

  // Traffic in flight on each port
  logic in_packet;
  int   ifetch_reads;
  int   mem_reads;
  int   mem_writes;
  int   samples;
  logic rst_n_before;

  // Count up and down, never below zero, because a stray response after a reset has no request
  function automatic int step(int count, logic up, logic down);
    return (count == 0 && down && !up) ? 0 : count + int'(up) - int'(down);
  endfunction

  always @(posedge clk) begin
    rst_n_before <= rst_n;
    if (!rst_n) begin
      in_packet <= 1'b0;
      ifetch_reads <= 0;
      mem_reads <= 0;
      mem_writes <= 0;
      samples <= 0;
    end else begin
      if (s_dispatch_tvalid && s_dispatch_tready) in_packet <= !s_dispatch_tlast;
      ifetch_reads <= step(
          ifetch_reads,
          m_axi_ifetch_arvalid && m_axi_ifetch_arready,
          m_axi_ifetch_rvalid && m_axi_ifetch_rready && m_axi_ifetch_rlast
      );
      mem_reads <= step(
          mem_reads,
          m_axi_mem_arvalid && m_axi_mem_arready,
          m_axi_mem_rvalid && m_axi_mem_rready && m_axi_mem_rlast
      );
      mem_writes <= step(
          mem_writes, m_axi_mem_awvalid && m_axi_mem_awready, m_axi_mem_bvalid && m_axi_mem_bready
      );
      samples <= step(
          samples,
          m_sampler_req_tvalid && m_sampler_req_tready && m_sampler_req_tlast,
          s_sampler_rsp_tvalid && s_sampler_rsp_tready && s_sampler_rsp_tlast
      );
    end
  end

  covergroup cg_reset with function sample (int kind);
    reset_cp: coverpoint kind {
      bins during_dispatch_packet = {1};
      bins during_apb_access = {2};
      bins during_fetch_reads = {3};
      bins during_mem_reads = {4};
      bins during_mem_writes = {5};
      bins during_samples = {6};
      bins during_rt_packet = {7};
      bins first_cycle_dispatch = {11};
      bins first_cycle_apb = {12};
      bins first_cycle_sampler_rsp = {13};
    }
  endgroup

  covergroup cg_kill with function sample (int kind);
    kill_cp: coverpoint kind {
      bins loads = {1}; bins stores = {2}; bins atomics = {3}; bins slm = {4}; bins samples = {5};
    }
  endgroup

  covergroup cg_corner_kill with function sample (int kind);
    corner_cp: coverpoint kind {bins loads_while_other_slm_atomics_meet = {1};}
  endgroup

  cg_axi_response response_cg = new();
  cg_reset reset_cg = new();
  cg_kill kill_cg = new();
  cg_corner_kill corner_cg = new();

  // Sample what is in flight as reset is asserted, and what arrives as it ends
  always @(posedge clk) begin
    if (rst_n_before && !rst_n) begin
      if (in_packet || s_dispatch_tvalid) reset_cg.sample(1);
      if (s_apb_psel) reset_cg.sample(2);
      if (ifetch_reads > 0) reset_cg.sample(3);
      if (mem_reads > 0) reset_cg.sample(4);
      if (mem_writes > 0) reset_cg.sample(5);
      if (samples > 0) reset_cg.sample(6);
      if (m_rt_tvalid) reset_cg.sample(7);
    end
    if (!rst_n_before && rst_n) begin
      if (s_dispatch_tvalid) reset_cg.sample(11);
      if (s_apb_psel) reset_cg.sample(12);
      if (s_sampler_rsp_tvalid) reset_cg.sample(13);
    end
  end

  // Sample the work outstanding as a running context is killed
  always @(posedge clk) begin
    if (rst_n) begin
      for (int ctx = 0; ctx < `CEU_CONTEXTS; ctx++) begin
        if (cmd_kill[ctx] && ctx_state[2*ctx+:2] == `CEU_CTX_ENABLED) begin
          if (load_busy[ctx]) kill_cg.sample(1);
          if (store_open[ctx]) kill_cg.sample(2);
          if (atom_open[ctx]) kill_cg.sample(3);
          if (slm_busy[ctx]) kill_cg.sample(4);
          if (msg_busy[ctx]) kill_cg.sample(5);
          if (load_busy[ctx] && |(slm_atom_bank_recent & ~(`CEU_CONTEXTS'(1) << ctx)))
            corner_cg.sample(1);
        end
      end
    end
  end

endmodule

bind ceu_core ceu_core_cov u_core_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_dispatch_tvalid   (s_dispatch_tvalid),
    .s_dispatch_tready   (s_dispatch_tready),
    .s_dispatch_tlast    (s_dispatch_tlast),
    .s_apb_psel          (s_apb_psel),
    .m_axi_ifetch_arvalid(m_axi_ifetch_arvalid),
    .m_axi_ifetch_arready(m_axi_ifetch_arready),
    .m_axi_ifetch_rvalid (m_axi_ifetch_rvalid),
    .m_axi_ifetch_rready (m_axi_ifetch_rready),
    .m_axi_ifetch_rlast  (m_axi_ifetch_rlast),
    .m_axi_ifetch_rresp  (m_axi_ifetch_rresp),
    .m_axi_mem_arvalid   (m_axi_mem_arvalid),
    .m_axi_mem_arready   (m_axi_mem_arready),
    .m_axi_mem_rvalid    (m_axi_mem_rvalid),
    .m_axi_mem_rready    (m_axi_mem_rready),
    .m_axi_mem_rlast     (m_axi_mem_rlast),
    .m_axi_mem_rresp     (m_axi_mem_rresp),
    .m_axi_mem_awvalid   (m_axi_mem_awvalid),
    .m_axi_mem_awready   (m_axi_mem_awready),
    .m_axi_mem_bvalid    (m_axi_mem_bvalid),
    .m_axi_mem_bready    (m_axi_mem_bready),
    .m_axi_mem_bresp     (m_axi_mem_bresp),
    .m_sampler_req_tvalid(m_sampler_req_tvalid),
    .m_sampler_req_tready(m_sampler_req_tready),
    .m_sampler_req_tlast (m_sampler_req_tlast),
    .s_sampler_rsp_tvalid(s_sampler_rsp_tvalid),
    .s_sampler_rsp_tready(s_sampler_rsp_tready),
    .s_sampler_rsp_tlast (s_sampler_rsp_tlast),
    .m_rt_tvalid         (m_rt_tvalid),
    .ctx_state           (ctx_state),
    .cmd_kill            (u_ctrl.cmd_kill),
    .load_busy           (u_lsu.u_l1.miss_ctx_busy | u_lsu.u_l1.fill_ctx_busy),
    .store_open          (u_lsu.u_l1.u_wtab.u_wtab_cov.store_open),
    .atom_open           (u_lsu.u_l1.u_wtab.u_wtab_cov.atom_open),
    .slm_busy            (u_lsu.slm_ctx_busy),
    .msg_busy            (msg_ctx_busy),
    .slm_atom_bank_recent(u_lsu.u_slm.u_slm_cov.atom_bank_recent)
);
