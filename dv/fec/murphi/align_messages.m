-- ============================================================================
-- align_messages.m
-- Lane lock and alignment controller messages
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  LANES     : 2;
  COUNTS    : 4;   -- marker count modulus, also the rounds kept
  CONFIRM   : 1;
  LOSS      : 2;
  QUEUE     : 2;   -- messages in flight from one lock

type
  lane_t     : 0..LANES-1;
  count_t    : 0..COUNTS-1;
  round_t    : 0..COUNTS-1;
  queue_t    : 0..QUEUE;
  lag_t      : 0..1;
  lead_t     : -1..1;
  epoch_t    : 0..1;

  lock_e     : enum { SEARCH, CONFIRMING, LOCKED };
  control_e  : enum { WAITING, ATTEMPT, ALIGNED };
  quality_e  : enum { GOOD, BAD, SLIP };

  status_t : record
    state  : lock_e;
    number : lane_t;
    answer : boolean;   -- the first status after a search command
    round  : round_t;
  end;

  tag_t : record
    count : count_t;
    round : round_t;
    epoch : epoch_t;
  end;

  lock_t : record
    state     : lock_e;
    number    : lane_t;
    expected  : count_t;
    good      : 0..CONFIRM;
    bad       : 0..LOSS;
    commanded : boolean;   -- search command on its way
    epoch     : epoch_t;   -- searches taken, for the stale tag check
  end;

  view_t : record
    state    : lock_e;
    number   : lane_t;
    released : boolean;
  end;

var
  -- Line
  lane_map  : array [lane_t] of lane_t;
  lag       : lag_t;                     -- lane 1 behind by whole periods
  next      : round_t;                   -- round of the next marker of lane 0
  lead      : lead_t;                    -- markers of lane 0 less lane 1

  -- Locks and their messages
  lock      : array [lane_t] of lock_t;
  status_q  : array [lane_t] of array [0..QUEUE-1] of status_t;
  status_n  : array [lane_t] of queue_t;
  tag_q     : array [lane_t] of array [0..QUEUE-1] of tag_t;
  tag_n     : array [lane_t] of queue_t;

  -- Controller
  control   : control_e;
  view      : array [lane_t] of view_t;
  first     : count_t;
  opened    : round_t;                   -- round of the first tag
  seen      : array [lane_t] of boolean;
  taken     : array [lane_t] of tag_t;

-- ----------------------------------------------------------------------------
-- Functions and procedures
-- ----------------------------------------------------------------------------
function map_valid() : boolean;
begin
  return lane_map[0] != lane_map[1];
end;

function round_of(p : lane_t) : round_t;
begin
  if p = 0 then
    return next;
  else
    return (next - lead + COUNTS) % COUNTS;
  end;
end;

function ready() : boolean;
begin
  for p : lane_t do
    if view[p].state != LOCKED | !view[p].released then
      return false;
    end;
  end;
  return view[0].number != view[1].number;
end;

-- Messages of a lock reach the controller within a few clocks, markers of
-- one round come within the skew, and rounds are a marker period apart. So a
-- marker of a new round waits until every message of the last one is taken.
function quiet(at : round_t) : boolean;
begin
  for q : lane_t do
    for i := 0 to QUEUE-1 do
      if i < status_n[q] then
        if !status_q[q][i].answer & status_q[q][i].round != at then
          return false;
        end;
      end;
      if i < tag_n[q] then
        if tag_q[q][i].round != at then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

procedure send_status(p : lane_t; answer : boolean; at : round_t);
begin
  assert status_n[p] < QUEUE "status queue overrun";
  status_q[p][status_n[p]].state := lock[p].state;
  if lock[p].state = SEARCH then
    undefine status_q[p][status_n[p]].number;
  else
    status_q[p][status_n[p]].number := lock[p].number;
  end;
  status_q[p][status_n[p]].answer := answer;
  if answer then
    undefine status_q[p][status_n[p]].round;
  else
    status_q[p][status_n[p]].round := at;
  end;
  status_n[p] := status_n[p] + 1;
end;

procedure send_tag(p : lane_t; count : count_t; at : round_t);
begin
  assert tag_n[p] < QUEUE "tag queue overrun";
  tag_q[p][tag_n[p]].count := count;
  tag_q[p][tag_n[p]].round := at;
  tag_q[p][tag_n[p]].epoch := lock[p].epoch;
  tag_n[p] := tag_n[p] + 1;
end;

procedure pop_status(p : lane_t);
begin
  for i := 0 to QUEUE-2 do
    status_q[p][i] := status_q[p][i+1];
  end;
  undefine status_q[p][QUEUE-1];
  status_n[p] := status_n[p] - 1;
end;

procedure pop_tag(p : lane_t);
begin
  for i := 0 to QUEUE-2 do
    tag_q[p][i] := tag_q[p][i+1];
  end;
  undefine tag_q[p][QUEUE-1];
  tag_n[p] := tag_n[p] - 1;
end;

procedure lock_to_search(p : lane_t);
begin
  lock[p].state := SEARCH;
  undefine lock[p].number;
  undefine lock[p].expected;
  lock[p].good := 0;
  lock[p].bad := 0;
end;

procedure clear_attempt();
begin
  undefine first;
  undefine opened;
  for p : lane_t do
    seen[p] := false;
    undefine taken[p];
  end;
end;

-- Search command to every lock, at an end of alignment or a restart
procedure command_search();
begin
  for p : lane_t do
    lock[p].commanded := true;
    view[p].released := false;
  end;
  control := WAITING;
  clear_attempt();
end;

-- ----------------------------------------------------------------------------
-- Line and lock
-- ----------------------------------------------------------------------------
-- A marker of lane p reaches its lock. The lanes stay within one marker of
-- each other, and the marker of lane 1 in round r carries instance r - lag.
-- The lock takes no new marker while a search command is on its way, because
-- the command lands in about two clocks and markers are hundreds of clocks
-- apart. The skew window of an attempt closes before the next round.
ruleset p : lane_t; quality : quality_e do
  rule "marker"
    !lock[p].commanded &
    status_n[p] < QUEUE & tag_n[p] < QUEUE &
    (p = 0 -> lead < 1) & (p = 1 -> lead > -1) &
    quiet(round_of(p)) &
    !(control = ATTEMPT & round_of(p) != opened)
  ==>
  var count : count_t;
  var at    : round_t;
  begin
    at := round_of(p);
    if p = 0 then
      count := at;
      next := (next + 1) % COUNTS;
      lead := lead + 1;
    else
      count := (at - lag + COUNTS) % COUNTS;
      lead := lead - 1;
    end;

    switch lock[p].state
    case SEARCH:
      if quality = GOOD then
        lock[p].state := CONFIRMING;
        lock[p].number := lane_map[p];
        lock[p].expected := (count + 1) % COUNTS;
        lock[p].good := 0;
        send_status(p, false, at);
      end;
    case CONFIRMING:
      if quality = GOOD then
        assert count = lock[p].expected "confirm sees another count";
        lock[p].good := lock[p].good + 1;
        lock[p].expected := (count + 1) % COUNTS;
        if lock[p].good = CONFIRM then
          lock[p].state := LOCKED;
          lock[p].good := 0;
          lock[p].bad := 0;
          send_status(p, false, at);
        end;
      else
        lock_to_search(p);
        send_status(p, false, at);
      end;
    case LOCKED:
      if quality = GOOD then
        assert count = lock[p].expected "locked lane sees another count";
        lock[p].bad := 0;
        lock[p].expected := (count + 1) % COUNTS;
        send_tag(p, count, at);
      elsif quality = SLIP then
        lock_to_search(p);
        send_status(p, false, at);
      else
        lock[p].bad := lock[p].bad + 1;
        lock[p].expected := (count + 1) % COUNTS;
        if lock[p].bad = LOSS then
          lock_to_search(p);
          send_status(p, false, at);
        end;
      end;
    end;
  end;
end;

ruleset p : lane_t do
  rule "lock takes search command"
    lock[p].commanded & status_n[p] < QUEUE
  ==>
  begin
    lock[p].commanded := false;
    lock_to_search(p);
    lock[p].epoch := (lock[p].epoch + 1) % 2;
    send_status(p, true, 0);
  end;
end;

-- ----------------------------------------------------------------------------
-- Controller
-- ----------------------------------------------------------------------------
ruleset p : lane_t do
  rule "controller takes status"
    status_n[p] > 0
  ==>
  var message : status_t;
  var before  : lock_e;
  begin
    message := status_q[p][0];
    pop_status(p);
    before := view[p].state;

    -- A lock moves search, confirm, locked and back to search, and after a
    -- search command it reports search once more
    if message.answer then
      assert message.state = SEARCH "answer to a search command not in search";
    else
      switch message.state
      case SEARCH:
        assert before != SEARCH "search reported twice";
      case CONFIRMING:
        assert before = SEARCH "confirm not entered from search";
      case LOCKED:
        assert before = CONFIRMING "lock not entered from confirm";
      end;
    end;

    view[p].state := message.state;
    if message.state = SEARCH then
      undefine view[p].number;
    else
      view[p].number := message.number;
    end;
    if message.answer then
      view[p].released := true;
    end;

    if message.state != LOCKED then
      switch control
      case ALIGNED:
        command_search();
      case ATTEMPT:
        control := WAITING;
        clear_attempt();
      case WAITING:
      end;
    end;
  end;

  rule "controller takes tag"
    tag_n[p] > 0
  ==>
  var tag : tag_t;
  begin
    tag := tag_q[p][0];
    pop_tag(p);

    switch control
    case WAITING:
      if ready() then
        control := ATTEMPT;
        first := tag.count;
        opened := tag.round;
        seen[p] := true;
        taken[p] := tag;
      end;
    case ATTEMPT:
      assert ready() "attempt without every lane locked";
      if seen[p] | tag.count != first then
        control := WAITING;
        clear_attempt();
      else
        seen[p] := true;
        taken[p] := tag;
        if forall q : lane_t do seen[q] endforall then
          for q : lane_t do
            assert taken[q].count = first "aligned on unequal counts";
            assert taken[q].epoch = lock[q].epoch & !lock[q].commanded "aligned on a stale tag";
          end;
          assert lag = 0 "aligned on markers of different instances";
          assert view[0].number != view[1].number "aligned without a lane map";
          control := ALIGNED;
          clear_attempt();
        end;
      end;
    case ALIGNED:
      -- Tags of locked lanes while aligned carry nothing new
    end;
  end;
end;

rule "skew window ends"
  control = ATTEMPT
==>
begin
  control := WAITING;
  clear_attempt();
end;

rule "restart"
  true
==>
begin
  command_search();
end;

rule "overflow or uncorrectable run"
  control = ALIGNED
==>
begin
  command_search();
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------
ruleset first_lane : lane_t; second_lane : lane_t; behind : lag_t do
  startstate "reset"
  begin
    lane_map[0] := first_lane;
    lane_map[1] := second_lane;
    lag := behind;
    next := 0;
    lead := 0;
    for p : lane_t do
      lock[p].state := SEARCH;
      undefine lock[p].number;
      undefine lock[p].expected;
      lock[p].good := 0;
      lock[p].bad := 0;
      lock[p].commanded := false;
      lock[p].epoch := 0;
      view[p].state := SEARCH;
      undefine view[p].number;
      view[p].released := true;
      status_n[p] := 0;
      tag_n[p] := 0;
      for i := 0 to QUEUE-1 do
        undefine status_q[p][i];
        undefine tag_q[p][i];
      end;
    end;
    control := WAITING;
    clear_attempt();
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "aligned only while the view shows every lane locked"
  control = ALIGNED -> forall p : lane_t do view[p].state = LOCKED endforall;

invariant "an attempt only with a lane map"
  control = ATTEMPT -> view[0].number != view[1].number;

liveness "alignment is found again"
  control = ALIGNED | lag != 0 | !map_valid();
