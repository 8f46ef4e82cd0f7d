// Data AXI master unit test

`include "ceu_defs.vh"

module tb_ceu_lsu_axi;

  localparam int Ids = 16;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam logic [31:0] ReadBase = 32'h1000_0000;
  localparam logic [31:0] WriteBase = 32'h2000_0000;
  localparam logic [31:0] EngineReadBase = 32'h4000_0000;
  localparam logic [31:0] EngineWriteBase = 32'h6000_0000;

  typedef struct {
    logic [7:0]  tag;
    logic [31:0] addr;
    bit          pair;
    bit          excl;
    int          ctx;
    int          lines_left;
  } rd_cmd_t;

  typedef struct {
    logic [7:0]   tag;
    logic [31:0]  addr;
    logic [511:0] data;
    logic [63:0]  strb;
    bit           excl;
    int           ctx;
  } wr_cmd_t;

  typedef struct {
    logic [31:0] addr;
    int          beats;
    int          sent;
    bit          lock;
    logic [1:0]  resp[4];
    longint      due;
  } burst_t;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int          beats;
    bit          lock;
    longint      due;
  } aw_t;

  logic clk = 1'b0;
  logic rst_n;

  logic rd_cmd_valid;
  logic rd_cmd_ready;
  logic [7:0] rd_cmd_tag;
  logic [31:0] rd_cmd_addr;
  logic rd_cmd_pair;
  logic rd_cmd_excl;
  logic [1:0] rd_cmd_ctx;
  logic rd_rsp_valid;
  logic rd_rsp_ready;
  logic [7:0] rd_rsp_tag;
  logic rd_rsp_half;
  logic [511:0] rd_rsp_data;
  logic [1:0] rd_rsp_resp;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  logic [7:0] wr_cmd_tag;
  logic [31:0] wr_cmd_addr;
  logic [511:0] wr_cmd_data;
  logic [63:0] wr_cmd_strb;
  logic wr_cmd_excl;
  logic [1:0] wr_cmd_ctx;
  logic wr_rsp_valid;
  logic [7:0] wr_rsp_tag;
  logic [1:0] wr_rsp_resp;
  logic [Ctxs-1:0] ctx_busy;

  // Save engine port
  logic cs_rd_cmd_valid;
  logic cs_rd_cmd_ready;
  logic [7:0] cs_rd_cmd_tag;
  logic [31:0] cs_rd_cmd_addr;
  logic cs_rd_cmd_pair;
  logic [1:0] cs_rd_cmd_ctx;
  logic cs_rd_rsp_valid;
  logic [7:0] cs_rd_rsp_tag;
  logic cs_rd_rsp_half;
  logic [511:0] cs_rd_rsp_data;
  logic [1:0] cs_rd_rsp_resp;
  logic cs_wr_cmd_valid;
  logic cs_wr_cmd_ready;
  logic [7:0] cs_wr_cmd_tag;
  logic [31:0] cs_wr_cmd_addr;
  logic [511:0] cs_wr_cmd_data;
  logic [1:0] cs_wr_cmd_ctx;
  logic cs_wr_rsp_valid;
  logic [7:0] cs_wr_rsp_tag;
  logic [1:0] cs_wr_rsp_resp;

  logic awvalid;
  logic awready;
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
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
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic [1:0] aruser;
  logic rvalid;
  logic rready;
  logic [3:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // Testbench state
  rd_cmd_t rd_open[int];
  wr_cmd_t wr_open[int];
  burst_t r_queue[Ids][$];
  aw_t aw_queue[$];
  logic [255:0] w_data_queue[$];
  logic [31:0] w_strb_queue[$];
  bit w_last_queue[$];
  logic [7:0] b_queue_resp[Ids][$];
  bit b_queue_lock[Ids][$];
  longint b_queue_due[Ids][$];
  logic [7:0] memory[logic [31:0]];
  logic [7:0] expect_memory[logic [31:0]];
  logic [1:0] line_resp[int];
  logic [1:0] resp_expected[$];
  logic [1:0] cs_resp_expected[$];
  rd_cmd_t cs_rd_open[int];
  wr_cmd_t cs_wr_open[int];
  int cs_reads_done = 0;
  int cs_writes_done = 0;
  int cs_lines_read = 0;
  int cs_rd_tag_next = 0;
  int cs_wr_tag_next = 0;
  int latency = 0;
  longint cycle = 0;
  int cs_rd_limit = 256;
  int cs_wr_limit = 256;
  // Engine reads: 0 lines only, 1 lines and pairs at random, 2 pairs only
  int cs_pair_mode = 1;
  // Exclusive pairs per sequence: open from the read's take to the write's
  // response, and ready for the write once the read has completed
  bit excl_pair_open[4];
  bit excl_pair_ready[4];
  logic [31:0] excl_pair_addr[4];
  int busy_count[Ctxs];
  int passed = 0;
  int failed = 0;
  int reads_done = 0;
  int writes_done = 0;
  int excl_writes_done = 0;
  int rd_tag_next = 0;
  int wr_tag_next = 0;
  int ready_percent = 70;
  int seed;
  bit stop_traffic = 0;

  always #5 clk = ~clk;

  ceu_lsu_axi u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_cmd_valid     (rd_cmd_valid),
      .rd_cmd_ready     (rd_cmd_ready),
      .rd_cmd_tag       (rd_cmd_tag),
      .rd_cmd_addr      (rd_cmd_addr),
      .rd_cmd_pair      (rd_cmd_pair),
      .rd_cmd_excl      (rd_cmd_excl),
      .rd_cmd_ctx       (rd_cmd_ctx),
      .rd_rsp_valid     (rd_rsp_valid),
      .rd_rsp_ready     (rd_rsp_ready),
      .rd_rsp_tag       (rd_rsp_tag),
      .rd_rsp_half      (rd_rsp_half),
      .rd_rsp_data      (rd_rsp_data),
      .rd_rsp_resp      (rd_rsp_resp),
      .wr_cmd_valid     (wr_cmd_valid),
      .wr_cmd_ready     (wr_cmd_ready),
      .wr_cmd_tag       (wr_cmd_tag),
      .wr_cmd_addr      (wr_cmd_addr),
      .wr_cmd_data      (wr_cmd_data),
      .wr_cmd_strb      (wr_cmd_strb),
      .wr_cmd_excl      (wr_cmd_excl),
      .wr_cmd_ctx       (wr_cmd_ctx),
      .wr_rsp_valid     (wr_rsp_valid),
      .wr_rsp_tag       (wr_rsp_tag),
      .wr_rsp_resp      (wr_rsp_resp),
      .ctx_busy         (ctx_busy),
      .cs_rd_cmd_valid  (cs_rd_cmd_valid),
      .cs_rd_cmd_ready  (cs_rd_cmd_ready),
      .cs_rd_cmd_tag    (cs_rd_cmd_tag),
      .cs_rd_cmd_addr   (cs_rd_cmd_addr),
      .cs_rd_cmd_pair   (cs_rd_cmd_pair),
      .cs_rd_cmd_ctx    (cs_rd_cmd_ctx),
      .cs_rd_rsp_valid  (cs_rd_rsp_valid),
      .cs_rd_rsp_tag    (cs_rd_rsp_tag),
      .cs_rd_rsp_half   (cs_rd_rsp_half),
      .cs_rd_rsp_data   (cs_rd_rsp_data),
      .cs_rd_rsp_resp   (cs_rd_rsp_resp),
      .cs_wr_cmd_valid  (cs_wr_cmd_valid),
      .cs_wr_cmd_ready  (cs_wr_cmd_ready),
      .cs_wr_cmd_tag    (cs_wr_cmd_tag),
      .cs_wr_cmd_addr   (cs_wr_cmd_addr),
      .cs_wr_cmd_data   (cs_wr_cmd_data),
      .cs_wr_cmd_ctx    (cs_wr_cmd_ctx),
      .cs_wr_rsp_valid  (cs_wr_rsp_valid),
      .cs_wr_rsp_tag    (cs_wr_rsp_tag),
      .cs_wr_rsp_resp   (cs_wr_rsp_resp),
      .m_axi_mem_awvalid(awvalid),
      .m_axi_mem_awready(awready),
      .m_axi_mem_awid   (awid),
      .m_axi_mem_awaddr (awaddr),
      .m_axi_mem_awlen  (awlen),
      .m_axi_mem_awsize (awsize),
      .m_axi_mem_awburst(awburst),
      .m_axi_mem_awlock (awlock),
      .m_axi_mem_awcache(awcache),
      .m_axi_mem_awprot (awprot),
      .m_axi_mem_awqos  (awqos),
      .m_axi_mem_awuser (awuser),
      .m_axi_mem_wvalid (wvalid),
      .m_axi_mem_wready (wready),
      .m_axi_mem_wdata  (wdata),
      .m_axi_mem_wstrb  (wstrb),
      .m_axi_mem_wlast  (wlast),
      .m_axi_mem_bvalid (bvalid),
      .m_axi_mem_bready (bready),
      .m_axi_mem_bid    (bid),
      .m_axi_mem_bresp  (bresp),
      .m_axi_mem_arvalid(arvalid),
      .m_axi_mem_arready(arready),
      .m_axi_mem_arid   (arid),
      .m_axi_mem_araddr (araddr),
      .m_axi_mem_arlen  (arlen),
      .m_axi_mem_arsize (arsize),
      .m_axi_mem_arburst(arburst),
      .m_axi_mem_arlock (arlock),
      .m_axi_mem_arcache(arcache),
      .m_axi_mem_arprot (arprot),
      .m_axi_mem_arqos  (arqos),
      .m_axi_mem_aruser (aruser),
      .m_axi_mem_rvalid (rvalid),
      .m_axi_mem_rready (rready),
      .m_axi_mem_rid    (rid),
      .m_axi_mem_rdata  (rdata),
      .m_axi_mem_rresp  (rresp),
      .m_axi_mem_rlast  (rlast)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $error("tb_ceu_lsu_axi: %s", what);
    end
  endtask

  // Read-only memory: each word is a function of its address
  function automatic logic [31:0] word_at(logic [31:0] addr);
    return (addr * 32'h9E37_79B1) ^ 32'h5BD1_E995;
  endfunction

  function automatic logic [255:0] beat_at(logic [31:0] addr);
    logic [255:0] beat;
    for (int k = 0; k < 8; k++) beat[32*k+:32] = word_at(addr + 4 * k);
    return beat;
  endfunction

  function automatic logic [1:0] rank(logic [1:0] resp);
    case (resp)
      `CEU_RESP_EXOKAY: return 0;
      `CEU_RESP_OKAY: return 1;
      `CEU_RESP_SLVERR: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic logic [1:0] random_resp(bit lock);
    int pick = $urandom_range(0, 99);
    if (pick < 4) return `CEU_RESP_SLVERR;
    if (pick < 6) return `CEU_RESP_DECERR;
    if (lock && pick < 90) return `CEU_RESP_EXOKAY;
    return `CEU_RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------
  // Slave: address channels
  // ---------------------------------------------------------------------

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    arready <= ($urandom_range(0, 99) < ready_percent);
    awready <= ($urandom_range(0, 99) < ready_percent);
    wready  <= ($urandom_range(0, 99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      automatic burst_t burst;
      burst.addr  = araddr;
      burst.beats = int'(arlen) + 1;
      burst.sent  = 0;
      burst.lock  = arlock;
      burst.due   = cycle + latency;
      for (int k = 0; k < 4; k++) burst.resp[k] = (latency != 0) ? `CEU_RESP_OKAY : random_resp(arlock);
      r_queue[arid].push_back(burst);
      check(arsize == 3'd5 && arburst == 2'b01 && (arlen == 8'd1 || arlen == 8'd3), $sformatf(
            "read burst shape len %0d size %0d burst %0d", arlen, arsize, arburst));
      check(arcache == 4'b0011 && arprot == 3'b010 && arqos == 4'd0, "read attributes");
    end
    if (rst_n && awvalid && awready) begin
      automatic aw_t aw;
      aw.id = awid;
      aw.addr = awaddr;
      aw.beats = int'(awlen) + 1;
      aw.lock = awlock;
      aw.due = cycle + latency;
      aw_queue.push_back(aw);
      check(awsize == 3'd5 && awburst == 2'b01 && (awlen <= 8'd1), $sformatf(
            "write burst shape len %0d size %0d burst %0d", awlen, awsize, awburst));
      check(awcache == 4'b0011 && awprot == 3'b010 && awqos == 4'd0, "write attributes");
    end
    if (rst_n && wvalid && wready) begin
      w_data_queue.push_back(wdata);
      w_strb_queue.push_back(wstrb);
      w_last_queue.push_back(wlast);
    end
  end

  // Apply complete writes in address order and queue their responses
  always @(posedge clk) begin
    if (rst_n && aw_queue.size() != 0 && w_data_queue.size() >= aw_queue[0].beats) begin
      automatic aw_t aw = aw_queue.pop_front();
      for (int n = 0; n < aw.beats; n++) begin
        automatic logic [255:0] data = w_data_queue.pop_front();
        automatic logic [31:0] strb = w_strb_queue.pop_front();
        automatic bit last = w_last_queue.pop_front();
        check(last == (n == aw.beats - 1), "wlast not on the last beat");
        for (int k = 0; k < 32; k++) begin
          if (strb[k]) memory[aw.addr+32*n+k] = data[8*k+:8];
        end
      end
      b_queue_resp[aw.id].push_back((latency != 0) ? `CEU_RESP_OKAY : random_resp(aw.lock));
      b_queue_lock[aw.id].push_back(aw.lock);
      b_queue_due[aw.id].push_back(aw.due);
    end
  end

  // ---------------------------------------------------------------------
  // Slave: read data, interleaved across IDs, in order within one
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else if (!rvalid || rready) begin
      automatic int candidates[$];
      if (rvalid && rready) begin
        // Expect the worst response of the line's two beats
        automatic int key = {rid, 4'(r_queue[rid][0].sent / 2)};
        automatic bit engine = (r_queue[rid][0].addr >= EngineReadBase);
        if (r_queue[rid][0].sent % 2 == 0) begin
          line_resp[key] = rresp;
        end else if (engine) begin
          cs_resp_expected.push_back((rank(rresp) > rank(line_resp[key])) ? rresp : line_resp[key]);
        end else begin
          resp_expected.push_back((rank(rresp) > rank(line_resp[key])) ? rresp : line_resp[key]);
        end
        r_queue[rid][0].sent++;
        if (r_queue[rid][0].sent == r_queue[rid][0].beats) void'(r_queue[rid].pop_front());
      end
      for (int id = 0; id < Ids; id++) begin
        if (r_queue[id].size() != 0 && r_queue[id][0].due <= cycle) candidates.push_back(id);
      end
      if (candidates.size() != 0 && $urandom_range(0, 99) < ready_percent) begin
        automatic int id = candidates[$urandom_range(0, candidates.size()-1)];
        automatic burst_t burst = r_queue[id][0];
        rvalid <= 1'b1;
        rid <= 4'(id);
        rdata <= beat_at(burst.addr + 32 * burst.sent);
        rresp <= burst.resp[burst.sent];
        rlast <= (burst.sent == burst.beats - 1);
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
    end else if (!bvalid || bready) begin
      automatic int candidates[$];
      for (int id = 0; id < Ids; id++) begin
        if (b_queue_resp[id].size() != 0 && b_queue_due[id][0] <= cycle) candidates.push_back(id);
      end
      if (candidates.size() != 0 && $urandom_range(0, 99) < ready_percent) begin
        automatic int id = candidates[$urandom_range(0, candidates.size()-1)];
        bvalid <= 1'b1;
        bid <= 4'(id);
        bresp <= b_queue_resp[id].pop_front();
        void'(b_queue_lock[id].pop_front());
        void'(b_queue_due[id].pop_front());
      end else begin
        bvalid <= 1'b0;
      end
    end
  end

  // Record the bus transfers of the directed cases
  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    bit          lock;
  } addr_seen_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    bit           last;
  } beat_seen_t;

  bit capture = 0;
  int writes_compared = 0;
  addr_seen_t ar_seen_q[$];
  addr_seen_t aw_seen_q[$];
  beat_seen_t w_seen_q[$];

  always @(posedge clk) begin
    if (rst_n && capture) begin
      if (arvalid && arready) ar_seen_q.push_back('{arid, araddr, arlen, arsize, arlock});
      if (awvalid && awready) aw_seen_q.push_back('{awid, awaddr, awlen, awsize, awlock});
      if (wvalid && wready) w_seen_q.push_back('{wdata, wstrb, wlast});
    end
  end

  // ---------------------------------------------------------------------
  // Command side checks
  // ---------------------------------------------------------------------

  // The L1 takes lines as often as the slave is ready, or at its own rate
  int l1_take_percent = -1;

  always @(posedge clk) begin
    rd_rsp_ready <= rst_n && ($urandom_range(0, 99) <
                              ((l1_take_percent < 0) ? ready_percent : l1_take_percent));
  end

  // Busy count per context, moved on the same edges as the unit's and
  // compared between edges
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Ctxs; c++) begin
        check(ctx_busy[c] == (busy_count[c] != 0), $sformatf(
              "ctx_busy[%0d] %0d with %0d commands outstanding", c, ctx_busy[c], busy_count[c]));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rd_rsp_valid && rd_rsp_ready) begin
      automatic int tag = rd_rsp_tag;
      if (!rd_open.exists(tag)) begin
        check(0, $sformatf("read response for tag %0d with no read outstanding", tag));
      end else begin
        automatic rd_cmd_t cmd = rd_open[tag];
        automatic logic [31:0] line_addr = cmd.addr + 64 * rd_rsp_half;
        automatic logic [511:0] want = {beat_at(line_addr + 32), beat_at(line_addr)};
        check(rd_rsp_data === want, $sformatf("read tag %0d half %0d data", tag, rd_rsp_half));
        check(cmd.pair || !rd_rsp_half, $sformatf("read tag %0d half 1 of a single line", tag));
        check(rd_rsp_half == ((cmd.pair ? 2 : 1) - cmd.lines_left), $sformatf(
              "read tag %0d lines out of order", tag));
        cmd.lines_left--;
        rd_open[tag] = cmd;
        if (cmd.lines_left == 0) begin
          rd_open.delete(tag);
          reads_done++;
          busy_count[cmd.ctx]--;
          if (cmd.excl) excl_pair_ready[tag%4] = 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rd_rsp_valid && rd_rsp_ready) begin
      if (resp_expected.size() == 0) check(0, "read response with no line assembled");
      else check(rd_rsp_resp == resp_expected.pop_front(), "read line response not the worst beat");
    end
  end

  // Engine lines that arrive while the L1 leaves a line waiting
  int cs_past_l1 = 0;

  always @(posedge clk) begin
    if (rst_n && cs_rd_rsp_valid && rd_rsp_valid && !rd_rsp_ready) cs_past_l1++;
  end

  // Engine read lines, taken in the cycle they are offered
  always @(posedge clk) begin
    if (rst_n && cs_rd_rsp_valid) begin
      automatic int tag = cs_rd_rsp_tag;
      if (!cs_rd_open.exists(tag)) begin
        check(0, $sformatf("engine read line for tag %0d with no engine read outstanding", tag));
      end else begin
        automatic rd_cmd_t cmd = cs_rd_open[tag];
        automatic logic [31:0] line_addr = cmd.addr + 64 * cs_rd_rsp_half;
        automatic logic [511:0] want = {beat_at(line_addr + 32), beat_at(line_addr)};
        check(cs_rd_rsp_data === want, $sformatf("engine read tag %0d half %0d data", tag,
                                                 cs_rd_rsp_half));
        check(cmd.pair || !cs_rd_rsp_half, $sformatf("engine read tag %0d half 1 of a line", tag));
        check(cs_rd_rsp_half == ((cmd.pair ? 2 : 1) - cmd.lines_left), $sformatf(
              "engine read tag %0d lines out of order", tag));
        if (cs_resp_expected.size() == 0) check(0, "engine read line with no line assembled");
        else check(cs_rd_rsp_resp == cs_resp_expected.pop_front(), "engine line response");
        cs_lines_read++;
        cmd.lines_left--;
        cs_rd_open[tag] = cmd;
        if (cmd.lines_left == 0) begin
          cs_rd_open.delete(tag);
          cs_reads_done++;
        end
      end
    end
  end

  logic [1:0] b_expected[$];
  always @(posedge clk) begin
    if (rst_n && bvalid && bready) b_expected.push_back(bresp);
    if (rst_n && cs_wr_rsp_valid) begin
      automatic int tag = cs_wr_rsp_tag;
      check(!wr_rsp_valid, "write responses on both ports in one cycle");
      if (!cs_wr_open.exists(tag)) begin
        check(0, $sformatf("engine write response for tag %0d with no engine write outstanding",
                           tag));
      end else begin
        if (b_expected.size() == 0) check(0, "engine write response with no B taken");
        else check(cs_wr_rsp_resp == b_expected.pop_front(), "engine write response code");
        cs_wr_open.delete(tag);
        cs_writes_done++;
      end
    end
    if (rst_n && wr_rsp_valid) begin
      automatic int tag = wr_rsp_tag;
      if (!wr_open.exists(tag)) begin
        check(0, $sformatf("write response for tag %0d with no write outstanding", tag));
      end else begin
        automatic wr_cmd_t cmd = wr_open[tag];
        if (b_expected.size() == 0) check(0, "write response with no B taken");
        else check(wr_rsp_resp == b_expected.pop_front(), "write response code");
        wr_open.delete(tag);
        writes_done++;
        busy_count[cmd.ctx]--;
        if (cmd.excl) begin
          excl_pair_open[tag%4] = 0;
          excl_writes_done++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Command drivers
  // ---------------------------------------------------------------------

  task automatic read_traffic(input int count);
    for (int n = 0; n < count && !stop_traffic; n++) begin
      rd_cmd_t cmd;
      int tag;
      bit excl = ($urandom_range(0, 9) == 0);
      int seq_index = $urandom_range(0, 3);
      while (rd_open.size() >= 128) @(posedge clk);
      if (stop_traffic) break;

      // Read plainly while the sequence's pair is open
      if (excl_pair_open[seq_index]) excl = 0;
      do begin
        tag = rd_tag_next;
        rd_tag_next = (rd_tag_next + 1) % 256;
      end while (rd_open.exists(
          tag
      ) || (excl && (tag % 4 != seq_index)));
      cmd.tag = 8'(tag);
      cmd.pair = excl ? 0 : $urandom_range(0, 1);
      cmd.addr = ReadBase +
          (cmd.pair ? 128 * $urandom_range(0, 4095) : 64 * $urandom_range(0, 8191));
      cmd.excl = excl;
      cmd.ctx = $urandom_range(0, Ctxs - 1);
      cmd.lines_left = cmd.pair ? 2 : 1;
      rd_cmd_valid <= 1'b1;
      rd_cmd_tag   <= cmd.tag;
      rd_cmd_addr  <= cmd.addr;
      rd_cmd_pair  <= cmd.pair;
      rd_cmd_excl  <= cmd.excl;
      rd_cmd_ctx   <= 2'(cmd.ctx);
      // A command once offered stays offered until taken or reset
      do @(posedge clk); while (!(rd_cmd_ready && rst_n) && rst_n);
      rd_cmd_valid <= 1'b0;
      if (rd_cmd_ready && rst_n) begin
        rd_open[tag] = cmd;
        busy_count[cmd.ctx]++;
        if (excl) begin
          excl_pair_open[seq_index] = 1;
          excl_pair_ready[seq_index] = 0;
          excl_pair_addr[seq_index] = cmd.addr;
        end
      end
      repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0) @(posedge clk);
    end
  endtask

  // Writes go to lines that no outstanding write touches, so the order in
  // which the slave applies them does not matter. An exclusive write goes to
  // the line of its sequence's completed exclusive read, as the L1 sends it.
  task automatic write_traffic(input int count);
    for (int n = 0; n < count && !stop_traffic; n++) begin
      wr_cmd_t cmd;
      int tag;
      bit excl = ($urandom_range(0, 9) == 0);
      int seq_index = $urandom_range(0, 3);
      bit clash;
      while (wr_open.size() >= 64) @(posedge clk);
      if (stop_traffic) break;

      // Take a sequence whose read is done, and write plainly when there is
      // none or its line is busy
      for (int step = 0; step < 4; step++) begin
        if (!excl_pair_ready[seq_index]) seq_index = (seq_index + 1) % 4;
      end
      if (excl && excl_pair_ready[seq_index]) begin
        foreach (wr_open[t]) if (wr_open[t].addr == excl_pair_addr[seq_index]) excl = 0;
      end else begin
        excl = 0;
      end
      do begin
        tag = wr_tag_next;
        wr_tag_next = (wr_tag_next + 1) % 256;
      end while (wr_open.exists(
          tag
      ) || (excl && (tag % 4 != seq_index)));
      do begin
        cmd.addr = excl ? excl_pair_addr[seq_index] : WriteBase + 64 * $urandom_range(0, 255);
        clash = 0;
        foreach (wr_open[t]) if (wr_open[t].addr == cmd.addr) clash = 1;
      end while (clash && !excl);
      cmd.tag = 8'(tag);
      for (int k = 0; k < 16; k++) cmd.data[32*k+:32] = $urandom();
      case ($urandom_range(
          0, 4
      ))
        0: cmd.strb = {32'd0, 32'($urandom())};
        1: cmd.strb = {32'($urandom()), 32'd0};
        2: cmd.strb = '1;
        3: cmd.strb = 64'd0;
        default: cmd.strb = {32'($urandom()), 32'($urandom())};
      endcase
      cmd.excl = excl;
      cmd.ctx  = $urandom_range(0, Ctxs - 1);
      wr_cmd_valid <= 1'b1;
      wr_cmd_tag   <= cmd.tag;
      wr_cmd_addr  <= cmd.addr;
      wr_cmd_data  <= cmd.data;
      wr_cmd_strb  <= cmd.strb;
      wr_cmd_excl  <= cmd.excl;
      wr_cmd_ctx   <= 2'(cmd.ctx);
      // A command once offered stays offered until taken or reset
      do @(posedge clk); while (!(wr_cmd_ready && rst_n) && rst_n);
      wr_cmd_valid <= 1'b0;
      if (wr_cmd_ready && rst_n) begin
        wr_open[tag] = cmd;
        busy_count[cmd.ctx]++;
        if (excl) excl_pair_ready[seq_index] = 0;
        for (int k = 0; k < 64; k++) if (cmd.strb[k]) expect_memory[cmd.addr+k] = cmd.data[8*k+:8];
      end
      repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0) @(posedge clk);
    end
  endtask

  // Model save engine: reads of the image region and whole-line writes,
  // each command offered until taken, with its tag free again once answered
  task automatic engine_reads(input int count, input int gap_percent);
    for (int n = 0; n < count && !stop_traffic; n++) begin
      rd_cmd_t cmd;
      int tag;
      while (cs_rd_open.size() >= cs_rd_limit) @(posedge clk);
      if (stop_traffic) break;
      do begin
        tag = cs_rd_tag_next;
        cs_rd_tag_next = (cs_rd_tag_next + 1) % 256;
      end while (cs_rd_open.exists(tag));
      cmd.tag = 8'(tag);
      cmd.pair = (cs_pair_mode == 2) || (cs_pair_mode == 1 && $urandom_range(0, 1) == 1);
      cmd.addr = EngineReadBase +
          (cmd.pair ? 128 * $urandom_range(0, 4095) : 64 * $urandom_range(0, 8191));
      cmd.excl = 0;
      cmd.ctx = $urandom_range(0, Ctxs - 1);
      cmd.lines_left = cmd.pair ? 2 : 1;
      cs_rd_cmd_valid <= 1'b1;
      cs_rd_cmd_tag   <= cmd.tag;
      cs_rd_cmd_addr  <= cmd.addr;
      cs_rd_cmd_pair  <= cmd.pair;
      cs_rd_cmd_ctx   <= 2'(cmd.ctx);
      do @(posedge clk); while (!(cs_rd_cmd_ready && rst_n) && rst_n);
      cs_rd_cmd_valid <= 1'b0;
      if (cs_rd_cmd_ready && rst_n) cs_rd_open[tag] = cmd;
      if ($urandom_range(0, 99) < gap_percent) repeat ($urandom_range(1, 4)) @(posedge clk);
    end
  endtask

  task automatic engine_writes(input int count, input int gap_percent);
    for (int n = 0; n < count && !stop_traffic; n++) begin
      wr_cmd_t cmd;
      int tag;
      bit clash;
      while (cs_wr_open.size() >= cs_wr_limit) @(posedge clk);
      if (stop_traffic) break;
      do begin
        tag = cs_wr_tag_next;
        cs_wr_tag_next = (cs_wr_tag_next + 1) % 256;
      end while (cs_wr_open.exists(tag));
      do begin
        cmd.addr = EngineWriteBase + 64 * $urandom_range(0, 1023);
        clash = 0;
        foreach (cs_wr_open[t]) if (cs_wr_open[t].addr == cmd.addr) clash = 1;
      end while (clash);
      cmd.tag = 8'(tag);
      for (int k = 0; k < 16; k++) cmd.data[32*k+:32] = $urandom();
      cmd.strb = '1;
      cmd.excl = 0;
      cmd.ctx  = $urandom_range(0, Ctxs - 1);
      cs_wr_cmd_valid <= 1'b1;
      cs_wr_cmd_tag   <= cmd.tag;
      cs_wr_cmd_addr  <= cmd.addr;
      cs_wr_cmd_data  <= cmd.data;
      cs_wr_cmd_ctx   <= 2'(cmd.ctx);
      do @(posedge clk); while (!(cs_wr_cmd_ready && rst_n) && rst_n);
      cs_wr_cmd_valid <= 1'b0;
      if (cs_wr_cmd_ready && rst_n) begin
        cs_wr_open[tag] = cmd;
        for (int k = 0; k < 64; k++) expect_memory[cmd.addr+k] = cmd.data[8*k+:8];
      end
      if ($urandom_range(0, 99) < gap_percent) repeat ($urandom_range(1, 4)) @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    int n = 0;
    while ((rd_open.size() != 0 || wr_open.size() != 0 || cs_rd_open.size() != 0 ||
            cs_wr_open.size() != 0) && n < 50000) begin
      @(posedge clk);
      n++;
    end
    check(n < 50000, "commands still outstanding");
    repeat (2) @(posedge clk);
    check(ctx_busy == 0, "ctx_busy high with nothing outstanding");
  endtask

  task automatic check_memory();
    int bytes = 0;
    foreach (expect_memory[a]) begin
      check(memory.exists(a) && memory[a] == expect_memory[a], $sformatf("memory byte %08h", a));
      bytes++;
    end
    foreach (memory[a]) check(expect_memory.exists(a), $sformatf("stray write to %08h", a));
    $display("tb_ceu_lsu_axi: %0d written bytes compared", bytes);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    check(!rready && !bready, "ready high in reset");
    check(!arvalid && !awvalid && !wvalid, "valid high in reset");
    for (int id = 0; id < Ids; id++) begin
      r_queue[id].delete();
      b_queue_resp[id].delete();
      b_queue_lock[id].delete();
      b_queue_due[id].delete();
    end
    aw_queue.delete();
    w_data_queue.delete();
    w_strb_queue.delete();
    w_last_queue.delete();
    rd_open.delete();
    wr_open.delete();
    cs_rd_open.delete();
    cs_wr_open.delete();
    resp_expected.delete();
    cs_resp_expected.delete();
    b_expected.delete();
    line_resp.delete();
    memory.delete();
    expect_memory.delete();
    for (int c = 0; c < Ctxs; c++) busy_count[c] = 0;
    for (int s = 0; s < 4; s++) begin
      excl_pair_open[s]  = 0;
      excl_pair_ready[s] = 0;
    end
    rst_n <= 1'b1;

    // Wait out the unit's own reset register before offering commands
    @(posedge clk);
  endtask

  // Engine rates against a 170-cycle memory, with the master otherwise idle:
  // bytes moved over the cycles from the first command to the last response
  localparam int MemoryLatency = 170;
  localparam int RateLines = 2000;
  localparam real RateTarget = 24.0;

  task automatic measure(input string what, input bit reads, input bit writes, input bit pairs);
    longint start;
    longint stop;
    real rate_rd;
    real rate_wr;
    int lines_before = cs_lines_read;
    int writes_before = cs_writes_done;
    cs_pair_mode = pairs ? 2 : 0;
    start = cycle;
    fork
      if (reads) engine_reads(pairs ? RateLines / 2 : RateLines, 0);
      if (writes) engine_writes(RateLines, 0);
    join
    wait_idle();
    stop = cycle - 2;
    rate_rd = 64.0 * (cs_lines_read - lines_before) / real'(stop - start);
    rate_wr = 64.0 * (cs_writes_done - writes_before) / real'(stop - start);
    if (reads) begin
      $display("tb_ceu_lsu_axi: %s: %0d lines read in %0d cycles, %.1f bytes per cycle", what,
               cs_lines_read - lines_before, stop - start, rate_rd);
      check(cs_lines_read - lines_before == RateLines, $sformatf("%s: lines read", what));
      check(rate_rd >= RateTarget, $sformatf("%s: read rate %.1f below %.1f bytes per cycle", what,
                                             rate_rd, RateTarget));
    end
    if (writes) begin
      $display("tb_ceu_lsu_axi: %s: %0d lines written in %0d cycles, %.1f bytes per cycle", what,
               cs_writes_done - writes_before, stop - start, rate_wr);
      check(cs_writes_done - writes_before == RateLines, $sformatf("%s: lines written", what));
      check(rate_wr >= RateTarget, $sformatf("%s: write rate %.1f below %.1f bytes per cycle",
                                             what, rate_wr, RateTarget));
    end
  endtask

  task automatic run_random();
    $display("tb_ceu_lsu_axi: reads and writes, ready 70%% of cycles");
    fork
      read_traffic(3000);
      write_traffic(1500);
    join
    wait_idle();
    check_memory();

    $display("tb_ceu_lsu_axi: reads and writes, ready every cycle");
    ready_percent = 100;
    fork
      read_traffic(2000);
      write_traffic(1000);
    join
    wait_idle();
    check_memory();

    $display("tb_ceu_lsu_axi: reads and writes, ready 25%% of cycles");
    ready_percent = 25;
    fork
      read_traffic(1000);
      write_traffic(500);
    join
    wait_idle();
    check_memory();

    $display("tb_ceu_lsu_axi: reset in mid traffic");
    ready_percent = 60;
    fork
      read_traffic(1000);
      write_traffic(1000);
      begin
        repeat (800) @(posedge clk);
        stop_traffic = 1;
        do_reset();
      end
    join
    stop_traffic = 0;

    // A command in the first cycle after reset is taken
    rd_cmd_valid <= 1'b1;
    rd_cmd_tag   <= 8'd7;
    rd_cmd_addr  <= ReadBase;
    rd_cmd_pair  <= 1'b1;
    rd_cmd_excl  <= 1'b0;
    rd_cmd_ctx   <= 2'd3;
    @(posedge clk);
    check(rd_cmd_ready, "read command not taken in the first cycle after reset");
    rd_open[7] = '{tag: 8'd7, addr: ReadBase, pair: 1, excl: 0, ctx: 3, lines_left: 2};
    busy_count[3]++;
    rd_cmd_valid <= 1'b0;
    fork
      read_traffic(500);
      write_traffic(300);
    join
    wait_idle();
    check_memory();

    $display("tb_ceu_lsu_axi: %0d reads and %0d writes completed, %0d of them exclusive writes",
             reads_done, writes_done, excl_writes_done);
    check(reads_done > 6000 && writes_done > 3000, "too few commands completed");
    check(excl_writes_done > 50, "too few exclusive writes completed");
    check(cs_reads_done == 0 && cs_writes_done == 0, "engine responses with the engine idle");
  endtask

  // The engine beside the L1 under random backpressure, then a reset
  task automatic run_engine_mix();
    $display("tb_ceu_lsu_axi: engine and L1 traffic, ready 70%% of cycles");
    fork
      read_traffic(2000);
      write_traffic(1000);
      engine_reads(1500, 30);
      engine_writes(1500, 30);
    join
    wait_idle();
    check_memory();

    $display("tb_ceu_lsu_axi: engine and L1 traffic, L1 taking 10%% of read lines");
    ready_percent = 90;
    fork
      begin
        l1_take_percent = 10;
        read_traffic(600);
      end
      engine_reads(2000, 0);
      engine_writes(1000, 10);
    join
    l1_take_percent = -1;
    wait_idle();
    check_memory();
    $display("tb_ceu_lsu_axi: %0d engine lines passed an L1 line that was not taken",
             cs_past_l1);
    check(cs_past_l1 > 100, "engine lines held behind L1 lines");

    $display("tb_ceu_lsu_axi: engine alone, ready 25%% of cycles");
    ready_percent = 25;
    fork
      engine_reads(500, 20);
      engine_writes(500, 20);
    join
    wait_idle();
    check_memory();

    $display("tb_ceu_lsu_axi: reset in mid traffic");
    ready_percent = 60;
    fork
      read_traffic(1000);
      write_traffic(1000);
      engine_reads(1000, 20);
      engine_writes(1000, 20);
      begin
        repeat (900) @(posedge clk);
        stop_traffic = 1;
        do_reset();
      end
    join
    stop_traffic = 0;

    // An engine command in the first cycle after reset is taken
    cs_rd_cmd_valid <= 1'b1;
    cs_rd_cmd_tag   <= 8'd9;
    cs_rd_cmd_addr  <= EngineReadBase;
    cs_rd_cmd_pair  <= 1'b0;
    cs_rd_cmd_ctx   <= 2'd1;
    cs_wr_cmd_valid <= 1'b1;
    cs_wr_cmd_tag   <= 8'd9;
    cs_wr_cmd_addr  <= EngineWriteBase;
    cs_wr_cmd_data  <= {16{32'hC0DE_0009}};
    cs_wr_cmd_ctx   <= 2'd1;
    @(posedge clk);
    check(cs_rd_cmd_ready, "engine read not taken in the first cycle after reset");
    check(cs_wr_cmd_ready, "engine write not taken in the first cycle after reset");
    cs_rd_open[9] = '{tag: 8'd9, addr: EngineReadBase, pair: 0, excl: 0, ctx: 1, lines_left: 1};
    cs_wr_open[9] = '{tag: 8'd9, addr: EngineWriteBase, data: {16{32'hC0DE_0009}}, strb: '1,
                      excl: 0, ctx: 1};
    for (int k = 0; k < 64; k++) expect_memory[EngineWriteBase+k] = 8'(32'hC0DE_0009 >> (8 * (k % 4)));
    cs_rd_cmd_valid <= 1'b0;
    cs_wr_cmd_valid <= 1'b0;
    fork
      read_traffic(500);
      write_traffic(300);
      engine_reads(500, 20);
      engine_writes(300, 20);
    join
    wait_idle();
    check_memory();

    $display("tb_ceu_lsu_axi: L1 %0d reads and %0d writes, engine %0d reads and %0d writes",
             reads_done, writes_done, cs_reads_done, cs_writes_done);
    check(reads_done > 3000 && writes_done > 1300, "too few L1 commands completed");
    check(cs_reads_done > 4000 && cs_writes_done > 3000, "too few engine commands completed");
  endtask

  // Offer one L1 command and wait until it is taken
  task automatic offer_read(input logic [7:0] tag, input logic [31:0] addr, input bit excl);
    rd_cmd_valid <= 1'b1;
    rd_cmd_tag   <= tag;
    rd_cmd_addr  <= addr;
    rd_cmd_pair  <= 1'b0;
    rd_cmd_excl  <= excl;
    rd_cmd_ctx   <= 2'd1;
    do @(posedge clk); while (!rd_cmd_ready);
    rd_cmd_valid <= 1'b0;
    rd_open[tag] = '{tag: tag, addr: addr, pair: 0, excl: excl, ctx: 1, lines_left: 1};
    busy_count[1]++;
  endtask

  task automatic offer_write(input logic [7:0] tag, input logic [31:0] addr,
                             input logic [511:0] data, input logic [63:0] strb, input bit excl);
    wr_cmd_valid <= 1'b1;
    wr_cmd_tag   <= tag;
    wr_cmd_addr  <= addr;
    wr_cmd_data  <= data;
    wr_cmd_strb  <= strb;
    wr_cmd_excl  <= excl;
    wr_cmd_ctx   <= 2'd1;
    do @(posedge clk); while (!wr_cmd_ready);
    wr_cmd_valid <= 1'b0;
    wr_open[tag] = '{tag: tag, addr: addr, data: data, strb: strb, excl: excl, ctx: 1};
    busy_count[1]++;
    for (int k = 0; k < 64; k++) if (strb[k]) expect_memory[addr+k] = data[8*k+:8];
  endtask

  // Compare one address transfer with its expected fields
  task automatic check_addr(input string what, input addr_seen_t seen, input addr_seen_t want);
    check(seen.id == want.id && seen.addr == want.addr && seen.len == want.len &&
          seen.size == want.size && seen.lock == want.lock, $sformatf(
          "%s: id %0d addr %08h len %0d size %0d lock %0d, expected id %0d addr %08h len %0d size %0d lock %0d",
          what, seen.id, seen.addr, seen.len, seen.size, seen.lock, want.id, want.addr, want.len,
          want.size, want.lock));
  endtask

  // Check the bursts of one write against the AXI rule and the burst table:
  // an exclusive write repeats its read, a plain write that touches one half
  // goes as that half alone, and any other write as the whole line
  task automatic check_write(input string what, input addr_seen_t want_ar, input bit excl,
                             input logic [31:0] line, input logic [511:0] data,
                             input logic [63:0] strb);
    addr_seen_t want_aw;
    bit lower_only = (strb[63:32] == 32'd0);
    bit upper_only = (strb[31:0] == 32'd0) && !lower_only;
    int first_half = upper_only ? 1 : 0;
    int beats = (!excl && (lower_only || upper_only)) ? 1 : 2;

    if (excl) begin
      want_aw = want_ar;
    end else begin
      want_aw = '{id: aw_seen_q.size() ? aw_seen_q[0].id : 4'd0, addr: line + 32 * first_half,
                  len: 8'(beats - 1), size: 3'd5, lock: 1'b0};
      if (aw_seen_q.size() != 0) check(aw_seen_q[0].id < 12, $sformatf(
            "%s: plain write on exclusive ID %0d", what, aw_seen_q[0].id));
    end

    check(aw_seen_q.size() == 1, $sformatf("%s: %0d write bursts", what, aw_seen_q.size()));
    if (aw_seen_q.size() == 1) writes_compared++;
    if (aw_seen_q.size() != 0) check_addr({what, ": write address"}, aw_seen_q[0], want_aw);
    check(w_seen_q.size() == beats, $sformatf("%s: %0d write beats, expected %0d", what,
                                              w_seen_q.size(), beats));
    for (int n = 0; n < beats && n < w_seen_q.size(); n++) begin
      automatic int half = (beats == 1) ? first_half : n;
      check(w_seen_q[n].strb == strb[32*half+:32] && w_seen_q[n].last == (n == beats - 1) &&
            (w_seen_q[n].data & strb_mask(w_seen_q[n].strb)) ==
            (data[256*half+:256] & strb_mask(strb[32*half+:32])), $sformatf(
            "%s: beat %0d strobes %08h last %0d, expected strobes %08h last %0d", what, n,
            w_seen_q[n].strb, w_seen_q[n].last, strb[32*half+:32], n == beats - 1));
    end
  endtask

  function automatic logic [255:0] strb_mask(input logic [31:0] strb);
    logic [255:0] mask;
    for (int k = 0; k < 32; k++) mask[8*k+:8] = {8{strb[k]}};
    return mask;
  endfunction

  // One exclusive pair of a global atomic on sequence seq: the read, then
  // the write once the read has completed
  task automatic excl_pair(input string what, input int seq, input logic [31:0] line,
                           input logic [63:0] strb);
    logic [511:0] data;
    addr_seen_t want_ar = '{id: 4'(12 + seq), addr: line, len: 8'd1, size: 3'd5, lock: 1'b1};
    for (int k = 0; k < 16; k++) data[32*k+:32] = $urandom();
    $display("tb_ceu_lsu_axi: %s", what);
    ar_seen_q.delete();
    aw_seen_q.delete();
    w_seen_q.delete();
    offer_read(8'h80 | 8'(seq), line, 1'b1);
    wait_idle();
    check(ar_seen_q.size() == 1, $sformatf("%s: %0d read bursts", what, ar_seen_q.size()));
    if (ar_seen_q.size() != 0) check_addr({what, ": read address"}, ar_seen_q[0], want_ar);
    offer_write(8'h80 | 8'(seq), line, data, strb, 1'b1);
    wait_idle();
    check_write(what, want_ar, 1'b1, line, data, strb);
  endtask

  task automatic plain_write(input string what, input logic [7:0] tag, input logic [31:0] line,
                             input logic [63:0] strb);
    logic [511:0] data;
    for (int k = 0; k < 16; k++) data[32*k+:32] = $urandom();
    $display("tb_ceu_lsu_axi: %s", what);
    aw_seen_q.delete();
    w_seen_q.delete();
    offer_write(tag, line, data, strb, 1'b0);
    wait_idle();
    check_write(what, '{default: '0}, 1'b0, line, data, strb);
  endtask

  // Exclusive pairs whose writes touch one half of the line, beside plain
  // writes of the same shapes, under random backpressure
  task automatic run_excl_pair();
    capture = 1;
    excl_pair("exclusive pair, eight words of the lower half", 0, 32'h0070_0000,
              64'h0000_0000_FFFF_FFFF);
    excl_pair("exclusive pair, one word of the upper half", 1, 32'h0070_0040,
              64'h0000_00F0_0000_0000);
    excl_pair("exclusive pair, one word of the lower half", 2, 32'h0070_0080,
              64'h0000_0000_0000_00F0);
    excl_pair("exclusive pair, words in both halves", 3, 32'h0070_00C0,
              64'hF000_0000_0000_000F);
    excl_pair("exclusive pair, no strobe", 0, 32'h0070_0100, 64'd0);
    ready_percent = 25;
    excl_pair("exclusive pair, upper half, ready 25% of cycles", 2, 32'h0070_0140,
              64'hFFFF_FFFF_0000_0000);
    ready_percent = 70;
    plain_write("plain write, lower half", 8'h01, WriteBase, 64'h0000_0000_0000_00FF);
    plain_write("plain write, upper half", 8'h02, WriteBase + 32'h40, 64'h0000_000F_0000_0000);
    plain_write("plain write, both halves", 8'h03, WriteBase + 32'h80, 64'h0000_0001_8000_0000);
    plain_write("plain write, no strobe", 8'h04, WriteBase + 32'hC0, 64'd0);
    capture = 0;
    check_memory();
    check(writes_compared == 10, $sformatf("%0d of 10 writes compared", writes_compared));
  endtask

  task automatic run_engine_rate();
    latency = MemoryLatency;
    ready_percent = 100;
    $display("tb_ceu_lsu_axi: engine alone, %0d-cycle memory", MemoryLatency);
    measure("line writes", 0, 1, 0);
    measure("line reads", 1, 0, 0);
    measure("pair reads", 1, 0, 1);
    measure("line reads and writes together", 1, 1, 0);
    check_memory();
  endtask

  initial begin
    string mode;
    if (!$value$plusargs("SEED=%d", seed)) $fatal(1, "tb_ceu_lsu_axi: +SEED missing");
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    void'($urandom(seed));
    rd_cmd_valid = 1'b0;
    wr_cmd_valid = 1'b0;
    cs_rd_cmd_valid = 1'b0;
    cs_wr_cmd_valid = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    do_reset();

    case (mode)
      "random": run_random();
      "engine-mix": run_engine_mix();
      "engine-rate": run_engine_rate();
      "excl-pair": run_excl_pair();
      default: $fatal(1, "tb_ceu_lsu_axi: unknown +MODE=%s", mode);
    endcase

    $display("tb_ceu_lsu_axi: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #20ms;
    $display("tb_ceu_lsu_axi: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ceu_lsu_axi: time out");
  end

endmodule
