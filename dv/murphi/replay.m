-- ============================================================================
-- replay.m : Ack, Nak and replay between two data link layers
-- ============================================================================

const
  SEQ_SPACE   : 8;    -- sequence numbers modulo this
  MAX_OUT     : 3;    -- unacknowledged TLPs, below half the space
  NUM_TLPS    : 7;    -- TLPs the transmitter sends in one run
  CHAN_DEPTH  : 2;
  FAULTS      : 3;    -- channel faults in one run

type
  seq_t    : 0..SEQ_SPACE-1;
  id_t     : 0..NUM_TLPS;
  count_t  : 0..NUM_TLPS;
  slot_t   : 0..MAX_OUT-1;
  state_t  : enum { GOOD, BAD, NULLIFIED };

  tlp_t : record
    seq    : seq_t;
    id     : id_t;
    status : state_t;
  end;

  dllp_t : record
    nak : boolean;
    seq : seq_t;
  end;

  class_t : enum { ACCEPT, DUPLICATE, GAP };

  rx_t : record
    tlp    : tlp_t;
    class  : class_t;
    squash : boolean;
  end;

var
  -- transmitter
  next_id     : id_t;                       -- next new TLP
  nts         : seq_t;                      -- NEXT_TRANSMIT_SEQ
  ackd        : seq_t;                      -- ACKD_SEQ
  out_count   : 0..MAX_OUT;                 -- TLPs in the replay buffer
  out_first   : id_t;                       -- id of the oldest one
  replaying   : boolean;
  replay_next : 0..MAX_OUT;                 -- next buffer entry to resend
  replay_num  : 0..3;
  retrained   : boolean;

  -- receiver
  nrs         : seq_t;                      -- NEXT_RCV_SEQ
  nak_sched   : boolean;
  ack_due     : boolean;
  delivered   : count_t;
  pend_valid  : boolean;                    -- first beat seen, verdict not yet known
  pend        : rx_t;
  next_valid  : boolean;                    -- a second TLP behind the pending one
  next_entry  : rx_t;

  -- channels
  down        : array [0..CHAN_DEPTH-1] of tlp_t;
  down_len    : 0..CHAN_DEPTH;
  up          : array [0..CHAN_DEPTH-1] of dllp_t;
  up_len      : 0..CHAN_DEPTH;

  faults_left   : 0..FAULTS;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function seq_of(id : id_t) : seq_t;
begin
  return id % SEQ_SPACE;
end;

function dist(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_SPACE - b) % SEQ_SPACE;
end;

procedure push_down(seq : seq_t; id : id_t);
begin
  assert down_len < CHAN_DEPTH "down channel overflow";
  down[down_len].seq    := seq;
  down[down_len].id     := id;
  down[down_len].status := GOOD;
  down_len := down_len + 1;
end;

procedure pop_down();
begin
  for i : 0..CHAN_DEPTH-2 do
    down[i] := down[i + 1];
  end;
  undefine down[CHAN_DEPTH - 1];
  down_len := down_len - 1;
end;

procedure push_up(nak : boolean; seq : seq_t);
begin
  if up_len < CHAN_DEPTH then
    up[up_len].nak := nak;
    up[up_len].seq := seq;
    up_len := up_len + 1;
  else
    -- a full return channel keeps the newest: Acks and Naks are cumulative
    up[CHAN_DEPTH - 1].nak := nak;
    up[CHAN_DEPTH - 1].seq := seq;
  end;
end;

procedure pop_up();
begin
  for i : 0..CHAN_DEPTH-2 do
    up[i] := up[i + 1];
  end;
  undefine up[CHAN_DEPTH - 1];
  up_len := up_len - 1;
end;

-- Window rule for an Ack or Nak naming s
function in_window(s : seq_t) : boolean;
var last : seq_t;
begin
  last := (nts + SEQ_SPACE - 1) % SEQ_SPACE;
  return dist(last, s) <= dist(last, ackd);
end;

procedure purge_to(s : seq_t);
var purged : 0..MAX_OUT;
begin
  purged := dist(s, ackd);
  assert purged <= out_count "purge beyond the replay buffer";
  out_count := out_count - purged;
  out_first := out_first + purged;
  ackd := s;
  if purged > 0 then
    replay_num := 0;
  end;
  -- An Ack that purges the rest of a replay ends it
  if replaying then
    if replay_next >= purged then
      replay_next := replay_next - purged;
    else
      replay_next := 0;
    end;
    if replay_next >= out_count then
      replaying := false;
      undefine replay_next;
    end;
  end;
end;

procedure start_replay();
begin
  if out_count > 0 then
    replaying   := true;
    replay_next := 0;
    if replay_num = 3 then
      replay_num := 0;
      retrained  := true;
    else
      replay_num := replay_num + 1;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Transmitter
-- ----------------------------------------------------------------------------
rule "send new TLP"
  !replaying & next_id < NUM_TLPS & out_count < MAX_OUT & down_len < CHAN_DEPTH
==>
begin
  push_down(nts, next_id);
  nts       := (nts + 1) % SEQ_SPACE;
  next_id   := next_id + 1;
  out_count := out_count + 1;
end;

rule "replay a TLP"
  replaying & down_len < CHAN_DEPTH
==>
begin
  push_down(seq_of(out_first + replay_next), out_first + replay_next);
  replay_next := replay_next + 1;
  if replay_next = out_count then
    replaying := false;
    undefine replay_next;
  end;
end;

-- The timer is taken to expire only once both channels and the receiver are
-- idle, which keeps the state space finite without losing a stuck case.
rule "replay timer"
  !replaying & out_count > 0 & down_len = 0 & up_len = 0 & !pend_valid & !ack_due
==>
begin
  start_replay();
end;

rule "receive Ack or Nak"
  up_len > 0
==>
var d : dllp_t;
begin
  d := up[0];
  pop_up();
  assert in_window(d.seq) "Ack or Nak outside the window";
  purge_to(d.seq);
  if d.nak then
    if replaying then
      -- restart after the TLP being sent, which in this model has ended
      replay_next := 0;
      if out_count = 0 then
        replaying := false;
        undefine replay_next;
      end;
    else
      start_replay();
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Receiver: sequence check on the first beat, LCRC verdict at the end
-- ----------------------------------------------------------------------------
-- The first beat classifies a TLP against the number a pass of the pending TLP
-- would give. Its status is only known at the verdict.
function classify(seq : seq_t) : class_t;
var expected : seq_t;
begin
  if pend_valid & pend.class = ACCEPT then
    expected := (pend.tlp.seq + 1) % SEQ_SPACE;
  else
    expected := nrs;
  end;
  if seq = expected then
    return ACCEPT;
  elsif dist(expected, seq) <= SEQ_SPACE / 2 then
    return DUPLICATE;
  else
    return GAP;
  end;
end;

procedure send_nak();
begin
  if !nak_sched then
    nak_sched := true;
    push_up(true, (nrs + SEQ_SPACE - 1) % SEQ_SPACE);
  end;
end;

rule "first beat"
  down_len > 0 & !(pend_valid & next_valid)
==>
var entry : rx_t;
begin
  entry.tlp    := down[0];
  entry.class  := classify(down[0].seq);
  entry.squash := false;
  pop_down();
  if pend_valid then
    next_entry := entry;
    next_valid := true;
  else
    pend       := entry;
    pend_valid := true;
  end;
end;

rule "verdict"
  pend_valid
==>
var passed : boolean;
begin
  passed := false;
  if pend.tlp.status = NULLIFIED then
    -- discarded silently
  elsif pend.tlp.status = BAD then
    send_nak();
  elsif pend.squash then
    -- squashed behind a failed verdict, already answered
  elsif pend.class = ACCEPT then
    assert pend.tlp.id = delivered "out of order or duplicated delivery";
    delivered := delivered + 1;
    nrs       := (nrs + 1) % SEQ_SPACE;
    nak_sched := false;
    ack_due   := true;
    passed    := true;
  elsif pend.class = DUPLICATE then
    ack_due := true;
  else
    send_nak();
  end;

  if next_valid then
    pend := next_entry;
    if pend.class = ACCEPT & !passed then
      pend.squash := true;
    end;
    next_valid := false;
    undefine next_entry;
  else
    pend_valid := false;
    undefine pend;
  end;
end;

rule "send Ack"
  ack_due
==>
begin
  push_up(false, (nrs + SEQ_SPACE - 1) % SEQ_SPACE);
  ack_due := false;
end;

-- ----------------------------------------------------------------------------
-- Channel faults
-- ----------------------------------------------------------------------------
ruleset i : 0..CHAN_DEPTH-1 do
  rule "corrupt a TLP"
    i < down_len & faults_left > 0 & down[i].status = GOOD
  ==>
  begin
    down[i].status := BAD;
    faults_left := faults_left - 1;
  end;

  rule "nullify a TLP"
    i < down_len & faults_left > 0 & down[i].status = GOOD
  ==>
  begin
    down[i].status := NULLIFIED;
    faults_left := faults_left - 1;
  end;

  rule "lose a DLLP"
    i < up_len & faults_left > 0
  ==>
  begin
    for j : 0..CHAN_DEPTH-2 do
      if j >= i then
        up[j] := up[j + 1];
      end;
    end;
    undefine up[CHAN_DEPTH - 1];
    up_len := up_len - 1;
    faults_left := faults_left - 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start and properties
-- ----------------------------------------------------------------------------
procedure reset_all();
begin
  next_id := 0;
  nts := 0;
  ackd := SEQ_SPACE - 1;
  out_count := 0;
  out_first := 0;
  replaying := false;
  undefine replay_next;
  replay_num := 0;
  retrained := false;
  nrs := 0;
  nak_sched := false;
  ack_due := false;
  delivered := 0;
  pend_valid := false;
  undefine pend;
  next_valid := false;
  undefine next_entry;
  undefine down;
  down_len := 0;
  undefine up;
  up_len := 0;
  faults_left := FAULTS;
end;

startstate
begin
  reset_all();
end;

invariant "delivery never runs ahead of sending"
  delivered <= next_id;

invariant "replay buffer holds what is unacknowledged"
  out_count = (next_id - out_first) & out_count <= MAX_OUT;

invariant "acknowledged TLPs were delivered"
  out_first <= delivered;

-- A finished run starts again, so a state from which no rule moves is a
-- real deadlock
rule "finished"
  delivered = NUM_TLPS & out_count = 0 & down_len = 0 & up_len = 0 & !pend_valid & !ack_due
==>
begin
  reset_all();
end;
