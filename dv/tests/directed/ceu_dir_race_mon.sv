// Command race port log

`include "ceu_defs.vh"

module ceu_dir_race_mon (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_dispatch_tvalid,
    input logic                        s_dispatch_tready,
    input logic [               127:0] s_dispatch_tdata,
    input logic                        s_dispatch_tlast,
    input logic                        s_apb_psel,
    input logic                        s_apb_penable,
    input logic                        s_apb_pwrite,
    input logic [`CEU_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [                31:0] s_apb_pwdata,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,
    input logic                        irq
);

  import ceu_tb_pkg::*;
  import ceu_directed_pkg::*;

  bit in_packet;
  bit irq_before;

  // Log the cycle that ends at each edge: header beats taken, APB phases and irq rising
  always @(posedge clk) begin
    ceu_dir_race_obs::cycle++;
    if (!rst_n) begin
      in_packet  = 0;
      irq_before = 0;
    end else begin
      if (s_dispatch_tvalid && s_dispatch_tready) begin
        if (!in_packet) begin
          ceu_dir_header_t header;
          header.cycle = ceu_dir_race_obs::cycle;
          header.ctx = int'(s_dispatch_tdata[`CEU_DH_CTX]);
          ceu_dir_race_obs::headers.push_back(header);
        end
        in_packet = !s_dispatch_tlast;
      end
      if (s_apb_psel && !s_apb_penable) begin
        ceu_dir_apb_t transfer;
        transfer.setup = ceu_dir_race_obs::cycle;
        transfer.addr = 12'(s_apb_paddr);
        transfer.data = s_apb_pwdata;
        transfer.write = s_apb_pwrite;
        transfer.done = 0;
        transfer.slverr = 0;
        ceu_dir_race_obs::transfers.push_back(transfer);
      end
      if (s_apb_psel && s_apb_penable && s_apb_pready && ceu_dir_race_obs::transfers.size() > 0) begin
        ceu_dir_race_obs::transfers[$].done = 1;
        ceu_dir_race_obs::transfers[$].slverr = s_apb_pslverr;
      end
      if (irq && !irq_before) ceu_dir_race_obs::irq_rises.push_back(ceu_dir_race_obs::cycle);
      irq_before = irq;
    end
  end

endmodule

bind ceu_g_top ceu_dir_race_mon u_dir_race_mon (.*);
bind ceu_c_top ceu_dir_race_mon u_dir_race_mon (.*);
