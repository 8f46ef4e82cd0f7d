// AXI slave model self-test

`include "ceu_defs.vh"

module ceu_axi_selftest;

  import ceu_tb_pkg::*;

  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  ceu_axi_if bus (.clk(clk));
  ceu_axi_slave slave;

  typedef struct {
    logic [3:0] id;
    logic [31:0] addr;
    int len;
    longint unsigned issued;
  } read_t;

  read_t issued[$];
  int order_swaps;

  function automatic logic [255:0] pattern(logic [31:0] addr);
    logic [255:0] data;
    for (int i = 0; i < 32; i++) data[8*i+:8] = 8'(addr + i) ^ 8'(addr >> 8);
    return data;
  endfunction

  function automatic void fill(logic [31:0] base, int bytes);
    for (int i = 0; i < bytes; i += 32) begin
      logic [255:0] data = pattern(base + i);
      for (int b = 0; b < 32; b++) slave.mem[base+i+b] = data[8*b+:8];
    end
  endfunction

  // The master drives at the falling edge and samples at the rising edge, so that it never
  // races the slave model's own rising-edge sampling
  task automatic address_read(logic [3:0] id, logic [31:0] addr, int len, bit lock = 0);
    read_t entry;
    @(negedge clk);
    bus.arvalid <= 1;
    bus.arid <= id;
    bus.araddr <= addr;
    bus.arlen <= len - 1;
    bus.arsize <= 3'd5;
    bus.arburst <= 2'b01;
    bus.arlock <= lock;
    bus.aruser <= 0;
    do @(posedge clk); while (!bus.arready);
    @(negedge clk);
    bus.arvalid <= 0;
    entry.id = id;
    entry.addr = addr;
    entry.len = len;
    entry.issued = ceu_obs::cycle;
    issued.push_back(entry);
  endtask

  // Collect one whole burst and check it against the oldest read of its ID
  task automatic collect(output logic [3:0] id, output logic [1:0] resp,
                         output longint unsigned latency);
    int index;
    int beat = 0;
    resp = `CEU_RESP_OKAY;
    forever begin
      @(negedge clk);
      bus.rready <= !ceu_rand::percent(25);
      @(posedge clk);
      if (!(bus.rvalid && bus.rready)) continue;
      if (beat == 0) begin
        index = -1;
        foreach (issued[i])
        if (issued[i].id == bus.rid) begin
          index = i;
          break;
        end
        if (index < 0) begin
          ceu_obs::error($sformatf("read data for ID %0d with no read", bus.rid));
          return;
        end
        if (index > 0) order_swaps++;
        id = bus.rid;
        latency = ceu_obs::cycle - issued[index].issued;
      end
      ceu_obs::check(bus.rid == id, "beats of two bursts interleaved");
      ceu_obs::check(bus.rdata == pattern(issued[index].addr + 32 * beat
                     ) || bus.rresp != `CEU_RESP_OKAY && bus.rresp != `CEU_RESP_EXOKAY, $sformatf(
                     "ID %0d beat %0d data", id, beat));
      if (bus.rresp != `CEU_RESP_OKAY) resp = bus.rresp;
      beat++;
      ceu_obs::check(bus.rlast == (beat == issued[index].len), "RLAST position");
      if (bus.rlast) begin
        issued.delete(index);
        @(negedge clk);
        bus.rready <= 0;
        return;
      end
    end
  endtask

  task automatic write(logic [3:0] id, logic [31:0] addr, logic [255:0] data, bit lock,
                       output logic [1:0] resp);
    @(negedge clk);
    bus.awvalid <= 1;
    bus.awid <= id;
    bus.awaddr <= addr;
    bus.awlen <= 0;
    bus.awsize <= 3'd5;
    bus.awburst <= 2'b01;
    bus.awlock <= lock;
    bus.awuser <= 0;
    do @(posedge clk); while (!bus.awready);
    bus.awvalid <= 0;
    bus.wvalid  <= 1;
    bus.wdata   <= data;
    bus.wstrb   <= '1;
    bus.wlast   <= 1;
    do @(posedge clk); while (!bus.wready);
    @(negedge clk);
    bus.wvalid <= 0;
    bus.bready <= 1;
    do @(posedge clk); while (!bus.bvalid);
    ceu_obs::check(bus.bid == id, "write response ID");
    resp = bus.bresp;
    @(negedge clk);
    bus.bready <= 0;
  endtask

  task automatic read_one(logic [3:0] id, logic [31:0] addr, bit lock, output logic [1:0] resp,
                          output logic [255:0] data);
    logic [3:0] got_id;
    longint unsigned latency;
    address_read(id, addr, 1, lock);
    @(negedge clk);
    bus.rready <= 1;
    do @(posedge clk); while (!bus.rvalid);
    data = bus.rdata;
    resp = bus.rresp;
    issued.delete(0);
    @(negedge clk);
    bus.rready <= 0;
  endtask

  always @(posedge clk) ceu_obs::cycle++;

  initial begin
    logic [3:0] id;
    logic [1:0] resp;
    logic [255:0] data;
    longint unsigned latency;
    longint unsigned shortest;
    int per_id[16];
    ceu_rand::seed_name("axi-selftest");
    slave = new(bus, "mem", 32);
    bus.arvalid = 0;
    bus.awvalid = 0;
    bus.wvalid = 0;
    bus.rready = 0;
    bus.bready = 0;
    slave.run(1);
    fill(32'h1000, 4096);
    fork
      begin
        repeat (200000) @(posedge clk);
        $fatal(1, "axi-selftest: watchdog, no finish in 200000 cycles (%0d reads open, %0d done)",
               issued.size(), slave.reads_done);
      end
    join_none

    // Many bursts on 16 IDs, long latency
    $display("axi-selftest: 64 bursts on 16 IDs, latency 170 to 200");
    slave.min_latency = 170;
    slave.max_latency = 200;
    fork
      for (int i = 0; i < 64; i++) address_read(4'(i % 16), 32'h1000 + 64 * i, 2);
      begin
        shortest = 1000;
        for (int i = 0; i < 64; i++) begin
          collect(id, resp, latency);
          if (latency < shortest) shortest = latency;
          ceu_obs::check(resp == `CEU_RESP_OKAY, "plain read response");
        end
      end
    join
    ceu_obs::check(shortest >= 170, $sformatf("latency %0d below the setting", shortest));
    ceu_obs::check(order_swaps > 0, "no burst completed out of order across IDs");
    $display("axi-selftest: shortest latency %0d, %0d out-of-order completions", shortest,
             order_swaps);

    // Error injection on reads and writes
    $display("axi-selftest: error injection");
    slave.min_latency = 1;
    slave.max_latency = 10;
    slave.read_errors.push_back('{32'h3000, 32'h30FF});
    slave.write_errors.push_back('{32'h3100, 32'h31FF});
    read_one(1, 32'h3020, 0, resp, data);
    ceu_obs::check(resp == `CEU_RESP_SLVERR, "read error injection");
    write(2, 32'h3120, '1, 0, resp);
    ceu_obs::check(resp == `CEU_RESP_SLVERR, "write error injection");
    read_one(1, 32'h3120, 0, resp, data);
    ceu_obs::check(resp == `CEU_RESP_OKAY && data == 0, "failed write left memory unchanged");

    // Write and read back
    $display("axi-selftest: write and read back");
    write(3, 32'h2000, {8{32'hCAFE_F00D}}, 0, resp);
    read_one(3, 32'h2000, 0, resp, data);
    ceu_obs::check(resp == `CEU_RESP_OKAY && data == {8{32'hCAFE_F00D}}, "write read back");

    // Exclusive monitor: success, broken reservation, no monitor, always fail
    read_one(5, 32'h2000, 1, resp, data);
    ceu_obs::check(resp == `CEU_RESP_EXOKAY, "exclusive read EXOKAY");
    write(5, 32'h2000, {8{32'h1111_1111}}, 1, resp);
    ceu_obs::check(resp == `CEU_RESP_EXOKAY, "exclusive write EXOKAY");
    read_one(5, 32'h2000, 1, resp, data);
    write(6, 32'h2000, {8{32'h2222_2222}}, 0, resp);
    write(5, 32'h2000, {8{32'h3333_3333}}, 1, resp);
    ceu_obs::check(resp == `CEU_RESP_OKAY, "exclusive write after another write fails");
    read_one(5, 32'h2000, 0, resp, data);
    ceu_obs::check(data == {8{32'h2222_2222}}, "failed exclusive write left memory unchanged");
    slave.excl_mode = CEU_EXCL_NONE;
    read_one(7, 32'h2000, 1, resp, data);
    ceu_obs::check(resp == `CEU_RESP_OKAY, "no monitor: OKAY to an exclusive read");
    slave.excl_mode = CEU_EXCL_FAIL;
    read_one(8, 32'h2000, 1, resp, data);
    ceu_obs::check(resp == `CEU_RESP_EXOKAY, "always-fail: EXOKAY read");
    write(8, 32'h2000, {8{32'h4444_4444}}, 1, resp);
    ceu_obs::check(resp == `CEU_RESP_OKAY, "always-fail: OKAY write");
    read_one(8, 32'h2000, 0, resp, data);
    ceu_obs::check(data == {8{32'h2222_2222}}, "always-fail: no write");

    $display("axi-selftest: %0d passed, %0d failed", ceu_obs::checks - ceu_obs::errors,
             ceu_obs::errors);
    if (ceu_obs::errors != 0) $fatal(1, "axi-selftest failed");
    $finish;
  end

endmodule
