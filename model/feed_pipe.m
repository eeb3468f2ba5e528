-- assumed timing, one register stage per cycle:
--   intake takes a descriptor on even cycles only and issues its ring read in that cycle
--   ring data is registered one cycle later and the descriptor meta read is issued then
--   meta data is registered one cycle later, where compare and decide run and write ring, meta, E and gen
--   so intake decisions fall on even cycles and advance steps on odd cycles, and E has one writer per cycle
--   the advance engine serves one channel at a time, one step per 2 cycles, and issues its next read
--   in the cycle of its compare, for the sequence that compare leaves in E
-- assumed bypass (BYPASS): a ring or meta write is forwarded to every read of the same slot still in
-- flight, including one issued in the same cycle; without it a read returns the table as it was
-- before the writes of the cycle in which its ring read was issued
-- assumed stall (STALL_ADVANCE): a resync of a channel, or a descriptor at or beyond its E + W, waits at
-- compare, and intake waits behind it, while that channel has an advance pending or running
-- assumed parking (PARK, in place of that stall): such a descriptor is set aside in its channel's parked
-- queue and the channel is blocked until its advance ends; a new descriptor of a channel that is blocked
-- or has parked descriptors joins the queue without entering the pipeline, after the compare of the cycle
-- has run; a channel that is not blocked replays its oldest parked descriptor in an intake slot, and one
-- that must wait again stays at the head; a replay and a new descriptor never share a cycle
-- an advance result whose sequence no longer equals E is dropped and reissued
-- ring and meta are merged into one entry per slot with the two-cycle read latency of the pair
const
  NCH: 2;
  W: 3;
  SMAX: 4;
  NIN: 6;
  BYPASS: true;
  STALL_ADVANCE: true;
  PARK: true;
  DIVERT: true;
  UNBLOCK: true;

type
  ch_t: 0..NCH-1;
  seq_t: 0..7;
  slot_t: 0..W-1;
  gen_t: 0..3;
  entry_t: record
    held: boolean;
    seq: seq_t;
    gen: gen_t;
  end;
  op_t: enum { OP_DESC, OP_JUMP };
  stage_t: record
    valid: boolean;
    replay: boolean;
    op: op_t;
    ch: ch_t;
    seq: seq_t;
    snap: entry_t;
  end;
  parked_t: record
    op: op_t;
    seq: seq_t;
  end;
  adv_t: record
    valid: boolean;
    ch: ch_t;
    seq: seq_t;
    snap: entry_t;
  end;

var
  odd: boolean;
  inputs: 0..NIN;

  -- tables
  ring: array [ch_t] of array [slot_t] of entry_t;
  E: array [ch_t] of seq_t;
  gen: array [ch_t] of gen_t;

  -- pipeline
  p1: stage_t;
  p2: stage_t;
  a1: adv_t;
  a2: adv_t;
  busy: boolean;
  bch: ch_t;
  pend: array [ch_t] of boolean;

  -- parked descriptors
  parkq: array [ch_t] of array [0..NIN-1] of parked_t;
  parkn: array [ch_t] of 0..NIN;
  blocked: array [ch_t] of boolean;
  rbusy: array [ch_t] of boolean;

  -- one-at-a-time reference and ghost
  rE: array [ch_t] of seq_t;
  rheld: array [ch_t] of array [0..SMAX] of boolean;
  seen: array [ch_t] of array [0..SMAX] of boolean;
  applied: array [ch_t] of array [0..SMAX] of boolean;
  nxt: array [ch_t] of seq_t;

procedure ClearEntry(var x: entry_t);
begin
  x.held := false;
  undefine x.seq;
  undefine x.gen;
end;

function Hit(x: entry_t; c: ch_t; s: seq_t): boolean;
begin
  return x.held & x.seq = s & x.gen = gen[c];
end;

procedure Apply(c: ch_t; s: seq_t);
begin
  if s > SMAX then error "applied a sequence never sent"; endif;
  if !seen[c][s] then error "applied a packet never delivered"; endif;
  if applied[c][s] then error "packet applied twice"; endif;
  if s != nxt[c] then error "applied out of order or with a skip"; endif;
  applied[c][s] := true;
  nxt[c] := s + 1;
  E[c] := s + 1;
end;

-- reference: the same descriptor decided alone
procedure RefDecide(op: op_t; c: ch_t; s: seq_t);
begin
  if op = OP_JUMP then
    for k: 0..SMAX do rheld[c][k] := false; endfor;
    rE[c] := s;
    return;
  endif;
  if s < rE[c] | s >= rE[c] + W then return; endif;
  if s = rE[c] then
    rE[c] := rE[c] + 1;
    while rE[c] <= SMAX & rheld[c][rE[c]] do
      rheld[c][rE[c]] := false;
      rE[c] := rE[c] + 1;
    endwhile;
  else
    rheld[c][s] := true;
  endif;
end;

-- compare and decide for an intake descriptor
procedure Decide(x: stage_t);
var c: ch_t;
var s: seq_t;
var k: slot_t;
var d: entry_t;
begin
  c := x.ch;
  if x.op = OP_JUMP then
    E[c] := x.seq;
    gen[c] := (gen[c] + 1) % 4;
    nxt[c] := E[c];
    pend[c] := false;
    return;
  endif;
  s := x.seq;
  k := s % W;
  if BYPASS then d := ring[c][k]; else d := x.snap; endif;
  if s < E[c] | s >= E[c] + W then return; endif;
  if Hit(d, c, s) then return; endif;
  if s = E[c] then
    Apply(c, s);
    pend[c] := true;
  else
    ring[c][k].held := true;
    ring[c][k].seq := s;
    ring[c][k].gen := gen[c];
  endif;
end;

-- compare and decide for an advance step
procedure Step(x: adv_t; var reissue: boolean);
var c: ch_t;
var k: slot_t;
var d: entry_t;
begin
  c := x.ch;
  reissue := false;
  if x.seq != E[c] then
    reissue := true;
    return;
  endif;
  k := x.seq % W;
  if BYPASS then d := ring[c][k]; else d := x.snap; endif;
  if Hit(d, c, x.seq) then
    ClearEntry(ring[c][k]);
    Apply(c, x.seq);
    reissue := true;
  endif;
end;

-- the descriptor at compare has to wait for its channel's advance
function MustWait(x: stage_t): boolean;
begin
  if !(pend[x.ch] | (busy & bch = x.ch)) then return false; endif;
  if x.op = OP_JUMP then return true; endif;
  return x.seq >= E[x.ch] + W;
end;

function Stalled(): boolean;
begin
  if PARK | !STALL_ADVANCE | !p2.valid then return false; endif;
  return MustWait(p2);
end;

function Diverted(c: ch_t): boolean;
begin
  return PARK & DIVERT & (blocked[c] | parkn[c] > 0);
end;

procedure ParkTail(c: ch_t; op: op_t; s: seq_t);
begin
  if parkn[c] = NIN then error "parked queue overflow"; endif;
  parkq[c][parkn[c]].op := op;
  parkq[c][parkn[c]].seq := s;
  parkn[c] := parkn[c] + 1;
end;

procedure ParkPop(c: ch_t);
begin
  for k: 0..NIN-2 do
    if k + 1 < parkn[c] then parkq[c][k] := parkq[c][k + 1]; endif;
  endfor;
  parkn[c] := parkn[c] - 1;
  undefine parkq[c][parkn[c]];
end;

procedure Clock(take: boolean; replay: boolean; op: op_t; c: ch_t; s: seq_t);
var n1: stage_t;
var n2: stage_t;
var m1: adv_t;
var m2: adv_t;
var again: boolean;
var hold: boolean;
begin
  hold := Stalled();

  -- ring reads issued this cycle see the table before this cycle's writes
  undefine n1;
  n1.valid := false;
  if take then
    n1.valid := true;
    n1.replay := replay;
    n1.op := op;
    n1.ch := c;
    n1.seq := s;
    if op = OP_DESC then
      n1.snap := ring[c][s % W];
      seen[c][s] := true;
    endif;
    if !replay then
      RefDecide(op, c, s);
      inputs := inputs + 1;
    else
      rbusy[c] := true;
    endif;
  endif;
  n2 := p1;
  m2 := a1;

  -- compare stage
  if p2.valid & !hold then
    if PARK & (MustWait(p2) | (!p2.replay & Diverted(p2.ch))) then
      if MustWait(p2) then blocked[p2.ch] := true; endif;
      if p2.replay then
        rbusy[p2.ch] := false;
      else
        ParkTail(p2.ch, p2.op, p2.seq);
      endif;
    else
      Decide(p2);
      if p2.replay then
        ParkPop(p2.ch);
        rbusy[p2.ch] := false;
      endif;
    endif;
  endif;

  -- a new descriptor of a diverted channel joins its parked queue
  if take & !replay & Diverted(c) then
    ParkTail(c, op, s);
    undefine n1;
    n1.valid := false;
  endif;
  undefine m1;
  m1.valid := false;
  if a2.valid then
    Step(a2, again);
    if again then
      m1.valid := true;
      m1.ch := a2.ch;
      m1.seq := E[a2.ch];
    else
      busy := false;
      undefine bch;
    endif;
  endif;

  -- advance engine start on odd cycles
  if odd & !busy & !a1.valid & !a2.valid then
    for ch: ch_t do
      if !busy & pend[ch] then
        busy := true;
        bch := ch;
        pend[ch] := false;
        m1.valid := true;
        m1.ch := ch;
        m1.seq := E[ch];
      endif;
    endfor;
  endif;
  if busy & pend[bch] then pend[bch] := false; endif;

  -- a channel's waits end with its advance
  for ch: ch_t do
    if UNBLOCK & blocked[ch] & !pend[ch] & !(busy & bch = ch) then blocked[ch] := false; endif;
  endfor;

  if m1.valid then m1.snap := ring[m1.ch][m1.seq % W]; endif;

  if !n2.valid then undefine n2; n2.valid := false; endif;
  if !m2.valid then undefine m2; m2.valid := false; endif;
  if !hold then
    p1 := n1;
    p2 := n2;
  endif;
  a1 := m1;
  a2 := m2;
  odd := !odd;
end;

ruleset c: ch_t; s: 0..SMAX do
  rule "descriptor"
    !odd & inputs < NIN & !Stalled()
  ==>
  begin
    Clock(true, false, OP_DESC, c, s);
  end;
end;

ruleset c: ch_t; t: 2..5 do
  rule "accepted jump"
    !odd & inputs < NIN & !Stalled() & t >= rE[c] + W
  ==>
  begin
    Clock(true, false, OP_JUMP, c, t);
  end;
end;

ruleset c: ch_t do
  rule "replay of a parked descriptor"
    PARK & !odd & parkn[c] > 0 & !blocked[c] & !rbusy[c]
  ==>
  begin
    Clock(true, true, parkq[c][0].op, c, parkq[c][0].seq);
  end;
end;

rule "idle cycle"
  true
==>
begin
  Clock(false, false, OP_DESC, 0, 0);
end;

startstate
begin
  odd := false;
  inputs := 0;
  for c: ch_t do
    for k: slot_t do ClearEntry(ring[c][k]); endfor;
    E[c] := 0;
    gen[c] := 0;
    pend[c] := false;
    parkn[c] := 0;
    blocked[c] := false;
    rbusy[c] := false;
    for k: 0..NIN-1 do undefine parkq[c][k]; endfor;
    rE[c] := 0;
    nxt[c] := 0;
    for s: 0..SMAX do
      rheld[c][s] := false;
      seen[c][s] := false;
      applied[c][s] := false;
    endfor;
  endfor;
  p1.valid := false;
  p2.valid := false;
  a1.valid := false;
  a2.valid := false;
  busy := false;
end;

invariant "quiescent pipeline equals the one-at-a-time reference"
  (!p1.valid & !p2.valid & !a1.valid & !a2.valid & !busy &
   forall c: ch_t do !pend[c] & parkn[c] = 0 endforall)
  -> forall c: ch_t do
       E[c] = rE[c] &
       forall s: 0..SMAX do
         (s >= E[c] & s < E[c] + W) -> (rheld[c][s] = Hit(ring[c][s % W], c, s))
       endforall
     endforall;

invariant "no held packet left below E"
  forall c: ch_t do forall k: slot_t do
    (ring[c][k].held & ring[c][k].gen = gen[c]) -> ring[c][k].seq >= E[c]
  endforall endforall;

invariant "pipeline never runs ahead of the reference"
  forall c: ch_t do nxt[c] <= rE[c] endforall;

invariant "a channel is blocked only while its advance is pending or running"
  forall c: ch_t do blocked[c] -> (pend[c] | (busy & bch = c)) endforall;

liveness "parked descriptors drain"
  forall c: ch_t do parkn[c] = 0 endforall;
