-- one lane and the run clock, clk by clk: issue, the read in the macro, the compare
-- pipeline, the fail FIFO with its stop margin, the credit link to the hub slots, and
-- fifo_low and run_en crossing the link pipes and the wrapper's down stage; each run is
-- on an entry without ecc or on an ecc entry, whose decode register adds a clk to the read

const
  LINK_STAGES: 1;
  DOWN_STAGES: LINK_STAGES + 1;
  READ_LATENCY: 2;
  LAT_MAX: READ_LATENCY + 1;
  COMPARE_LAT: 5;
  LANE_ISSUE_LAT: 2;
  FINISH_LAT: 6;
  OPS: 8;
  LANE_START: 6;
  FIFO_DEPTH: 2 * LINK_STAGES + 3;
  STOP_MARGIN: 2 * LINK_STAGES + 1;
  FAIL_CREDITS: 2;
  STAMP_LOW: 16;
  AGE_MAX: LAT_MAX + COMPARE_LAT;
  FIRST_ISSUE: LANE_START + LANE_ISSUE_LAT;
  LAST_ISSUE: FIRST_ISSUE + OPS - 1;
  FINISH_MAX: LAST_ISSUE + LAT_MAX + FINISH_LAT;
  RUN_END: FINISH_MAX + 2 * LINK_STAGES + 3;
  CYCLE_MAX: RUN_END + 1;

type
  cycle_t: 0..CYCLE_MAX;
  age_t: 1..AGE_MAX;
  fifo_count_t: 0..FIFO_DEPTH;
  credit_t: 0..FAIL_CREDITS;
  op_count_t: 0..OPS;
  low_t: 0..STAMP_LOW-1;

  -- operation in flight; every op is a read, so every op can fail
  op_t: record
    valid: boolean;
    issued: cycle_t;
    has_data: boolean;
    fail: boolean;
  end;

  down_t: record
    run_en: boolean;
    lane_start: boolean;
    fail_credit: boolean;
  end;

  up_t: record
    fifo_low: boolean;
    fail_valid: boolean;
    stamp: cycle_t;
    lane_finish: boolean;
    finish_low: low_t;
    mark_inf: boolean;
  end;

var
  ecc: boolean;
  -- hub
  hub_cycle: cycle_t;
  hub_started: boolean;
  hub_finish_seen: boolean;
  hub_finish: cycle_t;
  hub_mark_inf: boolean;
  slot_count: credit_t;
  received: op_count_t;
  down_pipe: array [1..DOWN_STAGES] of down_t;
  up_pipe: array [1..LINK_STAGES] of up_t;
  -- wrapper
  wrap_cycle: cycle_t;
  lane_started: boolean;
  lane_finished: boolean;
  issue_count: op_count_t;
  stages: array [age_t] of op_t;
  macro_pipe: array [1..LAT_MAX] of op_t;
  fifo: array [0..FIFO_DEPTH-1] of cycle_t;
  fifo_count: fifo_count_t;
  credits: credit_t;
  has_pushed: boolean;
  last_pushed: cycle_t;
  failed: op_count_t;

-- read latency of the test path, the decode register of an ecc entry included
function test_lat(): cycle_t;
begin
  return READ_LATENCY + (ecc ? 1 : 0);
end;

function finish(): cycle_t;
begin
  return LAST_ISSUE + test_lat() + FINISH_LAT;
end;

function push_age(): age_t;
begin
  return test_lat() + COMPARE_LAT;
end;

-- read words that have left the macro and wait in the return buffer for the run cycle
-- of their compare, the one at the compare stage included
function buffered(): cycle_t;
var count: cycle_t;
begin
  count := 0;
  for age: age_t do
    if age <= test_lat() + 1 then
      if stages[age].valid then
        if stages[age].has_data then
          count := count + 1;
        endif;
      endif;
    endif;
  endfor;
  return count;
end;

procedure clear_op(var op: op_t);
begin
  op.valid := false;
  undefine op.issued;
  undefine op.has_data;
  undefine op.fail;
end;

procedure clear_run();
begin
  hub_cycle := 0;
  hub_started := false;
  hub_finish_seen := false;
  undefine hub_finish;
  hub_mark_inf := false;
  slot_count := 0;
  received := 0;
  for stage: 1..DOWN_STAGES do
    down_pipe[stage].run_en := false;
    down_pipe[stage].lane_start := false;
    down_pipe[stage].fail_credit := false;
  endfor;
  for stage: 1..LINK_STAGES do
    up_pipe[stage].fifo_low := false;
    up_pipe[stage].fail_valid := false;
    undefine up_pipe[stage].stamp;
    up_pipe[stage].lane_finish := false;
    undefine up_pipe[stage].finish_low;
    up_pipe[stage].mark_inf := false;
  endfor;
  wrap_cycle := 0;
  lane_started := false;
  lane_finished := false;
  issue_count := 0;
  for age: age_t do
    clear_op(stages[age]);
  endfor;
  for delay: 1..LAT_MAX do
    clear_op(macro_pipe[delay]);
  endfor;
  undefine fifo;
  fifo_count := 0;
  credits := FAIL_CREDITS;
  has_pushed := false;
  undefine last_pushed;
  failed := 0;
end;

function run_over(): boolean;
begin
  return hub_finish_seen & hub_cycle >= hub_finish + 2 * LINK_STAGES + 3;
end;

function compare_busy(): boolean;
begin
  return stages[test_lat() + 1].valid;
end;

function run_complete(): boolean;
begin
  return run_over() & hub_mark_inf & slot_count = 0;
end;

ruleset entry_ecc: boolean do
  startstate "run cycles begin"
    ecc := entry_ecc;
    clear_run();
  endstartstate;
endruleset;

-- one clk; fail is the compare result of this run cycle, drain a merge that empties a
-- hub slot, hold an extra clk with run_en low for a start decision
ruleset fail: boolean; drain: boolean; hold: boolean do
  rule "clk"
    !run_complete()
    & (!fail | (down_pipe[DOWN_STAGES].run_en & compare_busy()))
    & (!drain | slot_count > 0)
  ==>
  var hub_run_en: boolean;
      hub_out: down_t;
      wrap_in: down_t;
      wrap_out: up_t;
      hub_in: up_t;
      send: boolean;
      push: boolean;
      push_stamp: cycle_t;
      issue: op_t;
      found: boolean;
      low: low_t;
      rebuilt: cycle_t;
  begin
    -- hub outputs: run_en is low in any clk where fifo_low is seen
    hub_in := up_pipe[LINK_STAGES];
    hub_run_en := !hub_in.fifo_low & !hold & !run_over();
    hub_out.run_en := hub_run_en;
    hub_out.lane_start := hub_run_en & !hub_started & hub_cycle = LANE_START;
    hub_out.fail_credit := drain;

    -- wrapper outputs
    wrap_in := down_pipe[DOWN_STAGES];
    wrap_out.fifo_low := FIFO_DEPTH - fifo_count <= STOP_MARGIN;
    send := fifo_count > 0 & credits > 0;
    wrap_out.fail_valid := send;
    if send then
      wrap_out.stamp := fifo[0];
    else
      undefine wrap_out.stamp;
    endif;
    wrap_out.lane_finish := wrap_in.run_en & lane_started & wrap_cycle = finish();
    if wrap_out.lane_finish then
      wrap_out.finish_low := wrap_cycle % STAMP_LOW;
    else
      undefine wrap_out.finish_low;
    endif;

    -- the mark of a word applies after the entry it carries
    wrap_out.mark_inf := lane_finished & fifo_count = (send ? 1 : 0);
    if wrap_out.lane_finish then
      lane_finished := true;
    endif;

    -- read data comes back in clk time and is held until its op reaches the compare
    if macro_pipe[test_lat()].valid then
      found := false;
      for age: age_t do
        if age <= test_lat() & stages[age].valid then
          if stages[age].issued = macro_pipe[test_lat()].issued then
            assert !stages[age].has_data "read data returned twice";
            stages[age].has_data := true;
            found := true;
          endif;
        endif;
      endfor;
      assert found "read data returned outside the capture stages";
    endif;

    -- credits and sends move on every clk
    if wrap_in.fail_credit then
      assert credits < FAIL_CREDITS "credit that was never used";
      credits := credits + 1;
    endif;
    if send then
      for index: 0..FIFO_DEPTH-2 do
        if index + 1 < fifo_count then
          fifo[index] := fifo[index+1];
        else
          undefine fifo[index];
        endif;
      endfor;
      undefine fifo[FIFO_DEPTH-1];
      fifo_count := fifo_count - 1;
      credits := credits - 1;
    endif;

    -- run cycle at the wrapper
    clear_op(issue);
    if wrap_in.run_en then
      push := false;
      if stages[push_age()].valid then
        if stages[push_age()].fail then
          push := true;
          push_stamp := wrap_cycle;
          assert push_stamp = stages[push_age()].issued + test_lat() + COMPARE_LAT "stamp is not i + RL + 5, or i + RL + 6 on an ecc entry";
        endif;
      endif;
      if push then
        assert fifo_count < FIFO_DEPTH "fail FIFO overflow";
        assert !has_pushed | push_stamp > last_pushed "stamps pushed out of order";
        fifo[fifo_count] := push_stamp;
        fifo_count := fifo_count + 1;
        has_pushed := true;
        last_pushed := push_stamp;
      endif;

      if compare_busy() then
        assert stages[test_lat() + 1].has_data "compare without read data";
        stages[test_lat() + 1].fail := fail;
        if fail then
          failed := failed + 1;
        endif;
      endif;

      if wrap_in.lane_start then
        assert !lane_started "second lane_start";
        assert wrap_cycle = LANE_START "lane_start in the wrong run cycle";
        lane_started := true;
      endif;
      if lane_started & wrap_cycle >= FIRST_ISSUE & issue_count < OPS then
        issue.valid := true;
        issue.issued := wrap_cycle;
        issue.has_data := false;
        undefine issue.fail;
        issue_count := issue_count + 1;
      endif;

      -- an op leaves the pipe after its push stage
      for age: 2..AGE_MAX do
        if AGE_MAX + 2 - age <= push_age() then
          stages[AGE_MAX + 2 - age] := stages[AGE_MAX + 1 - age];
        else
          clear_op(stages[AGE_MAX + 2 - age]);
        endif;
      endfor;
      stages[1] := issue;
      wrap_cycle := wrap_cycle + 1;
    endif;

    -- the macro samples the read at the end of this clk
    for delay: 1..LAT_MAX do
      if delay < LAT_MAX then
        if LAT_MAX + 1 - delay <= test_lat() then
          macro_pipe[LAT_MAX + 1 - delay] := macro_pipe[LAT_MAX - delay];
        else
          clear_op(macro_pipe[LAT_MAX + 1 - delay]);
        endif;
      endif;
    endfor;
    macro_pipe[1] := issue;

    -- hub: slots, finish and run count
    if hub_in.fail_valid then
      assert slot_count < FAIL_CREDITS "entry without a free slot";
      slot_count := slot_count + 1;
      received := received + 1;
    endif;
    if drain then
      slot_count := slot_count - 1;
    endif;
    if hub_in.fail_valid then
      assert !hub_mark_inf "entry after mark_inf";
    endif;
    hub_mark_inf := hub_in.mark_inf;
    if hub_in.lane_finish then
      assert hub_cycle >= finish() & hub_cycle - finish() <= 2 * LINK_STAGES + 1 "lane_finish seen too late to rebuild F";
      low := (hub_cycle - hub_in.finish_low + STAMP_LOW) % STAMP_LOW;
      rebuilt := hub_cycle - low;
      assert rebuilt = finish() "F rebuilt wrongly";
      hub_finish_seen := true;
      hub_finish := rebuilt;
    endif;
    if hub_out.lane_start then
      hub_started := true;
    endif;
    if hub_run_en then
      hub_cycle := hub_cycle + 1;
    endif;

    -- link pipes
    for stage: 1..DOWN_STAGES do
      if stage < DOWN_STAGES then
        down_pipe[DOWN_STAGES + 1 - stage] := down_pipe[DOWN_STAGES - stage];
      endif;
    endfor;
    for stage: 1..LINK_STAGES do
      if stage < LINK_STAGES then
        up_pipe[LINK_STAGES + 1 - stage] := up_pipe[LINK_STAGES - stage];
      endif;
    endfor;
    down_pipe[1] := hub_out;
    up_pipe[1] := wrap_out;
  end;
endruleset;

rule "next run"
  run_complete()
==>
begin
  clear_run();
end;

invariant "the weight returns after the finish is seen"
  hub_cycle > finish() + 2 * LINK_STAGES + 2 -> hub_finish_seen;

invariant "the return buffer holds RL + 1 words, RL + 2 on an ecc entry"
  buffered() <= test_lat() + 1;

invariant "nothing lost at the end of the run"
  run_complete() -> received = failed & issue_count = OPS;

liveness "run completes"
  run_complete();
