-- ============================================================================
-- issue.m : egress issue pipeline, one cycle per rule firing
-- ============================================================================

-- One source, one destination and one VC, with a posted and a non-posted
-- queue. Every firing is one clock cycle: the enqueue, the scheduler's pick,
-- the read engine's outcome for its oldest TLP and the partner's credit
-- release are chosen together and all registers update at once. A pick
-- reads its candidate in the next cycle, is checked against the credit
-- counters in the cycle after, and is issued and consumed in the third.

const
  NUM_P      : 3;     -- posted TLPs enqueued in one run
  NUM_NP     : 2;     -- non-posted TLPs enqueued in one run
  SLOTS      : 4;     -- entries per queue
  IN_FLIGHT  : 2;     -- issued TLPs between issue and retirement
  CNT_MOD    : 4;     -- header credit counters modulo this
  PARTNER    : 2;     -- header credits the partner has per class
  NULLIFIES  : 2;     -- underruns in one run

type
  class_t  : 0..1;    -- 0 posted, 1 non-posted
  choice_t : 0..2;    -- 0 none, 1 posted, 2 non-posted
  count_t  : 0..NUM_P;
  cnt_t    : 0..CNT_MOD-1;
  outcome_t : enum { WAIT, SENT, UNDERRUN };

  flight_t : record
    class : class_t;
    index : count_t;
  end;

var
  -- queues, by count of entries since the start of the run
  enq         : array [class_t] of count_t;   -- tail
  retired     : array [class_t] of count_t;   -- commit head
  issue_at    : array [class_t] of count_t;   -- issue pointer
  issue_valid : array [class_t] of boolean;   -- successor register holds an entry
  link_seen   : array [class_t] of count_t;   -- link store as read, one cycle late
  barrier     : array [0..NUM_NP-1] of count_t;

  -- read engine
  flight      : array [0..IN_FLIGHT-1] of flight_t;
  flight_len  : 0..IN_FLIGHT;

  -- pick, check and issue stages
  pick_s      : choice_t;
  chk_s       : choice_t;
  iss_s       : choice_t;

  -- credit gate and partner
  limit       : array [class_t] of cnt_t;
  consumed    : array [class_t] of cnt_t;
  held        : array [class_t] of 0..PARTNER;
  delivered   : array [class_t] of count_t;

  nullifies_left : 0..NULLIFIES;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function total(c : class_t) : count_t;
begin
  if c = 0 then return NUM_P; else return NUM_NP; end;
end;

function in_pipe(c : class_t) : boolean;
begin
  return pick_s = c + 1 | chk_s = c + 1 | iss_s = c + 1;
end;

function staged() : 0..3;
var n : 0..3;
begin
  n := 0;
  if pick_s != 0 then n := n + 1; end;
  if chk_s != 0 then n := n + 1; end;
  if iss_s != 0 then n := n + 1; end;
  return n;
end;

function credit_ok(c : class_t) : boolean;
var fwd : 0..1;
begin
  -- the TLP in the issue stage consumes in this cycle, so it is forwarded:
  -- (CL - (CC + 1 + fwd)) mod 2^n <= 2^(n-1)
  if iss_s = c + 1 then fwd := 1; else fwd := 0; end;
  return (limit[c] + 2 * CNT_MOD - consumed[c] - 1 - fwd) % CNT_MOD <= CNT_MOD / 2;
end;

function eligible(c : class_t) : boolean;
begin
  if !issue_valid[c] | in_pipe(c) | flight_len + staged() >= IN_FLIGHT then
    return false;
  end;
  if c = 1 then
    return barrier[issue_at[1]] <= retired[0];
  end;
  return true;
end;

procedure reset_all();
begin
  for c : class_t do
    enq[c] := 0;
    retired[c] := 0;
    issue_at[c] := 0;
    issue_valid[c] := false;
    link_seen[c] := 0;
    limit[c] := PARTNER;
    consumed[c] := 0;
    held[c] := 0;
    delivered[c] := 0;
  end;
  undefine barrier;
  undefine flight;
  flight_len := 0;
  pick_s := 0;
  chk_s := 0;
  iss_s := 0;
  nullifies_left := NULLIFIES;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------
ruleset new_entry : choice_t; pick : choice_t; outcome : outcome_t; release : choice_t do
rule "cycle"
  -- inputs that can happen
  (new_entry = 0 | enq[new_entry - 1] < total(new_entry - 1)) &
  (new_entry = 0 | enq[new_entry - 1] - retired[new_entry - 1] < SLOTS) &
  (release = 0 | held[release - 1] > 0) &
  (outcome = WAIT | flight_len > 0) &
  (outcome != UNDERRUN | nullifies_left > 0) &
  -- the scheduler picks whenever a candidate is eligible
  (pick = 0 -> !eligible(0) & !eligible(1)) &
  (pick != 0 -> eligible(pick - 1))
==>
var
  c        : class_t;
  head     : flight_t;
  rewind   : boolean;
  lands    : boolean;
  next_valid : array [class_t] of boolean;
  next_at    : array [class_t] of count_t;
  next_iss   : choice_t;
begin
  rewind := false;
  for k : class_t do
    next_valid[k] := issue_valid[k];
    next_at[k]    := issue_at[k];
  end;

  -- Read engine: oldest issued TLP
  if outcome = SENT then
    head := flight[0];
    assert held[head.class] < PARTNER "sent beyond the Credit Limit";
    assert head.index = delivered[head.class] "lost, duplicated or reordered";
    if head.class = 1 then
      assert barrier[head.index] <= delivered[0] "non-posted passed a posted request";
    end;
    held[head.class]      := held[head.class] + 1;
    delivered[head.class] := delivered[head.class] + 1;
    retired[head.class]   := retired[head.class] + 1;
    for i : 0..IN_FLIGHT-2 do
      flight[i] := flight[i + 1];
    end;
    undefine flight[IN_FLIGHT - 1];
    flight_len := flight_len - 1;
  elsif outcome = UNDERRUN then
    -- nullify, drop the later issued TLPs, return all their credits, rewind
    for i : 0..IN_FLIGHT-1 do
      if i < flight_len then
        consumed[flight[i].class] := (consumed[flight[i].class] + CNT_MOD - 1) % CNT_MOD;
      end;
    end;
    undefine flight;
    flight_len := 0;
    nullifies_left := nullifies_left - 1;
    rewind := true;
  end;

  -- Credit check of the candidate picked two cycles ago, before this
  -- cycle's consume reaches the counters
  next_iss := 0;
  if chk_s != 0 & !rewind then
    if credit_ok(chk_s - 1) then
      next_iss := chk_s;
    end;
  end;

  -- Issue stage: push, consume and queue update. An underrun in this cycle
  -- drops it together with the earlier stages.
  if iss_s != 0 & !rewind then
    c := iss_s - 1;
    flight[flight_len].class := c;
    flight[flight_len].index := issue_at[c];
    flight_len := flight_len + 1;
    consumed[c] := (consumed[c] + 1) % CNT_MOD;
    next_at[c] := issue_at[c] + 1;
    -- successor from the link store read, or from an enqueue behind it now
    lands := new_entry = iss_s & enq[c] = issue_at[c] + 1;
    next_valid[c] := link_seen[c] > issue_at[c] + 1 | lands;
  end;

  -- Successor register waiting for an enqueue on the last issued entry
  for k : class_t do
    if !rewind & !(iss_s != 0 & iss_s - 1 = k) & !issue_valid[k] then
      if new_entry = k + 1 & enq[k] = issue_at[k] then
        next_valid[k] := true;
      end;
    end;
  end;

  -- Rewind every queue to its commit head
  if rewind then
    for k : class_t do
      next_at[k] := retired[k];
      next_valid[k] := enq[k] > retired[k] | (new_entry = k + 1);
    end;
  end;

  -- Enqueue
  if new_entry != 0 then
    c := new_entry - 1;
    if c = 1 then
      barrier[enq[1]] := enq[0];
    end;
    enq[c] := enq[c] + 1;
  end;

  -- Partner frees a buffer and returns the credit by UpdateFC
  if release != 0 then
    held[release - 1]  := held[release - 1] - 1;
    limit[release - 1] := (limit[release - 1] + 1) % CNT_MOD;
  end;

  -- Stages move on; an underrun empties them
  if rewind then
    pick_s := 0;
    chk_s := 0;
    iss_s := 0;
  else
    iss_s := next_iss;
    chk_s := pick_s;
    pick_s := pick;
  end;

  for k : class_t do
    link_seen[k] := enq[k];
    issue_at[k] := next_at[k];
    issue_valid[k] := next_valid[k] & next_at[k] < total(k);
  end;
end;
end;

-- A finished run starts again, so a state from which no cycle moves is a
-- real deadlock
rule "finished"
  delivered[0] = NUM_P & delivered[1] = NUM_NP & held[0] = 0 & held[1] = 0
==>
begin
  reset_all();
end;

startstate
begin
  reset_all();
end;

invariant "issue pointer between head and tail"
  forall k : class_t do retired[k] <= issue_at[k] & issue_at[k] <= enq[k] end;

invariant "an entry is issued only once it is enqueued"
  forall k : class_t do issue_valid[k] -> issue_at[k] < enq[k] end;

invariant "credits consumed match TLPs not yet returned"
  forall k : class_t do
    (limit[k] + CNT_MOD - consumed[k]) % CNT_MOD + held[k] +
      (flight_len > 0 & flight[0].class = k ? 1 : 0) +
      (flight_len > 1 & flight[1].class = k ? 1 : 0) = PARTNER
  end;
