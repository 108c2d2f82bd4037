-- ============================================================================
-- issue.m : egress issue pipeline, one cycle per rule firing
-- ============================================================================

-- One source, one egress port and one VC, with a posted and a non-posted
-- queue. Every firing is one clock cycle: the enqueue, the scheduler's pick,
-- the read engine's outcome for its oldest TLP, the partner's credit release,
-- the link store grant and a change of the flush state are chosen together,
-- and all registers update at once from the values at the start of the cycle.
-- Entries are named by their position in their queue since the start of the
-- run, so a register holding position k holds the entry enqueued k-th. The
-- ordering counts are 12 bits wide and start each run at one of four values
-- at or just below the wrap, so every posted TLP may be the one that wraps.

const
  NUM_P      : 3;     -- posted TLPs enqueued in one run
  NUM_NP     : 1;     -- non-posted TLPs enqueued in one run
  IN_FLIGHT  : 2;     -- issued TLPs between issue and retirement
  CNT_MOD    : 4;     -- header credit counters modulo this
  PARTNER    : 2;     -- header credits the partner has per class
  NULLIFIES  : 1;     -- underruns in one run
  WRAP       : 4096;  -- ordering counts modulo this
  FLUSHES    : 1;     -- flush periods in one run

type
  class_t   : 0..1;   -- 0 posted, 1 non-posted
  choice_t  : 0..2;   -- 0 none, 1 posted, 2 non-posted
  count_t   : 0..NUM_P;
  cnt_t     : 0..CNT_MOD-1;
  ocnt_t    : 0..WRAP-1;
  -- DONE_UNDERRUN sends the oldest TLP and underruns the next in one cycle
  outcome_t : enum { WAIT, DONE, UNDERRUN, DONE_UNDERRUN };
  slot_t    : enum { EMPTY, FETCH, FULL };

  stage_t : record
    valid : boolean;
    class : class_t;
    flush : boolean;
  end;

  flight_t : record
    class : class_t;
    index : count_t;
    tag   : ocnt_t;     -- barrier as issued
    flush : boolean;
  end;

  rewind_t : record
    valid : boolean;
    class : class_t;
    index : count_t;
    tag   : ocnt_t;
  end;

  fetch_t : record
    valid : boolean;
    class : class_t;
    index : count_t;  -- position wanted, read from the link of the one before
  end;

var
  -- queues
  enq        : array [class_t] of count_t;   -- tail
  retired    : array [class_t] of count_t;   -- commit head
  issue_at   : array [class_t] of count_t;   -- position of the candidate
  cand       : array [class_t] of slot_t;    -- candidate register
  succ       : array [class_t] of slot_t;    -- successor register
  cand_idx   : array [class_t] of count_t;   -- entry held, while full
  succ_idx   : array [class_t] of count_t;
  cand_tag   : array [class_t] of ocnt_t;    -- barrier held with the entry
  succ_tag   : array [class_t] of ocnt_t;
  barrier    : array [0..NUM_NP-1] of count_t;  -- exact, for the ordering check
  link_tag   : array [0..NUM_NP-1] of ocnt_t;   -- 12-bit barrier in the link store
  enq_seen   : count_t;                      -- posted enqueue count, a cycle old
  base       : ocnt_t;                       -- ordering counts at the start of a run

  -- link store port
  fetch      : fetch_t;
  rsp        : fetch_t;

  -- scheduler: registered eligibility, pick, select and check stages
  elig       : array [class_t] of boolean;
  elig_flush : boolean;
  pick_s     : stage_t;
  chk_s      : stage_t;
  iss_s      : stage_t;
  chk_index  : count_t;                      -- position read at the select
  iss_index  : count_t;

  -- read engine
  flight     : array [0..IN_FLIGHT-1] of flight_t;
  flight_len : 0..IN_FLIGHT;
  walking    : boolean;                      -- rewind walk over the records
  rewind     : rewind_t;                     -- reaches the queue next cycle
  frozen     : boolean;

  -- credit gate and partner
  limit      : array [class_t] of cnt_t;
  consumed   : array [class_t] of cnt_t;
  held       : array [class_t] of 0..PARTNER;
  left       : array [class_t] of count_t;   -- sent or removed

  -- flush state, registered at its source
  flushed    : boolean;
  drained    : boolean;

  nullifies_left : 0..NULLIFIES;
  flushes_left   : 0..FLUSHES;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function total(c : class_t) : count_t;
begin
  if c = 0 then return NUM_P; else return NUM_NP; end;
end;

function in_stage(s : stage_t; c : class_t) : boolean;
begin
  return s.valid & s.class = c;
end;

function staged() : 0..3;
var n : 0..3;
begin
  n := 0;
  if pick_s.valid then n := n + 1; end;
  if chk_s.valid then n := n + 1; end;
  if iss_s.valid then n := n + 1; end;
  return n;
end;

function credit_ok(c : class_t) : boolean;
var fwd : 0..1;
begin
  -- the TLP in the issue stage consumes in this cycle, so it is forwarded:
  -- (CL - (CC + 1 + fwd)) mod 2^n <= 2^(n-1)
  if in_stage(iss_s, c) & !iss_s.flush then fwd := 1; else fwd := 0; end;
  return (limit[c] + 2 * CNT_MOD - consumed[c] - 1 - fwd) % CNT_MOD <= CNT_MOD / 2;
end;

function credit_seen(c : class_t) : boolean;
begin
  return (limit[c] + CNT_MOD - consumed[c] - 1) % CNT_MOD <= CNT_MOD / 2;
end;

-- Barrier judged against the range up to the posted enqueue count
function barrier_unmet(b : count_t; r : count_t; e : count_t) : boolean;
begin
  return r < b & b <= e;
end;

-- The same judgement on 12-bit counts, as the RTL makes it
function ocnt(n : count_t) : ocnt_t;
begin
  return (base + n) % WRAP;
end;

function tag_unmet(b : ocnt_t; r : count_t; e : count_t) : boolean;
var ahead : ocnt_t; outstanding : ocnt_t;
begin
  ahead := (b + WRAP - ocnt(r)) % WRAP;
  outstanding := (ocnt(e) + WRAP - ocnt(r)) % WRAP;
  return ahead != 0 & ahead <= outstanding;
end;

function eligible(c : class_t) : boolean;
begin
  if cand[c] != FULL | in_stage(pick_s, c) | in_stage(chk_s, c) | in_stage(iss_s, c) then
    return false;
  end;
  if flushed then
    return true;
  end;
  if c = 1 then
    assert barrier[issue_at[1]] <= enq_seen "enqueue count older than the entry";
    assert tag_unmet(cand_tag[1], retired[0], enq_seen)
           = barrier_unmet(barrier[issue_at[1]], retired[0], enq_seen)
      "12-bit barrier judged other than the exact one";
    if tag_unmet(cand_tag[1], retired[0], enq_seen) then
      return false;
    end;
  end;
  return credit_seen(c);
end;

function underruns(outcome : outcome_t) : boolean;
begin
  return outcome = UNDERRUN | outcome = DONE_UNDERRUN;
end;

function requests(c : class_t; outcome : outcome_t) : boolean;
begin
  return elig[c] & !frozen & !underruns(outcome) & flight_len + staged() < IN_FLIGHT
         & elig_flush = flushed & !in_stage(pick_s, c);
end;

function idle_port() : boolean;
begin
  return enq[0] = left[0] & enq[1] = left[1] & flight_len = 0 & staged() = 0;
end;

procedure clear_stage(var s : stage_t);
begin
  s.valid := false;
  undefine s.class;
  undefine s.flush;
end;

procedure clear_fetch(var f : fetch_t);
begin
  f.valid := false;
  undefine f.class;
  undefine f.index;
end;

procedure clear_rewind(var r : rewind_t);
begin
  r.valid := false;
  undefine r.class;
  undefine r.index;
  undefine r.tag;
end;

procedure empty_stages();
begin
  clear_stage(pick_s);
  clear_stage(chk_s);
  clear_stage(iss_s);
  undefine chk_index;
  undefine iss_index;
end;

procedure reset_all();
begin
  for c : class_t do
    enq[c] := 0;
    retired[c] := 0;
    issue_at[c] := 0;
    cand[c] := EMPTY;
    succ[c] := EMPTY;
    elig[c] := false;
    limit[c] := PARTNER;
    consumed[c] := 0;
    held[c] := 0;
    left[c] := 0;
  end;
  undefine barrier;
  undefine link_tag;
  undefine cand_idx;
  undefine succ_idx;
  undefine cand_tag;
  undefine succ_tag;
  enq_seen := 0;
  clear_fetch(fetch);
  clear_fetch(rsp);
  elig_flush := false;
  empty_stages();
  undefine flight;
  flight_len := 0;
  walking := false;
  clear_rewind(rewind);
  frozen := false;
  flushed := false;
  drained := false;
  nullifies_left := NULLIFIES;
  flushes_left := FLUSHES;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------
ruleset new_entry : choice_t; pick : choice_t; outcome : outcome_t;
        release : choice_t; grant : boolean; flush_change : boolean do
rule "cycle"
  -- inputs that can happen
  (new_entry = 0 | enq[new_entry - 1] < total(new_entry - 1)) &
  (release = 0 | (held[release - 1] > 0 & !flushed)) &
  (outcome = WAIT | (flight_len > 0 & !walking)) &
  (outcome != UNDERRUN | (nullifies_left > 0 & !flushed & !flight[0].flush)) &
  (outcome != DONE_UNDERRUN |
     (flight_len > 1 & nullifies_left > 0 & !flushed & !flight[1].flush)) &
  (grant -> fetch.valid) &
  (flush_change -> (flushed -> drained) & (!flushed -> flushes_left > 0)) &
  -- the scheduler picks whenever a request is present
  (pick = 0 -> !requests(0, outcome) & !requests(1, outcome)) &
  (pick != 0 -> requests(pick - 1, outcome))
==>
var
  c         : class_t;
  head      : flight_t;
  step      : flight_t;
  freeze    : boolean;
  removing  : boolean;
  issuing   : boolean;
  at        : array [class_t] of count_t;
  cand_n    : array [class_t] of slot_t;
  succ_n    : array [class_t] of slot_t;
  cidx_n    : array [class_t] of count_t;
  sidx_n    : array [class_t] of count_t;
  ctag_n    : array [class_t] of ocnt_t;
  stag_n    : array [class_t] of ocnt_t;
  chk_n     : stage_t;
  iss_n     : stage_t;
  fetch_n   : fetch_t;
  rsp_n     : fetch_t;
  rewind_n  : rewind_t;
  fetch_free : boolean;
  want      : count_t;
  tag       : ocnt_t;
  flush_n   : boolean;
  elig_n    : array [class_t] of boolean;
  refresh   : boolean;
begin
  freeze := frozen | underruns(outcome);
  for q : class_t do
    elig_n[q] := eligible(q);
  end;

  -- A met non-posted candidate that stays takes the retired count as its barrier
  refresh := false;
  if cand[1] = FULL & !(iss_s.valid & iss_s.class = 1) & !(rewind.valid & rewind.class = 1) then
    refresh := !tag_unmet(cand_tag[1], retired[0], enq_seen);
  end;

  -- Check stage, against the counters before this cycle's consume
  clear_stage(iss_n);
  if chk_s.valid & !freeze & chk_s.flush = flushed then
    if chk_s.flush | credit_ok(chk_s.class) then
      iss_n := chk_s;
    end;
  end;

  issuing := iss_s.valid;
  for q : class_t do
    at[q] := issue_at[q];
    cand_n[q] := cand[q];
    succ_n[q] := succ[q];
    if cand[q] = FULL then
      cidx_n[q] := cand_idx[q];
      ctag_n[q] := cand_tag[q];
    else
      undefine cidx_n[q];
      undefine ctag_n[q];
    end;
    if succ[q] = FULL then
      sidx_n[q] := succ_idx[q];
      stag_n[q] := succ_tag[q];
    else
      undefine sidx_n[q];
      undefine stag_n[q];
    end;
  end;

  -- Rewind of one record, newest first, so the entry is the one just before
  -- the candidate, and the candidate moves down to the successor
  if rewind.valid then
    assert !issuing "issue in the cycle of a rewind";
    c := rewind.class;
    assert rewind.index + 1 = issue_at[c] & rewind.index >= retired[c]
      "rewind of an entry other than the newest issued";
    at[c] := rewind.index;
    succ_n[c] := cand[c];
    if cand[c] = FULL then
      sidx_n[c] := cand_idx[c];
      stag_n[c] := cand_tag[c];
    else
      undefine sidx_n[c];
      undefine stag_n[c];
    end;
    cand_n[c] := FULL;
    cidx_n[c] := rewind.index;
    ctag_n[c] := rewind.tag;
  end;

  -- Issue stage: final, reads only registers
  fetch_free := !fetch.valid | grant;
  fetch_n := fetch;
  if grant then fetch_n.valid := false; end;
  if issuing then
    c := iss_s.class;
    assert cand[c] = FULL & iss_index = issue_at[c] & cand_idx[c] = issue_at[c]
      "issue of an entry other than the one selected";
    assert flight_len < IN_FLIGHT "issue beyond the records";
    flight[flight_len].class := c;
    flight[flight_len].index := issue_at[c];
    flight[flight_len].tag := cand_tag[c];
    flight[flight_len].flush := iss_s.flush;
    flight_len := flight_len + 1;
    if !iss_s.flush then
      consumed[c] := (consumed[c] + 1) % CNT_MOD;
    end;
    at[c] := issue_at[c] + 1;
    -- successor moves up, a fetch in progress now fills the candidate
    cand_n[c] := succ[c];
    if succ[c] = FULL then
      cidx_n[c] := succ_idx[c];
      ctag_n[c] := succ_tag[c];
    else
      undefine cidx_n[c];
      undefine ctag_n[c];
    end;
    undefine sidx_n[c];
    undefine stag_n[c];
    if succ[c] = FULL & enq[c] > issue_at[c] + 2 then
      succ_n[c] := FETCH;
      if fetch_free then
        fetch_n.valid := true;
        fetch_n.class := c;
        fetch_n.index := issue_at[c] + 2;
      end;
    else
      succ_n[c] := EMPTY;
    end;
  end;

  -- Link store answer of the last cycle, taken by the slot that waits for it
  if rsp.valid then
    c := rsp.class;
    if c = 1 then tag := link_tag[rsp.index]; else tag := 0; end;
    if cand_n[c] = FETCH & at[c] = rsp.index then
      cand_n[c] := FULL;
      cidx_n[c] := rsp.index;
      ctag_n[c] := tag;
    elsif succ_n[c] = FETCH & at[c] + 1 = rsp.index then
      succ_n[c] := FULL;
      sidx_n[c] := rsp.index;
      stag_n[c] := tag;
    end;
  end;
  for q : class_t do
    if cand_n[q] = FULL & succ_n[q] = EMPTY & enq[q] > at[q] + 1 then
      succ_n[q] := FETCH;
    end;
  end;

  -- Link store read granted this cycle
  clear_fetch(rsp_n);
  if grant then
    assert fetch.index < enq[fetch.class] "fetch of a link not yet written";
    rsp_n := fetch;
  end;

  -- Enqueue: candidate or successor slot when its position is empty
  if new_entry != 0 then
    c := new_entry - 1;
    if c = 1 then
      barrier[enq[1]] := enq[0];
      link_tag[enq[1]] := ocnt(enq[0]);
      tag := ocnt(enq[0]);
    else
      tag := 0;
    end;
    if enq[c] = at[c] then
      assert cand_n[c] = EMPTY "enqueue onto a filled candidate";
      cand_n[c] := FULL;
      cidx_n[c] := enq[c];
      ctag_n[c] := tag;
    elsif enq[c] = at[c] + 1 then
      assert succ_n[c] = EMPTY "enqueue onto a filled successor";
      succ_n[c] := FULL;
      sidx_n[c] := enq[c];
      stag_n[c] := tag;
    end;
    enq[c] := enq[c] + 1;
  end;

  -- Retry of a slot that still waits, when no answer of its queue is due
  if !fetch_n.valid then
    for q : class_t do
      if !fetch_n.valid & (cand_n[q] = FETCH | succ_n[q] = FETCH) then
        if cand_n[q] = FETCH then want := at[q]; else want := at[q] + 1; end;
        if !(rsp_n.valid & rsp_n.class = q) then
          fetch_n.valid := true;
          fetch_n.class := q;
          fetch_n.index := want;
        end;
      end;
    end;
  end;
  if !fetch_n.valid then
    undefine fetch_n.class;
    undefine fetch_n.index;
  end;

  -- Read engine: oldest issued TLP
  if outcome = DONE | outcome = DONE_UNDERRUN then
    head := flight[0];
    removing := head.flush | flushed;
    if !removing then
      assert held[head.class] < PARTNER "sent beyond the Credit Limit";
      if head.class = 1 then
        assert barrier[head.index] <= left[0] "non-posted passed a posted request";
      end;
      held[head.class] := held[head.class] + 1;
    end;
    assert head.index = left[head.class] "lost, duplicated or reordered";
    left[head.class]    := left[head.class] + 1;
    retired[head.class] := retired[head.class] + 1;
    for i : 0..IN_FLIGHT-2 do
      flight[i] := flight[i + 1];
    end;
    undefine flight[IN_FLIGHT - 1];
    flight_len := flight_len - 1;
  end;

  -- Rewind walk, one record a cycle from the newest, each record's credits
  -- returned as it is dropped. It starts in the cycle after the underrun.
  clear_rewind(rewind_n);
  if underruns(outcome) then
    walking := true;
    nullifies_left := nullifies_left - 1;
  elsif walking then
    step := flight[flight_len - 1];
    if !step.flush then
      consumed[step.class] := (consumed[step.class] + CNT_MOD - 1) % CNT_MOD;
    end;
    rewind_n.valid := true;
    rewind_n.class := step.class;
    rewind_n.index := step.index;
    rewind_n.tag := step.tag;
    undefine flight[flight_len - 1];
    flight_len := flight_len - 1;
    walking := flight_len > 0;
  end;

  -- Select stage
  clear_stage(chk_n);
  if pick_s.valid & !freeze & pick_s.flush = flushed then
    assert cand[pick_s.class] = FULL "picked queue has no candidate";
    chk_n := pick_s;
  end;

  -- Partner frees a buffer and returns the credit by UpdateFC
  if release != 0 then
    held[release - 1]  := held[release - 1] - 1;
    limit[release - 1] := (limit[release - 1] + 1) % CNT_MOD;
  end;

  -- Flush state. A new link starts with fresh credits.
  flush_n := flushed;
  if flush_change then
    flush_n := !flushed;
    if flushed then
      for q : class_t do
        limit[q] := PARTNER;
        consumed[q] := 0;
        held[q] := 0;
      end;
      drained := false;
    else
      flushes_left := flushes_left - 1;
    end;
  end;

  if refresh then
    ctag_n[1] := ocnt(retired[0]);
  end;

  -- Registers
  for q : class_t do
    elig[q] := elig_n[q];
  end;
  elig_flush := flushed;
  enq_seen := enq[0];
  if underruns(outcome) then
    empty_stages();
  else
    iss_s := iss_n;
    if iss_n.valid then iss_index := chk_index; else undefine iss_index; end;
    chk_s := chk_n;
    if chk_n.valid then chk_index := issue_at[chk_n.class]; else undefine chk_index; end;
    if pick != 0 then
      pick_s.valid := true;
      pick_s.class := pick - 1;
      pick_s.flush := flushed;
    else
      clear_stage(pick_s);
    end;
  end;
  -- The freeze lasts through the cycle in which the last rewind arrives
  frozen := underruns(outcome) | walking | rewind_n.valid;
  rewind := rewind_n;
  for q : class_t do
    issue_at[q] := at[q];
    cand[q] := cand_n[q];
    succ[q] := succ_n[q];
    if cand_n[q] = FULL then
      cand_idx[q] := cidx_n[q];
      cand_tag[q] := ctag_n[q];
    else
      undefine cand_idx[q];
      undefine cand_tag[q];
    end;
    if succ_n[q] = FULL then
      succ_idx[q] := sidx_n[q];
      succ_tag[q] := stag_n[q];
    else
      undefine succ_idx[q];
      undefine succ_tag[q];
    end;
  end;
  fetch := fetch_n;
  rsp := rsp_n;
  if flush_n & !flush_change & idle_port() then
    drained := true;
  end;
  flushed := flush_n;
end;
end;

-- A finished run starts again, so a state from which no cycle moves is a
-- real deadlock
rule "finished"
  left[0] = NUM_P & left[1] = NUM_NP & held[0] = 0 & held[1] = 0 & !flushed
==>
begin
  reset_all();
end;

ruleset start : 0..3 do
startstate
begin
  base := (WRAP - 3 + start) % WRAP;
  reset_all();
end;
end;

invariant "issue pointer between head and tail"
  forall q : class_t do retired[q] <= issue_at[q] & issue_at[q] <= enq[q] end;

invariant "candidate slot matches the queue"
  forall q : class_t do (cand[q] = EMPTY) = (issue_at[q] = enq[q]) end;

invariant "candidate and successor hold the entries at and after the issue pointer"
  forall q : class_t do
    (cand[q] = FULL -> cand_idx[q] = issue_at[q]) &
    (succ[q] = FULL -> succ_idx[q] = issue_at[q] + 1)
  end;

invariant "successor slot matches the queue"
  forall q : class_t do
    (issue_at[q] + 1 >= enq[q] -> succ[q] = EMPTY) &
    (succ[q] = EMPTY & issue_at[q] + 1 < enq[q] -> cand[q] = FETCH) &
    (succ[q] = FETCH -> cand[q] != FETCH)
  end;

invariant "credits consumed match TLPs not yet returned"
  flushed | flushes_left < FLUSHES |
  forall q : class_t do
    (limit[q] + CNT_MOD - consumed[q]) % CNT_MOD + held[q] +
      (flight_len > 0 & flight[0].class = q & !flight[0].flush ? 1 : 0) +
      (flight_len > 1 & flight[1].class = q & !flight[1].flush ? 1 : 0) = PARTNER
  end;
