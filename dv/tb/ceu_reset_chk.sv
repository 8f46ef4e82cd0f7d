// Port reset checker

`include "ceu_defs.vh"

module ceu_reset_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_dispatch_tvalid,
    input logic                       s_dispatch_tready,
    input logic                       m_done_tvalid,
    input logic                       m_done_tready,
    input logic                       m_axi_ifetch_arvalid,
    input logic                       m_axi_ifetch_arready,
    input logic                       m_axi_ifetch_rvalid,
    input logic                       m_axi_ifetch_rready,
    input logic                       m_axi_mem_awvalid,
    input logic                       m_axi_mem_awready,
    input logic                       m_axi_mem_wvalid,
    input logic                       m_axi_mem_wready,
    input logic                       m_axi_mem_bvalid,
    input logic                       m_axi_mem_bready,
    input logic                       m_axi_mem_arvalid,
    input logic                       m_axi_mem_arready,
    input logic                       m_axi_mem_rvalid,
    input logic                       m_axi_mem_rready,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic [               31:0] s_apb_prdata,
    input logic                       irq,
    input logic [`CEU_CONTEXTS*5-1:0] ctx_headroom_warps,
    input logic [`CEU_CONTEXTS*9-1:0] ctx_headroom_blocks,
    input logic                       m_sampler_req_tvalid,
    input logic                       m_sampler_req_tready,
    input logic                       s_sampler_rsp_tvalid,
    input logic                       s_sampler_rsp_tready,
    input logic                       m_rt_tvalid,
    input logic                       m_rt_tready
);

  import ceu_tb_pkg::*;

  localparam int REPORT_LIMIT = 20;

  // Position in the current reset: cycle 0 is the first with rst_n low
  bit started = 0;
  bit was_low = 0;
  int unsigned low_cycles = 0;
  int unsigned high_cycles = 0;
  int unsigned reported = 0;

  // Each channel as a name and its handshake
  string channel_names[14] = '{
      "dispatch",
      "completion",
      "fetch AR",
      "fetch R",
      "data AW",
      "data W",
      "data B",
      "data AR",
      "data R",
      "APB",
      "sampler request",
      "sampler response",
      "render target",
      "unused"
  };
  logic [13:0] handshakes;
  assign handshakes = {
    1'b0,
    m_rt_tvalid & m_rt_tready,
    s_sampler_rsp_tvalid & s_sampler_rsp_tready,
    m_sampler_req_tvalid & m_sampler_req_tready,
    s_apb_psel & s_apb_penable & s_apb_pready,
    m_axi_mem_rvalid & m_axi_mem_rready,
    m_axi_mem_arvalid & m_axi_mem_arready,
    m_axi_mem_bvalid & m_axi_mem_bready,
    m_axi_mem_wvalid & m_axi_mem_wready,
    m_axi_mem_awvalid & m_axi_mem_awready,
    m_axi_ifetch_rvalid & m_axi_ifetch_rready,
    m_axi_ifetch_arvalid & m_axi_ifetch_arready,
    m_done_tvalid & m_done_tready,
    s_dispatch_tvalid & s_dispatch_tready
  };

  function automatic void fault(string text);
    ceu_reset_obs::faults++;
    if (reported < REPORT_LIMIT) ceu_obs::error($sformatf("reset at the ports: %s", text));
    reported++;
  endfunction

  // Check the cycle that ends at this edge
  always @(posedge clk) begin
    bit in_reset;
    int unsigned index;
    in_reset = 0;
    index = 0;

    if (rst_n === 1'b0) begin
      if (!was_low) begin
        low_cycles = 0;
        ceu_reset_obs::episodes++;
      end
      index = low_cycles;
      low_cycles++;
      was_low = 1;
      started = 1;
      high_cycles = 0;
    end else if (rst_n === 1'b1 && started) begin
      index = low_cycles + high_cycles;
      high_cycles++;
      was_low = 0;
    end else if (rst_n !== 1'b1) begin
      if (started) fault($sformatf("rst_n is %b", rst_n));
    end

    // The logic is in reset from cycle 1 to the first cycle with rst_n high
    if (started && (rst_n === 1'b0 || high_cycles == 1)) in_reset = index >= 1;

    // Every ready, valid and response output is low or zero while the logic is in reset
    if (in_reset) begin
      ceu_reset_obs::cycles_checked++;
      for (int i = 0; i < 13; i++)
        if (handshakes[i] !== 1'b0)
          fault($sformatf("%s transfer in reset cycle %0d", channel_names[i], index));
      if ({s_dispatch_tready, m_axi_ifetch_rready, m_axi_mem_rready, m_axi_mem_bready,
           s_apb_pready, s_sampler_rsp_tready} !== 6'd0)
        fault($sformatf(
              "ready high in reset cycle %0d: dispatch %b fetch R %b data R %b B %b APB %b sampler response %b",
              index, s_dispatch_tready, m_axi_ifetch_rready, m_axi_mem_rready, m_axi_mem_bready,
              s_apb_pready, s_sampler_rsp_tready));
      if (s_apb_pslverr !== 1'b0 || s_apb_prdata !== 32'd0)
        fault($sformatf("APB response in reset cycle %0d: pslverr %b prdata %h", index,
                        s_apb_pslverr, s_apb_prdata));
      if ({m_done_tvalid, m_axi_ifetch_arvalid, m_axi_mem_arvalid, m_axi_mem_awvalid,
           m_axi_mem_wvalid, irq, m_sampler_req_tvalid, m_rt_tvalid} !== 8'd0)
        fault($sformatf(
              "output active in reset cycle %0d: done %b fetch AR %b data AR %b AW %b W %b irq %b sampler request %b render target %b",
              index, m_done_tvalid, m_axi_ifetch_arvalid, m_axi_mem_arvalid, m_axi_mem_awvalid,
              m_axi_mem_wvalid, irq, m_sampler_req_tvalid, m_rt_tvalid));
      if (ctx_headroom_warps !== '0 || ctx_headroom_blocks !== '0)
        fault($sformatf("headroom in reset cycle %0d: warps %h blocks %h", index,
                        ctx_headroom_warps, ctx_headroom_blocks));
    end

    // Out of reset, these readies are high in every cycle
    if (started && rst_n === 1'b1 && high_cycles >= 2) begin
      ceu_reset_obs::cycles_out++;
      if ({s_apb_pready, m_axi_mem_bready} !== 2'b11)
        fault($sformatf("ready low out of reset: APB %b data B %b", s_apb_pready,
                        m_axi_mem_bready));
    end

    // The headroom shows the reset quotas in the second cycle after the logic leaves reset
    if (started && rst_n === 1'b1 && high_cycles == 3) begin
      ceu_reset_obs::headroom_checks++;
      for (int c = 0; c < `CEU_CONTEXTS; c++)
        if (ctx_headroom_warps[5*c+:5] !== 5'd16 || ctx_headroom_blocks[9*c+:9] !== 9'd256)
          fault($sformatf("context %0d headroom %0d warps %0d blocks, expected the reset quotas",
                          c, ctx_headroom_warps[5*c+:5], ctx_headroom_blocks[9*c+:9]));
    end
  end

endmodule

bind ceu_g_top ceu_reset_chk u_reset_chk (.*);
bind ceu_c_top ceu_reset_chk u_reset_chk (
    .*,
    .m_sampler_req_tvalid(1'b0),
    .m_sampler_req_tready(1'b0),
    .s_sampler_rsp_tvalid(1'b0),
    .s_sampler_rsp_tready(1'b0),
    .m_rt_tvalid         (1'b0),
    .m_rt_tready         (1'b0)
);
