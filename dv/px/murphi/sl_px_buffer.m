-- SIZE AND CONFIGURATION
const
  GROUPS: 1;
  SLOTS: 4;                     -- records per group memory
  POINTER_MOD: 2 * SLOTS;       -- address and wrap bit
  DRAIN: 1;
  WINDOW: 1;
  LATENCY: 5;
  ARRIVALS: 2;                  -- records offered per group and crossing
  WRITE_CROSSINGS: 2;           -- a record taken in crossing x is written by the end of x + 2
  QUEUE_DEPTH: 2;
  RUNS: 1;
  RUN_MAX: 1;
  EVENT_MOD: 1;
  LOG_DEPTH: (QUEUE_DEPTH + RUNS) * RUN_MAX + 1;
  LOST_FLAGS: 0;                -- 1 adds the HITS_LOST path
  OLD: LATENCY + 2;             -- ages and since() saturate here

type
  group_t: 0..GROUPS - 1;
  pointer_t: 0..POINTER_MOD - 1;
  row_index_t: 0..OLD;          -- crossings ago
  open_age_t: 0..DRAIN + 1;
  age_t: 0..OLD;
  fill_t: 0..ARRIVALS;
  count_t: 0..SLOTS;
  event_t: 0..EVENT_MOD - 1;
  run_size_t: 1..RUN_MAX;
  log_index_t: 0..LOG_DEPTH - 1;
  kind_t: enum { QUEUED, SKIPPED };
  command_t: enum { IDLE, TRIGGER, RESYNC, COUNTER_RESET };

  lane_t: record
    reserved: pointer_t;
    written: pointer_t;
    closed: pointer_t;
    freed: pointer_t;
    fifo: array [0..WRITE_CROSSINGS] of fill_t;   -- unwritten records by crossings since acceptance
    offered: 0..ARRIVALS;
    count: array [open_age_t] of count_t;
    lost: array [open_age_t] of boolean;
    last_open: boolean;
    last_age: 0..DRAIN;
    age: array [0..SLOTS - 1] of age_t;           -- ghost, age of each held record
    freed_age: age_t;                             -- ghost, age of the last freed record
    dropped_full: array [row_index_t] of boolean; -- ghost
  end;

  row_t: record
    stop: array [group_t] of pointer_t;
    lost: array [group_t] of boolean;
  end;

  entry_t: record
    skipped: boolean;
    number: event_t;
    size: run_size_t;
    start: array [group_t] of pointer_t;
    stop: array [group_t] of pointer_t;
    hits_lost: boolean;
    no_data: boolean;
  end;

  run_t: record
    first: event_t;
    size: run_size_t;
    open: boolean;
  end;

var
  since: 0..OLD;
  events: event_t;
  lane: array [group_t] of lane_t;
  table: array [row_index_t] of row_t;
  queue: array [0..QUEUE_DEPTH - 1] of entry_t;
  queued: 0..QUEUE_DEPTH;
  skip: array [0..RUNS - 1] of run_t;
  skip_runs: 0..RUNS;
  trigger_pending: boolean;
  trigger_number: event_t;
  crossing_work: boolean;
  logged: 0..LOG_DEPTH;                         -- ghost trigger log
  log_kind: array [log_index_t] of kind_t;
  log_number: array [log_index_t] of event_t;

-- POINTER ARITHMETIC
function distance(from: pointer_t; upto: pointer_t): pointer_t;
begin
  return (upto + POINTER_MOD - from) % POINTER_MOD;
end;

function next(p: pointer_t): pointer_t;
begin
  return (p + 1) % POINTER_MOD;
end;

function within(p: pointer_t; from: pointer_t; upto: pointer_t): boolean;
begin
  return distance(from, p) < distance(from, upto);
end;

function fill(g: group_t): 0..(WRITE_CROSSINGS + 1) * ARRIVALS;
var total: 0..(WRITE_CROSSINGS + 1) * ARRIVALS;
begin
  total := 0;
  for i: 0..WRITE_CROSSINGS do total := total + lane[g].fifo[i]; end;
  return total;
end;

-- TABLE ACCESS
-- A row j crossings back is read only if it has been written since the
-- start. Stale rows are undefined, so reading one is an error.
function row_written(j: row_index_t): boolean;
begin
  assert j >= DRAIN + 2 "table row read before its closing write";
  return since >= j;
end;

function row_stop(j: row_index_t; g: group_t): pointer_t;
begin
  if row_written(j) then
    return table[j].stop[g];
  end;
  return 0;
end;

-- Free value with an empty queue: the start of a trigger captured now
function empty_free(g: group_t): pointer_t;
begin
  return row_stop(LATENCY + 2, g);
end;

-- GHOST TRIGGER LOG
procedure log_pop();
begin
  for i: log_index_t do
    if i + 1 < logged then
      if isundefined(log_kind[i + 1]) then
        undefine log_kind[i];
      else
        log_kind[i] := log_kind[i + 1];
      end;
      log_number[i] := log_number[i + 1];
    end;
  end;
  logged := logged - 1;
  undefine log_kind[logged];
  undefine log_number[logged];
end;

procedure emit(kind: kind_t; number: event_t);
begin
  assert logged > 0 "event without a trigger";
  assert log_kind[0] = kind "event of the wrong kind";
  assert log_number[0] = number "event out of order";
  log_pop();
end;

-- FREE POINTER
-- Only pointer differences matter, so every pointer of a group is moved to
-- put its free pointer at 0, so that rotated states are stored once.
function shifted(p: pointer_t; offset: pointer_t): pointer_t;
begin
  return (p + POINTER_MOD - offset) % POINTER_MOD;
end;

procedure rebase(g: group_t);
var
  offset: pointer_t;
  age: array [0..SLOTS - 1] of age_t;
begin
  alias l: lane[g] do
    offset := l.freed;
    l.reserved := shifted(l.reserved, offset);
    l.written := shifted(l.written, offset);
    l.closed := shifted(l.closed, offset);
    l.freed := 0;
    for j: row_index_t do
      if !isundefined(table[j].stop[g]) then
        table[j].stop[g] := shifted(table[j].stop[g], offset);
      end;
    end;
    for i: 0..QUEUE_DEPTH - 1 do
      if i < queued then
        queue[i].start[g] := shifted(queue[i].start[g], offset);
        if !queue[i].skipped then
          queue[i].stop[g] := shifted(queue[i].stop[g], offset);
        end;
      end;
    end;
    undefine age;
    for k: 0..SLOTS - 1 do
      if !isundefined(l.age[(k + offset) % SLOTS]) then
        age[k] := l.age[(k + offset) % SLOTS];
      end;
    end;
    l.age := age;
  end;
end;

procedure set_free(g: group_t; value: pointer_t);
begin
  alias l: lane[g] do
    assert distance(l.freed, value) <= distance(l.freed, l.closed) "free pointer moved backwards or past the closing pointer";
    for i: 0..QUEUE_DEPTH - 1 do
      if i < queued then
        assert distance(value, queue[i].start[g]) <= distance(value, l.reserved) "free pointer passed a queued event";
      end;
    end;
    if value != l.freed then
      l.freed_age := l.age[(value + POINTER_MOD - 1) % SLOTS];
      while l.freed != value do
        undefine l.age[l.freed % SLOTS];
        l.freed := next(l.freed);
      end;
      rebase(g);
    end;
  end;
end;

procedure free_all();
begin
  for g: group_t do
    if queued > 0 then
      set_free(g, queue[0].start[g]);
    else
      set_free(g, empty_free(g));
    end;
  end;
end;

-- READOUT
procedure pop();
begin
  for i: 0..QUEUE_DEPTH - 2 do
    if i + 1 < queued then queue[i] := queue[i + 1]; end;
  end;
  undefine queue[queued - 1];
  queued := queued - 1;
  free_all();
end;

-- RESTART
procedure restart();
begin
  since := 0;
  events := 0;
  undefine queue;
  queued := 0;
  undefine skip;
  skip_runs := 0;
  trigger_pending := false;
  undefine trigger_number;
  undefine table;
  undefine log_kind;
  undefine log_number;
  logged := 0;
  for g: group_t do
    alias l: lane[g] do
      l.reserved := 0;
      l.written := 0;
      l.closed := 0;
      l.freed := 0;
      for i: 0..WRITE_CROSSINGS do l.fifo[i] := 0; end;
      l.offered := 0;
      for a: open_age_t do
        l.count[a] := 0;
        l.lost[a] := false;
      end;
      l.last_open := false;
      undefine l.last_age;
      undefine l.age;
      undefine l.freed_age;
      for j: row_index_t do l.dropped_full[j] := false; end;
    end;
  end;
end;

startstate "first slot"
begin
  crossing_work := false;
  restart();
end;

-- CROSSING
-- The command is decoded in cycle 7 of the crossing that ends here, and its
-- effects start in the next one. The writer is as late as it may be, which
-- is the worst case for the readout.
ruleset command: command_t do
  rule "crossing"
    !crossing_work
  ==>
  var shift: 0..WRITE_CROSSINGS;
  begin
    trigger_pending := false;
    undefine trigger_number;
    if command = TRIGGER then
      trigger_pending := true;
      trigger_number := events;
      log_number[logged] := events;
      logged := logged + 1;
      events := (events + 1) % EVENT_MOD;
    elsif command = COUNTER_RESET then
      cover "COUNTER_RESET closes a run" RUN_MAX = 1 | (skip_runs > 0 & skip[skip_runs - 1].open);
      events := 0;
      if skip_runs > 0 then
        skip[skip_runs - 1].open := false;
      end;
    end;

    if command = RESYNC then
      cover "RESYNC with events and unwritten records" queued > 0 & exists g: group_t do lane[g].written != lane[g].reserved end;
      restart();
    else
      if since < OLD then since := since + 1; end;

      -- rows, counts and ages move one crossing back
      for j := OLD to 1 by -1 do
        table[j] := table[j - 1];
      end;
      undefine table[0];
      for g: group_t do
        alias l: lane[g] do
          for p := 0 to POINTER_MOD - 1 do
            if within(p, l.freed, l.reserved) & l.age[p % SLOTS] < OLD then
              l.age[p % SLOTS] := l.age[p % SLOTS] + 1;
            end;
          end;
          if !isundefined(l.freed_age) then
            if l.freed_age < OLD then l.freed_age := l.freed_age + 1; end;
          end;
          for j := OLD to 1 by -1 do
            l.dropped_full[j] := l.dropped_full[j - 1];
          end;
          l.dropped_full[0] := false;
          assert l.count[DRAIN + 1] = 0 & !l.lost[DRAIN + 1] "count entry reused before it was cleared";
          for a := DRAIN + 1 to 1 by -1 do
            l.count[a] := l.count[a - 1];
            l.lost[a] := l.lost[a - 1];
          end;
          l.count[0] := 0;
          l.lost[0] := false;
          if l.last_open then
            if l.last_age = DRAIN then
              l.last_open := false;
              undefine l.last_age;
            else
              l.last_age := l.last_age + 1;
            end;
          end;
          l.written := (l.written + l.fifo[WRITE_CROSSINGS]) % POINTER_MOD;
          shift := WRITE_CROSSINGS;
          while shift > 0 do
            l.fifo[shift] := l.fifo[shift - 1];
            shift := shift - 1;
          end;
          l.fifo[0] := 0;
          l.offered := 0;
        end;
      end;
    end;

    -- closing of crossing c - DRAIN - 1, row written in cycle 6
    if since > DRAIN then
      for g: group_t do
        alias l: lane[g] do
          cover "crossing closed with two records" SLOTS = 1 | (ARRIVALS = 1 & DRAIN = 0) | l.count[DRAIN + 1] >= 2;
          l.closed := (l.closed + l.count[DRAIN + 1]) % POINTER_MOD;
          table[DRAIN + 1].stop[g] := l.closed;
          table[DRAIN + 1].lost[g] := l.lost[DRAIN + 1];
          l.count[DRAIN + 1] := 0;
          l.lost[DRAIN + 1] := false;
          assert distance(l.freed, l.closed) <= distance(l.freed, l.reserved) "closing pointer passed the reservation pointer";
          if l.closed != l.freed then
            assert l.age[(l.closed + POINTER_MOD - 1) % SLOTS] > DRAIN "closing pointer short of a closed record";
          elsif !isundefined(l.freed_age) then
            assert l.freed_age > DRAIN "closing pointer short of a freed record";
          end;
          if l.closed != l.reserved then
            assert l.age[l.closed % SLOTS] <= DRAIN "closing pointer past an open record";
          end;
        end;
      end;
    end;

    if queued = 0 then
      free_all();
    end;
    crossing_work := true;
  end;
end;

-- SKIP RUN AND TRIGGER CAPTURE
-- Rows are read in cycles 0 to 5 of the crossing after the decode. The
-- readout may pop before or after this step.
rule "capture"
  crossing_work
==>
var
  start: pointer_t;
  stop: pointer_t;
  p: pointer_t;
  expected_lost: boolean;
  i: 0..RUNS;
begin
  crossing_work := false;

  cover "run and trigger meet for the last entry" queued = QUEUE_DEPTH - 1 & skip_runs > 0 & trigger_pending;
  if queued < QUEUE_DEPTH & skip_runs > 0 then
    queue[queued].skipped := true;
    queue[queued].number := skip[0].first;
    queue[queued].size := skip[0].size;
    for g: group_t do
      queue[queued].start[g] := empty_free(g);
    end;
    queued := queued + 1;
    i := 0;
    while i + 1 < skip_runs do
      skip[i] := skip[i + 1];
      i := i + 1;
    end;
    undefine skip[skip_runs - 1];
    skip_runs := skip_runs - 1;
  end;

  if trigger_pending then
    trigger_pending := false;
    if queued < QUEUE_DEPTH & skip_runs = 0 then
      log_kind[logged - 1] := QUEUED;
      alias e: queue[queued] do
        e.skipped := false;
        e.number := trigger_number;
        e.no_data := since <= LATENCY;
        e.hits_lost := false;
        expected_lost := false;
        for g: group_t do
          alias l: lane[g] do
            start := row_stop(LATENCY + 2, g);
            stop := row_stop(LATENCY + 2 - WINDOW, g);
            for j := LATENCY + 2 - WINDOW to LATENCY + 1 do
              if row_written(j) then
                if table[j].lost[g] then e.hits_lost := true; end;
              end;
              if l.dropped_full[j] then expected_lost := true; end;
            end;

            -- exactly the window's records
            assert distance(l.freed, start) <= distance(l.freed, stop) & distance(l.freed, stop) <= distance(l.freed, l.closed) "event range outside the held records";
            p := start;
            while p != stop do
              assert l.age[p % SLOTS] >= LATENCY + 2 - WINDOW & l.age[p % SLOTS] <= LATENCY + 1 "event holds a record outside its window";
              p := next(p);
            end;
            if start != l.freed then
              assert l.age[(start + POINTER_MOD - 1) % SLOTS] > LATENCY + 1 "event misses a record at its start";
            elsif !isundefined(l.freed_age) then
              assert l.freed_age > LATENCY + 1 "record of the window freed before its event";
            end;
            if stop != l.reserved then
              assert l.age[stop % SLOTS] < LATENCY + 2 - WINDOW "event misses a record at its end";
            end;
            e.start[g] := start;
            e.stop[g] := stop;
          end;
        end;
        assert e.hits_lost = expected_lost "HITS_LOST flag wrong";
        cover "HITS_LOST" LOST_FLAGS = 0 | e.hits_lost;
        cover "NO_DATA" e.no_data;
        cover "window begins at the start" since = LATENCY + 1;
        cover "event with records on both sides" SLOTS < 3 | exists g: group_t do
          e.start[g] != e.stop[g] & e.start[g] != lane[g].freed & e.stop[g] != lane[g].reserved end;
        undefine e.size;
      end;
      queued := queued + 1;
    else
      cover "skip run extended" RUN_MAX = 1 | (skip_runs > 0 & skip[skip_runs - 1].open);
      if skip_runs > 0 & skip[skip_runs - 1].open then
        alias r: skip[skip_runs - 1] do
          assert (r.first + r.size) % EVENT_MOD = trigger_number "skip run not contiguous";
          r.size := r.size + 1;
          if r.size = RUN_MAX then r.open := false; end;
        end;
        log_kind[logged - 1] := SKIPPED;
      elsif skip_runs < RUNS then
        cover "trigger skipped" true;
        skip[skip_runs].first := trigger_number;
        skip[skip_runs].size := 1;
        skip[skip_runs].open := RUN_MAX > 1;
        skip_runs := skip_runs + 1;
        log_kind[logged - 1] := SKIPPED;
      else
        cover "trigger lost" true;
        logged := logged - 1;
        undefine log_number[logged];
      end;
    end;
    undefine trigger_number;
  end;
end;

-- DRAIN PORTS
-- A drain offers a record of age 0 to DRAIN + 1. Records dropped as late or
-- out of order change nothing, so only the others count against the rate.
ruleset g: group_t; a: 0..DRAIN + 1 do
  rule "record"
    !crossing_work
  ==>
  var
    hole: pointer_t;
  begin
    alias l: lane[g] do
      cover "record late" a > DRAIN;
      cover "record out of order" DRAIN = 0 | (a <= DRAIN & a <= since & l.last_open & a > l.last_age);
      cover "record into the last free slot while events wait" a <= since & (!l.last_open | a <= l.last_age) & queued > 0 & distance(l.freed, l.reserved) = SLOTS - 1;
      if a > DRAIN | a > since then
        -- late
      elsif l.last_open & a > l.last_age then
        -- out of order
      elsif l.offered = ARRIVALS then
        -- rate limit of the drain
      elsif distance(l.freed, l.reserved) = SLOTS then
        cover "memory full" true;
        l.offered := l.offered + 1;
        if LOST_FLAGS = 1 then
          l.lost[a] := true;
          l.dropped_full[a] := true;
        end;
      else
        hole := (l.reserved + SLOTS) % POINTER_MOD;
        for i: 0..QUEUE_DEPTH - 1 do
          if i < queued & !queue[i].skipped then
            assert !within(hole, queue[i].start[g], queue[i].stop[g]) "record overwritten while an event needs it";
          end;
        end;
        l.offered := l.offered + 1;
        l.age[l.reserved % SLOTS] := a;
        l.reserved := next(l.reserved);
        l.count[a] := l.count[a] + 1;
        l.last_age := a;
        l.last_open := true;
        l.fifo[0] := l.fifo[0] + 1;
      end;
    end;
  end;
end;

-- READOUT
-- The readout may wait for any time, which stands for a full output FIFO.
-- An event is read and popped in one step. Reading it at the earliest time
-- is the worst case for the writer, and popping it at the latest the worst
-- case for the free pointer, and the step may fire at either.
rule "event"
  queued > 0
==>
var p: pointer_t;
begin
  cover "event popped before a capture" crossing_work & trigger_pending & queued = QUEUE_DEPTH;
  cover "free pointer taken from a skip entry" queued > 1 & queue[1].skipped;
  if queue[0].skipped then
    for k: 0..RUN_MAX - 1 do
      if k < queue[0].size then
        emit(SKIPPED, (queue[0].number + k) % EVENT_MOD);
      end;
    end;
  else
    emit(QUEUED, queue[0].number);
    cover "event read as soon as its last record is written" exists g: group_t do
      queue[0].start[g] != queue[0].stop[g] & queue[0].stop[g] = lane[g].written end;
    for g: group_t do
      alias l: lane[g] do
        p := queue[0].start[g];
        while p != queue[0].stop[g] do
          assert within(p, l.freed, l.written) "record read before it was written";
          p := next(p);
        end;
      end;
    end;
  end;
  pop();
end;

-- PROPERTIES
invariant "pointer order"
  forall g: group_t do
    distance(lane[g].freed, lane[g].written) <= distance(lane[g].freed, lane[g].reserved)
    & distance(lane[g].freed, lane[g].closed) <= distance(lane[g].freed, lane[g].reserved)
    & distance(lane[g].freed, lane[g].reserved) <= SLOTS
    & fill(g) = distance(lane[g].written, lane[g].reserved)
  end;

invariant "free pointer at the head's start"
  queued = 0 | forall g: group_t do lane[g].freed = queue[0].start[g] end;

invariant "queued starts in order"
  forall i: 0..QUEUE_DEPTH - 2 do
    i + 1 >= queued | forall g: group_t do
      distance(lane[g].freed, queue[i].start[g]) <= distance(lane[g].freed, queue[i + 1].start[g])
    end
  end;

liveness "every trigger is answered"
  queued = 0 & skip_runs = 0 & !trigger_pending & logged = 0;
