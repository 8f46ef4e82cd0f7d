// Retire scoreboard against the warp model

class ceu_warp_record;
  ceu_warp_packet packet;
  ceu_warp_model model;
  int slot;
  bit launched;
  bit done_seen;
  bit drained;
  ceu_retire_t events[int unsigned];
  int retired;
  // Latest retirement cycle of the warp's memory instructions, for FENCE
  longint last_mem_cycle;
  // Workgroup in stream order
  int workgroup;
  // Saved by a preemption and not yet placed again, in which save of its context, and how often
  bit saved;
  int save_epoch;
  int saves;
  // Saved, then its context was killed, so no further beat comes
  bit abandoned;
  // Block map of the current residence, as dispatch published it at the launch
  logic [7:0] block_map[$];
  // Memory and message instructions dropped by a drain that the model has not reached yet,
  // because the precise fault that starts it is younger in the same warp
  string pending_drops[$];
endclass

class ceu_scoreboard;
  ceu_axi_slave imem;
  ceu_mem_slave dmem;
  ceu_mem_ref memref;
  bit variant_c;
  // The load-store unit is modelled; until it is built, memory instructions are illegal
  bit lsu_built;
  // Contexts whose memory instructions may end with a data, exclusive or retry fault
  bit mem_faults_allowed[4];
  longint unsigned mem_retires;
  longint unsigned mem_retires_ctx[4];
  // Loads per context that wrote their destination, and that were dropped
  longint unsigned loads_written[4];
  longint unsigned loads_dropped[4];
  longint unsigned mem_drops;
  longint unsigned mem_faults;
  logic [7:0] mem_fault_code[4];
  logic [31:0] fault_addr[4];
  logic [1:0] mode;
  ceu_warp_packet pending[$];
  ceu_warp_record slots[16];
  ceu_warp_record by_tag[int unsigned];
  bit draining[4];
  bit killed[4];
  ceu_occupancy_t open_occupancy[int unsigned];
  longint unsigned retired_total;
  longint unsigned wb_retires[2];
  longint unsigned occupancy_records[2];
  longint unsigned empty_retires;
  longint unsigned faults;
  longint unsigned launches;
  longint unsigned done_beats;
  int max_report;
  bit keep_history;
  bit verbose;
  int expected_faults;
  int expected_drops;
  longint unsigned drops;
  int unsigned max_depth;
  ceu_retire_t history[$];

  // Workgroups of the dispatch stream
  int open_workgroup;
  int open_remaining;
  int next_workgroup;

  // Preemption: a save in progress per context, its number, and the warps with PREEMPTED beats
  bit stopping[4];
  int save_epoch[4];
  ceu_warp_record saved_now[4][$];
  longint unsigned preempted_beats;
  longint unsigned restores;
  // Restored warps placed in another slot, and block-map entries that changed
  int relocated_warps;
  int moved_blocks;

  function new(ceu_axi_slave imem, bit variant_c, ceu_mem_slave dmem = null);
    this.imem = imem;
    this.dmem = dmem;
    this.variant_c = variant_c;
    memref = new();
    lsu_built = 1;
    mode = `CEU_MODE_SCC;
    max_report = 20;
    verbose = $test$plusargs("VERBOSE");
  endfunction

  // Expected packets, in stream order
  function void expect_packet(ceu_warp_packet packet);
    ceu_warp_record record = new();
    int warps = (packet.header_warps < 0) ? packet.warps : packet.header_warps;
    record.packet = packet;
    if (open_remaining <= 0) begin
      open_workgroup = next_workgroup++;
      open_remaining = (warps == 0) ? 1 : warps;
    end
    record.workgroup = open_workgroup;
    open_remaining--;
    pending.push_back(packet);
    by_tag[packet.tag] = record;
  endfunction

  // A reset loses any workgroup the stream had open
  function void stream_reset();
    open_remaining = 0;
  endfunction

  function void launch(ceu_retire_t ev);
    ceu_warp_record record;
    ceu_warp_packet packet;
    int index = -1;
    if (ev.restore) begin
      relaunch(ev);
      return;
    end
    foreach (pending[i])
    if (pending[i].ctx == ev.ctx) begin
      index = i;
      break;
    end
    launches++;
    if (index < 0) begin
      ceu_obs::error($sformatf(
                     "launch of slot %0d context %0d with no packet pending", ev.slot, ev.ctx));
      return;
    end
    packet = pending[index];
    pending.delete(index);
    ceu_obs::check(
        ev.pc == packet.pc, $sformatf(
        "launch tag %h slot %0d: PC %h, expected %h", packet.tag, ev.slot, ev.pc, packet.pc));
    ceu_obs::check(ev.tag == packet.tag, $sformatf(
                   "launch of slot %0d: event tag %h, expected %h", ev.slot, ev.tag, packet.tag));
    if (slots[ev.slot] != null && !finished(slots[ev.slot]))
      ceu_obs::error(
          $sformatf(
          "slot %0d launched while its warp (tag %h) runs", ev.slot, slots[ev.slot].packet.tag));
    ceu_rfw_check::unclaimed(ev.slot, "slot launched again");
    record = by_tag[packet.tag];
    record.slot = ev.slot;
    record.launched = 1;
    record.model = new(ev.slot, packet.ctx, packet.blocks, packet.pc, packet.mask, variant_c);
    // Payload beats up to tlast and below NPAYLOAD registers, within the allocation
    for (int b = 0; b < packet.beats(); b++) begin
      if (b >= 4 * packet.npayload_field()) break;
      for (int l = 0; l < 4; l++)
      record.model.load_payload(b / 4, 4 * (b % 4) + l, packet.payload[b/4][4*(b%4)+l]);
    end
    record.model.tag = packet.tag;
    record.model.mem = memref;
    record.model.warp_id = packet.tag;
    record.model.lsu_built = lsu_built;
    slots[ev.slot] = record;
    record.model.msg_built = ceu_msg_model::built;
    take_map(record, ev.slot);
  endfunction

  // The map of a warp is written before its launch, so the launch event finds it published
  function void take_map(ceu_warp_record record, int slot);
    record.block_map = {};
    for (int e = 0; e < record.packet.blocks && e < 32; e++)
      record.block_map.push_back(ceu_rfw_check::warp_map[slot][e]);
  endfunction

  // A warp placed again from a save image continues its own model in the new slot
  function void relaunch(ceu_retire_t ev);
    ceu_warp_record record;
    restores++;
    if (!by_tag.exists(ev.tag)) begin
      ceu_obs::error($sformatf("restore launch of slot %0d with unknown tag %h", ev.slot, ev.tag));
      return;
    end
    record = by_tag[ev.tag];
    if (!record.launched || !record.saved || record.abandoned) begin
      ceu_obs::error($sformatf("restore launch of tag %h in slot %0d, which is not saved",
                               ev.tag, ev.slot));
      return;
    end
    // A restore ignores bits 3:0 of the resume PC, so the event may carry them
    ceu_obs::check(ev.ctx == record.model.ctx && ev.pc[31:4] == record.model.pc[31:4], $sformatf(
                   "restore launch of tag %h in slot %0d: context %0d PC %h, expected %0d and %h",
                   ev.tag, ev.slot, ev.ctx, ev.pc, record.model.ctx, record.model.pc));
    if (slots[ev.slot] != null && !finished(slots[ev.slot]))
      ceu_obs::error($sformatf("slot %0d restored while its warp (tag %h) runs", ev.slot,
                               slots[ev.slot].packet.tag));
    ceu_rfw_check::unclaimed(ev.slot, "slot launched again");
    if (verbose)
      $display("[%0d] tag %h restored from slot %0d into slot %0d at pc %h", ev.cycle, ev.tag,
               record.slot, ev.slot, ev.pc);
    begin
      logic [7:0] old_map[$] = record.block_map;
      if (ev.slot != record.slot) relocated_warps++;
      take_map(record, ev.slot);
      foreach (old_map[e])
      if (e < record.block_map.size() && record.block_map[e] != old_map[e]) moved_blocks++;
    end
    record.saved = 0;
    record.slot = ev.slot;
    record.events.delete();
    record.model.relocate(ev.slot);
    slots[ev.slot] = record;
  endfunction

  // A warp of a draining context is finished once its completion beat is in
  function bit finished(ceu_warp_record record);
    return record.model.ended || record.model.faulted || record.drained;
  endfunction

  // ------------------------------------------------------------------
  // Preemption
  // ------------------------------------------------------------------

  // A PREEMPT was written: the context's warps may now leave with PREEMPTED beats
  function void begin_save(int ctx);
    stopping[ctx] = 1;
    save_epoch[ctx]++;
    saved_now[ctx] = {};
  endfunction

  function void end_save(int ctx);
    stopping[ctx] = 0;
  endfunction

  // A context killed while its warps were saved sends no further beat for them
  function void abandon_saved(int ctx);
    foreach (by_tag[tag])
    if (by_tag[tag].saved && by_tag[tag].model.ctx == ctx) by_tag[tag].abandoned = 1;
  endfunction

  // Warps a save of the context must hold: live ones, and those already saved by this save
  function bit in_save(ceu_warp_record record, int ctx);
    if (!record.launched || record.model == null || record.model.ctx != ctx) return 0;
    if (record.abandoned || finished(record)) return 0;
    return !record.saved || record.save_epoch == save_epoch[ctx];
  endfunction

  // Image order: workgroups by their lowest slot, and the warps of each by slot. Each warp's
  // live workgroup size comes back beside it.
  function void image_order(int ctx, output ceu_warp_record order[$], output int wg_warps[$]);
    ceu_warp_record members[int][$];
    int lowest[int];
    int groups[$];
    order = {};
    wg_warps = {};
    foreach (by_tag[tag]) begin
      ceu_warp_record record = by_tag[tag];
      if (!in_save(record, ctx)) continue;
      if (!members.exists(record.workgroup)) lowest[record.workgroup] = record.slot;
      else if (record.slot < lowest[record.workgroup]) lowest[record.workgroup] = record.slot;
      members[record.workgroup].push_back(record);
    end
    foreach (lowest[wg]) groups.push_back(wg);
    groups.sort() with (lowest[item]);
    foreach (groups[g]) begin
      ceu_warp_record list[$] = members[groups[g]];
      list.sort() with (item.slot);
      foreach (list[i]) begin
        order.push_back(list[i]);
        wg_warps.push_back(list.size());
      end
    end
  endfunction

  // A completion beat with the PREEMPTED flag: the warp was saved and freed, and is not final
  function void preempted_beat(logic [31:0] beat, ceu_warp_record record);
    int ctx = beat[`CEU_DONE_CTX];
    preempted_beats++;
    ceu_obs::check(beat[`CEU_DONE_STATUS] == `CEU_DONE_OK && beat[`CEU_DONE_RSVD] == 0 &&
                   ctx == record.packet.ctx, $sformatf(
                   "PREEMPTED beat %h: status, context or reserved bits", beat));
    if (!record.launched || record.saved || finished(record)) begin
      ceu_obs::error($sformatf("PREEMPTED beat %h for a warp that is not live", beat));
      return;
    end
    ceu_obs::check(beat[`CEU_DONE_SLOT] == record.slot, $sformatf(
                   "PREEMPTED beat %h: slot, expected %0d", beat, record.slot));
    if (!stopping[ctx])
      ceu_obs::error($sformatf("PREEMPTED beat %h while no save of context %0d runs", beat, ctx));
    ceu_obs::check(record.events.size() == 0, $sformatf(
                   "PREEMPTED beat %h with %0d retires never placed in order (next seq %0d)",
                   beat, record.events.size(), record.model.seq));
    record.saved = 1;
    record.saves++;
    record.save_epoch = save_epoch[ctx];
    if (slots[record.slot] == record) slots[record.slot] = null;
    saved_now[ctx].push_back(record);
  endfunction

  function void retire(ceu_retire_t ev);
    ceu_warp_record record;
    if (keep_history) history.push_back(ev);
    if (ev.port == `CEU_RET_DISPATCH) begin
      if (ev.op != `CEU_RET_OP_LAUNCH)
        ceu_obs::error($sformatf("dispatch retire port with opcode %h", ev.op));
      else launch(ev);
      return;
    end
    record = slots[ev.slot];
    if (record == null) begin
      ceu_obs::error($sformatf("retire on slot %0d with no launched warp", ev.slot));
      return;
    end
    if (record.events.exists(ev.seq)) begin
      ceu_obs::error($sformatf("slot %0d seq %0d retired twice", ev.slot, ev.seq));
      return;
    end
    record.events[ev.seq] = ev;
    advance(record);
    if (record.events.size() > 64)
      ceu_obs::error($sformatf(
                     "slot %0d: %0d retires wait for seq %0d, which never came",
                     ev.slot,
                     record.events.size(),
                     record.model.seq
                     ));
  endfunction

  // Step the model over every retire that is next in program order
  function void advance(ceu_warp_record record);
    ceu_expect_t e;
    ceu_retire_t ev;
    while (record.events.exists(
        record.model.seq
    )) begin
      ev = record.events[record.model.seq];
      record.events.delete(record.model.seq);
      if (finished(record)) begin
        ceu_obs::error($sformatf("slot %0d seq %0d pc %h retired on port %0d in cycle %0d, %s",
                                 ev.slot, ev.seq, ev.pc, ev.port, ev.cycle,
                                 "after the warp ended"));
        continue;
      end
      record.model.step(imem.read_word128(record.model.pc), e, fetch_error(record.model.pc));
      if (verbose)
        $display(
            "[%0d] retire port %0d %s exec %h wmask %h fault %0d/%0d active %h",
            ev.cycle,
            ev.port,
            where(
                ev
            ),
            ev.exec,
            ev.wmask,
            ev.fault,
            ev.code,
            ev.active
        );
      compare(record, ev, e);
      record.retired++;
      retired_total++;
    end
  endfunction

  // A fetch burst with an error response covers the whole 64-byte line
  function bit fetch_error(logic [31:0] pc);
    logic [31:0] line = pc & ~32'h3F;
    return imem.in_ranges(imem.read_errors, line, line + 63);
  endfunction

  function string where(ceu_retire_t ev);
    return $sformatf("slot %0d seq %0d pc %h op %h", ev.slot, ev.seq, ev.pc, ev.op);
  endfunction

  function void compare(ceu_warp_record record, ceu_retire_t ev, ceu_expect_t e);
    string at = where(ev);
    bit port_ok;
    // The opcode of an instruction whose fetch failed is unknown
    if (e.fault && e.code == `CEU_FAULT_FETCH) e.op = ev.op;
    if (e.port_class == `CEU_PORT_LSU && e.op[7:5] == `CEU_CLASS_MSG) begin
      ceu_sampler_model::compare(this, record, ev, e);
      return;
    end
    ceu_obs::check(ev.pc == e.pc && ev.op == e.op && ev.ctx == record.model.ctx, $sformatf(
                   "%s: pc/op/ctx, expected pc %h op %h ctx %0d", at, e.pc, e.op, record.model.ctx
                   ));
    if (e.port_class == `CEU_PORT_LSU && !(e.fault && e.code == `CEU_FAULT_ILLEGAL)) begin
      if (longint'(ev.cycle) > record.last_mem_cycle) record.last_mem_cycle = longint'(ev.cycle);
      compare_memory(record, ev, e);
      return;
    end

    // FENCE retires only after every older memory instruction of its warp
    if (e.op == `CEU_OP_FENCE && !e.fault)
      ceu_obs::check(longint'(ev.cycle) > record.last_mem_cycle, $sformatf(
                     "%s: FENCE retired in cycle %0d, an older memory instruction in cycle %0d",
                     at, ev.cycle, record.last_mem_cycle));

    // Port of the retire
    case (e.port_class)
      `CEU_PORT_FPU:
      port_ok = (ev.port == ((e.fault || e.exec == 0) ? `CEU_RET_FPU_ISS : `CEU_RET_FPU_WB));
      `CEU_PORT_INT:
      port_ok = (ev.port == ((e.fault || e.exec == 0) ? `CEU_RET_INT_ISS : `CEU_RET_INT_WB));
      `CEU_PORT_LSU: port_ok = ev.port inside {`CEU_RET_LSU_WB, `CEU_RET_LSU_ISS};
      default: port_ok = (ev.port == `CEU_RET_CTRL);
    endcase
    ceu_obs::check(port_ok, $sformatf("%s: retired on port %0d", at, ev.port));

    ceu_obs::check(ev.fault == e.fault && (!e.fault || ev.code == e.code), $sformatf(
                   "%s: fault %0d code %0d, expected fault %0d code %0d",
                   at,
                   ev.fault,
                   ev.code,
                   e.fault,
                   e.code
                   ));
    if (e.fault) begin
      // A fetch error hides the guard, so its execution mask is not predicted
      if (e.code != `CEU_FAULT_FETCH)
        ceu_obs::check(ev.exec == e.exec, $sformatf(
                       "%s: faulting instruction exec %h, expected %h", at, ev.exec, e.exec));
      if (ev.port == `CEU_RET_CTRL)
        ceu_obs::check(ev.next_pc == ev.pc, $sformatf(
                       "%s: faulting instruction next pc %h, expected its own pc", at, ev.next_pc));
      faults++;
      precise_fault(record);
      return;
    end
    ceu_obs::check(ev.exec == e.exec, $sformatf("%s: exec %h, expected %h", at, ev.exec, e.exec));
    if (e.exec == 0) empty_retires++;
    // An all-disabled ALU instruction holds its issue slot one cycle under SCC and none under BCC
    if (e.exec == 0 && e.port_class inside {`CEU_PORT_FPU, `CEU_PORT_INT} && mode != `CEU_MODE_OFF)
      ceu_obs::check(ev.charge == ((mode == `CEU_MODE_BCC) ? 0 : 1), $sformatf(
                     "%s: empty instruction reports %0d issue-slot cycles under %s", at, ev.charge,
                     (mode == `CEU_MODE_BCC) ? "BCC" : "SCC"));
    ceu_rfw_check::instruction(ev.slot, at, e.op, e.exec, e.dst, e.dst_wr ? (e.dst_pair ? 2 : 1) : 0,
                               ev.cycle);

    if (e.is_ctrl) begin
      if (e.depth > max_depth) max_depth = e.depth;
      ceu_obs::check(ev.active == e.active && ev.depth == e.depth, $sformatf(
                     "%s: active %h depth %0d, expected active %h depth %0d",
                     at,
                     ev.active,
                     ev.depth,
                     e.active,
                     e.depth
                     ));
      ceu_obs::check(ev.next_pc == e.next_pc, $sformatf(
                     "%s: next pc %h, expected %h", at, ev.next_pc, e.next_pc));
      ceu_obs::check(!ev.dst_wr && !ev.pred_wr, $sformatf("%s: control writes a register", at));
      return;
    end

    // Register write
    ceu_obs::check(ev.dst_wr == e.dst_wr, $sformatf(
                   "%s: dst_wr %0d, expected %0d", at, ev.dst_wr, e.dst_wr));
    if (e.dst_wr && ev.dst_wr) begin
      ceu_obs::check(ev.dst == e.dst && ev.dst_pair == e.dst_pair && ev.wmask == e.wmask, $sformatf(
                     "%s: dst r%0d pair %0d wmask %h, expected r%0d pair %0d wmask %h",
                     at,
                     ev.dst,
                     ev.dst_pair,
                     ev.wmask,
                     e.dst,
                     e.dst_pair,
                     e.wmask
                     ));
      for (int c = 0; c < `CEU_CHANNELS; c++) begin
        string why;
        bit accepted;
        if (!e.wmask[c]) continue;
        if (e.sfu) begin
          accepted = ceu_sfu_check::accept(e.op, e.sfu_src[c], ev.data[c], why);
          ceu_obs::check(accepted, $sformatf(
                         "%s: channel %0d SFU(%h) = %h, %s", at, c, e.sfu_src[c], ev.data[c], why));
          record.model.adopt(e.dst, c, ev.data[c]);
        end else begin
          ceu_obs::check(
              ev.data[c] === e.data[c], $sformatf(
              "%s: r%0d channel %0d = %h, expected %h", at, e.dst, c, ev.data[c], e.data[c]));
          if (e.dst_pair)
            ceu_obs::check(ev.data_hi[c] === e.data_hi[c], $sformatf(
                           "%s: r%0d channel %0d = %h, expected %h",
                           at,
                           e.dst + 1,
                           c,
                           ev.data_hi[c],
                           e.data_hi[c]
                           ));
        end
      end
    end

    // Predicate write
    ceu_obs::check(ev.pred_wr == e.pred_wr, $sformatf(
                   "%s: pred_wr %0d, expected %0d", at, ev.pred_wr, e.pred_wr));
    if (e.pred_wr && ev.pred_wr)
      ceu_obs::check(ev.preg == e.preg && (ev.pmask & e.exec) == (e.pmask & e.exec), $sformatf(
                     "%s: p%0d = %h, expected p%0d = %h on exec %h",
                     at,
                     ev.preg,
                     ev.pmask,
                     e.preg,
                     e.pmask,
                     e.exec
                     ));

    if (ev.port inside {`CEU_RET_FPU_WB, `CEU_RET_INT_WB}) begin
      wb_retires[ev.port==`CEU_RET_INT_WB]++;
      match_occupancy(ev, e);
    end
  endfunction

  // ------------------------------------------------------------------
  // Memory instructions
  // ------------------------------------------------------------------

  // Retire of a load, store or atomic: its port, ending and register write. The loaded values
  // are checked when the epoch settles (see the memory reference for the accepted outcomes).
  function void compare_memory(ceu_warp_record record, ceu_retire_t ev, ceu_expect_t e);
    string at = where(ev);
    int ctx = record.model.ctx;
    int want_port;
    bit dropped;
    if (e.fault) want_port = (e.code == `CEU_FAULT_REG_BOUNDS) ? `CEU_RET_LSU_ISS : `CEU_RET_LSU_AGU;
    else if (e.exec == 0) want_port = `CEU_RET_LSU_ISS;
    else want_port = `CEU_RET_LSU_WB;
    ceu_obs::check(ev.port == want_port, $sformatf("%s: retired on port %0d, expected %0d", at,
                                                   ev.port, want_port));

    // Precise faults and empty instructions
    if (e.fault) begin
      ceu_obs::check(ev.fault && ev.code == e.code, $sformatf(
                     "%s: fault %0d code %0d, expected code %0d", at, ev.fault, ev.code, e.code));
      faults++;
      precise_fault(record);
      fault_addr[ctx] = e.fault_addr;
      return;
    end
    if (e.exec == 0) begin
      ceu_obs::check(!ev.fault && ev.exec == 0 && !ev.dst_wr, $sformatf(
                     "%s: empty instruction retired with fault %0d exec %h dst_wr %0d", at,
                     ev.fault, ev.exec, ev.dst_wr));
      return;
    end

    // A drain or an error response ends the instruction without its write
    dropped = ev.fault;
    mem_retires++;
    mem_retires_ctx[ctx]++;
    if (e.op == `CEU_OP_LD) begin
      if (dropped) loads_dropped[ctx]++;
      else loads_written[ctx]++;
    end
    if (dropped) begin
      bit allowed;
      mem_drops++;
      if (ev.code == `CEU_FAULT_KILL) begin
        allowed = draining[ctx] || killed[ctx] || mem_faults_allowed[ctx];
        // The fault that starts the drain may be a younger instruction of this warp
        if (!allowed) begin
          drop_pending(record, $sformatf("%s: dropped with code %0d in context %0d", at, ev.code,
                                         ctx));
          allowed = 1;
        end
      end else begin
        allowed = mem_faults_allowed[ctx] && ev.code inside {`CEU_FAULT_DATA, `CEU_FAULT_NO_EXCL,
                                                            `CEU_FAULT_RETRY};
      end
      ceu_obs::check(allowed, $sformatf("%s: dropped with code %0d in context %0d", at, ev.code,
                                        ctx));
      if (ev.code != `CEU_FAULT_KILL) begin
        mem_faults++;
        mem_fault_code[ctx] = ev.code;
      end
    end else begin
      ceu_obs::check(ev.exec == e.exec, $sformatf("%s: exec %h, expected %h", at, ev.exec, e.exec));
    end

    // Channels of every register-file write the instruction made
    if (e.dst_wr)
      ceu_rfw_check::instruction(ev.slot, at, e.op, e.exec, e.dst, e.dst_pair ? 2 : 1, ev.cycle,
                                 dropped);

    // Register write of loads and atomics, none for stores
    if (!e.dst_wr)
      ceu_obs::check(!ev.dst_wr, $sformatf("%s: a store wrote r%0d", at, ev.dst));
    else if (ev.dst_wr)
      ceu_obs::check(ev.dst == e.dst && ev.dst_pair == e.dst_pair && (dropped || ev.wmask == e.exec),
                     $sformatf("%s: dst r%0d pair %0d wmask %h, expected r%0d pair %0d wmask %h",
                               at, ev.dst, ev.dst_pair, ev.wmask, e.dst, e.dst_pair, e.exec));
    else
      ceu_obs::check(dropped, $sformatf("%s: load or atomic retired without its write", at));

    record.model.memory_retire(e, (e.dst_wr && ev.dst_wr) ? ev.wmask : 16'h0, ev.data,
                               ev.data_hi, dropped, at, dropped && ev.code == `CEU_FAULT_KILL);
    report_memory_errors();
  endfunction

  // A precise fault drains the context. The stores, atomics and RTWRITEs of the warp that a
  // drain ended are older than the fault, so they must have taken effect all the same.
  function void precise_fault(ceu_warp_record record);
    int required;
    draining[record.model.ctx] = 1;
    record.pending_drops = {};
    required = memref.require_drained(record.model.warp_id);
    required += ceu_msg_model::require_rt(record.model.ctx, record.slot);
    if (verbose && required > 0)
      $display("[%0d] slot %0d faulted with %0d older writes left by the drain", ceu_obs::cycle,
               record.slot, required);
  endfunction

  // A drop that only a later fault of the context can explain
  function void drop_pending(ceu_warp_record record, string text);
    record.pending_drops.push_back(text);
  endfunction

  // The warp ended, or the test ends: every drop must by now have its drain
  function void settle_drops(ceu_warp_record record);
    int ctx = record.packet.ctx;
    if (draining[ctx] || killed[ctx] || mem_faults_allowed[ctx]) record.pending_drops = {};
    foreach (record.pending_drops[i]) ceu_obs::error(record.pending_drops[i]);
    record.pending_drops = {};
  endfunction

  function void report_memory_errors();
    while (memref.errors.size() > 0) ceu_obs::error(memref.errors.pop_front());
  endfunction

  // Close the memory epoch: every load against the writes that may have landed, every written
  // word against the backing store (global) or the values an order allows (SLM)
  function void settle_memory();
    longint keys[$];
    longint actual[longint];
    longint unsigned reads_before = memref.reads_checked;
    longint unsigned words_before = memref.words_settled;
    memref.global_keys(keys);
    if (keys.size() > 0 && dmem == null) begin
      ceu_obs::error("global memory was used, but the scoreboard has no memory model to read");
      return;
    end
    foreach (keys[i]) actual[keys[i]] = dmem.read_word(keys[i][31:0]);
    memref.settle(actual);
    ceu_obs::checks += (memref.reads_checked - reads_before) + (memref.words_settled - words_before)
        + keys.size();
    report_memory_errors();
  endfunction

  // Every data transaction carries the context of an instruction that touched its region
  function void check_users();
    if (dmem == null) return;
    foreach (dmem.log[i]) begin
      ceu_mem_txn t = dmem.log[i];
      logic [31:0] region = t.addr & ~32'h7F;
      ceu_obs::check(memref.regions[t.user].exists(region), $sformatf(
                     "%s to %h carries user %0d, but no instruction of that context touched the region",
                     t.write ? "AW" : "AR", t.addr, t.user));
    end
  endfunction

  // Pipe cycles an instruction must take
  function int expected_cycles(logic [1:0] mode, logic [15:0] exec, logic [7:0] op);
    int active = $countones(exec);
    int quads = 0;
    int base;
    for (int q = 0; q < 4; q++) if (exec[4*q+:4] != 0) quads++;
    if (ceu_warp_model::is_sfu(op)) begin
      case (mode)
        `CEU_MODE_OFF: return 16;
        `CEU_MODE_BCC: return 4 * quads;
        default: return active;
      endcase
    end
    case (mode)
      `CEU_MODE_OFF: base = 4;
      `CEU_MODE_BCC: base = quads;
      default: base = (active + 3) / 4;
    endcase
    if (ceu_warp_model::is_fp64(op)) return 4 * base;
    return (base < 1) ? 1 : base;
  endfunction

  function void occupancy(ceu_occupancy_t record);
    int unsigned key = (record.slot << 8) | record.seq;
    occupancy_records[record.pipe]++;
    if (verbose)
      $display("[%0d] pipe %0d last cycle of slot %0d seq %0d", ceu_obs::cycle, record.pipe,
               record.slot, record.seq);
    if (open_occupancy.exists(key))
      ceu_obs::error($sformatf("slot %0d seq %0d entered the pipe twice", record.slot, record.seq));
    open_occupancy[key] = record;
  endfunction

  function void match_occupancy(ceu_retire_t ev, ceu_expect_t e);
    int unsigned key = (ev.slot << 8) | ev.seq;
    ceu_occupancy_t record;
    int want;
    if (!open_occupancy.exists(key)) begin
      ceu_obs::error($sformatf("%s: written back with no pipe cycle seen", where(ev)));
      return;
    end
    record = open_occupancy[key];
    open_occupancy.delete(key);
    want = expected_cycles(mode, e.exec, e.op);
    ceu_obs::check(record.mode == mode && record.exec == e.exec && record.cycles == want, $sformatf(
                   "%s: %0d pipe cycles in mode %0d for exec %h, expected %0d in mode %0d",
                   where(
                       ev
                   ),
                   record.cycles,
                   record.mode,
                   record.exec,
                   want,
                   mode
                   ));
  endfunction

  function void done(logic [31:0] beat);
    int unsigned tag = beat[`CEU_DONE_TAG];
    ceu_warp_record record;
    logic [1:0] want;
    done_beats++;
    if (verbose) $display("[%0d] completion beat %h", ceu_obs::cycle, beat);
    if (!by_tag.exists(tag)) begin
      ceu_obs::error($sformatf("completion beat %h with unknown tag", beat));
      return;
    end
    record = by_tag[tag];
    if (beat[`CEU_DONE_PREEMPTED]) begin
      preempted_beat(beat, record);
      return;
    end
    if (record.launched) settle_drops(record);
    if (record.done_seen) ceu_obs::error($sformatf("second completion beat for tag %h", tag));
    if (record.saved)
      ceu_obs::error($sformatf("final beat %h for a warp that is saved and not yet placed again",
                               beat));
    record.done_seen = 1;
    ceu_obs::check(beat[`CEU_DONE_CTX] == record.packet.ctx && beat[`CEU_DONE_RSVD] == 0, $sformatf(
                   "completion %h: context or reserved bits", beat));
    if (!record.launched) begin
      drops++;
      ceu_obs::check(beat[`CEU_DONE_STATUS] == `CEU_DONE_DROPPED && beat[`CEU_DONE_SLOT] == 0,
                     $sformatf("completion %h of a warp never launched", beat));
      foreach (pending[i])
      if (pending[i].tag == tag) begin
        pending.delete(i);
        break;
      end
      return;
    end
    if (record.model.ended) want = `CEU_DONE_OK;
    else if (killed[record.model.ctx]) want = `CEU_DONE_KILLED;
    else if (draining[record.model.ctx]) want = `CEU_DONE_FAULTED;
    else begin
      ceu_obs::error($sformatf(
                     "completion %h before the warp ended (seq %0d, pc %h)",
                     beat,
                     record.model.seq,
                     record.model.pc
                     ));
      return;
    end
    record.drained = (want != `CEU_DONE_OK);
    ceu_obs::check(
        beat[`CEU_DONE_STATUS] == want && beat[`CEU_DONE_SLOT] == record.slot, $sformatf(
        "completion %h: status or slot, expected status %0d slot %0d", beat, want, record.slot));
    ceu_obs::check(
        record.events.size() == 0, $sformatf(
        "completion %h with %0d retires never placed in order", beat, record.events.size()));
  endfunction

  // Everything is drained when every packet has its completion beat
  function bit all_done();
    foreach (by_tag[tag]) if (!by_tag[tag].done_seen && !by_tag[tag].abandoned) return 0;
    return 1;
  endfunction

  function void final_check();
    int missing = 0;
    settle_memory();
    check_users();
    ceu_rfw_check::final_check();
    foreach (by_tag[tag]) begin
      settle_drops(by_tag[tag]);
      if (by_tag[tag].abandoned) continue;
      if (by_tag[tag].saved) begin
        missing++;
        if (missing <= max_report)
          ceu_obs::error($sformatf("tag %h: saved from slot %0d and never placed again", tag,
                                   by_tag[tag].slot));
      end else if (!by_tag[tag].done_seen) begin
        missing++;
        if (missing <= max_report && by_tag[tag].launched)
          ceu_obs::error($sformatf(
                         "tag %h: no completion beat, slot %0d waits at seq %0d pc %h (%h), %0d later retires held",
                         tag,
                         by_tag[tag].slot,
                         by_tag[tag].model.seq,
                         by_tag[tag].model.pc,
                         imem.read_word128(
                             by_tag[tag].model.pc
                         ),
                         by_tag[tag].events.size()
                         ));
        else if (missing <= max_report)
          ceu_obs::error($sformatf("tag %h: no completion beat, never launched", tag));
      end else if (by_tag[tag].launched && !by_tag[tag].drained) begin
        ceu_obs::check(by_tag[tag].model.ended, $sformatf("tag %h: warp did not end", tag));
      end
    end
    ceu_obs::check(faults == expected_faults, $sformatf(
                   "%0d faults, expected %0d", faults, expected_faults));
    ceu_obs::check(drops == expected_drops, $sformatf(
                   "%0d warps dropped, expected %0d", drops, expected_drops));
    ceu_obs::check(missing == 0, $sformatf("%0d warps without a completion beat", missing));
    ceu_obs::check(open_occupancy.size() == 0, $sformatf(
                   "%0d pipe occupancies never written back", open_occupancy.size()));
    ceu_obs::check(wb_retires[0] == occupancy_records[0] && wb_retires[1] == occupancy_records[1],
                   $sformatf(
                   "writebacks %0d/%0d against pipe occupancies %0d/%0d",
                   wb_retires[0],
                   wb_retires[1],
                   occupancy_records[0],
                   occupancy_records[1]
                   ));
  endfunction
endclass
