// AXI4 slave memory model

typedef enum int {
  CEU_EXCL_NORMAL = 0,
  CEU_EXCL_NONE   = 1,
  CEU_EXCL_FAIL   = 2
} ceu_excl_mode_e;

typedef struct {
  logic [3:0] id;
  logic [31:0] addr;
  int len;
  int size;
  bit lock;
  logic [1:0] user;
  longint unsigned ready_at;
  int beat;
  logic [1:0] resp;
} ceu_axi_burst_t;

typedef struct {
  logic [31:0] lo;
  logic [31:0] hi;
} ceu_axi_range_t;

class ceu_axi_slave;
  virtual ceu_axi_if vif;
  // Block reset, which the fabric follows
  virtual ceu_ctl_if ctl_vif;
  string name;
  int bytes_per_beat;
  int min_latency;
  int max_latency;
  int ar_stall_percent;
  int r_gap_percent;
  int aw_stall_percent;
  int w_stall_percent;
  int b_gap_percent;
  ceu_excl_mode_e excl_mode;
  ceu_axi_range_t read_errors[$];
  bit read_errors_decerr;
  ceu_axi_range_t write_errors[$];
  bit in_order;
  bit trace;

  // Sparse byte memory
  logic [7:0] mem[logic [31:0]];

  // Read bursts waiting per ID, in order within an ID
  ceu_axi_burst_t reads[16][$];
  ceu_axi_burst_t writes[$];
  ceu_axi_burst_t responses[16][$];
  logic [31:0] reservation_addr[16];
  int reservation_bytes[16];
  bit reservation_valid[16];
  longint unsigned now;
  int reads_done;
  int writes_done;
  // Counts resets, so a burst cut by a reset sends no further beat
  int unsigned epoch;

  function new(virtual ceu_axi_if vif, string name, int bytes_per_beat);
    this.vif = vif;
    this.name = name;
    this.bytes_per_beat = bytes_per_beat;
    min_latency = 1;
    max_latency = 20;
    ar_stall_percent = 20;
    r_gap_percent = 20;
    aw_stall_percent = 20;
    w_stall_percent = 20;
    b_gap_percent = 20;
    excl_mode = CEU_EXCL_NORMAL;
    foreach (reservation_valid[i]) reservation_valid[i] = 0;
  endfunction

  function void idle();
    vif.arready <= 0;
    vif.rvalid <= 0;
    vif.rid <= 0;
    vif.rdata <= '0;
    vif.rresp <= 0;
    vif.rlast <= 0;
    vif.awready <= 0;
    vif.wready <= 0;
    vif.bvalid <= 0;
    vif.bid <= 0;
    vif.bresp <= 0;
  endfunction

  // Whether rst_n is low at this edge (never without a reset signal)
  function bit in_reset();
    return ctl_vif != null && ctl_vif.rst_n !== 1'b1;
  endfunction

  // Drop every transaction in flight
  function void drop();
    epoch++;
    foreach (reads[i]) reads[i] = {};
    foreach (responses[i]) responses[i] = {};
    writes = {};
    foreach (reservation_valid[i]) reservation_valid[i] = 0;
  endfunction

  function void reset();
    drop();
    idle();
  endfunction

  function logic [7:0] read_byte(logic [31:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function void write_word128(logic [31:0] addr, logic [127:0] data);
    for (int i = 0; i < 16; i++) mem[addr+i] = data[8*i+:8];
  endfunction

  function logic [127:0] read_word128(logic [31:0] addr);
    logic [127:0] data;
    for (int i = 0; i < 16; i++) data[8*i+:8] = read_byte(addr + i);
    return data;
  endfunction

  function bit in_ranges(ceu_axi_range_t ranges[$], logic [31:0] lo, logic [31:0] hi);
    foreach (ranges[i]) if (lo <= ranges[i].hi && hi >= ranges[i].lo) return 1;
    return 0;
  endfunction

  function longint unsigned latency();
    return ceu_rand::timing_range(min_latency, max_latency);
  endfunction

  function logic [31:0] beat_addr(ceu_axi_burst_t burst, int beat);
    return (burst.addr & ~((1 << burst.size) - 1)) + beat * (1 << burst.size);
  endfunction

  function void break_reservations(logic [31:0] lo, logic [31:0] hi, int except_id);
    foreach (reservation_valid[i])
    if (reservation_valid[i] && i != except_id && lo < reservation_addr[i] + reservation_bytes[i] &&
        hi >= reservation_addr[i])
      reservation_valid[i] = 0;
  endfunction

  // Address and data channels
  task run_read();
    ceu_axi_burst_t burst;
    int ids[$];
    int pick;
    forever begin
      vif.arready <= !in_reset() && !ceu_rand::timing_percent(ar_stall_percent);
      @(posedge vif.clk);
      now++;

      // Drop everything at every edge at which rst_n is low, as a fabric reset with the block
      if (in_reset()) begin
        drop();
        continue;
      end
      if (vif.arvalid && vif.arready) begin
        burst.id = vif.arid;
        burst.addr = vif.araddr;
        burst.len = vif.arlen + 1;
        burst.size = vif.arsize;
        burst.lock = vif.arlock;
        burst.user = vif.aruser;
        burst.ready_at = now + latency();
        burst.resp = `CEU_RESP_OKAY;
        if (in_ranges(read_errors, burst.addr, burst.addr + burst.len * (1 << burst.size) - 1))
          burst.resp = read_errors_decerr ? `CEU_RESP_DECERR : `CEU_RESP_SLVERR;
        else if (burst.lock && excl_mode != CEU_EXCL_NONE) begin
          burst.resp = `CEU_RESP_EXOKAY;
          reservation_valid[burst.id] = 1;
          reservation_addr[burst.id] = burst.addr;
          reservation_bytes[burst.id] = burst.len * (1 << burst.size);
        end
        if ((1 << burst.size) > bytes_per_beat)
          ceu_obs::error($sformatf("%s: arsize %0d wider than the bus", name, burst.size));
        reads[burst.id].push_back(burst);
        if (trace)
          $display(
              "[%0d] %s AR id %0d addr %h len %0d size %0d user %0d ready at %0d",
              ceu_obs::cycle,
              name,
              burst.id,
              burst.addr,
              burst.len,
              burst.size,
              burst.user,
              burst.ready_at
          );
      end
    end
  endtask

  task run_rdata();
    ceu_axi_burst_t burst;
    int ready_ids[$];
    logic [255:0] data;
    logic [31:0] addr;
    int unsigned started;
    forever begin
      // Pick a ready ID at random, so bursts complete out of order across IDs
      ready_ids = {};
      foreach (reads[i])
      if (reads[i].size() > 0 && reads[i][0].ready_at <= now) ready_ids.push_back(i);
      if (ready_ids.size() == 0 || in_reset()) begin
        @(posedge vif.clk);
        continue;
      end
      burst =
          reads[ready_ids[in_order?0 : ceu_rand::timing_range(0, ready_ids.size()-1)]].pop_front();
      started = epoch;
      for (int beat = 0; beat < burst.len && started == epoch; beat++) begin
        while (ceu_rand::timing_percent(
            r_gap_percent
        )) begin
          vif.rvalid <= 0;
          @(posedge vif.clk);
        end
        if (in_reset()) break;
        addr = beat_addr(burst, beat);
        data = '0;
        for (int i = 0; i < bytes_per_beat; i++)
        data[8*i+:8] = read_byte((addr & ~(bytes_per_beat - 1)) + i);
        vif.rvalid <= 1;
        vif.rid <= burst.id;
        vif.rdata <= data;
        vif.rresp <= burst.resp;
        vif.rlast <= (beat == burst.len - 1);
        do @(posedge vif.clk); while (!vif.rready && started == epoch && !in_reset());
        if (in_reset()) started = epoch + 1;
        if (trace)
          $display(
              "[%0d] %s R id %0d beat %0d addr %h resp %0d",
              ceu_obs::cycle,
              name,
              burst.id,
              beat,
              addr,
              burst.resp
          );
        vif.rvalid <= 0;
        vif.rlast  <= 0;
      end
      reads_done++;
    end
  endtask

  task run_write();
    ceu_axi_burst_t burst;
    ceu_axi_burst_t pending[$];
    logic [31:0] addr;
    logic [31:0] line;
    bit error_hit;
    bit perform;
    forever begin
      vif.awready <= (!ceu_rand::timing_percent(aw_stall_percent));
      vif.wready  <= (!ceu_rand::timing_percent(w_stall_percent));
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        burst.id   = vif.awid;
        burst.addr = vif.awaddr;
        burst.len  = vif.awlen + 1;
        burst.size = vif.awsize;
        burst.lock = vif.awlock;
        burst.user = vif.awuser;
        burst.beat = 0;
        burst.resp = `CEU_RESP_OKAY;
        pending.push_back(burst);
      end
      if (vif.wvalid && vif.wready) begin
        if (pending.size() == 0) begin
          ceu_obs::error($sformatf("%s: write data before its address", name));
        end else begin
          burst = pending[0];
          addr = beat_addr(burst, burst.beat);
          line = addr & ~(bytes_per_beat - 1);
          error_hit =
              in_ranges(write_errors, burst.addr, burst.addr + burst.len * (1 << burst.size) - 1);
          perform = !error_hit;

          // Exclusive write: performed only when this ID still holds its reservation
          if (burst.lock) begin
            case (excl_mode)
              CEU_EXCL_NORMAL:
              perform = perform && reservation_valid[burst.id] &&
                  reservation_addr[burst.id] == burst.addr;
              CEU_EXCL_FAIL: perform = 0;
              default: ;
            endcase
          end
          if (perform) begin
            for (int i = 0; i < bytes_per_beat; i++)
            if (vif.wstrb[i]) mem[line+i] = vif.wdata[8*i+:8];
            break_reservations(line, line + bytes_per_beat - 1, burst.lock ? burst.id : -1);
          end
          if (error_hit) pending[0].resp = `CEU_RESP_SLVERR;
          else if (burst.lock && excl_mode == CEU_EXCL_NORMAL && perform)
            pending[0].resp = `CEU_RESP_EXOKAY;
          pending[0].beat++;
          if (vif.wlast != (pending[0].beat == burst.len))
            ceu_obs::error($sformatf("%s: WLAST on the wrong beat", name));
          if (pending[0].beat == burst.len) begin
            burst = pending.pop_front();
            if (burst.lock) reservation_valid[burst.id] = 0;
            burst.ready_at = now + latency();
            responses[burst.id].push_back(burst);
          end
        end
      end
    end
  endtask

  task run_bresp();
    ceu_axi_burst_t burst;
    int ready_ids[$];
    int unsigned started;
    forever begin
      ready_ids = {};
      foreach (responses[i])
      if (responses[i].size() > 0 && responses[i][0].ready_at <= now) ready_ids.push_back(i);
      if (ready_ids.size() == 0 || ceu_rand::timing_percent(b_gap_percent)) begin
        vif.bvalid <= 0;
        @(posedge vif.clk);
        continue;
      end
      burst = responses[ready_ids[ceu_rand::timing_range(0, ready_ids.size()-1)]].pop_front();
      vif.bvalid <= 1;
      vif.bid <= burst.id;
      vif.bresp <= burst.resp;
      started = epoch;
      do @(posedge vif.clk); while (!vif.bready && started == epoch);
      vif.bvalid <= 0;
      writes_done++;
    end
  endtask

  task run(bit with_writes);
    idle();
    fork
      run_read();
      run_rdata();
    join_none
    if (with_writes) begin
      fork
        run_write();
        run_bresp();
      join_none
    end
  endtask
endclass

