// Memory reference for loads, stores and atomics

// The order between warps is free, apart from each warp's own program order
// and the rules of the load-store ordering document, so every memory word is
// checked against every outcome that some order allows, not against one
// order. The checks accept these outcomes:
//
// * A word written during an epoch (the time between two settle points, at
//   which the test has no memory instruction in flight) must end at a value
//   that some interleaving of the warps' writes reaches. Each warp's writes
//   and atomics keep their program order, and the channels of one
//   instruction keep channel order. An atomic fits at a point of the
//   interleaving only where the word equals the value it returned. A write of
//   an instruction that was dropped or faulted may be left out.
// * Each loaded byte must be the latest earlier write of the loading warp to
//   that byte (or the value at the start of the epoch when there is none), or
//   any write of another warp to it in the same epoch. Bytes are checked one
//   by one, so a load that mixes bytes of two other warps' writes to one word
//   is accepted.
// * At a settle point, global words are compared with the memory model's
//   backing store, and the SLM words take every final value that the epoch
//   allows. SLM never enabled holds any value. Enabling a context zeroes its
//   window.

typedef struct {
  int warp;
  longint order;
  bit atomic;
  bit optional;
  logic [3:0] mask;
  logic [31:0] value;
  logic [3:0] func;
  logic [31:0] src1;
  logic [31:0] src2;
  bit old_valid;
  logic [31:0] old;
} ceu_mem_write_t;

typedef struct {
  int warp;
  longint order;
  logic [3:0] mask;
  logic [31:0] value;
  string where;
} ceu_mem_read_t;

typedef struct {
  logic [31:0] value;
  logic [3:0] known;
} ceu_mem_state_t;

class ceu_mem_ref;

  logic [31:0] slm_base[4];
  logic [31:0] slm_limit[4];

  // Values a word can hold at the start of the epoch; an SLM word with no entry holds any value
  ceu_mem_state_t start[longint][$];
  ceu_mem_write_t writes[longint][$];
  ceu_mem_read_t reads[longint][$];

  // 128-byte global regions each context has accessed, for the AXI user check
  bit regions[4][logic [31:0]];

  string errors[$];
  int budget;
  longint unsigned words_settled;
  longint unsigned reads_checked;
  longint unsigned atomics_logged;
  longint unsigned words_open;

  // Search state of one word
  ceu_mem_write_t order_events[$];
  int order_first[$];
  int order_count[$];
  bit order_seen[string];
  ceu_mem_state_t order_finals[$];
  int order_steps;
  bit order_overflow;

  function new();
    foreach (slm_base[c]) begin
      slm_base[c]  = 0;
      slm_limit[c] = 0;
    end
    budget = 200000;
  endfunction

  static function longint key(bit space, logic [31:0] addr);
    return {31'd0, space, addr[31:2], 2'b00};
  endfunction

  static function string key_name(longint word_key);
    return $sformatf("%s %h", word_key[32] ? "SLM" : "global", word_key[31:0]);
  endfunction

  static function int size_bytes(logic [2:0] size);
    case (size)
      `CEU_SIZE_U8, `CEU_SIZE_S8: return 1;
      `CEU_SIZE_U16, `CEU_SIZE_S16: return 2;
      `CEU_SIZE_B32: return 4;
      default: return 8;
    endcase
  endfunction

  // Window of a context, empty when the base is not below the limit
  function logic [31:0] window_bytes(int ctx);
    return (slm_base[ctx] < slm_limit[ctx]) ? slm_limit[ctx] - slm_base[ctx] : 0;
  endfunction

  function void set_window(int ctx, logic [31:0] base, logic [31:0] limit);
    slm_base[ctx]  = base;
    slm_limit[ctx] = limit;
  endfunction

  // Enabling a context zeroes its window
  function void zero_window(int ctx);
    ceu_mem_state_t zero;
    zero.value = 0;
    zero.known = 4'hF;
    for (logic [31:0] a = slm_base[ctx]; a < slm_limit[ctx]; a += 4) begin
      start[key(1, a)] = {zero};
      writes.delete(key(1, a));
      reads.delete(key(1, a));
    end
  endfunction

  // Initial global contents placed by the test
  function void preload(logic [31:0] addr, logic [31:0] word);
    ceu_mem_state_t state;
    state.value = word;
    state.known = 4'hF;
    start[key(0, addr)] = {state};
  endfunction

  // Another agent rewrites a global word during the epoch; reads may see either value
  function void rewrite(logic [31:0] addr, logic [31:0] word);
    ceu_mem_state_t state;
    ceu_mem_state_t states[$];
    starts(key(0, addr), states);
    state.value = word;
    state.known = 4'hF;
    states.push_back(state);
    start[key(0, addr)] = states;
  endfunction

  function void touch(int ctx, logic [31:0] addr);
    regions[ctx][addr & ~32'h7F] = 1;
  endfunction

  function void starts(longint word_key, output ceu_mem_state_t states[$]);
    ceu_mem_state_t zero;
    states = {};
    if (start.exists(word_key)) states = start[word_key];
    else if (!word_key[32]) begin
      zero.value = 0;
      zero.known = 4'hF;
      states.push_back(zero);
    end
  endfunction

  // Result of an atomic operation on one word
  static function logic [31:0] atomic_op(logic [3:0] func, logic [31:0] old, logic [31:0] src1,
                                         logic [31:0] src2);
    logic [63:0] wide;
    case (func)
      `CEU_ATOM_ADD: return old + src1;
      `CEU_ATOM_MIN: return ($signed(old) < $signed(src1)) ? old : src1;
      `CEU_ATOM_MAX: return ($signed(old) > $signed(src1)) ? old : src1;
      `CEU_ATOM_MINU: return (old < src1) ? old : src1;
      `CEU_ATOM_MAXU: return (old > src1) ? old : src1;
      `CEU_ATOM_AND: return old & src1;
      `CEU_ATOM_OR: return old | src1;
      `CEU_ATOM_XOR: return old ^ src1;
      `CEU_ATOM_XCHG: return src1;
      `CEU_ATOM_CAS: return (old == src1) ? src2 : old;
      `CEU_ATOM_FADD: begin
        wide = ceu_fp::add(CEU_FMT_S, 64'(old), 64'(src1));
        return wide[31:0];
      end
      `CEU_ATOM_FMIN: begin
        wide = ceu_fp::min_max(CEU_FMT_S, 64'(old), 64'(src1), 1'b0);
        return wide[31:0];
      end
      default: begin
        wide = ceu_fp::min_max(CEU_FMT_S, 64'(old), 64'(src1), 1'b1);
        return wide[31:0];
      end
    endcase
  endfunction

  // Record one channel's effect on one word
  function void log_store(int warp, longint order, longint word_key, logic [3:0] mask,
                          logic [31:0] value, bit optional);
    ceu_mem_write_t w;
    w.warp = warp;
    w.order = order;
    w.atomic = 0;
    w.optional = optional;
    w.mask = mask;
    w.value = value;
    w.func = 0;
    w.src1 = 0;
    w.src2 = 0;
    w.old_valid = 0;
    w.old = 0;
    writes[word_key].push_back(w);
  endfunction

  function void log_atomic(int warp, longint order, longint word_key, logic [3:0] func,
                           logic [31:0] src1, logic [31:0] src2, bit old_valid, logic [31:0] old,
                           bit optional);
    ceu_mem_write_t w;
    w.warp = warp;
    w.order = order;
    w.atomic = 1;
    w.optional = optional;
    w.mask = 4'hF;
    w.value = old_valid ? atomic_op(func, old, src1, src2) : 32'd0;
    w.func = func;
    w.src1 = src1;
    w.src2 = src2;
    w.old_valid = old_valid;
    w.old = old;
    writes[word_key].push_back(w);
    atomics_logged++;
  endfunction

  function void log_read(int warp, longint order, longint word_key, logic [3:0] mask,
                         logic [31:0] value, string where);
    ceu_mem_read_t r;
    r.warp = warp;
    r.order = order;
    r.mask = mask;
    r.value = value;
    r.where = where;
    reads[word_key].push_back(r);
  endfunction

  // ------------------------------------------------------------------
  // Settle points
  // ------------------------------------------------------------------

  // Every global word of every line that the epoch or a preload touched, for the caller to
  // read back from memory
  function void global_keys(output longint keys[$]);
    bit lines[longint];
    keys = {};
    foreach (writes[k]) if (!k[32]) lines[k & ~longint'(63)] = 1;
    foreach (reads[k]) if (!k[32]) lines[k & ~longint'(63)] = 1;
    foreach (start[k]) if (!k[32]) lines[k & ~longint'(63)] = 1;
    foreach (lines[line]) for (int w = 0; w < 16; w++) keys.push_back(line + 4 * w);
  endfunction

  // Close the epoch: check every read, and every written word against its final value
  // (actual_known set: the value in memory now), then start a new epoch
  function void settle(longint global_actual[longint]);
    longint keys[$];
    ceu_mem_state_t states[$];
    ceu_mem_write_t list[$];
    foreach (reads[k]) check_reads(k);

    // Global words that nothing wrote keep their value
    foreach (global_actual[k]) begin
      if (writes.exists(k)) continue;
      begin
        bit kept = 0;
        starts(k, states);
        foreach (states[s]) if (states[s].value == global_actual[k]) kept = 1;
        if (!kept)
          errors.push_back($sformatf("%s: memory holds %h, but no write of this epoch went there (%h before)",
                                     key_name(k), global_actual[k], states[0].value));
        if (global_actual[k] != 0 || start.exists(k)) begin
          states = {states[0]};
          states[0].value = global_actual[k];
          start[k] = states;
        end
      end
    end

    foreach (writes[k]) keys.push_back(k);
    foreach (keys[i]) begin
      longint k = keys[i];
      bit open_value = 0;
      words_settled++;

      // A dropped atomic that returned nothing may or may not have landed, and its value is not
      // known, so the word is not checked and holds any value (SLM) or what memory holds (global)
      list = writes[k];
      foreach (list[j]) if (list[j].atomic && !list[j].old_valid) open_value = 1;
      if (open_value) begin
        words_open++;
        if (k[32]) start.delete(k);
        else begin
          ceu_mem_state_t actual;
          actual.value = global_actual.exists(k) ? global_actual[k] : 32'd0;
          actual.known = 4'hF;
          start[k] = {actual};
        end
        continue;
      end
      finals(k);
      if (order_overflow) begin
        errors.push_back($sformatf("%s: the order of %0d writes was not decided in %0d steps",
                                   key_name(k), writes[k].size(), budget));
        start.delete(k);
        continue;
      end
      if (!k[32]) begin
        ceu_mem_state_t actual;
        bit found = 0;
        actual.value = global_actual.exists(k) ? global_actual[k] : 32'd0;
        actual.known = 4'hF;
        foreach (order_finals[f])
        if (((order_finals[f].value ^ actual.value) & byte_mask(order_finals[f].known)) == 0)
          found = 1;
        if (!found)
          errors.push_back($sformatf("%s: memory holds %h, which no order of %0d writes reaches%s",
                                     key_name(k), actual.value, writes[k].size(),
                                     finals_text()));
        start[k] = {actual};
      end else begin
        bit partial = 0;
        foreach (order_finals[f]) if (order_finals[f].known != 4'hF) partial = 1;
        if (order_finals.size() == 0)
          errors.push_back($sformatf("%s: no order of %0d writes fits the atomics' returns%s",
                                     key_name(k), writes[k].size(), write_text(k)));
        if (partial || order_finals.size() == 0) start.delete(k);
        else start[k] = order_finals;
      end
    end
    writes.delete();
    reads.delete();
  endfunction

  static function logic [31:0] byte_mask(logic [3:0] mask);
    logic [31:0] bits;
    for (int b = 0; b < 4; b++) bits[8*b+:8] = {8{mask[b]}};
    return bits;
  endfunction

  function string finals_text();
    string text = ", reachable:";
    foreach (order_finals[f]) begin
      if (f == 8) begin
        text = {text, " ..."};
        break;
      end
      text = {text, $sformatf(" %h", order_finals[f].value)};
    end
    return text;
  endfunction

  function string write_text(longint k);
    string text = "";
    ceu_mem_write_t list[$] = writes[k];
    foreach (list[i]) begin
      ceu_mem_write_t w = list[i];
      if (i == 12) begin
        text = {text, " ..."};
        break;
      end
      if (w.atomic)
        text = {text, $sformatf(" [warp %0d #%0d atom %0d src %h old %h%s]", w.warp, w.order,
                                w.func, w.src1, w.old, w.old_valid ? "" : "?")};
      else
        text = {text, $sformatf(" [warp %0d #%0d store %h mask %b]", w.warp, w.order, w.value,
                                w.mask)};
    end
    return text;
  endfunction

  // Final values that some interleaving of the epoch's writes reaches
  function void finals(longint k);
    ceu_mem_state_t states[$];
    int warps[$];
    int idx[];
    ceu_mem_write_t list[$] = writes[k];
    order_events = {};
    order_first = {};
    order_count = {};
    order_seen.delete();
    order_finals = {};
    order_steps = 0;
    order_overflow = 0;

    // Group by warp, each in program order
    foreach (list[i]) begin
      bit known = 0;
      foreach (warps[w]) if (warps[w] == list[i].warp) known = 1;
      if (!known) warps.push_back(list[i].warp);
    end
    foreach (warps[w]) begin
      ceu_mem_write_t own[$];
      foreach (list[i]) if (list[i].warp == warps[w]) own.push_back(list[i]);
      own.sort(x) with (x.order);
      order_first.push_back(order_events.size());
      order_count.push_back(own.size());
      foreach (own[i]) order_events.push_back(own[i]);
    end

    idx = new[warps.size()];
    foreach (idx[w]) idx[w] = 0;
    starts(k, states);
    if (states.size() == 0) begin
      ceu_mem_state_t unknown;
      unknown.value = 0;
      unknown.known = 0;
      states.push_back(unknown);
    end
    foreach (states[s]) explore(idx, states[s].value, states[s].known);
  endfunction

  function void explore(int idx[], logic [31:0] current, logic [3:0] known);
    string state_key = $sformatf("%h/%h", current, known);
    bit done = 1;
    if (order_overflow) return;
    order_steps++;
    if (order_steps > budget) begin
      order_overflow = 1;
      return;
    end
    foreach (idx[w]) state_key = {state_key, $sformatf(",%0d", idx[w])};
    if (order_seen.exists(state_key)) return;
    order_seen[state_key] = 1;

    foreach (idx[w]) begin
      ceu_mem_write_t e;
      int next[];
      logic [31:0] value;
      logic [3:0] value_known;
      if (idx[w] >= order_count[w]) continue;
      done = 0;
      e = order_events[order_first[w]+idx[w]];
      next = idx;
      next[w]++;
      if (e.optional) explore(next, current, known);
      if (e.atomic) begin
        if (e.old_valid) begin
          if (((current ^ e.old) & byte_mask(known)) != 0) continue;
          value = atomic_op(e.func, e.old, e.src1, e.src2);
          value_known = 4'hF;
        end else begin
          value = atomic_op(e.func, current, e.src1, e.src2);
          value_known = (known == 4'hF) ? 4'hF : 4'h0;
        end
      end else begin
        value = (current & ~byte_mask(e.mask)) | (e.value & byte_mask(e.mask));
        value_known = known | e.mask;
      end
      explore(next, value, value_known);
    end

    if (done) begin
      ceu_mem_state_t final_state;
      foreach (order_finals[f])
      if (order_finals[f].value == current && order_finals[f].known == known) return;
      final_state.value = current;
      final_state.known = known;
      order_finals.push_back(final_state);
    end
  endfunction

  // Every loaded byte against the writes that may have landed before it
  function void check_reads(longint k);
    ceu_mem_state_t states[$];
    ceu_mem_read_t list[$] = reads[k];
    ceu_mem_write_t written[$];
    if (writes.exists(k)) written = writes[k];
    starts(k, states);
    foreach (list[i]) begin
      ceu_mem_read_t r = list[i];
      reads_checked++;
      for (int b = 0; b < 4; b++) begin
        logic [7:0] seen = r.value[8*b+:8];
        bit any = 0;
        bit ok = 0;
        bit closed = 0;
        ceu_mem_write_t own[$];
        string allowed = "";
        if (!r.mask[b]) continue;

        // Own writes, latest first, down to the first that certainly landed
        foreach (written[i2])
        if (written[i2].warp == r.warp && written[i2].order < r.order && written[i2].mask[b])
          own.push_back(written[i2]);
        own.rsort(x) with (x.order);
        foreach (own[j]) begin
          if (own[j].atomic && !own[j].old_valid) any = 1;
          else begin
            if (own[j].value[8*b+:8] == seen) ok = 1;
            allowed = {allowed, $sformatf(" %h", own[j].value[8*b+:8])};
          end
          if (!own[j].optional) begin
            closed = 1;
            break;
          end
        end
        if (!closed) begin
          if (states.size() == 0) any = 1;
          foreach (states[s]) begin
            if (!states[s].known[b]) any = 1;
            else if (states[s].value[8*b+:8] == seen) ok = 1;
            allowed = {allowed, $sformatf(" %h", states[s].value[8*b+:8])};
          end
        end

        // Any write of another warp
        foreach (written[i2]) begin
          ceu_mem_write_t w = written[i2];
          if (w.warp == r.warp || !w.mask[b]) continue;
          if (w.atomic && !w.old_valid) any = 1;
          else begin
            if (w.value[8*b+:8] == seen) ok = 1;
            allowed = {allowed, $sformatf(" %h", w.value[8*b+:8])};
          end
        end
        if (!(ok || any))
          errors.push_back($sformatf("%s: byte %0d of %s read %h, allowed%s", r.where, b,
                                     key_name(k), seen, allowed));
      end
    end
  endfunction

endclass
