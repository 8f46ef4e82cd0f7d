// Directed-test port observer

`include "ceu_defs.vh"

module ceu_dir_side (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_dispatch_tvalid,
    input logic                       s_dispatch_tready,
    input logic                       m_done_tvalid,
    input logic                       m_axi_ifetch_arvalid,
    input logic                       m_axi_ifetch_arready,
    input logic [   `CEU_IF_ID_W-1:0] m_axi_ifetch_arid,
    input logic [`CEU_AXI_ADDR_W-1:0] m_axi_ifetch_araddr,
    input logic [`CEU_AXI_USER_W-1:0] m_axi_ifetch_aruser,
    input logic [                7:0] m_axi_ifetch_arlen,
    input logic [                2:0] m_axi_ifetch_arsize,
    input logic [                1:0] m_axi_ifetch_arburst,
    input logic                       m_axi_ifetch_arlock,
    input logic                       m_axi_ifetch_rvalid,
    input logic                       m_axi_ifetch_rready,
    input logic [   `CEU_IF_ID_W-1:0] m_axi_ifetch_rid,
    input logic                       m_axi_ifetch_rlast,
    input logic                       m_axi_mem_arvalid,
    input logic                       m_axi_mem_awvalid,
    input logic                       m_axi_mem_wvalid,
    input logic                       m_axi_mem_rready,
    input logic                       m_axi_mem_bready,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic [               31:0] s_apb_prdata,
    input logic                       irq,
    input logic [`CEU_CONTEXTS*5-1:0] ctx_headroom_warps,
    input logic [`CEU_CONTEXTS*9-1:0] ctx_headroom_blocks
);

  import ceu_tb_pkg::*;
  import ceu_directed_pkg::*;

  int low_edges;
  int high_edges;
  int fill_user  [4][$];

  always @(posedge clk) begin
    // Sample the outputs as they were in the cycle that ends here
    ceu_dir_obs::irq = irq;
    for (int c = 0; c < `CEU_CONTEXTS; c++) begin
      ceu_dir_obs::headroom_warps[c]  = ctx_headroom_warps[5*c+:5];
      ceu_dir_obs::headroom_blocks[c] = ctx_headroom_blocks[9*c+:9];
    end
    ceu_dir_obs::dispatch_stalls += (s_dispatch_tvalid && !s_dispatch_tready) ? 1 : 0;

    // The port reset checker judges the outputs in reset; this records the first cycles after it
    if (!rst_n) begin
      low_edges++;
      foreach (fill_user[i]) fill_user[i] = {};
      foreach (ceu_dir_obs::fills_open[c]) ceu_dir_obs::fills_open[c] = 0;
    end else begin
      if (low_edges > 0) high_edges = 0;
      low_edges = 0;
      high_edges++;

      // The first cycle with rst_n high is still in reset, so nothing is taken before the second
      if (high_edges == 1) begin
        ceu_dir_obs::first_dispatch_offered = s_dispatch_tvalid;
        ceu_dir_obs::first_dispatch_taken = s_dispatch_tvalid && s_dispatch_tready;
        ceu_dir_obs::first_apb_setup = s_apb_psel && !s_apb_penable;
      end
      if (high_edges == 2) begin
        ceu_dir_obs::second_apb_access = s_apb_psel && s_apb_penable && s_apb_pready;
        ceu_dir_obs::second_apb_slverr = s_apb_pslverr;
        ceu_dir_obs::second_apb_prdata = s_apb_prdata;
      end
      ceu_dir_obs::done_pending = m_done_tvalid;

      // Log fetch bursts and count those still open per context
      if (m_axi_ifetch_arvalid && m_axi_ifetch_arready) begin
        ceu_dir_fill_t fill;
        fill.addr  = m_axi_ifetch_araddr;
        fill.ctx   = m_axi_ifetch_aruser;
        fill.cycle = ceu_obs::cycle;
        if (m_axi_ifetch_arlen != 3 || m_axi_ifetch_arsize != 4 || m_axi_ifetch_arburst != 2'b01 ||
            m_axi_ifetch_arlock || m_axi_ifetch_araddr[5:0] != 0)
          ceu_obs::error($sformatf(
                         "fetch burst at %h: len %0d size %0d burst %0d lock %0d",
                         m_axi_ifetch_araddr,
                         m_axi_ifetch_arlen,
                         m_axi_ifetch_arsize,
                         m_axi_ifetch_arburst,
                         m_axi_ifetch_arlock
                         ));
        ceu_dir_obs::fills.push_back(fill);
        fill_user[m_axi_ifetch_arid].push_back(m_axi_ifetch_aruser);
        ceu_dir_obs::fills_open[m_axi_ifetch_aruser]++;
      end
      if (m_axi_ifetch_rvalid && m_axi_ifetch_rready && m_axi_ifetch_rlast) begin
        if (fill_user[m_axi_ifetch_rid].size() == 0)
          ceu_obs::error($sformatf("fetch data on ID %0d with no burst open", m_axi_ifetch_rid));
        else ceu_dir_obs::fills_open[fill_user[m_axi_ifetch_rid].pop_front()]--;
      end
    end
  end

endmodule

bind ceu_g_top ceu_dir_side u_dir_side (.*);
bind ceu_c_top ceu_dir_side u_dir_side (.*);
