// Sampler model on the message streams

typedef class ceu_rt_mon;
typedef class ceu_scoreboard;
typedef class ceu_warp_record;

// Message stream formats
class ceu_msg_format;

  static function logic [31:0] channel(ceu_msg_beat_t beats[$], int first, int c);
    return beats[first+c/8][32*(c%8)+:32];
  endfunction

  // Header, then pairs of data beats, with every field of a disabled channel zero
  static function bit decode_header(ceu_msg_beat_t beats[$], int want_beats, output int tag,
                                    output int ctx, output int slot, output logic [15:0] mask,
                                    output logic [31:0] index, output string why);
    ceu_msg_beat_t header;
    why = "";
    if (beats.size() != want_beats) begin
      why = $sformatf("%0d beats, expected %0d", beats.size(), want_beats);
      return 0;
    end
    header = beats[0];
    tag = header[7:0];
    ctx = header[9:8];
    slot = header[13:10];
    mask = header[31:16];
    index = header[63:32];
    if (header[15:14] != 0 || header[255:64] != 0) begin
      why = $sformatf("reserved header bits set: %h", header);
      return 0;
    end
    for (int b = 1; b < want_beats; b += 2)
    for (int c = 0; c < `CEU_CHANNELS; c++)
    if (!mask[c] && channel(beats, b, c) != 0) begin
      why = $sformatf("beat %0d carries %h in disabled channel %0d", b + c / 8,
                      channel(beats, b, c), c);
      return 0;
    end
    return 1;
  endfunction

  static function bit decode_request(ceu_msg_beat_t beats[$], output ceu_sample_req_t request,
                                     output string why);
    if (!decode_header(beats, 5, request.id, request.ctx, request.slot, request.mask,
                       request.sampler, why))
      return 0;
    if (request.id / 2 != request.slot) begin
      why = $sformatf("tag %0d does not belong to slot %0d", request.id, request.slot);
      return 0;
    end
    for (int c = 0; c < `CEU_CHANNELS; c++) begin
      request.u[c] = channel(beats, 1, c);
      request.v[c] = channel(beats, 3, c);
    end
    return 1;
  endfunction

  // Nine beats; the fields of disabled channels carry noise, which the unit must ignore
  static function void encode_response(ceu_sample_req_t request, output ceu_msg_beat_t beats[$]);
    ceu_msg_beat_t header = '0;
    beats = {};
    header[7:0] = request.id;
    for (int b = 64; b < 256; b += 32) header[b+:32] = ceu_rand::timing_range(0, 32'hFFFF_FFFE);
    header[15:9] = 7'h55;
    beats.push_back(header);
    for (int k = 0; k < 4; k++)
    for (int h = 0; h < 2; h++) begin
      ceu_msg_beat_t beat;
      for (int i = 0; i < 8; i++) begin
        int c = 8 * h + i;
        beat[32*i+:32] = request.mask[c] ?
            ceu_msg_model::texel(request.sampler, request.u[c], request.v[c], k) :
            32'(ceu_rand::timing_range(0, 32'hFFFF_FFFE));
      end
      beats.push_back(beat);
    end
  endfunction

  static function bit decode_rt(ceu_msg_beat_t beats[$], output ceu_rt_packet_t packet,
                                output string why);
    int tag;
    if (!decode_header(beats, 9, tag, packet.ctx, packet.slot, packet.mask, packet.target, why))
      return 0;
    if (tag != 0) begin
      why = $sformatf("render-target header with tag %0d", tag);
      return 0;
    end
    for (int k = 0; k < 4; k++)
    for (int c = 0; c < `CEU_CHANNELS; c++) packet.data[k][c] = channel(beats, 2 * k + 1, c);
    return 1;
  endfunction
endclass


// A change made to the next response, for the error tests
typedef struct {
  bit err;
  logic [15:0] status;
  int beats;
} ceu_msg_mutation_t;

class ceu_sampler_model;
  virtual ceu_stream_if req_vif;
  virtual ceu_stream_if rsp_vif;
  virtual ceu_ctl_if ctl_vif;

  // Timing: request back-pressure, response latency and gaps between response beats
  int req_stall_percent;
  int rsp_gap_percent;
  int min_latency;
  int max_latency;

  // Requests waiting for their response, and the cycle each may be answered
  ceu_sample_req_t waiting[$];
  longint unsigned due[$];
  ceu_msg_beat_t partial[$];
  longint unsigned requests;
  longint unsigned responses;
  int most_waiting;
  bit running;
  bit sending;

  // Contexts whose responses are held back, and changes to the next responses
  bit hold_ctx[4];
  ceu_msg_mutation_t mutations[$];
  // Faults the mutated responses must cause, per slot, with the fault address each gives
  static int faults_due[16];
  static logic [31:0] last_fault_address = 0;
  static longint unsigned dropped;

  function new(virtual ceu_stream_if req_vif, virtual ceu_stream_if rsp_vif,
               virtual ceu_ctl_if ctl_vif);
    this.req_vif = req_vif;
    this.rsp_vif = rsp_vif;
    this.ctl_vif = ctl_vif;
    req_stall_percent = 0;
    rsp_gap_percent = 0;
    min_latency = 4;
    max_latency = 60;
    idle();
  endfunction

  function void idle();
    req_vif.tready <= 0;
    rsp_vif.tvalid <= 0;
    rsp_vif.tdata  <= '0;
    rsp_vif.tlast  <= 0;
  endfunction

  // Drop every request in flight, as a sampler reset with the block does
  function void reset();
    waiting = {};
    due = {};
    partial = {};
    mutations = {};
    foreach (hold_ctx[c]) hold_ctx[c] = 0;
    foreach (faults_due[s]) faults_due[s] = 0;
  endfunction

  task run();
    if (running) return;
    running = 1;
    fork
      collect();
      answer();
    join_none
  endtask

  // Take request packets beat by beat, and drop the requests in flight at every edge at which
  // rst_n is low, as a sampler reset with the block does
  task collect();
    bit quiet = ctl_vif.rst_n !== 1'b1;
    forever begin
      req_vif.tready <= !quiet && !ceu_rand::timing_percent(req_stall_percent);
      @(posedge req_vif.clk);
      quiet = ctl_vif.rst_n !== 1'b1;
      if (quiet) begin
        partial = {};
        waiting = {};
        due = {};
        continue;
      end
      if (req_vif.tvalid && req_vif.tready) begin
        partial.push_back(req_vif.tdata);
        if (req_vif.tlast) begin
          accept(partial);
          partial = {};
        end
      end
    end
  endtask

  function void accept(ceu_msg_beat_t beats[$]);
    ceu_sample_req_t request;
    string why;
    if (!ceu_msg_format::decode_request(beats, request, why)) begin
      ceu_obs::error($sformatf("sampler request of %0d beats: %s", beats.size(), why));
      return;
    end
    foreach (waiting[i])
    if (waiting[i].id == request.id)
      ceu_obs::error($sformatf("sampler request reuses tag %0d, which is still outstanding",
                               request.id));
    request.cycle = ceu_obs::cycle;
    requests++;
    waiting.push_back(request);
    due.push_back(ceu_obs::cycle + ceu_rand::timing_range(min_latency, max_latency));
    if (waiting.size() > most_waiting) most_waiting = waiting.size();
  endfunction

  function int outstanding(int ctx);
    int count = 0;
    foreach (waiting[i]) if (waiting[i].ctx == ctx) count++;
    return count;
  endfunction

  // Send responses whose latency has passed, in random order
  task answer();
    forever begin
      int pick = -1;
      ceu_msg_beat_t beats[$];
      bit lasts[$];
      @(posedge rsp_vif.clk);
      if (!ctl_vif.rst_n) continue;
      for (int i = 0; i < waiting.size(); i++) begin
        if (due[i] > ceu_obs::cycle || hold_ctx[waiting[i].ctx]) continue;
        if (pick < 0 || ceu_rand::timing_percent(50)) pick = i;
      end
      if (pick < 0) continue;
      ceu_msg_format::encode_response(waiting[pick], beats);
      if (mutations.size() > 0) mutate(waiting[pick], mutations.pop_front(), beats);
      foreach (beats[i]) lasts.push_back(i + 1 == beats.size());
      waiting.delete(pick);
      due.delete(pick);
      responses++;
      send(beats, lasts);
    end
  endtask

  // Set ERR and the status, and cut or stretch the packet; a running context must fault
  function void mutate(ceu_sample_req_t request, ceu_msg_mutation_t change,
                       inout ceu_msg_beat_t beats[$]);
    int cause = change.err ? 1 : (change.beats < 9 ? 2 : 3);
    beats[0][8] = change.err;
    beats[0][31:16] = change.status;
    while (beats.size() > change.beats) void'(beats.pop_back());
    while (beats.size() < change.beats) beats.push_back({8{32'hDEAD_BEEF}});
    faults_due[request.slot]++;
    last_fault_address = {change.status, 6'd0, 2'(cause), 8'(request.id)};
    $display("[%0d] sampler: response to tag %0d of context %0d with ERR %0d, %0d beats",
             ceu_obs::cycle, request.id, request.ctx, change.err, change.beats);
  endfunction

  // Send one packet, beat by beat, held until taken; a reset cuts it off. Look at rst_n after
  // every edge, because after a one-cycle pulse it is high again at the next one.
  task send(ceu_msg_beat_t beats[$], bit lasts[$]);
    sending = 1;
    foreach (beats[i]) begin
      while (ceu_rand::timing_percent(rsp_gap_percent)) begin
        rsp_vif.tvalid <= 0;
        @(posedge rsp_vif.clk);
        if (ctl_vif.rst_n !== 1'b1) break;
      end
      if (ctl_vif.rst_n !== 1'b1) break;
      rsp_vif.tvalid <= 1;
      rsp_vif.tdata  <= beats[i];
      rsp_vif.tlast  <= lasts[i];
      do @(posedge rsp_vif.clk); while (!rsp_vif.tready && ctl_vif.rst_n);
      if (!ctl_vif.rst_n) break;
    end
    rsp_vif.tvalid <= 0;
    rsp_vif.tlast  <= 0;
    sending = 0;
  endtask

  // Retire of a message instruction against the model. A SAMPLE writes dst to dst+3 in order
  // and retires with the fourth write; an RTWRITE retires with no write when it is taken.
  // A drain drops either with CEU_FAULT_KILL, and a response that the test spoiled faults it.
  static function void compare(ceu_scoreboard board, ceu_warp_record record, ceu_retire_t ev,
                               ceu_expect_t e);
    string at = board.where(ev);
    int ctx = record.model.ctx;
    bit sample = (e.op == `CEU_OP_SAMPLE);
    ceu_obs::check(ev.pc == e.pc && ev.op == e.op && ev.ctx == ctx, $sformatf(
                   "%s: pc/op/ctx, expected pc %h op %h ctx %0d", at, e.pc, e.op, ctx));

    // Precise register-bounds fault and empty instructions retire at issue
    if (e.fault || e.exec == 0) begin
      ceu_obs::check(ev.port == `CEU_RET_LSU_ISS && ev.fault == e.fault &&
                         (!e.fault || ev.code == e.code) && !ev.dst_wr, $sformatf(
                     "%s: port %0d fault %0d code %0d dst_wr %0d, expected port %0d fault %0d code %0d",
                     at, ev.port, ev.fault, ev.code, ev.dst_wr, `CEU_RET_LSU_ISS, e.fault, e.code));
      if (e.fault) begin
        board.faults++;
        board.precise_fault(record);
      end
      return;
    end
    ceu_obs::check(ev.port == `CEU_RET_MSG && ev.exec == e.exec, $sformatf(
                   "%s: port %0d exec %h, expected port %0d exec %h", at, ev.port, ev.exec,
                   `CEU_RET_MSG, e.exec));

    // Dropped by a drain, or faulted by a spoiled response. A dropped RTWRITE's packet is
    // optional until a younger fault of its warp requires it.
    if (ev.fault) begin
      if (!sample) ceu_msg_model::rt_expected[$].optional = 1;
      ceu_obs::check(!ev.dst_wr, $sformatf("%s: faulting message instruction writes", at));
      if (ev.code == `CEU_FAULT_KILL && board.draining[ctx]) begin
        dropped++;
        return;
      end
      if (ev.code == `CEU_FAULT_KILL && !sample) begin
        board.drop_pending(record, $sformatf("%s: RTWRITE dropped in context %0d, which is not draining",
                                             at, ctx));
        dropped++;
        return;
      end
      ceu_obs::check(sample && ev.code == `CEU_FAULT_MSG && faults_due[ev.slot] > 0, $sformatf(
                     "%s: fault code %0d, none expected", at, ev.code));
      if (faults_due[ev.slot] > 0) faults_due[ev.slot]--;
      board.faults++;
      board.draining[ctx] = 1;
      record.model.faulted = 1;
      return;
    end
    ceu_obs::check(faults_due[ev.slot] == 0 || !sample, $sformatf(
                   "%s: retired normally after a spoiled response", at));

    // Register writes at the register file
    ceu_rfw_check::instruction(ev.slot, at, e.op, e.exec, e.dst, sample ? 4 : 0, ev.cycle);
    ceu_obs::check(!ev.pred_wr, $sformatf("%s: message instruction writes a predicate", at));
    if (!sample) begin
      ceu_obs::check(!ev.dst_wr, $sformatf("%s: RTWRITE writes r%0d", at, ev.dst));
      ceu_rt_mon::current.match();
      return;
    end
    ceu_obs::check(ev.dst_wr && !ev.dst_pair && ev.dst == e.dst + 3 && ev.wmask == e.exec,
                   $sformatf(
                   "%s: retiring write r%0d pair %0d channels %h, expected r%0d channels %h", at,
                   ev.dst, ev.dst_pair, ev.wmask, e.dst + 3, e.exec));
    for (int c = 0; c < `CEU_CHANNELS; c++)
    if (e.exec[c] && e.dst + 3 < 256)
      ceu_obs::check(ev.data[c] === record.model.regs[e.dst+3][c], $sformatf(
                     "%s: r%0d channel %0d = %h, expected %h", at, e.dst + 3, c, ev.data[c],
                     record.model.regs[e.dst+3][c]));
  endfunction
endclass
