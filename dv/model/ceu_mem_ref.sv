// Memory reference for loads, stores and atomics

// The order between warps is free, apart from each warp's own program order
// and the rules of the load-store ordering document, so every memory word is
// checked against every outcome that some order allows, not against one
// order. The unit of the search is an aligned 8-byte pair of words, because an
// aligned access of one channel, b64 included, is single-copy atomic. The
// checks accept these outcomes:
//
// * The writes of an epoch (the time between two settle points, at which the
//   test has no memory instruction in flight) to a pair are placed in one
//   interleaving. Each warp's writes keep their program order, and the
//   channels of one instruction on the pair form one step in channel order
//   that no other write enters. An atomic channel fits only where its word
//   equals the value it returned. A step of an instruction that was dropped
//   or faulted may be left out, so an abandoned atomic leaves its word at the
//   old value or at the value after the whole atomic. A store or atomic that
//   a drain ended is required all the same once a younger instruction of its
//   own warp faults precisely, because older instructions complete.
// * A load must see a state of the pair that some interleaving passes
//   through, after every step of its own warp that comes before it in
//   program order and before every later one. Its bytes are compared as a
//   whole, so a load that mixes bytes of two writes that each covered them is
//   refused.
// * At a settle point, global words are compared with the memory model's
//   backing store, and the SLM words take every final value that the epoch
//   allows. SLM never enabled holds any value. Enabling a context zeroes its
//   window.
//
// The order of an access is its instruction's position in the warp times 32
// plus its channel.

typedef struct {
  int warp;
  longint order;
  bit atomic;
  bit optional;
  // Left out by a drain, so a later precise fault of its warp can require it
  bit drained;
  logic [3:0] mask;
  logic [31:0] value;
  logic [3:0] func;
  logic [31:0] src1;
  logic [31:0] src2;
  bit old_valid;
  logic [31:0] old;
  // Upper word of its pair, set when a pair is searched
  bit half;
} ceu_mem_write_t;

typedef struct {
  int warp;
  longint order;
  logic [3:0] mask;
  logic [31:0] value;
  string where;
  // Bytes and value in the pair of words, when a pair is searched
  logic [7:0] pair_mask;
  logic [63:0] pair_value;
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

  // Search state of one pair: every writing warp's steps in program order, each step a run
  // of events, and the states seen at each warp's step count
  ceu_mem_write_t order_events[$];
  int step_first[$];
  int step_size[$];
  bit step_optional[$];
  longint step_order[$];
  int warp_ids[$];
  int warp_first[$];
  int warp_steps[$];
  bit order_seen[string];
  logic [71:0] order_finals[$];
  bit seen_at[int][int][logic [71:0]];
  bit seen_any[logic [71:0]];
  bit record_seen;
  longint settle_actual[longint];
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
                          logic [31:0] value, bit optional, bit drained = 0);
    ceu_mem_write_t w;
    w.warp = warp;
    w.order = order;
    w.atomic = 0;
    w.optional = optional;
    w.drained = drained;
    w.mask = mask;
    w.value = value;
    w.func = 0;
    w.src1 = 0;
    w.src2 = 0;
    w.old_valid = 0;
    w.old = 0;
    w.half = 0;
    writes[word_key].push_back(w);
  endfunction

  function void log_atomic(int warp, longint order, longint word_key, logic [3:0] func,
                           logic [31:0] src1, logic [31:0] src2, bit old_valid, logic [31:0] old,
                           bit optional, bit drained = 0);
    ceu_mem_write_t w;
    w.warp = warp;
    w.order = order;
    w.atomic = 1;
    w.optional = optional;
    w.drained = drained;
    w.mask = 4'hF;
    w.value = old_valid ? atomic_op(func, old, src1, src2) : 32'd0;
    w.func = func;
    w.src1 = src1;
    w.src2 = src2;
    w.old_valid = old_valid;
    w.old = old;
    w.half = 0;
    writes[word_key].push_back(w);
    atomics_logged++;
  endfunction

  // A precise fault of a warp: its stores and atomics that a drain ended are older than the
  // fault, so each must have taken effect
  function int require_drained(int warp);
    int required = 0;
    foreach (writes[k, i])
    if (writes[k][i].warp == warp && writes[k][i].drained) begin
      writes[k][i].optional = 0;
      writes[k][i].drained = 0;
      required++;
    end
    return required;
  endfunction

  function void log_read(int warp, longint order, longint word_key, logic [3:0] mask,
                         logic [31:0] value, string where);
    ceu_mem_read_t r;
    r.warp = warp;
    r.order = order;
    r.mask = mask;
    r.value = value;
    r.where = where;
    r.pair_mask = 0;
    r.pair_value = 0;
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
  // (global_actual: the value in memory now), then start a new epoch
  function void settle(longint global_actual[longint]);
    ceu_mem_state_t states[$];
    bit pairs[longint];

    foreach (writes[k]) pairs[k & ~longint'(7)] = 1;
    foreach (reads[k]) pairs[k & ~longint'(7)] = 1;
    settle_actual = global_actual;
    foreach (pairs[pair]) settle_pair(pair);

    // Global words of pairs that nothing wrote keep their value, and loads of the epoch
    // may still have seen an older one
    foreach (global_actual[k]) begin
      if (writes.exists(k) || writes.exists(k ^ 4)) continue;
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
    writes.delete();
    reads.delete();
  endfunction

  // Search one pair, check its loads, and settle its written words
  function void settle_pair(longint pair);
    ceu_mem_read_t loads[$];
    build_steps(pair);
    pair_reads(pair, loads);
    record_seen = loads.size() > 0;
    search(pair);
    if (order_overflow) begin
      errors.push_back($sformatf("%s: the order of %0d steps was not decided in %0d steps",
                                 key_name(pair), step_first.size(), budget));
      start.delete(pair);
      start.delete(pair + 4);
      return;
    end
    foreach (loads[i]) check_read(pair, loads[i]);
    for (int half = 0; half < 2; half++) begin
      longint k = pair + 4 * half;
      if (writes.exists(k)) settle_word(k, half);
    end

    // The unwritten word of a written global pair was compared with the pair
    for (int half = 0; half < 2; half++) begin
      longint k = pair + 4 * half;
      ceu_mem_state_t actual;
      if (k[32] || writes.exists(k) || !writes.exists(k ^ 4)) continue;
      actual.value = settle_actual.exists(k) ? settle_actual[k] : 32'd0;
      actual.known = 4'hF;
      if (actual.value != 0 || start.exists(k)) start[k] = {actual};
    end
  endfunction

  function void settle_word(longint k, int half);
    words_settled++;
    if (!k[32]) begin
      ceu_mem_state_t actual;
      logic [63:0] pair_value;
      bit found = 0;
      longint other = k ^ 4;
      pair_value[32*half+:32] = settle_actual.exists(k) ? settle_actual[k] : 32'd0;
      pair_value[32*(1-half)+:32] = settle_actual.exists(other) ? settle_actual[other] : 32'd0;
      foreach (order_finals[f])
      if (((order_finals[f][63:0] ^ pair_value) & byte_mask8(order_finals[f][71:64])) == 0)
        found = 1;
      if (!found)
        errors.push_back($sformatf("%s: memory holds %h (pair %h), which no order of %0d steps reaches%s",
                                   key_name(k), pair_value[32*half+:32], pair_value,
                                   step_first.size(), finals_text()));
      actual.value = pair_value[32*half+:32];
      actual.known = 4'hF;
      start[k] = {actual};
    end else begin
      ceu_mem_state_t values[$];
      bit partial = 0;
      if (order_finals.size() == 0)
        errors.push_back($sformatf("%s: no order of %0d steps fits the atomics' returns%s",
                                   key_name(k), step_first.size(), write_text(k)));
      foreach (order_finals[f]) begin
        ceu_mem_state_t state;
        bit known_before = 0;
        state.value = order_finals[f][32*half+:32];
        state.known = order_finals[f][64+4*half+:4];
        if (state.known != 4'hF) partial = 1;
        foreach (values[v])
        if (values[v].value == state.value && values[v].known == state.known) known_before = 1;
        if (!known_before) values.push_back(state);
      end
      if (partial) words_open++;
      if (partial || values.size() == 0) start.delete(k);
      else start[k] = values;
    end
  endfunction

  static function logic [31:0] byte_mask(logic [3:0] mask);
    logic [31:0] bits;
    for (int b = 0; b < 4; b++) bits[8*b+:8] = {8{mask[b]}};
    return bits;
  endfunction

  static function logic [63:0] byte_mask8(logic [7:0] mask);
    return {byte_mask(mask[7:4]), byte_mask(mask[3:0])};
  endfunction

  function string finals_text();
    string text = ", reachable pairs:";
    foreach (order_finals[f]) begin
      if (f == 8) begin
        text = {text, " ..."};
        break;
      end
      text = {text, $sformatf(" %h/%h", order_finals[f][63:0], order_finals[f][71:64])};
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

  // Group the pair's writes by warp, and each warp's by instruction, in program order
  function void build_steps(longint pair);
    ceu_mem_write_t list[$];
    order_events = {};
    step_first = {};
    step_size = {};
    step_optional = {};
    step_order = {};
    warp_ids = {};
    warp_first = {};
    warp_steps = {};
    for (int half = 0; half < 2; half++) begin
      longint k = pair + 4 * half;
      ceu_mem_write_t word_writes[$];
      if (!writes.exists(k)) continue;
      word_writes = writes[k];
      foreach (word_writes[i]) begin
        ceu_mem_write_t w = word_writes[i];
        bit known = 0;
        w.half = half;
        list.push_back(w);
        foreach (warp_ids[j]) if (warp_ids[j] == w.warp) known = 1;
        if (!known) warp_ids.push_back(w.warp);
      end
    end
    foreach (warp_ids[j]) begin
      ceu_mem_write_t own[$];
      foreach (list[i]) if (list[i].warp == warp_ids[j]) own.push_back(list[i]);
      own.sort(x) with (2 * x.order + x.half);
      warp_first.push_back(step_first.size());
      foreach (own[i]) begin
        if (i == 0 || (own[i].order >> 5) != (own[i-1].order >> 5)) begin
          step_first.push_back(order_events.size());
          step_size.push_back(0);
          step_optional.push_back(1);
          step_order.push_back(own[i].order);
        end
        order_events.push_back(own[i]);
        step_size[$]++;
        if (!own[i].optional || (own[i].atomic && own[i].old_valid)) step_optional[$] = 0;
      end
      warp_steps.push_back(step_first.size() - warp_first[$]);
    end
  endfunction

  // The pair's loads, the two words of a b64 load joined into one
  function void pair_reads(longint pair, output ceu_mem_read_t loads[$]);
    int index[longint];
    loads = {};
    for (int half = 0; half < 2; half++) begin
      longint k = pair + 4 * half;
      ceu_mem_read_t word_reads[$];
      if (!reads.exists(k)) continue;
      word_reads = reads[k];
      foreach (word_reads[i]) begin
        ceu_mem_read_t r = word_reads[i];
        longint name = (longint'(r.warp) << 40) ^ r.order;
        ceu_mem_read_t joined;
        if (!index.exists(name)) begin
          joined = r;
          joined.mask = 0;
          joined.value = 0;
          joined.pair_mask = 0;
          joined.pair_value = 0;
          index[name] = loads.size();
          loads.push_back(joined);
        end
        joined = loads[index[name]];
        joined.pair_mask[4*half+:4] |= r.mask;
        joined.pair_value[32*half+:32] |= r.value & byte_mask(r.mask);
        loads[index[name]] = joined;
      end
    end
  endfunction

  // Apply one step to a pair state; an atomic channel whose return does not fit fails it
  function bit apply_step(int step, inout logic [63:0] value, inout logic [7:0] known);
    for (int i = step_first[step]; i < step_first[step] + step_size[step]; i++) begin
      ceu_mem_write_t e = order_events[i];
      logic [31:0] current = value[32*e.half+:32];
      logic [3:0] current_known = known[4*e.half+:4];
      if (e.atomic && e.old_valid) begin
        if (((current ^ e.old) & byte_mask(current_known)) != 0) return 0;
        value[32*e.half+:32] = atomic_op(e.func, e.old, e.src1, e.src2);
        known[4*e.half+:4] = 4'hF;
      end else if (e.atomic) begin
        value[32*e.half+:32] = atomic_op(e.func, current, e.src1, e.src2);
        known[4*e.half+:4] = (current_known == 4'hF) ? 4'hF : 4'h0;
      end else begin
        value[32*e.half+:32] = (current & ~byte_mask(e.mask)) | (e.value & byte_mask(e.mask));
        known[4*e.half+:4] = current_known | e.mask;
      end
    end
    return 1;
  endfunction

  // Every interleaving from every start state of the pair
  function void search(longint pair);
    ceu_mem_state_t low[$];
    ceu_mem_state_t high[$];
    ceu_mem_state_t unknown;
    int idx[];
    order_seen.delete();
    order_finals = {};
    seen_at.delete();
    seen_any.delete();
    order_steps = 0;
    order_overflow = 0;
    idx = new[warp_ids.size()];
    foreach (idx[w]) idx[w] = 0;
    unknown.value = 0;
    unknown.known = 0;
    starts(pair, low);
    starts(pair + 4, high);
    if (low.size() == 0) low.push_back(unknown);
    if (high.size() == 0) high.push_back(unknown);
    foreach (low[l])
    foreach (high[h])
    explore(idx, {high[h].value, low[l].value}, {high[h].known, low[l].known});
  endfunction

  function void explore(int idx[], logic [63:0] current, logic [7:0] known);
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
    if (record_seen) begin
      seen_any[{known, current}] = 1;
      foreach (idx[w]) seen_at[w][idx[w]][{known, current}] = 1;
    end

    foreach (idx[w]) begin
      int next[];
      int step;
      logic [63:0] value = current;
      logic [7:0] value_known = known;
      if (idx[w] >= warp_steps[w]) continue;
      done = 0;
      step = warp_first[w] + idx[w];
      next = idx;
      next[w]++;
      if (step_optional[step]) explore(next, current, known);
      if (apply_step(step, value, value_known)) explore(next, value, value_known);
    end

    if (done) begin
      foreach (order_finals[f]) if (order_finals[f] == {known, current}) return;
      order_finals.push_back({known, current});
    end
  endfunction

  // A load against the pair states its warp can see at its point in program order
  function void check_read(longint pair, ceu_mem_read_t r);
    int writer = -1;
    int position = 0;
    bit ok = 0;
    logic [71:0] candidates[$];
    string allowed = "";
    reads_checked++;
    foreach (warp_ids[w]) if (warp_ids[w] == r.warp) writer = w;
    if (writer >= 0) begin
      for (int s = 0; s < warp_steps[writer]; s++)
        if (step_order[warp_first[writer]+s] < r.order) position = s + 1;
      if (seen_at.exists(writer) && seen_at[writer].exists(position)) begin
        bit bucket[logic [71:0]] = seen_at[writer][position];
        foreach (bucket[state]) candidates.push_back(state);
      end
    end else begin
      foreach (seen_any[state]) candidates.push_back(state);
    end
    foreach (candidates[i]) begin
      logic [7:0] compared = r.pair_mask & candidates[i][71:64];
      if (((candidates[i][63:0] ^ r.pair_value) & byte_mask8(compared)) == 0) ok = 1;
      if (i < 8) allowed = {allowed, $sformatf(" %h/%h", candidates[i][63:0], candidates[i][71:64])};
      else if (i == 8) allowed = {allowed, " ..."};
    end
    if (!ok)
      errors.push_back($sformatf("%s: %s read %h (bytes %b of the pair), allowed pairs%s", r.where,
                                 key_name(pair), r.pair_value, r.pair_mask, allowed));
  endfunction

endclass
