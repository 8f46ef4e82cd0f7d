// Testbench interfaces

`include "ceu_defs.vh"

interface ceu_ctl_if (
    input logic clk
);
  logic rst_n;
endinterface

interface ceu_stream_if (
    input logic clk
);
  logic tvalid;
  logic tready;
  logic [255:0] tdata;
  logic tlast;
endinterface

interface ceu_apb_if (
    input logic clk
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [`CEU_APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
endinterface

// One AXI4 port, sized for the widest master; narrower masters use the low bits
interface ceu_axi_if (
    input logic clk
);
  logic awvalid;
  logic awready;
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [1:0] awuser;
  logic wvalid;
  logic wready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [1:0] aruser;
  logic rvalid;
  logic rready;
  logic [3:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
endinterface
