-- ALERT replay protocol

const
  NUM_SUBCH: 2;
  NUM_CMDS: 3;                -- commands per sub-channel
  NUM_SLOTS: 2;               -- slot 0 is phase 0 (column), slot 1 is phase 2 (row)
  ALERT_LATENCY: 2;           -- cycles from a bad command to ALERT at the controller
  STOP_DEPTH: 1;              -- cycles from ALERT at the controller to the stop
  ACK_AGE: ALERT_LATENCY + STOP_DEPTH + 1;
  MAX_FAULTS: 3;              -- parity errors injected in one run
  MAX_FAILS: 3;               -- consecutive ALERTs that stop the block

  -- Protocol choices; the checker finds a fault when any of these is flipped
  SAME_PHASE_DISCARD: true;   -- the RCD also drops the other sub-channel's command in the bad phase
  WINDOW_BY_PHASE: true;      -- the window starts at the bad phase, not at the start of its cycle
  ACK_AFTER_STOP: true;       -- acknowledge after the latency plus the stop depth, not the latency alone

type
  subch_t: 0..NUM_SUBCH-1;
  cmd_t: 0..NUM_CMDS-1;
  count_t: 0..NUM_CMDS;
  slot_t: 0..NUM_SLOTS-1;
  age_t: 0..ACK_AGE;
  due_t: 0..3 * ACK_AGE;
  pattern_t: 0..3;            -- bit 0 issues in slot 0, bit 1 in slot 1
  fault_pick_t: 0..NUM_SUBCH * NUM_SLOTS;  -- 0 is none, else 1 + slot * NUM_SUBCH + sub-channel

  record_state_t: enum {WAITING, ISSUED, PENDING, ACKED, ERRORED};
  subch_flags_t: array [subch_t] of boolean;
  subch_cmds_t: array [subch_t] of cmd_t;
  patterns_t: array [subch_t] of pattern_t;

  record_t: record
    state: record_state_t;
    age: age_t;               -- cycles since the latest issue (ISSUED)
    slot: slot_t;             -- slot of the first issue (ISSUED, PENDING)
    due: due_t;               -- cycles until the replay reissues it (PENDING)
    replayed: boolean;        -- issued by a replay and not yet acknowledged (ISSUED)
  end;

var
  buffer: array [subch_t] of array [cmd_t] of record_t;
  next_new: array [subch_t] of count_t;
  dram_next: array [subch_t] of count_t;

  rcd_discard: boolean;
  alert_pending: boolean;
  alert_count: 0..ALERT_LATENCY;
  bad_age: age_t;
  bad_slot: slot_t;
  faults: 0..MAX_FAULTS;

  stopping: boolean;
  stop_count: 0..STOP_DEPTH;
  replay_active: boolean;
  fails: 0..MAX_FAILS;
  failed: boolean;

function ack_age(): age_t;
begin
  if ACK_AFTER_STOP then
    return ACK_AGE;
  else
    return ALERT_LATENCY + 1;
  endif;
end;

function in_window(age: age_t; slot: slot_t): boolean;
begin
  if age < bad_age then
    return true;
  elsif age = bad_age then
    return !WINDOW_BY_PHASE | slot >= bad_slot;
  else
    return false;
  endif;
end;

function finished(): boolean;
begin
  if alert_pending | stopping | replay_active then
    return false;
  endif;
  for s: subch_t do
    for c: cmd_t do
      if buffer[s][c].state != ACKED & buffer[s][c].state != ERRORED then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

procedure clear_fields(s: subch_t; c: cmd_t);
begin
  undefine buffer[s][c].age;
  undefine buffer[s][c].slot;
  undefine buffer[s][c].due;
  undefine buffer[s][c].replayed;
end;

-- Complete every outstanding request with an error
procedure fail_block();
begin
  failed := true;
  stopping := false;
  undefine stop_count;
  replay_active := false;
  alert_pending := false;
  undefine alert_count;
  undefine bad_age;
  undefine bad_slot;
  for s: subch_t do
    for c: cmd_t do
      if buffer[s][c].state != ACKED then
        buffer[s][c].state := ERRORED;
        clear_fields(s, c);
      endif;
    endfor;
    next_new[s] := NUM_CMDS;
  endfor;
end;

-- Turn the discarded commands into a replay with the original spacing
procedure start_replay();
begin
  for s: subch_t do
    for c: cmd_t do
      if buffer[s][c].state = ISSUED then
        if in_window(buffer[s][c].age, buffer[s][c].slot) then
          assert dram_next[s] <= c "a command in the replay window already reached the DRAM";
          buffer[s][c].state := PENDING;
          buffer[s][c].due := bad_age - buffer[s][c].age;
          undefine buffer[s][c].age;
          undefine buffer[s][c].replayed;
        else
          assert dram_next[s] > c "a command before the window never reached the DRAM";
        endif;
      elsif buffer[s][c].state = PENDING then
        buffer[s][c].due := buffer[s][c].due + bad_age;
      endif;
    endfor;
  endfor;
  rcd_discard := false;
  stopping := false;
  undefine stop_count;
  undefine bad_age;
  undefine bad_slot;
  replay_active := true;
end;

-- Pass one command through the RCD to the DRAM
procedure deliver(s: subch_t; c: cmd_t);
begin
  assert dram_next[s] >= c "command duplicated at the DRAM";
  assert dram_next[s] <= c "command lost before the DRAM";
  dram_next[s] := dram_next[s] + 1;
end;

procedure rcd_slot(slot: slot_t; issued: subch_flags_t; which: subch_cmds_t; fault_pick: fault_pick_t);
var
  bad_here: boolean;
begin
  bad_here := false;
  for s: subch_t do
    if issued[s] & !rcd_discard & fault_pick = 1 + slot * NUM_SUBCH + s then
      bad_here := true;
    endif;
  endfor;

  for s: subch_t do
    if issued[s] then
      if rcd_discard then
        -- dropped until the clear word
      elsif fault_pick = 1 + slot * NUM_SUBCH + s then
        rcd_discard := true;
        alert_pending := true;
        alert_count := ALERT_LATENCY;
        bad_age := 0;
        bad_slot := slot;
        faults := faults + 1;
      elsif bad_here & SAME_PHASE_DISCARD then
        -- dropped with the bad command of its phase
      else
        deliver(s, which[s]);
      endif;
    endif;
  endfor;
end;

procedure age_buffer();
var
  replay_left: boolean;
  replayed_left: boolean;
begin
  replay_left := false;
  replayed_left := false;
  for s: subch_t do
    for c: cmd_t do
      if buffer[s][c].state = ISSUED then
        if buffer[s][c].age + 1 >= ack_age() then
          buffer[s][c].state := ACKED;
          clear_fields(s, c);
        else
          buffer[s][c].age := buffer[s][c].age + 1;
          if buffer[s][c].replayed then
            replayed_left := true;
          endif;
        endif;
      elsif buffer[s][c].state = PENDING then
        buffer[s][c].due := buffer[s][c].due - 1;
        replay_left := true;
      endif;
    endfor;
  endfor;

  if alert_pending then
    if alert_count > 0 then
      alert_count := alert_count - 1;
    endif;
  endif;
  if alert_pending | stopping then
    bad_age := bad_age + 1;
  endif;
  if stopping then
    stop_count := stop_count - 1;
  endif;
  if !replay_left then
    replay_active := false;
  endif;

  -- A replay is complete when its last command is acknowledged
  if !replay_active & !stopping & !alert_pending & !replayed_left then
    fails := 0;
  endif;
end;

procedure issue(s: subch_t; c: cmd_t; slot: slot_t; replay: boolean);
begin
  buffer[s][c].state := ISSUED;
  buffer[s][c].age := 0;
  buffer[s][c].slot := slot;
  buffer[s][c].replayed := replay;
  undefine buffer[s][c].due;
end;

-- One controller cycle: ALERT handling, issue, the RCD and ageing
procedure cycle(patterns: patterns_t; fault_pick: fault_pick_t);
var
  issued: array [slot_t] of subch_flags_t;
  which: array [slot_t] of subch_cmds_t;
begin
  for s: subch_t do
    for slot: slot_t do
      issued[slot][s] := false;
      undefine which[slot][s];
    endfor;
  endfor;

  -- Take the ALERT in
  if alert_pending & alert_count = 0 then
    alert_pending := false;
    undefine alert_count;
    if fails + 1 >= MAX_FAILS then
      fail_block();
      return;
    endif;
    fails := fails + 1;
    stopping := true;
    stop_count := STOP_DEPTH;
  endif;
  if stopping & stop_count = 0 then
    start_replay();
  endif;

  -- Pick this cycle's commands
  if replay_active then
    for s: subch_t do
      for c: cmd_t do
        if buffer[s][c].state = PENDING then
          if buffer[s][c].due = 0 then
            issued[buffer[s][c].slot][s] := true;
            which[buffer[s][c].slot][s] := c;
            issue(s, c, buffer[s][c].slot, true);
          endif;
        endif;
      endfor;
    endfor;
  else
    for s: subch_t do
      for slot: slot_t do
        if (patterns[s] / (slot + 1)) % 2 = 1 then
          issued[slot][s] := true;
          which[slot][s] := next_new[s];
          issue(s, next_new[s], slot, false);
          next_new[s] := next_new[s] + 1;
        endif;
      endfor;
    endfor;
  endif;

  -- Pass the slots through the RCD in time order
  for slot: slot_t do
    rcd_slot(slot, issued[slot], which[slot], fault_pick);
  endfor;

  age_buffer();
end;

function pattern_fits(s: subch_t; pattern: pattern_t): boolean;
var
  wanted: 0..2;
begin
  wanted := pattern % 2 + pattern / 2;
  return next_new[s] + wanted <= NUM_CMDS;
end;

function fault_fits(patterns: patterns_t; fault_pick: fault_pick_t): boolean;
var
  slot: slot_t;
  s: subch_t;
begin
  if fault_pick = 0 then
    return true;
  endif;
  if faults >= MAX_FAULTS | rcd_discard then
    return false;
  endif;
  slot := (fault_pick - 1) / NUM_SUBCH;
  s := (fault_pick - 1) % NUM_SUBCH;
  if replay_active then
    -- Only a command replayed this cycle can be hit
    for c: cmd_t do
      if buffer[s][c].state = PENDING then
        if buffer[s][c].due = 0 & buffer[s][c].slot = slot then
          return true;
        endif;
      endif;
    endfor;
    return false;
  else
    return (patterns[s] / (slot + 1)) % 2 = 1;
  endif;
end;

function both(pattern_a: pattern_t; pattern_b: pattern_t): patterns_t;
var
  patterns: patterns_t;
begin
  patterns[0] := pattern_a;
  patterns[1] := pattern_b;
  return patterns;
end;

ruleset pattern_a: pattern_t; pattern_b: pattern_t; fault_pick: fault_pick_t do
  rule "new commands"
    !failed & !finished() & !replay_active
    & pattern_fits(0, pattern_a) & pattern_fits(1, pattern_b)
    & fault_fits(both(pattern_a, pattern_b), fault_pick)
  ==>
  begin
    cycle(both(pattern_a, pattern_b), fault_pick);
  endrule;
endruleset;

ruleset fault_pick: fault_pick_t do
  rule "replay"
    !failed & replay_active & fault_fits(both(0, 0), fault_pick)
  ==>
  begin
    cycle(both(0, 0), fault_pick);
  endrule;
endruleset;

rule "idle when finished"
  finished()
==>
begin
end;

startstate "reset"
begin
  for s: subch_t do
    for c: cmd_t do
      buffer[s][c].state := WAITING;
      clear_fields(s, c);
    endfor;
    next_new[s] := 0;
    dram_next[s] := 0;
  endfor;
  rcd_discard := false;
  alert_pending := false;
  undefine alert_count;
  undefine bad_age;
  undefine bad_slot;
  faults := 0;
  stopping := false;
  undefine stop_count;
  replay_active := false;
  fails := 0;
  failed := false;
end;

invariant "an acknowledged command reached the DRAM"
  forall s: subch_t do
    forall c: cmd_t do
      buffer[s][c].state = ACKED -> dram_next[s] > c
    endforall
  endforall;

invariant "a stopped block issues nothing more"
  failed -> !replay_active & !stopping;

liveness "every request completes"
  finished();
