// Load-store unit testbench classes

`include "ceu_defs.vh"

package ceu_lsu_tb_pkg;

  localparam int Channels = `CEU_CHANNELS;
  localparam int LineBytes = `CEU_LINE_BYTES;
  localparam int BeatBytes = `CEU_MEM_DATA_W / 8;

  // Initial memory word, a pattern of its address
  function automatic logic [31:0] pattern_word(logic [31:0] addr);
    logic [31:0] word_addr = {addr[31:2], 2'b00};
    return (word_addr * 32'h9E37_79B1) ^ 32'h5A5A_0F0F;
  endfunction

  function automatic logic [7:0] pattern_byte(logic [31:0] addr);
    logic [31:0] word = pattern_word(addr);
    return word[8*addr[1:0]+:8];
  endfunction

  // Master side of the data port, as sampled at a clock edge
  typedef struct {
    logic awvalid;
    logic [3:0] awid;
    logic [31:0] awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic awlock;
    logic [1:0] awuser;
    logic wvalid;
    logic [255:0] wdata;
    logic [31:0] wstrb;
    logic wlast;
    logic bready;
    logic arvalid;
    logic [3:0] arid;
    logic [31:0] araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic arlock;
    logic [1:0] aruser;
    logic rready;
  } axi_master_t;

  // One AXI read or write burst seen by the memory model
  class lsu_txn;
    int handle;
    bit write;
    bit excl;
    logic [3:0] id;
    logic [31:0] addr;
    int len;
    int size;
    logic [1:0] user;
    longint issue_cycle;
    bit issued;
    logic [255:0] wdata[$];
    logic [31:0] wstrb[$];
    logic [255:0] rdata[];
    bit line_done[];
    bit performed;
    bit held;
    bit respond_req;
    longint respond_earliest;
    bit back_to_back;
    int respond_last = -1;
    int beats_sent;
    bit responded;
    longint respond_cycle;
    bit [1:0] resp;
    int forced_resp;
    longint perform_at[];
    longint respond_at;
    string name;
    int op_key;

    function automatic logic [31:0] beat_addr(int beat);
      logic [31:0] aligned = addr & ~((32'd1 << size) - 1);
      return aligned + beat * (32'd1 << size);
    endfunction

    function automatic logic [31:0] first_line();
      return {addr[31:6], 6'd0};
    endfunction

    function automatic int lines();
      logic [31:0] last = beat_addr(len) + (32'd1 << size) - 1;
      return int'((last >> 6) - (addr >> 6)) + 1;
    endfunction

    // Index of the line that holds a byte address, or -1
    function automatic int line_index(logic [31:0] line_addr);
      logic [31:0] base = first_line();
      if (line_addr < base) return -1;
      if (((line_addr - base) >> 6) >= lines()) return -1;
      return int'((line_addr - base) >> 6);
    endfunction

    // Last beat that carries part of line index, or the last beat of the burst
    function automatic int line_last_beat(int index);
      int last = len;
      if (index < 0) return len;
      for (int beat = 0; beat <= len; beat++) if (int'((beat_addr(beat) - first_line()) >> 6) == index) last = beat;
      return last;
    endfunction

    function automatic bit overlaps(lsu_txn other);
      logic [31:0] lo_a = first_line();
      logic [31:0] hi_a = lo_a + 64 * lines();
      logic [31:0] lo_b = other.first_line();
      logic [31:0] hi_b = lo_b + 64 * other.lines();
      return lo_a < hi_b && lo_b < hi_a;
    endfunction
  endclass

  // AXI slave with byte memory, an exclusive monitor per line, and a forced
  // or free order of performing and answering each burst
  class lsu_mem;
    logic [7:0] mem[logic [31:0]];
    int monitor[logic [31:0]];
    bit exclusive_slave = 1;
    bit free_mode = 1;
    int ready_odds = 70;
    int perform_delay_max = 40;
    int respond_delay_max = 30;
    int beat_gap_odds = 15;
    int clear_odds = 0;
    int clears;
    longint cycle;
    int next_handle;

    lsu_txn all[$];
    lsu_txn fresh[$];
    lsu_txn wait_data[$];
    logic [255:0] early_wdata[$];
    logic [31:0] early_wstrb[$];
    bit [1:0] early_last[$];

    // Outputs toward the unit
    logic awready;
    logic wready;
    logic arready;
    logic bvalid;
    logic [3:0] bid;
    logic [1:0] bresp;
    logic rvalid;
    logic [3:0] rid;
    logic [255:0] rdata;
    logic [1:0] rresp;
    logic rlast;

    lsu_txn b_txn;
    lsu_txn r_txn;
    int r_beat;

    string log_lines[$];

    function new();
      reset();
    endfunction

    // Drop every transaction, keeping memory
    function automatic void reset();
      all.delete();
      fresh.delete();
      wait_data.delete();
      early_wdata.delete();
      early_wstrb.delete();
      early_last.delete();
      monitor.delete();
      b_txn = null;
      r_txn = null;
      r_beat = 0;
      awready = 0;
      wready = 0;
      arready = 0;
      bvalid = 0;
      bid = 0;
      bresp = 0;
      rvalid = 0;
      rid = 0;
      rdata = 0;
      rresp = 0;
      rlast = 0;
    endfunction

    function automatic logic [7:0] read_byte(logic [31:0] addr);
      if (mem.exists(addr)) return mem[addr];
      return pattern_byte(addr);
    endfunction

    function automatic logic [31:0] read_word(logic [31:0] addr);
      logic [31:0] word;
      for (int b = 0; b < 4; b++) word[8*b+:8] = read_byte(addr + b);
      return word;
    endfunction

    function automatic void write_word(logic [31:0] addr, logic [31:0] value);
      for (int b = 0; b < 4; b++) mem[addr+b] = value[8*b+:8];
    endfunction

    function automatic void clear_monitor(logic [31:0] line_addr);
      if (monitor.exists(line_addr)) monitor.delete(line_addr);
    endfunction

    // Drop answered bursts, which only named directed steps look up
    function automatic void forget_answered();
      lsu_txn keep[$];
      foreach (all[i]) if (!all[i].responded) keep.push_back(all[i]);
      all = keep;
    endfunction

    function automatic bit outstanding();
      foreach (all[i]) if (!all[i].responded) return 1;
      return (wait_data.size() != 0 || early_wdata.size() != 0);
    endfunction

    function automatic int outstanding_count();
      int count = 0;
      foreach (all[i]) if (!all[i].responded) count++;
      return count;
    endfunction

    // A burst not yet answered, with the same ID and direction, older than t
    function automatic bit older_open(lsu_txn t, bit need_performed_line, int line_addr_valid,
                                      logic [31:0] line_addr);
      foreach (all[i]) begin
        lsu_txn o = all[i];
        if (o == t) return 0;
        if (o.write != t.write || o.id != t.id) continue;
        if (need_performed_line) begin
          int index;
          if (!line_addr_valid) continue;
          index = o.line_index(line_addr);
          if (index >= 0 && !o.line_done[index]) return 1;
        end else if (!o.responded) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function automatic lsu_txn new_txn(bit write, logic [3:0] id, logic [31:0] addr, logic [7:0] len,
                                       logic [2:0] size, logic lock, logic [1:0] user);
      lsu_txn t = new();
      t.handle = next_handle++;
      t.write = write;
      t.excl = lock;
      t.id = id;
      t.addr = addr;
      t.len = int'(len);
      t.size = int'(size);
      t.user = user;
      t.issue_cycle = cycle;
      t.rdata = new[t.len + 1];
      t.line_done = new[t.lines()];
      t.perform_at = new[t.lines()];
      t.held = !free_mode;
      t.forced_resp = -1;
      t.op_key = -1;
      t.name = "";
      all.push_back(t);
      return t;
    endfunction

    function automatic void mark_issued(lsu_txn t);
      t.issued = 1;
      fresh.push_back(t);
      schedule(t);
    endfunction

    // Free-mode times for performing each line and for the response
    function automatic void schedule(lsu_txn t);
      longint latest = cycle;
      foreach (t.perform_at[i]) begin
        t.perform_at[i] = cycle + 1 + $urandom_range(perform_delay_max);
        if (t.perform_at[i] > latest) latest = t.perform_at[i];
      end
      t.respond_at = latest + $urandom_range(respond_delay_max);
    endfunction

    function automatic void release_txn(lsu_txn t);
      if (!t.held) return;
      t.held = 0;
      if (t.issued) schedule(t);
    endfunction

    // Perform one line of a burst at the slave
    function automatic void perform_line(lsu_txn t, int index);
      logic [31:0] line_addr = t.first_line() + 64 * index;
      if (t.line_done[index]) return;
      t.line_done[index] = 1;
      if (!t.write) begin
        for (int beat = 0; beat <= t.len; beat++) begin
          logic [31:0] chunk = t.beat_addr(beat) & ~32'd31;
          if ((chunk & ~32'd63) != line_addr) continue;
          for (int b = 0; b < BeatBytes; b++) begin
            t.rdata[beat][8*b+:8] = (t.forced_resp == `CEU_RESP_SLVERR) ? 8'hEE : read_byte(chunk + b);
          end
        end
        if (t.excl && exclusive_slave && t.forced_resp != `CEU_RESP_SLVERR) monitor[line_addr] = t.id;
        t.resp = (t.forced_resp == `CEU_RESP_SLVERR) ? `CEU_RESP_SLVERR :
            (t.excl && exclusive_slave) ? `CEU_RESP_EXOKAY : `CEU_RESP_OKAY;
      end else begin
        bit apply = 1;
        if (t.forced_resp == `CEU_RESP_SLVERR) begin
          apply = 0;
          t.resp = `CEU_RESP_SLVERR;
        end else if (t.excl && exclusive_slave) begin
          if (free_mode && !t.held && clear_odds > 0 && $urandom_range(99) < clear_odds) begin
            clear_monitor(line_addr);
            clears++;
          end
          apply = monitor.exists(line_addr) && monitor[line_addr] == int'(t.id);
          t.resp = apply ? `CEU_RESP_EXOKAY : `CEU_RESP_OKAY;
        end else begin
          t.resp = `CEU_RESP_OKAY;
        end
        if (apply) begin
          for (int beat = 0; beat <= t.len; beat++) begin
            logic [31:0] chunk = t.beat_addr(beat) & ~32'd31;
            if ((chunk & ~32'd63) != line_addr) continue;
            for (int b = 0; b < BeatBytes; b++) if (t.wstrb[beat][b]) mem[chunk+b] = t.wdata[beat][8*b+:8];
          end
          clear_monitor(line_addr);
        end
      end
      t.performed = 1;
      foreach (t.line_done[i]) if (!t.line_done[i]) t.performed = 0;
    endfunction

    function automatic void perform_all(lsu_txn t);
      foreach (t.line_done[i]) perform_line(t, i);
    endfunction

    // A held burst returns its beats up to last_beat and then pauses until
    // the next request, so that one line of a region burst can be answered
    // alone
    function automatic void request_response(lsu_txn t, longint earliest, bit back_to_back, int last_beat = -1);
      t.respond_req = 1;
      t.respond_earliest = earliest;
      t.back_to_back = back_to_back;
      t.respond_last = last_beat < 0 ? t.len : last_beat;
    endfunction

    function automatic bit may_continue(lsu_txn t);
      if (!t.held) return 1;
      return r_beat <= t.respond_last && cycle >= t.respond_earliest;
    endfunction

    function automatic bit may_respond(lsu_txn t);
      if (!t.issued || t.responded) return 0;
      if (t.held) begin
        if (!t.respond_req || cycle < t.respond_earliest) return 0;
      end else if (cycle < t.respond_at || !t.performed) begin
        return 0;
      end
      return !older_open(t, 0, 0, 0);
    endfunction

    // Take the transfers made at one clock edge, then choose the outputs
    function automatic void tick(axi_master_t m);
      cycle++;

      // Address and data transfers
      if (m.awvalid && awready) begin
        lsu_txn t = new_txn(1, m.awid, m.awaddr, m.awlen, m.awsize, m.awlock, m.awuser);
        wait_data.push_back(t);
        while (early_wdata.size() != 0 && t.wdata.size() <= t.len) begin
          t.wdata.push_back(early_wdata.pop_front());
          t.wstrb.push_back(early_wstrb.pop_front());
          void'(early_last.pop_front());
        end
        if (t.wdata.size() > t.len) begin
          void'(wait_data.pop_front());
          mark_issued(t);
        end
      end
      if (m.wvalid && wready) begin
        if (wait_data.size() != 0) begin
          lsu_txn t = wait_data[0];
          t.wdata.push_back(m.wdata);
          t.wstrb.push_back(m.wstrb);
          if (t.wdata.size() > t.len) begin
            void'(wait_data.pop_front());
            mark_issued(t);
          end
        end else begin
          early_wdata.push_back(m.wdata);
          early_wstrb.push_back(m.wstrb);
          early_last.push_back({1'b0, m.wlast});
        end
      end
      if (m.arvalid && arready) begin
        lsu_txn t = new_txn(0, m.arid, m.araddr, m.arlen, m.arsize, m.arlock, m.aruser);
        mark_issued(t);
      end

      // Response transfers
      if (bvalid && m.bready) begin
        b_txn.responded = 1;
        b_txn.respond_cycle = cycle;
        b_txn = null;
        bvalid = 0;
      end
      if (rvalid && m.rready) begin
        rvalid = 0;
        r_txn.beats_sent++;
        if (r_beat == r_txn.len) begin
          r_txn.responded = 1;
          r_txn.respond_cycle = cycle;
          r_txn = null;
        end else begin
          r_beat++;
        end
      end

      // Free-mode performing, oldest first per ID and line
      foreach (all[i]) begin
        lsu_txn t = all[i];
        if (t.held || !t.issued || t.performed) continue;
        foreach (t.line_done[l]) begin
          logic [31:0] line_addr = t.first_line() + 64 * l;
          if (t.line_done[l] || cycle < t.perform_at[l]) continue;
          if (older_open(t, 1, 1, line_addr)) continue;
          perform_line(t, l);
        end
      end

      // Write response
      if (!bvalid) begin
        foreach (all[i]) begin
          lsu_txn t = all[i];
          if (!t.write || !may_respond(t)) continue;
          perform_all(t);
          b_txn = t;
          bvalid = 1;
          bid = t.id;
          bresp = t.resp;
          break;
        end
      end

      // Read data, one burst at a time, with gaps between beats in free mode
      if (r_txn == null) begin
        lsu_txn pick[$];
        foreach (all[i]) if (!all[i].write && may_respond(all[i])) pick.push_back(all[i]);
        if (pick.size() != 0) begin
          r_txn = pick[free_mode ? $urandom_range(pick.size() - 1) : 0];
          perform_all(r_txn);
          r_beat = 0;
        end
      end
      if (r_txn != null && !rvalid && may_continue(r_txn)) begin
        bit gap = !r_txn.back_to_back && $urandom_range(99) < beat_gap_odds;
        if (!gap) begin
          rvalid = 1;
          rid = r_txn.id;
          rdata = r_txn.rdata[r_beat];
          rresp = r_txn.resp;
          rlast = (r_beat == r_txn.len);
        end
      end
      if (!rvalid) begin
        rid = $urandom();
        rdata = {8{$urandom()}};
        rresp = $urandom();
        rlast = $urandom();
      end

      // Address and data ready, at random
      awready = $urandom_range(99) < ready_odds;
      wready = $urandom_range(99) < ready_odds;
      arready = $urandom_range(99) < ready_odds;
    endfunction
  endclass

  // One memory instruction as the testbench presents and checks it
  class lsu_op;
    int slot;
    int ctx;
    int seq;
    int sb_id;
    logic [31:0] pc;
    logic [7:0] opcode;
    logic [2:0] size;
    bit space;
    logic [3:0] func;
    logic [7:0] dst;
    logic [31:0] imm;
    logic [15:0] exec;
    logic [31:0] src0[Channels];
    logic [31:0] src1[Channels];
    logic [31:0] src1_hi[Channels];
    logic [31:0] src2[Channels];
    logic [10:0] dst_pa;
    logic [10:0] dst_pb;

    // Expected register values, and the channels whose value is known
    logic [31:0] want_lo[Channels];
    logic [31:0] want_hi[Channels];
    logic [15:0] want_known;
    bit want_dropped;
    bit allow_dropped;

    // Observed progress
    bit presented;
    bit accepted;
    longint accept_cycle;
    bit src_done;
    bit retired;
    longint retire_cycle;
    bit faulted;
    logic [7:0] code;
    logic [15:0] reported;
    logic [15:0] written_lo;
    logic [15:0] written_hi;
    bit released;
    bit counted;

    // Atomic add on the word that every slot counts on
    bit counter;
    logic [31:0] counter_values[Channels];

    // Directed-case identity
    int warp;
    int index;
    int line;
    bit full;
    bit fill_bound;
    bit write_bound;
    int exreads;
    int exwrites;

    function automatic int key();
      return slot * 256 + seq;
    endfunction

    function automatic bit writes_register();
      return opcode != `CEU_OP_ST;
    endfunction

    function automatic bit pair();
      return opcode == `CEU_OP_LD && size == `CEU_SIZE_B64;
    endfunction

    function automatic int bytes();
      case (size)
        `CEU_SIZE_U8, `CEU_SIZE_S8: return 1;
        `CEU_SIZE_U16, `CEU_SIZE_S16: return 2;
        `CEU_SIZE_B64: return 8;
        default: return 4;
      endcase
    endfunction

    function automatic logic [31:0] addr(int c);
      return src0[c] + imm;
    endfunction

    function automatic string name();
      if (warp >= 0) return $sformatf("%0d.%0d", warp, index);
      return $sformatf("slot %0d seq %0d", slot, seq);
    endfunction
  endclass

endpackage
