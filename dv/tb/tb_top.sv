// Top-level testbench

`include "ceu_defs.vh"

`ifdef CEU_TB_C
`define CEU_TB_DUT ceu_c_top
`else
`define CEU_TB_DUT ceu_g_top
`endif

module tb;

  import ceu_model_pkg::*;
  import ceu_tb_pkg::*;

  `include "ceu_tb_dut.svh"

  // Follow rst_n as the block does, whose logic is in reset one cycle after it
  logic rst_seen = 1'b0;
  always @(posedge clk) rst_seen <= ctl.rst_n;

  // Running in this cycle and the next, so a held request must stay
  wire running = rst_seen && ctl.rst_n;

  // Check the handshakes that the block drives
  property held_until_ready(logic valid, logic ready, logic [127:0] payload);
    @(posedge clk) running && valid && !ready |=> valid && $stable(payload);
  endproperty

  done_held :
  assert property (held_until_ready(done.tvalid, done.tready, 128'(done.tdata[31:0])))
  else $error("completion beat changed or dropped before tready");

  fetch_address_held :
  assert property (held_until_ready(
      ifetch.arvalid,
      ifetch.arready,
      {
        ifetch.arid, ifetch.araddr, ifetch.arlen, ifetch.arsize, ifetch.arburst, ifetch.aruser
      }
  ))
  else $error("fetch address changed or dropped before arready");

  fetch_burst_shape :
  assert property (@(posedge clk) running && ifetch.arvalid |->
      ifetch.arlen == 8'd3 && ifetch.arsize == 3'd4 && ifetch.arburst == 2'b01 &&
      ifetch.araddr[5:0] == 6'd0 && !ifetch.arlock)
  else $error("fetch burst is not four aligned 16-byte beats");

  // Data master: requests held until taken
  mem_read_held :
  assert property (held_until_ready(
      mem.arvalid,
      mem.arready,
      {mem.arid, mem.araddr, mem.arlen, mem.arsize, mem.arburst, mem.arlock, mem.aruser}
  ))
  else $error("data read address changed or dropped before arready");

  mem_write_held :
  assert property (held_until_ready(
      mem.awvalid,
      mem.awready,
      {mem.awid, mem.awaddr, mem.awlen, mem.awsize, mem.awburst, mem.awlock, mem.awuser}
  ))
  else $error("data write address changed or dropped before awready");

  mem_data_held :
  assert property (held_until_ready(mem.wvalid, mem.wready, {mem.wstrb, mem.wlast}))
  else $error("write data changed or dropped before wready");

  mem_data_full_held :
  assert property (@(posedge clk) running && mem.wvalid && !mem.wready |=>
      $stable(mem.wdata))
  else $error("write data changed before wready");

  initial begin
    ceu_env env;
    string  test;
    string  seed_name;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("SEED_NAME=%s", seed_name)) seed_name = test;
    ceu_rand::seed_name(seed_name);
    $display("test %s, seed name %s", test, seed_name);
`ifdef CEU_TB_C
    env = new(dispatch, done, apb, ifetch, mem, ctl, 1'b1);
`else
    env = new(dispatch, done, apb, ifetch, mem, ctl, 1'b0);
`endif
    ceu_msg_agents::attach(sampler_req, sampler_rsp, rt, ctl);
    ceu_tests::run(env, test);
    if (ceu_obs::errors != 0) $fatal(1, "%s failed with %0d errors", test, ceu_obs::errors);
    $finish;
  end

endmodule
