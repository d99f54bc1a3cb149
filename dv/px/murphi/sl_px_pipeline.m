-- SIZE AND CONFIGURATION
const
  SLOTS: 3;                     -- records in the group's memory
  POINTER_MOD: 2 * SLOTS;       -- address and wrap bit
  DRAIN: 1;
  WINDOW: 1;
  LATENCY: 5;
  FIFO_DEPTH: 2;                -- lane input FIFO, drained by one write slot per crossing
  WRITE_CYCLE: 6;               -- the last write slot of the crossing
  COUNT_DELAY: 3;               -- a record taken in cycle k is counted at the end of k + COUNT_DELAY, at least 1
  CLOSE_READ_CYCLE: 3;
  TABLE_WRITE_CYCLE: 6;
  TABLE_READ_LATENCY: 2;
  LAST_TABLE_READ: 5;
  FREE_ROW_CYCLE: 0;            -- cycle of the free-pointer row read, or -1 for any of 0 to 5
  QUEUE_DEPTH: 2;
  OLD: LATENCY + 2;             -- ages and since() saturate here

type
  pointer_t: 0..POINTER_MOD - 1;
  cycle_t: 0..7;
  row_index_t: 0..OLD;          -- crossings ago
  open_age_t: 0..DRAIN + 1;
  age_t: 0..OLD;
  count_t: 0..SLOTS;
  row_kind_t: enum { FREE_ROW, START_ROW, STOP_ROW };
  phase_t: enum { WAITING, HITS, TRAILER, POPPED };

  read_t: record
    value: pointer_t;
    left: 0..TABLE_READ_LATENCY;
  end;

  entry_t: record
    skipped: boolean;
    start: pointer_t;
    stop: pointer_t;
  end;

var
  cycle: cycle_t;
  since: 0..OLD;

  reserved: pointer_t;
  written: pointer_t;
  closed: pointer_t;
  freed: pointer_t;
  fifo: 0..FIFO_DEPTH;
  count: array [open_age_t] of count_t;
  increment: array [0..COUNT_DELAY - 1] of open_age_t;   -- by cycles left, timestamp age
  last_open: boolean;
  last_age: 0..DRAIN;
  closing: count_t;             -- count of the closing crossing, read in cycle 3
  closing_valid: boolean;

  table: array [row_index_t] of pointer_t;
  trigger_valid: boolean;       -- decoded in cycle 7, captured in the next crossing
  capturing: boolean;
  requested: array [row_kind_t] of boolean;
  free_read: boolean;           -- free row read in this crossing
  response: array [row_kind_t] of read_t;
  got: array [row_kind_t] of boolean;
  empty_free: pointer_t;        -- free value of an empty queue
  skip_waiting: boolean;

  queue: array [0..QUEUE_DEPTH - 1] of entry_t;
  queued: 0..QUEUE_DEPTH;
  phase: phase_t;
  read_pointer: pointer_t;

  accepted: array [open_age_t] of count_t;      -- ghost, records by timestamp age
  age: array [0..SLOTS - 1] of age_t;           -- ghost, age of each held record
  freed_age: age_t;                             -- ghost, age of the last freed record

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

-- TABLE
function row_of(kind: row_kind_t): row_index_t;
begin
  switch kind
    case STOP_ROW: return LATENCY + 2 - WINDOW;
    else return LATENCY + 2;
  end;
end;

-- Table reads the trigger unit still owes in this crossing
function reads_left(): 0..3;
var left: 0..3;
begin
  left := 0;
  if !free_read then left := left + 1; end;
  if capturing & !requested[START_ROW] then left := left + 1; end;
  if capturing & !requested[STOP_ROW] then left := left + 1; end;
  return left;
end;

-- The written-since-start test of the table. The row must really have been
-- written in an earlier cycle, else the read is an error.
procedure request(kind: row_kind_t);
var j: row_index_t;
begin
  j := row_of(kind);
  requested[kind] := true;
  if kind = FREE_ROW then free_read := true; end;
  response[kind].left := TABLE_READ_LATENCY - 1;
  if since >= j then
    assert !isundefined(table[j]) "table row read before its closing write";
    response[kind].value := table[j];
  else
    response[kind].value := 0;
  end;
end;

-- FREE POINTER
procedure set_free(value: pointer_t);
begin
  assert distance(freed, value) <= distance(freed, closed) "free pointer moved backwards or past the closing pointer";
  for i: 0..QUEUE_DEPTH - 1 do
    if i < queued then
      assert distance(value, queue[i].start) <= distance(value, reserved) "free pointer passed a queued event";
    end;
  end;
  if capturing & got[START_ROW] then
    assert distance(value, response[START_ROW].value) <= distance(value, reserved) "free pointer passed an event being captured";
  end;
  if value != freed then
    freed_age := age[(value + POINTER_MOD - 1) % SLOTS];
    while freed != value do
      undefine age[freed % SLOTS];
      freed := next(freed);
    end;
  end;
end;

procedure enqueue(skipped: boolean; start: pointer_t; stop: pointer_t);
begin
  queue[queued].skipped := skipped;
  queue[queued].start := start;
  if skipped then
    undefine queue[queued].stop;
  else
    queue[queued].stop := stop;
  end;
  queued := queued + 1;
  if queued = 1 then
    set_free(start);
  end;
end;

startstate "first slot"
begin
  cycle := 0;
  since := 0;
  reserved := 0;
  written := 0;
  closed := 0;
  freed := 0;
  fifo := 0;
  for a: open_age_t do
    count[a] := 0;
    accepted[a] := 0;
  end;
  undefine increment;
  last_open := false;
  undefine last_age;
  undefine closing;
  closing_valid := false;
  undefine table;
  trigger_valid := false;
  capturing := false;
  for kind: row_kind_t do
    requested[kind] := false;
    got[kind] := false;
  end;
  free_read := false;
  undefine response;
  empty_free := 0;
  skip_waiting := false;
  undefine queue;
  queued := 0;
  phase := WAITING;
  undefine read_pointer;
  undefine age;
  undefine freed_age;
end;

-- CYCLE
-- One rule fires per core cycle. Its parameters are the inputs of the
-- cycle: a record the lane accepts (offer = DRAIN + 2 for none), the table
-- read the trigger unit issues, whether the readout may go on, and in cycle
-- 7 whether a TRIGGER is decoded. Records the lane drops change nothing
-- here and are left to the buffer model.
ruleset offer: 0..DRAIN + 2; read_kind: row_kind_t; read_now: boolean; go: boolean; trigger: boolean do
  rule "cycle"
    (read_now -> cycle <= LAST_TABLE_READ & !requested[read_kind]
                 & (read_kind = FREE_ROW -> !free_read) & (read_kind != FREE_ROW -> capturing))
    & (cycle > LAST_TABLE_READ | reads_left() <= LAST_TABLE_READ - cycle + (read_now ? 1 : 0))
    & (read_now & read_kind = FREE_ROW -> FREE_ROW_CYCLE < 0 | cycle = FREE_ROW_CYCLE)
    & (cycle = FREE_ROW_CYCLE -> read_now & read_kind = FREE_ROW)
    & (trigger -> cycle = 7)
    & (!read_now -> read_kind = FREE_ROW)
    & (go -> queued > 0 & phase != POPPED & (phase = HITS -> cycle % 2 = 1))
    & (offer <= DRAIN + 1 -> offer <= DRAIN & offer <= since & (last_open -> offer <= last_age)
                             & fifo < FIFO_DEPTH & distance(freed, reserved) < SLOTS)
  ==>
  var p: pointer_t;
  begin
    -- table responses
    for kind: row_kind_t do
      if requested[kind] & !got[kind] then
        if response[kind].left = 0 then
          got[kind] := true;
        else
          response[kind].left := response[kind].left - 1;
        end;
      end;
    end;
    if got[FREE_ROW] & requested[FREE_ROW] then
      requested[FREE_ROW] := false;
      got[FREE_ROW] := false;
      empty_free := response[FREE_ROW].value;
      undefine response[FREE_ROW];
      if queued = 0 then
        set_free(empty_free);
      end;
    end;

    -- capture complete
    if capturing & got[START_ROW] & got[STOP_ROW] then
      assert queued < QUEUE_DEPTH "queue entry taken while a capture held it";
      assert distance(freed, response[START_ROW].value) <= distance(freed, response[STOP_ROW].value)
        & distance(freed, response[STOP_ROW].value) <= distance(freed, closed) "captured range outside the held records";
      p := response[START_ROW].value;
      while p != response[STOP_ROW].value do
        assert age[p % SLOTS] >= LATENCY + 2 - WINDOW & age[p % SLOTS] <= LATENCY + 1 "event holds a record outside its window";
        p := next(p);
      end;
      if response[START_ROW].value != freed then
        assert age[(response[START_ROW].value + POINTER_MOD - 1) % SLOTS] > LATENCY + 1 "event misses a record at its start";
      elsif !isundefined(freed_age) then
        assert freed_age > LATENCY + 1 "record of the window freed before its event";
      end;
      if response[STOP_ROW].value != reserved then
        assert age[response[STOP_ROW].value % SLOTS] < LATENCY + 2 - WINDOW "event misses a record at its end";
      end;
      cover "event with records" response[START_ROW].value != response[STOP_ROW].value;
      enqueue(false, response[START_ROW].value, response[STOP_ROW].value);
      capturing := false;
      for kind: row_kind_t do
        if kind != FREE_ROW then
          requested[kind] := false;
          got[kind] := false;
          undefine response[kind];
        end;
      end;
    end;

    -- table read issued in this cycle
    if read_now then
      request(read_kind);
    end;

    -- closer
    if cycle = CLOSE_READ_CYCLE & since > DRAIN then
      for stage: 0..COUNT_DELAY - 1 do
        if !isundefined(increment[stage]) then
          assert increment[stage] != DRAIN + 1 "count read before a record of its crossing was counted";
        end;
      end;
      assert count[DRAIN + 1] = accepted[DRAIN + 1] "closing count differs from the records taken";
      closing := count[DRAIN + 1];
      closing_valid := true;
      count[DRAIN + 1] := 0;
    end;
    if cycle = TABLE_WRITE_CYCLE & closing_valid then
      closed := (closed + closing) % POINTER_MOD;
      table[DRAIN + 1] := closed;
      undefine closing;
      closing_valid := false;
      assert distance(freed, closed) <= distance(freed, reserved) "closing pointer passed the reservation pointer";
      if closed != freed then
        assert age[(closed + POINTER_MOD - 1) % SLOTS] > DRAIN "closing pointer short of a closed record";
      end;
      if closed != reserved then
        assert age[closed % SLOTS] <= DRAIN "closing pointer past an open record";
      end;
    end;

    -- readout, reads in the odd cycles
    if phase = POPPED then
      phase := WAITING;
    elsif go & queued > 0 then
      if phase = WAITING then
        if queue[0].skipped then
          phase := TRAILER;
        else
          read_pointer := queue[0].start;
          phase := HITS;
          if read_pointer = queue[0].stop then
            phase := TRAILER;
            undefine read_pointer;
          end;
        end;
      elsif phase = HITS & cycle % 2 = 1 then
        assert within(read_pointer, freed, written) "record read before it was written";
        cover "record read in the cycle after its write" next(read_pointer) = written & cycle = WRITE_CYCLE + 1;
        read_pointer := next(read_pointer);
        if read_pointer = queue[0].stop then
          phase := TRAILER;
          undefine read_pointer;
        end;
      elsif phase = TRAILER then
        for i: 0..QUEUE_DEPTH - 2 do
          if i + 1 < queued then queue[i] := queue[i + 1]; end;
        end;
        undefine queue[queued - 1];
        queued := queued - 1;
        phase := POPPED;
        if queued > 0 then
          set_free(queue[0].start);
        else
          set_free(empty_free);
        end;
      end;
    end;

    -- writer, from records in the FIFO at the start of the cycle
    if cycle = WRITE_CYCLE & fifo > 0 then
      written := next(written);
      fifo := fifo - 1;
    end;

    -- count increments in flight, written at the end of the cycle
    if !isundefined(increment[0]) then
      count[increment[0]] := count[increment[0]] + 1;
    end;
    for stage: 0..COUNT_DELAY - 2 do
      if isundefined(increment[stage + 1]) then
        undefine increment[stage];
      else
        increment[stage] := increment[stage + 1];
      end;
    end;
    undefine increment[COUNT_DELAY - 1];

    -- record taken, hit_ready from the FIFO space
    if offer <= DRAIN then
      cover "record at age DRAIN in cycle 7" offer = DRAIN & cycle = 7;
      age[reserved % SLOTS] := offer;
      reserved := next(reserved);
      fifo := fifo + 1;
      accepted[offer] := accepted[offer] + 1;
      last_open := true;
      last_age := offer;
      increment[COUNT_DELAY - 1] := offer;
    end;

    -- decode in cycle 7, captured in the next crossing
    if cycle = 7 then
      trigger_valid := trigger;
    end;

    -- next crossing
    if cycle = 7 then
      assert free_read & !requested[FREE_ROW] & !capturing "table reads left over at the end of the crossing";
      free_read := false;
      cycle := 0;
      if since < OLD then since := since + 1; end;
      for j := OLD to 1 by -1 do
        if isundefined(table[j - 1]) then
          undefine table[j];
        else
          table[j] := table[j - 1];
        end;
      end;
      undefine table[0];
      assert count[DRAIN + 1] = 0 "count entry reused before it was cleared";
      for a := DRAIN + 1 to 1 by -1 do
        count[a] := count[a - 1];
        accepted[a] := accepted[a - 1];
      end;
      count[0] := 0;
      accepted[0] := 0;
      for stage: 0..COUNT_DELAY - 1 do
        if !isundefined(increment[stage]) then
          increment[stage] := increment[stage] + 1;
        end;
      end;
      if last_open then
        if last_age = DRAIN then
          last_open := false;
          undefine last_age;
        else
          last_age := last_age + 1;
        end;
      end;
      for p := 0 to POINTER_MOD - 1 do
        if within(p, freed, reserved) & age[p % SLOTS] < OLD then
          age[p % SLOTS] := age[p % SLOTS] + 1;
        end;
      end;
      if !isundefined(freed_age) then
        if freed_age < OLD then freed_age := freed_age + 1; end;
      end;

      -- skip run and trigger decision in cycle 0
      if skip_waiting & queued < QUEUE_DEPTH then
        enqueue(true, empty_free, 0);
        skip_waiting := false;
      end;
      if trigger_valid then
        trigger_valid := false;
        if queued < QUEUE_DEPTH & !skip_waiting then
          capturing := true;
        else
          cover "trigger skipped" true;
          skip_waiting := true;
        end;
      end;
    else
      cycle := cycle + 1;
    end;
  end;
end;

-- PROPERTIES
invariant "pointer order"
  distance(freed, written) <= distance(freed, reserved)
  & distance(freed, closed) <= distance(freed, reserved)
  & distance(freed, reserved) <= SLOTS
  & fifo = distance(written, reserved);

cover "memory full"
  distance(freed, reserved) = SLOTS;
