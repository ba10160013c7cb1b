-- Crossing clear in the soft reset handshake

const
  DEPTH: 2;
  PMOD: 2 * DEPTH;

type
  ptr_t: 0..PMOD-1;
  slot_t: 0..DEPTH-1;

  -- pointers launched across the crossing
  ptr_id_t: enum { B2C_WP, C2B_RP, B2C_RP, C2B_WP };

  bunch_phase_t: enum { B_RUN, B_REQ, B_RELEASE };
  core_phase_t: enum { K_RUN, K_HELD };

  fifo_t: record
    valid: array [slot_t] of boolean;
    seq: array [slot_t] of ptr_t;
    write_seq: ptr_t;
    read_seq: ptr_t;
  end;

var
  -- pointers and their synchronized copies in the other domain
  ptr: array [ptr_id_t] of ptr_t;
  seen: array [ptr_id_t] of ptr_t;

  -- handshake
  req: boolean;
  req_seen: boolean;
  ack: boolean;
  ack_seen: boolean;
  bunch_phase: bunch_phase_t;
  core_phase: core_phase_t;

  -- storage checker
  b2c: fifo_t;
  c2b: fifo_t;

function gray(p: ptr_t): ptr_t;
begin
  return p / 2 * 2 + (p / 2 + p) % 2;
end;

-- Each Gray bit of a sample comes from the old or the new value.
function mixture(m: ptr_t; old: ptr_t; new: ptr_t): boolean;
var
  gm: ptr_t;
  go: ptr_t;
  gn: ptr_t;
begin
  gm := gray(m);
  go := gray(old);
  gn := gray(new);
  if go % 2 = gn % 2 & gm % 2 != go % 2 then
    return false;
  end;
  if go / 2 = gn / 2 & gm / 2 != go / 2 then
    return false;
  end;
  return true;
end;

-- Values launched at one edge arrive before those of a later edge, so a
-- domain launches again only once the other holds all it sent.
function bunch_settled(): boolean;
begin
  return seen[B2C_WP] = ptr[B2C_WP] & seen[C2B_RP] = ptr[C2B_RP] &
         req_seen = req;
end;

function core_settled(): boolean;
begin
  return seen[B2C_RP] = ptr[B2C_RP] & seen[C2B_WP] = ptr[C2B_WP] &
         ack_seen = ack;
end;

-- Entries left unread are dropped when the reader clears its pointer.
procedure clear_reader(var f: fifo_t);
begin
  for s: slot_t do
    f.valid[s] := false;
    undefine f.seq[s];
  end;
  f.read_seq := 0;
end;

procedure clear_writer(var f: fifo_t);
begin
  f.write_seq := 0;
end;

procedure write_fifo(var f: fifo_t; p: ptr_t);
begin
  assert !f.valid[p % DEPTH] "write over an unread entry";
  f.valid[p % DEPTH] := true;
  f.seq[p % DEPTH] := f.write_seq;
  f.write_seq := (f.write_seq + 1) % PMOD;
end;

procedure read_fifo(var f: fifo_t; p: ptr_t);
begin
  assert f.valid[p % DEPTH] "read of a phantom entry";
  assert f.seq[p % DEPTH] = f.read_seq "entry read out of order";
  f.valid[p % DEPTH] := false;
  undefine f.seq[p % DEPTH];
  f.read_seq := (f.read_seq + 1) % PMOD;
end;

-- Synchronizers

ruleset id: ptr_id_t do
ruleset m: ptr_t do
  rule "synchronizer samples a pointer"
    seen[id] != ptr[id] & m != seen[id] & mixture(m, seen[id], ptr[id])
  ==>
  begin
    seen[id] := m;
  end;
end;
end;

rule "core samples the request"
  req_seen != req
==>
begin
  req_seen := req;
end;

rule "bunch samples the acknowledge"
  ack_seen != ack
==>
begin
  ack_seen := ack;
end;

-- Bunch domain

rule "bunch writes"
  bunch_phase = B_RUN & bunch_settled() &
  (ptr[B2C_WP] + PMOD - seen[B2C_RP]) % PMOD < DEPTH
==>
begin
  write_fifo(b2c, ptr[B2C_WP]);
  ptr[B2C_WP] := (ptr[B2C_WP] + 1) % PMOD;
end;

rule "bunch reads"
  bunch_phase = B_RUN & bunch_settled() & ptr[C2B_RP] != seen[C2B_WP]
==>
begin
  read_fifo(c2b, ptr[C2B_RP]);
  ptr[C2B_RP] := (ptr[C2B_RP] + 1) % PMOD;
end;

rule "bunch requests a soft reset"
  bunch_phase = B_RUN & bunch_settled()
==>
begin
  req := true;
  bunch_phase := B_REQ;
end;

rule "bunch clears its side"
  bunch_phase = B_REQ & ack_seen & bunch_settled()
==>
begin
  ptr[B2C_WP] := 0;
  ptr[C2B_RP] := 0;
  req := false;
  bunch_phase := B_RELEASE;
  clear_writer(b2c);
  clear_reader(c2b);
end;

-- The core cleared its pointers before it raised the acknowledge, so their
-- copies are current once the acknowledge is seen low.
rule "bunch resumes"
  bunch_phase = B_RELEASE & !ack_seen
==>
begin
  bunch_phase := B_RUN;
end;

-- Core domain

rule "core reads"
  core_phase = K_RUN & !req_seen & core_settled() &
  ptr[B2C_RP] != seen[B2C_WP]
==>
begin
  read_fifo(b2c, ptr[B2C_RP]);
  ptr[B2C_RP] := (ptr[B2C_RP] + 1) % PMOD;
end;

rule "core writes"
  core_phase = K_RUN & !req_seen & core_settled() &
  (ptr[C2B_WP] + PMOD - seen[C2B_RP]) % PMOD < DEPTH
==>
begin
  write_fifo(c2b, ptr[C2B_WP]);
  ptr[C2B_WP] := (ptr[C2B_WP] + 1) % PMOD;
end;

-- The core clears its side with the acknowledge. The bunch side stopped
-- reading and writing when it raised the request.
rule "core clears its side and acknowledges"
  core_phase = K_RUN & req_seen & core_settled()
==>
begin
  ptr[B2C_RP] := 0;
  ptr[C2B_WP] := 0;
  ack := true;
  core_phase := K_HELD;
  clear_reader(b2c);
  clear_writer(c2b);
end;

-- Wait for the copies of the bunch pointers to read zero. The bunch clears
-- them on the edge that drops the request, and a clear moves several Gray
-- bits at once, so a copy can lag the request or pass through other values.
rule "core resumes"
  core_phase = K_HELD & !req_seen & core_settled() &
  seen[B2C_WP] = 0 & seen[C2B_RP] = 0
==>
begin
  ack := false;
  core_phase := K_RUN;
end;

startstate "reset"
begin
  for id: ptr_id_t do
    ptr[id] := 0;
    seen[id] := 0;
  end;
  req := false;
  req_seen := false;
  ack := false;
  ack_seen := false;
  bunch_phase := B_RUN;
  core_phase := K_RUN;
  clear_reader(b2c);
  clear_writer(b2c);
  clear_reader(c2b);
  clear_writer(c2b);
end;

invariant "pointers never pass each other"
  (bunch_phase = B_RUN & core_phase = K_RUN) ->
  ((ptr[B2C_WP] + PMOD - ptr[B2C_RP]) % PMOD <= DEPTH &
   (ptr[C2B_WP] + PMOD - ptr[C2B_RP]) % PMOD <= DEPTH);

cover "clear with entries in both FIFOs"
  core_phase = K_HELD & bunch_phase = B_REQ &
  seen[C2B_WP] != 0 & seen[B2C_WP] != 0;

cover "mixed value from a clear"
  core_phase = K_HELD & bunch_phase = B_RELEASE & seen[B2C_WP] = 1 &
  ptr[B2C_WP] = 0;

liveness "handshake completes"
  bunch_phase = B_RUN & core_phase = K_RUN & !req & !ack;

liveness "core receives an entry"
  core_phase = K_RUN & b2c.read_seq != 0;
