const
  W: 3;
  LEN: 6;
  FORGED: 6;
  FSEQ: 8;
  NREC: 2;
  MAXGAP: 2;
  MAXRETRY: 1;
  QLEN: 5;
  EPMAX: 7;

  -- rule variants (true is the decided rule)
  FIX_CLAIM: true;
  FIX_RESYNC_HOLES: true;
  FIX_PTP_DECLARE: true;
  FIX_CLOSE_SEQ: true;
  RING_MATCH: 2;

  -- cut for run time: one channel, one gap slot, one retry, one duplicate, one forgery and one
  -- watermark crossing per run; line A never dies; middle splits of a hole, descriptor reuse,
  -- the below-E resync rule and message splitting inside a packet are not modeled

type
  seq_t: 0..10;
  sess_t: 0..1;
  idx_t: 0..LEN;
  line_t: 0..1;
  gen_t: 0..3;
  ep_t: 0..EPMAX;
  rec_t: 0..NREC-1;
  slot_t: 0..W-1;
  q_t: 0..QLEN-1;
  bstate_t: enum { B_CARRY, B_NOCARRY, B_DEAD, B_DOWN };
  hst_t: enum { H_FREE, H_OPEN, H_GAP, H_CLOSE };
  gst_t: enum { G_NONE, G_MISSING, G_SEEN, G_COMMITTED, G_DISCARDED };

  ring_t: record
    held: boolean;
    seq: seq_t;
    sess: sess_t;
    gen: gen_t;
    idx: idx_t;
    freed: boolean;
  end;

  hole_t: record
    st: hst_t;
    wd: boolean;
    rv: seq_t;
    lo: seq_t;
    hi: seq_t;
    close: seq_t;
    rl: line_t;
  end;

  gap_t: record
    valid: boolean;
    lo: seq_t;
    hi: seq_t;
    next: seq_t;
    drain: seq_t;
    retries: 0..MAXRETRY;
  end;

  recovery_t: record
    active: boolean;
    sess: sess_t;
    next: seq_t;
    hi: seq_t;
  end;

  claim_t: record
    valid: boolean;
    aged: boolean;
    seq: seq_t;
    sess: sess_t;
  end;

  qent_t: record
    idx: idx_t;
    ep: ep_t;
  end;

var
  -- lines
  pos: array [line_t] of idx_t;
  bst: bstate_t;
  dup_used: boolean;
  forge_used: boolean;
  wm_used: boolean;
  rcv: recovery_t;

  -- arbiter
  E: seq_t;
  sess: sess_t;
  hi: seq_t;
  gen: gen_t;
  ring: array [slot_t] of ring_t;
  claim: array [line_t] of claim_t;
  hole: array [rec_t] of hole_t;

  -- gap recovery
  ep: ep_t;
  gap: gap_t;
  q: array [q_t] of qent_t;
  qn: 0..QLEN;

  -- ghost
  gst: array [0..LEN-1] of gst_t;
  stale: array [0..LEN-1] of boolean;
  last_idx: idx_t;
  last_ep: ep_t;
  cf: seq_t;

-- stream: session 0 carries 1..4, session 1 restarts at 2
function SessOf(i: idx_t): sess_t;
begin
  if i < 4 then return 0; else return 1; endif;
end;

function SeqOf(i: idx_t): seq_t;
begin
  if i < 4 then return i + 1; else return i - 2; endif;
end;

function IdxOf(s: sess_t; n: seq_t): idx_t;
begin
  if s = 0 & n >= 1 & n <= 4 then return n - 1; endif;
  if s = 1 & n >= 2 & n <= 3 then return n + 2; endif;
  return LEN;
end;

function Live(l: line_t): boolean;
begin
  if l = 0 then return true; endif;
  return bst = B_CARRY | bst = B_NOCARRY;
end;

function Hit(k: slot_t; s: seq_t): boolean;
begin
  if !ring[k].held then return false; endif;
  if ring[k].seq != s then return false; endif;
  if RING_MATCH >= 1 & ring[k].sess != sess then return false; endif;
  if RING_MATCH >= 2 & ring[k].gen != gen then return false; endif;
  return true;
end;

-- ghost bookkeeping
procedure GhostSee(i: idx_t; s: seq_t);
begin
  if i = LEN then error "forged packet accepted"; endif;
  for j: 0..LEN-1 do
    if SessOf(j) = sess & SeqOf(j) > hi & SeqOf(j) < s & gst[j] = G_NONE then
      gst[j] := G_MISSING;
      stale[j] := true;
    endif;
  endfor;
  if gst[i] = G_NONE then
    gst[i] := G_SEEN;
    stale[i] := exists j: 0..LEN-1 do
      SessOf(j) = sess & SeqOf(j) < s & gst[j] = G_MISSING endexists;
  elsif gst[i] = G_MISSING then
    gst[i] := G_SEEN;
  else
    error "packet accepted twice or after discard";
  endif;
end;

procedure GhostDiscard(i: idx_t);
begin
  if gst[i] != G_COMMITTED then
    gst[i] := G_DISCARDED;
    stale[i] := false;
  endif;
end;

-- watchdog close sequence
function CloseSeq(r: rec_t): seq_t;
var n: seq_t;
begin
  n := hi;
  if FIX_CLOSE_SEQ then
    for o: rec_t do
      if o != r & hole[o].st != H_FREE & hole[o].wd & hole[o].rv > hole[r].rv & hole[o].rv - 1 < n then
        n := hole[o].rv - 1;
      endif;
    endfor;
  endif;
  return n;
end;

procedure FreeHole(r: rec_t);
begin
  hole[r].st := H_FREE;
  hole[r].wd := false;
  undefine hole[r].rv;
  undefine hole[r].lo;
  undefine hole[r].hi;
  undefine hole[r].close;
  undefine hole[r].rl;
end;

-- a position inside a hole record arrived
procedure FillHole(s: seq_t);
begin
  for r: rec_t do
    if (hole[r].st = H_OPEN | hole[r].st = H_GAP) & hole[r].lo <= s & s <= hole[r].hi then
      if hole[r].lo = hole[r].hi then
        if hole[r].wd then
          hole[r].st := H_CLOSE;
          hole[r].close := CloseSeq(r);
          undefine hole[r].lo;
          undefine hole[r].hi;
          undefine hole[r].rl;
          if hole[r].close < cf then FreeHole(r); endif;
        else
          FreeHole(r);
        endif;
      elsif s = hole[r].lo then
        hole[r].lo := s + 1;
      elsif s = hole[r].hi then
        hole[r].hi := s - 1;
      else
        error "middle split unreachable at window 3";
      endif;
    endif;
  endfor;
end;

procedure Enqueue(i: idx_t);
begin
  if qn = QLEN then error "apply queue overflow"; endif;
  q[qn].idx := i;
  q[qn].ep := ep;
  qn := qn + 1;
end;

-- advance over held successors
procedure Advance();
var k: slot_t;
begin
  k := E % W;
  while Hit(k, E) do
    if ring[k].freed then error "freed packet applied through the ring"; endif;
    Enqueue(ring[k].idx);
    ring[k].held := false;
    undefine ring[k].seq;
    undefine ring[k].sess;
    undefine ring[k].gen;
    undefine ring[k].idx;
    ring[k].freed := false;
    E := E + 1;
    k := E % W;
  endwhile;
end;

procedure ClearClaim(l: line_t);
begin
  claim[l].valid := false;
  claim[l].aged := false;
  undefine claim[l].seq;
  undefine claim[l].sess;
end;

procedure Resync(ne: seq_t; free_held: boolean; ns: sess_t);
var s: seq_t;
begin
  if ep = EPMAX then error "epoch budget exceeded"; endif;
  ep := ep + 1;

  -- cancel gaps and free the apply queue
  if gap.valid then
    s := gap.drain;
    while s < gap.next do
      GhostDiscard(IdxOf(sess, s));
      s := s + 1;
    endwhile;
  endif;
  gap.valid := false;
  undefine gap.lo;
  undefine gap.hi;
  undefine gap.next;
  undefine gap.drain;
  undefine gap.retries;
  for j: q_t do
    if j < qn then GhostDiscard(q[j].idx); endif;
    undefine q[j];
  endfor;
  qn := 0;

  -- held list splice
  if free_held then
    for k: slot_t do
      if ring[k].held & !ring[k].freed then
        ring[k].freed := true;
        GhostDiscard(ring[k].idx);
      endif;
    endfor;
    gen := (gen + 1) % 4;
  endif;

  -- hole records
  for r: rec_t do
    if hole[r].st != H_FREE then
      if ns != sess then
        FreeHole(r);
      elsif FIX_RESYNC_HOLES then
        if (hole[r].st = H_CLOSE & hole[r].close < ne) | (hole[r].st != H_CLOSE & hole[r].hi < ne) then
          FreeHole(r);
        endif;
      else
        if hole[r].st = H_OPEN then hole[r].wd := false; else FreeHole(r); endif;
      endif;
    endif;
  endfor;

  -- ghost: everything below the new start is skipped
  for j: 0..LEN-1 do
    if (ns != sess & SessOf(j) = sess) | (SessOf(j) = ns & SeqOf(j) < ne) then GhostDiscard(j); endif;
  endfor;

  if ns != sess then
    sess := ns;
    hi := ne - 1;
    cf := ne;
  elsif hi < ne - 1 then
    hi := ne - 1;
  endif;
  E := ne;

  -- what is still waiting is stale only behind a hole of the new epoch
  for j: 0..LEN-1 do
    if gst[j] = G_SEEN then
      stale[j] := exists m: 0..LEN-1 do
        SessOf(m) = sess & SeqOf(m) < SeqOf(j) & gst[m] = G_MISSING endexists;
    endif;
  endfor;

  if !free_held then Advance(); endif;
end;

-- gap declaration for the hole at E
procedure Declare(r: rec_t);
begin
  if hole[r].hi - hole[r].lo + 1 > MAXGAP | gap.valid then
    Resync(hole[r].hi + 1, false, sess);
  else
    gap.valid := true;
    gap.lo := hole[r].lo;
    gap.hi := hole[r].hi;
    gap.next := hole[r].lo;
    gap.drain := hole[r].lo;
    gap.retries := 0;
    rcv.active := true;
    rcv.sess := sess;
    rcv.next := hole[r].lo;
    rcv.hi := hole[r].hi;
    if hole[r].wd then
      hole[r].st := H_GAP;
      undefine hole[r].rl;
    else
      FreeHole(r);
    endif;
    E := gap.hi + 1;
    Advance();
  endif;
end;

procedure GapAppend(s: seq_t);
var i: idx_t;
begin
  i := IdxOf(sess, s);
  GhostSee(i, s);
  gap.next := s + 1;
  FillHole(s);
end;

-- hold or apply a current-session packet in [E, E+W)
procedure InWindow(l: line_t; s: seq_t; i: idx_t);
var k: slot_t;
var f: 0..NREC;
begin
  k := s % W;
  if Hit(k, s) then return; endif;

  -- new hole or fill of a known one
  if s > hi + 1 then
    f := NREC;
    for r: rec_t do
      if hole[r].st = H_FREE then f := r; endif;
    endfor;
    if f = NREC then
      Resync(s, true, sess);
      GhostSee(i, s);
      hi := s;
      Enqueue(i);
      E := s + 1;
      return;
    endif;
    hole[f].st := H_OPEN;
    hole[f].wd := true;
    hole[f].rv := hi + 1;
    hole[f].lo := hi + 1;
    hole[f].hi := s - 1;
    hole[f].rl := l;
    GhostSee(i, s);
    hi := s;
  elsif s > hi then
    GhostSee(i, s);
    hi := s;
  else
    GhostSee(i, s);
    FillHole(s);
  endif;

  if s = E then
    Enqueue(i);
    E := E + 1;
    Advance();
  else
    if ring[k].held & !ring[k].freed & ring[k].gen = gen & ring[k].sess = sess then
      error "live ring entry overwritten";
    endif;
    ring[k].held := true;
    ring[k].seq := s;
    ring[k].sess := sess;
    ring[k].gen := gen;
    ring[k].idx := i;
    ring[k].freed := false;
  endif;
end;

-- accept a claim: the channel restarts at ne
procedure Accept(l: line_t; ps: sess_t; s: seq_t; i: idx_t; ne: seq_t);
begin
  ClearClaim(0);
  ClearClaim(1);
  Resync(ne, true, ps);
  if s < E + W then
    InWindow(l, s, i);
  else
    claim[l].valid := true;
    claim[l].aged := false;
    claim[l].seq := s;
    claim[l].sess := ps;
  endif;
end;

-- beyond the window or a different session
procedure Claim(l: line_t; ps: sess_t; s: seq_t; i: idx_t);
var o: line_t;
var d: seq_t;
begin
  o := 1 - l;

  -- confirmation by the other line
  if claim[o].valid & !(claim[o].aged & !FIX_CLAIM) & claim[o].sess = ps & (ps != sess | claim[o].seq >= E + W) then
    if claim[o].seq > s then d := claim[o].seq - s; else d := s - claim[o].seq; endif;
    if d < W then
      if claim[o].seq < s then Accept(l, ps, s, i, claim[o].seq); else Accept(l, ps, s, i, s); endif;
      return;
    endif;
  endif;

  -- successor on the claiming line
  if claim[l].valid & claim[l].sess = ps & s > claim[l].seq then
    if FIX_CLAIM & claim[l].aged then
      Accept(l, ps, s, i, claim[l].seq);
      return;
    endif;
    if l = 0 & bst = B_DOWN then
      Accept(l, ps, s, i, claim[l].seq);
      return;
    endif;
    if claim[l].aged then
      error "uncontradicted claim renewed after the line timeout";
    endif;
    return;
  endif;

  claim[l].valid := true;
  claim[l].aged := false;
  claim[l].seq := s;
  claim[l].sess := ps;
end;

-- a feed line packet reaches the arbiter
procedure Feed(l: line_t; i: idx_t);
var ps: sess_t;
var s: seq_t;
begin
  if i = FORGED then
    ps := sess;
    s := FSEQ;
  else
    ps := SessOf(i);
    s := SeqOf(i);
  endif;

  -- contradiction of claims
  if ps = sess & s < E + W then
    if FIX_CLAIM then
      ClearClaim(0);
      ClearClaim(1);
    elsif s >= E then
      ClearClaim(l);
    endif;
  endif;

  if ps != sess | s >= E + W then
    Claim(l, ps, s, i);
  elsif s < E then
    if gap.valid & s = gap.next & s <= gap.hi then GapAppend(s); endif;
  else
    InWindow(l, s, i);
  endif;
end;

procedure Commit(i: idx_t);
begin
  if i = LEN then error "forged packet committed"; endif;
  if gst[i] != G_SEEN then error "packet committed twice, unseen or after discard"; endif;
  if SessOf(i) != sess then error "old-session packet committed"; endif;
  if last_idx != LEN then
    if i <= last_idx then error "applied stream not increasing"; endif;
  endif;
  gst[i] := G_COMMITTED;
  stale[i] := false;
  last_idx := i;
  last_ep := ep;
  cf := SeqOf(i) + 1;
  for r: rec_t do
    if hole[r].st = H_CLOSE then
      if hole[r].close < cf then FreeHole(r); endif;
    endif;
  endfor;
end;

-- feed lines
ruleset l: line_t do
  rule "line delivers"
    pos[l] < LEN & (l = 0 | bst = B_CARRY)
  ==>
  var i: idx_t;
  begin
    i := pos[l];
    pos[l] := pos[l] + 1;
    Feed(l, i);
  end;

  rule "line loses"
    pos[l] < LEN & (l = 0 | bst = B_CARRY)
  ==>
  begin
    pos[l] := pos[l] + 1;
  end;

  rule "line duplicates"
    !dup_used & pos[l] > 0 & (l = 0 | bst = B_CARRY)
  ==>
  begin
    dup_used := true;
    Feed(l, pos[l] - 1);
  end;

  -- the line timeout is far longer than the skew, so the claiming line has caught up
  rule "line timeout of claim"
    claim[l].valid & !claim[l].aged & pos[l] >= pos[1 - l]
  ==>
  begin
    claim[l].aged := true;
  end;

  -- descriptor time of a live line passes reveal time plus gap timer
  ruleset r: rec_t do
    rule "line time passes gap deadline"
      hole[r].st = H_OPEN & hole[r].lo = E & hole[r].rl != l & Live(l)
    ==>
    begin
      Declare(r);
    end;
  end;
end;

rule "line A forges a far-future sequence"
  !forge_used
==>
begin
  forge_used := true;
  Feed(0, FORGED);
end;

rule "line B stops carrying the channel"
  bst = B_CARRY
==>
begin
  bst := B_NOCARRY;
end;

rule "line B dies"
  bst = B_CARRY
==>
begin
  bst := B_DEAD;
end;

rule "line B silence timer"
  bst = B_DEAD & pos[0] >= pos[1]
==>
begin
  bst := B_DOWN;
end;

ruleset r: rec_t do
  rule "ptp time passes gap deadline"
    hole[r].st = H_OPEN & hole[r].lo = E
  ==>
  begin
    if FIX_PTP_DECLARE | (hole[r].rl = 0 & bst = B_DOWN) then
      Declare(r);
    elsif hole[r].rl = 0 & bst = B_DEAD then
      error "hole at E undeclared past its deadline while the other line is silent";
    endif;
  end;
end;

-- recovery line
rule "recovery delivers"
  rcv.active
==>
begin
  if gap.valid & rcv.sess = sess & rcv.next = gap.next & rcv.next <= gap.hi then GapAppend(rcv.next); endif;
  if rcv.next = rcv.hi then
    rcv.active := false;
    undefine rcv.sess;
    undefine rcv.next;
    undefine rcv.hi;
  else
    rcv.next := rcv.next + 1;
  endif;
end;

rule "recovery loses"
  rcv.active
==>
begin
  if rcv.next = rcv.hi then
    rcv.active := false;
    undefine rcv.sess;
    undefine rcv.next;
    undefine rcv.hi;
  else
    rcv.next := rcv.next + 1;
  endif;
end;

rule "retry timer"
  gap.valid & gap.next <= gap.hi
==>
begin
  if gap.retries < MAXRETRY then
    gap.retries := gap.retries + 1;
    rcv.active := true;
    rcv.sess := sess;
    rcv.next := gap.next;
    rcv.hi := gap.hi;
  else
    Resync(E, false, sess);
  endif;
end;

rule "watermark resync"
  !wm_used & gap.valid
==>
begin
  wm_used := true;
  Resync(E, false, sess);
end;

-- decoder and table commit
rule "commit gap list head"
  gap.valid & gap.drain < gap.next & !(qn > 0 & SeqOf(q[0].idx) < gap.lo)
==>
begin
  Commit(IdxOf(sess, gap.drain));
  if gap.drain = gap.hi then
    gap.valid := false;
    undefine gap.lo;
    undefine gap.hi;
    undefine gap.next;
    undefine gap.drain;
    undefine gap.retries;
  else
    gap.drain := gap.drain + 1;
  endif;
end;

rule "commit apply queue head"
  qn > 0 & !(gap.valid & gap.lo < SeqOf(q[0].idx))
==>
begin
  if q[0].ep != ep then error "apply queue entry of an old epoch"; endif;
  Commit(q[0].idx);
  for j: 0..QLEN-2 do
    q[j] := q[j + 1];
  endfor;
  undefine q[QLEN - 1];
  qn := qn - 1;
end;

startstate
begin
  pos[0] := 0;
  pos[1] := 0;
  bst := B_CARRY;
  dup_used := false;
  forge_used := false;
  wm_used := false;
  rcv.active := false;
  E := 1;
  sess := 0;
  hi := 0;
  gen := 0;
  for k: slot_t do
    ring[k].held := false;
    ring[k].freed := false;
  endfor;
  for l: line_t do
    claim[l].valid := false;
    claim[l].aged := false;
  endfor;
  for r: rec_t do
    hole[r].st := H_FREE;
    hole[r].wd := false;
  endfor;
  ep := 0;
  gap.valid := false;
  qn := 0;
  for j: 0..LEN-1 do
    gst[j] := G_NONE;
    stale[j] := false;
  endfor;
  last_idx := LEN;
  last_ep := 0;
  cf := 1;
end;

invariant "stale packet covered by a watchdog hole"
  forall j: 0..LEN-1 do
    stale[j] -> exists r: rec_t do
      hole[r].st != H_FREE & hole[r].wd & hole[r].rv <= SeqOf(j) endexists
  endforall;

invariant "filled hole outlives its own backlog"
  forall r: rec_t do forall o: rec_t do
    (hole[r].st = H_CLOSE & hole[o].st != H_FREE & hole[o].wd & hole[o].rv > hole[r].rv) -> cf <= hole[o].rv
  endforall endforall;

invariant "live ring entries lie in the window"
  forall k: slot_t do
    (ring[k].held & !ring[k].freed) -> (ring[k].sess = sess & ring[k].seq > E & ring[k].seq < E + W)
  endforall;

liveness "channel drains"
  qn = 0 & !gap.valid & forall r: rec_t do hole[r].st != H_OPEN endforall;
