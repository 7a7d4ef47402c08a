-- fail entries of two lanes of one controller, from the fail FIFOs over the credit
-- link into the merge and the log, drained by software pops

const
  LANES: 2;
  NO_LANE: LANES;
  RUN_LEN_MAX: 3;
  -- lane 1 is one run cycle shorter, so the lanes finish apart
  RUN_LEN_SHORT: RUN_LEN_MAX - 1;
  STAMP_MAX: RUN_LEN_MAX;
  FIFO_DEPTH: 2;
  -- OWN_CREDITS 0 is the pool without a reserve, which deadlocks
  OWN_CREDITS: 1;
  POOL_CREDITS: 2;
  SLOTS: OWN_CREDITS + POOL_CREDITS;
  LOG_DEPTH: 2;
  LINK_WORDS: SLOTS + 1;

type
  lane_t: 0..LANES-1;
  stamp_t: 0..STAMP_MAX;
  cycle_t: 0..RUN_LEN_MAX;
  offset_t: 0..2;
  fifo_count_t: 0..FIFO_DEPTH;
  credit_t: 0..SLOTS;
  holder_t: 0..NO_LANE;
  push_count_t: 0..RUN_LEN_MAX;
  link_count_t: 0..LINK_WORDS;
  log_count_t: 0..LOG_DEPTH;

  entry_t: record
    stamp: stamp_t;
    macro: lane_t;
  end;

  -- up word; a word without an entry only carries the mark
  word_t: record
    has_entry: boolean;
    stamp: stamp_t;
    mark: stamp_t;
    mark_inf: boolean;
  end;

  lane_state_t: record
    -- wrapper
    cycle: cycle_t;
    has_pushed: boolean;
    last_pushed: stamp_t;
    fifo: array [0..FIFO_DEPTH-1] of stamp_t;
    fifo_count: fifo_count_t;
    credits: credit_t;
    pool_held: boolean;
    -- the hub's word that the other lane wants the pool, kept until the release
    pool_wait: boolean;
    pushes: push_count_t;
    -- link, both directions
    link: array [0..LINK_WORDS-1] of word_t;
    link_count: link_count_t;
    credits_back: credit_t;
    grant_in_flight: boolean;
    release_in_flight: boolean;
    -- hub
    slots: array [0..SLOTS-1] of stamp_t;
    slot_count: credit_t;
    hub_mark: stamp_t;
    hub_mark_inf: boolean;
    -- scoreboard
    generated: array [stamp_t] of boolean;
    logged: array [stamp_t] of boolean;
  end;

var
  lanes: array [lane_t] of lane_state_t;
  log: array [0..LOG_DEPTH-1] of entry_t;
  log_count: log_count_t;
  has_written: boolean;
  last_written: entry_t;
  holder: holder_t;
  released_early: boolean;

function run_len(lane: lane_t): cycle_t;
begin
  if lane = 0 then
    return RUN_LEN_MAX;
  else
    return RUN_LEN_SHORT;
  endif;
end;

function lane_done(lane: lane_t): boolean;
begin
  return lanes[lane].cycle = run_len(lane);
end;

function run_busy(): boolean;
begin
  return exists lane: lane_t do !lane_done(lane) endexists;
end;

-- a full FIFO stops the run clock; the exact stop margin is in lane_pipe.m
function fifo_low(lane: lane_t): boolean;
begin
  return lanes[lane].fifo_count = FIFO_DEPTH;
end;

function lane_mark_inf(lane: lane_t): boolean;
begin
  return lanes[lane].fifo_count = 0 & lane_done(lane);
end;

function lane_mark(lane: lane_t): stamp_t;
begin
  if lanes[lane].fifo_count > 0 then
    return lanes[lane].fifo[0];
  else
    return lanes[lane].cycle;
  endif;
end;

-- A lane without the pool that has spent its own credit with an entry still waiting. The
-- wrapper's lane_busy outlasts the last run cycle, so the model does not ask for it.
function pool_want(lane: lane_t): boolean;
begin
  return !lanes[lane].pool_held & lanes[lane].fifo_count > 0
    & lanes[lane].credits < OWN_CREDITS;
end;

function entry_before(a: entry_t; b: entry_t): boolean;
begin
  return a.stamp < b.stamp | (a.stamp = b.stamp & a.macro < b.macro);
end;

function links_in_flight(lane: lane_t): credit_t;
var count: 0..LINK_WORDS;
begin
  count := 0;
  for index: 0..LINK_WORDS-1 do
    if index < lanes[lane].link_count then
      if lanes[lane].link[index].has_entry then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

-- slots the hub keeps for a lane: its own and, while it holds it, the pool
function slot_limit(lane: lane_t): credit_t;
begin
  if holder = lane then
    return SLOTS;
  else
    return OWN_CREDITS;
  endif;
end;

procedure clear_run();
begin
  holder := NO_LANE;
  released_early := false;
  for lane: lane_t do
    lanes[lane].cycle := 0;
    lanes[lane].has_pushed := false;
    undefine lanes[lane].last_pushed;
    undefine lanes[lane].fifo;
    lanes[lane].fifo_count := 0;
    lanes[lane].credits := OWN_CREDITS;
    lanes[lane].pool_held := false;
    lanes[lane].pool_wait := false;
    lanes[lane].pushes := 0;
    undefine lanes[lane].link;
    lanes[lane].link_count := 0;
    lanes[lane].credits_back := 0;
    lanes[lane].grant_in_flight := false;
    lanes[lane].release_in_flight := false;
    undefine lanes[lane].slots;
    lanes[lane].slot_count := 0;
    -- run_clear reaches the wrapper long before run cycle 0, so the hub has seen mark 0
    lanes[lane].hub_mark := 0;
    lanes[lane].hub_mark_inf := false;
    for stamp: stamp_t do
      lanes[lane].generated[stamp] := false;
      lanes[lane].logged[stamp] := false;
    endfor;
  endfor;
  undefine log;
  log_count := 0;
  has_written := false;
  undefine last_written;
end;

startstate "run_clear"
  clear_run();
endstartstate;

-- run cycle: every running lane may push one entry stamped with this cycle or the next
ruleset offset0: offset_t; offset1: offset_t do
  rule "run cycle"
    run_busy()
    & !(exists lane: lane_t do fifo_low(lane) endexists)
    & (offset0 = 0 | !lane_done(0))
    & (offset1 = 0 | !lane_done(1))
  ==>
  var offset: offset_t;
      stamp: stamp_t;
  begin
    for lane: lane_t do
      if !lane_done(lane) then
        if lane = 0 then
          offset := offset0;
        else
          offset := offset1;
        endif;
        if offset != 0 then
          stamp := lanes[lane].cycle + offset - 1;
          -- entries of one lane carry rising stamps
          if !lanes[lane].has_pushed | stamp > lanes[lane].last_pushed then
            assert lanes[lane].fifo_count < FIFO_DEPTH "fail FIFO overflow";
            lanes[lane].fifo[lanes[lane].fifo_count] := stamp;
            lanes[lane].fifo_count := lanes[lane].fifo_count + 1;
            lanes[lane].has_pushed := true;
            lanes[lane].last_pushed := stamp;
            lanes[lane].pushes := lanes[lane].pushes + 1;
            lanes[lane].generated[stamp] := true;
          endif;
        endif;
        lanes[lane].cycle := lanes[lane].cycle + 1;
      endif;
    endfor;
  end;
endruleset;

ruleset lane: lane_t do
  -- wrapper sends the FIFO head while it holds a credit
  rule "send entry"
    lanes[lane].fifo_count > 0 & lanes[lane].credits > 0
  ==>
  var word: word_t;
  begin
    assert lanes[lane].link_count < LINK_WORDS "up link overrun";
    word.has_entry := true;
    word.stamp := lanes[lane].fifo[0];
    for index: 0..FIFO_DEPTH-1 do
      if index + 1 < lanes[lane].fifo_count then
        lanes[lane].fifo[index] := lanes[lane].fifo[index+1];
      else
        undefine lanes[lane].fifo[index];
      endif;
    endfor;
    undefine lanes[lane].fifo[FIFO_DEPTH-1];
    lanes[lane].fifo_count := lanes[lane].fifo_count - 1;
    lanes[lane].credits := lanes[lane].credits - 1;
    -- the mark of a word applies after its entry
    word.mark_inf := lane_mark_inf(lane);
    if word.mark_inf then
      undefine word.mark;
    else
      word.mark := lane_mark(lane);
    endif;
    lanes[lane].link[lanes[lane].link_count] := word;
    lanes[lane].link_count := lanes[lane].link_count + 1;
  end;

  -- a new mark goes out with the next word; a mark still in flight is replaced, because
  -- no entry was sent since and the newer mark is the stronger promise
  rule "send mark"
    lanes[lane].link_count = 0
    & (lane_mark_inf(lane) != lanes[lane].hub_mark_inf
       | (!lane_mark_inf(lane) & lane_mark(lane) != lanes[lane].hub_mark))
  ==>
  begin
    lanes[lane].link[0].has_entry := false;
    undefine lanes[lane].link[0].stamp;
    lanes[lane].link[0].mark_inf := lane_mark_inf(lane);
    if lane_mark_inf(lane) then
      undefine lanes[lane].link[0].mark;
    else
      lanes[lane].link[0].mark := lane_mark(lane);
    endif;
    lanes[lane].link_count := 1;
  end;

  rule "update mark in flight"
    lanes[lane].link_count > 0
    & (lane_mark_inf(lane) != lanes[lane].link[lanes[lane].link_count-1].mark_inf
       | (!lane_mark_inf(lane)
          & lane_mark(lane) != lanes[lane].link[lanes[lane].link_count-1].mark))
  ==>
  begin
    lanes[lane].link[lanes[lane].link_count-1].mark_inf := lane_mark_inf(lane);
    if lane_mark_inf(lane) then
      undefine lanes[lane].link[lanes[lane].link_count-1].mark;
    else
      lanes[lane].link[lanes[lane].link_count-1].mark := lane_mark(lane);
    endif;
  end;

  -- The hub takes the oldest word of the link. The release and the entries share the up
  -- link, so an entry sent after a release waits for it.
  rule "receive word"
    lanes[lane].link_count > 0
    & !(lanes[lane].release_in_flight & lanes[lane].link[0].has_entry)
  ==>
  var word: word_t;
  begin
    word := lanes[lane].link[0];
    for index: 0..LINK_WORDS-2 do
      if index + 1 < lanes[lane].link_count then
        lanes[lane].link[index] := lanes[lane].link[index+1];
      else
        undefine lanes[lane].link[index];
      endif;
    endfor;
    undefine lanes[lane].link[LINK_WORDS-1];
    lanes[lane].link_count := lanes[lane].link_count - 1;
    if word.has_entry then
      assert !lanes[lane].hub_mark_inf "entry after mark_inf";
      assert word.stamp >= lanes[lane].hub_mark "entry below the mark";
      assert lanes[lane].slot_count < slot_limit(lane) "entry without a free slot";
      lanes[lane].slots[lanes[lane].slot_count] := word.stamp;
      lanes[lane].slot_count := lanes[lane].slot_count + 1;
    endif;
    lanes[lane].hub_mark_inf := word.mark_inf;
    if word.mark_inf then
      undefine lanes[lane].hub_mark;
    else
      assert lanes[lane].hub_mark_inf | word.mark >= lanes[lane].hub_mark "mark went back";
      lanes[lane].hub_mark := word.mark;
    endif;
  end;

  rule "receive credit"
    lanes[lane].credits_back > 0
  ==>
  begin
    assert lanes[lane].credits < OWN_CREDITS | (lanes[lane].pool_held & lanes[lane].credits < SLOTS)
      "credit that was never used";
    lanes[lane].credits_back := lanes[lane].credits_back - 1;
    lanes[lane].credits := lanes[lane].credits + 1;
  end;

  -- the merge writes the smallest head when no empty lane can still send a smaller one
  rule "merge"
    lanes[lane].slot_count > 0
    & log_count < LOG_DEPTH
    & (forall other: lane_t do
         lanes[other].slot_count = 0
         | lanes[other].slots[0] > lanes[lane].slots[0]
         | (lanes[other].slots[0] = lanes[lane].slots[0] & other >= lane)
       endforall)
    & (forall other: lane_t do
         lanes[other].slot_count > 0
         | lanes[other].hub_mark_inf
         | lanes[other].hub_mark > lanes[lane].slots[0]
         | (lanes[other].hub_mark = lanes[lane].slots[0] & other > lane)
       endforall)
  ==>
  var entry: entry_t;
  begin
    entry.stamp := lanes[lane].slots[0];
    entry.macro := lane;
    assert !has_written | entry_before(last_written, entry) "log out of (stamp, macro) order";
    assert lanes[lane].generated[entry.stamp] "entry never generated";
    assert !lanes[lane].logged[entry.stamp] "entry logged twice";
    lanes[lane].logged[entry.stamp] := true;
    has_written := true;
    last_written := entry;
    log[log_count] := entry;
    log_count := log_count + 1;
    for index: 0..SLOTS-2 do
      if index + 1 < lanes[lane].slot_count then
        lanes[lane].slots[index] := lanes[lane].slots[index+1];
      else
        undefine lanes[lane].slots[index];
      endif;
    endfor;
    undefine lanes[lane].slots[SLOTS-1];
    lanes[lane].slot_count := lanes[lane].slot_count - 1;
    lanes[lane].credits_back := lanes[lane].credits_back + 1;
  end;

  -- The hub lends the free pool to the lowest wanting lane, else to the lowest busy one.
  -- It sees both late, so the model lets it lend the pool to any lane at any time.
  rule "grant pool"
    holder = NO_LANE
  ==>
  begin
    holder := lane;
    lanes[lane].grant_in_flight := true;
  end;

  rule "receive grant"
    lanes[lane].grant_in_flight
  ==>
  begin
    assert !lanes[lane].pool_held "pool granted twice";
    lanes[lane].grant_in_flight := false;
    lanes[lane].pool_held := true;
    lanes[lane].credits := lanes[lane].credits + POOL_CREDITS;
  end;

  -- the hub tells the holder that the other lane wants the pool
  rule "wait for pool"
    holder = lane & !lanes[lane].pool_wait
    & (exists other: lane_t do other != lane & pool_want(other) endexists)
  ==>
  begin
    lanes[lane].pool_wait := true;
  end;

  -- The holder gives the pool back once every credit is home and its FIFO is empty, and
  -- either it has finished or the other lane waits.
  rule "release pool"
    lanes[lane].pool_held & (lane_done(lane) | lanes[lane].pool_wait)
    & lanes[lane].fifo_count = 0 & lanes[lane].credits = SLOTS
  ==>
  begin
    if !lane_done(lane) then
      released_early := true;
    endif;
    lanes[lane].pool_held := false;
    lanes[lane].pool_wait := false;
    lanes[lane].credits := OWN_CREDITS;
    lanes[lane].release_in_flight := true;
  end;

  rule "receive release"
    lanes[lane].release_in_flight
  ==>
  begin
    assert holder = lane "release from a lane without the pool";
    assert lanes[lane].slot_count = 0 "pool released with entries in its slots";
    lanes[lane].release_in_flight := false;
    holder := NO_LANE;
  end;
endruleset;

rule "software pop"
  log_count > 0
==>
begin
  for index: 0..LOG_DEPTH-2 do
    if index + 1 < log_count then
      log[index] := log[index+1];
    else
      undefine log[index];
    endif;
  endfor;
  undefine log[LOG_DEPTH-1];
  log_count := log_count - 1;
end;

function run_finished(): boolean;
begin
  return !run_busy()
    & log_count = 0
    & (forall lane: lane_t do
         lanes[lane].fifo_count = 0
         & lanes[lane].link_count = 0
         & lanes[lane].slot_count = 0
         & lanes[lane].hub_mark_inf
         & !lanes[lane].pool_held
         & !lanes[lane].grant_in_flight
         & !lanes[lane].release_in_flight
       endforall)
    & holder = NO_LANE;
end;

-- a finished run is followed by the next one, which keeps the state graph free of
-- dead ends so that deadlock detection stays meaningful
rule "next run"
  run_finished()
==>
begin
  clear_run();
end;

invariant "nothing lost at the end of a run"
  run_finished() ->
    forall lane: lane_t do
      forall stamp: stamp_t do
        lanes[lane].generated[stamp] = lanes[lane].logged[stamp]
      endforall
    endforall;

function pool_in_flight(lane: lane_t): credit_t;
begin
  if lanes[lane].grant_in_flight | lanes[lane].release_in_flight then
    return POOL_CREDITS;
  else
    return 0;
  endif;
end;

invariant "credits conserved"
  forall lane: lane_t do
    lanes[lane].credits + links_in_flight(lane) + lanes[lane].slot_count
      + lanes[lane].credits_back + pool_in_flight(lane) = slot_limit(lane)
  endforall;

invariant "own credits only without the pool"
  forall lane: lane_t do
    !lanes[lane].pool_held -> lanes[lane].credits <= OWN_CREDITS
  endforall;

invariant "one holder of the pool"
  forall lane: lane_t do
    (lanes[lane].pool_held | lanes[lane].grant_in_flight | lanes[lane].release_in_flight)
      -> holder = lane
  endforall;

-- one lane fails on every read of its run while the other fails once
cover "one lane failing on every read, the other once"
  run_finished() & lanes[0].pushes = RUN_LEN_MAX & lanes[1].pushes = 1;

cover "pool given back before its holder finished"
  released_early;

-- the run clock stopped by a lane that has spent its own credits, and a holder that has
-- spent the whole pool
cover "run clock stopped by a lane without the pool"
  exists lane: lane_t do
    fifo_low(lane) & !lanes[lane].pool_held & lanes[lane].credits = 0
  endexists;

cover "holder with every credit out"
  exists lane: lane_t do
    lanes[lane].pool_held & lanes[lane].credits = 0
  endexists;

liveness "run finishes"
  run_finished();
