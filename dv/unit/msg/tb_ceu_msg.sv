// Message unit testbench

`include "ceu_defs.vh"

module tb;

  localparam int Warps = `CEU_WARPS;
  localparam int Ctxs = `CEU_CONTEXTS;
  localparam int Channels = `CEU_CHANNELS;
  localparam int VecW = `CEU_VEC_W;
  localparam int BeatW = `CEU_MSG_DATA_W;
  localparam int IssW = `CEU_ISS_W;
  localparam int RetW = `CEU_RET_W;
  localparam int FrepW = `CEU_FREP_W;
  localparam int Entries = `CEU_SB_ENTRIES;
  localparam int Cycles = 40000;
  localparam int ReportEvery = 10000;
  localparam int DrainCycles = 4000;

  // Response kinds drawn by the sampler model
  typedef enum int {
    RspGood,
    RspErr,
    RspShort,
    RspLong,
    RspUnknown
  } rsp_kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic in_valid;
  logic in_ready;
  logic [IssW-1:0] in_bus;
  logic [`CEU_LSRC_N*VecW-1:0] in_src;
  logic [Ctxs*2-1:0] ctx_state;
  logic free_valid;
  logic [3:0] free_slot;
  logic src_done_valid;
  logic [3:0] src_done_slot;
  logic rf_wr_valid;
  logic rf_wr_ready;
  logic [1:0] rf_wr_bank;
  logic [`CEU_ROW_W-1:0] rf_wr_row;
  logic [VecW-1:0] rf_wr_data;
  logic [15:0] rf_wr_mask;
  logic rel_valid;
  logic [3:0] rel_slot;
  logic [2:0] rel_id;
  logic ret_valid;
  logic [RetW-1:0] ret_bus;
  logic fault_valid;
  logic [FrepW-1:0] fault_report;
  logic error_pulse;
  logic [Ctxs-1:0] ctx_busy;
  logic req_tvalid, req_tready, req_tlast;
  logic [BeatW-1:0] req_tdata;
  logic rsp_tvalid, rsp_tready, rsp_tlast;
  logic [BeatW-1:0] rsp_tdata;
  logic rt_tvalid, rt_tready, rt_tlast;
  logic [BeatW-1:0] rt_tdata;

  ceu_msg u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_valid            (in_valid),
      .in_ready            (in_ready),
      .in_bus              (in_bus),
      .in_src              (in_src),
      .ctx_state           (ctx_state),
      .free_valid          (free_valid),
      .free_slot           (free_slot),
      .src_done_valid      (src_done_valid),
      .src_done_slot       (src_done_slot),
      .rf_wr_valid         (rf_wr_valid),
      .rf_wr_ready         (rf_wr_ready),
      .rf_wr_bank          (rf_wr_bank),
      .rf_wr_row           (rf_wr_row),
      .rf_wr_data          (rf_wr_data),
      .rf_wr_mask          (rf_wr_mask),
      .rel_valid           (rel_valid),
      .rel_slot            (rel_slot),
      .rel_id              (rel_id),
      .ret_valid           (ret_valid),
      .ret_bus             (ret_bus),
      .fault_valid         (fault_valid),
      .fault_report        (fault_report),
      .error_pulse         (error_pulse),
      .ctx_busy            (ctx_busy),
      .m_sampler_req_tvalid(req_tvalid),
      .m_sampler_req_tready(req_tready),
      .m_sampler_req_tdata (req_tdata),
      .m_sampler_req_tlast (req_tlast),
      .s_sampler_rsp_tvalid(rsp_tvalid),
      .s_sampler_rsp_tready(rsp_tready),
      .s_sampler_rsp_tdata (rsp_tdata),
      .s_sampler_rsp_tlast (rsp_tlast),
      .m_rt_tvalid         (rt_tvalid),
      .m_rt_tready         (rt_tready),
      .m_rt_tdata          (rt_tdata),
      .m_rt_tlast          (rt_tlast)
  );

  // One instruction given to the unit, as the testbench built it
  typedef struct {
    bit sample;
    int slot;
    int ctx;
    int seq;
    int sb_id;
    logic [31:0] pc;
    logic [7:0] dst;
    logic [15:0] exec;
    logic [31:0] imm;
    bit imm_en;
    logic [10:0] phys[4];
    logic [VecW-1:0] src[`CEU_LSRC_N];
    bit orphan;
    bit presented;
    bit accepted;
  } instr_t;

  // A request seen on the sampler stream, awaiting its response
  typedef struct {
    int tag;
    int key;
  } pending_t;

  // A response packet the sampler model sends
  typedef struct {
    rsp_kind_e kind;
    int tag;
    int key;
    logic [BeatW-1:0] beats[$];
  } rsp_t;

  instr_t book[int];
  int sample_order[$];
  int rt_order[$];
  pending_t pending[$];
  bit sb_busy[Warps][Entries];
  int seq_next[Warps];
  int key_next;

  // Expected register writes of the response being written
  typedef struct {
    int key;
    int index;
    logic [VecW-1:0] data;
  } write_t;
  write_t writes[$];

  int errors;
  int checks;
  int cycle;
  int stat_accepts;
  int stat_rets;
  int stat_writes;
  int stat_faults;
  int stat_errors;
  int stat_dropped;
  int stat_killed;
  int stat_orphans;
  int stat_cut_writes;
  bit cut_keys[int];
  int stat_rt;
  int stat_rt_stopped;
  bit directed_phase;
  int kind_count[5];
  int expect_error_pulses;
  int seen_error_pulses;
  bit draining_phase;
  int issue_odds;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("tb_ceu_msg: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic logic [VecW-1:0] masked(logic [VecW-1:0] value, logic [15:0] mask);
    for (int c = 0; c < Channels; c++) if (!mask[c]) value[32*c+:32] = '0;
    return value;
  endfunction

  function automatic bit ctx_on(int ctx);
    return ctx_state[2*ctx+:2] == `CEU_CTX_ENABLED;
  endfunction

  function automatic int find_key(int slot, int seq);
    foreach (book[k]) if (book[k].slot == slot && book[k].seq == seq && !book[k].orphan) return k;
    return -1;
  endfunction

  // Build a random instruction for a slot with a free scoreboard entry
  function automatic bit new_instr(output int key);
    int slot = $urandom_range(0, Warps - 1);
    instr_t ins;
    int id = -1;
    for (int e = 0; e < Entries; e++) if (!sb_busy[slot][e]) id = e;
    ins.sample = $urandom_range(0, 2) != 0;
    if (ins.sample && id < 0) return 0;
    ins.slot = slot;
    ins.ctx = slot % Ctxs;
    ins.seq = seq_next[slot];
    ins.sb_id = ins.sample ? id : 0;
    ins.pc = 32'($urandom) & ~32'hF;
    ins.dst = 8'($urandom_range(0, 252));
    ins.exec = $urandom_range(0, 3) == 0 ? 16'hFFFF : 16'($urandom_range(1, 16'hFFFF));
    ins.imm = $urandom;
    ins.imm_en = $urandom_range(0, 5) == 0;
    for (int k = 0; k < 4; k++) ins.phys[k] = 11'($urandom);
    for (int k = 0; k < `CEU_LSRC_N; k++)
      for (int c = 0; c < Channels; c++) ins.src[k][32*c+:32] = $urandom;
    ins.orphan = 0;
    ins.presented = 0;
    ins.accepted = 0;
    seq_next[slot] = (seq_next[slot] + 1) % 256;
    if (ins.sample) sb_busy[slot][id] = 1;
    key = key_next++;
    book[key] = ins;
    return 1;
  endfunction

  // Drive an instruction's issue word and source latches
  task automatic present(int key);
    instr_t ins = book[key];
    logic [127:0] instr = '0;
    in_bus = '0;
    instr[`CEU_I_OP] = ins.sample ? `CEU_OP_SAMPLE : `CEU_OP_RTWRITE;
    instr[`CEU_I_DST] = ins.dst;
    instr[`CEU_I_IMMEN] = ins.imm_en;
    instr[`CEU_I_IMM] = ins.imm;
    in_bus[`CEU_ISS_INSTR] = instr;
    in_bus[`CEU_ISS_PC] = ins.pc;
    in_bus[`CEU_ISS_SLOT] = 4'(ins.slot);
    in_bus[`CEU_ISS_CTX] = 2'(ins.ctx);
    in_bus[`CEU_ISS_EXEC] = ins.exec;
    in_bus[`CEU_ISS_SB_ID] = 3'(ins.sb_id);
    in_bus[`CEU_ISS_SEQ] = 8'(ins.seq);
    in_bus[`CEU_ISS_DST_PA] = ins.phys[0];
    in_bus[`CEU_ISS_DST_PB] = ins.phys[1];
    in_bus[`CEU_ISS_SRC2_PA] = ins.phys[2];
    in_bus[`CEU_ISS_SRC2_PB] = ins.phys[3];
    for (int k = 0; k < `CEU_LSRC_N; k++) in_src[k*VecW+:VecW] = ins.src[k];
  endtask

  // Expected request header of an instruction, with the tag filled in later
  function automatic logic [BeatW-1:0] header_of(instr_t ins, int tag);
    logic [BeatW-1:0] h = '0;
    h[7:0] = 8'(tag);
    h[9:8] = 2'(ins.ctx);
    h[13:10] = 4'(ins.slot);
    h[31:16] = ins.exec;
    h[63:32] = ins.imm;
    return h;
  endfunction

  // Collect request packets and check them against the format tables
  logic [BeatW-1:0] req_beats[$];
  logic [BeatW-1:0] rt_beats[$];

  task automatic check_sample_request();
    int key;
    int tag = int'(req_beats[0][7:0]);
    instr_t ins;
    logic [VecW-1:0] v;
    while (sample_order.size() > 0 && !book.exists(sample_order[0])) void'(sample_order.pop_front());
    if (sample_order.size() == 0) begin
      fail("sampler request with no SAMPLE waiting");
      return;
    end
    key = sample_order.pop_front();
    ins = book[key];
    check(req_beats.size() == 5, $sformatf("SAMPLE request of %0d beats", req_beats.size()));
    if (req_beats.size() != 5) return;
    check(tag < 32 && tag / 2 == ins.slot, $sformatf("tag %0d for slot %0d", tag, ins.slot));
    check(req_beats[0] == header_of(ins, tag), "SAMPLE request header");
    v = ins.imm_en ? {Channels{ins.imm}} : ins.src[`CEU_LSRC_SRC1_LO];
    check({req_beats[2], req_beats[1]} == masked(ins.src[`CEU_LSRC_SRC0_LO], ins.exec),
          "SAMPLE coordinate u");
    check({req_beats[4], req_beats[3]} == masked(v, ins.exec), "SAMPLE coordinate v");
    book[key].presented = 1;
    pending.push_back('{tag: tag, key: key});
  endtask

  task automatic check_rt_packet();
    int key;
    instr_t ins;
    if (rt_order.size() == 0) begin
      fail("render-target packet with no RTWRITE sent");
      return;
    end
    key = rt_order.pop_front();
    ins = book[key];
    book.delete(key);
    check(rt_beats.size() == 9, $sformatf("RTWRITE packet of %0d beats", rt_beats.size()));
    if (rt_beats.size() != 9) return;
    check(rt_beats[0] == header_of(ins, 0), "RTWRITE header");
    for (int k = 0; k < 4; k++)
      check({rt_beats[2*k+2], rt_beats[2*k+1]} == masked(ins.src[k], ins.exec),
            $sformatf("RTWRITE component %0d", k));
    stat_rt++;
  endtask

  // Response being sent and its judgement one cycle after its last beat
  rsp_t rsp_queue[$];
  rsp_t rsp_now;
  int rsp_beat;
  bit rsp_active;
  bit judge_pending;
  rsp_t judge_rsp;

  // Draw a response for a pending request, or one for a tag nobody holds
  task automatic draw_response();
    rsp_t r;
    int pick;
    int draw = $urandom_range(0, 99);
    int length;
    r.beats = {};
    if (draw < 4 || pending.size() == 0) begin
      if (pending.size() == 0 && $urandom_range(0, 9) != 0) return;
      r.kind = RspUnknown;
      r.tag = $urandom_range(32, 255);
      r.key = -1;
    end else begin
      pick = $urandom_range(0, pending.size() - 1);
      r.tag = pending[pick].tag;
      r.key = pending[pick].key;
      pending.delete(pick);
      r.kind = draw < 86 ? RspGood : draw < 91 ? RspErr : draw < 95 ? RspShort : RspLong;
    end
    length = 9;
    if (r.kind == RspShort) length = $urandom_range(1, 8);
    if (r.kind == RspLong) length = $urandom_range(10, 14);
    if (r.kind == RspErr) length = $urandom_range(1, 12);
    for (int b = 0; b < length; b++) begin
      logic [BeatW-1:0] beat;
      for (int w = 0; w < BeatW / 32; w++) beat[32*w+:32] = $urandom;
      if (b == 0) begin
        beat[7:0] = 8'(r.tag);
        beat[8] = r.kind == RspErr;
      end
      r.beats.push_back(beat);
    end
    kind_count[r.kind]++;
    rsp_queue.push_back(r);
  endtask

  // Outcome of a finished response, judged when the unit judges it and
  // checked at the registered outputs a cycle later
  typedef struct {
    rsp_t rsp;
    bit want_fault;
    bit want_error;
    bit want_kill;
    int key;
    instr_t ins;
  } verdict_t;

  verdict_t verdict;
  bit verdict_due;

  // Judge a finished response by the error table
  task automatic judge(rsp_t r);
    bit malformed = r.kind inside {RspErr, RspShort, RspLong};
    bit good = 0;
    verdict.rsp = r;
    verdict.want_fault = 0;
    verdict.want_error = 0;
    verdict.want_kill = 0;
    verdict.key = r.key;
    verdict_due = 1;
    if (r.kind == RspUnknown) begin
      verdict.want_error = 1;
    end else if (!book.exists(r.key)) begin
      fail("response for an instruction the testbench lost");
      verdict_due = 0;
      return;
    end else begin
      verdict.ins = book[r.key];
      if (verdict.ins.orphan) begin
        verdict.want_error = malformed;
        stat_orphans++;
        book.delete(r.key);
      end else if (!ctx_on(verdict.ins.ctx)) begin
        verdict.want_kill = 1;
        verdict.want_error = malformed;
      end else if (malformed) begin
        verdict.want_fault = 1;
      end else begin
        good = 1;
      end
    end
    if (good) begin
      for (int k = 0; k < 4; k++)
        writes.push_back('{key: r.key, index: k, data: {r.beats[2*k+2], r.beats[2*k+1]}});
    end
  endtask

  // Check the reports of the verdict of the cycle before
  task automatic check_verdict();
    rsp_t r = verdict.rsp;
    bit want_fault = verdict.want_fault;
    bit want_error = verdict.want_error;
    bit want_kill = verdict.want_kill;
    instr_t ins = verdict.ins;

    check(error_pulse == want_error, $sformatf("error pulse %b, expected %b (kind %s)",
                                               error_pulse, want_error, r.kind.name()));
    check(fault_valid == want_fault, $sformatf("fault %b, expected %b (kind %s)", fault_valid,
                                               want_fault, r.kind.name()));
    if (want_error) expect_error_pulses++;
    if (want_fault && fault_valid) begin
      logic [31:0] addr = fault_report[`CEU_FREP_ADDR];
      int cause = r.kind == RspErr ? 1 : r.kind == RspShort ? 2 : 3;
      check(fault_report[`CEU_FREP_CODE] == `CEU_FAULT_MSG, "fault code");
      check(fault_report[`CEU_FREP_CTX] == ins.ctx && fault_report[`CEU_FREP_SLOT] == ins.slot &&
            fault_report[`CEU_FREP_PC] == ins.pc, "fault context, slot and PC");
      check(addr[7:0] == r.tag && addr[9:8] == cause && addr[15:10] == 0 &&
            addr[31:16] == r.beats[0][31:16], $sformatf("fault address %h", addr));
      stat_faults++;
    end
    if (want_fault || want_kill) begin
      check(ret_valid && ret_bus[`CEU_RET_FAULT] && !ret_bus[`CEU_RET_PART] &&
            ret_bus[`CEU_RET_CODE] == (want_kill ? `CEU_FAULT_KILL : `CEU_FAULT_MSG),
            "faulting SAMPLE retirement");
      if (want_kill) stat_killed++;
      check_retire(verdict.key);
    end
  endtask

  // Check one retirement against the instruction it names
  task automatic check_retire(int key);
    int slot = int'(ret_bus[`CEU_RET_SLOT]);
    int seq = int'(ret_bus[`CEU_RET_SEQ]);
    instr_t ins;
    stat_rets++;
    if (key < 0 || !book.exists(key)) begin
      fail($sformatf("retirement of slot %0d seq %0d, which is not in flight", slot, seq));
      return;
    end
    check(book[key].slot == slot && book[key].seq == seq, "retired slot and sequence");
    ins = book[key];
    check(ret_bus[`CEU_RET_CTX] == ins.ctx && ret_bus[`CEU_RET_PC] == ins.pc &&
          ret_bus[`CEU_RET_EXEC] == ins.exec, "retirement identity");
    check(ret_bus[`CEU_RET_OP] == (ins.sample ? `CEU_OP_SAMPLE : `CEU_OP_RTWRITE), "retired opcode");
    if (ins.sample) begin
      bit final_ret = !ret_bus[`CEU_RET_PART];
      check(rel_valid == final_ret, "release with the final retirement only");
      if (rel_valid) begin
        check(rel_slot == ins.slot && rel_id == ins.sb_id, "released entry");
        sb_busy[ins.slot][ins.sb_id] = 0;
      end
      if (ret_bus[`CEU_RET_FAULT] && ret_bus[`CEU_RET_CODE] == `CEU_FAULT_KILL && !ins.presented) begin
        // The unit judged the drop on the state before the last edge
        check(!ctx_was_on(ins.ctx), "SAMPLE dropped while its context runs");
        stat_dropped++;
      end
      if (final_ret) book.delete(key);
    end
  endtask

  // Check one register write against the expected queue
  task automatic check_write();
    write_t w;
    instr_t ins;
    stat_writes++;
    if (writes.size() == 0) begin
      fail("register write with none expected");
      return;
    end
    w = writes.pop_front();
    ins = book[w.key];
    check({rf_wr_bank, rf_wr_row} == ins.phys[w.index], $sformatf("write %0d address", w.index));
    check(rf_wr_mask == ins.exec, "write mask");
    check(masked(rf_wr_data, ins.exec) == masked(w.data, ins.exec), "write data");
    written = w;
    written_ins = ins;
    written_due = 1;
  endtask

  // Check the retirement of the write of the cycle before
  // The write's own fields are kept, because a free of its slot in that
  // cycle may already have dropped the instruction from the book.
  task automatic check_written();
    write_t w = written;
    instr_t ins = written_ins;
    check(ret_valid && ret_bus[`CEU_RET_DST_WR] && ret_bus[`CEU_RET_DST] == ins.dst + w.index &&
          ret_bus[`CEU_RET_WMASK] == ins.exec && ret_bus[`CEU_RET_PART] == (w.index != 3) &&
          !ret_bus[`CEU_RET_FAULT], $sformatf("retirement of write %0d", w.index));
    check(masked(ret_bus[`CEU_RET_DATA], ins.exec) == masked(w.data, ins.exec), "retired data");
    if (book.exists(w.key)) begin
      check_retire(w.key);
    end else begin
      stat_rets++;
      check(!rel_valid, "release of a write whose slot was freed");
    end
  endtask

  // Monitor every port at the rising edge
  int pending_key;
  bit in_taken;
  logic rsp_tready_seen;
  write_t written;
  instr_t written_ins;
  bit written_due;
  int staged[$];
  logic [Ctxs*2-1:0] ctx_state_before;

  // Ready of the response stream as the unit showed it at the last edge
  always @(posedge clk) rsp_tready_seen <= rsp_tready;

  // The unit registers the reset, and its logic is in reset a cycle after rst_n
  logic unit_rst_n;
  always @(posedge clk) unit_rst_n <= rst_n;

  function automatic bit ctx_was_on(int ctx);
    return ctx_state_before[2*ctx+:2] == `CEU_CTX_ENABLED;
  endfunction

  always @(posedge clk) begin
    if (unit_rst_n !== 1'b1) begin
      if (unit_rst_n === 1'b0)
        check(!rsp_tready && !req_tvalid && !rt_tvalid, "a port is active in reset");
      staged = {};
      verdict_due = 0;
      written_due = 0;
    end else begin
      bit ret_seen;
      ret_seen = 0;

      // A context with a SAMPLE taken earlier is busy
      foreach (book[k])
        if (book[k].sample && book[k].accepted && !ctx_busy[book[k].ctx])
          fail($sformatf("context %0d not busy with a SAMPLE in flight", book[k].ctx));

      // Reports of the verdict, the write and the take of the cycle before
      if (verdict_due) begin
        check_verdict();
        verdict_due = 0;
        ret_seen = verdict.want_fault || verdict.want_kill;
      end else begin
        check(!error_pulse && !fault_valid, "error or fault with no response ending");
      end

      if (written_due) begin
        check_written();
        written_due = 0;
        ret_seen = 1;
      end

      if (src_done_valid) begin
        if (staged.size() == 0) begin
          fail("src_done with nothing taken");
        end else begin
          automatic int key = staged.pop_front();
          automatic instr_t ins = book[key];
          check(src_done_slot == ins.slot, "src_done names the staged instruction");
          if (ins.sample) begin
            sample_order.push_back(key);
          end else begin
            // Every RTWRITE taken is sent, also when its context has stopped
            check(ret_valid && !ret_bus[`CEU_RET_PART] && ret_bus[`CEU_RET_SEQ] == ins.seq &&
                  !ret_bus[`CEU_RET_FAULT] && ret_bus[`CEU_RET_CODE] == `CEU_FAULT_NONE,
                  "RTWRITE retires with its src_done");
            ret_seen = 1;
            stat_rets++;
            if (!ctx_was_on(ins.ctx)) stat_rt_stopped++;
            rt_order.push_back(key);
          end
        end
      end

      // A SAMPLE dropped before it was sent retires on its own
      if (ret_valid && !ret_seen)
        check_retire(find_key(int'(ret_bus[`CEU_RET_SLOT]), int'(ret_bus[`CEU_RET_SEQ])));

      if (judge_pending) begin
        judge(judge_rsp);
        judge_pending = 0;
      end

      if (in_valid && in_ready) begin
        in_taken = 1;
        book[pending_key].accepted = 1;
        stat_accepts++;
        staged.push_back(pending_key);
      end

      if (rf_wr_valid && rf_wr_ready) check_write();
      if (error_pulse) seen_error_pulses++;

      if (req_tvalid && req_tready) begin
        req_beats.push_back(req_tdata);
        if (req_tlast) begin
          check_sample_request();
          req_beats = {};
        end
      end
      if (rt_tvalid && rt_tready) begin
        rt_beats.push_back(rt_tdata);
        if (rt_tlast) begin
          check_rt_packet();
          rt_beats = {};
        end
      end
      if (rsp_tvalid && rsp_tready && rsp_tlast) begin
        judge_pending = 1;
        judge_rsp = rsp_now;
      end

      // Lose the freed slot's requests, and the writes not yet made
      if (free_valid) begin
        foreach (book[k]) if (book[k].slot == free_slot && book[k].sample) book[k].orphan = 1;
        for (int e = 0; e < Entries; e++) sb_busy[free_slot][e] = 0;
        for (int i = writes.size() - 1; i >= 0; i--) begin
          if (book.exists(writes[i].key) && book[writes[i].key].orphan) begin
            stat_cut_writes++;
            cut_keys[writes[i].key] = 1;
            writes.delete(i);
          end
        end
        foreach (cut_keys[k]) book.delete(k);
        cut_keys.delete();
      end
    end
    ctx_state_before = ctx_state;
  end

  // Drive the inputs between rising edges
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid = 1'b0;
    end else if (directed_phase) begin
      cycle++;
    end else begin
      cycle++;

      // Offer instructions, holding each until taken
      if (in_valid && !in_taken) begin
        in_valid = 1'b1;
      end else if (!draining_phase && $urandom_range(1, issue_odds) == 1 && new_instr(pending_key)) begin
        present(pending_key);
        in_valid = 1'b1;
      end else begin
        in_valid = 1'b0;
      end
      in_taken = 0;

      // Hold every stream off at random
      req_tready = $urandom_range(0, 3) != 0;
      rt_tready = $urandom_range(0, 2) != 0;
      rf_wr_ready = $urandom_range(0, 2) != 0;

      // Send responses beat by beat with gaps
      if (!rsp_active && rsp_queue.size() == 0 && $urandom_range(0, 5) == 0) draw_response();
      if (rsp_active && rsp_tvalid && rsp_tready_seen) begin
        rsp_beat++;
        if (rsp_beat == rsp_now.beats.size()) rsp_active = 0;
      end
      if (!rsp_active && rsp_queue.size() > 0) begin
        rsp_now = rsp_queue.pop_front();
        rsp_active = 1;
        rsp_beat = 0;
      end
      if (rsp_active && (rsp_tvalid && !rsp_tready_seen || $urandom_range(0, 3) != 0)) begin
        rsp_tvalid = 1'b1;
        rsp_tdata = rsp_now.beats[rsp_beat];
        rsp_tlast = rsp_beat == rsp_now.beats.size() - 1;
      end else begin
        rsp_tvalid = 1'b0;
      end

      // Stop and restart contexts
      free_valid = 1'b0;
      if (!draining_phase && $urandom_range(0, 799) == 0) begin
        automatic int c = $urandom_range(0, Ctxs - 1);
        if (ctx_on(c)) ctx_state[2*c+:2] = `CEU_CTX_DRAINING;
      end
      for (int c = 0; c < Ctxs; c++) begin
        automatic bit live = 0;
        foreach (book[k]) if (book[k].ctx == c && !book[k].orphan) live = 1;
        if (ctx_state[2*c+:2] == `CEU_CTX_DRAINING && !live && !ctx_busy[c])
          ctx_state[2*c+:2] = `CEU_CTX_HALTED;
        else if (ctx_state[2*c+:2] == `CEU_CTX_HALTED && $urandom_range(0, 49) == 0)
          ctx_state[2*c+:2] = `CEU_CTX_ENABLED;
      end

      // Free a slot now and then, dropping what it has in flight
      if (!draining_phase && $urandom_range(0, 1499) == 0) begin
        automatic int s = $urandom_range(0, Warps - 1);
        automatic bit unsent = 0;
        foreach (book[k]) if (book[k].slot == s && book[k].sample && !book[k].presented) unsent = 1;
        foreach (staged[i]) if (book[staged[i]].slot == s) unsent = 1;
        if (!(in_valid && book[pending_key].slot == s) && !unsent) begin
          free_valid = 1'b1;
          free_slot = 4'(s);
        end
      end
    end
  end

  // Reset the unit in mid-traffic, together with the sampler and render target
  task automatic apply_reset();
    @(negedge clk);
    $display("tb_ceu_msg: reset in mid-traffic at cycle %0d", cycle);
    rst_n = 1'b0;
    @(negedge clk);
    rsp_tvalid = 1'b0;
    rsp_active = 0;
    judge_pending = 0;
    book.delete();
    sample_order = {};
    rt_order = {};
    pending = {};
    writes = {};
    rsp_queue = {};
    req_beats = {};
    rt_beats = {};
    for (int w = 0; w < Warps; w++) for (int e = 0; e < Entries; e++) sb_busy[w][e] = 0;
    for (int c = 0; c < Ctxs; c++) ctx_state[2*c+:2] = `CEU_CTX_ENABLED;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Offer one RTWRITE of a given slot and wait until the unit stages it
  task automatic offer_rtwrite(int slot, output int key);
    instr_t ins;
    ins.sample = 0;
    ins.slot = slot;
    ins.ctx = slot % Ctxs;
    ins.seq = seq_next[slot];
    ins.sb_id = 0;
    ins.pc = 32'h0000_4000 + 32'(slot) * 16;
    ins.dst = 8'd8;
    ins.exec = 16'hA5C3;
    ins.imm = 32'h0000_0010;
    ins.imm_en = 0;
    for (int k = 0; k < 4; k++) ins.phys[k] = '0;
    for (int k = 0; k < `CEU_LSRC_N; k++)
      for (int c = 0; c < Channels; c++) ins.src[k][32*c+:32] = $urandom;
    ins.orphan = 0;
    ins.presented = 0;
    ins.accepted = 0;
    seq_next[slot] = (seq_next[slot] + 1) % 256;
    key = key_next++;
    book[key] = ins;
    pending_key = key;
    present(key);
    in_valid = 1'b1;
    do @(negedge clk); while (!in_taken);
    in_valid = 1'b0;
    in_taken = 0;
  endtask

  // Wait with the render-target stream held, then let the packet go
  task automatic hold_rt_packet(int ctx, int sent_before);
    bit busy_kept = 1;
    repeat (20) begin
      @(negedge clk);
      busy_kept &= ctx_busy[ctx];
    end
    check(busy_kept, $sformatf("context %0d not busy while its RTWRITE waits", ctx));
    check(rt_tvalid, "RTWRITE of a stopped context not presented");
    rt_tready = 1'b1;
    repeat (20) @(negedge clk);
    rt_tready = 1'b0;
    check(stat_rt == sent_before + 1, $sformatf("%0d render-target packets sent, %0d expected",
                                                stat_rt - sent_before, 1));
    check(!ctx_busy[ctx], $sformatf("context %0d busy after its RTWRITE was sent", ctx));
  endtask

  // RTWRITEs taken after their context stopped are sent whole
  task automatic directed_rtwrite_drain();
    int key;
    int sent;
    $display("tb_ceu_msg: RTWRITE whose context starts to drain while it is staged");
    directed_phase = 1;
    rt_tready = 1'b0;
    req_tready = 1'b0;
    rf_wr_ready = 1'b1;
    in_valid = 1'b0;
    repeat (4) @(negedge clk);

    // Stage an RTWRITE of context 1, then drain the context before it moves on
    sent = stat_rt;
    offer_rtwrite(5, key);
    ctx_state[2*1+:2] = `CEU_CTX_DRAINING;
    hold_rt_packet(1, sent);
    ctx_state[2*1+:2] = `CEU_CTX_HALTED;
    repeat (4) @(negedge clk);

    // An RTWRITE granted in the first cycle of a drain reaches the unit later
    $display("tb_ceu_msg: RTWRITE that reaches the unit while its context drains");
    ctx_state[2*2+:2] = `CEU_CTX_DRAINING;
    sent = stat_rt;
    offer_rtwrite(6, key);
    hold_rt_packet(2, sent);
    ctx_state[2*2+:2] = `CEU_CTX_HALTED;
    repeat (4) @(negedge clk);

    check(stat_rt_stopped == 2, $sformatf("%0d RTWRITEs taken after their context stopped, 2 expected",
                                          stat_rt_stopped));
    check(book.size() == 0, "RTWRITE left without its packet");
    for (int c = 0; c < Ctxs; c++) ctx_state[2*c+:2] = `CEU_CTX_ENABLED;
    directed_phase = 0;
  endtask

  string seed_name;
  int unsigned seed_value;

  initial begin
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "msg_default";
    seed_value = 32'h811C9DC5;
    foreach (seed_name[i]) seed_value = (seed_value ^ seed_name[i]) * 32'h0100_0193;
    void'($urandom(seed_value));
    $display("tb_ceu_msg: seed %s (%0d)", seed_name, seed_value);

    in_valid = 1'b0;
    in_bus = '0;
    in_src = '0;
    free_valid = 1'b0;
    free_slot = '0;
    rf_wr_ready = 1'b0;
    req_tready = 1'b0;
    rt_tready = 1'b0;
    rsp_tvalid = 1'b0;
    rsp_tdata = '0;
    rsp_tlast = 1'b0;
    rsp_active = 0;
    judge_pending = 0;
    draining_phase = 0;
    issue_odds = 3;
    directed_phase = $test$plusargs("rtwrite_drain");
    for (int c = 0; c < Ctxs; c++) ctx_state[2*c+:2] = `CEU_CTX_ENABLED;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The directed run ends after its cases
    if (directed_phase) begin
      repeat (3) @(negedge clk);
      directed_rtwrite_drain();
      $display("tb_ceu_msg: %0d passed, %0d failed", checks - errors, errors);
      if (errors != 0) $fatal(1, "message unit testbench failed");
      $display("tb_ceu_msg: PASS");
      $finish;
    end
    $display("tb_ceu_msg: out of reset, traffic for %0d cycles", Cycles);

    wait (cycle >= Cycles / 2);
    apply_reset();
    wait (cycle >= Cycles);
    $display("tb_ceu_msg: draining");
    draining_phase = 1;
    for (int c = 0; c < Ctxs; c++)
      if (ctx_state[2*c+:2] != `CEU_CTX_DRAINING) ctx_state[2*c+:2] = `CEU_CTX_ENABLED;
    wait (cycle >= Cycles + DrainCycles);

    // Answer a tag that nobody holds, now that every tag is free
    check(book.size() == 0 || pending.size() == 0, "drain left responses unsent");
    begin
      rsp_t r;
      r.kind = RspUnknown;
      r.tag = 3;
      r.key = -1;
      r.beats = {};
      for (int b = 0; b < 9; b++) r.beats.push_back(b == 0 ? BeatW'(3) : BeatW'($urandom));
      rsp_queue.push_back(r);
      kind_count[RspUnknown]++;
    end
    repeat (200) @(negedge clk);

    // Everything taken has retired or was dropped with its slot
    foreach (book[k])
      if (!book[k].orphan)
        fail($sformatf("slot %0d seq %0d never retired", book[k].slot, book[k].seq));
    check(writes.size() == 0, "expected writes never made");
    check(seen_error_pulses == expect_error_pulses,
          $sformatf("%0d error pulses, expected %0d", seen_error_pulses, expect_error_pulses));
    check(ctx_busy == '0, "a context stays busy after the drain");

    $display("tb_ceu_msg: %0d taken, %0d retire events, %0d writes, %0d render-target packets",
             stat_accepts, stat_rets, stat_writes, stat_rt);
    $display("tb_ceu_msg: responses good %0d, ERR %0d, short %0d, long %0d, unknown %0d",
             kind_count[RspGood], kind_count[RspErr], kind_count[RspShort], kind_count[RspLong],
             kind_count[RspUnknown]);
    $display("tb_ceu_msg: %0d faults, %0d dropped before sending, %0d killed, %0d orphaned",
             stat_faults, stat_dropped, stat_killed, stat_orphans);
    $display("tb_ceu_msg: %0d writes abandoned by a slot free", stat_cut_writes);
    $display("tb_ceu_msg: %0d RTWRITEs taken after their context stopped", stat_rt_stopped);
    check(stat_faults > 0 && stat_dropped > 0 && stat_killed > 0 && stat_orphans > 0 &&
          stat_rt > 0 && stat_rt_stopped > 0 && kind_count[RspUnknown] > 1,
          "the stimulus did not reach every outcome");
    $display("tb_ceu_msg: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "message unit testbench failed");
    $display("tb_ceu_msg: PASS");
    $finish;
  end

  initial begin
    repeat (2 * (Cycles + DrainCycles) + 1000) @(posedge clk);
    $fatal(1, "tb_ceu_msg: watchdog expired");
  end

  always @(posedge clk) if (rst_n && cycle % ReportEvery == 0 && cycle > 0)
    $display("tb_ceu_msg: cycle %0d, %0d taken, %0d writes, %0d errors", cycle, stat_accepts,
             stat_writes, errors);

endmodule
