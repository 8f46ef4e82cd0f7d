// Memory reference and data memory model self-test

`include "ceu_defs.vh"

module ceu_mem_selftest;

  import ceu_model_pkg::*;
  import ceu_tb_pkg::*;

  logic clk = 1'b0;
  always #1.5 clk = ~clk;
  always @(posedge clk) ceu_obs::cycle++;

  ceu_axi_if bus (.clk(clk));
  ceu_mem_slave slave;

  // ------------------------------------------------------------------
  // Reference: each case must end with errors or without, as stated
  // ------------------------------------------------------------------
  function automatic void settle_case(ceu_mem_ref ref_model, longint actual[longint],
                                      bit want_error, string what);
    ref_model.settle(actual);
    ceu_obs::check((ref_model.errors.size() > 0) == want_error, $sformatf(
                   "%s: %0d errors, expected %s%s", what, ref_model.errors.size(),
                   want_error ? "some" : "none",
                   ref_model.errors.size() ? {", first: ", ref_model.errors[0]} : ""));
    ref_model.errors = {};
  endfunction

  function automatic void reference_cases();
    ceu_mem_ref r;
    longint actual[longint];
    longint x = ceu_mem_ref::key(0, 32'h100);
    longint s = ceu_mem_ref::key(1, 32'h40);

    // A load after its own store sees the store
    r = new();
    r.log_store(1, 10, x, 4'hF, 32'd5, 0);
    r.log_read(1, 20, x, 4'hF, 32'd5, "own store then load");
    actual[x] = 5;
    settle_case(r, actual, 0, "own store then load");

    // A load that sees its warp's younger store
    r = new();
    r.log_read(1, 10, x, 4'hF, 32'd7, "load then younger store");
    r.log_store(1, 20, x, 4'hF, 32'd7, 0);
    actual[x] = 7;
    settle_case(r, actual, 1, "load returning a younger store");

    // Another warp's store may be seen, a value nobody wrote may not
    r = new();
    r.log_store(2, 10, x, 4'hF, 32'd9, 0);
    r.log_read(1, 10, x, 4'hF, 32'd9, "other warp");
    r.log_read(1, 20, x, 4'hF, 32'd0, "other warp");
    actual[x] = 9;
    settle_case(r, actual, 0, "another warp's store or the old value");
    r = new();
    r.log_store(2, 10, x, 4'hF, 32'd9, 0);
    r.log_read(1, 10, x, 4'h1, 32'd3, "invented value");
    settle_case(r, actual, 1, "a value no write made");

    // Two atomic adds that both saw zero lost an update
    r = new();
    r.log_atomic(1, 10, x, `CEU_ATOM_ADD, 1, 0, 1, 0, 0);
    r.log_atomic(2, 10, x, `CEU_ATOM_ADD, 1, 0, 1, 0, 0);
    actual[x] = 1;
    settle_case(r, actual, 1, "lost atomic update");
    r = new();
    r.log_atomic(1, 10, x, `CEU_ATOM_ADD, 1, 0, 1, 0, 0);
    r.log_atomic(2, 10, x, `CEU_ATOM_ADD, 1, 0, 1, 1, 0);
    actual[x] = 2;
    settle_case(r, actual, 0, "two atomic adds in either order");

    // A store behind an atomic of the same warp must end last
    r = new();
    r.log_atomic(1, 10, x, `CEU_ATOM_ADD, 3, 0, 1, 0, 0);
    r.log_store(1, 20, x, 4'hF, 32'd8, 0);
    actual[x] = 11;
    settle_case(r, actual, 1, "store overtaken by an older atomic");

    // A dropped store may or may not land
    r = new();
    r.log_store(1, 10, x, 4'hF, 32'd4, 1);
    actual[x] = 0;
    settle_case(r, actual, 0, "dropped store not landed");
    r = new();
    r.log_store(1, 10, x, 4'hF, 32'd4, 1);
    actual[x] = 4;
    settle_case(r, actual, 0, "dropped store landed");

    // A word nothing wrote must keep its value
    r = new();
    r.preload(32'h100, 32'h1234);
    actual[x] = 32'h1235;
    settle_case(r, actual, 1, "word changed without a write");

    // A load may not mix the bytes of two stores that each wrote the whole word
    r = new();
    actual.delete();
    r.log_store(2, 32, x, 4'hF, 32'h1111_1111, 0);
    r.log_store(3, 32, x, 4'hF, 32'h2222_2222, 0);
    r.log_read(1, 32, x, 4'hF, 32'h1111_2222, "torn word");
    actual[x] = 32'h2222_2222;
    settle_case(r, actual, 1, "a load mixing the bytes of two stores");

    // Byte stores of two warps may be seen together or alone
    r = new();
    r.log_store(2, 32, x, 4'h1, 32'h0000_00AA, 0);
    r.log_store(3, 32, x, 4'h2, 32'h0000_BB00, 0);
    r.log_read(1, 32, x, 4'hF, 32'h0000_BBAA, "both byte stores");
    r.log_read(1, 64, x, 4'hF, 32'h0000_BB00, "one byte store");
    actual[x] = 32'h0000_BBAA;
    settle_case(r, actual, 0, "byte stores of two warps");

    // A b64 load sees both words of one b64 store
    r = new();
    r.log_store(2, 32, x, 4'hF, 32'hA, 0);
    r.log_store(2, 32, x + 4, 4'hF, 32'hB, 0);
    r.log_store(3, 32, x, 4'hF, 32'hC, 0);
    r.log_store(3, 32, x + 4, 4'hF, 32'hD, 0);
    r.log_read(1, 32, x, 4'hF, 32'hA, "b64 load");
    r.log_read(1, 32, x + 4, 4'hF, 32'hB, "b64 load");
    actual[x] = 32'hC;
    actual[x+4] = 32'hD;
    settle_case(r, actual, 0, "a b64 load of one b64 store");
    r = new();
    r.log_store(2, 32, x, 4'hF, 32'hA, 0);
    r.log_store(2, 32, x + 4, 4'hF, 32'hB, 0);
    r.log_store(3, 32, x, 4'hF, 32'hC, 0);
    r.log_store(3, 32, x + 4, 4'hF, 32'hD, 0);
    r.log_read(1, 32, x, 4'hF, 32'hA, "torn b64 load");
    r.log_read(1, 32, x + 4, 4'hF, 32'hD, "torn b64 load");
    settle_case(r, actual, 1, "a b64 load mixing two b64 stores");

    // A dropped atomic leaves the old value or the result of the whole atomic
    foreach (actual[k]) actual[k] = 0;
    for (int outcome = 0; outcome < 4; outcome++) begin
      logic [31:0] final_values[4] = '{5, 11, 8, 11};
      logic [31:0] seen_values[4] = '{11, 5, 5, 8};
      r = new();
      r.preload(32'h100, 5);
      r.log_atomic(1, 32, x, `CEU_ATOM_ADD, 3, 0, 0, 0, 1);
      r.log_atomic(1, 33, x, `CEU_ATOM_ADD, 3, 0, 0, 0, 1);
      r.log_read(2, 32, x, 4'hF, seen_values[outcome], "beside a dropped atomic");
      actual[x] = final_values[outcome];
      settle_case(r, actual, outcome >= 2, $sformatf(
                  "dropped atomic, memory %0d and a load of %0d", final_values[outcome],
                  seen_values[outcome]));
    end
    r = new();
    r.set_window(0, 0, 128);
    r.zero_window(0);
    r.log_atomic(1, 32, s, `CEU_ATOM_ADD, 3, 0, 0, 0, 1);
    r.log_atomic(1, 33, s, `CEU_ATOM_ADD, 3, 0, 0, 0, 1);
    actual.delete();
    settle_case(r, actual, 0, "dropped SLM atomic");
    r.log_read(2, 1, s, 4'hF, 32'd6, "SLM after a dropped atomic");
    r.log_read(2, 2, s, 4'hF, 32'd0, "SLM after a dropped atomic");
    settle_case(r, actual, 0, "SLM holds the old value or the whole atomic's");
    r.log_read(2, 1, s, 4'hF, 32'd3, "SLM half of a dropped atomic");
    settle_case(r, actual, 1, "SLM half of a dropped atomic");

    // SLM: channel-ordered atomics of one instruction, then the value in the next epoch
    r = new();
    r.zero_window(0);
    r.set_window(0, 0, 128);
    r.zero_window(0);
    for (int c = 0; c < 4; c++) r.log_atomic(1, c, s, `CEU_ATOM_ADD, 1, 0, 1, c, 0);
    actual.delete();
    settle_case(r, actual, 0, "channel-ordered SLM atomics");
    r.log_read(2, 1, s, 4'hF, 32'd4, "SLM after the epoch");
    settle_case(r, actual, 0, "SLM holds the final value");
    r.log_read(2, 1, s, 4'hF, 32'd3, "SLM stale value");
    settle_case(r, actual, 1, "SLM stale value");
    r.log_atomic(1, 0, s, `CEU_ATOM_ADD, 1, 0, 1, 4, 0);
    r.log_atomic(1, 1, s, `CEU_ATOM_ADD, 1, 0, 1, 4, 0);
    settle_case(r, actual, 1, "SLM channels out of channel order");

    // A long contested word: four warps of 128 atomic adds in one random interleaving
    r = new();
    begin
      int next[4] = '{0, 0, 0, 0};
      logic [31:0] value = 0;
      for (int n = 0; n < 512; n++) begin
        int w;
        do w = ceu_rand::range(0, 3); while (next[w] == 128);
        r.log_atomic(w, 32 * next[w], x, `CEU_ATOM_ADD, 32'(w * 1000 + next[w] + 1), 0, 1, value,
                     0);
        value += w * 1000 + next[w] + 1;
        next[w]++;
      end
      actual[x] = value;
      settle_case(r, actual, 0, "four warps of 128 atomic adds");
      r.log_atomic(0, 0, x, `CEU_ATOM_ADD, 1, 0, 1, value, 0);
      r.log_atomic(1, 0, x, `CEU_ATOM_ADD, 1, 0, 1, value, 0);
      actual[x] = value + 1;
      settle_case(r, actual, 1, "lost update after a long epoch");
    end

    // FP32 atomic rule: FMIN of -0.0 and +0.0 is -0.0
    ceu_obs::check(ceu_mem_ref::atomic_op(`CEU_ATOM_FMIN, 32'h0000_0000, 32'h8000_0000, 0) ==
                   32'h8000_0000, "FMIN orders -0.0 below +0.0");
    ceu_obs::check(ceu_mem_ref::atomic_op(`CEU_ATOM_CAS, 5, 5, 9) == 9 &&
                   ceu_mem_ref::atomic_op(`CEU_ATOM_CAS, 5, 6, 9) == 5, "CAS");
  endfunction

  // ------------------------------------------------------------------
  // Warp model: address checks at issue, extension of loaded values
  // ------------------------------------------------------------------
  function automatic void warp_cases();
    ceu_warp_model warp;
    ceu_expect_t e;
    ceu_mem_ref r = new();
    logic [127:0] instr;
    logic [31:0] data[16];
    logic [31:0] high[16];
    longint actual[longint];
    r.set_window(1, 256, 384);

    // Misaligned and outside the window, with the first failing channel's address
    warp = new(0, 1, 4, 32'h100, 16'hFFFF, 0);
    warp.mem = r;
    warp.lsu_built = 1;
    for (int c = 0; c < 16; c++) warp.regs[0][c] = 4 * c;
    instr = ceu_prog::ld(8, 0, 2, `CEU_SIZE_B32);
    warp.step(instr, e);
    ceu_obs::check(e.fault && e.code == `CEU_FAULT_MISALIGNED && e.fault_addr == 2,
                   "misaligned load faults with its address");
    warp = new(0, 1, 4, 32'h100, 16'hFFFF, 0);
    warp.mem = r;
    warp.lsu_built = 1;
    for (int c = 0; c < 16; c++) warp.regs[0][c] = 4 * c;
    warp.step(ceu_prog::st(0, 72, 8, `CEU_SIZE_B32, 1), e);
    ceu_obs::check(e.fault && e.code == `CEU_FAULT_SLM_BOUNDS && e.fault_addr == 128,
                   "SLM store past the window faults at the first channel outside");
    warp = new(0, 1, 4, 32'h100, 16'hFFFF, 0);
    warp.mem = r;
    warp.lsu_built = 1;
    for (int c = 0; c < 16; c++) warp.regs[0][c] = 4 * c;
    warp.step(ceu_prog::st(0, 64, 8, `CEU_SIZE_B32, 1), e);
    ceu_obs::check(!e.fault && e.mem && e.mem_addr[15] == 256 + 124, "SLM store at the window end");

    // A signed byte load must come back sign-extended, and hold the byte memory holds
    r.preload(32'h1000, 32'h8000_0000);
    warp = new(0, 1, 4, 32'h100, 16'h0001, 0);
    warp.mem = r;
    warp.lsu_built = 1;
    warp.regs[0][0] = 32'h1003;
    warp.step(ceu_prog::ld(8, 0, 0, `CEU_SIZE_S8), e);
    data[0] = 32'hFFFF_FF80;
    warp.memory_retire(e, 16'h0001, data, high, 0, "s8 load");
    ceu_obs::check(r.errors.size() == 0 && warp.regs[8][0] == 32'hFFFF_FF80,
                   "sign-extended byte accepted");
    warp.step(ceu_prog::ld(9, 0, 0, `CEU_SIZE_S8), e);
    data[0] = 32'h0000_0080;
    warp.memory_retire(e, 16'h0001, data, high, 0, "s8 load");
    ceu_obs::check(r.errors.size() == 1, "zero-extended signed byte refused");
    r.errors = {};
    warp.step(ceu_prog::ld(10, 0, 0, `CEU_SIZE_S8), e);
    data[0] = 32'hFFFF_FF81;
    warp.memory_retire(e, 16'h0001, data, high, 0, "s8 load");
    actual[ceu_mem_ref::key(0, 32'h1000)] = 32'h8000_0000;
    r.settle(actual);
    ceu_obs::check(r.errors.size() == 1, $sformatf(
                   "a byte that memory never held refused at the settle point (%0d errors)",
                   r.errors.size()));
    r.errors = {};
  endfunction

  // ------------------------------------------------------------------
  // Memory model through its AXI port; the master drives at the falling edge
  // ------------------------------------------------------------------
  task automatic read_line(logic [3:0] id, logic [31:0] addr, output logic [1:0] resp,
                           output logic [511:0] data);
    @(negedge clk);
    bus.arvalid <= 1;
    bus.arid <= id;
    bus.araddr <= addr;
    bus.arlen <= 1;
    bus.arsize <= 5;
    bus.arburst <= 2'b01;
    bus.arlock <= (id >= 12);
    bus.aruser <= 2'(id);
    do @(posedge clk); while (!bus.arready);
    @(negedge clk);
    bus.arvalid <= 0;
    bus.rready  <= 1;
    for (int beat = 0; beat < 2; beat++) begin
      do @(posedge clk); while (!bus.rvalid);
      ceu_obs::check(bus.rid == id && bus.rlast == (beat == 1), "read ID and RLAST");
      data[256*beat+:256] = bus.rdata;
      resp = bus.rresp;
    end
    @(negedge clk);
    bus.rready <= 0;
  endtask

  task automatic write_line(logic [3:0] id, logic [31:0] addr, logic [511:0] data,
                            output logic [1:0] resp, input int beats = 2);
    @(negedge clk);
    bus.awvalid <= 1;
    bus.awid <= id;
    bus.awaddr <= addr;
    bus.awlen <= 8'(beats - 1);
    bus.awsize <= 5;
    bus.awburst <= 2'b01;
    bus.awlock <= (id >= 12);
    bus.awuser <= 2'(id);
    do @(posedge clk); while (!bus.awready);
    @(negedge clk);
    bus.awvalid <= 0;
    for (int beat = 0; beat < beats; beat++) begin
      bus.wvalid <= 1;
      bus.wdata  <= data[256*beat+:256];
      bus.wstrb  <= '1;
      bus.wlast  <= (beat == beats - 1);
      do @(posedge clk); while (!bus.wready);
      @(negedge clk);
    end
    bus.wvalid <= 0;
    bus.bready <= 1;
    do @(posedge clk); while (!bus.bvalid);
    ceu_obs::check(bus.bid == id, "write response ID");
    resp = bus.bresp;
    @(negedge clk);
    bus.bready <= 0;
  endtask

  task automatic slave_cases();
    logic [1:0] resp;
    logic [511:0] data;
    logic [511:0] line = {16{32'hCAFE_0001}};
    ceu_mem_region_t region;
    int per_id[16][$];
    int seen[16][$];

    // Write, read back, user field
    write_line(1, 32'h1000, line, resp);
    read_line(2, 32'h1000, resp, data);
    ceu_obs::check(resp == `CEU_RESP_OKAY && data == line, "write and read back");
    ceu_obs::check(slave.log[0].user == 1 && slave.log[1].user == 2, "user field recorded");

    // Exclusive pair, and one that another write breaks
    read_line(12, 32'h1000, resp, data);
    ceu_obs::check(resp == `CEU_RESP_EXOKAY, "exclusive read EXOKAY");
    write_line(12, 32'h1000, ~line, resp);
    ceu_obs::check(resp == `CEU_RESP_EXOKAY && slave.read_word(32'h1000) == ~32'hCAFE_0001,
                   "exclusive write EXOKAY and landed");
    read_line(13, 32'h1000, resp, data);
    write_line(3, 32'h1000, line, resp);
    write_line(13, 32'h1000, {16{32'h5555_5555}}, resp);
    ceu_obs::check(resp == `CEU_RESP_OKAY && slave.read_word(32'h1000) == 32'hCAFE_0001,
                   "exclusive write after another write fails and writes nothing");

    // An exclusive write of another length than its read fails and writes nothing
    slave.mismatch_errors = 0;
    slave.write_word(32'h1800, 32'h0000_1800);
    read_line(12, 32'h1800, resp, data);
    write_line(12, 32'h1800, line, resp, 1);
    ceu_obs::check(resp == `CEU_RESP_OKAY && slave.read_word(32'h1800) == 32'h0000_1800 &&
                   slave.exclusive_mismatches == 1,
                   "exclusive write of one beat after a read of two fails and writes nothing");
    read_line(12, 32'h1800, resp, data);
    write_line(12, 32'h1800, line, resp);
    ceu_obs::check(resp == `CEU_RESP_EXOKAY && slave.read_word(32'h1800) == 32'hCAFE_0001 &&
                   slave.exclusive_mismatches == 1,
                   "exclusive write of the read's shape lands after a failed one");
    slave.mismatch_errors = 1;

    // No exclusive support: OKAY, and the exclusive write is a plain one
    region = '{lo: 32'h2000, hi: 32'h203F, kind: CEU_MEM_NO_EXCL, phases: 0, fails: 0};
    slave.regions = {region};
    read_line(14, 32'h2000, resp, data);
    ceu_obs::check(resp == `CEU_RESP_OKAY, "no monitor: OKAY to an exclusive read");
    write_line(14, 32'h2000, line, resp);
    ceu_obs::check(resp == `CEU_RESP_OKAY && slave.read_word(32'h2000) == 32'hCAFE_0001,
                   "no monitor: exclusive write performed as a plain write");

    // Errors by phase
    region = '{lo: 32'h3000, hi: 32'h303F, kind: CEU_MEM_DECERR, phases: `CEU_MEM_PH_WRITE,
               fails: 0};
    slave.regions = {region};
    write_line(4, 32'h3000, line, resp);
    ceu_obs::check(resp == `CEU_RESP_DECERR && slave.read_word(32'h3000) == 0,
                   "DECERR on a write, nothing written");
    read_line(4, 32'h3000, resp, data);
    ceu_obs::check(resp == `CEU_RESP_OKAY, "a read of a write-error region is OKAY");
    region.kind = CEU_MEM_SLVERR;
    region.phases = `CEU_MEM_PH_EXREAD;
    slave.regions = {region};
    read_line(15, 32'h3000, resp, data);
    ceu_obs::check(resp == `CEU_RESP_SLVERR, "SLVERR on an exclusive read");

    // Failing monitor: the first exclusive write fails, the next succeeds
    region = '{lo: 32'h4000, hi: 32'h403F, kind: CEU_MEM_EXCL_FAIL, phases: 0, fails: 1};
    slave.regions = {region};
    read_line(12, 32'h4000, resp, data);
    write_line(12, 32'h4000, line, resp);
    ceu_obs::check(resp == `CEU_RESP_OKAY && slave.read_word(32'h4000) == 0,
                   "failing monitor: first exclusive write fails");
    read_line(12, 32'h4000, resp, data);
    write_line(12, 32'h4000, line, resp);
    ceu_obs::check(resp == `CEU_RESP_EXOKAY && slave.read_word(32'h4000) == 32'hCAFE_0001,
                   "failing monitor: second exclusive write lands");
    slave.regions = {};

    // Many reads on four IDs: order kept within an ID, not across IDs
    for (int i = 0; i < 32; i++) slave.write_word(32'h8000 + 64 * i, 32'h8000 + 64 * i);
    fork
      for (int i = 0; i < 32; i++) begin
        @(negedge clk);
        bus.arvalid <= 1;
        bus.arid <= 4'(i % 4);
        bus.araddr <= 32'h8000 + 64 * i;
        bus.arlen <= 1;
        bus.arsize <= 5;
        bus.arburst <= 2'b01;
        bus.arlock <= 0;
        bus.aruser <= 0;
        do @(posedge clk); while (!bus.arready);
        per_id[i%4].push_back(32'h8000 + 64 * i);
        @(negedge clk);
        bus.arvalid <= 0;
      end
      begin
        int bursts = 0;
        bit first = 1;
        bus.rready <= 1;
        while (bursts < 32) begin
          @(posedge clk);
          if (!(bus.rvalid && bus.rready)) continue;
          if (first) seen[bus.rid].push_back(bus.rdata[31:0]);
          first = bus.rlast;
          if (bus.rlast) bursts++;
        end
        @(negedge clk);
        bus.rready <= 0;
      end
    join
    for (int id = 0; id < 4; id++)
      ceu_obs::check(seen[id] == per_id[id], $sformatf("ID %0d returned its reads out of order",
                                                       id));
    ceu_obs::check(slave.reordered > 0, "no read was taken out of arrival order");
    $display("mem-ref-selftest: %s", slave.summary());
  endtask

  initial begin
    ceu_rand::seed_name("mem-ref-selftest");
    $display("mem-ref-selftest: reference cases");
    reference_cases();
    warp_cases();
    $display("mem-ref-selftest: memory model cases");
    slave = new(bus, "mem");
    slave.read_latency_max = 40;
    bus.arvalid = 0;
    bus.awvalid = 0;
    bus.wvalid = 0;
    bus.rready = 0;
    bus.bready = 0;
    slave.run();
    fork
      begin
        repeat (100000) @(posedge clk);
        $fatal(1, "mem-ref-selftest: watchdog");
      end
    join_none
    slave_cases();
    $display("mem-ref-selftest: %0d passed, %0d failed", ceu_obs::checks - ceu_obs::errors,
             ceu_obs::errors);
    if (ceu_obs::errors != 0) $fatal(1, "mem-ref-selftest failed");
    $finish;
  end

endmodule
