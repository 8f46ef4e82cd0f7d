-- LSU tag and miss-entry pipeline, cycle model

const
  FIX_A : true;
  FIX_B : true;
  FIX_C : true;
  FIX_D : true;
  PIPE_REPLAY : true;
  PIPE_REPLAY_WRITES : true;
  PIPE_REPLAY_TAG : true;
  PIPE_SQUASH : true;
  FILL_STAGE_MARK : true;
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
  pick_t : 0..WARPS;
  idx_t : 0..OPS-1;
  line_t : 0..LINES-1;
  entry_t : 0..ENTRIES-1;
  opid_t : 0..ALLOPS-1;
  val_t : 0..EXT;
  pos_t : 0..MAXPOS;
  stamp_t : 0..ALLOPS;
  try_t : 0..MAXTRY;

  kind_t : enum { K_NONE, K_LD, K_ST, K_AT };
  opst_t : enum { O_WAIT, O_REPLAY, O_PIPE, O_TPIPE, O_FILL, O_HELD, O_SENT, O_EXRD, O_EXPEND,
                  O_EXWR, O_DONE, O_DROP, O_SKIP, O_FAULT };
  resp_t : enum { R_OKAY, R_EXOKAY, R_SLVERR };
  txn_t : enum { T_IDLE, T_ISSUED, T_PERFORMED, T_PORT };
  slave_t : enum { S_MONITOR, S_NOMONITOR, S_RDERROR, S_WRERROR };
  ctx_t : enum { C_RUN, C_DRAIN, C_HALT };

  op_r : record
    kind : kind_t;
    line : line_t;
    st : opst_t;
    entry : entry_t;
    stamp : stamp_t;
    tries : try_t;
    hit : boolean;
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
    tag : boolean;
    valid : boolean;
    val : val_t;
  end;

  stage_r : record
    valid : boolean;
    w : warp_t;
    i : idx_t;
    table : boolean;
    tag : boolean;
  end;

  rport_r : record
    valid : boolean;
    isfill : boolean;
    e : entry_t;
    l : line_t;
    w : warp_t;
    i : idx_t;
  end;

  bport_r : record
    valid : boolean;
    w : warp_t;
    i : idx_t;
  end;

var
  prog : array [warp_t] of array [idx_t] of op_r;
  me : array [entry_t] of entry_r;
  fill : array [entry_t] of array [line_t] of fill_r;
  ax : array [opid_t] of ax_r;
  l1 : array [line_t] of l1_r;
  tstage : stage_r;
  lstage : stage_r;
  hist : array [line_t] of boolean;
  rport : rport_r;
  fport : rport_r;
  fmark : array [line_t] of boolean;
  bport : bport_r;
  inv_req : boolean;
  mem : array [line_t] of val_t;
  mpos : array [line_t] of pos_t;
  vpos : array [val_t] of pos_t;
  monitor : array [line_t] of boolean;
  slave : slave_t;
  ctx : ctx_t;
  killed : boolean;
  rewritten : boolean;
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

-- Write or sequence open on a line, as rule 1 sees it
function line_blocked(l : line_t) : boolean;
begin
  for w : warp_t do
    for i : idx_t do
      alias o : prog[w][i] do
        if o.line = l then
          if o.kind = K_ST & (o.st = O_HELD | o.st = O_TPIPE | o.st = O_SENT) then
            return true;
          end;
          if o.kind = K_AT & o.st = O_EXWR then
            return true;
          end;
          if FIX_D & o.kind = K_AT
             & (o.st = O_HELD | o.st = O_EXRD | o.st = O_EXPEND | o.st = O_TPIPE) then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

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
      if prog[w][i].st = O_EXRD | prog[w][i].st = O_EXPEND | prog[w][i].st = O_EXWR
         | (prog[w][i].kind = K_AT & prog[w][i].st = O_TPIPE) then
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
          if o.st = O_SENT | o.st = O_EXRD | o.st = O_EXPEND | o.st = O_EXWR
             | (o.kind = K_AT & o.st = O_TPIPE) then
            return true;
          end;
          if (o.st = O_HELD | o.st = O_TPIPE) & !isundefined(o.stamp)
             & o.stamp < prog[w0][i0].stamp then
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

procedure send_store(w : warp_t; i : idx_t; hit : boolean);
var l : line_t;
begin
  l := prog[w][i].line;
  prog[w][i].st := O_SENT;
  undefine prog[w][i].stamp;
  mark_fills(l);
  if hit then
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
  undefine prog[w][i].hit;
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
  undefine prog[w][i].hit;
end;

procedure clear_stage(var s : stage_r);
begin
  undefine s;
  s.valid := false;
end;

-- Context fault or kill: start the drain
procedure drain();
begin
  if ctx = C_RUN then
    ctx := C_DRAIN;
    for w : warp_t do
      for i : idx_t do
        alias o : prog[w][i] do
          if o.kind != K_NONE & o.st = O_WAIT then
            close_op(w, i, O_SKIP);
          end;
          if o.kind = K_LD & o.st = O_PIPE then
            close_op(w, i, O_DROP);
          end;
        end;
      end;
    end;
    if tstage.valid then
      if prog[tstage.w][tstage.i].st = O_DROP then
        clear_stage(tstage);
      end;
    end;
    if lstage.valid then
      if prog[lstage.w][lstage.i].st = O_DROP then
        clear_stage(lstage);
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

-- A held write may start
function write_ready(w : warp_t; i : idx_t) : boolean;
begin
  return prog[w][i].st = O_HELD
    & (!FIX_B | !older_write_open(w, i))
    & (!FIX_A | !line_has_waiters(prog[w][i].line))
    & (prog[w][i].kind = K_AT -> !atomic_active());
end;

----------------------------------------------------------------------
-- Start states: two operations for warp 0, one for warp 1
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
  assume (k10 != K_NONE);
  assume k11 = K_NONE;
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
    l1[l].tag := false;
    l1[l].valid := false;
    hist[l] := false;
    mem[l] := 0;
    mpos[l] := 0;
    monitor[l] := false;
  end;
  clear_stage(tstage);
  clear_stage(lstage);
  undefine rport;
  rport.valid := false;
  undefine fport;
  fport.valid := false;
  undefine fmark;
  undefine bport;
  bport.valid := false;
  inv_req := false;
  slave := s;
  ctx := C_RUN;
  killed := false;
  rewritten := false;
  inv_done := false;
  undefine ext_line;
  seq := 0;
end;
end;

----------------------------------------------------------------------
-- One clock cycle of the tag and miss-entry pipeline
----------------------------------------------------------------------

-- Send a request back to its warp's queue. A store or atomic stays
-- accepted, because a drain must still carry it out.
procedure requeue(w : warp_t; i : idx_t);
begin
  if prog[w][i].kind = K_LD then
    prog[w][i].st := O_WAIT;
  else
    prog[w][i].st := O_REPLAY;
  end;
  undefine prog[w][i].after_inv;
end;

procedure replay(w : warp_t; i : idx_t; table : boolean);
begin
  if table then
    prog[w][i].st := O_HELD;
    if prog[w][i].kind = K_AT then
      prog[w][i].st := O_EXPEND;
    end;
  else
    requeue(w, i);
    -- Squash the warp's younger request so that it cannot pass this one
    if PIPE_SQUASH & tstage.valid then
      if !tstage.table & tstage.w = w then
        requeue(w, tstage.i);
        clear_stage(tstage);
      end;
    end;
  end;
end;

ruleset pick : pick_t do
rule "clock"
  true
==>
var pre_tag : array [line_t] of boolean;
var pre_mark : array [entry_t] of array [line_t] of boolean;
var pre_wait : array [warp_t] of array [idx_t] of boolean;
var rp : rport_r;
var fp : rport_r;
var fill_mark : array [line_t] of boolean;
var bp : bport_r;
var inv : boolean;
var hist_old : array [line_t] of boolean;
var fill_now : array [line_t] of boolean;
var w : warp_t;
var i : idx_t;
var l : line_t;
var hit : boolean;
var done : boolean;
var found : boolean;
var fw : warp_t;
var fi : idx_t;
var best : stamp_t;
var r : resp_t;
var d : val_t;
begin
  -- Sample the flops and ports at the start of the cycle
  for m : line_t do
    pre_tag[m] := l1[m].tag;
    hist_old[m] := hist[m];
    hist[m] := false;
    fill_now[m] := false;
  end;
  for e : entry_t do
    for m : line_t do
      pre_mark[e][m] := me[e].valid & me[e].slot[m].mark;
    end;
  end;
  for ww : warp_t do
    for ii : idx_t do
      pre_wait[ww][ii] := prog[ww][ii].st = O_FILL;
    end;
  end;
  rp := rport;
  fp := fport;
  bp := bport;
  inv := inv_req;
  if fp.valid then
    fill_now[fp.l] := true;
    if me[fp.e].burst then
      for m : line_t do
        fill_now[m] := true;
      end;
    end;
    -- The fill stage reads the marks in its own cycle; the other choice
    -- reads them a cycle early, when the response register is loaded
    for m : line_t do
      if FILL_STAGE_MARK then
        fill_mark[m] := pre_mark[fp.e][m];
      else
        fill_mark[m] := fmark[m];
      end;
    end;
  end;

  -- Lookup stage
  if lstage.valid then
    w := lstage.w;
    i := lstage.i;
    l := prog[w][i].line;
    hit := lstage.tag & l1[l].valid;
    if PIPE_REPLAY & (prog[w][i].kind = K_LD | PIPE_REPLAY_WRITES)
       & ((PIPE_REPLAY_TAG & hist_old[l]) | fill_now[l] | inv) then
      replay(w, i, lstage.table);
    elsif prog[w][i].kind = K_LD then
      prog[w][i].after_inv := inv_done;
      if line_blocked(l) then
        replay(w, i, false);
      elsif hit then
        check_load(w, i, l1[l].val);
        prog[w][i].result := l1[l].val;
        close_op(w, i, O_DONE);
      else
        done := false;
        for e : entry_t do
          if !done & me[e].valid & me[e].slot[l].out & !me[e].slot[l].mark then
            prog[w][i].st := O_FILL;
            prog[w][i].entry := e;
            done := true;
          end;
        end;
        for e : entry_t do
          if !done & me[e].valid & !me[e].slot[l].out then
            me[e].slot[l].out := true;
            me[e].slot[l].mark := false;
            fill[e][l].st := T_ISSUED;
            prog[w][i].st := O_FILL;
            prog[w][i].entry := e;
            done := true;
          end;
        end;
        for e : entry_t do
          if !done & !me[e].valid then
            alloc_entry(e, l, !l1[1 - l].valid & !line_out(1 - l)
                              & (!REVIEWED_R5_BURST | !line_blocked(1 - l)));
            prog[w][i].st := O_FILL;
            prog[w][i].entry := e;
            done := true;
          end;
        end;
        if !done then
          replay(w, i, false);
        end;
      end;
    elsif !lstage.table then
      -- Accept a store or atomic into the write table
      prog[w][i].after_inv := inv_done;
      if prog[w][i].kind = K_ST & !FIX_A & !FIX_B then
        send_store(w, i, hit);
      else
        seq := seq + 1;
        prog[w][i].stamp := seq;
        prog[w][i].st := O_HELD;
      end;
    elsif prog[w][i].kind = K_ST then
      send_store(w, i, hit);
    else
      -- Atomic write phase after an EXOKAY read
      prog[w][i].st := O_EXWR;
      prog[w][i].hit := hit;
      if REVIEWED_R5_ATOMIC then
        mark_fills(l);
      end;
      ax[opid(w, i)].st := T_ISSUED;
      ax[opid(w, i)].excl := true;
      ax[opid(w, i)].isread := false;
    end;
    clear_stage(lstage);
  end;

  -- Invalidation before the fill when the fill wins
  if inv & !PIPE_REPLAY then
    for m : line_t do
      l1[m].valid := false;
      undefine l1[m].val;
      hist[m] := true;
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

  -- Fill stage: the line completes a cycle after the read port
  if fp.valid then
    for m : line_t do
      if fill_now[m] then
        assert me[fp.e].valid & me[fp.e].slot[m].out "fill response for no outstanding read";
        for ww : warp_t do
          for ii : idx_t do
            if pre_wait[ww][ii] & prog[ww][ii].st = O_FILL & prog[ww][ii].entry = fp.e & prog[ww][ii].line = m then
              if ctx = C_RUN then
                check_load(ww, ii, fill[fp.e][m].data);
                prog[ww][ii].result := fill[fp.e][m].data;
                close_op(ww, ii, O_DONE);
              else
                close_op(ww, ii, O_DROP);
              end;
            end;
          end;
        end;
        if !fill_mark[m] then
          l1[m].tag := true;
          l1[m].valid := true;
          l1[m].val := fill[fp.e][m].data;
        end;
        hist[m] := true;
        me[fp.e].slot[m].out := false;
        me[fp.e].slot[m].mark := false;
        fill[fp.e][m].st := T_IDLE;
        undefine fill[fp.e][m].data;
      end;
    end;
    me[fp.e].burst := false;
    if !me[fp.e].slot[0].out & !me[fp.e].slot[1].out then
      undefine me[fp.e];
      me[fp.e].valid := false;
    end;
  end;
  -- Read port: exclusive read responses
  if rp.valid & !rp.isfill then
    w := rp.w;
    i := rp.i;
    r := ax[opid(w, i)].resp;
    if r != R_SLVERR then
      d := ax[opid(w, i)].data;
    end;
    free_ax(opid(w, i));
    assert prog[w][i].st = O_EXRD "exclusive read response for no sequence";
    if REVIEWED_R4 & r != R_EXOKAY then
      fault_op(w, i);
    elsif r = R_SLVERR then
      send_exread(w, i);
    else
      prog[w][i].rdval := d;
      prog[w][i].result := d;
      prog[w][i].st := O_EXPEND;
    end;
  end;
  -- Move a fill response into the fill stage
  undefine fport;
  fport.valid := false;
  undefine fmark;
  if rp.valid & rp.isfill then
    fport := rp;
    if !FILL_STAGE_MARK then
      for m : line_t do
        fmark[m] := pre_mark[rp.e][m];
      end;
    end;
  end;
  undefine rport;
  rport.valid := false;

  -- Write response port
  if bp.valid then
    w := bp.w;
    i := bp.i;
    r := ax[opid(w, i)].resp;
    l := prog[w][i].line;
    free_ax(opid(w, i));
    if prog[w][i].kind = K_ST then
      assert prog[w][i].st = O_SENT "write response for no outstanding store";
      close_op(w, i, O_DONE);
    else
      assert prog[w][i].st = O_EXWR "write response for no exclusive write";
      if r = R_EXOKAY then
        if prog[w][i].hit & l1[l].valid then
          l1[l].val := writer(w, i);
        end;
        close_op(w, i, O_DONE);
      elsif !REVIEWED_R4 then
        send_exread(w, i);
      elsif r = R_SLVERR then
        fault_op(w, i);
      elsif !ENFORCE_LIMIT | prog[w][i].tries <= RETRY_LIMIT then
        send_exread(w, i);
      else
        fault_op(w, i);
      end;
    end;
    undefine bport;
    bport.valid := false;
  end;

  -- Invalidation after the fill when invalidation wins
  if inv & PIPE_REPLAY then
    for m : line_t do
      l1[m].valid := false;
      undefine l1[m].val;
      hist[m] := true;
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
  if inv then
    inv_done := true;
  end;
  inv_req := false;

  -- Advance the tag stage, whose tag read saw the start of this cycle
  lstage := tstage;
  if lstage.valid then
    lstage.tag := pre_tag[prog[lstage.w][lstage.i].line];
  end;
  clear_stage(tstage);

  -- Start the oldest ready held write, ahead of the warps
  found := false;
  best := ALLOPS;
  for ww : warp_t do
    for ii : idx_t do
      if write_ready(ww, ii) & prog[ww][ii].stamp <= best then
        found := true;
        best := prog[ww][ii].stamp;
        fw := ww;
        fi := ii;
      end;
    end;
  end;
  if found & prog[fw][fi].kind = K_AT then
    send_exread(fw, fi);
    found := false;
  end;
  if !found then
    for ww : warp_t do
      for ii : idx_t do
        if !found & prog[ww][ii].st = O_EXPEND then
          found := true;
          fw := ww;
          fi := ii;
        end;
      end;
    end;
  end;
  if found then
    prog[fw][fi].st := O_TPIPE;
    tstage.valid := true;
    tstage.w := fw;
    tstage.i := fi;
    tstage.table := true;
  elsif pick < WARPS then
    -- Enter the warp's oldest waiting request, or while draining only a
    -- replayed store or atomic
    done := false;
    for ii : idx_t do
      if !done & (prog[pick][ii].st = O_WAIT | prog[pick][ii].st = O_REPLAY) then
        done := true;
        if ctx = C_RUN | prog[pick][ii].st = O_REPLAY then
          prog[pick][ii].st := O_PIPE;
          tstage.valid := true;
          tstage.w := pick;
          tstage.i := ii;
          tstage.table := false;
        end;
      end;
    end;
  end;
end;
end;

----------------------------------------------------------------------
-- Fabric
----------------------------------------------------------------------

ruleset e : entry_t; l : line_t do
  rule "slave reads a line for a fill"
    fill[e][l].st = T_ISSUED
  ==>
  begin
    fill[e][l].st := T_PERFORMED;
    fill[e][l].data := mem[l];
  end;

  rule "fill response reaches the read port"
    fill[e][l].st = T_PERFORMED & !rport.valid
    & (me[e].valid & me[e].burst -> fill[e][1 - l].st = T_PERFORMED)
  ==>
  begin
    fill[e][l].st := T_PORT;
    if me[e].valid & me[e].burst then
      fill[e][1 - l].st := T_PORT;
    end;
    rport.valid := true;
    rport.isfill := true;
    rport.e := e;
    rport.l := l;
  end;
end;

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

  rule "exclusive read response reaches the read port"
    ax[opid(w, i)].st = T_PERFORMED & ax[opid(w, i)].isread & !rport.valid
  ==>
  begin
    ax[opid(w, i)].st := T_PORT;
    rport.valid := true;
    rport.isfill := false;
    rport.w := w;
    rport.i := i;
  end;

  rule "write response reaches the write port"
    ax[opid(w, i)].st = T_PERFORMED & !ax[opid(w, i)].isread & !bport.valid
  ==>
  begin
    ax[opid(w, i)].st := T_PORT;
    bport.valid := true;
    bport.w := w;
    bport.i := i;
  end;
end;

----------------------------------------------------------------------
-- Environment: other masters, software, kill
----------------------------------------------------------------------

ruleset l : line_t do
  rule "another master stores into the monitored granule"
    monitor[l]
  ==>
  begin
    monitor[l] := false;
  end;

  rule "memory is rewritten and software requests an invalidation"
    EVENT = 2 & !rewritten & !killed & ctx = C_RUN
    & (exists e : entry_t do me[e].valid end)
    & !(exists w : warp_t do exists i : idx_t do
          prog[w][i].line = l & is_write(prog[w][i].kind)
          & (prog[w][i].st = O_HELD | prog[w][i].st = O_SENT | prog[w][i].st = O_EXRD
             | prog[w][i].st = O_EXPEND | prog[w][i].st = O_EXWR
             | prog[w][i].st = O_TPIPE) end end)
  ==>
  begin
    mem[l] := EXT;
    mpos[l] := mpos[l] + 1;
    vpos[EXT] := mpos[l];
    monitor[l] := false;
    ext_line := l;
    rewritten := true;
    inv_req := true;
  end;
end;

rule "APB kill"
  EVENT = 1 & ctx = C_RUN & !killed
==>
begin
  killed := true;
  drain();
end;

rule "kill done"
  ctx = C_DRAIN & !tstage.valid & !lstage.valid
  & !(exists e : entry_t do me[e].valid end)
  & !(exists w : warp_t do exists i : idx_t do
        prog[w][i].st = O_HELD | prog[w][i].st = O_SENT | prog[w][i].st = O_PIPE | prog[w][i].st = O_TPIPE
        | prog[w][i].st = O_REPLAY
        | prog[w][i].st = O_EXRD | prog[w][i].st = O_EXPEND | prog[w][i].st = O_EXWR end end)
==>
begin
  ctx := C_HALT;
end;

----------------------------------------------------------------------
-- Properties
----------------------------------------------------------------------

function fabric_idle() : boolean;
begin
  if rport.valid | fport.valid | bport.valid then
    return false;
  end;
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
    (l1[l].valid & !write_in_flight(l) & !inv_req) -> l1[l].val = mem[l]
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
    is_write(prog[w][i].kind) -> prog[w][i].st != O_DROP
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

invariant "load waits on a miss entry that has no read for it"
  forall w : warp_t do forall i : idx_t do
    prog[w][i].st = O_FILL -> (me[prog[w][i].entry].valid
                               & me[prog[w][i].entry].slot[prog[w][i].line].out)
  end end;

invariant "warp requests out of program order"
  forall w : warp_t do
    (prog[w][1].kind != K_NONE & prog[w][1].st != O_WAIT & prog[w][1].st != O_REPLAY
     & prog[w][1].st != O_SKIP & prog[w][1].st != O_DROP)
    -> (prog[w][0].st != O_WAIT & prog[w][0].st != O_REPLAY)
  end;

liveness "every operation and transaction ends"
  quiescent();
