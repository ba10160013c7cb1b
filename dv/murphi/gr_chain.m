-- Token chain readout

-- Every chip runs on the common bunch clock, so one rule is one bunch edge
-- for the whole chain. The rule's parameters are the free choices of the
-- edge: a soft-reset request, the pace of the handshakes, a step of one
-- chip's core and the next step of the DAQ.

const
  NCHIP: 3;
  WORDC: 3;
  EOEC: 2;
  MAPW: 2;
  -- One bunch clock short of a record with two map words
  HOLD_LIMIT: WORDC + MAPW * WORDC + EOEC + 1;
  -- Words of a long cut map still in the FIFO once its eof has entered it
  AHEAD: MAPW + 2;
  HS_SLOW: 1;
  RESETS: 1;
  READS: 2;
  TRAINS: 2;
  PEND_MAX: RESETS * (2 * HS_SLOW + 4);

type
  chip_t: 0..NCHIP-1;
  mapw_t: 0..MAPW;
  fpos_t: 0..MAPW + 2;
  ahead_t: 0..AHEAD;
  cyc_t: 0..WORDC + EOEC;
  elapsed_t: 0..HOLD_LIMIT + 1;

  phase_t: enum { P_IDLE, P_ACQ, P_CONV, P_CONVERTED, P_READOUT, P_DONE };
  fifo_t: enum { F_EMPTY, F_LATE, F_VISIBLE };
  rec_t: enum { R_IDLE, R_HEAD, R_MAP, R_EOE, R_GAP, R_END };
  hs_t: enum { H_IDLE, H_DRAIN, H_REQ, H_CLR };
  step_t: enum { S_BEFORE, S_ACQ, S_CONV };
  tok_t: enum { T_LOW, T_UP, T_GLITCH, T_DONE };

  chip_state_t: record
    -- train phase in gr_fcmd, and an end of train kept during a drop
    phase: phase_t;
    lost: boolean;
    held: boolean;

    -- map in the uplink FIFO: header, end of event, then the map words
    fifo: fifo_t;
    mapw: mapw_t;
    fpos: fpos_t;

    -- words of a cut map ahead of that map, the last with eof, and the rest
    -- of a long cut map still in the train map
    ahead: ahead_t;
    tail: boolean;

    -- token input, kept through a bunch soft reset
    pin: boolean;
    prev: boolean;
    pend: boolean;
    pcnt: 0..PEND_MAX;

    -- record in progress
    rec: rec_t;
    cyc: cyc_t;
    elapsed: elapsed_t;
    sent: mapw_t;
    announced: mapw_t;
    head: boolean;
    eoe: boolean;
    nomap: boolean;
    closed: boolean;
    soft: boolean;
    trunc: boolean;
    drop: boolean;

    -- soft-reset handshake
    hs: hs_t;
    target_bx: boolean;
    hcnt: 0..HS_SLOW;
    done: boolean;
  end;

var
  chip: array [chip_t] of chip_state_t;
  resets_left: 0..RESETS;
  glitches_left: 0..1;

  -- DAQ
  trains_left: 0..TRAINS - 1;
  reads_left: 0..READS;
  step: step_t;
  tok: tok_t;
  next_chip: 0..NCHIP;

-- Levels seen by one chip during a cycle

function holding(var c: chip_state_t): boolean;
begin
  return c.rec != R_IDLE | c.pend;
end;

function driving(var c: chip_state_t): boolean;
begin
  return c.rec = R_HEAD | c.rec = R_MAP | c.rec = R_EOE;
end;

function in_reset(var c: chip_state_t): boolean;
begin
  return c.hs = H_CLR & c.target_bx;
end;

function quiesced(var c: chip_state_t): boolean;
begin
  return c.hs = H_REQ | c.hs = H_CLR;
end;

function visible(var c: chip_state_t): boolean;
begin
  return c.fifo = F_VISIBLE & !quiesced(c);
end;

-- The record reads the map only once no word of a cut map is ahead of it
function readable(var c: chip_state_t): boolean;
begin
  return visible(c) & c.ahead = 0;
end;

function waiting_hs(var c: chip_state_t): boolean;
begin
  return c.hs = H_REQ | c.hs = H_CLR;
end;

-- A map word that starts at elapsed cycle p leaves room for the end-of-event
-- word, the released cycle and the end-readout pulse inside the hold limit.
function fits(p: elapsed_t): boolean;
begin
  return p + WORDC + EOEC + 1 <= HOLD_LIMIT;
end;

procedure clear_record(var c: chip_state_t);
begin
  c.rec := R_IDLE;
  undefine c.cyc;
  undefine c.elapsed;
  undefine c.sent;
  undefine c.announced;
  undefine c.head;
  undefine c.eoe;
  undefine c.nomap;
  undefine c.closed;
  undefine c.soft;
  undefine c.trunc;
end;

procedure empty_fifo(var c: chip_state_t);
begin
  c.fifo := F_EMPTY;
  undefine c.mapw;
  undefine c.fpos;
end;

-- Take the next FIFO word and check that it is the one the reader expects
procedure pop(var c: chip_state_t; expected: fpos_t);
begin
  assert c.fifo = F_VISIBLE "read from an empty FIFO";
  assert c.fpos = expected "FIFO word out of place";
  if c.fpos = c.mapw + 1 then
    empty_fifo(c);
  else
    c.fpos := c.fpos + 1;
  end;
end;

-- One bunch edge of one chip. o is the chip before the edge, n after it.
-- A step of the core ends the conversion, writes the eof of a long cut map
-- into the FIFO, or makes the map that this edge cuts a long one.
procedure chip_edge(var n: chip_state_t; var o: chip_state_t; pin_in: boolean;
                    request: 0..2; fast: boolean; core_step: boolean;
                    conv_kind: 0..3; acq_rise: boolean; conv_fall: boolean);
var
  conv_end: boolean;
  long_cut: boolean;
  filled: boolean;
  hold: boolean;
  cut: boolean;
  rise: boolean;
  want: boolean;
  start: boolean;
  popped: boolean;
  map_valid: boolean;
  len: 0..WORDC + EOEC;
begin
  filled := core_step & o.tail;
  conv_end := core_step & !o.tail & o.phase = P_CONV;
  long_cut := core_step & o.rec = R_END;
  hold := o.hs != H_IDLE;
  cut := o.hs = H_CLR;
  rise := o.pin & !o.prev;
  popped := false;
  map_valid := o.phase = P_CONVERTED & !o.lost;

  -- Token input
  n.pin := pin_in;
  n.prev := o.pin;
  assert !(rise & holding(o) & o.rec = R_IDLE) "token while a token is pending";
  want := o.pend | (rise & !holding(o));
  start := want & !hold & !o.done;
  n.pend := want & !start;
  if n.pend then
    if o.pend then
      assert o.pcnt < PEND_MAX "token pending too long";
      n.pcnt := o.pcnt + 1;
    else
      n.pcnt := 0;
    end;
  else
    undefine n.pcnt;
  end;

  -- Record
  if in_reset(o) then
    clear_record(n);
    n.drop := false;
  else
    switch o.rec
    case R_IDLE:
      if start then
        assert !(map_valid & o.fifo = F_EMPTY) "map record with no map in the FIFO";
        n.rec := R_HEAD;
        n.cyc := 0;
        n.elapsed := 1;
        n.sent := 0;
        n.announced := 0;
        n.head := false;
        n.eoe := false;
        n.nomap := !map_valid;
        n.closed := false;
        n.soft := o.phase = P_CONVERTED & o.lost;
        n.trunc := false;
        if map_valid & readable(o) then
          pop(n, 0);
          n.head := true;
          n.announced := o.mapw;
          popped := true;
        end;
      end;

    case R_HEAD, R_MAP, R_EOE:
      n.elapsed := o.elapsed + 1;
      if o.rec = R_EOE then len := EOEC; else len := WORDC; end;

      -- Close at once for a soft reset of either domain
      if (hold | cut) & o.rec != R_EOE then
        n.closed := true;
        n.soft := true;
      end;

      -- Header and end of event into their registers
      if !o.nomap & !n.closed & readable(o) then
        if !o.head & o.rec = R_HEAD & o.cyc = 0 then
          cover true "header read after the token cycle";
          pop(n, 0);
          n.head := true;
          n.announced := o.mapw;
          popped := true;
        elsif o.head & !o.eoe then
          pop(n, 1);
          n.eoe := true;
          popped := true;
        end;
      end;

      -- The column count goes out at the end of the first header cycle.
      -- Only a soft reset may leave a map record without its header.
      if o.rec = R_HEAD & o.cyc = 0 & !n.head & !o.nomap then
        assert n.soft "map record without its header";
        n.closed := true;
      end;

      if o.cyc < len - 1 then
        n.cyc := o.cyc + 1;
      elsif o.rec = R_EOE then
        n.rec := R_GAP;
        undefine n.cyc;
      else
        -- Next map word, or the end of event
        n.cyc := 0;
        if !n.closed & !o.nomap & o.sent < n.announced then
          if !fits(o.elapsed + 1) then
            n.closed := true;
            cover !n.soft "hold limit cuts the record";
          elsif n.eoe & !popped & readable(o) then
            pop(n, o.sent + 2);
            n.sent := o.sent + 1;
            n.rec := R_MAP;
          else
            assert false "map word not in the FIFO in time";
          end;
        end;
        if n.rec != R_MAP | n.sent = o.sent then
          n.rec := R_EOE;
          n.trunc := !o.nomap & (!n.head | n.sent < n.announced);
        end;
      end;

    case R_GAP:
      n.elapsed := o.elapsed + 1;
      n.rec := R_END;

    case R_END:
      assert o.elapsed <= HOLD_LIMIT "end-readout after the hold limit";

      -- Start dropping the rest of a cut map, which fills the FIFO when long
      if !o.nomap & o.fifo != F_EMPTY then
        assert !o.drop "map record cut while a cut map is still dropped";
        n.drop := true;
        if long_cut then
          n.ahead := AHEAD;
          n.tail := true;
        else
          n.ahead := o.mapw + 2 - o.fpos;
        end;
        empty_fifo(n);
      end;
      clear_record(n);
    end;

    -- Drop one word per edge up to eof. While the long map's eof is still
    -- in the train map, every word dropped is replaced.
    if o.drop & !quiesced(o) & o.ahead > 0 & !o.tail then
      n.ahead := o.ahead - 1;
      if o.ahead = 1 then
        n.drop := false;
      end;
    end;
    if filled then
      n.tail := false;
    end;
    if cut then
      n.drop := false;
    end;
  end;

  -- Train phase in gr_fcmd
  if start & o.phase = P_CONVERTED then
    n.phase := P_READOUT;
  end;
  if o.rec = R_END & o.phase = P_READOUT then
    n.phase := P_DONE;
  end;
  if o.held & !o.drop then
    n.phase := P_CONVERTED;
    n.lost := false;
    n.held := false;
  end;
  if o.done & (o.phase = P_CONV | o.phase = P_CONVERTED) then
    n.phase := P_CONVERTED;
    n.lost := true;
    n.held := false;
  end;
  if acq_rise & (o.phase = P_IDLE | o.phase = P_DONE) then
    n.phase := P_ACQ;
    n.lost := false;
  end;
  if conv_fall & o.phase = P_ACQ then
    n.phase := P_CONV;
  end;

  -- Core: the map reaches the FIFO at the end of the conversion, behind the
  -- rest of a cut map. The end of train waits until the drop has ended.
  if conv_end then
    assert o.fifo = F_EMPTY "new map over an unread map";
    if o.drop then
      n.held := true;
    else
      n.phase := P_CONVERTED;
      n.lost := false;
    end;
    n.fpos := 0;
    if conv_kind = 3 then
      n.mapw := MAPW;
    else
      n.mapw := conv_kind;
    end;
    if conv_kind = 3 then
      n.fifo := F_LATE;
    else
      n.fifo := F_VISIBLE;
    end;
  elsif o.fifo = F_LATE then
    n.fifo := F_VISIBLE;
  end;

  -- Soft-reset handshake
  n.done := false;
  switch o.hs
  case H_IDLE:
    if request = 1 then
      n.hs := H_DRAIN;
      n.target_bx := true;
    elsif request = 2 then
      n.hs := H_REQ;
      n.target_bx := false;
      n.hcnt := 0;
    end;
  case H_DRAIN:
    if o.rec = R_IDLE then
      n.hs := H_REQ;
      n.hcnt := 0;
    end;
  case H_REQ:
    if fast | o.hcnt = HS_SLOW then
      -- The core aborts and both sides of the FIFO are cleared
      n.hs := H_CLR;
      n.hcnt := 0;
      empty_fifo(n);
      n.ahead := 0;
      n.tail := false;
    else
      n.hcnt := o.hcnt + 1;
    end;
  case H_CLR:
    if fast | o.hcnt = HS_SLOW then
      n.hs := H_IDLE;
      n.done := true;
      undefine n.target_bx;
      undefine n.hcnt;
    else
      n.hcnt := o.hcnt + 1;
    end;
  end;
end;

-- Start

procedure power_on();
begin
  for i: chip_t do
    chip[i].phase := P_IDLE;
    chip[i].lost := false;
    chip[i].held := false;
    empty_fifo(chip[i]);
    chip[i].ahead := 0;
    chip[i].tail := false;
    chip[i].pin := false;
    chip[i].prev := false;
    chip[i].pend := false;
    undefine chip[i].pcnt;
    clear_record(chip[i]);
    chip[i].drop := false;
    chip[i].hs := H_IDLE;
    undefine chip[i].target_bx;
    undefine chip[i].hcnt;
    chip[i].done := false;
  end;
  resets_left := RESETS;
  glitches_left := 1;
  trains_left := TRAINS - 1;
  reads_left := READS;
  step := S_BEFORE;
  tok := T_LOW;
  next_chip := 0;
end;

startstate "reset"
begin
  power_on();
end;

-- The run ends with i_rst_n once the DAQ has read out the chain twice
rule "run ends"
  reads_left = 0 & tok = T_DONE
==>
begin
  power_on();
end;

-- Bunch edge

-- request: 0 none, else chip (request - 1) / 2 gets a bunch (even) or core
-- (odd) soft reset. core: 0 none, else the core of chip core - 1 takes a
-- step. It ends the conversion with a map of kind words (0 to 2) or of two
-- words that reach the FIFO read side one cycle late (kind 3). With kind 0
-- it may instead write the eof of a long cut map into the FIFO, once the
-- chain is read out, or make the two-word map that chip 0 cuts at this edge
-- a long map. A long map has more words than the model's behind them, which
-- stay in the train map. It sends the same record as a two-word map, so the
-- choice can wait until the cut. The core ends a cut map with one eof word
-- a few edges after the drop starts, as a cut two-word map does here, and the
-- long map adds the drops that outlast the readout. daq: 0 wait, 1 next acquisition step, 2
-- raise start-readout, 3 a second token while chip 0 holds the first. The
-- next train starts once every chip has read out its map.
ruleset request: 0..2 * NCHIP do
ruleset fast: boolean do
ruleset core: 0..NCHIP do
ruleset kind: 0..3 do
ruleset daq: 0..3 do
  rule "bunch edge"
    !(reads_left = 0 & tok = T_DONE) &
    (request = 0 |
     (resets_left > 0 & trains_left > 0 & chip[(request - 1) / 2].hs = H_IDLE)) &
    (!fast | exists i: chip_t do waiting_hs(chip[i]) end) &
    (kind = 0 | core > 0) &
    (core = 0 |
     (chip[core - 1].phase = P_CONV & chip[core - 1].hs = H_IDLE &
      !chip[core - 1].done & !chip[core - 1].held & !chip[core - 1].tail) |
     (kind = 0 & chip[core - 1].tail & tok = T_DONE) |
     (kind = 0 & core = 1 & trains_left > 0 & chip[0].rec = R_END &
      !chip[0].nomap & chip[0].fifo != F_EMPTY & chip[0].mapw = MAPW)) &
    (daq != 1 | step = S_BEFORE | step = S_ACQ |
     (trains_left > 0 & reads_left > 0 & tok = T_DONE &
      forall i: chip_t do chip[i].phase = P_DONE & chip[i].hs = H_IDLE end)) &
    (daq != 2 | ((tok = T_LOW | tok = T_DONE) & reads_left > 0)) &
    (daq != 3 | (tok = T_UP & glitches_left > 0 &
                 (chip[0].rec = R_HEAD | chip[0].rec = R_MAP)))
  ==>
  var
    old: array [chip_t] of chip_state_t;
    pin_in: boolean;
    req: 0..2;
    drivers: 0..NCHIP;
  begin
    old := chip;
    for i: chip_t do
      if i = 0 then
        pin_in := tok = T_UP;
      else
        pin_in := old[i - 1].rec = R_END;
      end;
      req := 0;
      if request > 0 & (request - 1) / 2 = i then
        req := (request - 1) % 2 + 1;
      end;
      chip_edge(chip[i], old[i], pin_in, req, fast, core = i + 1, kind,
                daq = 1 & step != S_ACQ, daq = 1 & step = S_ACQ);
    end;
    if request > 0 then
      resets_left := resets_left - 1;
    end;

    -- DAQ: record order, one record per chip and token, end of the chain
    for i: chip_t do
      if old[i].rec = R_IDLE & chip[i].rec = R_HEAD then
        cover old[i].ahead > 0 & old[i].fifo != F_EMPTY
          "token while a cut map is dropped ahead of the next map";
        cover old[i].phase = P_IDLE "token before acquisition";
        cover old[i].phase = P_ACQ "token during acquisition";
        cover old[i].phase = P_CONV "token during conversion";
        cover old[i].phase = P_CONVERTED & old[i].lost "token after a lost map";
        cover old[i].phase = P_DONE "token after readout";
        cover old[i].phase = P_CONVERTED & !old[i].lost & reads_left = 0
          "map sent at the second readout";
        assert tok = T_UP | tok = T_GLITCH "record without a token";
        assert i = next_chip "record out of chain order";
      end;
      if old[i].rec = R_EOE & chip[i].rec = R_GAP then
        cover old[i].soft & !old[i].nomap & old[i].trunc "record closed by a soft reset";
        cover old[i].soft & old[i].nomap "no-map record with the soft-reset bit";
        assert old[i].nomap -> !old[i].trunc "truncated no-map record";
        cover !old[i].nomap & !old[i].trunc & old[i].announced > 0 "complete map record";
        cover !old[i].nomap & !old[i].trunc & old[i].announced = 0 "empty train record";
      end;
      if old[i].rec = R_END then
        assert i = next_chip "end-readout out of chain order";
        next_chip := next_chip + 1;
        if i = NCHIP - 1 then
          tok := T_DONE;
        end;
      end;
      if old[i].pend & in_reset(old[i]) then
        cover true "token kept through a bunch soft reset";
      end;
      if old[i].drop & old[i].hs = H_CLR then
        cover true "dropping ended by the clear";
      end;
      if core = i + 1 & old[i].phase = P_CONV & old[i].drop & !old[i].tail then
        cover old[i].ahead = AHEAD "end of train behind a FIFO full of a cut map";
        cover true "end of train kept during a drop";
      end;
      if old[i].held & chip[i].phase = P_CONVERTED then
        cover !chip[i].lost "end of train taken once the drop has ended";
      end;
    end;

    drivers := 0;
    for i: chip_t do
      if driving(chip[i]) then drivers := drivers + 1; end;
    end;
    assert drivers <= 1 "two chips drive the line";

    -- DAQ steps
    if daq = 1 then
      if step = S_ACQ then
        step := S_CONV;
      else
        if step = S_CONV then
          trains_left := trains_left - 1;
        end;
        step := S_ACQ;
      end;
    end;
    if daq = 2 then
      tok := T_UP;
      reads_left := reads_left - 1;
      next_chip := 0;
    end;
    if daq = 3 then
      tok := T_GLITCH;
      glitches_left := 0;
      cover true "second token while holding";
    elsif tok = T_GLITCH then
      tok := T_UP;
    end;

  end;
end;
end;
end;
end;
end;

-- Properties

function holders(): 0..NCHIP;
var
  count: 0..NCHIP;
begin
  count := 0;
  for i: chip_t do
    if holding(chip[i]) | (chip[i].pin & !chip[i].prev) then
      count := count + 1;
    end;
  end;
  return count;
end;

invariant "at most one chip drives the line"
  forall i: chip_t do
    forall j: chip_t do
      i = j | !driving(chip[i]) | !driving(chip[j])
    end
  end;

invariant "the token is never duplicated"
  holders() <= 1;

invariant "the token is never lost"
  (tok = T_UP & next_chip < NCHIP & chip[0].pin) -> holders() = 1;

invariant "no cycle without drive inside a record"
  forall i: chip_t do
    chip[i].rec = R_IDLE | chip[i].rec = R_GAP | chip[i].rec = R_END | driving(chip[i])
  end;

invariant "the chip drops only while words of its cut map remain"
  forall i: chip_t do
    chip[i].drop = (chip[i].ahead > 0) | chip[i].hs = H_CLR
  end;
