-- timing, one register stage per cycle:
--   a slot is issued on even cycles (s1) and decides on the odd cycle after it (s2), seeing the walk's
--   write of its s1 cycle; the decision writes E, HP, the hole records, the ring and the walk count
--   the walk moves one position of one channel on even cycles while the operation queue has room, which
--   is not modeled, so any even cycle can hold the walk; walks run in the order their channels entered
--   the walk queue, and a channel is queued when its walk count leaves zero
--   the deferred store is one FIFO shared by the channels; it is read on even cycles into a head register
--   loaded on the odd cycle after; the s1 of a replay reads the entry after it, which is loaded only when the
--   replay is popped, so a replay that is not popped stays in the register; an entry appended in the cycle
--   of its read is read again at the next even cycle
-- slot priority on an even cycle: a declaration request of the scan, the intake head when its channel is
-- not diverted (or the store is full), the store head when read and its channel is not blocked; the intake
-- head of a diverted channel is appended to the store without a slot when the store is not full
-- waits, the only stalls: a resync while the walk count is not zero; a ring write a window or more ahead of
-- the walk; a fill candidate while a declaration is marked; a second declaration while one is marked or
-- while W or more positions are left to walk. A wait parks the descriptor and blocks its channel, and every
-- step of the channel's walk clears the flag
-- a verdict pops the descriptor; a declaration or a resync leaves it for the next slot to look at again
-- a late descriptor stands for one whose ingress time is past the deadline of every hole it meets
const
  NCH: 2;
  W: 2;
  SMAX: 3;
  NIN: 5;
  DEPTH: 2;
  INQ: 2;

  -- design variants (true is the stated design)
  ROLLBACK: true;
  DIVERT_COUNT: true;
  WALK_TEST: true;

type
  ch_t: 0..NCH-1;
  seq_t: 0..SMAX+1;
  wc_t: 0..W;
  gen_t: 0..3;
  id_t: 0..NIN-1;
  op_t: enum { OP_PKT, OP_JUMP };
  kind_t: enum { K_NONE, K_PKT, K_MARK };
  slotk_t: enum { S_NONE, S_DECL, S_IN, S_DROP, S_REP };
  look_t: enum { L_VERDICT, L_PARK, L_ACTION };

  desc_t: record
    ch: ch_t;
    op: op_t;
    seq: seq_t;
    late: boolean;
    id: id_t;
  end;

  entry_t: record
    kind: kind_t;
    seq: seq_t;
    gen: gen_t;
  end;

  mark_t: record
    valid: boolean;
    lo: seq_t;
    hi: seq_t;
  end;

  slot_t: record
    kind: slotk_t;
    ch: ch_t;
    div: boolean;
    d: desc_t;
  end;

var
  odd: boolean;
  arrived: 0..NIN;

  -- channel fields, hole records and ring
  E: array [ch_t] of seq_t;
  HP: array [ch_t] of seq_t;
  miss: array [ch_t] of array [0..SMAX] of boolean;
  ring: array [ch_t] of array [0..W-1] of entry_t;
  gen: array [ch_t] of gen_t;
  wc: array [ch_t] of wc_t;
  mark: array [ch_t] of mark_t;
  acc: array [ch_t] of boolean;

  -- walk
  wq: array [0..NCH-1] of ch_t;
  wqn: 0..NCH;
  wbusy: boolean;
  wch: ch_t;

  -- intake, scan and slot
  inq: array [0..INQ-1] of desc_t;
  inn: 0..INQ;
  reqv: boolean;
  reqc: ch_t;
  slot: slot_t;

  -- deferred store
  st: array [0..DEPTH-1] of desc_t;
  stn: 0..DEPTH;
  headv: boolean;
  hidx: 0..DEPTH-1;
  rdok: boolean;
  cnt: array [ch_t] of 0..DEPTH;
  blocked: array [ch_t] of boolean;

  -- ghost: descriptors not yet judged or freed, the output stream and the open declared ranges
  pend: array [ch_t] of array [id_t] of boolean;
  nxt: array [ch_t] of seq_t;
  declared: array [ch_t] of array [0..SMAX] of boolean;

procedure ClearEntry(var x: entry_t);
begin
  x.kind := K_NONE;
  undefine x.seq;
  undefine x.gen;
end;

function Live(c: ch_t; k: 0..W-1): boolean;
begin
  return ring[c][k].kind != K_NONE & ring[c][k].gen = gen[c];
end;

function Held(c: ch_t; s: seq_t): boolean;
begin
  if s < E[c] | s >= HP[c] then return false; endif;
  return !miss[c][s];
end;

function Diverted(c: ch_t): boolean;
begin
  return blocked[c] | (DIVERT_COUNT & cnt[c] > 0);
end;

-- output stream: applies and declarations cover each epoch's sequences in order
procedure OutApply(c: ch_t; s: seq_t);
begin
  if s != nxt[c] then error "applied out of order or with a skip"; endif;
  nxt[c] := s + 1;
end;

procedure OutDeclare(c: ch_t; lo: seq_t; hi: seq_t);
begin
  if lo != nxt[c] then error "declaration out of order"; endif;
  for s: 0..SMAX do
    if s >= lo & s <= hi then declared[c][s] := true; endif;
  endfor;
  nxt[c] := hi + 1;
end;

procedure WalkQueue(c: ch_t; was: wc_t);
begin
  if was = 0 & wc[c] > 0 then
    if wqn = NCH then error "walk queue overflow"; endif;
    wq[wqn] := c;
    wqn := wqn + 1;
  endif;
end;

-- E moves over the held run from s
procedure MoveE(c: ch_t; s: seq_t);
var n: seq_t;
begin
  n := s;
  while n < HP[c] & !miss[c][n] do
    n := n + 1;
  endwhile;
  E[c] := n;
end;

procedure RingWrite(c: ch_t; k: kind_t; s: seq_t);
begin
  if Live(c, s % W) then error "ring entry overwritten before the walk read it"; endif;
  ring[c][s % W].kind := k;
  ring[c][s % W].seq := s;
  ring[c][s % W].gen := gen[c];
end;

-- the hole at E is marked in the ring, and E moves past it and the held run above it
procedure Declare(c: ch_t);
var h: seq_t;
var was: wc_t;
begin
  h := E[c];
  while h + 1 < HP[c] & miss[c][h + 1] do
    h := h + 1;
  endwhile;
  RingWrite(c, K_MARK, E[c]);
  mark[c].valid := true;
  mark[c].lo := E[c];
  mark[c].hi := h;
  for s: 0..SMAX do
    if s >= E[c] & s <= h then miss[c][s] := false; endif;
  endfor;
  was := wc[c];
  MoveE(c, h + 1);
  wc[c] := wc[c] + (E[c] - mark[c].lo);
  WalkQueue(c, was);
end;

procedure Resync(c: ch_t; t: seq_t);
begin
  gen[c] := (gen[c] + 1) % 4;
  for k: 0..W-1 do ClearEntry(ring[c][k]); endfor;
  for s: 0..SMAX do
    miss[c][s] := false;
    declared[c][s] := false;
  endfor;
  E[c] := t;
  HP[c] := t;
  nxt[c] := t;
  acc[c] := true;
end;

-- the slot's look at a descriptor at s2
function Look(d: desc_t): look_t;
var c: ch_t;
var s: seq_t;
var was: wc_t;
begin
  c := d.ch;
  s := d.seq;

  -- accepted jump: resync once the walk is done, then apply the accepting packet
  if d.op = OP_JUMP then
    if acc[c] then
      acc[c] := false;
      OutApply(c, s);
      E[c] := s + 1;
      HP[c] := s + 1;
      return L_VERDICT;
    endif;
    if wc[c] > 0 then return L_PARK; endif;
    Resync(c, s);
    return L_ACTION;
  endif;
  acc[c] := false;

  -- declaration of the hole at E by a late descriptor
  if d.late & E[c] < HP[c] then
    if mark[c].valid | wc[c] >= W then return L_PARK; endif;
    Declare(c);
    return L_ACTION;
  endif;

  -- fill candidate or duplicate
  if s < E[c] then
    if mark[c].valid then return L_PARK; endif;
    if s <= SMAX then
      if declared[c][s] then declared[c][s] := false; endif;
    endif;
    return L_VERDICT;
  endif;

  -- forward jump, or already held
  if s >= E[c] + W | Held(c, s) then return L_VERDICT; endif;

  -- applied at once
  if s = E[c] & wc[c] = 0 then
    OutApply(c, s);
    if s + 1 > HP[c] then HP[c] := s + 1; endif;
    MoveE(c, s + 1);
    wc[c] := E[c] - (s + 1);
    WalkQueue(c, 0);
    return L_VERDICT;
  endif;

  -- held for the walk
  if (WALK_TEST & s - E[c] + wc[c] >= W) | (!WALK_TEST & s - E[c] >= W) then return L_PARK; endif;
  RingWrite(c, K_PKT, s);
  if s >= HP[c] then
    for n: 0..SMAX do
      if n >= HP[c] & n < s then miss[c][n] := true; endif;
    endfor;
    HP[c] := s + 1;
  else
    miss[c][s] := false;
  endif;
  if s = E[c] then
    was := wc[c];
    MoveE(c, s);
    wc[c] := wc[c] + (E[c] - s);
    WalkQueue(c, was);
  endif;
  return L_VERDICT;
end;

procedure Judged(d: desc_t);
begin
  if !pend[d.ch][d.id] then error "descriptor judged twice or after it was freed"; endif;
  if exists j: id_t do j < d.id & pend[d.ch][j] endexists then
    error "descriptor judged ahead of an earlier one of its channel";
  endif;
  pend[d.ch][d.id] := false;
end;

procedure Freed(d: desc_t);
begin
  if !pend[d.ch][d.id] then error "descriptor freed twice or after its verdict"; endif;
  pend[d.ch][d.id] := false;
end;

procedure InPop();
begin
  for k: 0..INQ-2 do
    if k + 1 < inn then inq[k] := inq[k + 1]; endif;
  endfor;
  inn := inn - 1;
  undefine inq[inn];
end;

procedure StAppend(d: desc_t);
begin
  if stn = DEPTH then error "store overflow"; endif;
  st[stn] := d;
  stn := stn + 1;
  cnt[d.ch] := cnt[d.ch] + 1;
end;

procedure StPop();
begin
  cnt[st[0].ch] := cnt[st[0].ch] - 1;
  for k: 0..DEPTH-2 do
    if k + 1 < stn then st[k] := st[k + 1]; endif;
  endfor;
  stn := stn - 1;
  undefine st[stn];
end;

-- the walk moves one position
procedure WalkStep();
var c: ch_t;
var p: seq_t;
var k: 0..W-1;
begin
  if !wbusy & wqn > 0 then
    wbusy := true;
    wch := wq[0];
    for j: 0..NCH-1 do
      if j + 1 < wqn then wq[j] := wq[j + 1]; endif;
    endfor;
    wqn := wqn - 1;
    undefine wq[wqn];
  endif;
  if !wbusy then return; endif;

  c := wch;
  p := E[c] - wc[c];
  k := p % W;
  if !Live(c, k) | ring[c][k].seq != p then error "walk reads a position with no entry"; endif;
  if ring[c][k].kind = K_PKT then
    OutApply(c, p);
    wc[c] := wc[c] - 1;
  else
    OutDeclare(c, p, mark[c].hi);
    wc[c] := wc[c] - (mark[c].hi - p + 1);
    mark[c].valid := false;
    undefine mark[c].lo;
    undefine mark[c].hi;
  endif;
  ClearEntry(ring[c][k]);
  blocked[c] := false;
  if wc[c] = 0 then
    wbusy := false;
    undefine wch;
  endif;
end;

procedure Even(hold: boolean);
var h: desc_t;
var full: boolean;
begin
  full := stn = DEPTH;
  undefine slot;
  slot.kind := S_NONE;
  if reqv then
    slot.kind := S_DECL;
    slot.ch := reqc;
    slot.div := Diverted(reqc);
    reqv := false;
    undefine reqc;
  elsif inn > 0 & !Diverted(inq[0].ch) then
    slot.kind := S_IN;
    slot.d := inq[0];
  elsif inn > 0 & full then
    slot.kind := S_DROP;
    slot.d := inq[0];
  elsif headv & !blocked[st[hidx].ch] then
    slot.kind := S_REP;
    slot.d := st[hidx];
  endif;

  -- store read: the head, or the entry after a replay's
  if slot.kind = S_REP then rdok := stn >= 2; else rdok := stn >= 1; endif;

  -- diversion without a slot
  if inn > 0 & Diverted(inq[0].ch) & !full then
    h := inq[0];
    InPop();
    StAppend(h);
  endif;

  -- the walk's write of this cycle is seen by the slot's s1, the flags of the store only a cycle later
  if !hold then WalkStep(); endif;
end;

procedure Odd();
var r: look_t;
var spec: boolean;
var popped: boolean;
begin
  spec := slot.kind = S_REP;
  popped := false;

  switch slot.kind
  case S_DECL:
    -- taken to do nothing when a mark or a long walk appeared since the request
    if !slot.div & E[slot.ch] < HP[slot.ch] & !mark[slot.ch].valid & wc[slot.ch] < W then
      Declare(slot.ch);
    endif;
  case S_DROP:
    Freed(slot.d);
    InPop();
  case S_IN:
    r := Look(slot.d);
    if r = L_VERDICT then
      Judged(slot.d);
      InPop();
    elsif r = L_PARK then
      blocked[slot.d.ch] := true;
      InPop();
      if stn = DEPTH then Freed(slot.d); else StAppend(slot.d); endif;
    endif;
  case S_REP:
    r := Look(slot.d);
    if r = L_VERDICT then
      Judged(slot.d);
      StPop();
      popped := true;
    elsif r = L_PARK then
      blocked[slot.d.ch] := true;
    endif;
  endswitch;
  undefine slot;
  slot.kind := S_NONE;

  -- head register load
  if spec & !popped & ROLLBACK then
    headv := true;
    hidx := 0;
  elsif spec & !popped then
    headv := rdok;
    hidx := 1;
  else
    headv := rdok;
    hidx := 0;
  endif;
  if !headv then undefine hidx; endif;
  rdok := false;
end;

procedure Clock(hold: boolean);
begin
  if odd then Odd(); else Even(hold); endif;
  odd := !odd;
end;

procedure Arrive(d: desc_t);
begin
  if inn = INQ then error "intake overflow"; endif;
  inq[inn] := d;
  inn := inn + 1;
  pend[d.ch][d.id] := true;
  arrived := arrived + 1;
end;

-- a scan request for a channel that can declare
function ScanOk(c: ch_t): boolean;
begin
  if reqv | E[c] >= HP[c] then return false; endif;
  return !Diverted(c) & !mark[c].valid & wc[c] < W;
end;

ruleset c: ch_t; s: 0..SMAX; late: boolean do
  rule "packet arrives"
    arrived < NIN & inn < INQ
  ==>
  var d: desc_t;
  begin
    d.ch := c;
    d.op := OP_PKT;
    d.seq := s;
    d.late := late;
    d.id := arrived;
    Clock(false);
    Arrive(d);
  end;
end;

ruleset c: ch_t; t: 2..SMAX do
  rule "accepted jump arrives"
    arrived < NIN & inn < INQ
  ==>
  var d: desc_t;
  begin
    d.ch := c;
    d.op := OP_JUMP;
    d.seq := t;
    d.late := false;
    d.id := arrived;
    Clock(false);
    Arrive(d);
  end;
end;

ruleset c: ch_t do
  rule "scan asks for a declaration"
    ScanOk(c)
  ==>
  begin
    Clock(false);
    reqv := true;
    reqc := c;
  end;
end;

rule "cycle"
  true
==>
begin
  Clock(false);
end;

rule "cycle with the walk held"
  !odd & (wbusy | wqn > 0)
==>
begin
  Clock(true);
end;

startstate
begin
  odd := false;
  arrived := 0;
  for c: ch_t do
    E[c] := 0;
    HP[c] := 0;
    gen[c] := 0;
    wc[c] := 0;
    mark[c].valid := false;
    acc[c] := false;
    cnt[c] := 0;
    blocked[c] := false;
    nxt[c] := 0;
    for k: 0..W-1 do ClearEntry(ring[c][k]); endfor;
    for s: 0..SMAX do
      miss[c][s] := false;
      declared[c][s] := false;
    endfor;
    for j: id_t do pend[c][j] := false; endfor;
  endfor;
  wqn := 0;
  wbusy := false;
  inn := 0;
  reqv := false;
  slot.kind := S_NONE;
  stn := 0;
  headv := false;
  rdok := false;
end;

invariant "every sequence from E to HP is held or in a hole record"
  forall c: ch_t do forall s: 0..SMAX do
    (s >= E[c] & s < HP[c]) -> (miss[c][s] != (Live(c, s % W) & ring[c][s % W].seq = s))
  endforall endforall;

invariant "the walk and the held packets fit in the window"
  forall c: ch_t do HP[c] <= E[c] - wc[c] + W endforall;

invariant "a walk count is queued or walking"
  forall c: ch_t do
    wc[c] > 0 -> ((wbusy & wch = c) | exists j: 0..NCH-1 do j < wqn & wq[j] = c endexists)
  endforall;

invariant "a channel is blocked only while its walk runs"
  forall c: ch_t do blocked[c] -> wc[c] > 0 endforall;

invariant "a walked channel has output everything below E"
  forall c: ch_t do wc[c] = 0 -> nxt[c] = E[c] endforall;

invariant "a marked declaration lies within the walk"
  forall c: ch_t do mark[c].valid -> (mark[c].lo >= E[c] - wc[c] & mark[c].hi < E[c]) endforall;

liveness "every descriptor is judged or freed"
  inn = 0 & stn = 0 & forall c: ch_t do forall j: id_t do !pend[c][j] endforall endforall;

cover "store full" stn = DEPTH;
cover "diverted descriptor freed" slot.kind = S_DROP;
cover "replay exactly a window ahead of the walk"
  slot.kind = S_REP & slot.d.op = OP_PKT & slot.d.seq >= E[slot.d.ch]
  & slot.d.seq - E[slot.d.ch] + wc[slot.d.ch] = W;
cover "resync behind a walk"
  (slot.kind = S_IN | slot.kind = S_REP) & slot.d.op = OP_JUMP & !acc[slot.d.ch] & wc[slot.d.ch] > 0;
cover "fill candidate behind a mark"
  (slot.kind = S_IN | slot.kind = S_REP) & slot.d.op = OP_PKT & slot.d.seq < E[slot.d.ch] & mark[slot.d.ch].valid;
cover "entry behind another channel's blocked head"
  exists j: 1..DEPTH-1 do j < stn & st[j].ch != st[0].ch endexists & blocked[st[0].ch];
