-- one channel and one of its table entries, with the epoch rule of the sequencer and the table sweeper
-- assumed timing: a packet taken by the decoder is written before the sweeper completes a pass, because a
-- pass takes at least N_INST cycles, and at most one resync of its channel falls while it is decoded;
-- an owed advance may wait any number of steps once allowed
const
  EPOCHS: 8;
  ADV_MAX: EPOCHS - 1;
  MAX_OWED: EPOCHS - 1;
  DARK_WHILE_OWED: true;
  COUNT_FROM_START: true;
  STALE_ON_WRITE: true;

type
  epoch_t: 0..EPOCHS-1;
  count_t: 0..ADV_MAX;
  owed_t: 0..MAX_OWED;
  pkt_t: enum { P_NONE, P_QUEUED, P_DECODING };

var
  -- sequencer
  epoch: epoch_t;
  pass_cnt: count_t;
  since_cnt: count_t;
  owed: owed_t;

  -- table sweeper
  visited: boolean;

  -- one packet of the channel between its stamp and its table write
  pkt: pkt_t;
  pkt_epoch: epoch_t;
  pkt_old: boolean;
  dec_resync: boolean;

  -- table entry
  quoted: boolean;
  ent_epoch: epoch_t;
  ent_stale: boolean;

  -- ghost: the entry holds data stamped before the channel's last resync
  ent_old: boolean;

function Allowed(): boolean;
begin
  return pass_cnt != ADV_MAX;
end;

procedure Step();
begin
  epoch := (epoch + 1) % EPOCHS;
  if pass_cnt < ADV_MAX then pass_cnt := pass_cnt + 1; endif;
  if since_cnt < ADV_MAX then since_cnt := since_cnt + 1; endif;
end;

-- a resync of the channel: the apply queue is freed and an epoch advance is asked for
rule "resync"
  !dec_resync
==>
begin
  if pkt = P_QUEUED then
    pkt := P_NONE;
    undefine pkt_epoch;
    pkt_old := false;
  elsif pkt = P_DECODING then
    pkt_old := true;
    dec_resync := true;
  endif;
  if quoted then ent_old := true; endif;

  if Allowed() then
    Step();
  elsif owed != MAX_OWED then
    owed := owed + 1;
  endif;
end;

rule "owed advance"
  owed > 0 & Allowed()
==>
begin
  Step();
  owed := owed - 1;
end;

rule "packet applied and stamped"
  pkt = P_NONE
==>
begin
  pkt := P_QUEUED;
  pkt_epoch := epoch;
  pkt_old := false;
end;

rule "decoder takes the packet"
  pkt = P_QUEUED
==>
begin
  pkt := P_DECODING;
end;

rule "table write"
  pkt = P_DECODING
==>
begin
  quoted := true;
  ent_epoch := pkt_epoch;
  ent_stale := STALE_ON_WRITE & pkt_epoch != epoch;
  ent_old := pkt_old;
  pkt := P_NONE;
  undefine pkt_epoch;
  pkt_old := false;
  dec_resync := false;
end;

rule "sweeper visits the entry"
  !visited
==>
begin
  visited := true;
  if quoted & ent_epoch != epoch then ent_stale := true; endif;
end;

rule "sweep pass completes"
  visited & pkt != P_DECODING
==>
begin
  if COUNT_FROM_START then pass_cnt := since_cnt; else pass_cnt := 0; endif;
  since_cnt := 0;
  visited := false;
end;

startstate
begin
  epoch := 0;
  pass_cnt := 0;
  since_cnt := 0;
  owed := 0;
  visited := false;
  pkt := P_NONE;
  pkt_old := false;
  dec_resync := false;
  quoted := false;
  ent_stale := false;
  ent_old := false;
end;

invariant "order passes only on data of the current resync"
  (quoted & !ent_stale & ent_epoch = epoch & (owed = 0 | !DARK_WHILE_OWED)) -> !ent_old;

liveness "owed advances are made"
  owed = 0;
