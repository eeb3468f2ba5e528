const
  W: 3;
  LEN: 8;
  F1: 8;
  F2: 9;
  F3: 10;
  NONE: 11;
  -- a claim's span, from its lowest packet to the top of its run, scaled with the window (3,072 for 1,024)
  SPAN: 3 * W;
  -- reach of a replacing packet above a contradicted claim (1,024 in the design). The rule's own cases lie a
  -- full window above the claim at W = 3, so it is taken above every distance of the model's stream.
  LIFT: 2 * W;
  FSEQ: 9;
  FSUCC: 10;
  NAH: 2;
  NWD: 2;
  NLIST: 2;
  MAXGAP: 3;
  MAXRETRY: 1;
  QLEN: 5;

  -- rule variants (true or the highest value is the decided rule)
  FIX_CLAIM: true;
  FIX_RESYNC_HOLES: true;
  FIX_PTP_DECLARE: true;
  FIX_CLOSE_SEQ: true;
  RING_MATCH: 2;
  GAP_ORDER: 2;
  FREE_DONE: true;
  RESYNC_HELD: 2;
  BELOW_E: true;
  BELOW_E_HIGH: true;
  WIDE_ACCEPT: true;
  WD_MARK: true;
  EVIDENCE: true;
  CLEAR_OWN: true;
  -- false: a gap's first request leaves at its declaration, cut for run time since it changes no property
  -- here; true: it leaves when it falls due
  REQUEST_DUE: false;
  CLAIM_KINDS: 2;
  JUMP_KEEPS_SESSION: true;
  -- true: a forged low packet of the new session may also reach the line that confirms a session claim
  CONFIRM_LOW: false;
  -- the arbiter's own resyncs other than an accepted claim (hole records full, lines below E, a claim's
  -- range too large): 0 keep every claim, 1 clear both kinds, 2 clear the jump claims only; the resyncs of
  -- gap recovery and the watermark change no claim
  RESYNC_CLEARS: 2;
  -- a confirming packet below the claim needs its own line level with E, and one at or above the claim
  -- needs the claim to have been made while its line was level
  LEVEL_CONFIRM: true;
  -- an aged claim is accepted only at the successor of its line's previous packet of the claim
  AGED_NEXT: true;
  -- true: a confirming packet whose own line holds a lower claim of the same kind and session, and has
  -- delivered every sequence from it up to the packet, resyncs at that lower claim
  OWN_LOWER: true;
  -- true: a lower packet of a session claim on its own line breaks that line's chain and becomes its previous
  -- packet of the claim, as the chain bit of an earlier arbiter did
  LOW_BREAKS: false;
  -- true: a packet confirms the other line's claim only at or above it, either at the claimed sequence, or
  -- above a claim made level while its own line holds no claim above that one, or continuing its own claim
  -- at or below the other claim whose gap-free run reaches it; every claim keeps its first packet. false:
  -- the earlier rule set by LEVEL_CONFIRM, OWN_LOWER and LOW_BREAKS
  CONFIRM_ABOVE: true;
  -- true: the packet that accepts a claim of its own line is dropped, and the line's next packet reveals it
  -- with the claim's sequences
  AGED_DROP: true;
  -- true: the confirming line's own lower claim lends its run whether or not it was made level (with
  -- CONFIRM_ABOVE)
  LEVEL_RUN: true;
  -- true: a packet of a claim's kind and session on its own line, exactly one below the claim, moves the claim
  -- down to it and grows the run (with CONFIRM_ABOVE)
  MOVE_DOWN: true;
  -- true: a contradicting packet keeps its line's claims; they still lend their run, but are never confirmed
  -- or accepted by their own line, and the line's next packet of their kind renews one (its line timeout
  -- restarts) when it extends the run or lies one below, and replaces it otherwise; false: it clears them
  CONTRA_KEEPS: true;
  -- true: a jump claim below E + W is cleared when a feed packet is judged
  STALE_JUMP: true;
  -- true: when the resync point is the confirming line's own lower claim, the hole up to the confirming packet
  -- is declared at once, as beyond the window
  LOW_DECLARE: true;
  -- true: a claim keeps its lowest packet, a packet of its line less than W below it (and not one below) that
  -- lies below the lowest so far and within the span, and confirmations and acceptances resync there, never
  -- below a lower claim of the confirming line whose run does not reach the claimed sequence; false: the
  -- resync point is the claim itself
  LOWEST: true;
  -- true: the run takes precedence over the span, so a run that grows while the span is full moves the lowest
  -- packet up by one; false: the run stops growing while the span is full
  SPAN_RUN: true;
  -- true: every accepted claim declares the hole from its resync point up to the accepting packet at once when
  -- it is not empty; false: only beyond the window, or at the confirming line's own lower claim (LOW_DECLARE)
  DECLARE_ALL: true;
  -- true: a confirming line's lower claim whose run does not reach the claim sets the resync point at the
  -- higher of the two lowest packets; false: at the higher of that claim itself and the other's lowest packet
  HIGHER_LOW: true;
  -- true: a jump claim is cleared once its own sequence lies below E + W, and its lowest packet moves up to it
  -- when only that lies below; false: it is cleared once its lowest packet lies below
  JUMP_LOW_UP: true;
  -- true: a packet of its line that can become a contradicted claim's lowest packet renews the claim; false: it
  -- replaces it
  LOW_RENEWS: true;
  -- true: a confirming line's claim above the claim it confirms sets the resync point at its lowest packet when
  -- that lies below the confirmed claim's
  ABOVE_LENDS: true;
  -- true: a claim accepted by its own line resyncs at the lowest packet of the other line's lower claim when
  -- that claim's run reaches it
  AGED_REACH: true;
  -- true: a confirming line's claim at the claimed sequence counts under the third case, and an acceptance
  -- by the claiming line takes the other line's claim at its own sequence; false: only a claim below counts
  REACH_AT: true;
  -- true: an acceptance by the claiming line also takes the lowest packet of the other line's claim above it
  -- when that is lower, as a confirmation does; false: only the other line's claim at or below it
  AGED_ABOVE: true;
  -- true: with line B down, the successor count accepts at a successor of the line's previous packet of the
  -- claim and only while no packet is missing at E; false: at the claim's first successor whatever is missing
  DOWN_HOLDS: true;
  -- true: the check of the session resync leaves out a confirming line's packets of its own claim when that
  -- claim lies above the claim it confirms; with ABOVE_LENDS false, false shows the loss
  ABOVE_GIVEN_UP: false;
  -- true: the same check leaves out the other line's packets of its own lower claim when a claim is accepted
  -- by its own line; with AGED_REACH false, false shows the loss
  AGED_GIVEN_UP: false;
  -- true: the same check is left out once a line's contradicted claim of the new session was replaced by its
  -- own later packet; false shows the loss
  REPLACED_GIVEN_UP: false;
  -- true: the same check is left out once such a claim was replaced after its line timeout, which keeps no
  -- lowest packet; false shows that loss
  AGED_REPLACED_GIVEN_UP: true;
  -- true: a packet of a contradicted claim's session above its run, less than LIFT above the claim, makes the
  -- new claim with the contradicted claim's lowest packet while the span from that packet to the new claim
  -- stays within SPAN and the claim's line timeout has not passed; false: the new claim takes the packet as
  -- its lowest
  REPLACED_KEEPS_LOW: true;
  -- true: with REPLACED_KEEPS_LOW, a packet above the lowest packet and below the top of the run, less than LIFT
  -- below the claim, keeps it as well; false: only a packet above the run
  REPLACED_BELOW_KEEPS_LOW: true;
  -- the watermark crossing and the late copy on one line are cut for run time; true checks them as well
  WATERMARK: false;
  -- line A's forged far-future sequence and its successor are cut for run time; true checks them as well
  FORGE_FAR: false;
  LATE_COPY: false;
  -- lines that may deliver the old session's last packet behind their reordered new-session run, which then
  -- also sends the new session's packet 5: 0 none, 1 line B, 2 either line (one line per run)
  LATE_OLD: 2;

  -- cut for run time: one channel, one gap slot with two buffer lists, one retry, no late copy on a line,
  -- no forged claim with its successor (FORGE_FAR), one forged low packet of the new session, the first
  -- request at the declaration and no watermark crossing; the new session's packet 4 only while a line
  -- reorders and its packet 5 only while a line sends its old packet late, no old-session loss on a line that
  -- reorders or while a line sends its old packet late; line A never dies;
  -- middle splits of a hole, descriptor reuse and message splitting inside a packet are not modeled

type
  seq_t: 0..15;
  sess_t: 0..1;
  idx_t: 0..NONE;
  new_t: 4..LEN-1;
  line_t: 0..1;
  kind_t: 0..CLAIM_KINDS-1;
  gen_t: 0..3;
  slot_t: 0..W-1;
  ah_t: 0..NAH-1;
  wr_t: 0..NWD-1;
  list_t: 0..NLIST-1;
  q_t: 0..QLEN-1;
  bstate_t: enum { B_CARRY, B_NOCARRY, B_DEAD, B_DOWN };
  wst_t: enum { W_FREE, W_OPEN, W_CLOSE };
  gst_t: enum { G_NONE, G_MISSING, G_SEEN, G_COMMITTED, G_DISCARDED };
  cause_t: enum { C_RETRIES, C_LARGE, C_NOSLOT, C_HOLES, C_CLAIM, C_WATERMARK, C_BELOW };

  ring_t: record
    held: boolean;
    seq: seq_t;
    sess: sess_t;
    gen: gen_t;
    idx: idx_t;
    freed: boolean;
  end;

  -- arbiter hole record
  ahole_t: record
    valid: boolean;
    lo: seq_t;
    hi: seq_t;
    rl: line_t;
  end;

  -- watchdog hole record
  whole_t: record
    st: wst_t;
    rv: seq_t;
    lo: seq_t;
    hi: seq_t;
    close: seq_t;
  end;

  mark_t: record
    set: boolean;
    rv: seq_t;
    seq: seq_t;
  end;

  gap_t: record
    valid: boolean;
    lo: seq_t;
    hi: seq_t;
    next: seq_t;
    list: list_t;
    retries: 0..MAXRETRY;
    sent: boolean;
  end;

  -- gap list in the packet buffer
  glist_t: record
    used: boolean;
    done: boolean;
    old: boolean;
    ahead: 0..QLEN;
    rank: list_t;
    head: seq_t;
    tail: seq_t;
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
    contra: boolean;
    seq: seq_t;
    sess: sess_t;
    level: boolean;
    next: seq_t;
    chain: boolean;
    -- one above the top of the run from the claim that the line delivered without a gap
    run: seq_t;
    low: seq_t;
  end;

  -- highest current-session sequence below E + W that a line delivered since the last resync; without
  -- the late copy a line delivers them in increasing order, so it is kept only with LATE_COPY
  last_t: record
    valid: boolean;
    seq: seq_t;
  end;

  watch_t: record
    valid: boolean;
    aged: boolean;
    low: seq_t;
  end;

  qent_t: record
    idx: idx_t;
    old: boolean;
  end;

var
  -- lines
  pos: array [line_t] of idx_t;
  bst: bstate_t;
  dup_used: boolean;
  f1_sent: boolean;
  f2_sent: boolean;
  forged_ok: boolean;
  fsess: sess_t;
  wm_used: boolean;
  rcv: recovery_t;
  reorder: array [line_t] of boolean;
  late: array [line_t] of boolean;

  -- arbiter
  E: seq_t;
  sess: sess_t;
  hi: seq_t;
  gen: gen_t;
  ring: array [slot_t] of ring_t;
  claim: array [line_t] of array [kind_t] of claim_t;
  last: array [line_t] of last_t;
  ah: array [ah_t] of ahole_t;
  watch: watch_t;

  -- gap recovery and packet buffer
  gap: gap_t;
  lst: array [list_t] of glist_t;
  q: array [q_t] of qent_t;
  qn: 0..QLEN;

  -- watchdog
  wr: array [wr_t] of whole_t;
  mark: mark_t;

  -- ghost
  gst: array [0..NONE-1] of gst_t;
  stale: array [0..NONE-1] of boolean;
  cn: seq_t;
  cf: seq_t;
  low1: idx_t;
  -- genuine new-session packets each line delivered before the change was accepted
  sent: array [line_t] of array [new_t] of boolean;
  -- a line's contradicted claim of the new session was replaced by its own later packet
  cut: array [line_t] of boolean;
  -- the same after the contradicted claim's line timeout
  aged_cut: boolean;

-- stream: session 0 carries 1..4, session 1 restarts at 2 and carries 2..5, line A may forge two packets
-- and either line one packet of session 1 below its true start
function InOrder(): boolean;
begin
  return !reorder[0] & !reorder[1];
end;

-- the new session's packet 4 is sent only when a line reorders it, and 5 only when a line sends o4 late
function InStream(i: idx_t): boolean;
begin
  if i < LEN - 2 then return true; endif;
  if i = LEN - 2 then return !InOrder(); endif;
  if i = LEN - 1 then return late[0] | late[1]; endif;
  if i = F1 then return f1_sent; endif;
  if i = F2 then return f2_sent; endif;
  if i = F3 then return true; endif;
  return false;
end;

function SessOf(i: idx_t): sess_t;
begin
  if i < 4 then return 0; endif;
  if i < LEN then return 1; endif;
  if i = F3 then return 1; endif;
  return fsess;
end;

function SeqOf(i: idx_t): seq_t;
begin
  if i < 4 then return i + 1; endif;
  if i < LEN then return i - 2; endif;
  if i = F1 then return FSEQ; endif;
  if i = F2 then return FSUCC; endif;
  return 1;
end;

-- a line delivers the new session in order, or reordered as 4, 2, 3, and a line that sends its old packet
-- late delivers o1 to o3, 4, 2, 3, o4 and 5
function At(l: line_t; p: idx_t): idx_t;
begin
  if late[l] then
    if p = 3 then return LEN - 2; endif;
    if p = 6 then return 3; endif;
    return p;
  endif;
  if p < 4 | !reorder[l] | p >= LEN - 1 then return p; endif;
  if p = 4 then return LEN - 2; endif;
  return p - 1;
end;

-- a line between the first and the last packet of its reordered run
function InRun(l: line_t): boolean;
begin
  if !reorder[l] | pos[l] >= LEN - 1 then return false; endif;
  if late[l] then return pos[l] > 3; endif;
  return pos[l] > 4;
end;

function IdxOf(s: sess_t; n: seq_t): idx_t;
begin
  for j: 0..NONE-1 do
    if InStream(j) & SessOf(j) = s & SeqOf(j) = n then return j; endif;
  endfor;
  return NONE;
end;

function Live(l: line_t): boolean;
begin
  if l = 0 then return true; endif;
  return bst = B_CARRY | bst = B_NOCARRY;
end;

function Carries(l: line_t): boolean;
begin
  if l = 0 then return true; endif;
  return bst = B_CARRY;
end;

function Hit(k: slot_t; s: seq_t): boolean;
begin
  if !ring[k].held then return false; endif;
  if ring[k].seq != s then return false; endif;
  if RING_MATCH >= 1 & ring[k].sess != sess then return false; endif;
  if RING_MATCH >= 2 & ring[k].gen != gen then return false; endif;
  return true;
end;

function Held(n: seq_t): boolean;
var k: slot_t;
begin
  k := n % W;
  return ring[k].held & !ring[k].freed & ring[k].seq = n & ring[k].sess = sess & ring[k].gen = gen;
end;

function InArbHole(n: seq_t): boolean;
begin
  return exists r: ah_t do ah[r].valid & ah[r].lo <= n & n <= ah[r].hi endexists;
end;

function FreeList(): boolean;
begin
  return exists k: list_t do !lst[k].used endexists;
end;

-- the decoder is taken to drain a done gap list before the next declaration needs its place
function DeclareReady(r: ah_t): boolean;
begin
  return FreeList() | gap.valid | ah[r].hi - ah[r].lo + 1 > MAXGAP;
end;

-- the publisher's stream continues past a correct E well within the line timeout, so the
-- timeout of packets below E can pass only when E is beyond the whole stream of the session
function AboveStream(): boolean;
begin
  return !exists j: 0..LEN-1 do InStream(j) & SessOf(j) = sess & SeqOf(j) + 1 >= E endexists;
end;

-- ghost bookkeeping
procedure GhostSee(i: idx_t; s: seq_t);
begin
  if i = NONE then error "packet outside the stream accepted"; endif;
  if i >= LEN & !forged_ok then error "forged packet accepted other than in a listed case"; endif;
  for j: 0..NONE-1 do
    if InStream(j) & SessOf(j) = sess & SeqOf(j) > hi & SeqOf(j) < s & gst[j] = G_NONE then
      gst[j] := G_MISSING;
      stale[j] := true;
    endif;
  endfor;
  if gst[i] = G_NONE then
    gst[i] := G_SEEN;
    stale[i] := exists j: 0..NONE-1 do
      InStream(j) & SessOf(j) = sess & SeqOf(j) < s & gst[j] = G_MISSING endexists;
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

-- watchdog
procedure FreeRecord(r: wr_t);
begin
  wr[r].st := W_FREE;
  undefine wr[r].rv;
  undefine wr[r].lo;
  undefine wr[r].hi;
  undefine wr[r].close;
end;

procedure ClearMark();
begin
  mark.set := false;
  undefine mark.rv;
  undefine mark.seq;
end;

function CloseSeq(r: wr_t): seq_t;
var n: seq_t;
begin
  n := hi;
  if FIX_CLOSE_SEQ then
    for o: wr_t do
      if o != r & wr[o].st != W_FREE & wr[o].rv > wr[r].rv & wr[o].rv - 1 < n then
        n := wr[o].rv - 1;
      endif;
    endfor;
  endif;
  return n;
end;

-- a hole [lo, s-1] revealed by the packet at s
procedure WdOpen(lo: seq_t; s: seq_t);
var f: 0..NWD;
begin
  f := NWD;
  for r: wr_t do
    if wr[r].st = W_FREE then f := r; endif;
  endfor;
  if f != NWD then
    wr[f].st := W_OPEN;
    wr[f].rv := lo;
    wr[f].lo := lo;
    wr[f].hi := s - 1;
  elsif WD_MARK then
    if !mark.set then
      mark.set := true;
      mark.rv := lo;
    endif;
    mark.seq := s;
  endif;
end;

procedure WdFill(s: seq_t);
begin
  for r: wr_t do
    if wr[r].st = W_OPEN & wr[r].lo <= s & s <= wr[r].hi then
      if wr[r].lo = wr[r].hi then
        wr[r].st := W_CLOSE;
        wr[r].close := CloseSeq(r);
        undefine wr[r].lo;
        undefine wr[r].hi;
        if wr[r].close < cf then FreeRecord(r); endif;
      elsif s = wr[r].lo then
        wr[r].lo := s + 1;
      elsif s = wr[r].hi then
        wr[r].hi := s - 1;
      else
        error "middle split unreachable at window 3";
      endif;
    endif;
  endfor;
end;

-- arbiter hole records
procedure FreeArbHole(r: ah_t);
begin
  ah[r].valid := false;
  undefine ah[r].lo;
  undefine ah[r].hi;
  undefine ah[r].rl;
end;

procedure ArbFill(s: seq_t);
begin
  for r: ah_t do
    if ah[r].valid & ah[r].lo <= s & s <= ah[r].hi then
      if ah[r].lo = ah[r].hi then
        FreeArbHole(r);
      elsif s = ah[r].lo then
        ah[r].lo := s + 1;
      elsif s = ah[r].hi then
        ah[r].hi := s - 1;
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
  q[qn].old := false;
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

procedure ClearSlot(l: line_t; k: kind_t);
begin
  claim[l][k].valid := false;
  claim[l][k].aged := false;
  claim[l][k].contra := false;
  undefine claim[l][k].seq;
  undefine claim[l][k].sess;
  undefine claim[l][k].level;
  undefine claim[l][k].next;
  undefine claim[l][k].chain;
  undefine claim[l][k].run;
  undefine claim[l][k].low;
end;

procedure ClearClaim(l: line_t);
begin
  for k: kind_t do
    ClearSlot(l, k);
  endfor;
end;

procedure ClearJump();
begin
  for o: line_t do
    ClearSlot(o, 0);
  endfor;
end;

-- a line is level with E when it delivered no current-session packet since the last resync, or one at E - 1
-- or above
function Level(l: line_t): boolean;
begin
  return !last[l].valid | last[l].seq + 1 >= E;
end;

procedure ClearLast(l: line_t);
begin
  last[l].valid := false;
  undefine last[l].seq;
end;

-- a line keeps a jump claim and a session claim apart, so neither displaces the other
function KindOf(ps: sess_t): kind_t;
begin
  if CLAIM_KINDS = 2 & ps != sess then return CLAIM_KINDS - 1; endif;
  return 0;
end;

procedure ClearWatch();
begin
  watch.valid := false;
  watch.aged := false;
  undefine watch.low;
end;

procedure ClearGap();
begin
  gap.valid := false;
  undefine gap.lo;
  undefine gap.hi;
  undefine gap.next;
  undefine gap.list;
  undefine gap.retries;
  undefine gap.sent;
end;

-- the request leaves, and the recovery line may answer it
procedure SendRequest();
begin
  gap.sent := true;
  rcv.active := true;
  rcv.sess := sess;
  rcv.next := gap.next;
  rcv.hi := gap.hi;
end;

procedure FreeGapList(k: list_t);
var s: seq_t;
begin
  s := lst[k].head;
  while s < lst[k].tail do
    GhostDiscard(IdxOf(sess, s));
    s := s + 1;
  endwhile;
  for o: list_t do
    if lst[o].used & lst[o].rank > lst[k].rank then lst[o].rank := lst[o].rank - 1; endif;
  endfor;
  lst[k].used := false;
  lst[k].done := false;
  lst[k].old := false;
  undefine lst[k].ahead;
  undefine lst[k].rank;
  undefine lst[k].head;
  undefine lst[k].tail;
end;

-- every resync cancels the gaps and frees the apply queue; E and the held packets depend on the cause
procedure Resync(c: cause_t; ne: seq_t; ns: sess_t);
var drop: boolean;
begin
  if RESYNC_HELD = 2 then
    drop := c = C_HOLES | c = C_CLAIM | c = C_BELOW;
  else
    drop := RESYNC_HELD = 0;
  endif;

  -- FREE_GAP for the open slot, then FREE_APPLY
  if gap.valid then
    FreeGapList(gap.list);
    ClearGap();
  endif;
  for k: list_t do
    if lst[k].used then
      if FREE_DONE then FreeGapList(k); else lst[k].old := true; endif;
    endif;
  endfor;
  for j: q_t do
    if j < qn then GhostDiscard(q[j].idx); endif;
    undefine q[j];
  endfor;
  qn := 0;

  -- held list splice
  if drop then
    for k: slot_t do
      if ring[k].held & !ring[k].freed then
        ring[k].freed := true;
        GhostDiscard(ring[k].idx);
      endif;
    endfor;
    gen := (gen + 1) % 4;
  endif;

  -- arbiter hole records
  for r: ah_t do
    if ah[r].valid & (ns != sess | c = C_BELOW | ah[r].hi < ne) then FreeArbHole(r); endif;
  endfor;

  -- watchdog records below the new E
  for r: wr_t do
    if wr[r].st != W_FREE then
      if ns != sess | !FIX_RESYNC_HOLES then
        FreeRecord(r);
      elsif (wr[r].st = W_CLOSE & wr[r].close < ne) | (wr[r].st = W_OPEN & wr[r].hi < ne) then
        FreeRecord(r);
      endif;
    endif;
  endfor;
  if mark.set & (ns != sess | !FIX_RESYNC_HOLES | mark.seq < ne) then ClearMark(); endif;

  -- ghost: below the new start is skipped, and after a move back the rest is expected again
  for j: 0..NONE-1 do
    if InStream(j) then
      if (ns != sess & SessOf(j) = sess) | (SessOf(j) = ns & SeqOf(j) < ne) then
        GhostDiscard(j);
      elsif c = C_BELOW & SessOf(j) = ns then
        gst[j] := G_NONE;
        stale[j] := false;
      endif;
    endif;
  endfor;

  if ns != sess then
    sess := ns;
    hi := ne - 1;
    cf := ne;
  elsif c = C_BELOW then
    if BELOW_E_HIGH then hi := ne - 1; endif;
    cf := ne;
  elsif hi < ne - 1 then
    hi := ne - 1;
  endif;
  E := ne;
  cn := ne;
  ClearWatch();
  ClearLast(0);
  ClearLast(1);

  if RESYNC_CLEARS = 1 & (c = C_HOLES | c = C_BELOW | c = C_LARGE) then
    ClearClaim(0);
    ClearClaim(1);
  elsif RESYNC_CLEARS = 2 & (c = C_HOLES | c = C_BELOW | c = C_LARGE) & CLAIM_KINDS = 2 then
    ClearJump();
  endif;

  -- what is still waiting is stale only behind a hole of the new epoch
  for j: 0..NONE-1 do
    if InStream(j) & gst[j] = G_SEEN then
      stale[j] := exists m: 0..NONE-1 do
        InStream(m) & SessOf(m) = sess & SeqOf(m) < SeqOf(j) & gst[m] = G_MISSING endexists;
    endif;
  endfor;

  if !drop then Advance(); endif;
end;

-- the hole [lo, h] at E becomes a gap, or the channel resyncs past it
procedure DeclareRange(lo: seq_t; h: seq_t);
var k: list_t;
begin
  if h - lo + 1 > MAXGAP then
    Resync(C_LARGE, h + 1, sess);
  elsif gap.valid then
    Resync(C_NOSLOT, h + 1, sess);
  else
    if !FreeList() then error "gap list overflow"; endif;
    for o: list_t do
      if !lst[o].used then k := o; endif;
    endfor;
    lst[k].used := true;
    lst[k].done := false;
    lst[k].old := false;
    lst[k].ahead := qn;
    lst[k].rank := 0;
    for o: list_t do
      if o != k & lst[o].used then lst[k].rank := lst[k].rank + 1; endif;
    endfor;
    lst[k].head := lo;
    lst[k].tail := lo;
    gap.valid := true;
    gap.lo := lo;
    gap.hi := h;
    gap.next := lo;
    gap.list := k;
    gap.retries := 0;
    gap.sent := false;
    if !REQUEST_DUE then SendRequest(); endif;
    E := h + 1;
    Advance();
  endif;
end;

procedure Declare(r: ah_t);
var lo: seq_t;
var h: seq_t;
begin
  lo := ah[r].lo;
  h := ah[r].hi;
  FreeArbHole(r);
  DeclareRange(lo, h);
end;

-- the other line shows it lost the hole at E too, and a slot is free
procedure Evidence(l: line_t; s: seq_t);
var more: boolean;
begin
  more := true;
  while more do
    more := false;
    for r: ah_t do
      if !more & ah[r].valid & ah[r].lo = E & ah[r].rl != l & s > ah[r].hi & !gap.valid & FreeList() then
        Declare(r);
        more := true;
      endif;
    endfor;
  endwhile;
end;

procedure GapAppend(s: seq_t);
var k: list_t;
begin
  GhostSee(IdxOf(sess, s), s);
  k := gap.list;
  if lst[k].tail != s then error "gap list appended out of order"; endif;
  lst[k].tail := s + 1;
  gap.next := s + 1;
  WdFill(s);
  if s = gap.hi then
    lst[k].done := true;
    ClearGap();
  endif;
end;

-- hold or apply a current-session packet in [E, E+W)
procedure InWindow(l: line_t; s: seq_t; i: idx_t);
var k: slot_t;
var f: 0..NAH;
begin
  k := s % W;
  if Hit(k, s) then return; endif;

  -- new hole or fill of a known one
  if s > hi + 1 then
    f := NAH;
    for r: ah_t do
      if !ah[r].valid then f := r; endif;
    endfor;
    if f = NAH then
      Resync(C_HOLES, s, sess);
      GhostSee(i, s);
      hi := s;
      Enqueue(i);
      E := s + 1;
      return;
    endif;
    ah[f].valid := true;
    ah[f].lo := hi + 1;
    ah[f].hi := s - 1;
    ah[f].rl := l;
    WdOpen(hi + 1, s);
    GhostSee(i, s);
    hi := s;
  elsif s > hi then
    GhostSee(i, s);
    hi := s;
  else
    GhostSee(i, s);
    ArbFill(s);
    WdFill(s);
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

-- a line whose claim of the new session a forged packet made may lose its packets
function Forged(l: line_t): boolean;
begin
  return claim[l][KindOf(1)].valid & claim[l][KindOf(1)].sess = 1 & IdxOf(1, claim[l][KindOf(1)].seq) >= LEN;
end;

-- a sequence missing on a line lies below the claimed sequence and above the packet or the line's own claim,
-- so neither the packet nor that claim's run reaches the claimed sequence
function Broken(m: line_t; j: new_t; cs: seq_t): boolean;
begin
  return exists g: new_t do
    InStream(g) & !sent[m][g] & SeqOf(g) < cs
    & (SeqOf(j) < SeqOf(g) | (claim[m][KindOf(1)].valid & claim[m][KindOf(1)].sess = 1
                              & claim[m][KindOf(1)].seq < SeqOf(g)))
  endexists;
end;

-- a genuine new-session packet below the resync point may be given up only when one line alone delivered it
-- and the other line's claim set the resync point: the claiming line's packet below the other line's lowest
-- packet, or the other line's packet whose run a sequence missing on that line breaks, whether that line
-- confirms or the claiming line accepts alone
procedure GiveUp(l: line_t; point: line_t; ne: seq_t; cs: seq_t; conf: boolean);
var c: line_t;
var m: line_t;
var ok: boolean;
begin
  if REPLACED_GIVEN_UP & (cut[0] | cut[1]) then return; endif;
  if AGED_REPLACED_GIVEN_UP & aged_cut then return; endif;
  if conf then c := 1 - l; else c := l; endif;
  for j: new_t do
    if SeqOf(j) < ne & exists f: line_t do sent[f][j] & !Forged(f) endexists then
      ok := false;
      if sent[0][j] != sent[1][j] then
        if sent[0][j] then m := 0; else m := 1; endif;
        if m = c & point != c then
          ok := conf & claim[m][KindOf(1)].valid & claim[1 - m][KindOf(1)].valid
                & claim[1 - m][KindOf(1)].seq < cs & claim[1 - m][KindOf(1)].run < cs;
        elsif m != c & point = c then
          ok := Broken(m, j, cs)
                | (ABOVE_GIVEN_UP & conf & claim[m][KindOf(1)].valid & claim[m][KindOf(1)].sess = 1
                   & claim[m][KindOf(1)].seq > cs & SeqOf(j) >= claim[m][KindOf(1)].low)
                | (AGED_GIVEN_UP & !conf & claim[m][KindOf(1)].valid & claim[m][KindOf(1)].sess = 1
                   & claim[m][KindOf(1)].seq < cs & SeqOf(j) >= claim[m][KindOf(1)].low);
        endif;
      endif;
      if !ok then error "new-session packet skipped by the session resync"; endif;
    endif;
  endfor;
end;

-- the resync point of a line's own claim
function Point(l: line_t; k: kind_t): seq_t;
begin
  if LOWEST then return claim[l][k].low; endif;
  return claim[l][k].seq;
end;

-- a packet of the claim's line that becomes its lowest packet: below the lowest so far, less than W below the
-- claim and within the span
function LowFits(l: line_t; k: kind_t; s: seq_t): boolean;
begin
  return LOWEST & s < claim[l][k].low & claim[l][k].seq - s < W & claim[l][k].run - s <= SPAN;
end;

-- accept a claim: the channel restarts at ne
procedure Accept(l: line_t; ps: sess_t; s: seq_t; i: idx_t; ne: seq_t; drop: boolean; low: boolean);
begin
  if ps != sess & low1 != NONE & i < LEN then
    if SeqOf(low1) < ne then error "new-session packet skipped by the session resync"; endif;
  endif;

  -- an accepted jump leaves the session claims standing, so their packets are still recovered
  if CLAIM_KINDS = 2 & JUMP_KEEPS_SESSION & ps = sess then
    ClearJump();
  else
    ClearClaim(0);
    ClearClaim(1);
  endif;
  if ps != sess then
    low1 := NONE;
    for o: line_t do
      for j: new_t do
        sent[o][j] := false;
      endfor;
      cut[o] := false;
    endfor;
    aged_cut := false;
  endif;
  Resync(C_CLAIM, ne, ps);
  if drop then
    -- beyond the window the hole up to the accepting packet is declared at once, and the packet is then
    -- dropped at the new E
    if s >= E + W | (DECLARE_ALL & s > E) then
      WdOpen(E, s);
      hi := s - 1;
      DeclareRange(E, s - 1);
    endif;
  elsif s < E + W & !(LOW_DECLARE & low) & !(DECLARE_ALL & s > E) then
    InWindow(l, s, i);
  elsif WIDE_ACCEPT then
    -- the hole before the accepting packet is declared at once
    WdOpen(E, s);
    GhostSee(i, s);
    hi := s;
    DeclareRange(E, s - 1);
    if E != s then error "accepted packet not at E after its hole"; endif;
    Enqueue(i);
    E := s + 1;
    Advance();
  else
    error "packet that accepted a claim dropped as a new claim";
  endif;
end;

-- beyond the window or a different session
procedure Claim(l: line_t; ps: sess_t; s: seq_t; i: idx_t);
var o: line_t;
var d: seq_t;
var k: kind_t;
var ne: seq_t;
var own: boolean;
var runlow: boolean;
var point: line_t;
var nl: seq_t;
begin
  o := 1 - l;
  k := KindOf(ps);

  if CONFIRM_ABOVE then
    -- confirmation by the other line, only at or above its claim
    if claim[o][k].valid & !(claim[o][k].aged & !FIX_CLAIM) & claim[o][k].sess = ps
       & !(CONTRA_KEEPS & claim[o][k].contra)
       & (ps != sess | Point(o, k) >= E + W) & s >= claim[o][k].seq & s - claim[o][k].seq < W then
      own := claim[l][k].valid & claim[l][k].sess = ps;
      runlow := own & (LEVEL_RUN | !claim[l][k].level)
                & (claim[l][k].seq < claim[o][k].seq | (REACH_AT & claim[l][k].seq = claim[o][k].seq))
                & claim[l][k].run >= claim[o][k].seq;
      if s = claim[o][k].seq | runlow | (claim[o][k].level & !(own & claim[l][k].seq > claim[o][k].seq)) then
        if runlow then
          point := l;
          ne := Point(l, k);
          if Point(o, k) < ne then point := o; ne := Point(o, k); endif;
        else
          point := o;
          ne := Point(o, k);
          -- the confirming line's lower claim that does not reach, and its claim above
          if LOWEST & own & claim[l][k].seq < claim[o][k].seq then
            if HIGHER_LOW & claim[l][k].low > ne then
              point := l;
              ne := claim[l][k].low;
            elsif !HIGHER_LOW & claim[l][k].seq > ne then
              point := l;
              ne := claim[l][k].seq;
            endif;
          elsif LOWEST & ABOVE_LENDS & own & claim[l][k].seq > claim[o][k].seq & claim[l][k].low < ne then
            point := l;
            ne := claim[l][k].low;
          endif;
        endif;
        -- a forged copy of the claimed sequence on the other line is applied, as the specification lists
        if i >= LEN & s = claim[o][k].seq then forged_ok := true; endif;
        if ps != sess & i < LEN then GiveUp(l, point, ne, claim[o][k].seq, true); endif;
        Accept(l, ps, s, i, ne, false, runlow);
        return;
      endif;
    endif;

    -- a later packet of the claim's kind and session on its own line: acceptance by the line alone, then the
    -- successor and the run
    if claim[l][k].valid & claim[l][k].sess = ps
       & !(claim[l][k].contra & s != claim[l][k].run & s + 1 != claim[l][k].seq
           & !(LOW_RENEWS & LowFits(l, k, s))) then
      if s > claim[l][k].seq & !claim[l][k].contra then
        if (FIX_CLAIM & claim[l][k].aged & (!AGED_NEXT | s = claim[l][k].next))
           | (l = 0 & bst = B_DOWN & DOWN_HOLDS & s = claim[l][k].next & hi < E)
           | (l = 0 & bst = B_DOWN & !DOWN_HOLDS & s = claim[l][k].seq + 1) then
          if i >= LEN & !AGED_NEXT & !AGED_DROP then forged_ok := true; endif;
          point := l;
          ne := Point(l, k);
          -- the other line's lower claim whose run reaches this one
          if AGED_REACH & claim[o][k].valid & claim[o][k].sess = ps
             & (claim[o][k].seq < claim[l][k].seq | (REACH_AT & claim[o][k].seq = claim[l][k].seq))
             & claim[o][k].run >= claim[l][k].seq then
            if Point(o, k) < ne then point := o; ne := Point(o, k); endif;
          elsif AGED_ABOVE & LOWEST & claim[o][k].valid & claim[o][k].sess = ps
                & claim[o][k].seq > claim[l][k].seq & Point(o, k) < ne then
            point := o;
            ne := Point(o, k);
          endif;
          if ps != sess & i < LEN then GiveUp(l, point, ne, claim[l][k].seq, false); endif;
          Accept(l, ps, s, i, ne, AGED_DROP, false);
          return;
        endif;
        if claim[l][k].aged & !AGED_NEXT then
          error "uncontradicted claim renewed after the line timeout";
        endif;
      endif;
      if MOVE_DOWN & s + 1 = claim[l][k].seq then
        if LOWEST & SPAN_RUN & claim[l][k].run - claim[l][k].seq >= SPAN then
          claim[l][k].run := claim[l][k].run - 1;
        elsif LOWEST & !SPAN_RUN & claim[l][k].low = claim[l][k].seq & claim[l][k].run - claim[l][k].low >= SPAN then
          claim[l][k].run := claim[l][k].run - 1;
        endif;
        claim[l][k].seq := s;
        if claim[l][k].low > s then claim[l][k].low := s; endif;
      elsif s = claim[l][k].run & s < 15 & (!LOWEST | (SPAN_RUN & claim[l][k].run - claim[l][k].seq < SPAN)
                                           | (!SPAN_RUN & claim[l][k].run - claim[l][k].low < SPAN)) then
        -- the run takes precedence over the span
        if LOWEST & claim[l][k].run - claim[l][k].low >= SPAN then claim[l][k].low := claim[l][k].low + 1; endif;
        claim[l][k].run := s + 1;
      elsif LowFits(l, k, s) then
        claim[l][k].low := s;
      elsif LOW_BREAKS & s < claim[l][k].run then
        claim[l][k].run := claim[l][k].seq;
      endif;
      if s < 15 then claim[l][k].next := s + 1; endif;
      -- the line renews a contradicted claim, whose line timeout starts again
      if claim[l][k].contra then
        claim[l][k].contra := false;
        claim[l][k].aged := false;
      endif;
      return;
    endif;
  else
    -- confirmation by the other line
    if claim[o][k].valid & !(claim[o][k].aged & !FIX_CLAIM) & claim[o][k].sess = ps & (ps != sess | claim[o][k].seq >= E + W) then
      if claim[o][k].seq > s then d := claim[o][k].seq - s; else d := s - claim[o][k].seq; endif;
      if d < W & (!LEVEL_CONFIRM | (s < claim[o][k].seq & Level(l)) | (s >= claim[o][k].seq & claim[o][k].level)) then
        if claim[o][k].seq < s then ne := claim[o][k].seq; else ne := s; endif;

        -- the confirming line's own lower claim, followed without a break up to this packet
        if OWN_LOWER & claim[l][k].valid & claim[l][k].sess = ps & claim[l][k].chain & s = claim[l][k].next &
           claim[l][k].seq < ne then
          ne := claim[l][k].seq;
        endif;
        Accept(l, ps, s, i, ne, false, false);
        return;
      endif;
    endif;

    -- successor on the claiming line
    if claim[l][k].valid & claim[l][k].sess = ps & s > claim[l][k].seq then
      if FIX_CLAIM & claim[l][k].aged & (!AGED_NEXT | s = claim[l][k].next) then
        if i >= LEN & !AGED_NEXT then forged_ok := true; endif;
        Accept(l, ps, s, i, claim[l][k].seq, false, false);
        return;
      endif;
      if l = 0 & bst = B_DOWN & s = claim[l][k].seq + 1 then
        Accept(l, ps, s, i, claim[l][k].seq, false, false);
        return;
      endif;
      if claim[l][k].aged & !AGED_NEXT then
        error "uncontradicted claim renewed after the line timeout";
      endif;
      if OWN_LOWER & s != claim[l][k].next then claim[l][k].chain := false; endif;
      if (AGED_NEXT | OWN_LOWER) & s < 15 then claim[l][k].next := s + 1; endif;
      return;
    endif;

    -- a session claim stays at the first packet its line delivered in the new session
    if claim[l][k].valid & claim[l][k].sess = ps & ps != sess then
      if LOW_BREAKS then
        claim[l][k].chain := false;
        claim[l][k].next := s + 1;
      endif;
      return;
    endif;
  endif;

  if claim[l][k].valid & claim[l][k].contra & claim[l][k].sess = 1 & ps = 1 & sess = 0 then
    cut[l] := true;
    if claim[l][k].aged then aged_cut := true; endif;
  endif;

  -- a contradicted claim within its line timeout, replaced by a packet above its lowest packet, lends that
  -- lowest packet to the new claim
  nl := s;
  if REPLACED_KEEPS_LOW & LOWEST & claim[l][k].valid & claim[l][k].contra & !claim[l][k].aged
     & claim[l][k].sess = ps
     & ((s >= claim[l][k].run & s - claim[l][k].seq < LIFT & s + 1 - claim[l][k].low <= SPAN)
        | (REPLACED_BELOW_KEEPS_LOW & s > claim[l][k].low & s < claim[l][k].run & claim[l][k].seq < s + LIFT
           & s + 1 - claim[l][k].low <= SPAN)) then
    nl := claim[l][k].low;
  endif;
  claim[l][k].valid := true;
  claim[l][k].aged := false;
  claim[l][k].contra := false;
  claim[l][k].seq := s;
  claim[l][k].sess := ps;
  claim[l][k].level := !(LEVEL_CONFIRM | CONFIRM_ABOVE) | Level(l);
  if AGED_NEXT | OWN_LOWER then claim[l][k].next := s + 1; endif;
  if OWN_LOWER then claim[l][k].chain := true; endif;
  if s < 15 then claim[l][k].run := s + 1; else claim[l][k].run := s; endif;
  claim[l][k].low := nl;
  if CONFIRM_ABOVE & s < 15 then claim[l][k].next := s + 1; endif;
end;

-- a packet judged after a resync that moved E
procedure Judge(l: line_t; s: seq_t; i: idx_t);
begin
  if s >= E + W then
    Claim(l, sess, s, i);
  elsif s >= E then
    InWindow(l, s, i);
  endif;
end;

-- a current-session packet below E
procedure Below(l: line_t; s: seq_t; i: idx_t);
var low: seq_t;
begin
  if watch.valid & watch.aged then
    if !BELOW_E then error "channel fed only packets below E past the line timeout"; endif;
    low := watch.low;
    if s < low then low := s; endif;
    Resync(C_BELOW, low, sess);
    Judge(l, s, i);
    return;
  endif;

  if gap.valid & s = gap.next & s <= gap.hi then GapAppend(s); endif;

  -- a watch below a correct E is always ended by the stream within the timeout, so it is not kept
  if !watch.valid & AboveStream() then
    watch.valid := true;
    watch.aged := false;
    watch.low := s;
  elsif watch.valid & s < watch.low then
    watch.low := s;
  endif;
end;

-- a feed line packet reaches the arbiter
procedure Feed(l: line_t; i: idx_t);
var ps: sess_t;
var s: seq_t;
begin
  ps := SessOf(i);
  s := SeqOf(i);

  -- lowest packet of the real new session delivered by either line, until the change is accepted
  -- (with CONFIRM_ABOVE, leaving out the packets that the rule gives up: one that a level line delivers below
  -- the other line's standing claim, and one of a line whose claim of the new session was made by a forged
  -- packet)
  if !CONFIRM_ABOVE & i >= 4 & i < LEN & sess = 0 then
    if low1 = NONE then low1 := i; elsif SeqOf(i) < SeqOf(low1) then low1 := i; endif;
  endif;

  -- each line's genuine new-session packets; none lies W or more below a claim of its line or beyond its
  -- span, so no packet meets that stated case
  if CONFIRM_ABOVE & i >= 4 & i < LEN & sess = 0 then sent[l][i] := true; endif;

  -- a jump claim that E + W has passed
  if STALE_JUMP & CONFIRM_ABOVE then
    for o: line_t do
      if claim[o][0].valid & claim[o][0].sess = sess then
        if !JUMP_LOW_UP & Point(o, 0) < E + W then
          ClearSlot(o, 0);
        elsif JUMP_LOW_UP & claim[o][0].seq < E + W then
          ClearSlot(o, 0);
        elsif JUMP_LOW_UP & claim[o][0].low < E + W then
          claim[o][0].low := claim[o][0].seq;
        endif;
      endif;
    endfor;
  endif;

  -- contradiction of claims
  if !CLEAR_OWN then
    if ps = sess & s >= E & s < E + W then
      if FIX_CLAIM then ClearClaim(0); ClearClaim(1); else ClearClaim(l); endif;
    endif;
  elsif ps = sess & s < E + W & (!last[l].valid | s > last[l].seq) then
    if CONTRA_KEEPS & CONFIRM_ABOVE then
      for k: kind_t do
        if claim[l][k].valid then claim[l][k].contra := true; endif;
      endfor;
    else
      ClearClaim(l);
    endif;
    if LATE_COPY | LEVEL_CONFIRM then
      last[l].valid := true;
      last[l].seq := s;
    endif;
  endif;

  if EVIDENCE & ps = sess & s < E + W & s <= hi then Evidence(l, s); endif;

  if ps = sess & s >= E then ClearWatch(); endif;

  if ps != sess | s >= E + W then
    Claim(l, ps, s, i);
  elsif s < E then
    Below(l, s, i);
  else
    InWindow(l, s, i);
  endif;
end;

procedure Commit(i: idx_t; old: boolean);
begin
  if old then error "packet of an old epoch committed"; endif;
  if i = NONE then error "packet outside the stream committed"; endif;
  if gst[i] != G_SEEN then error "packet committed twice, unseen or after discard"; endif;
  if SessOf(i) != sess then error "old-session packet committed"; endif;
  if SeqOf(i) != cn then error "applied out of sequence within an epoch"; endif;
  gst[i] := G_COMMITTED;
  stale[i] := false;
  cn := cn + 1;
  cf := SeqOf(i) + 1;
  for r: wr_t do
    if wr[r].st = W_CLOSE then
      if wr[r].close < cf then FreeRecord(r); endif;
    endif;
  endfor;
  if mark.set & mark.seq < cf then ClearMark(); endif;
end;

-- the list that holds the channel's head: the first in open order with nothing queued ahead
function HeadList(k: list_t): boolean;
begin
  if !lst[k].used then return false; endif;
  if GAP_ORDER = 0 then return true; endif;
  if lst[k].ahead != 0 then return false; endif;
  return !exists o: list_t do lst[o].used & lst[o].ahead = 0 & lst[o].rank < lst[k].rank endexists;
end;

-- feed lines
ruleset l: line_t do
  rule "line delivers"
    InStream(pos[l]) & pos[l] < LEN & Carries(l)
  ==>
  var i: idx_t;
  begin
    i := At(l, pos[l]);
    pos[l] := pos[l] + 1;
    Feed(l, i);
  end;

  -- cut for run time: a line that reorders loses no old-session packet, and neither line does while one sends
  -- its old packet late
  rule "line loses"
    InStream(pos[l]) & pos[l] < LEN & Carries(l)
    & (SessOf(At(l, pos[l])) = 1 | (!reorder[l] & !late[0] & !late[1]))
  ==>
  begin
    pos[l] := pos[l] + 1;
  end;

  rule "line duplicates"
    LATE_COPY & !dup_used & pos[l] > 0 & Carries(l)
  ==>
  begin
    dup_used := true;
    Feed(l, At(l, pos[l] - 1));
  end;

  -- the line timeout is far longer than the skew and the reordering on a line, so it passes only in a pause of
  -- the stream, where the claiming line has caught up, a line that still carries the channel has reached the
  -- same place, and no such line is inside its reordered run
  ruleset k: kind_t do
    rule "line timeout of claim"
      claim[l][k].valid & !claim[l][k].aged & pos[l] >= pos[1 - l]
      & (!Carries(1 - l) | pos[1 - l] = pos[l])
      & !exists m: line_t do Carries(m) & InRun(m) endexists
    ==>
    begin
      claim[l][k].aged := true;
    end;
  end;

  -- descriptor time of a live line passes reveal time plus gap timer
  ruleset r: ah_t do
    rule "line time passes gap deadline"
      ah[r].valid & ah[r].lo = E & ah[r].rl != l & Live(l) & DeclareReady(r)
    ==>
    begin
      Declare(r);
    end;
  end;
end;

-- the forger uses the channel's session, and sends its successor while its claim stands, line B carries
-- nothing of the channel and no duplicate was sent (cut for run time)
rule "line A forges a far-future sequence"
  FORGE_FAR & !f1_sent
==>
begin
  f1_sent := true;
  fsess := sess;
  Feed(0, F1);
end;

rule "line A forges a successor"
  f1_sent & !f2_sent & bst = B_NOCARRY & !dup_used & claim[0][0].valid & claim[0][0].seq = FSEQ
  & claim[0][0].sess = fsess
==>
begin
  f2_sent := true;
  Feed(0, F2);
end;

-- a packet of session 1 below its true start, sent any number of times while a line's session claim of it
-- waits; it reaches the line that holds the claim, and with CONFIRM_LOW also the other line
ruleset l: line_t do
  rule "line carries a forged low packet of the new session"
    sess = 0 & Live(l)
    & exists m: line_t do
        claim[m][KindOf(1)].valid & claim[m][KindOf(1)].sess = 1 & (m = l | CONFIRM_LOW)
        & !(claim[1 - m][KindOf(1)].valid & claim[1 - m][KindOf(1)].sess = 1)
      endexists
  ==>
  begin
    Feed(l, F3);
  end;
end;

-- live lines bring nothing at or above E for the line timeout
rule "line timeout of packets below E"
  watch.valid & !watch.aged & AboveStream()
==>
begin
  watch.aged := true;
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

ruleset r: ah_t do
  rule "ptp time passes gap deadline"
    ah[r].valid & ah[r].lo = E & DeclareReady(r)
  ==>
  begin
    if FIX_PTP_DECLARE | (ah[r].rl = 0 & bst = B_DOWN) then
      Declare(r);
      if gap.valid & !gap.sent then SendRequest(); endif;
    elsif ah[r].rl = 0 & bst = B_DEAD then
      error "hole at E undeclared past its deadline while the other line is silent";
    endif;
  end;
end;

-- recovery line
rule "recovery delivers"
  rcv.active
==>
begin
  if gap.valid & rcv.sess = sess & rcv.next = gap.next & rcv.next <= gap.hi & IdxOf(sess, rcv.next) < LEN then
    GapAppend(rcv.next);
  endif;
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

rule "first request due"
  gap.valid & !gap.sent
==>
begin
  SendRequest();
end;

rule "retry timer"
  gap.valid & gap.sent
==>
begin
  if gap.retries < MAXRETRY then
    gap.retries := gap.retries + 1;
    SendRequest();
  else
    Resync(C_RETRIES, E, sess);
  endif;
end;

rule "watermark resync"
  WATERMARK & !wm_used & gap.valid
==>
begin
  wm_used := true;
  Resync(C_WATERMARK, E, sess);
end;

-- decoder and table commit
ruleset k: list_t do
  rule "commit gap list head"
    HeadList(k) & lst[k].head < lst[k].tail
  ==>
  begin
    Commit(IdxOf(sess, lst[k].head), lst[k].old);
    lst[k].head := lst[k].head + 1;
    if lst[k].done & lst[k].head = lst[k].tail then
      FreeGapList(k);
    endif;
  end;
end;

rule "commit apply queue head"
  qn > 0 & (GAP_ORDER = 0 | !exists k: list_t do HeadList(k) endexists)
==>
begin
  Commit(q[0].idx, q[0].old);
  for j: 0..QLEN-2 do
    q[j] := q[j + 1];
  endfor;
  undefine q[QLEN - 1];
  qn := qn - 1;
  for k: list_t do
    if lst[k].used & lst[k].ahead > 0 & (GAP_ORDER = 2 | lst[k].rank = 0) then
      lst[k].ahead := lst[k].ahead - 1;
    endif;
  endfor;
end;

ruleset ra: boolean; rb: boolean; lt: 0..2 do
startstate
begin
  pos[0] := 0;
  pos[1] := 0;
  reorder[0] := ra;
  reorder[1] := rb;
  late[0] := LATE_OLD >= 2 & lt = 0 & ra;
  late[1] := LATE_OLD >= 1 & lt = 1 & rb;
  bst := B_CARRY;
  dup_used := false;
  f1_sent := false;
  f2_sent := false;
  forged_ok := false;
  fsess := 0;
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
    for k: kind_t do
      claim[l][k].valid := false;
      claim[l][k].aged := false;
      claim[l][k].contra := false;
    endfor;
  endfor;
  for r: ah_t do
    ah[r].valid := false;
  endfor;
  for l: line_t do
    last[l].valid := false;
  endfor;
  watch.valid := false;
  watch.aged := false;
  gap.valid := false;
  for k: list_t do
    lst[k].used := false;
    lst[k].done := false;
    lst[k].old := false;
  endfor;
  qn := 0;
  for r: wr_t do
    wr[r].st := W_FREE;
  endfor;
  mark.set := false;
  for j: 0..NONE-1 do
    gst[j] := G_NONE;
    stale[j] := false;
  endfor;
  cn := 1;
  cf := 1;
  low1 := NONE;
  for l: line_t do
    for j: new_t do
      sent[l][j] := false;
    endfor;
    cut[l] := false;
  endfor;
  aged_cut := false;
end;
end;

invariant "stale packet covered by a watchdog hole"
  forall j: 0..NONE-1 do
    stale[j] -> (exists r: wr_t do wr[r].st != W_FREE & wr[r].rv <= SeqOf(j) endexists
                 | (mark.set & mark.rv <= SeqOf(j)))
  endforall;

invariant "filled hole outlives its own backlog"
  forall r: wr_t do forall o: wr_t do
    (wr[r].st = W_CLOSE & wr[o].st != W_FREE & wr[o].rv > wr[r].rv) -> cf <= wr[o].rv
  endforall endforall;

invariant "live ring entries lie in the window"
  forall k: slot_t do
    (ring[k].held & !ring[k].freed) -> (ring[k].sess = sess & ring[k].seq > E & ring[k].seq < E + W)
  endforall;

invariant "every sequence from E to the highest seen is held or in a hole record"
  forall n: seq_t do
    (n >= E & n <= hi) -> (Held(n) | InArbHole(n))
  endforall;

liveness "channel drains"
  qn = 0 & !gap.valid & forall k: list_t do !lst[k].used endforall & forall r: ah_t do !ah[r].valid endforall;
