-- LSU ordering, message model

const
  FIX_A : true;
  FIX_B : true;
  FIX_C : true;
  FIX_D : true;
  REVIEWED_R4 : true;
  REVIEWED_R5_BURST : true;
  REVIEWED_R5_ATOMIC : true;
  SLAVE_FORCE : 0;
  ENFORCE_LIMIT : true;
  EVENT : 1;

  WARPS : 2;
  OPS : 2;
  LINES : 2;
  ENTRIES : 2;
  RETRY_LIMIT : 1;
  ALLOPS : WARPS * OPS;
  EXT : ALLOPS + 1;
  MAXPOS : ALLOPS + 2;
  MAXTRY : RETRY_LIMIT + 2;

type
  warp_t : 0..WARPS-1;
  idx_t : 0..OPS-1;
  pc_t : 0..OPS;
  line_t : 0..LINES-1;
  entry_t : 0..ENTRIES-1;
  opid_t : 0..ALLOPS-1;
  val_t : 0..EXT;
  pos_t : 0..MAXPOS;
  stamp_t : 0..ALLOPS;
  try_t : 0..MAXTRY;

  kind_t : enum { K_NONE, K_LD, K_ST, K_AT };
  opst_t : enum { O_WAIT, O_FILL, O_HELD, O_SENT, O_EXRD, O_EXWR, O_DONE, O_DROP, O_SKIP, O_FAULT };
  resp_t : enum { R_OKAY, R_EXOKAY, R_SLVERR };
  txn_t : enum { T_IDLE, T_ISSUED, T_PERFORMED };
  slave_t : enum { S_MONITOR, S_NOMONITOR, S_RDERROR, S_WRERROR };
  ctx_t : enum { C_RUN, C_DRAIN, C_HALT };

  op_r : record
    kind : kind_t;
    line : line_t;
    st : opst_t;
    entry : entry_t;
    stamp : stamp_t;
    tries : try_t;
    rdval : val_t;
    result : val_t;
    nperf : 0..2;
    after_inv : boolean;
  end;

  slot_r : record
    out : boolean;
    mark : boolean;
  end;

  entry_r : record
    valid : boolean;
    burst : boolean;
    slot : array [line_t] of slot_r;
  end;

  fill_r : record
    st : txn_t;
    data : val_t;
  end;

  ax_r : record
    st : txn_t;
    excl : boolean;
    isread : boolean;
    resp : resp_t;
    data : val_t;
  end;

  l1_r : record
    valid : boolean;
    val : val_t;
  end;

var
  prog : array [warp_t] of array [idx_t] of op_r;
  pc : array [warp_t] of pc_t;
  me : array [entry_t] of entry_r;
  fill : array [entry_t] of array [line_t] of fill_r;
  ax : array [opid_t] of ax_r;
  l1 : array [line_t] of l1_r;
  mem : array [line_t] of val_t;
  mpos : array [line_t] of pos_t;
  vpos : array [val_t] of pos_t;
  monitor : array [line_t] of boolean;
  slave : slave_t;
  ctx : ctx_t;
  killed : boolean;
  inv_done : boolean;
  ext_line : line_t;
  seq : stamp_t;

-- Name an operation
function opid(w : warp_t; i : idx_t) : opid_t;
begin
  return w * OPS + i;
end;

function writer(w : warp_t; i : idx_t) : val_t;
begin
  return w * OPS + i + 1;
end;

function is_write(k : kind_t) : boolean;
begin
  return k = K_ST | k = K_AT;
end;

-- Write or sequence in flight on a line, as rule 1 sees it
function line_blocked(l : line_t) : boolean;
begin
  for w : warp_t do
    for i : idx_t do
      alias o : prog[w][i] do
        if o.line = l then
          if o.kind = K_ST & (o.st = O_HELD | o.st = O_SENT) then
            return true;
          end;
          if o.kind = K_AT & o.st = O_EXWR then
            return true;
          end;
          if FIX_D & o.kind = K_AT & (o.st = O_HELD | o.st = O_EXRD) then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- Write whose data may differ between the L1 and memory
function write_in_flight(l : line_t) : boolean;
begin
  for w : warp_t do
    for i : idx_t do
      alias o : prog[w][i] do
        if o.line = l & (o.st = O_SENT | o.st = O_EXWR) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function line_out(l : line_t) : boolean;
begin
  for e : entry_t do
    if me[e].valid & me[e].slot[l].out then
      return true;
    end;
  end;
  return false;
end;

-- Outstanding fill of the line that loads are waiting on
function line_has_waiters(l : line_t) : boolean;
begin
  for w : warp_t do
    for i : idx_t do
      if prog[w][i].kind = K_LD & prog[w][i].st = O_FILL & prog[w][i].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function atomic_active() : boolean;
begin
  for w : warp_t do
    for i : idx_t do
      if prog[w][i].st = O_EXRD | prog[w][i].st = O_EXWR then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Fix B: earlier write or sequence to the line still open
function older_write_open(w0 : warp_t; i0 : idx_t) : boolean;
begin
  for w : warp_t do
    for i : idx_t do
      alias o : prog[w][i] do
        if !(w = w0 & i = i0) & is_write(o.kind) & o.line = prog[w0][i0].line then
          if o.st = O_SENT | o.st = O_EXRD | o.st = O_EXWR then
            return true;
          end;
          if o.st = O_HELD & o.stamp < prog[w0][i0].stamp then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- Ended without writing memory
function unwritten(s : opst_t) : boolean;
begin
  return s = O_DROP | s = O_SKIP | s = O_FAULT;
end;

function pos_of(v : val_t) : pos_t;
begin
  if v = 0 then
    return 0;
  end;
  return vpos[v];
end;

function performed(v : val_t) : boolean;
begin
  return v = 0 | !isundefined(vpos[v]);
end;

-- Check the value a load returns
procedure check_load(w : warp_t; i : idx_t; v : val_t);
var l : line_t;
begin
  l := prog[w][i].line;
  for j : idx_t do
    if j > i & is_write(prog[w][j].kind) & prog[w][j].line = l & v = writer(w, j) then
      error "load returned the value of a younger write of its warp";
    end;
  end;
  for j : idx_t do
    if j < i & is_write(prog[w][j].kind) & prog[w][j].line = l & !unwritten(prog[w][j].st) then
      if v != writer(w, j) then
        if !performed(v) | !performed(writer(w, j)) then
          error "load missed an earlier write of its warp";
        elsif pos_of(v) < pos_of(writer(w, j)) then
          error "load missed an earlier write of its warp";
        end;
      end;
    end;
  end;
  for j : idx_t do
    if j < i & prog[w][j].kind = K_LD & prog[w][j].line = l & prog[w][j].st = O_DONE then
      if v != prog[w][j].result then
        if !performed(v) | !performed(prog[w][j].result) then
          error "load went back in memory order";
        elsif pos_of(v) < pos_of(prog[w][j].result) then
          error "load went back in memory order";
        end;
      end;
    end;
  end;
  if prog[w][i].after_inv & ext_line = l & v != EXT then
    if !performed(v) then
      error "load after invalidation returned stale data";
    elsif pos_of(v) < vpos[EXT] then
      error "load after invalidation returned stale data";
    end;
  end;
end;

-- Perform a write at the slave
procedure perform_write(w : warp_t; i : idx_t);
var l : line_t;
begin
  l := prog[w][i].line;
  assert prog[w][i].nperf = 0 "operation updated memory twice";
  for j : idx_t do
    if j > i & is_write(prog[w][j].kind) & prog[w][j].line = l & !isundefined(vpos[writer(w, j)]) then
      error "writes of a warp reached memory out of program order";
    end;
  end;
  mem[l] := writer(w, i);
  mpos[l] := mpos[l] + 1;
  vpos[writer(w, i)] := mpos[l];
  prog[w][i].nperf := prog[w][i].nperf + 1;
  monitor[l] := false;
end;

-- Rule 2: mark the line's outstanding fills
procedure mark_fills(l : line_t);
begin
  for e : entry_t do
    if me[e].valid & me[e].slot[l].out then
      me[e].slot[l].mark := true;
    end;
  end;
end;

procedure send_store(w : warp_t; i : idx_t);
var l : line_t;
begin
  l := prog[w][i].line;
  prog[w][i].st := O_SENT;
  undefine prog[w][i].stamp;
  mark_fills(l);
  if l1[l].valid then
    l1[l].val := writer(w, i);
  end;
  ax[opid(w, i)].st := T_ISSUED;
  ax[opid(w, i)].excl := false;
  ax[opid(w, i)].isread := false;
end;

procedure send_exread(w : warp_t; i : idx_t);
begin
  prog[w][i].st := O_EXRD;
  undefine prog[w][i].stamp;
  if prog[w][i].tries < MAXTRY then
    prog[w][i].tries := prog[w][i].tries + 1;
  end;
  ax[opid(w, i)].st := T_ISSUED;
  ax[opid(w, i)].excl := true;
  ax[opid(w, i)].isread := true;
end;

procedure close_op(w : warp_t; i : idx_t; s : opst_t);
begin
  prog[w][i].st := s;
  undefine prog[w][i].entry;
  undefine prog[w][i].stamp;
  undefine prog[w][i].rdval;
end;

-- Context fault or kill: start the drain
procedure drain();
begin
  if ctx = C_RUN then
    ctx := C_DRAIN;
    for w : warp_t do
      for i : idx_t do
        if prog[w][i].kind != K_NONE & prog[w][i].st = O_WAIT then
          close_op(w, i, O_SKIP);
        end;
      end;
    end;
  end;
end;

procedure fault_op(w : warp_t; i : idx_t);
begin
  close_op(w, i, O_FAULT);
  drain();
end;

procedure free_ax(o : opid_t);
begin
  ax[o].st := T_IDLE;
  undefine ax[o].excl;
  undefine ax[o].isread;
  undefine ax[o].resp;
  undefine ax[o].data;
end;

procedure alloc_entry(e : entry_t; l : line_t; burst : boolean);
begin
  me[e].valid := true;
  me[e].burst := burst;
  for m : line_t do
    me[e].slot[m].out := false;
    me[e].slot[m].mark := false;
  end;
  me[e].slot[l].out := true;
  fill[e][l].st := T_ISSUED;
  if burst then
    for m : line_t do
      me[e].slot[m].out := true;
      fill[e][m].st := T_ISSUED;
    end;
  end;
end;

procedure wait_fill(w : warp_t; i : idx_t; e : entry_t);
begin
  prog[w][i].st := O_FILL;
  prog[w][i].entry := e;
  pc[w] := pc[w] + 1;
end;

function can_lookup(w : warp_t) : boolean;
begin
  return ctx = C_RUN & pc[w] < OPS & prog[w][pc[w]].kind != K_NONE;
end;

----------------------------------------------------------------------
-- Start states: every two-operation program per warp
----------------------------------------------------------------------

ruleset k00 : kind_t; l01 : line_t; k01 : kind_t;
        l10 : line_t; k10 : kind_t; l11 : line_t; k11 : kind_t; s : slave_t do
startstate "programs"
  -- Keep line 0 first and warp 0 busiest, because lines and warps are symmetric
  assume k00 != K_NONE;
  assume !(k01 = K_NONE & l01 = 1);
  assume !(k10 = K_NONE & l10 = 1);
  assume !(k11 = K_NONE & l11 = 1);
  assume !(k00 = K_NONE & k01 != K_NONE);
  assume !(k10 = K_NONE & k11 != K_NONE);
  assume (k01 = K_NONE) -> (k11 = K_NONE);
  assume (k10 != K_NONE);
  -- One exclusive sequence at this size
  assume !(k00 = K_AT & (k01 = K_AT | k10 = K_AT | k11 = K_AT));
  assume !(k01 = K_AT & (k10 = K_AT | k11 = K_AT));
  assume !(k10 = K_AT & k11 = K_AT);
  assume (s != S_MONITOR) -> (k00 = K_AT | k01 = K_AT | k10 = K_AT | k11 = K_AT);
  assume (SLAVE_FORCE = 1) -> (s = S_MONITOR);
  assume (SLAVE_FORCE = 2) -> (s = S_NOMONITOR);
  assume (SLAVE_FORCE = 3) -> (s = S_RDERROR);
  assume (SLAVE_FORCE = 4) -> (s = S_WRERROR);
  undefine prog;
  prog[0][0].kind := k00;
  prog[0][0].line := 0;
  prog[0][1].kind := k01;
  prog[0][1].line := l01;
  prog[1][0].kind := k10;
  prog[1][0].line := l10;
  prog[1][1].kind := k11;
  prog[1][1].line := l11;
  for w : warp_t do
    pc[w] := 0;
    for i : idx_t do
      prog[w][i].st := O_WAIT;
      prog[w][i].tries := 0;
      prog[w][i].nperf := 0;
      if prog[w][i].kind = K_NONE then
        prog[w][i].st := O_DONE;
      end;
    end;
  end;
  undefine me;
  undefine fill;
  for e : entry_t do
    me[e].valid := false;
    for l : line_t do
      fill[e][l].st := T_IDLE;
    end;
  end;
  undefine ax;
  for o : opid_t do
    ax[o].st := T_IDLE;
  end;
  undefine l1;
  undefine vpos;
  for l : line_t do
    l1[l].valid := false;
    mem[l] := 0;
    mpos[l] := 0;
    monitor[l] := false;
  end;
  slave := s;
  ctx := C_RUN;
  killed := false;
  inv_done := false;
  undefine ext_line;
  seq := 0;
end;
end;

----------------------------------------------------------------------
-- LSU: lookups in program order per warp
----------------------------------------------------------------------

ruleset w : warp_t do

  rule "load hits"
    can_lookup(w) & prog[w][pc[w]].kind = K_LD
    & !line_blocked(prog[w][pc[w]].line) & l1[prog[w][pc[w]].line].valid
  ==>
  var i : idx_t;
  begin
    i := pc[w];
    prog[w][i].after_inv := inv_done;
    check_load(w, i, l1[prog[w][i].line].val);
    prog[w][i].result := l1[prog[w][i].line].val;
    close_op(w, i, O_DONE);
    pc[w] := pc[w] + 1;
  end;

  ruleset e : entry_t do
    rule "load merges into an outstanding fill"
      can_lookup(w) & prog[w][pc[w]].kind = K_LD
      & !line_blocked(prog[w][pc[w]].line) & !l1[prog[w][pc[w]].line].valid
      & me[e].valid & me[e].slot[prog[w][pc[w]].line].out
      & !me[e].slot[prog[w][pc[w]].line].mark
    ==>
    begin
      prog[w][pc[w]].after_inv := inv_done;
      wait_fill(w, pc[w], e);
    end;

    rule "load adds a line read to its region's entry"
      can_lookup(w) & prog[w][pc[w]].kind = K_LD
      & !line_blocked(prog[w][pc[w]].line) & !l1[prog[w][pc[w]].line].valid
      & !(exists f : entry_t do me[f].valid & me[f].slot[prog[w][pc[w]].line].out
                              & !me[f].slot[prog[w][pc[w]].line].mark end)
      & me[e].valid & !me[e].slot[prog[w][pc[w]].line].out
    ==>
    var l : line_t;
    begin
      l := prog[w][pc[w]].line;
      me[e].slot[l].out := true;
      me[e].slot[l].mark := false;
      fill[e][l].st := T_ISSUED;
      prog[w][pc[w]].after_inv := inv_done;
      wait_fill(w, pc[w], e);
    end;

    ruleset burst : boolean do
      rule "load allocates a miss entry"
        can_lookup(w) & prog[w][pc[w]].kind = K_LD
        & !line_blocked(prog[w][pc[w]].line) & !l1[prog[w][pc[w]].line].valid
        & !(exists f : entry_t do me[f].valid & me[f].slot[prog[w][pc[w]].line].out
                                & !me[f].slot[prog[w][pc[w]].line].mark end)
        & !(exists f : entry_t do me[f].valid & !me[f].slot[prog[w][pc[w]].line].out end)
        & !me[e].valid
        & (burst ->
            (!l1[1 - prog[w][pc[w]].line].valid & !line_out(1 - prog[w][pc[w]].line)
             & (!REVIEWED_R5_BURST | !line_blocked(1 - prog[w][pc[w]].line))))
      ==>
      begin
        alloc_entry(e, prog[w][pc[w]].line, burst);
        prog[w][pc[w]].after_inv := inv_done;
        wait_fill(w, pc[w], e);
      end;
    end;
  end;

  rule "store or atomic is accepted"
    can_lookup(w) & is_write(prog[w][pc[w]].kind)
  ==>
  var i : idx_t;
  begin
    i := pc[w];
    pc[w] := pc[w] + 1;
    prog[w][i].after_inv := inv_done;
    if prog[w][i].kind = K_ST & !FIX_A & !FIX_B then
      send_store(w, i);
    else
      seq := seq + 1;
      prog[w][i].stamp := seq;
      prog[w][i].st := O_HELD;
    end;
  end;

  ruleset i : idx_t do
    rule "held store or atomic starts"
      prog[w][i].st = O_HELD
      & (!FIX_B | !older_write_open(w, i))
      & (!FIX_A | !line_has_waiters(prog[w][i].line))
      & (prog[w][i].kind = K_AT -> !atomic_active())
    ==>
    begin
      if prog[w][i].kind = K_ST then
        send_store(w, i);
      else
        send_exread(w, i);
      end;
    end;
  end;
end;

----------------------------------------------------------------------
-- Fabric: fills
----------------------------------------------------------------------

ruleset e : entry_t; l : line_t do
  rule "slave reads a line for a fill"
    fill[e][l].st = T_ISSUED
  ==>
  begin
    fill[e][l].st := T_PERFORMED;
    fill[e][l].data := mem[l];
  end;
end;

ruleset e : entry_t; l : line_t do
  rule "fill response"
    fill[e][l].st = T_PERFORMED
    & (me[e].valid & me[e].burst -> fill[e][1 - l].st = T_PERFORMED)
  ==>
  var both : boolean;
  begin
    assert me[e].valid & me[e].slot[l].out "fill response for no outstanding read";
    both := me[e].burst;
    for m : line_t do
      if m = l | both then
        assert me[e].slot[m].out "burst response for a line not requested";
        for w : warp_t do
          for i : idx_t do
            if prog[w][i].st = O_FILL & prog[w][i].entry = e & prog[w][i].line = m then
              if ctx = C_RUN then
                check_load(w, i, fill[e][m].data);
                prog[w][i].result := fill[e][m].data;
                close_op(w, i, O_DONE);
              else
                close_op(w, i, O_DROP);
              end;
            end;
          end;
        end;
        if !me[e].slot[m].mark then
          l1[m].valid := true;
          l1[m].val := fill[e][m].data;
        end;
        me[e].slot[m].out := false;
        me[e].slot[m].mark := false;
        fill[e][m].st := T_IDLE;
        undefine fill[e][m].data;
      end;
    end;
    me[e].burst := false;
    if !me[e].slot[0].out & !me[e].slot[1].out then
      undefine me[e];
      me[e].valid := false;
    end;
  end;
end;

----------------------------------------------------------------------
-- Fabric: writes and exclusive sequences
----------------------------------------------------------------------

ruleset w : warp_t; i : idx_t do
  rule "slave performs a write"
    ax[opid(w, i)].st = T_ISSUED & !ax[opid(w, i)].isread
  ==>
  var l : line_t;
  begin
    l := prog[w][i].line;
    ax[opid(w, i)].st := T_PERFORMED;
    if !ax[opid(w, i)].excl then
      perform_write(w, i);
      ax[opid(w, i)].resp := R_OKAY;
    elsif slave = S_NOMONITOR then
      perform_write(w, i);
      ax[opid(w, i)].resp := R_OKAY;
    elsif slave = S_WRERROR then
      ax[opid(w, i)].resp := R_SLVERR;
    elsif monitor[l] then
      assert mem[l] = prog[w][i].rdval "exclusive write succeeded over another write";
      perform_write(w, i);
      ax[opid(w, i)].resp := R_EXOKAY;
    else
      ax[opid(w, i)].resp := R_OKAY;
    end;
  end;

  rule "slave performs an exclusive read"
    ax[opid(w, i)].st = T_ISSUED & ax[opid(w, i)].isread
  ==>
  var l : line_t;
  begin
    l := prog[w][i].line;
    ax[opid(w, i)].st := T_PERFORMED;
    if slave = S_RDERROR then
      ax[opid(w, i)].resp := R_SLVERR;
    else
      ax[opid(w, i)].data := mem[l];
      if slave = S_NOMONITOR then
        ax[opid(w, i)].resp := R_OKAY;
      else
        monitor[l] := true;
        ax[opid(w, i)].resp := R_EXOKAY;
      end;
    end;
  end;

  rule "write response"
    ax[opid(w, i)].st = T_PERFORMED & !ax[opid(w, i)].isread
  ==>
  var r : resp_t;
  var l : line_t;
  begin
    r := ax[opid(w, i)].resp;
    l := prog[w][i].line;
    free_ax(opid(w, i));
    if prog[w][i].kind = K_ST then
      assert prog[w][i].st = O_SENT "write response for no outstanding store";
      close_op(w, i, O_DONE);
    else
      assert prog[w][i].st = O_EXWR "write response for no exclusive write";
      if r = R_EXOKAY then
        if l1[l].valid then
          l1[l].val := writer(w, i);
        end;
        close_op(w, i, O_DONE);
      elsif !REVIEWED_R4 then
        -- Rule before the review: retry unless EXOKAY
        send_exread(w, i);
      elsif r = R_SLVERR then
        fault_op(w, i);
      elsif !ENFORCE_LIMIT | prog[w][i].tries <= RETRY_LIMIT then
        send_exread(w, i);
      else
        fault_op(w, i);
      end;
    end;
  end;

  rule "exclusive read response"
    ax[opid(w, i)].st = T_PERFORMED & ax[opid(w, i)].isread
  ==>
  var r : resp_t;
  var d : val_t;
  var l : line_t;
  begin
    r := ax[opid(w, i)].resp;
    if r != R_SLVERR then
      d := ax[opid(w, i)].data;
    end;
    l := prog[w][i].line;
    free_ax(opid(w, i));
    assert prog[w][i].st = O_EXRD "exclusive read response for no sequence";
    if REVIEWED_R4 & r != R_EXOKAY then
      fault_op(w, i);
    elsif r = R_SLVERR then
      -- Rule before the review: no data to compute on, so retry
      send_exread(w, i);
    else
      prog[w][i].rdval := d;
      prog[w][i].result := d;
      prog[w][i].st := O_EXWR;
      if REVIEWED_R5_ATOMIC then
        mark_fills(l);
      end;
      ax[opid(w, i)].st := T_ISSUED;
      ax[opid(w, i)].excl := true;
      ax[opid(w, i)].isread := false;
    end;
  end;
end;

----------------------------------------------------------------------
-- Environment: other masters, software, drain
----------------------------------------------------------------------

ruleset l : line_t do
  rule "another master stores into the monitored granule"
    monitor[l]
  ==>
  begin
    monitor[l] := false;
  end;

  rule "memory is rewritten and software invalidates the L1"
    EVENT = 2 & !inv_done & !killed & ctx = C_RUN
    & (exists e : entry_t do me[e].valid end)
    & !(exists w : warp_t do exists i : idx_t do
          prog[w][i].line = l & is_write(prog[w][i].kind)
          & (prog[w][i].st = O_HELD | prog[w][i].st = O_SENT
             | prog[w][i].st = O_EXRD | prog[w][i].st = O_EXWR) end end)
  ==>
  begin
    mem[l] := EXT;
    mpos[l] := mpos[l] + 1;
    vpos[EXT] := mpos[l];
    monitor[l] := false;
    ext_line := l;
    inv_done := true;
    for m : line_t do
      l1[m].valid := false;
      undefine l1[m].val;
    end;
    if FIX_C then
      for e : entry_t do
        for m : line_t do
          if me[e].valid & me[e].slot[m].out then
            me[e].slot[m].mark := true;
          end;
        end;
      end;
    end;
  end;
end;

rule "APB kill"
  EVENT = 1 & ctx = C_RUN & !killed & !inv_done
==>
begin
  killed := true;
  drain();
end;

rule "kill done"
  ctx = C_DRAIN
  & !(exists e : entry_t do me[e].valid end)
  & !(exists w : warp_t do exists i : idx_t do
        prog[w][i].st = O_HELD | prog[w][i].st = O_SENT
        | prog[w][i].st = O_EXRD | prog[w][i].st = O_EXWR end end)
==>
begin
  ctx := C_HALT;
end;

----------------------------------------------------------------------
-- Properties
----------------------------------------------------------------------

function fabric_idle() : boolean;
begin
  for e : entry_t do
    for l : line_t do
      if fill[e][l].st != T_IDLE then
        return false;
      end;
    end;
  end;
  for o : opid_t do
    if ax[o].st != T_IDLE then
      return false;
    end;
  end;
  return true;
end;

function quiescent() : boolean;
begin
  if ctx = C_DRAIN | !fabric_idle() then
    return false;
  end;
  for w : warp_t do
    for i : idx_t do
      if prog[w][i].st != O_DONE & !unwritten(prog[w][i].st) then
        return false;
      end;
    end;
  end;
  return true;
end;

invariant "L1 line differs from memory with no write in flight"
  forall l : line_t do
    (l1[l].valid & !write_in_flight(l)) -> l1[l].val = mem[l]
  end;

invariant "kill done with a transaction outstanding"
  ctx = C_HALT -> fabric_idle();

invariant "atomic did not end within the retry limit"
  forall w : warp_t do forall i : idx_t do
    prog[w][i].tries <= RETRY_LIMIT + 1
  end end;

invariant "finished write updated memory other than once"
  forall w : warp_t do forall i : idx_t do
    (is_write(prog[w][i].kind) & prog[w][i].st = O_DONE) -> prog[w][i].nperf = 1
  end end;

invariant "abandoned atomic updated memory"
  forall w : warp_t do forall i : idx_t do
    (prog[w][i].kind = K_AT & unwritten(prog[w][i].st)) -> prog[w][i].nperf = 0
  end end;

invariant "store or atomic dropped after it was accepted"
  forall w : warp_t do forall i : idx_t do
    is_write(prog[w][i].kind)
    -> (prog[w][i].st != O_DROP & (prog[w][i].st = O_SKIP -> i >= pc[w]))
  end end;

invariant "write faulted with no error outcome"
  forall w : warp_t do forall i : idx_t do
    prog[w][i].st = O_FAULT
    -> (prog[w][i].kind = K_AT & (slave != S_MONITOR | prog[w][i].tries > RETRY_LIMIT))
  end end;

invariant "kill done before an accepted write ended"
  ctx = C_HALT ->
    forall w : warp_t do forall i : idx_t do
      is_write(prog[w][i].kind)
      -> (prog[w][i].st = O_DONE | prog[w][i].st = O_FAULT | prog[w][i].st = O_SKIP)
    end end;

invariant "miss entry leaked"
  forall e : entry_t do
    me[e].valid -> (me[e].slot[0].out | me[e].slot[1].out)
  end;

-- Stay in the finished state. Every other rule moves an operation, a
-- transaction or the bounded retry count forward, or clears a monitor that
-- only a performed exclusive read sets, so the state graph has no other cycle
-- and a stuck state (deadlock detection) is the only way not to finish.
rule "all operations and transactions have ended"
  quiescent()
==>
begin
end;
