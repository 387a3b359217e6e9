-- ============================================================================
-- align_pipeline.m
-- Deskew FIFOs, controller and read pipeline by clock
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  LANES      : 2;
  DEPTH      : 4;    -- FIFO words
  SKEW       : 1;    -- SKEW_WORDS
  PERIOD     : 3;    -- marker period in lane words, above 2 SKEW
  COUNTS     : 2;    -- marker count modulus
  POSITIONS  : 6;    -- PERIOD x COUNTS, the stream position kept
  DRIFT      : 3;    -- largest lead of one lane in words, above SKEW
  STALL      : 6;    -- clocks with every lane valid before a read is due

type
  lane_t     : 0..LANES-1;
  address_t  : 0..DEPTH-1;
  fill_t     : 0..DEPTH;
  position_t : 0..POSITIONS-1;
  count_t    : 0..COUNTS-1;
  drift_t    : -DRIFT..DRIFT;
  timer_t    : 0..SKEW;
  stall_t    : 0..STALL;

  lock_e     : enum { SEARCH, CONFIRMING, LOCKED };
  control_e  : enum { WAITING, ATTEMPT, ALIGNED };

  tag_t : record
    valid    : boolean;
    address  : address_t;
    count    : count_t;
    position : position_t;   -- position of the marker word, for the checks
  end;

  lock_t : record
    state   : lock_e;
    number  : lane_t;
    marker  : boolean;     -- last accepted word began a marker
    address : address_t;   -- its FIFO address
    words   : address_t;   -- valid words accepted, modulo DEPTH
    tag     : tag_t;       -- presented at the next edge
  end;

  word_t : record
    valid    : boolean;
    position : position_t;
  end;

var
  -- Line: lane 0 at position head, lane 1 lead words behind it
  lane_map  : array [lane_t] of lane_t;
  head      : position_t;
  lead      : drift_t;

  -- Locks
  lock      : array [lane_t] of lock_t;

  -- FIFOs
  input_r   : array [lane_t] of word_t;
  memory    : array [lane_t] of array [address_t] of position_t;
  written   : array [lane_t] of address_t;
  last      : array [lane_t] of position_t;  -- last word written
  fill      : array [lane_t] of fill_t;
  read_at   : array [lane_t] of address_t;

  -- Controller
  control   : control_e;
  released  : array [lane_t] of boolean;
  first     : count_t;
  timer     : timer_t;
  seen      : array [lane_t] of boolean;
  taken     : array [lane_t] of tag_t;
  search_r  : boolean;

  -- Read pipeline
  prime     : boolean;                   -- next read fills the held word
  pending   : boolean;                   -- next window is the first
  fetched   : array [lane_t] of word_t;
  held_only : boolean;                   -- fetched word only fills held
  held      : array [lane_t] of position_t;
  window    : array [lane_t] of word_t;
  window_first : boolean;
  out_word  : array [lane_t] of word_t;
  out_first : boolean;

  -- Checks
  expected  : position_t;
  stalled   : stall_t;
  clean     : boolean;                   -- no fault and no skew above SKEW yet
  events    : record
    skew_error : boolean;
    align_loss : boolean;
    overflow   : boolean;
    unlock     : boolean;
  end;

-- ----------------------------------------------------------------------------
-- Functions and procedures
-- ----------------------------------------------------------------------------
function position_of(p : lane_t) : position_t;
begin
  if p = 0 then
    return head;
  else
    return (head - lead + POSITIONS) % POSITIONS;
  end;
end;

function map_valid() : boolean;
begin
  return lane_map[0] != lane_map[1];
end;

procedure clear_attempt();
begin
  undefine first;
  undefine timer;
  for p : lane_t do
    seen[p] := false;
    undefine taken[p];
  end;
end;

procedure clear_read();
begin
  prime := false;
  pending := false;
  held_only := false;
  window_first := false;
  out_first := false;
  undefine expected;
  stalled := 0;
  for p : lane_t do
    fetched[p].valid := false;
    undefine fetched[p].position;
    undefine held[p];
    window[p].valid := false;
    undefine window[p].position;
    out_word[p].valid := false;
    undefine out_word[p].position;
    undefine fill[p];
    undefine read_at[p];
  end;
end;

procedure take_tag(p : lane_t; tag : tag_t);
begin
  seen[p] := true;
  taken[p] := tag;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------
-- Every input is free at every edge: the valid of each lane, a bad marker at
-- a check, RESTART and the end of an uncorrectable run. Each step reads the
-- registers as they stood before the edge, so the pipeline is updated from its
-- last stage back.
ruleset valid0 : boolean; valid1 : boolean; bad0 : boolean; bad1 : boolean;
        restart : boolean; run_end : boolean do
  rule "edge"
    (valid0 & !valid1 -> lead < DRIFT) &
    (valid1 & !valid0 -> lead > -DRIFT) &
    (run_end -> control = ALIGNED)
  ==>
  var valid    : array [lane_t] of boolean;
  var bad      : array [lane_t] of boolean;
  var tags     : array [lane_t] of tag_t;
  var states   : array [lane_t] of lock_e;
  var numbers  : array [lane_t] of lane_t;
  var ready    : boolean;
  var failed   : boolean;
  var ending   : boolean;
  var overflow : boolean;
  var unlocked : boolean;
  var fetch    : boolean;
  var success  : boolean;
  var count    : count_t;
  begin
    valid[0] := valid0;
    valid[1] := valid1;
    bad[0] := bad0;
    bad[1] := bad1;
    if bad0 | bad1 | restart | run_end | lead > SKEW | lead < -SKEW then
      clean := false;
    end;
    events.skew_error := false;
    events.align_loss := false;
    events.overflow := false;
    events.unlock := false;

    -- Lock outputs as presented at this edge
    for p : lane_t do
      tags[p] := lock[p].tag;
      states[p] := lock[p].state;
      if lock[p].state != SEARCH then
        numbers[p] := lock[p].number;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Decisions of the controller
    -- ------------------------------------------------------------------------
    ready := true;
    for p : lane_t do
      if states[p] != LOCKED | !released[p] then
        ready := false;
      end;
    end;
    if ready then
      ready := numbers[0] != numbers[1];
    end;

    overflow := false;
    unlocked := false;
    if control = ALIGNED then
      for p : lane_t do
        if input_r[p].valid & fill[p] = DEPTH then
          overflow := true;
        end;
        if states[p] != LOCKED then
          unlocked := true;
        end;
      end;
    end;
    ending := control = ALIGNED & (overflow | unlocked | run_end | restart);

    -- Reads move together, whenever every FIFO holds the next word
    fetch := control = ALIGNED & !ending;
    if fetch then
      for p : lane_t do
        if fill[p] = 0 then
          fetch := false;
        end;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Output check
    -- ------------------------------------------------------------------------
    if out_word[0].valid then
      assert out_word[1].valid "lanes presented apart";
      assert out_word[0].position = out_word[1].position "lanes not aligned";
      if out_first then
        assert out_word[0].position % PERIOD = 0 "first aligned word not a marker";
      else
        assert out_word[0].position = expected "aligned word lost or repeated";
      end;
      expected := (out_word[0].position + 1) % POSITIONS;
    end;

    -- ------------------------------------------------------------------------
    -- Read pipeline
    -- ------------------------------------------------------------------------
    if ending | control != ALIGNED then
      clear_read();
    else
      -- Shift and reorder, then the output register
      out_first := window_first;
      for p : lane_t do
        out_word[numbers[p]] := window[p];
      end;

      -- Window of the held word and the word after it
      window_first := fetched[0].valid & !held_only & pending;
      if window_first then
        pending := false;
      end;
      for p : lane_t do
        if fetched[p].valid & !held_only then
          assert fetched[p].position = (held[p] + 1) % POSITIONS "window words not consecutive";
          window[p].valid := true;
          window[p].position := held[p];
        else
          window[p].valid := false;
          undefine window[p].position;
        end;
        if fetched[p].valid then
          held[p] := fetched[p].position;
        end;
      end;

      -- RAM read, which returns the word as it stood before this edge
      held_only := fetch & prime;
      for p : lane_t do
        if fetch then
          assert fill[p] > 0 "read of an empty FIFO";
          assert !isundefined(memory[p][read_at[p]]) "read of a word never written";
          fetched[p].valid := true;
          fetched[p].position := memory[p][read_at[p]];
          read_at[p] := (read_at[p] + 1) % DEPTH;
        else
          fetched[p].valid := false;
          undefine fetched[p].position;
        end;
      end;
      if fetch then
        prime := false;
      end;

      -- Occupancy, the words from the read pointer up to the write pointer
      for p : lane_t do
        if input_r[p].valid then
          assert fill[p] < DEPTH "write overtakes the read pointer";
          fill[p] := fill[p] + 1;
        end;
        if fetch then
          fill[p] := fill[p] - 1;
        end;
      end;

      -- Reads keep up while every lane delivers
      if out_word[0].valid | !valid0 | !valid1 then
        stalled := 0;
      else
        assert stalled < STALL "reads stall with every lane valid";
        stalled := stalled + 1;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- FIFO writes
    -- ------------------------------------------------------------------------
    for p : lane_t do
      if input_r[p].valid then
        memory[p][written[p]] := input_r[p].position;
        last[p] := input_r[p].position;
        written[p] := (written[p] + 1) % DEPTH;
      end;
      input_r[p].valid := valid[p];
      if valid[p] then
        input_r[p].position := position_of(p);
      else
        undefine input_r[p].position;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Controller
    -- ------------------------------------------------------------------------
    search_r := false;
    if restart | ending then
      events.align_loss := ending & !restart;
      events.overflow := overflow;
      events.unlock := unlocked;
      search_r := true;
      control := WAITING;
      clear_attempt();
      for p : lane_t do
        released[p] := false;
      end;
    else
      for p : lane_t do
        if states[p] != LOCKED then
          released[p] := true;
        end;
      end;

      -- The clock of the first tag is clock 0 of the attempt
      switch control
      case WAITING:
        if ready & (tags[0].valid | tags[1].valid) then
          control := ATTEMPT;
          timer := 0;
          if tags[0].valid then first := tags[0].count; else first := tags[1].count; end;
        end;
      case ATTEMPT:
        if !ready then
          control := WAITING;
          clear_attempt();
        else
          assert timer < SKEW "skew window overrun";
          timer := timer + 1;
        end;
      case ALIGNED:
      end;

      -- Tags of this edge against the attempt
      if control = ATTEMPT & ready then
        failed := false;
        for p : lane_t do
          if tags[p].valid then
            if seen[p] | tags[p].count != first then
              failed := true;
            else
              take_tag(p, tags[p]);
            end;
          end;
        end;
        success := !failed & seen[0] & seen[1];
        if !success & timer = SKEW then
          failed := true;
        end;
        if failed then
          events.skew_error := true;
          control := WAITING;
          clear_attempt();
        elsif success then
          assert taken[0].position = taken[1].position "aligned on different markers";
          control := ALIGNED;
          prime := true;
          pending := true;
          for p : lane_t do
            read_at[p] := taken[p].address;
            fill[p] := (written[p] - taken[p].address + DEPTH) % DEPTH;
            assert (last[p] - taken[p].position + POSITIONS) % POSITIONS + 1 < DEPTH
              "FIFO holds DEPTH words from the tag at alignment";
            fetched[p].valid := false;
            window[p].valid := false;
            out_word[p].valid := false;
          end;
          stalled := 0;
          clear_attempt();
        end;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Locks
    -- ------------------------------------------------------------------------
    for p : lane_t do
      lock[p].tag.valid := false;
      undefine lock[p].tag.address;
      undefine lock[p].tag.count;
      undefine lock[p].tag.position;
      if search_r then
        lock[p].state := SEARCH;
        undefine lock[p].number;
      end;
      if valid[p] then
        -- The check of a marker ends with the word after it
        if lock[p].marker & !search_r then
          count := (position_of(p) - 1 + POSITIONS) % POSITIONS / PERIOD;
          switch lock[p].state
          case SEARCH:
            if !bad[p] then
              lock[p].state := CONFIRMING;
              lock[p].number := lane_map[p];
            end;
          case CONFIRMING:
            if bad[p] then
              lock[p].state := SEARCH;
              undefine lock[p].number;
            else
              lock[p].state := LOCKED;
            end;
          case LOCKED:
            if bad[p] then
              lock[p].state := SEARCH;
              undefine lock[p].number;
            else
              lock[p].tag.valid := true;
              lock[p].tag.address := lock[p].address;
              lock[p].tag.count := count;
              lock[p].tag.position := (position_of(p) - 1 + POSITIONS) % POSITIONS;
            end;
          end;
        end;
        lock[p].marker := position_of(p) % PERIOD = 0;
        if lock[p].marker then
          lock[p].address := lock[p].words;
        else
          undefine lock[p].address;
        end;
        lock[p].words := (lock[p].words + 1) % DEPTH;
      end;
    end;

    -- ------------------------------------------------------------------------
    -- Line
    -- ------------------------------------------------------------------------
    if valid0 then
      head := (head + 1) % POSITIONS;
    end;
    if valid0 & !valid1 then
      lead := lead + 1;
    elsif valid1 & !valid0 then
      lead := lead - 1;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------
ruleset first_lane : lane_t; second_lane : lane_t; start : position_t; behind : drift_t do
  startstate "reset"
  begin
    lane_map[0] := first_lane;
    lane_map[1] := second_lane;
    head := start;
    lead := behind;
    for p : lane_t do
      lock[p].state := SEARCH;
      undefine lock[p].number;
      lock[p].marker := false;
      undefine lock[p].address;
      lock[p].words := 0;
      lock[p].tag.valid := false;
      undefine lock[p].tag.address;
      undefine lock[p].tag.count;
      undefine lock[p].tag.position;
      input_r[p].valid := false;
      undefine input_r[p].position;
      for a : address_t do
        undefine memory[p][a];
      end;
      written[p] := 0;
      undefine last[p];
      released[p] := true;
    end;
    control := WAITING;
    search_r := false;
    clean := true;
    clear_attempt();
    clear_read();
    events.skew_error := false;
    events.align_loss := false;
    events.overflow := false;
    events.unlock := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
liveness "alignment is found again"
  control = ALIGNED | !map_valid();

cover "skew error" events.skew_error;
cover "skew error on a clean link" events.skew_error & clean;
cover "overflow ends alignment" events.overflow;
cover "unlock ends alignment" events.unlock;
cover "aligned word presented" out_word[0].valid;
