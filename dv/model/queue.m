-- Transaction queue entry life cycle

const
  NUM_ENTRIES: 3;
  NUM_ACCESSES: 5;            -- accesses admitted in one run, all to one line
  MERGE_LINES: 1;
  ECC_EVENTS: 1;              -- corrected or uncorrectable reads in one run

  -- Protocol choices; the checker finds a fault when one of these is flipped
  EXCLUDE_FREEING: true;      -- an entry freed in this cycle takes no part in the compare
  ADMIT_BYPASS: true;         -- the compare also sees the line in the second admission stage
  BROADCAST_TO_ADMIT: true;   -- a free also clears the wait of the line in the second admission stage
  FREE_AT_LATER: true;        -- a write is freed at the later of acknowledgement and read-out
  FREE_COOLING: true;         -- a freed index stays out of the free list for one cycle

type
  entry_t: scalarset(NUM_ENTRIES);
  seq_t: 1..NUM_ACCESSES;
  count_t: 0..NUM_ACCESSES;
  fifo_count_t: 0..NUM_ENTRIES;
  fifo_index_t: 0..NUM_ENTRIES-1;
  byte_t: 0..NUM_ACCESSES;    -- a line is two bytes; a write stores its own number

  line_t: record
    low: byte_t;
    high: byte_t;
  end;

  kind_t: enum {READ, WRITE, PARTIAL, MERGED, WRITE_BACK};
  admit_kind_t: enum {ADMIT_READ, ADMIT_WRITE, ADMIT_PARTIAL};
  stage_t: enum {IDLE, READY, READ_FLIGHT, FILL, WRITE_FLIGHT};
  ecc_t: enum {CLEAN, CORRECTED, UNCORRECTABLE};

  entry_rec_t: record
    stage: stage_t;
    kind: kind_t;
    seq: seq_t;
    waits: boolean;
    wait_on: entry_t;
    expected: line_t;         -- what a read must return
    acked: boolean;
    read_out: boolean;
    retried: boolean;
    merge: boolean;           -- holds a merge-buffer line
    cooling: boolean;
  end;

  admit_rec_t: record
    valid: boolean;
    index: entry_t;
    kind: kind_t;
    seq: seq_t;
    waits: boolean;
    wait_on: entry_t;
    expected: line_t;
    data: line_t;
  end;

  flags_t: array [entry_t] of boolean;
  seqs_t: array [entry_t] of count_t;

  fifo_t: record
    count: fifo_count_t;
    slots: array [fifo_index_t] of entry_t;
  end;

var
  queue: array [entry_t] of entry_rec_t;
  write_buffer: array [entry_t] of line_t;
  merge_buffer: array [entry_t] of line_t;
  merge_used: 0..MERGE_LINES;
  second_stage: admit_rec_t;  -- line in the second admission stage
  read_fifo: fifo_t;          -- reads in flight, returned in issue order
  ack_fifo: fifo_t;           -- writes awaiting acknowledgement, in issue order
  egress_fifo: fifo_t;        -- writes awaiting read-out of their data, in issue order
  egress_merged: array [fifo_index_t] of boolean;
  dram: line_t;
  reference: line_t;          -- the line after every admitted access, in order
  admitted: count_t;
  completed: count_t;
  ecc_left: 0..ECC_EVENTS;

procedure push(var fifo: fifo_t; e: entry_t);
begin
  fifo.slots[fifo.count] := e;
  fifo.count := fifo.count + 1;
end;

procedure pop(var fifo: fifo_t);
begin
  for i: fifo_index_t do
    if i + 1 < fifo.count then
      fifo.slots[i] := fifo.slots[i + 1];
    endif;
  endfor;
  fifo.count := fifo.count - 1;
  undefine fifo.slots[fifo.count];
end;

procedure pop_egress();
begin
  for i: fifo_index_t do
    if i + 1 < egress_fifo.count then
      egress_merged[i] := egress_merged[i + 1];
    endif;
  endfor;
  undefine egress_merged[egress_fifo.count - 1];
  pop(egress_fifo);
end;

function entry_valid(e: entry_t): boolean;
begin
  return queue[e].stage != IDLE;
end;

function allocatable(e: entry_t): boolean;
begin
  if entry_valid(e) then
    return false;
  endif;
  if second_stage.valid then
    if second_stage.index = e then
      return false;
    endif;
  endif;
  return !(FREE_COOLING & queue[e].cooling);
end;

function write_done(e: entry_t): boolean;
begin
  if FREE_AT_LATER then
    return queue[e].acked & queue[e].read_out;
  else
    return queue[e].acked;
  endif;
end;

function can_issue(e: entry_t): boolean;
begin
  if queue[e].stage != READY | queue[e].waits then
    return false;
  endif;
  if queue[e].kind = PARTIAL & !queue[e].merge then
    return merge_used < MERGE_LINES;
  endif;
  return true;
end;

procedure clear_second_stage();
begin
  undefine second_stage;
  second_stage.valid := false;
end;

-- Free an entry, check the order and broadcast the free
procedure free_entry(e: entry_t);
begin
  assert queue[e].seq = completed + 1 "accesses to one line completed out of admission order";
  completed := completed + 1;
  if queue[e].merge then
    merge_used := merge_used - 1;
  endif;
  undefine queue[e];
  queue[e].stage := IDLE;
  queue[e].cooling := true;

  for other: entry_t do
    if queue[other].stage != IDLE then
      if queue[other].waits then
        if queue[other].wait_on = e then
          queue[other].waits := false;
          undefine queue[other].wait_on;
        endif;
      endif;
    endif;
  endfor;
  if BROADCAST_TO_ADMIT & second_stage.valid then
    if second_stage.waits then
      if second_stage.wait_on = e then
        second_stage.waits := false;
        undefine second_stage.wait_on;
      endif;
    endif;
  endif;
end;

-- Return the oldest read's data through the decoder
procedure read_return(ecc: ecc_t);
var
  e: entry_t;
begin
  e := read_fifo.slots[0];
  pop(read_fifo);
  assert queue[e].stage = READ_FLIGHT "read data for an entry that is not reading";
  if ecc = UNCORRECTABLE & !queue[e].retried then
    queue[e].retried := true;
    queue[e].stage := READY;
    ecc_left := ecc_left - 1;
    return;
  endif;
  if ecc != CLEAN then
    ecc_left := ecc_left - 1;
  endif;

  if queue[e].kind = READ then
    assert dram = queue[e].expected "a read returned data of the wrong write";
    if ecc = CORRECTED then
      queue[e].kind := WRITE_BACK;
      queue[e].stage := FILL;
      write_buffer[e] := dram;
    else
      free_entry(e);
    endif;
  else
    -- Merge the old line under the byte mask
    merge_buffer[e].low := write_buffer[e].low;
    merge_buffer[e].high := dram.high;
    queue[e].kind := MERGED;
    queue[e].stage := READY;
  endif;
end;

-- Read the oldest write's data out of its buffer towards the DRAM
procedure read_out();
var
  e: entry_t;
begin
  e := egress_fifo.slots[0];
  if egress_merged[0] then
    dram := merge_buffer[e];
  else
    dram := write_buffer[e];
  endif;
  if queue[e].stage = WRITE_FLIGHT then
    queue[e].read_out := true;
  endif;
  pop_egress();
end;

procedure acknowledge();
var
  e: entry_t;
begin
  e := ack_fifo.slots[0];
  pop(ack_fifo);
  if queue[e].stage = WRITE_FLIGHT then
    queue[e].acked := true;
  endif;
end;

procedure issue(e: entry_t);
begin
  if queue[e].kind = READ | queue[e].kind = PARTIAL then
    if queue[e].kind = PARTIAL & !queue[e].merge then
      queue[e].merge := true;
      merge_used := merge_used + 1;
    endif;
    queue[e].stage := READ_FLIGHT;
    push(read_fifo, e);
  else
    queue[e].stage := WRITE_FLIGHT;
    queue[e].acked := false;
    queue[e].read_out := false;
    egress_merged[egress_fifo.count] := queue[e].kind = MERGED;
    push(egress_fifo, e);
    push(ack_fifo, e);
  endif;
end;

-- Admission stage one: compare against older entries and reserve an index
procedure admit_first(var line: admit_rec_t; kind: admit_kind_t; index: entry_t; was_valid: flags_t;
                      seq_of: seqs_t);
var
  youngest: count_t;
begin
  admitted := admitted + 1;
  undefine line;
  line.valid := true;
  line.index := index;
  line.seq := admitted;
  line.waits := false;

  youngest := 0;
  for e: entry_t do
    if entry_valid(e) | (!EXCLUDE_FREEING & was_valid[e]) then
      if seq_of[e] > youngest then
        youngest := seq_of[e];
        line.waits := true;
        line.wait_on := e;
      endif;
    endif;
  endfor;

  switch kind
  case ADMIT_READ:
    line.kind := READ;
    line.expected := reference;
  case ADMIT_WRITE:
    line.kind := WRITE;
    line.data.low := admitted;
    line.data.high := admitted;
    reference := line.data;
  case ADMIT_PARTIAL:
    line.kind := PARTIAL;
    line.data.low := admitted;
    line.data.high := 0;
    reference.low := admitted;
  endswitch;
end;

-- Admission stage two: write the entry and its data
procedure admit_second();
var
  e: entry_t;
begin
  e := second_stage.index;
  undefine queue[e];
  queue[e].stage := READY;
  queue[e].kind := second_stage.kind;
  queue[e].seq := second_stage.seq;
  queue[e].waits := second_stage.waits;
  if second_stage.waits then
    queue[e].wait_on := second_stage.wait_on;
  endif;
  if second_stage.kind = READ then
    queue[e].expected := second_stage.expected;
  else
    write_buffer[e] := second_stage.data;
  endif;
  queue[e].retried := false;
  queue[e].merge := false;
  queue[e].cooling := false;
end;

-- One cycle of the queue
procedure cycle(admit: boolean; kind: admit_kind_t; index: entry_t; pick: boolean; picked: entry_t;
                ecc: ecc_t; read_fires: boolean; ack_fires: boolean; egress_fires: boolean);
var
  freeing: flags_t;
  was_valid: flags_t;
  seq_of: seqs_t;
  line: admit_rec_t;
begin
  -- Find the frees due at the start of the cycle
  for e: entry_t do
    was_valid[e] := entry_valid(e);
    if queue[e].stage = IDLE then
      queue[e].cooling := false;
      freeing[e] := false;
      seq_of[e] := 0;
    else
      freeing[e] := queue[e].stage = WRITE_FLIGHT & write_done(e);
      seq_of[e] := queue[e].seq;
    endif;
  endfor;

  -- Free finished writes and broadcast
  for e: entry_t do
    if freeing[e] then
      free_entry(e);
    elsif queue[e].stage = FILL then
      queue[e].stage := READY;
    endif;
  endfor;

  -- Return read data, read write data out, acknowledge
  if read_fires then
    read_return(ecc);
  endif;
  if egress_fires then
    read_out();
  endif;
  if ack_fires then
    acknowledge();
  endif;

  -- Issue the picked column command
  if pick then
    issue(picked);
  endif;

  -- Stage one: compare against the queue, and the older line in stage two
  if admit then
    admit_first(line, kind, index, was_valid, seq_of);
    if ADMIT_BYPASS & second_stage.valid then
      line.waits := true;
      line.wait_on := second_stage.index;
    endif;
  endif;

  -- Stage two: enter the queue
  if second_stage.valid then
    admit_second();
  endif;
  if admit then
    second_stage := line;
  else
    clear_second_stage();
  endif;
end;

function can_admit(index: entry_t): boolean;
begin
  return admitted < NUM_ACCESSES & allocatable(index);
end;

function events_allowed(ecc: ecc_t; read_fires: boolean; ack_fires: boolean; egress_fires: boolean): boolean;
begin
  if read_fires & read_fifo.count = 0 then
    return false;
  endif;
  if ack_fires & ack_fifo.count = 0 then
    return false;
  endif;
  if egress_fires & egress_fifo.count = 0 then
    return false;
  endif;
  return ecc = CLEAN | (ecc_left > 0 & read_fires);
end;

ruleset kind: admit_kind_t; index: entry_t; picked: entry_t; ecc: ecc_t;
        read_fires: boolean; ack_fires: boolean; egress_fires: boolean do
  rule "admit and issue"
    can_admit(index) & can_issue(picked) & events_allowed(ecc, read_fires, ack_fires, egress_fires)
  ==>
  begin
    cycle(true, kind, index, true, picked, ecc, read_fires, ack_fires, egress_fires);
  endrule;
endruleset;

ruleset kind: admit_kind_t; index: entry_t; ecc: ecc_t;
        read_fires: boolean; ack_fires: boolean; egress_fires: boolean do
  rule "admit"
    can_admit(index) & events_allowed(ecc, read_fires, ack_fires, egress_fires)
  ==>
  begin
    cycle(true, kind, index, false, index, ecc, read_fires, ack_fires, egress_fires);
  endrule;
endruleset;

ruleset picked: entry_t; ecc: ecc_t; read_fires: boolean; ack_fires: boolean; egress_fires: boolean do
  rule "issue"
    can_issue(picked) & events_allowed(ecc, read_fires, ack_fires, egress_fires)
  ==>
  begin
    cycle(false, ADMIT_READ, picked, true, picked, ecc, read_fires, ack_fires, egress_fires);
  endrule;
endruleset;

ruleset anyone: entry_t; ecc: ecc_t; read_fires: boolean; ack_fires: boolean; egress_fires: boolean do
  rule "wait"
    completed < NUM_ACCESSES & events_allowed(ecc, read_fires, ack_fires, egress_fires)
  ==>
  begin
    cycle(false, ADMIT_READ, anyone, false, anyone, ecc, read_fires, ack_fires, egress_fires);
  endrule;
endruleset;

rule "all accesses done"
  completed = NUM_ACCESSES
==>
begin
end;

startstate "reset"
begin
  for e: entry_t do
    undefine queue[e];
    queue[e].stage := IDLE;
    queue[e].cooling := false;
    undefine write_buffer[e];
    undefine merge_buffer[e];
  endfor;
  merge_used := 0;
  clear_second_stage();
  undefine read_fifo;
  read_fifo.count := 0;
  undefine ack_fifo;
  ack_fifo.count := 0;
  undefine egress_fifo;
  egress_fifo.count := 0;
  undefine egress_merged;
  dram.low := 0;
  dram.high := 0;
  reference := dram;
  admitted := 0;
  completed := 0;
  ecc_left := ECC_EVENTS;
end;

invariant "the line holds the last write once every access is done"
  completed = NUM_ACCESSES -> dram = reference;

invariant "merge-buffer lines are counted"
  merge_used <= MERGE_LINES;

liveness "every access completes"
  completed = NUM_ACCESSES;
