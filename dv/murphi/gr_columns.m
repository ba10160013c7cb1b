-- Column ownership protocol

const
  NCOL: 3;
  NONE: NCOL;
  QDEPTH: 2;
  FDEPTH: 2;
  RDEPTH: 2;
  LMIN: 1;
  LMAX: 2;
  WMAX: 1;
  MAXCOLS: WMAX + 1;
  TSMOD: 4;
  EVMOD: 4;
  ACC_LIMIT: 3;

type
  col_t: 0..NCOL-1;
  colx_t: 0..NCOL;
  ts_t: 0..TSMOD-1;
  evn_t: 0..EVMOD-1;
  lat_t: LMIN..LMAX;
  win_t: 0..WMAX;

  col_state_t: enum {
    C_FREE, C_OPEN, C_WAITING, C_PENDING, C_QUEUED,
    C_IN_CORE, C_CONVERTING, C_RETURNING
  };

  pending_t: record
    col: col_t;
    ts: ts_t;
  end;

  entry_t: record
    evn: evn_t;
    header_sent: boolean;
    ncols: 0..MAXCOLS;
    cols: array [0..MAXCOLS-1] of col_t;
    overflow: 0..ACC_LIMIT;
  end;

  word_kind_t: enum { W_EVENT, W_COLUMN };

  word_t: record
    kind: word_kind_t;
    evn: evn_t;
    count: 0..MAXCOLS;
    col: col_t;
  end;

  core_state_t: enum { K_IDLE, K_EVENT, K_CONV };
  phase_t: enum { H_IDLE, H_REQ, H_RELEASE };
  target_t: enum { T_BUNCH, T_CORE };

var
  -- settings
  lat: lat_t;
  win: win_t;

  -- column states
  st: array [col_t] of col_state_t;

  -- gr_colmgr
  ts: ts_t;
  open_col: colx_t;
  wait_col: colx_t;

  -- gr_l1m
  pend: array [0..NCOL-1] of pending_t;
  pcount: 0..NCOL;
  queue: array [0..QDEPTH-1] of entry_t;
  qcount: 0..QDEPTH;
  evn_next: evn_t;

  -- crossings
  fifo: array [0..FDEPTH-1] of word_t;
  fcount: 0..FDEPTH;
  ret: array [0..RDEPTH-1] of col_t;
  rcount: 0..RDEPTH;

  -- core
  core_st: core_state_t;
  cur_evn: evn_t;
  left: 0..MAXCOLS;
  conv_col: col_t;

  -- soft reset handshake, each level read directly by the other domain
  phase: phase_t;
  target: target_t;
  req: boolean;
  ack: boolean;

  -- event checker
  out_next: evn_t;
  inflight: 0..ACC_LIMIT;

  -- match checker, committed bunches not yet given to an accept, by age
  unclaimed: array [0..LMAX+WMAX] of boolean;

function age(t: ts_t): ts_t;
begin
  return (ts + TSMOD - t) % TSMOD;
end;

function bunch_in_reset(): boolean;
begin
  return phase = H_RELEASE & target = T_BUNCH;
end;

function core_held(): boolean;
begin
  return req | ack;
end;

-- Queue helpers

procedure pop_pending();
begin
  for i: 0..NCOL-2 do
    if i + 1 < pcount then
      pend[i] := pend[i + 1];
    end;
  end;
  pcount := pcount - 1;
  undefine pend[pcount];
end;

procedure pop_queue();
begin
  for i: 0..QDEPTH-2 do
    if i + 1 < qcount then
      queue[i] := queue[i + 1];
    end;
  end;
  qcount := qcount - 1;
  undefine queue[qcount];
end;

procedure push_word(w: word_t);
begin
  assert fcount < FDEPTH "write into a full bunch-to-core FIFO";
  fifo[fcount] := w;
  fcount := fcount + 1;
end;

procedure pop_word();
begin
  for i: 0..FDEPTH-2 do
    if i + 1 < fcount then
      fifo[i] := fifo[i + 1];
    end;
  end;
  fcount := fcount - 1;
  undefine fifo[fcount];
end;

procedure pop_return();
begin
  for i: 0..RDEPTH-2 do
    if i + 1 < rcount then
      ret[i] := ret[i + 1];
    end;
  end;
  rcount := rcount - 1;
  undefine ret[rcount];
end;

procedure free_col(c: col_t);
begin
  st[c] := C_FREE;
end;

-- Event checker

procedure emit(e: evn_t);
begin
  assert inflight > 0 "event leaves the core with no accept in flight";
  assert e = out_next "event leaves the core out of order";
  out_next := (out_next + 1) % EVMOD;
  inflight := inflight - 1;
end;

-- Match one accept

procedure accept();
var
  matched: array [0..MAXCOLS-1] of col_t;
  m: 0..MAXCOLS;
begin
  -- collect the head entries inside the window
  m := 0;
  undefine matched;
  while pcount > 0 & age(pend[0].ts) >= lat do
    assert age(pend[0].ts) <= lat + win "expired column at the pending head";
    assert m < MAXCOLS "more matching columns than the window holds";
    assert unclaimed[age(pend[0].ts)] "column matched by a second accept";
    unclaimed[age(pend[0].ts)] := false;
    matched[m] := pend[0].col;
    m := m + 1;
    pop_pending();
  end;

  for a: 0..LMAX+WMAX do
    if a >= lat & a <= lat + win then
      assert !unclaimed[a] "committed column in the window left unmatched";
    end;
  end;

  cover m = 0 "accept with no column";
  cover m = MAXCOLS "accept with a full window";

  if qcount = QDEPTH then
    -- record an overflow and release its columns
    cover m > 0 "overflow releases columns";
    queue[QDEPTH-1].overflow := queue[QDEPTH-1].overflow + 1;
    for i: 0..MAXCOLS-1 do
      if i < m then
        free_col(matched[i]);
      end;
    end;
  else
    -- add a queue entry
    queue[qcount].evn := evn_next;
    queue[qcount].header_sent := false;
    queue[qcount].ncols := m;
    queue[qcount].overflow := 0;
    undefine queue[qcount].cols;
    for i: 0..MAXCOLS-1 do
      if i < m then
        queue[qcount].cols[i] := matched[i];
        st[matched[i]] := C_QUEUED;
      end;
    end;
    qcount := qcount + 1;
  end;

  evn_next := (evn_next + 1) % EVMOD;
  inflight := inflight + 1;
end;

-- Bunch domain

ruleset hit: boolean do
ruleset acc: boolean do
  rule "bunch edge"
    (hit -> (wait_col != NONE & !bunch_in_reset())) &
    (acc -> (inflight < ACC_LIMIT & !bunch_in_reset()))
  ==>
  begin
    -- advance the timestamp and age the match checker
    ts := (ts + 1) % TSMOD;
    for a := LMAX+WMAX to 1 by -1 do
      unclaimed[a] := unclaimed[a - 1];
    end;
    unclaimed[0] := false;

    -- decide the waiting column
    if wait_col != NONE then
      assert st[wait_col] = C_WAITING "waiting column in another state";
      if hit then
        pend[pcount].col := wait_col;
        pend[pcount].ts := ts;
        pcount := pcount + 1;
        st[wait_col] := C_PENDING;
        unclaimed[0] := true;
      else
        free_col(wait_col);
      end;
    end;

    -- move the open column to waiting
    wait_col := open_col;
    if wait_col != NONE then
      st[wait_col] := C_WAITING;
    end;
    open_col := NONE;

    -- match the accept of this bunch
    if acc then
      accept();
    end;

    -- release columns no later accept can match
    while pcount > 0 & age(pend[0].ts) >= lat + win do
      free_col(pend[0].col);
      pop_pending();
    end;
    for a: 0..LMAX+WMAX do
      if a >= lat + win then
        unclaimed[a] := false;
      end;
    end;

    cover phase = H_IDLE & !exists c: col_t do st[c] = C_FREE end
      "blind bunch";

    -- open the first free column
    if phase = H_IDLE then
      for c: col_t do
        if open_col = NONE & st[c] = C_FREE then
          open_col := c;
          st[c] := C_OPEN;
        end;
      end;
    end;
  end;
end;
end;

rule "stream writer"
  phase = H_IDLE & qcount > 0 & fcount < FDEPTH
==>
var
  w: word_t;
begin
  undefine w;
  alias head: queue[0] do
    if !head.header_sent then
      -- send the event header
      w.kind := W_EVENT;
      w.evn := head.evn;
      w.count := head.ncols;
      head.header_sent := true;
    elsif head.ncols > 0 then
      -- send the next column
      w.kind := W_COLUMN;
      w.col := head.cols[0];
      st[head.cols[0]] := C_IN_CORE;
      for i: 0..MAXCOLS-2 do
        if i + 1 < head.ncols then
          head.cols[i] := head.cols[i + 1];
        end;
      end;
      head.ncols := head.ncols - 1;
      undefine head.cols[head.ncols];
    else
      -- send one overflow record
      assert head.overflow > 0 "finished entry left in the queue";
      head.evn := (head.evn + 1) % EVMOD;
      head.overflow := head.overflow - 1;
      w.kind := W_EVENT;
      w.evn := head.evn;
      w.count := 0;
    end;
    push_word(w);

    if head.header_sent & head.ncols = 0 & head.overflow = 0 then
      pop_queue();
    end;
  end;
end;

-- Stop reading the return FIFO once the request is raised, because the core
-- clears its write pointer when it acknowledges.
rule "free a returned column"
  phase = H_IDLE & rcount > 0
==>
begin
  assert st[ret[0]] = C_RETURNING "return of a column not handed to the core";
  free_col(ret[0]);
  pop_return();
end;

-- Core domain

rule "core reads the stream"
  !core_held() & fcount > 0 & core_st != K_CONV
==>
begin
  alias w: fifo[0] do
    if core_st = K_IDLE then
      if w.kind != W_EVENT then
        error "COLUMN entry outside an event";
      end;
      if w.count = 0 then
        emit(w.evn);
      else
        core_st := K_EVENT;
        cur_evn := w.evn;
        left := w.count;
      end;
    else
      if w.kind != W_COLUMN then
        error "EVENT entry inside an event";
      end;
      assert st[w.col] = C_IN_CORE "conversion of a column not handed to the core";
      conv_col := w.col;
      st[w.col] := C_CONVERTING;
      core_st := K_CONV;
    end;
  end;
  pop_word();
end;

rule "core finishes a column"
  !core_held() & core_st = K_CONV & rcount < RDEPTH
==>
begin
  ret[rcount] := conv_col;
  rcount := rcount + 1;
  st[conv_col] := C_RETURNING;
  undefine conv_col;
  left := left - 1;
  if left = 0 then
    emit(cur_evn);
    core_st := K_IDLE;
    undefine cur_evn;
    undefine left;
  else
    core_st := K_EVENT;
  end;
end;

-- Soft reset handshake

ruleset t: target_t do
  rule "request a soft reset"
    phase = H_IDLE
  ==>
  begin
    phase := H_REQ;
    target := t;
    req := true;
  end;
end;

rule "core aborts and acknowledges"
  req & !ack
==>
begin
  -- drop the event in work
  if core_st != K_IDLE then
    assert cur_evn = out_next "aborted event is not the oldest";
    out_next := (out_next + 1) % EVMOD;
    inflight := inflight - 1;
  end;
  core_st := K_IDLE;
  undefine cur_evn;
  undefine left;
  undefine conv_col;
  ack := true;
end;

rule "core releases"
  !req & ack
==>
begin
  ack := false;
end;

rule "bunch clears the crossings"
  phase = H_REQ & ack
==>
var
  lost: 0..ACC_LIMIT;
begin
  cover exists c: col_t do st[c] = C_CONVERTING end "soft reset during a conversion";
  cover rcount > 0 "soft reset with a return in flight";
  cover fcount = FDEPTH "soft reset with a full bunch-to-core FIFO";
  cover target = T_BUNCH & qcount > 0 "bunch reset with queued events";

  -- free every column handed to the core
  for c: col_t do
    if st[c] = C_IN_CORE | st[c] = C_CONVERTING | st[c] = C_RETURNING then
      free_col(c);
    end;
  end;

  -- count the events dropped with the FIFO
  lost := 0;
  for i: 0..FDEPTH-1 do
    if i < fcount then
      if fifo[i].kind = W_EVENT then
        lost := lost + 1;
      end;
    end;
  end;
  out_next := (out_next + lost) % EVMOD;
  inflight := inflight - lost;

  -- Drop a partly sent head entry. Its header was in the cleared FIFO, so
  -- sending its remaining columns would reach the core without an EVENT.
  if qcount > 0 then
    if queue[0].header_sent then
      cover queue[0].ncols > 0 "soft reset inside a queue entry";
      for i: 0..MAXCOLS-1 do
        if i < queue[0].ncols then
          free_col(queue[0].cols[i]);
        end;
      end;
      queue[0].ncols := 0;
      undefine queue[0].cols;
      if queue[0].overflow = 0 then
        pop_queue();
      end;
    end;
  end;

  -- clear both sides of every crossing
  fcount := 0;
  undefine fifo;
  rcount := 0;
  undefine ret;

  -- reset the bunch units
  if target = T_BUNCH then
    for c: col_t do
      free_col(c);
    end;
    open_col := NONE;
    wait_col := NONE;
    pcount := 0;
    undefine pend;
    qcount := 0;
    undefine queue;
    out_next := evn_next;
    inflight := 0;
    for a: 0..LMAX+WMAX do
      unclaimed[a] := false;
    end;
  end;

  req := false;
  phase := H_RELEASE;
end;

rule "bunch releases"
  phase = H_RELEASE & !ack
==>
begin
  phase := H_IDLE;
  undefine target;
end;

-- Start

ruleset l: lat_t do
ruleset w: win_t do
  startstate "reset"
  begin
    lat := l;
    win := w;
    for c: col_t do
      st[c] := C_FREE;
    end;
    ts := 0;
    open_col := NONE;
    wait_col := NONE;
    undefine pend;
    pcount := 0;
    undefine queue;
    qcount := 0;
    evn_next := 0;
    undefine fifo;
    fcount := 0;
    undefine ret;
    rcount := 0;
    core_st := K_IDLE;
    undefine cur_evn;
    undefine left;
    undefine conv_col;
    phase := H_IDLE;
    undefine target;
    req := false;
    ack := false;
    out_next := 0;
    inflight := 0;
    for a: 0..LMAX+WMAX do
      unclaimed[a] := false;
    end;
  end;
end;
end;

-- Ownership

function ownership_ok(): boolean;
var
  n: array [col_t] of 0..NCOL;
  held: array [col_t] of col_state_t;
begin
  -- find the holder of every column
  for c: col_t do
    n[c] := 0;
    held[c] := C_FREE;
  end;
  if open_col != NONE then
    n[open_col] := n[open_col] + 1;
    held[open_col] := C_OPEN;
  end;
  if wait_col != NONE then
    n[wait_col] := n[wait_col] + 1;
    held[wait_col] := C_WAITING;
  end;
  for i: 0..NCOL-1 do
    if i < pcount then
      n[pend[i].col] := n[pend[i].col] + 1;
      held[pend[i].col] := C_PENDING;
    end;
  end;
  for q: 0..QDEPTH-1 do
    if q < qcount then
      for i: 0..MAXCOLS-1 do
        if i < queue[q].ncols then
          n[queue[q].cols[i]] := n[queue[q].cols[i]] + 1;
          held[queue[q].cols[i]] := C_QUEUED;
        end;
      end;
    end;
  end;
  for i: 0..FDEPTH-1 do
    if i < fcount then
      if fifo[i].kind = W_COLUMN then
        n[fifo[i].col] := n[fifo[i].col] + 1;
        held[fifo[i].col] := C_IN_CORE;
      end;
    end;
  end;
  if core_st = K_CONV then
    n[conv_col] := n[conv_col] + 1;
    held[conv_col] := C_CONVERTING;
  end;
  for i: 0..RDEPTH-1 do
    if i < rcount then
      n[ret[i]] := n[ret[i]] + 1;
      held[ret[i]] := C_RETURNING;
    end;
  end;

  -- A column the core dropped on an abort is held nowhere until the clear.
  for c: col_t do
    if n[c] > 1 then
      return false;
    end;
    if n[c] = 0 & st[c] != C_FREE &
       !(st[c] = C_CONVERTING & ack & core_st = K_IDLE) then
      return false;
    end;
    if n[c] = 1 & st[c] != held[c] then
      return false;
    end;
  end;
  return true;
end;

-- Events held

function events_held(): 0..16;
var
  n: 0..16;
begin
  n := 0;
  for q: 0..QDEPTH-1 do
    if q < qcount then
      if !queue[q].header_sent then
        n := n + 1;
      end;
      n := n + queue[q].overflow;
    end;
  end;
  for i: 0..FDEPTH-1 do
    if i < fcount then
      if fifo[i].kind = W_EVENT then
        n := n + 1;
      end;
    end;
  end;
  if core_st != K_IDLE then
    n := n + 1;
  end;
  return n;
end;

function pending_in_order(): boolean;
begin
  for i: 0..NCOL-2 do
    if i + 1 < pcount then
      if age(pend[i].ts) <= age(pend[i + 1].ts) then return false; end;
    end;
  end;
  for i: 0..NCOL-1 do
    if i < pcount then
      if age(pend[i].ts) >= lat + win then return false; end;
    end;
  end;
  return true;
end;

invariant "every column in exactly one place and state"
  ownership_ok();

invariant "at most two speculative columns"
  (forall c: col_t do st[c] != C_OPEN | open_col = c end) &
  (forall c: col_t do st[c] != C_WAITING | wait_col = c end);

invariant "every accept in flight is held once"
  events_held() = inflight;

invariant "event counter consistent"
  evn_next = (out_next + inflight) % EVMOD;

invariant "pending list in TS order and unexpired"
  pending_in_order();

invariant "pending list holds every unclaimed committed bunch"
  forall a: 0..LMAX+WMAX do
    unclaimed[a] = exists i: 0..NCOL-1 do
      i < pcount & age(pend[i].ts) = a
    end
  end;

invariant "at most one column converting"
  forall c: col_t do
    forall d: col_t do
      c = d | st[c] != C_CONVERTING | st[d] != C_CONVERTING
    end
  end;

invariant "handshake idle when no reset"
  phase = H_IDLE -> (!req & !ack);

cover "three columns pending"
  pcount = NCOL;

cover "overflow record behind a full queue"
  qcount = QDEPTH & queue[QDEPTH-1].overflow > 0;

cover "overflow records at the queue head"
  qcount > 0 & queue[0].header_sent & queue[0].overflow > 0;

liveness "every accept leaves and every column comes back"
  inflight = 0 & phase = H_IDLE &
  (forall c: col_t do st[c] = C_FREE | st[c] = C_OPEN | st[c] = C_WAITING end);
