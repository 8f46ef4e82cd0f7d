// Data-side AXI4 memory model

typedef enum int {
  CEU_MEM_SLVERR,
  CEU_MEM_DECERR,
  CEU_MEM_NO_EXCL,
  CEU_MEM_EXCL_FAIL
} ceu_mem_fault_e;

// Phases an error region answers with an error
`define CEU_MEM_PH_READ 1
`define CEU_MEM_PH_WRITE 2
`define CEU_MEM_PH_EXREAD 4
`define CEU_MEM_PH_EXWRITE 8
`define CEU_MEM_PH_ALL 15

typedef struct {
  logic [31:0] lo;
  logic [31:0] hi;
  ceu_mem_fault_e kind;
  int phases;
  // Failing monitor: exclusive writes that fail before one may succeed, -1 for every one
  int fails;
} ceu_mem_region_t;

class ceu_mem_txn;
  bit write;
  int serial;
  logic [3:0] id;
  logic [31:0] addr;
  int len;
  int size;
  logic [1:0] burst;
  bit lock;
  logic [1:0] user;
  longint unsigned accepted_at;
  longint unsigned perform_at;
  longint unsigned performed_at;
  longint unsigned respond_at;
  // Cycle of the last R beat or of the B handshake
  longint unsigned finished_at;
  bit performed;
  bit landed;
  // Exclusive write whose address, size or length differs from its ID's exclusive read
  bit unmatched;
  logic [255:0] data[$];
  logic [31:0] strb[$];
  logic [1:0] resp;
endclass

class ceu_mem_slave;
  virtual ceu_axi_if vif;
  // Block reset, which the fabric follows
  virtual ceu_ctl_if ctl_vif;
  string name;

  // Timing: latency from acceptance to the access at the slave, then to the response
  int read_latency_min;
  int read_latency_max;
  int write_latency_min;
  int write_latency_max;
  int response_delay_max;
  int ar_stall_percent;
  int aw_stall_percent;
  int w_stall_percent;
  int r_gap_percent;
  int b_gap_percent;
  // Fixed read latency in cycles from AR to the first R beat, 0 for random timing
  int fixed_latency;
  // Hold every read response, so that a test can act while fills are in flight
  bit hold_reads;
  // Hold the read burst at tail_addr after its first tail_beats beats, and note when its
  // last beat is taken
  bit tail_hold;
  logic [31:0] tail_addr;
  int tail_beats;
  int tail_taken;
  longint unsigned tail_last_at;
  bit trace;

  ceu_mem_region_t regions[$];

  // Sparse byte store
  logic [7:0] mem[logic [31:0]];

  // Exclusive monitor per 64-byte line: IDs holding a reservation
  bit monitor[logic [31:0]][int];
  // Last exclusive read accepted on each ID, which its exclusive write must repeat
  ceu_mem_txn exclusive_read[int];
  int exclusive_mismatches;
  // Report each mismatch as an error; only the slave's own self-test counts them instead
  bit mismatch_errors = 1;

  ceu_mem_txn reads[16][$];
  ceu_mem_txn writes[16][$];
  ceu_mem_txn aw_open[$];
  ceu_mem_txn to_perform[$];
  logic [255:0] w_data[$];
  logic [31:0] w_strb[$];
  bit w_last[$];
  ceu_mem_txn log[$];
  longint unsigned now;
  int serial;
  int generation;
  bit running;

  // Statistics
  longint unsigned r_beats;
  longint unsigned r_beat_cycles[$];
  longint unsigned w_beat_cycles[$];
  int reads_done;
  int writes_done;
  int reordered;
  int read_write_swaps;
  int exclusive_reads;
  int exclusive_writes;
  int exclusive_ok;
  int error_responses;
  int max_outstanding;

  function new(virtual ceu_axi_if vif, string name);
    this.vif = vif;
    this.name = name;
    read_latency_min = 4;
    read_latency_max = 60;
    write_latency_min = 2;
    write_latency_max = 60;
    response_delay_max = 8;
    ar_stall_percent = 20;
    aw_stall_percent = 20;
    w_stall_percent = 20;
    r_gap_percent = 20;
    b_gap_percent = 20;
    fixed_latency = 0;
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

  // Reset drops every transaction in flight, and a burst on R or B is abandoned
  function void reset();
    drop();
    idle();
  endfunction

  function void drop();
    foreach (reads[i]) reads[i] = {};
    foreach (writes[i]) writes[i] = {};
    aw_open = {};
    to_perform = {};
    w_data = {};
    w_strb = {};
    w_last = {};
    monitor.delete();
    exclusive_read.delete();
    log = {};
    generation++;
  endfunction

  function logic [7:0] read_byte(logic [31:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function logic [31:0] read_word(logic [31:0] addr);
    logic [31:0] word;
    for (int i = 0; i < 4; i++) word[8*i+:8] = read_byte(addr + i);
    return word;
  endfunction

  function void write_word(logic [31:0] addr, logic [31:0] word);
    for (int i = 0; i < 4; i++) mem[addr+i] = word[8*i+:8];
  endfunction

  function longint unsigned latency(bit write);
    if (write) return ceu_rand::timing_range(write_latency_min, write_latency_max);
    if (fixed_latency > 0) return fixed_latency;
    return ceu_rand::timing_range(read_latency_min, read_latency_max);
  endfunction

  function int region_of(logic [31:0] lo, logic [31:0] hi);
    foreach (regions[i]) if (lo <= regions[i].hi && hi >= regions[i].lo) return i;
    return -1;
  endfunction

  function int txn_bytes(ceu_mem_txn t);
    return t.len * (1 << t.size);
  endfunction

  function logic [31:0] beat_addr(ceu_mem_txn t, int beat);
    return (t.addr & ~((1 << t.size) - 1)) + beat * (1 << t.size);
  endfunction

  function int outstanding();
    int count = aw_open.size();
    foreach (reads[i]) count += reads[i].size();
    foreach (writes[i]) count += writes[i].size();
    return count;
  endfunction

  // Reads of one context accepted and not yet answered
  function int reads_outstanding(int user);
    int count = 0;
    foreach (reads[i, j]) if (reads[i][j].user == user) count++;
    return count;
  endfunction

  // Transactions of one context accepted and not yet answered, writes included
  function int outstanding_of(int user);
    int count = reads_outstanding(user);
    foreach (aw_open[i]) if (aw_open[i].user == user) count++;
    foreach (writes[i, j]) if (writes[i][j].user == user) count++;
    return count;
  endfunction

  // Exclusive reads or writes of one context accepted and not yet answered
  function int exclusive_outstanding(int user, bit write);
    int count = 0;
    if (write) begin
      foreach (aw_open[i]) if (aw_open[i].user == user && aw_open[i].lock) count++;
      foreach (writes[i, j]) if (writes[i][j].user == user && writes[i][j].lock) count++;
    end else begin
      foreach (reads[i, j]) if (reads[i][j].user == user && reads[i][j].lock) count++;
    end
    return count;
  endfunction

  // ------------------------------------------------------------------
  // Access at the slave
  // ------------------------------------------------------------------
  function void perform(ceu_mem_txn t);
    int region = region_of(t.addr, t.addr + txn_bytes(t) - 1);
    int phase = t.write ? (t.lock ? `CEU_MEM_PH_EXWRITE : `CEU_MEM_PH_WRITE) :
        (t.lock ? `CEU_MEM_PH_EXREAD : `CEU_MEM_PH_READ);
    ceu_mem_fault_e kind = (region >= 0) ? regions[region].kind : CEU_MEM_SLVERR;
    bit error = region >= 0 && kind inside {CEU_MEM_SLVERR, CEU_MEM_DECERR} &&
        (regions[region].phases & phase) != 0;
    bit no_excl = region >= 0 && kind == CEU_MEM_NO_EXCL;
    bit apply;
    logic [31:0] first_line = t.addr & ~32'h3F;
    logic [31:0] last_line = (t.addr + txn_bytes(t) - 1) & ~32'h3F;

    t.performed = 1;
    t.performed_at = now;
    t.resp = `CEU_RESP_OKAY;
    if (error) begin
      t.resp = (kind == CEU_MEM_DECERR) ? `CEU_RESP_DECERR : `CEU_RESP_SLVERR;
      error_responses++;
    end

    if (!t.write) begin
      if (t.lock) exclusive_reads++;
      for (int beat = 0; beat < t.len; beat++) begin
        logic [31:0] at = beat_addr(t, beat) & ~32'h1F;
        logic [255:0] data;
        for (int i = 0; i < 32; i++) data[8*i+:8] = error ? 8'h00 : read_byte(at + i);
        t.data.push_back(data);
      end
      if (t.lock && !error && !no_excl) begin
        for (logic [31:0] line = first_line; line <= last_line; line += 64)
          monitor[line][t.id] = 1;
        t.resp = `CEU_RESP_EXOKAY;
      end
      return;
    end

    // Writes: an exclusive write lands only while its ID holds every line it covers
    apply = !error;
    if (t.lock && !error) begin
      exclusive_writes++;
      if (no_excl) apply = 1;
      else if (t.unmatched) apply = 0;
      else begin
        for (logic [31:0] line = first_line; line <= last_line; line += 64)
          if (!(monitor.exists(line) && monitor[line].exists(t.id))) apply = 0;
        // Another master's store to the line clears the monitor first
        if (kind == CEU_MEM_EXCL_FAIL && region >= 0 && regions[region].fails != 0) begin
          if (regions[region].fails > 0) regions[region].fails--;
          for (logic [31:0] line = first_line; line <= last_line; line += 64) monitor.delete(line);
          apply = 0;
        end
        if (apply) begin
          t.resp = `CEU_RESP_EXOKAY;
          exclusive_ok++;
        end
      end
    end
    if (apply) begin
      t.landed = 1;
      for (int beat = 0; beat < t.len; beat++) begin
        logic [31:0] at = beat_addr(t, beat) & ~32'h1F;
        for (int i = 0; i < 32; i++) if (t.strb[beat][i]) mem[at+i] = t.data[beat][8*i+:8];
      end
      for (logic [31:0] line = first_line; line <= last_line; line += 64) monitor.delete(line);
    end
  endfunction

  // Perform every transaction whose time has come, oldest deadline first, and count the
  // pairs that the slave took in another order than they arrived
  function void perform_due();
    ceu_mem_txn due[$];
    foreach (to_perform[i]) if (to_perform[i].perform_at <= now) due.push_back(to_perform[i]);
    if (due.size() == 0) return;
    due.shuffle();
    due.sort(x) with (x.perform_at);
    foreach (due[i]) begin
      foreach (to_perform[j])
      if (to_perform[j].serial < due[i].serial && to_perform[j].perform_at > now) begin
        if (to_perform[j].write != due[i].write) read_write_swaps++;
        else reordered++;
        break;
      end
      perform(due[i]);
      due[i].respond_at = now + ceu_rand::timing_range(0, response_delay_max);
      if (fixed_latency > 0 && !due[i].write) due[i].respond_at = now;
    end
    for (int j = to_perform.size() - 1; j >= 0; j--)
      if (to_perform[j].performed) to_perform.delete(j);
  endfunction

  // AMBA AXI4 A7.2.4: an exclusive write repeats the address, size and length of the preceding
  // exclusive read of its ID. The monitor fails one that does not, and the design must never
  // send one.
  function void check_exclusive(ceu_mem_txn t);
    ceu_mem_txn read;
    if (!t.lock) return;
    if (!t.write) begin
      exclusive_read[t.id] = t;
      return;
    end
    if (!exclusive_read.exists(t.id)) begin
      t.unmatched = 1;
      exclusive_mismatches++;
      if (mismatch_errors)
        ceu_obs::error($sformatf("%s: exclusive AW id %0d addr %h len %0d with no exclusive read on its ID",
                                 name, t.id, t.addr, t.len));
      return;
    end
    read = exclusive_read[t.id];
    if (read.addr != t.addr || read.size != t.size || read.len != t.len) begin
      t.unmatched = 1;
      exclusive_mismatches++;
      if (mismatch_errors) ceu_obs::error($sformatf(
                     "%s: exclusive AW id %0d addr %h size %0d len %0d, its exclusive read was addr %h size %0d len %0d",
                     name, t.id, t.addr, t.size, t.len, read.addr, read.size, read.len));
    end
  endfunction

  function void check_shape(ceu_mem_txn t);
    string what = t.write ? "AW" : "AR";
    if (t.size != 5 || t.burst != 2'b01)
      ceu_obs::error($sformatf("%s: %s id %0d addr %h size %0d burst %0d, expected 32-byte INCR",
                               name, what, t.id, t.addr, t.size, t.burst));
    // A line is two beats; a write whose strobes touch one half is that half alone
    if (!((t.len == 2 && t.addr[5:0] == 0) || (t.write && t.len == 1 && t.addr[4:0] == 0) ||
          (!t.write && !t.lock && t.len == 4 && t.addr[6:0] == 0)))
      ceu_obs::error($sformatf("%s: %s id %0d addr %h len %0d is not a line, a half-line write or a region read",
                               name, what, t.id, t.addr, t.len));
    if (t.lock != (t.id >= 12))
      ceu_obs::error($sformatf("%s: %s id %0d lock %0d, exclusive sequences use IDs 12 to 15",
                               name, what, t.id, t.lock));
  endfunction

  // ------------------------------------------------------------------
  // Channels
  // ------------------------------------------------------------------
  // Drop everything at every edge at which rst_n is low, so no beat is presented or changed
  // across the reset
  task run_clock();
    forever begin
      @(posedge vif.clk);
      now++;
      if (in_reset()) drop();
      else perform_due();
    end
  endtask

  task run_ar();
    ceu_mem_txn t;
    longint unsigned earliest;
    forever begin
      vif.arready <= !in_reset() &&
          ((fixed_latency > 0) || !ceu_rand::timing_percent(ar_stall_percent));
      @(posedge vif.clk);
      if (vif.arvalid && vif.arready && !in_reset()) begin
        t = new();
        t.write = 0;
        t.serial = serial++;
        t.id = vif.arid;
        t.addr = vif.araddr;
        t.len = vif.arlen + 1;
        t.size = vif.arsize;
        t.burst = vif.arburst;
        t.lock = vif.arlock;
        t.user = vif.aruser;
        t.accepted_at = now;
        // The slave keeps the order within an ID, not across IDs
        earliest = reads[t.id].size() ? reads[t.id][$].perform_at : 0;
        t.perform_at = now + latency(0);
        if (t.perform_at < earliest) t.perform_at = earliest;
        check_shape(t);
        check_exclusive(t);
        reads[t.id].push_back(t);
        to_perform.push_back(t);
        log.push_back(t);
        if (outstanding() > max_outstanding) max_outstanding = outstanding();
        if (trace)
          $display("[%0d] %s AR id %0d addr %h len %0d lock %0d user %0d", ceu_obs::cycle, name,
                   t.id, t.addr, t.len, t.lock, t.user);
      end
    end
  endtask

  task run_aw();
    ceu_mem_txn t;
    forever begin
      vif.awready <= !in_reset() && !ceu_rand::timing_percent(aw_stall_percent);
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready && !in_reset()) begin
        t = new();
        t.write = 1;
        t.serial = serial++;
        t.id = vif.awid;
        t.addr = vif.awaddr;
        t.len = vif.awlen + 1;
        t.size = vif.awsize;
        t.burst = vif.awburst;
        t.lock = vif.awlock;
        t.user = vif.awuser;
        t.accepted_at = now;
        check_shape(t);
        check_exclusive(t);
        aw_open.push_back(t);
        log.push_back(t);
        if (trace)
          $display("[%0d] %s AW id %0d addr %h len %0d lock %0d user %0d", ceu_obs::cycle, name,
                   t.id, t.addr, t.len, t.lock, t.user);
      end
      attach_data();
    end
  endtask

  // Write data may arrive before its address, so beats wait in their own queue
  task run_w();
    forever begin
      vif.wready <= !in_reset() && !ceu_rand::timing_percent(w_stall_percent);
      @(posedge vif.clk);
      if (vif.wvalid && vif.wready && !in_reset()) begin
        w_beat_cycles.push_back(now);
        w_data.push_back(vif.wdata);
        w_strb.push_back(vif.wstrb);
        w_last.push_back(vif.wlast);
      end
    end
  endtask

  function void attach_data();
    ceu_mem_txn t;
    longint unsigned earliest;
    while (aw_open.size() > 0 && w_data.size() > 0) begin
      t = aw_open[0];
      t.data.push_back(w_data.pop_front());
      t.strb.push_back(w_strb.pop_front());
      if (w_last.pop_front() != (t.data.size() == t.len))
        ceu_obs::error($sformatf("%s: WLAST wrong on beat %0d of the write to %h", name,
                                 t.data.size() - 1, t.addr));
      if (t.data.size() < t.len) continue;
      void'(aw_open.pop_front());
      earliest = writes[t.id].size() ? writes[t.id][$].perform_at : 0;
      t.perform_at = now + latency(1);
      if (t.perform_at < earliest) t.perform_at = earliest;
      writes[t.id].push_back(t);
      to_perform.push_back(t);
      if (outstanding() > max_outstanding) max_outstanding = outstanding();
    end
  endfunction

  task run_r();
    ceu_mem_txn t;
    int gen;
    int ready_ids[$];
    int pick;
    forever begin
      gen = generation;
      ready_ids = {};
      foreach (reads[i])
      if (reads[i].size() > 0 && reads[i][0].performed && reads[i][0].respond_at <= now)
        ready_ids.push_back(i);
      if (in_reset() || hold_reads || ready_ids.size() == 0 ||
          (fixed_latency == 0 && ceu_rand::timing_percent(r_gap_percent)))
      begin
        vif.rvalid <= 0;
        vif.rlast  <= 0;
        @(posedge vif.clk);
        continue;
      end

      // Any ready ID may go first; bursts are not interleaved
      pick = ready_ids[ceu_rand::timing_range(0, ready_ids.size()-1)];
      t = reads[pick][0];
      foreach (ready_ids[i])
      if (ready_ids[i] != pick && reads[ready_ids[i]][0].serial < t.serial) begin
        reordered++;
        break;
      end
      for (int beat = 0; beat < t.len && gen == generation; beat++) begin
        while (fixed_latency == 0 && beat > 0 && ceu_rand::timing_percent(r_gap_percent)) begin
          vif.rvalid <= 0;
          @(posedge vif.clk);
        end
        while (tail_hold && t.addr == tail_addr && beat >= tail_beats && gen == generation &&
               !in_reset()) begin
          vif.rvalid <= 0;
          @(posedge vif.clk);
        end
        if (gen != generation || in_reset()) break;
        vif.rvalid <= 1;
        vif.rid <= t.id;
        vif.rdata <= t.data[beat];
        vif.rresp <= t.resp;
        vif.rlast <= (beat == t.len - 1);
        do @(posedge vif.clk); while (!vif.rready && gen == generation && !in_reset());
        if (gen != generation || in_reset()) break;
        r_beats++;
        r_beat_cycles.push_back(now);
        if (tail_hold && t.addr == tail_addr) begin
          tail_taken = beat + 1;
          if (beat == t.len - 1) tail_last_at = ceu_obs::cycle;
        end
      end
      vif.rvalid <= 0;
      vif.rlast  <= 0;
      if (gen != generation || in_reset()) continue;
      void'(reads[pick].pop_front());
      t.finished_at = now;
      vif.rlast  <= 0;
      reads_done++;
      if (trace)
        $display("[%0d] %s R id %0d addr %h resp %0d", ceu_obs::cycle, name, t.id, t.addr, t.resp);
    end
  endtask

  task run_b();
    ceu_mem_txn t;
    int gen;
    int ready_ids[$];
    int pick;
    forever begin
      gen = generation;
      ready_ids = {};
      foreach (writes[i])
      if (writes[i].size() > 0 && writes[i][0].performed && writes[i][0].respond_at <= now)
        ready_ids.push_back(i);
      if (in_reset() || ready_ids.size() == 0 || ceu_rand::timing_percent(b_gap_percent)) begin
        vif.bvalid <= 0;
        @(posedge vif.clk);
        continue;
      end
      pick = ready_ids[ceu_rand::timing_range(0, ready_ids.size()-1)];
      t = writes[pick][0];
      vif.bvalid <= 1;
      vif.bid <= t.id;
      vif.bresp <= t.resp;
      do @(posedge vif.clk); while (!vif.bready && gen == generation && !in_reset());
      vif.bvalid <= 0;
      if (gen != generation || in_reset()) continue;
      void'(writes[pick].pop_front());
      t.finished_at = now;
      writes_done++;
      if (trace)
        $display("[%0d] %s B id %0d addr %h resp %0d", ceu_obs::cycle, name, t.id, t.addr, t.resp);
    end
  endtask

  // The argument is kept for the callers of the fetch slave's interface
  task run(bit with_writes = 1);
    idle();
    if (running) return;
    running = 1;
    fork
      run_clock();
      run_ar();
      run_aw();
      run_w();
      run_r();
      run_b();
    join_none
  endtask

  // ------------------------------------------------------------------
  // Measurements
  // ------------------------------------------------------------------

  // Bytes per cycle on R between the beats at the given fractions of the run
  function real read_bandwidth(real from_fraction, real to_fraction);
    int first = int'(from_fraction * r_beat_cycles.size());
    int last = int'(to_fraction * r_beat_cycles.size()) - 1;
    if (last <= first || r_beat_cycles[last] <= r_beat_cycles[first]) return 0.0;
    return 32.0 * (last - first) / real'(r_beat_cycles[last] - r_beat_cycles[first]);
  endfunction

  // Bytes per cycle of the beats that fall in a window of cycles, between the beats at the given
  // fractions of them
  static function real window_rate(longint unsigned cycles[$], longint unsigned from_cycle,
                                   longint unsigned to_cycle, real from_fraction,
                                   real to_fraction, output int beats);
    longint unsigned within_window[$];
    int first;
    int last;
    foreach (cycles[i])
    if (cycles[i] >= from_cycle && cycles[i] <= to_cycle) within_window.push_back(cycles[i]);
    beats = within_window.size();
    first = int'(from_fraction * within_window.size());
    last  = int'(to_fraction * within_window.size()) - 1;
    if (last <= first || within_window[last] <= within_window[first]) return 0.0;
    return 32.0 * (last - first) / real'(within_window[last] - within_window[first]);
  endfunction

  // Transactions of the log that match a line, by kind
  function int count(logic [31:0] addr, bit write, bit lock);
    int n = 0;
    foreach (log[i])
    if (log[i].write == write && log[i].lock == lock &&
        (addr & ~32'h3F) >= (log[i].addr & ~32'h3F) &&
        (addr & ~32'h3F) < log[i].addr + txn_bytes(log[i]))
      n++;
    return n;
  endfunction

  function bit performed_read(logic [31:0] addr);
    foreach (log[i])
    if (!log[i].write && log[i].performed && (addr & ~32'h3F) >= log[i].addr &&
        (addr & ~32'h3F) < log[i].addr + txn_bytes(log[i]))
      return 1;
    return 0;
  endfunction

  function string summary();
    return $sformatf(
        "%s: %0d reads, %0d writes, %0d taken out of arrival order, %0d read/write swaps, %0d exclusive reads, %0d exclusive writes (%0d EXOKAY), %0d error responses, at most %0d outstanding",
        name, reads_done, writes_done, reordered, read_write_swaps, exclusive_reads,
        exclusive_writes, exclusive_ok, error_responses, max_outstanding);
  endfunction
endclass
