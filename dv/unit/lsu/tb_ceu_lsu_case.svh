// Directed-case runner

  localparam int StepDone = 0;
  localparam int StepWait = 1;
  localparam int StepDefer = 2;
  localparam int StepPatience = 400;
  localparam int IssuePatience = 200;
  localparam int TxnSettle = 64;
  localparam int CaseRunLimit = 8000;
  localparam int SweepSpan = 16;
  localparam int InvalLead = 12;
  localparam int PreludeSlot = 15;
  localparam int QuietCycles = 20;
  localparam int CaseWarps = 8;

  class case_step;
    string text;
    string kind;
    int warp;
    int index;
    string txn;
    int line = -1;
    logic [31:0] value;
    int resp = -1;
    string same_kind = "";
    int same_warp;
    int same_index;
    bit started;
    longint start_cycle;
    longint first_try = -1;
    bit inval_sent;
    longint inval_cycle;
  endclass

  class case_expect;
    string text;
    string kind;
    int warp;
    int index;
    logic [31:0] value;
    bit dropped;
    int line;
    int fault;
    string txn;
  endclass

  string case_name;
  logic [31:0] case_region = 32'h0004_1080;
  int case_ctx = 1;
  logic [31:0] case_memory[2];
  bit case_cached[2];
  bit case_exclusive;
  int case_retry;
  bit case_has_kill;

  int prog_warp[$];
  string prog_kind[$];
  int prog_line[$];
  bit prog_full[$];
  logic [31:0] prog_value[$];
  int prog_count[CaseWarps];

  case_step steps[$];
  case_step deferred[$];
  case_expect expects[$];
  lsu_op case_ops[$];
  bit case_end_phase;

  function automatic void split(string text, ref string tokens[$]);
    string word = "";
    tokens.delete();
    for (int i = 0; i < text.len(); i++) begin
      string ch = text.substr(i, i);
      // A hash starts a comment, except in an attempt number such as #2
      if (ch == "#" && word == "" && !(i + 1 < text.len() && text[i+1] >= "0" && text[i+1] <= "9")) break;
      if (ch == " " || ch == "\t" || ch == "\n" || ch == "\015") begin
        if (word != "") tokens.push_back(word);
        word = "";
      end else begin
        word = {word, ch};
      end
    end
    if (word != "") tokens.push_back(word);
  endfunction

  function automatic string trim(string text);
    int last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\015")) last--;
    return (last < 0) ? "" : text.substr(0, last);
  endfunction

  function automatic int line_of(string token);
    if (token == "A") return 0;
    if (token == "B") return 1;
    return -1;
  endfunction

  function automatic logic [31:0] line_addr(int line);
    return case_region + 32'(64 * line);
  endfunction

  function automatic bit op_ref(string token, output int warp, output int index);
    return $sscanf(token, "%d.%d", warp, index) == 2 && warp >= 0 && warp < CaseWarps && index >= 0;
  endfunction

  // Read a transaction name and its optional line, and return the tokens used
  function automatic int txn_name(string tokens[$], int at, output string name, output int line);
    int warp;
    int index;
    line = -1;
    name = "";
    if (at + 1 >= tokens.size() || !op_ref(tokens[at+1], warp, index)) return 0;
    if (tokens[at] == "fill" || tokens[at] == "write") begin
      name = $sformatf("%s %0d.%0d", tokens[at], warp, index);
      if (tokens[at] == "fill" && at + 2 < tokens.size() && line_of(tokens[at+2]) >= 0) begin
        line = line_of(tokens[at+2]);
        return 3;
      end
      return 2;
    end
    if ((tokens[at] == "exread" || tokens[at] == "exwrite") && at + 2 < tokens.size() &&
        tokens[at+2].substr(0, 0) == "#") begin
      name = $sformatf("%s %0d.%0d #%0d", tokens[at], warp, index, tokens[at+2].substr(1, tokens[at+2].len() - 1).atoi());
      return 3;
    end
    return 0;
  endfunction

  function automatic int resp_of(string token);
    if (token == "okay") return `CEU_RESP_OKAY;
    if (token == "exokay") return `CEU_RESP_EXOKAY;
    if (token == "slverr") return `CEU_RESP_SLVERR;
    return -2;
  endfunction

  function automatic bit parse_case(string path);
    int fd = $fopen(path, "r");
    string text;
    string tokens[$];
    int number = 0;
    bit ok = 1;
    case_name = "";
    case_memory = '{32'd0, 32'd0};
    case_cached = '{0, 0};
    case_exclusive = 1;
    case_retry = 1;
    case_has_kill = 0;
    if (fd == 0) begin
      fail($sformatf("cannot open case file %s", path));
      return 0;
    end
    while ($fgets(text, fd)) begin
      bit good = 1;
      number++;
      split(text, tokens);
      if (tokens.size() == 0) continue;
      if (tokens[0] == "case" && tokens.size() == 2) begin
        case_name = tokens[1];
      end else if (tokens[0] == "memory" && tokens.size() == 3 && line_of(tokens[1]) >= 0) begin
        case_memory[line_of(tokens[1])] = tokens[2].atoi();
      end else if (tokens[0] == "cached" && tokens.size() == 2 && line_of(tokens[1]) >= 0) begin
        case_cached[line_of(tokens[1])] = 1;
      end else if (tokens[0] == "slave" && tokens.size() == 2 &&
                   (tokens[1] == "exclusive" || tokens[1] == "no-exclusive")) begin
        case_exclusive = (tokens[1] == "exclusive");
      end else if (tokens[0] == "retry-limit" && tokens.size() == 2) begin
        case_retry = tokens[1].atoi();
      end else if (tokens[0] == "program" && tokens.size() >= 4) begin
        int warp = tokens[1].atoi();
        good = warp >= 0 && warp < CaseWarps && line_of(tokens[3]) >= 0;
        if (tokens[2] == "load") good &= tokens.size() == 4 || (tokens.size() == 5 && tokens[4] == "full");
        else if (tokens[2] == "store" || tokens[2] == "atomic-add") good &= tokens.size() == 5;
        else good = 0;
        if (good) begin
          prog_warp.push_back(warp);
          prog_kind.push_back(tokens[2]);
          prog_line.push_back(line_of(tokens[3]));
          prog_full.push_back(tokens[2] == "load" && tokens.size() == 5);
          prog_value.push_back(tokens[2] == "load" ? 32'd0 : 32'(tokens[4].atoi()));
          prog_count[warp]++;
        end
      end else if (tokens[0] == "step" && tokens.size() >= 2) begin
        case_step s = new();
        int used;
        s.text = trim(text);
        s.kind = tokens[1];
        if (s.kind == "issue") begin
          good = tokens.size() == 3 && op_ref(tokens[2], s.warp, s.index);
        end else if (s.kind == "perform") begin
          used = txn_name(tokens, 2, s.txn, s.line);
          good = used != 0 && 2 + used == tokens.size();
        end else if (s.kind == "respond") begin
          used = txn_name(tokens, 2, s.txn, s.line);
          good = used != 0;
          if (good && 3 + used == tokens.size() - 1 && tokens[2+used] == "same-cycle" &&
              tokens[3+used] == "invalidate") begin
            s.same_kind = "invalidate";
          end else if (good && 2 + used < tokens.size() && tokens[2+used] == "same-cycle") begin
            good = 2 + used + 3 == tokens.size() && (tokens[3+used] == "tag" || tokens[3+used] == "lookup") &&
                op_ref(tokens[4+used], s.same_warp, s.same_index);
            s.same_kind = tokens[3+used];
          end else if (good && 2 + used < tokens.size()) begin
            s.resp = resp_of(tokens[2+used]);
            good = s.resp >= 0 && 3 + used == tokens.size();
          end
        end else if (s.kind == "other-store") begin
          s.line = (tokens.size() == 3) ? line_of(tokens[2]) : -1;
          good = s.line >= 0;
        end else if (s.kind == "rewrite") begin
          s.line = (tokens.size() == 4) ? line_of(tokens[2]) : -1;
          good = s.line >= 0;
          if (good) s.value = tokens[3].atoi();
        end else if (s.kind == "invalidate" || s.kind == "kill") begin
          good = tokens.size() == 2;
          if (s.kind == "kill") case_has_kill = 1;
        end else begin
          good = 0;
        end
        if (good) steps.push_back(s);
      end else if (tokens[0] == "expect" && tokens.size() >= 3) begin
        case_expect e = new();
        int used;
        e.text = trim(text);
        e.kind = tokens[1];
        if (e.kind == "load" || e.kind == "atomic") begin
          good = tokens.size() == 4 && op_ref(tokens[2], e.warp, e.index);
          e.dropped = tokens[3] == "dropped";
          e.value = tokens[3].atoi();
        end else if (e.kind == "memory") begin
          e.line = line_of(tokens[2]);
          good = tokens.size() == 4 && e.line >= 0;
          if (good) e.value = tokens[3].atoi();
        end else if (e.kind == "fault") begin
          good = tokens.size() == 3;
          case (tokens[2])
            "none": e.fault = 0;
            "data": e.fault = `CEU_FAULT_DATA;
            "exclusive-unsupported": e.fault = `CEU_FAULT_NO_EXCL;
            "retry-limit": e.fault = `CEU_FAULT_RETRY;
            default: good = 0;
          endcase
        end else if (e.kind == "no-transaction") begin
          used = txn_name(tokens, 2, e.txn, e.line);
          good = used != 0 && 2 + used == tokens.size();
        end else if (e.kind == "kill-done" && tokens[2] == "after") begin
          used = txn_name(tokens, 3, e.txn, e.line);
          good = used != 0 && 3 + used == tokens.size();
        end else begin
          good = 0;
        end
        if (good) expects.push_back(e);
      end else begin
        good = 0;
      end
      if (!good) begin
        fail($sformatf("%s line %0d: cannot parse '%s'", path, number, trim(text)));
        ok = 0;
      end
    end
    $fclose(fd);

    // Cross-check the references to operations
    foreach (steps[i]) begin
      if (steps[i].kind == "issue" && steps[i].index >= prog_count[steps[i].warp]) begin
        fail($sformatf("%s: '%s' names no operation", path, steps[i].text));
        ok = 0;
      end
    end
    if (case_name == "") begin
      fail($sformatf("%s: no case line", path));
      ok = 0;
    end
    if (expects.size() == 0) begin
      fail($sformatf("%s: no expect line", path));
      ok = 0;
    end
    return ok;
  endfunction

  // Operations of one run, fresh for every run
  function automatic void make_case_ops();
    int next_index[CaseWarps];
    case_ops.delete();
    foreach (prog_warp[i]) begin
      lsu_op op = new();
      int warp = prog_warp[i];
      op.warp = warp;
      op.index = next_index[warp]++;
      op.slot = warp;
      op.ctx = case_ctx;
      op.line = prog_line[i];
      op.full = prog_full[i];
      op.space = 0;
      op.size = `CEU_SIZE_B32;
      op.func = `CEU_ATOM_ADD;
      op.imm = 32'd0;
      op.dst = 8'(16 + 2 * op.index);
      op.exec = op.full ? 16'hFFFF : 16'h0001;
      op.opcode = (prog_kind[i] == "load") ? `CEU_OP_LD : (prog_kind[i] == "store") ? `CEU_OP_ST : `CEU_OP_ATOM;
      for (int c = 0; c < Channels; c++) begin
        op.src0[c] = op.exec[c] ? line_addr(op.line) + 32'(4 * c) : $urandom() | 32'h1;
        op.src1[c] = (c == 0) ? prog_value[i] : $urandom();
        op.src1_hi[c] = $urandom();
        op.src2[c] = $urandom();
        op.want_lo[c] = pattern_word(line_addr(op.line) + 32'(4 * c));
        op.want_hi[c] = 32'd0;
      end
      op.want_known = op.full ? 16'hFFFE : 16'h0000;
      op.allow_dropped = case_has_kill;
      foreach (expects[k]) begin
        case_expect e = expects[k];
        if (e.kind == "fault" && e.fault != 0) op.allow_dropped = 1;
        if ((e.kind == "load" || e.kind == "atomic") && e.warp == op.warp && e.index == op.index) begin
          if (e.dropped) op.allow_dropped = 1;
          else begin
            op.want_lo[0] = e.value;
            op.want_known[0] = 1;
          end
        end
      end
      case_ops.push_back(op);
    end
  endfunction

  function automatic lsu_op find_op(int warp, int index);
    foreach (case_ops[i]) if (case_ops[i].warp == warp && case_ops[i].index == index) return case_ops[i];
    return null;
  endfunction

  function automatic lsu_txn find_txn(string name);
    foreach (mem.all[i]) if (mem.all[i].name == name) return mem.all[i];
    return null;
  endfunction

  function automatic bit pending_names(string name);
    foreach (deferred[i]) if (deferred[i].txn == name) return 1;
    return 0;
  endfunction

  // First word of a line in a write burst, when the burst writes all of it
  function automatic bit write_word0(lsu_txn t, logic [31:0] addr, output logic [31:0] word);
    for (int beat = 0; beat <= t.len && beat < t.wdata.size(); beat++) begin
      if ((t.beat_addr(beat) & ~32'd31) == addr && t.wstrb[beat][3:0] == 4'hF) begin
        word = t.wdata[beat][31:0];
        return 1;
      end
    end
    return 0;
  endfunction

  // Name every new burst after the operation it serves
  function automatic void bind_fresh();
    while (mem.fresh.size() != 0) begin
      lsu_txn t = mem.fresh.pop_front();
      lsu_op best;
      string name;
      bit best_match = 0;
      foreach (case_ops[i]) begin
        lsu_op op = case_ops[i];
        bit match;
        logic [31:0] word;
        if (!op.accepted || op.retired || t.line_index(line_addr(op.line)) < 0) continue;
        if (!t.write && !t.excl && op.opcode == `CEU_OP_LD && !op.fill_bound) match = 1;
        else if (t.excl && op.opcode == `CEU_OP_ATOM) match = 1;
        else if (t.write && !t.excl && op.opcode == `CEU_OP_ST && !op.write_bound) begin
          match = 1;
          if (write_word0(t, line_addr(op.line), word) && word == op.src1[0] && !best_match) begin
            best = op;
            best_match = 1;
          end
        end
        if (match && !best_match && (best == null || op.accept_cycle < best.accept_cycle)) best = op;
      end
      if (best == null) begin
        name = $sformatf("unnamed %0d", t.handle);
      end else if (!t.write && !t.excl) begin
        name = $sformatf("fill %s", best.name());
        best.fill_bound = 1;
      end else if (!t.write) begin
        name = $sformatf("exread %s #%0d", best.name(), ++best.exreads);
      end else if (t.excl) begin
        name = $sformatf("exwrite %s #%0d", best.name(), ++best.exwrites);
      end else begin
        name = $sformatf("write %s", best.name());
        best.write_bound = 1;
      end
      t.name = name;
      if (best != null) t.op_key = best.key();
      note($sformatf("%s %s id %0d addr %h len %0d is '%s'", t.write ? "write" : "read", t.excl ? "(exclusive)" : "",
                     t.id, t.addr, t.len, name));
      if (t.user != 2'(case_ctx)) fail($sformatf("'%s' carries user %0d, not context %0d", name, t.user, case_ctx));
      else pass();
      foreach (steps[i]) if (steps[i].kind == "respond" && steps[i].txn == name && steps[i].resp >= 0) t.forced_resp = steps[i].resp;
      if (case_end_phase && pending_names(name)) t.held = 1;
    end
  endfunction

  // Give the unit time to issue a transaction before its step is deferred
  function automatic int settle(case_step s);
    return (cycle - s.first_try < TxnSettle) ? StepWait : StepDefer;
  endfunction

  function automatic int try_step(case_step s, int offset);
    lsu_op op;
    lsu_txn t;
    if (s.first_try < 0) s.first_try = cycle;
    case (s.kind)
      "issue": begin
        op = find_op(s.warp, s.index);
        if (!s.started) begin
          s.started = 1;
          s.start_cycle = cycle;
          if (!ctx_enabled(op.ctx)) begin
            note($sformatf("'%s' not presented: the context is not enabled", s.text));
            return StepDone;
          end
          queue_op(op);
        end
        if (op.accepted) return StepDone;
        if (cycle - s.start_cycle > IssuePatience) begin
          note($sformatf("'%s' not taken after %0d cycles, going on", s.text, IssuePatience));
          return StepDone;
        end
        return StepWait;
      end
      "perform": begin
        int index = -1;
        t = find_txn(s.txn);
        if (t == null || !t.issued) return settle(s);
        if (s.line >= 0) begin
          index = t.line_index(line_addr(s.line));
          if (index < 0) return settle(s);
          mem.perform_line(t, index);
        end else begin
          mem.perform_all(t);
        end
        return StepDone;
      end
      "respond": begin
        t = find_txn(s.txn);
        if (t == null || !t.issued) return settle(s);
        if (!s.started) begin
          longint earliest = 0;
          int last_beat;
          if (s.same_kind == "invalidate") begin
            earliest = cycle + 1 + offset;
            note($sformatf("'%s': response from cycle %0d, invalidation requested at cycle %0d", s.text, earliest + 1,
                           cycle + InvalLead));
          end else if (s.same_kind != "") begin
            op = find_op(s.same_warp, s.same_index);
            if (op == null || !op.accepted) begin
              if (cycle - s.first_try > StepPatience) begin
                note($sformatf("'%s': %0d.%0d never taken, responding now", s.text, s.same_warp, s.same_index));
              end else begin
                return StepWait;
              end
            end else begin
              earliest = op.accept_cycle + 1 + offset;
              if (earliest <= cycle) note($sformatf("'%s': offset %0d already past", s.text, offset));
              else note($sformatf("'%s': response from cycle %0d, %0d.%0d taken at cycle %0d", s.text, earliest + 1,
                                  s.same_warp, s.same_index, op.accept_cycle));
            end
          end
          if (s.resp >= 0) begin
            t.forced_resp = s.resp;
            if (t.performed) t.resp = 2'(s.resp);
          end
          last_beat = (s.line >= 0) ? t.line_last_beat(t.line_index(line_addr(s.line))) : -1;
          mem.request_response(t, earliest, s.same_kind != "", last_beat);
          s.started = 1;
          s.start_cycle = cycle;
        end

        // Request the invalidation a fixed time after the response was scheduled
        if (s.same_kind == "invalidate") begin
          if (!s.inval_sent && cycle - s.start_cycle >= InvalLead) begin
            inval_req[case_ctx] <= 1'b1;
            s.inval_sent = 1;
            s.inval_cycle = cycle;
          end
          if (s.inval_sent && cycle - s.inval_cycle >= 2 && !lsu_inval_busy[case_ctx] &&
              (t.responded || t.beats_sent > t.respond_last))
            return StepDone;
        end else if (t.responded || t.beats_sent > t.respond_last) begin
          return StepDone;
        end
        if (cycle - s.start_cycle > StepPatience) begin
          note($sformatf("'%s' not taken after %0d cycles, going on", s.text, StepPatience));
          return StepDone;
        end
        return StepWait;
      end
      "other-store": begin
        mem.clear_monitor(line_addr(s.line));
        return StepDone;
      end
      "rewrite": begin
        mem.write_word(line_addr(s.line), s.value);
        mem.clear_monitor(line_addr(s.line));
        return StepDone;
      end
      "invalidate": begin
        if (!s.started) begin
          s.started = 1;
          s.start_cycle = cycle;
          inval_req[case_ctx] <= 1'b1;
          return StepWait;
        end
        if (cycle - s.start_cycle >= 2 && !lsu_inval_busy[case_ctx]) return StepDone;
        if (cycle - s.start_cycle > StepPatience) begin
          fail($sformatf("'%s': invalidation still busy after %0d cycles", s.text, StepPatience));
          return StepDone;
        end
        return StepWait;
      end
      default: begin
        if (ctx_q[case_ctx] == `CEU_CTX_ENABLED) ctx_q[case_ctx] = `CEU_CTX_DRAINING;
        return StepDone;
      end
    endcase
  endfunction

  // Load each cached line through the unit, served by memory
  task automatic run_prelude(output bit hung);
    longint start = cycle;
    hung = 0;
    for (int line = 0; line < 2; line++) begin
      lsu_op op;
      if (!case_cached[line]) continue;
      op = new();
      op.warp = -1;
      op.slot = PreludeSlot;
      op.ctx = case_ctx;
      op.opcode = `CEU_OP_LD;
      op.size = `CEU_SIZE_B32;
      op.dst = 8'(8 + 2 * line);
      op.exec = 16'h0001;
      op.src0[0] = line_addr(line);
      op.imm = 0;
      op.want_lo[0] = case_memory[line];
      op.want_known = 16'h0001;
      queue_op(op);
      while (!op.retired || !quiet()) begin
        step_cycle();
        if (mem.fresh.size() != 0) void'(mem.fresh.pop_front());
        if (cycle - start > CaseRunLimit) begin
          fail($sformatf("watchdog: the load that makes line %s cached did not finish", line ? "B" : "A"));
          hung = 1;
          return;
        end
      end
    end
  endtask

  function automatic void log_deferred(string why);
    foreach (deferred[i]) note($sformatf("step %s: '%s'", why, deferred[i].text));
  endfunction

  task automatic run_steps(int offset, output bit hung);
    int next = 0;
    case_step active;
    longint start = cycle;
    int quiet_count = 0;
    int result;
    hung = 0;
    deferred.delete();
    case_end_phase = 0;
    mem.free_mode = 0;
    forever begin
      step_cycle();
      bind_fresh();

      // Deferred steps, in their listed order
      while (deferred.size() != 0) begin
        result = try_step(deferred[0], offset);
        if (result != StepDone) break;
        note($sformatf("deferred step applied: '%s'", deferred[0].text));
        void'(deferred.pop_front());
      end

      // The listed order
      if (active != null) begin
        result = try_step(active, offset);
        if (result == StepDone) active = null;
        else if (result == StepDefer) begin
          note($sformatf("step deferred: '%s'", active.text));
          deferred.push_back(active);
          active = null;
        end
      end
      while (active == null && next < steps.size()) begin
        case_step s = steps[next++];
        result = try_step(s, offset);
        if (result == StepWait) active = s;
        else if (result == StepDefer) begin
          note($sformatf("step deferred: '%s'", s.text));
          deferred.push_back(s);
        end
      end

      // After the last step, serve everything no deferred step waits for
      if (active == null && next == steps.size()) begin
        if (!case_end_phase) note("every step applied, memory now serves the rest freely");
        case_end_phase = 1;
        mem.free_mode = 1;
        foreach (mem.all[i]) if (!pending_names(mem.all[i].name)) mem.release_txn(mem.all[i]);
        for (int s = 0; s < Slots; s++) begin
          while (slot_queue[s].size() != 0 && !ctx_enabled(slot_queue[s][0].ctx)) begin
            note($sformatf("%s not presented: the context is not enabled", slot_queue[s][0].name()));
            void'(slot_queue[s].pop_front());
          end
        end
        quiet_count = quiet() ? quiet_count + 1 : 0;
        if (quiet_count >= QuietCycles) break;
        if (deferred.size() != 0 && cycle - last_progress > StepPatience) begin
          note($sformatf("step dropped: '%s'", deferred[0].text));
          void'(deferred.pop_front());
          last_progress = cycle;
        end
      end

      if (cycle - start > CaseRunLimit) begin
        fail($sformatf("watchdog: run did not finish within %0d cycles (%0d of %0d steps, %0d deferred, %0d bursts open)",
                       CaseRunLimit, next, steps.size(), deferred.size(), mem.outstanding_count()));
        hung = 1;
        return;
      end
    end
    log_deferred("dropped, its transaction never came");
  endtask

  function automatic void check_expects();
    foreach (expects[i]) begin
      case_expect e = expects[i];
      lsu_op op;
      lsu_txn t;
      string what = e.text;
      case (e.kind)
        "load", "atomic": begin
          op = find_op(e.warp, e.index);
          if (op == null || !op.accepted) fail($sformatf("'%s': the operation was never taken", what));
          else if (!op.retired) fail($sformatf("'%s': the operation never retired", what));
          else if (e.dropped) begin
            if (op.written_lo != 0 || op.reported != 0) fail($sformatf("'%s': the register was written", what));
            else if (!op.faulted) fail($sformatf("'%s': retired without the fault bit", what));
            else pass();
          end else if (op.faulted || !op.written_lo[0]) begin
            fail($sformatf("'%s': no register write (fault %0d, code %0d)", what, op.faulted, op.code));
          end else if (rf[op.dst_pa[10:9]][op.dst_pa[8:0]][31:0] !== e.value) begin
            fail($sformatf("'%s': register holds %0d", what, rf[op.dst_pa[10:9]][op.dst_pa[8:0]][31:0]));
          end else pass();
        end
        "memory": begin
          logic [31:0] word = mem.read_word(line_addr(e.line));
          if (word !== e.value) fail($sformatf("'%s': memory holds %0d", what, word));
          else pass();
        end
        "fault": begin
          int got = first_fault[case_ctx] < 0 ? 0 : first_fault[case_ctx];
          if (got != e.fault) fail($sformatf("'%s': the first fault code is %0d, expected %0d", what, got, e.fault));
          else pass();
        end
        "no-transaction": begin
          if (find_txn(e.txn) != null) fail($sformatf("'%s': it appeared", what));
          else pass();
        end
        default: begin
          t = find_txn(e.txn);
          if (kill_done_cycle[case_ctx] < 0) fail($sformatf("'%s': kill-done never came", what));
          else if (t == null || !t.responded) fail($sformatf("'%s': the transaction was never answered", what));
          else if (kill_done_cycle[case_ctx] <= t.respond_cycle)
            fail($sformatf("'%s': kill-done at cycle %0d, response at %0d", what, kill_done_cycle[case_ctx], t.respond_cycle));
          else pass();
        end
      endcase
    end

    // Words other than the first keep their initial pattern
    for (int line = 0; line < 2; line++) begin
      for (int w = 1; w < 16; w++) begin
        logic [31:0] addr = line_addr(line) + 32'(4 * w);
        if (mem.read_word(addr) !== pattern_word(addr))
          fail($sformatf("memory word %h changed to %h by no operation of the case", addr, mem.read_word(addr)));
      end
    end
    pass();
  endfunction

  task automatic run_case(string path);
    int runs;
    bit hung;
    if (!parse_case(path)) return;
    runs = 1;
    foreach (steps[i]) if (steps[i].same_kind != "") runs = SweepSpan;
    note($sformatf("case %s: %0d operations, %0d steps, %0d expectations, %0d run(s)", case_name, prog_warp.size(),
                   steps.size(), expects.size(), runs));
    for (int offset = 0; offset < runs; offset++) begin
      int errors_before = errors;
      note($sformatf("case %s: run %0d, response offset %0d", case_name, offset, offset));
      configure(case_retry);
      mem.exclusive_slave = case_exclusive;
      mem.free_mode = 1;
      mem.clear_odds = 0;
      mem.mem.delete();
      for (int line = 0; line < 2; line++) mem.write_word(line_addr(line), case_memory[line]);
      apply_reset(4);
      foreach (steps[i]) begin
        steps[i].started = 0;
        steps[i].first_try = -1;
        steps[i].inval_sent = 0;
      end
      make_case_ops();
      enable_contexts(4'(1 << case_ctx));
      if (abort_run) return;
      run_prelude(hung);
      if (hung) return;
      run_steps(offset, hung);
      if (hung) return;
      check_expects();
      check_balance();
      note($sformatf("case %s: run %0d %s", case_name, offset, errors == errors_before ? "passed" : "failed"));
    end
  endtask
