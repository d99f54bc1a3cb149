Shoreline-PX verification
=========================

We check ``sl_px_top`` through its ports against a transaction-level
reference model in C++ (``dv/px/model``), written from the interface
specification alone. A Verilator harness (``dv/px/top``) drives the block
with a pixel-matrix model, a fast-command driver, the bunch marker and a
bit-level I2C controller, records what it sees at the ports, and hands the
record to a scoreboard that runs the model over it and compares event by
event. Every run starts from random initial state
(``+verilator+rand+reset+2``) with assertions on from the internal reset
release.

Model
-----

The model is fed what the harness observes: the code driven in each
crossing, each record handshake with the crossing and cycle it was taken
in, each register access with the window of crossings in which it can
have reached the register file, and each memory fault the harness placed.
From these it predicts every event word, ``busy`` in every cycle, ``ts``
and every counter and register.

It runs in two passes. The first decodes the fast commands (with the (8,4)
correction), counts BX, orbits and event numbers, applies the shadow set at
each RESYNC after the configuration checks, and lists the triggers with
their window, BX label and ``NO_DATA``. BX returns to 0 after any crossing
with BX ``N - 1`` or above, and the orbit counter advances on a BX 0 that
follows another BX. The second pass applies the acceptance rules to every
record in order (mask, late, out of order, full), keeps each group's
accepted records in timestamp order and fills each trigger's event at its
capture crossing, with ``HITS_LOST`` from the lost marks. Lanes start empty
at every start crossing, and the last accepted timestamp ``u`` is open up
to crossing ``u + D``, counted in whole crossings rather than mod 512.

The queue is then replayed from the trailers on the links. An entry counts
from the end of the crossing it entered to the strobe that carries its last
trailer, and the count in cycle 0 decides each trigger (captured, skipped
into a run or lost to a fifth run), the oldest run's entry, ``busy`` from
cycle 2 to cycle 1 of the next crossing and ``QUEUE_LEVEL``. The trigger
outcomes read from the links must equal the replayed ones.

A placed fault marks the record or table row it hit. A hit-memory record
with two flipped bits counts as read against ``SIZE_LIMIT`` but is not
sent, sets ``MEM_ERROR`` and counts once per read in counter 29, and one
flipped bit counts in counter 28. A table row of ``t - 1`` or of the window
with two flipped bits empties the event and sets ``MEM_ERROR``, with BX
label 4,095 if it is the row of ``t``, and counts in counter 31 per capture
that reads it (counter 30 for one bit).

A count entry or held closing count of crossing ``b`` with two flipped bits
takes effect at the closing of ``b`` in crossing ``b + D + 1``, unless a
RESYNC comes first. The model then marks ``b`` lost in that group, sets
``ERROR.RESYNC_NEEDED`` and empties every event of the epoch whose window
ends at or after ``b``, with ``MEM_ERROR`` set and the BX label and
``HITS_LOST`` as usual. The closing and every later record of ``b`` read
the entry, so counter 31 (or 30 for one bit) adds one to one plus the
number of such records. Because the lost count keeps records of ``b`` from
being freed, the group may be full up to that many records early.

Outcomes the specification leaves open
--------------------------------------

Some outcomes depend on internal timing that the ports do not show. The
model then predicts the set of allowed outcomes and the scoreboard checks
that what it saw is in the set.

- A record meets a full memory only if the group holds 512 records between
  the most pessimistic free pointer and its reservations. A captured entry
  holds its records until it is popped, between 6 crossings before and 1
  crossing after its last trailer leaves (the output FIFO holds 4 crossings
  of words), and a skip entry holds none. Where the two free pointers
  disagree (the Meeting requests row on a full memory), the outcome is read
  from the event that covers the record, and it sets the lost mark and the
  full count exactly. A record that no event covers widens the full count
  to an interval.
- A RESYNC that finds the readout between two events (the Meeting requests
  row) may add the entry it was on to counter 44. A skip run cut there
  leaves the queue count at the RESYNC or with its last trailer sent.
  Counter 43 lies between the records above the optimistic and the
  pessimistic free pointer, plus the records taken in the RESYNC crossing,
  which may still be in a lane FIFO.
- An event cut by a RESYNC may lack ``TRUNCATED`` or ``MEM_ERROR`` if the
  cut came before the limit or the failing record was reached.
- A trailer is written into the output FIFO up to 6 crossings before it
  leaves, which bounds counter 26. The table row read for the free pointer
  may add one to counter 30 or 31 for a placed table fault.
- A register access lands somewhere between the rising edge of the last data
  bit and 64 cycles after the ACK clock falls. A shadow write whose window
  straddles a RESYNC is a fault of the test and fails it. Counters,
  ``QUEUE_LEVEL`` and ``STATUS.BUSY`` read in a window may take any value
  they had in it or in the crossing before.

Everywhere else the model predicts exactly one outcome.

Harness and scoreboard
----------------------

.. list-table::
   :header-rows: 1

   * - Part
     - What it does
   * - Reset and slot
     - ``rst_n`` low for a set time, markers every 8 cycles placed 5 cycles
       after the release (or in the release cycle, where it must be
       ignored). Outputs are checked idle, with ``ts`` at 511, in reset and
       before the first slot, and a reset can fall at any phase while
       events flow.
   * - Pixel matrix
     - Hits stamped with the ``ts`` output in cycle 0, drained in order per
       group, one record per cycle at most, with clusters, rates and
       release spreads set per test, and deliberately late, out-of-order,
       future and masked records.
   * - Fast commands
     - One code per crossing, stable from cycle 3 to 7 and noise in cycles 0
       to 2, with one- and two-bit errors. A test can place a command in
       reply to the words on the links.
   * - I2C controller
     - 1 MHz, 176 cycles low and 144 high, start and stop hold of 96 cycles.
       It checks every acknowledge, except for a START within 40 cycles of
       the release, and that the target moves SDA only while SCL is low and
       at most 40 cycles after it fell. Tests start their first transfer in
       crossing 5.
   * - Memory faults
     - Bits flipped in the ``mem`` arrays of the hit-memory and table macro
       models, found through the Verilator scope table. The word is located
       as the one entry that changed between two cycles around its write,
       so neither the address map nor the code layout is assumed. Two bits
       of one stored word give a double error and one bit a single error.
   * - Cycle checks
     - ``ts`` at 511 in cycle 0 of the first slot and equal to the crossing
       mod 512 from cycle 1 on, ``out_strobe`` in cycle 0 of every crossing
       from crossing 1 and never otherwise, ``out_data`` zero until then and
       held between strobes, ``hit_ready`` low in cycles 0 and 1 of the
       first slot and high on every lane in cycle 2, never low for a drain
       that has offered at most 4 records in every crossing, and never low
       when the lane took nothing for two crossings. ``busy`` is sampled in
       every cycle.
   * - Scoreboard
     - Parses the words into events, matches them to triggers by number and
       order, and compares every header, hit and trailer field and the CRC.
       It replays the queue, checks ``busy`` in every cycle, checks that the
       header of every trigger that met an empty queue leaves by crossing
       ``k + 3``, and that no link carries an IDLE word while an entry that
       entered the queue three or more crossings before has words left,
       apart from one per record dropped as a double error.

The ``scoreboard`` test runs the smoke stimulus once and then scores 17
copies of what was seen, each with one fault placed in it (a hit field, two
hits swapped, a CRC or count bit, a flag, a header field, an event removed,
a record or a trigger removed from the inputs, ``busy`` in one cycle, a hit
replaced by IDLE, a crossing of IDLE words inserted, a counter and an ID
byte). Each copy must fail.

Test plan
---------

Each random test runs on seeds 1, 2 and 3. The harness draws every stimulus
at run time, so Shoreline-PX commits no generated test cases and
``gen-check`` has none of this block to compare.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
     - Rule or finding
   * - ``smoke``
     - Reset values, ID and VERSION, a foreign I2C address, two ``NO_DATA``
       events after reset, light traffic. The hits of the first slot are
       stamped 511 and must be counted late, and nothing else is dropped.
     - Reset, The first slot, Trigger
   * - ``reference``
     - 0.4 hits per group per crossing in clusters of 1 to 4, triggers at
       one per 40 crossings, ``L = 500``, ``W = 4``, 100,000 crossings. The
       counters must show no record dropped and no trigger skipped, and
       every event must be complete and exact.
     - Targets for verification
   * - ``sustained``
     - 4 records per crossing in every group for 3,000 crossings at
       ``L = 64`` with at most one event queued, the last 600 crossings as 8
       records back to back across a crossing boundary. No record dropped,
       no drain held, and the model must find no open acceptance.
     - Flow control
   * - ``bursts``
     - 36 triggers in a row behind events of 128 hits, then six pairs of
       triggers each after a COUNTER_RESET: skip runs, runs numbered from 0,
       a fifth and sixth run lost with ``SKIP_OVERFLOW``, ``busy`` at level
       20 and ``QUEUE_LEVEL`` read during the burst
     - Queue, skipped triggers and busy, PX-DR-5
   * - ``resync``
     - A RESYNC in the middle of a 128-hit event with two events queued
       behind it, ``NO_DATA`` events after it, a refused shadow set
       (``L < D + W + 3``) with a trigger captured in the RESYNC crossing,
       then a valid set applied with an empty queue
     - RESYNC, Configuration, Meeting requests
   * - ``records``
     - Late, future, out-of-order, exactly-``D`` and masked records, and a
       group quiet for 515 crossings that then sends a record 5 crossings
       old
     - Acceptance, PX-DR-1
   * - ``full``
     - Group 0 offers 3 records per crossing at ``L = 300`` with every
       crossing triggered. Every record taken must appear in an event or be
       counted as full, and ``HITS_LOST`` must mark the windows that lost
       one.
     - Acceptance rule 4, Meeting requests, PX-DR-3
   * - ``no_data``
     - Triggers in the first 400 crossings after reset and in every crossing
       after a RESYNC to ``L = 20``
     - Trigger, PX-DR-2
   * - ``latency``
     - Isolated triggers and bursts of five, ``L = 32``. At least 50
       headers must meet an idle queue and leave by ``k + 3``.
     - Output
   * - ``orbit``
     - ``N = 100``, ORBIT_START early by 49, 30 and 2 crossings, on BX 0
       right after a wrap (BX 0 twice, no new orbit), and on time, then a
       COUNTER_RESET. Exactly five orbit errors.
     - Fast commands
   * - ``fcmd``
     - Random codes (commands, reserved and LINK_RESET) with no, one or two
       bit errors, and a RESYNC with one and with two bits off
     - Fast commands, Errors
   * - ``size_limit``
     - ``SIZE_LIMIT`` of 5 to 7, then 0, with dense windows
     - Readout
   * - ``reset``
     - A reset at a random phase while events flow, then a marker, valid
       records, a TRIGGER code and an I2C START in the first cycle after
       the reset ends, and a start as after power-up with the shadow set
       back at its reset values
     - Reset
   * - ``registers``
     - Foreign address, shadow field masks, a refused set (``L = 511``),
       unmapped and read-only accesses, ``CLEAR_ERRORS`` and
       ``CLEAR_COUNTERS``, six markers off cycle 0
     - Register access, Register map, Counters
   * - ``skip_resync``
     - 32 events of 128 hits fill the queue at ``BUSY_LEVEL`` 32 and the
       triggers behind them form runs. A RESYNC is sent one to three
       crossings after the twelfth skipped header shows on the links, so it
       lands while a run is expanded. The rest of the run and the entries
       behind it are dropped and counted in counter 44.
     - RESYNC, Queue, skipped triggers and busy, Meeting requests
   * - ``orbit_resync``
     - ``N`` drops from 3,564 to 200 at a RESYNC while BX is far above 199,
       so BX wraps in the next crossing and the orbit advances. Then an
       ORBIT_START on time, a COUNTER_RESET at the end of an orbit, an
       ORBIT_START on BX 0 and an early one (two orbit errors), with BX
       labels, BX and ``ORBIT_COUNT`` reads.
     - Fast commands
   * - ``busy``
     - ``BUSY_LEVEL`` 1 with isolated triggers, so ``busy`` follows every
       event, then ``BUSY_LEVEL`` 32 with 60 triggers in a row behind events
       of 128 hits and one every other crossing after them. The count must
       reach 32, a run must take the last entry while the crossing's trigger
       is skipped, and ``QUEUE_LEVEL`` must read 31 or 32 while the queue is
       held full.
     - Queue, skipped triggers and busy, Meeting requests
   * - ``quiet``
     - Every group stops for 515 crossings after its last record, then sends
       records 8, 5, 3 and 0 crossings old. A second spell of 1,539
       crossings does the same after ``since`` has saturated. Nothing may be
       counted late or out of order.
     - Acceptance, PX-DR-1
   * - ``mem_error``
     - Two bits flipped in a stored record (record missing, ``MEM_ERROR``),
       one bit in another (record intact, counter 28), two bits in the table
       row of ``t`` (events reading it as row ``t`` or ``t - 1`` have no
       hits and ``MEM_ERROR``, BX 4,095 only for row ``t``), one bit in
       another row (counter 30), and a double error among the 3 records read
       under ``SIZE_LIMIT`` 3 (``MEM_ERROR`` and ``TRUNCATED``, 2 hits).
       Three bits flipped in a record, a different set on each seed. The
       specification covers only one and two bits, so the record may be sent
       with any content or dropped, ``MEM_ERROR`` and counters 28 and 29 are
       left open, and the event must keep its framing (hit count and CRC of
       the words sent) with the next event exact.
     - Readout, Trigger, Errors, Counters
   * - ``count_error``
     - ``L = 60``, ``W = 2``, ``D = 6``. Two bits are flipped in the count
       entry of crossing ``b`` of group 3, where ``b`` carries the only
       record taken on the group in its crossing. Triggers ask for a window
       ending before ``b`` (exact), one holding ``b`` (no hits, ``MEM_ERROR``
       and ``HITS_LOST``), one after ``b`` and one 100 crossings later (no
       hits, ``MEM_ERROR``). ``ERROR.RESYNC_NEEDED`` must read set, still
       set after a RESYNC, and clear after ``CLEAR_ERRORS``, and the first
       event after the RESYNC must be exact. The same follows with two bits
       flipped in the held closing count of group 5 in cycle 4 of the closing
       crossing, and then one bit flipped in a count entry (event exact,
       counter 30).
     - Trigger, Errors, Register map
   * - ``queue_error``
     - Three events of 128 hits hold the head of the queue while two small
       entries wait behind them. One bit of each waiting entry is flipped in
       the queue macro, chosen among the bits its write raised from 0 to 1,
       so that it is a bit the entry uses. Both events must be exact, and
       counter 30 must add one or two per entry, because the specification
       does not say how often a waiting entry is read.
     - Errors, Counters
   * - ``resync_runs``
     - 32 events of 128 hits fill the queue, and 6 triggers behind them and
       one or two pairs after a COUNTER_RESET each form two or three skip
       runs. The RESYNC comes 10 to 12 crossings after the header of the
       second event shows on the links, with the queue full and every run
       waiting. The second event must end with ``RESYNC``, no skipped event
       may leave, and counter 44 must read exactly 31 plus the runs.
       ``NO_DATA`` and normal events follow.
     - RESYNC, Queue, skipped triggers and busy, Counters
   * - ``saturate``
     - Group 0 offers a record from the future in every cycle for 12,000
       crossings. Counter 0 must read 0xFFFF after 8,192 crossings and again
       after more late records, 0 after ``CLEAR_COUNTERS``, and 800 after
       another 100 crossings of late records. The other groups carry light
       traffic and events throughout.
     - Counters, Acceptance
   * - ``free_order``
     - ``L = 500``, ``W = 1``, ``D = 0``. Group 0 offers 4 records per
       crossing, so its memory stays full, and sends nothing in crossing
       ``x + 1``. The trigger for ``t = x + 1`` meets an idle queue and gives
       an empty event. The 17 crossings around its capture are triggered
       one by one, and later events must be exact, with every drop counted
       as full and every accepted record sent.
     - Acceptance rule 4, Meeting requests, ``pipeline-free-row-late``
   * - ``count_cycle7``
     - ``D = 2``, ``W = 1``, ``L = 16``. A record of crossing ``t`` is taken
       in cycle 7 of crossing ``t + 2``, 100 crossings after the start, and
       triggers ask for ``t`` and ``t + 1``. The hit must be in the event of
       ``t`` only. Eight such records, one per group.
     - Closing, Meeting requests, ``pipeline-slow-count``
   * - ``start_window``
     - Records of crossing ``s`` after reset (stamped by hand, since ``ts``
       reads 511 in cycle 0 of the first slot) and after a RESYNC, then
       triggers for ``t = s - 1`` (``NO_DATA``, BX 4,095) and ``t = s`` (no
       flag, the BX label of ``s``), both with every record of ``s``.
       Records taken around the RESYNC must not appear.
     - Trigger, RESYNC, the hand-edited fault without the written-since-start
       test of the buffer model
   * - ``margin``
     - A shadow set with ``L = D + W + 2`` is refused with
       ``CONFIG_REFUSED`` and the active set read back unchanged, then
       ``D = 24``, ``W = 4``, ``L = 31`` is applied. A record of the first and
       of the last window crossing is taken at age ``D`` in cycle 7, and
       both must be in the event.
     - Configuration, ``buffer-short-latency``, ``pipeline-short-latency``
   * - ``two_runs``
     - An event of about 410 hits heads a full queue of 31 empty events. Triggers form a
       run, a COUNTER_RESET and a second run. The long event's trailer is
       placed from the links so that two entries leave in one strobe while
       both runs wait (a first run of one trigger takes a single free entry
       when needed). The oldest run enters, the crossing's trigger is a
       ``SKIPPED`` event numbered after the second run, and numbers stay
       contiguous.
     - Queue, skipped triggers and busy, Meeting requests, the hand-edited
       fault that queues a trigger while a run waits
   * - ``skip_head``
     - ``L = 100``, ``W = 4``, ``D = 8``, ``BUSY_LEVEL`` 32. 32 events of 64
       hits fill the queue and about 170 triggers behind them are kept as skip
       entries only. Two triggers after them are captured behind the last
       skip entry, with records of group 0, whose memory is full by the time
       the skip entries reach the head. Both captured events must hold
       records that were surely accepted, a skip entry ahead of each must be
       sent after it entered, and group 0 must count a full drop. A free
       pointer that passed the captured events while a skip entry heads the
       queue would let new records overwrite theirs before they are read.
     - Queue, skipped triggers and busy, Acceptance rule 4
   * - ``scoreboard``
     - Self-test of the scoreboard, as above
     -
   * - ``model_self``
     - Code table distances, CRC against long division and the CRC-8/GSM-A
       check values, word fields, configuration checks, window content,
       order and late drops, the quiet spell, BX wrap after a smaller ``N``,
       the orbit rule, and the queue count with a run taking the last entry
     -

Results
-------

``make px-top-test`` builds the harness (about a minute) and runs 91 runs
(30 tests on three seeds and ``model_self``) side by side, ``PX_TOP_JOBS``
at a time (4 by default). The reference test runs its full 100,000
crossings. Failing runs listed in ``dv/px/known_failures.tsv`` are reported
and do not fail the target.

Measured with ``make px-top-test PX_TOP_JOBS=2`` on seeds 1 to 3 against
the RTL as it stood when this note was written. The runs took 257 seconds
after the build on a machine shared with other builds, and all 91 passed.

.. list-table::
   :header-rows: 1

   * - Item
     - Measured
     - Target
   * - Events compared, reference load
     - 2,471 to 2,499 events and about 320,000 records per seed, every event
       exact, no record dropped and no trigger skipped by the counters
     - every event exact, no drop, no skip
   * - Events compared, all runs
     - 22,772 with 251,459 hit words, every header, hit and trailer as the
       model predicts
     - exact
   * - Header latency with an empty queue
     - ``k + 3`` at most, over 12,890 such triggers
     - ``k + 3``
   * - ``busy``
     - 52.5 million cycles compared, every one as the replayed queue count
       predicts
     - exact
   * - IDLE words while entries wait
     - none
     - none, except one per double-error record
   * - Sustained rate
     - 4 records per crossing in every group, 96,000 records per seed, none
       dropped, no drain held
     - 4 per crossing
   * - Memory faults
     - 33 placed (11 per seed), each one- and two-bit fault with the
       predicted event, flags and counters 28 to 31. Each of the three
       three-bit faults gave a framed event and was counted in counter 28,
       and each flipped queue entry added exactly one to counter 30. Each
       lost count emptied every later event of its epoch with ``MEM_ERROR``
       and set ``ERROR.RESYNC_NEEDED``, which read set after the RESYNC and
       clear after ``CLEAR_ERRORS``.
     - as predicted
   * - RESYNC with runs waiting
     - Counter 44 read 34, 33 and 34 on seeds 1 to 3 (31 queue entries and
       three, two and three runs), no skipped event sent
     - exact
   * - Saturated counter
     - Counter 0 read 0xFFFF twice, 0 after ``CLEAR_COUNTERS`` and 800 after
       100 crossings of late records, on every seed
     - 0xFFFF, 0 and 800
   * - Scoreboard self-test
     - 17 of 17 mutations caught on each seed
     - all
   * - Other tests
     - every flag, CRC, skip run, RESYNC discard, register and counter read
       as the model predicts
     - exact

``mem_error``, ``queue_error``, ``resync_runs`` and ``saturate`` were also
run on seeds 4 to 9 outside the make target, and every run passed.

Protocol models
---------------

The buffer protocol is model-checked with rumur in two Murphi models in
``dv/px/murphi``, written from the interface specification and the
microarchitecture note without reading the RTL. ``make model`` installs
rumur from the Debian archive if it is missing, builds each verifier with
``cc -O2 -mcx16`` and runs every model at several small sizes, given in
``dv/px/murphi/model.mk`` as overrides of the model constants. A run
passes only if rumur explores every state and reports no failed assertion
or invariant, no read of an undefined value, no deadlock and no cover left
unhit. Four more runs put a model outside a rule and pass only if it stops
on the expected error. The target runs outside CI.

Buffer model
~~~~~~~~~~~~

``sl_px_buffer.m`` works in crossings and messages. One rule is the
crossing boundary, with the command decoded in the crossing that ends
(IDLE, TRIGGER, RESYNC or COUNTER_RESET). It ages the records, closes
crossing ``c - D - 1`` into a table row and sets the free pointer of an
empty queue. Between two boundaries the model interleaves record arrivals
in every group, the crossing's skip run and trigger capture, and events
popped by the readout. Each group has the reservation, write, closing and
free pointers, the count entries of the open crossings with their lost
marks, and the last accepted timestamp. The queue holds events and skip
entries, and the skip FIFO holds runs.

We made these modelling choices:

- Time is relative. Table rows, count entries and ages are indexed by
  crossings ago, and every pointer of a group is rebased so that its free
  pointer is 0. The mod 512 arithmetic of timestamps is left to the
  testbench.
- Table rows not written since the start, memory slots outside the held
  records and fields that a queue entry does not use are undefined, so
  reading one is an error. RESYNC undefines the whole table, as the block
  leaves stale rows behind.
- The writer is as late as the lane FIFO allows. A record taken in
  crossing ``x`` is written at the end of crossing ``x + 2``.
- A drain offers records of age 0 to ``D + 1``. Records accepted or
  dropped for a full memory are limited per crossing (``ARRIVALS``), and
  ``hit_ready`` is not modelled.
- The readout reads and pops the head in one step, at any time after the
  capture, including the capture crossing. A skip entry sends all its
  events in that step. A reader stall is a step not taken.
- Ghost state holds the age of every held record and of the last freed
  one, the crossings with a record dropped for a full memory, and a log of
  the triggers not yet answered, with their kind and event number.

The model checks that:

- no record is reserved over a record of a queued event, and the free
  pointer never moves backwards, past the closing pointer or past the start
  of a queued entry;
- after each closing, the closing pointer lies just after the last record
  of the closed crossing;
- each captured range holds exactly the accepted records of its window, in
  order (every record inside is in the window, the record before is older,
  the record after is younger, and no record of the window was freed
  before the capture);
- the readout reads only written records;
- every event leaves in trigger order with the kind (event or skipped) and
  event number of the logged trigger, where a trigger that meets a full
  skip FIFO with its last run closed is lost and leaves the log;
- ``HITS_LOST`` is set exactly when a record of the window was dropped for a
  full memory (in ``buffer-lost``);
- the free pointer is the start of the queue head whenever the queue holds
  an entry, and queued starts are in order;
- from every state, a state with an empty queue, no skip run and every
  trigger answered can be reached (rumur liveness).

Pipeline model
~~~~~~~~~~~~~~

``sl_px_pipeline.m`` follows one group cycle by cycle through the slot
schedule of the microarchitecture note. One rule is one core cycle, with
the accepted record, the table read, the readout step and the decode as its
inputs. It has the lane FIFO with one write slot in cycle 6 (so a record
is written at the latest in cycle 6 of the second crossing after it was
taken, as with a full FIFO of 8), the count update ``COUNT_DELAY`` cycles
after a record is taken, the closing read and clear in cycle 3 and the row
write in cycle 6, table reads in cycles 0 to 5 answered 2 cycles later,
the queue decision and skip entry in cycle 0, the capture entering the
queue when its rows arrive, readout reads in the odd cycles and the pop
pulse after which the head is not valid for a cycle. The free pointer of
an empty queue is a register loaded from the free-row response, and a skip
entry takes its start from that register. The readout may take an entry
in the cycle after it enters the queue, earlier than the trigger unit of
the microarchitecture note hands it over, so that design is covered.
Records that the lane drops change nothing in this model and are left to
the buffer model.

It checks that the count read in cycle 3 includes every record of the
closing crossing, with no increment for it still in flight, that every row
read as written since the start has been written in an earlier cycle, that
the readout reads only written records, and the free pointer, closing
pointer and capture checks of the buffer model.

Runs
~~~~

Measured with ``make model`` (2 threads per run) on a machine loaded by
other jobs. The whole target took about 6 minutes.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - States
     - Time
   * - ``buffer-window``
     - 1 group, 4 records, ``D = 1``, ``W = 1``, ``L = 5``, 2 records per
       crossing, queue of 2, one run of one trigger
     - 287,141
     - 12 s
   * - ``buffer-wide``
     - as above with ``W = 2``, ``L = 6``, 1 record per crossing
     - 235,600
     - 11 s
   * - ``buffer-triggers``
     - 1 record, ``D = 0``, ``L = 4``, two runs of up to two triggers,
       event numbers mod 4, COUNTER_RESET
     - 1,900,712
     - 68 s
   * - ``buffer-lost``
     - 3 records, ``D = 0``, ``L = 4``, lost marks and ``HITS_LOST``
     - 1,044,482
     - 44 s
   * - ``buffer-groups``
     - 2 groups of 2 records, ``D = 0``, ``L = 4``
     - 485,516
     - 35 s
   * - ``pipeline-window``
     - 3 records, ``D = 1``, ``W = 1``, ``L = 5``, count update after 3
       cycles
     - 3,395,426
     - 113 s
   * - ``pipeline-wide``
     - 2 records, ``D = 0``, ``W = 2``, ``L = 5``
     - 380,625
     - 10 s

Every run passed. The counterexample runs stop on their expected error:

.. list-table::
   :header-rows: 1

   * - Run
     - Setting
     - Error
   * - ``buffer-short-latency``
     - ``L = D + W``
     - record read before it was written
   * - ``pipeline-short-latency``
     - ``L = D + W - 1``
     - table row read before its closing write
   * - ``pipeline-slow-count``
     - count update 4 cycles after the record is taken
     - count read before a record of its crossing was counted
   * - ``pipeline-free-row-late``
     - free-pointer row read in any of cycles 0 to 5
     - free pointer moved backwards

We also edited five faults into the buffer model by hand, and each was
caught. The full test against the write pointer instead of the reservation
pointer (PX-DR-3) breaks the pointer order. Row reads without the
written-since-start test (PX-DR-2) read an undefined row. The empty-queue
free pointer one row late frees a window record before its event. A start
taken from row ``t`` instead of ``t - 1`` misses a record at the start of
the event. A trigger queued while a run waits breaks the numbering, which
shows only with two runs.

Findings and decisions
~~~~~~~~~~~~~~~~~~~~~~

- The free pointer can move backwards in the pipeline. An event captured
  in crossing ``c`` from row ``c - L - 2`` can be popped (an empty event
  needs only a header and a trailer) before the free-row read of the same
  crossing has answered. The queue is then empty, and the free pointer
  takes the register of the previous crossing, row ``c - L - 3``. Records
  of crossing ``c - L - 2`` may already have been overwritten, and the lane
  then sees more than 512 held records. The free-pointer row must be read
  in cycle 0 and the capture rows after it, as the Trigger unit section of
  the microarchitecture note now does (row ``c - L - 2`` serves both), and
  the model checks that schedule. A pointer that ignores values behind it
  would also work at full size, where a crossing adds at most 8 records,
  but it is ambiguous when a crossing fills the memory, as it can in the
  model.
- The closing read in cycle 3 sees a record taken in cycle 7 of crossing
  ``b + D`` only if the lane writes its count by the end of the third
  cycle after it was taken. With 4 cycles the increment lands in the entry
  after it was cleared, so the record is counted in the row of a later
  crossing and the ranges of the events in between are shifted.
- A trigger with ``t = s`` needs row ``s - 1``, which is not written. The
  start value is then the right start, and the event is not ``NO_DATA``.
  The interface rule (``NO_DATA`` for ``t`` before ``s``) is what we check.
- The table alone needs ``L >= D + W``. The writer needs ``L >= D + W + 1``
  in the buffer model, whose writer and readout timing is coarse, and
  ``L >= D + W`` cycle by cycle with the schedule above. The rule
  ``L >= D + W + 3`` leaves at least two crossings of margin.
- The lane keeps the last accepted timestamp with an open flag that the
  closing of its crossing clears, so the order check never compares
  timestamps of a closed crossing.
- A trigger that finds room in the queue but a run still waiting is
  skipped. This arises only when two runs wait and the queue has room for
  two entries, because one run enters per crossing.

The models leave out BX labels, ``SIZE_LIMIT``, ``MEM_ERROR`` and every
SEC-DED path, the group mask, ``busy``, the output FIFO, resets, upsets,
configuration changes at RESYNC (each run has one configuration) and
event numbers wider than 2 bits. The pipeline model has one group and no
RESYNC or COUNTER_RESET, and it does not model a port conflict on the
count array.

Known issues
------------

None of the runs fails, so ``dv/px/known_failures.tsv`` lists no run. The
RESYNC of ``skip_resync`` has so far always found the readout between two
skipped events, so the case of a skipped event ended by a RESYNC trailer
has not been seen.

Coverage
--------

``make px-coverage`` builds the top-level harness and the ``lane`` and
``slow`` unit testbenches with Verilator line, branch and user coverage in
``$(BUILD)/px/cov``. It runs every test of ``px-top-test`` on its first seed
and the two testbenches, merges the data files and checks them with
``dv/px/cov/report.py``, which reports every file of ``rtl/px`` and every
file of ``rtl/prim`` that the block uses, per file and per unit. The target
fails when

- lines or branches fall below 90% over these files,
- a cover point is not hit,
- a data file is missing or empty, or holds a line that cannot be parsed,
- an exclusion matches no line or was hit,
- a run fails that ``dv/px/known_failures.tsv`` does not list.

A file under ``rtl/px`` that ``rtl/px/sl_px.f`` does not list is appended to
the build's own file list, and the target names it. The other unit
testbenches are left out. They add only the three-bit branch of the SEC-DED
decoder, which they reach by decoding words that were never written, and
the readout testbench took 13 minutes to build with coverage.

Cover points
~~~~~~~~~~~~

The test plan's cover points are ``cover property`` statements in
``dv/px/cov/sl_px_cover.sv``, bound into the RTL. A point in a module with
several instances, such as the eight lanes, adds their hits.

.. list-table::
   :header-rows: 1

   * - Bound into
     - Cover points
   * - ``sl_px_hit_lane``
     - Each acceptance outcome (accepted, masked, late, out of order,
       full), a record accepted at an age of exactly ``D``, a record in the
       check stage dropped by a RESYNC, a full memory
   * - ``sl_px_fcmd_decode``
     - Each command, a reserved code, a corrected and a detected code
   * - ``sl_px_slot_count``
     - ORBIT_START on time, early (in the second half of the orbit) and late
       (in the first half), the wrap after BX ``N - 1``, a phase error
   * - ``sl_px_run_cfg``
     - A shadow set applied and one refused
   * - ``sl_px_trigger``, ``sl_px_skip_runs``
     - A full queue, a skipped trigger, a run entering the queue alone and
       with the crossing's trigger skipped, four runs waiting, a fifth run,
       a COUNTER_RESET inside a run, a RESYNC that drops queued entries, one
       that drops waiting runs and one right after a capture, ``busy``
       rising and falling
   * - ``sl_px_readout``
     - An event with hits and no flag, each of ``SKIPPED``, ``NO_DATA``,
       ``TRUNCATED``, ``HITS_LOST`` and ``MEM_ERROR``, a record dropped for a
       double error, a RESYNC trailer after hit words
   * - ``sl_px_counters``, ``sl_px_regfile``
     - A saturated counter taking another event, ``CLEAR_COUNTERS``,
       unmapped reads and writes, shadow writes
   * - ``sl_px_top``
     - A header by ``k + 3`` after a trigger met an idle queue, the first
       slot after a reset that cut a running block, single and double errors
       in the hit memory and in the other buffers

Verilator counts a cover point only while assertions are on, and the
harness turns them off through a reset. The reset point is therefore kept
in two flops without a reset and counted at the next first slot.

Exclusions
~~~~~~~~~~

Every excluded line is listed with its reason in
``dv/px/cov/exclusions.tsv``:

- the constant functions of ``sl_crc8``, ``sl_secded_enc`` and
  ``sl_secded_dec``, which run only at elaboration,
- three case defaults that cannot be reached, in the received-byte case of
  ``sl_i2c_target`` and in the shadow write case and ``config_byte`` of
  ``sl_px_regfile``, which are only entered for the ten offsets they name.

Verilator counts lines of procedural code only, so continuous assignments
are measured through the branches of their conditional operators, and
``sl_px_top``, the package, ``sl_px_fcmd_decode``, the RAM wrappers and the
queue entry encoder and decoder have no points. Verilator 5.052 also never
counts a line that leaves a function by an early ``return``, which we
confirmed on a ten-line example. The 15 lines and 4 branches reported missed
in ``sl_px_regfile`` belong to the branches of ``decode`` and
``config_byte`` that end in such a return. They are not excluded, because
the register accesses of the tests reach them.

Results
~~~~~~~

Measured with ``make px-coverage`` on the final RTL and tests of this
release. All 32 runs passed, on a machine shared with other builds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - Timing
     - 57 of 57, 100%
     - 24 of 24, 100%
   * - Hit input
     - 103 of 103, 100%
     - 44 of 44, 100%
   * - Hit memory
     - 28 of 28, 100%
     - 8 of 8, 100%
   * - BX table
     - 37 of 37, 100%
     - 8 of 8, 100%
   * - Trigger
     - 213 of 215, 99.1%
     - 70 of 72, 97.2%
   * - Readout
     - 154 of 154, 100%
     - 62 of 62, 100%
   * - Slow control
     - 100 of 115, 87.0%
     - 34 of 38, 89.5%
   * - Primitives
     - 144 of 146, 98.6%
     - 32 of 32, 100%
   * - Total
     - 836 of 855, 97.8%
     - 282 of 288, 97.9%

All 53 cover points were hit. The saturated counter is hit only by the
``slow`` testbench, and the poisoned write of a lane FIFO double error only
by the ``lane`` testbench.

Coverage holes
~~~~~~~~~~~~~~

The list below was written for the run before this release. In this run
``sl_px_trig_queue`` and ``sl_px_skip_runs`` each miss one line and one
branch, and we did not check which of the cases below they are.

- A single error written back in the head and next stages of the trigger
  queue (``sl_px_trig_queue``, lines 188, 189, 193 and 194) needs a fault
  in the queue macro while entries wait. The harness places faults in the
  hit memory and the BX table only, and ``mem_error`` would reach these
  lines with a flip in the queue macro.
- A skip run closed at 65,535 triggers (``sl_px_skip_runs``, lines 79 and
  80) needs the queue held full for as many crossings. At the top level the
  readout retires an entry long before that, so it needs a testbench that
  holds off the pops, such as the trigger unit testbench.
- The three-bit branch of ``sl_secded_dec`` (lines 59 and 60) needs three
  flipped bits in one word whose syndrome lies past the last position. A
  three-bit fault of that kind in ``mem_error`` would reach it.
- No top-level test drives a counter to 0xFFFF. A drain offering a late
  record in every cycle for 8,192 crossings would.

Formal proofs
-------------

``make px-formal`` runs eight SymbiYosys proofs and one cover run on single
units and then simulates their harnesses, so that every proved property
also runs as a concurrent assertion in Verilator. Each proof is its own
target (``px-formal-<name>``), and sby fails the target on a
counterexample, an undecided induction, a cover left unreached or a
time-out. The harnesses (``dv/px/formal``) drive a
unit with free inputs held to the interface rules. The three copies of every
triplicated register get the same inputs and reset, so the scripts merge
them and the model stays exact. Upsets are left to the fault-injection
campaign.

Each property is written twice in its harness, as an immediate assertion
for SymbiYosys under ``FORMAL`` and as a concurrent assertion for Verilator
otherwise. The k-induction proofs carry helper invariants, which hold in
every reachable state and are proved with the rest.

.. list-table::
   :header-rows: 1

   * - Target
     - Unit and size
     - Engine
     - Result
   * - ``lane-pointers``
     - ``sl_px_hit_lane``, full size
     - ``smtbmc yices``
     - proved (k-induction)
   * - ``lane-record``
     - ``sl_px_hit_lane``, full size
     - ``smtbmc boolector``
     - proved (k-induction)
   * - ``lane-data``
     - ``sl_px_hit_lane``, records with two free bits
     - ``abc bmc3``
     - no failure in 40 cycles (bounded)
   * - ``lane-counts``
     - ``sl_px_hit_lane`` and ``sl_px_bx_table``, full size
     - ``smtbmc yices``
     - proved (k-induction)
   * - ``queue``
     - ``sl_px_trig_queue``, 4 entries of 10 bits
     - ``abc pdr``
     - proved
   * - ``trigger-count``
     - ``sl_px_trigger``, 32 entries, queue memory cut
     - ``smtbmc yices``
     - proved (k-induction)
   * - ``trigger-free``
     - ``sl_px_trigger``, 2 entries, queue memory cut
     - ``smtbmc yices``
     - proved (k-induction)
   * - ``trigger-skip-head``
     - ``sl_px_trigger``, 2 entries, queue memory cut
     - ``smtbmc yices``
     - cover reached in step 44
   * - ``strobe``
     - ``sl_px_timing`` and ``sl_px_readout``, full size
     - ``abc pdr``
     - proved

Drain lane
~~~~~~~~~~

The lane harness builds the timebase as the timing unit drives it. The slot
runs from cycle 1 of the first slot, a RESYNC pulses in cycle 0 of the next
crossing and restarts ``since(c)``, and the configuration changes only
then. The proofs give the lane free crossing numbers and ``since(c)``, so
every acceptance verdict is possible in every cycle. The free pointer
restarts with the lanes at a RESYNC and otherwise moves forward, never past
the write pointer. The rule ``L >= D + W + 3`` guarantees this, because the
row that gives the free pointer has been closed for more than two
crossings, and the lane FIFO drains in two.

- ``lane-pointers``: reservation minus free is at most 512, reservation
  minus write is at most 8, both pointers move by 0 or 1 in a cycle, and
  both restart at zero after a RESYNC.
- ``lane-record``: a record picked at its acceptance, with reserved address
  ``A``, stays between the write and reservation pointers until it is
  written. It is written once, with the write pointer at ``A`` and memory
  address ``A mod 512``, at most 17 cycles after its acceptance (a FIFO of 8
  records and one write slot in two cycles). A record taken by a RESYNC
  leaves the check.
- ``lane-data``: the memory word of that write decodes without error to the
  record taken at the port two cycles before the acceptance. No field of a
  record steers the lane when the crossing numbers are free, so two free
  bits tell the tracked record from the others, and the rest are held at
  zero. This is bounded. Induction with invariants on the FIFO slot and the
  stage register had not finished after 10 minutes (yices) and 5 minutes
  (boolector), nor ``abc pdr`` after 15. The 40 cycles cover the first slot (from cycle 2), a FIFO filled to 8 records,
  the write of its last record 16 cycles later, and FIFO slots used a second
  time.

The count proof runs the lane with the BX table of the block, fed the
lane's closing counts as group 0, and with crossing numbers and
``since(c)`` counted as the timing unit counts them. The harness keeps its
own count of the records accepted for each crossing and not yet closed,
from the acceptance verdicts and the closing rows alone, and empties it at a
RESYNC.

- ``lane-counts``: one count slot, chosen freely and then fixed, is
  followed, so the result holds for every slot. While the slot counts an
  open crossing (from that crossing until its closing read in cycle 3, and
  in the hold register in cycle 4), its entry decodes without error to the
  harness count, once an update in flight is added. Otherwise the harness
  count is zero, and in cycles 6 and 7 the slot of the next crossing is
  empty. In every closing, the count the lane gives the table equals the
  harness count of the closed crossing, so the table's closing pointer
  moves past exactly the records accepted for that crossing. The proof is
  an induction over 4 cycles.

The pointers themselves are not proved against each other. The claim that
reservation minus the closing pointer equals the records accepted and not
yet closed needs the sum of the 32 harness counts as an invariant. Every
try with that sum was stopped undecided on the shared machine: induction
over 4 and 6 cycles after 5 to 10 minutes (yices and bitwuzla, also with
the closing count taken from the count proof and the count array cut),
``abc pdr`` at the 900 s time-out, and a bounded check from reset (``abc
bmc3``) at step 25, where a step took 6 s. Counting the open records by
crossing age instead, so that every step compares neighbouring ages only,
was also undecided after 10 minutes, and it slowed the count proof past 10
minutes as well. Two simulation checks cover the claim:

- In ``px-formal-sim`` the lane harness asserts, in every cycle outside the
  RESYNC cycle, that reservation minus the table's closing pointer equals
  the sum of the harness counts (``a_closing_open``), and that the closing
  pointer lies between the free pointer and the reservation pointer
  (``a_closing_behind_reserve``). The harness free pointer never passes the
  closing pointer, as the free value read from a closed row cannot.
- The lane asserts that reservation minus a closing pointer rebuilt from
  the counts it presents is at most 512 (``a_closing_behind_reserve`` of
  ``sl_px_hit_lane``). The assertion is on in ``px-unit-lane``,
  ``px-unit-smoke``, every ``px-top-test`` run and ``px-formal-sim``, and
  off in the fault-injection builds.

The top-level scoreboard also fails a test if any event's records differ
from the model's, which they would if a closing count moved a row's end
past or short of its crossing's records.

Trigger queue
~~~~~~~~~~~~~

The queue proof runs ``sl_px_trig_queue`` at a depth of 4 with the
simulation model of its macro. Entries hold the fields the queue reads
(skip, ``mem_error``, start and stop) and a tag, 10 bits in all, and their
values are free. The harness writes only below the depth, never in two
cycles running (the trigger unit writes in cycles 3 and 7) and never with a
RESYNC. It pops only a valid head, and within 8 cycles of its arrival.

- The queue holds at most 4 entries, and the three copies of ``head_valid``
  agree.
- An entry picked at its write with ``n`` entries ahead of it is the head,
  intact, once ``n`` pops have passed, and it is still stored until then.
  Any entry may be picked, so no entry is lost, duplicated or reordered.
- While the queue holds an entry, the head is missing for at most 3 cycles
  in a row.
- The picked entry reaches the head within 39 cycles of its write, which is
  3 entries ahead of it, each held for at most 9 cycles, with 3 cycles
  between heads, and 3 more for the first fetch.

Trigger unit
~~~~~~~~~~~~

The trigger harness answers every table read two cycles later with any row.
It sends at most one fast command per crossing, and its readout retires at
most two entries per strobe, only among those popped and not yet sent. The
queue memory is cut, so every read returns any word.

- ``trigger-count`` proves at the full 32 entries that the count is at most
  32, that count plus entries entered in the crossing is at most 32, that
  this sum equals the stored entries plus the popped entries not yet sent
  plus the entered entries not yet written, that the queue memory never
  holds more than the count, and that at most four skip runs wait.
- ``trigger-free`` checks the free pointer of group 0. The row read for an
  empty queue only moves forward, never ends more than 512 records past the
  free pointer, and stays written once written. The queue proof shows that
  the head is the oldest entry written and the next stage the entry behind
  it, so here the head and next entries are held to the harness record of
  the entries written. The free pointer moves forward (or restarts at a
  RESYNC), stays behind the empty-queue value, and never passes the start
  of an event at the head, nor the start of the entry behind a skip entry
  at the head. The entries lie in order between the free pointer and the
  empty-queue value, apart from a skip entry at the head, which the free
  pointer may pass because it holds no records. This order is the
  strengthening invariant, and with the count invariants of
  ``trigger-count`` it closes by induction over 8 cycles at a queue depth
  of 2.
- ``trigger-skip-head`` is a cover run on the same harness. It reaches a
  skip entry at the head with an entry loaded behind it in step 44 (three
  triggers, the third skipped, two entries retired at one strobe, and then
  the run and a capture entering in the same crossing), so the case of the
  free pointer following the entry behind a skip entry is reachable under
  the harness assumptions. The run fails if the cover is not reached
  within 48 steps.

Output strobe
~~~~~~~~~~~~~

The strobe harness runs the real timing unit and readout with every input
free. ``out_strobe`` is high only in cycle 0 of a running slot, first 7
cycles after the slot starts (cycle 0 of crossing 1), and then exactly
every 8 cycles.

Simulation of the harnesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``px-formal-sim`` builds ``tb_sl_px_formal``, which drives all four
harnesses with random stimulus that keeps to their assumptions, with the
concurrent assertions of the harnesses and of the RTL switched on. The lane
harness counts crossings as the timing unit does and stalls its free pointer
in spells of 5,000 cycles, so that the memory fills. Its free pointer stays
behind both the write pointer and the table's closing pointer. The trigger
harness keeps the pointers of all eight groups, at a depth of 32, and holds
back the strobe's retired entries in spells of 5,000 cycles, so that the
queue fills, skip runs form and enter the queue behind events. The run is 4
episodes of 200,000 cycles, each from reset. It fails if the lane writes no
tracked record, drops none for a full memory or closes no crossing with
records, if the queue harness or the trigger unit pops nothing, if no
trigger is skipped, if no skip entry is seen at the head with an entry
behind it, or if no strobe is seen.

Planted faults
~~~~~~~~~~~~~~

``make px-formal-faults`` plants each fault of ``dv/px/formal/faults.tsv``
in its own copy of the RTL and runs the proof there. A k-induction proof
runs as a bounded check of 48 cycles from reset, so that a fault counts as
caught only with a counterexample. Each of the nine faults was caught:

.. list-table::
   :header-rows: 1

   * - Proof
     - Planted fault
     - Failed property
   * - ``lane-pointers``
     - the writer advances in every write slot, staged or not
     - the write pointer behind the reservation
   * - ``lane-record``
     - no record staged in cycle 3
     - write within 17 cycles
   * - ``lane-data``
     - a record goes into the FIFO slot after its own
     - the written record
   * - ``lane-counts``
     - the closing read comes one cycle early, before the last update of its
       crossing
     - the followed slot against the harness count (step 13)
   * - ``queue``
     - the queue fetches the entry after the one due
     - the picked entry at the head
   * - ``trigger-count``
     - the count ignores the entries retired at the strobe
     - the count equals the entries held
   * - ``trigger-free``
     - the free pointer follows the empty-queue value under an event
     - the entries in order behind the free pointer
   * - ``trigger-free``
     - the free pointer moves to the empty-queue value past the entry behind
       a skip entry at the head
     - the entries in order behind the free pointer (step 46)
   * - ``strobe``
     - the strobe register loads one cycle early
     - strobe in cycle 0

Dropping an entry fetched while the next stage moves to the head was tried
first for the queue, and the proof held. The queue fetches that entry again,
because the read address follows the stages that are loaded.

Results
~~~~~~~

Measured with ``make -j2 px-formal`` on an 8-core machine shared with
other builds (load average between 11 and 14), against the RTL as it stood
when this note was written:

.. list-table::
   :header-rows: 1

   * - Target
     - Time
   * - ``lane-pointers``, ``lane-record``, ``trigger-count``
     - 1 to 3 s each
   * - ``lane-data``
     - 18 s
   * - ``lane-counts``
     - 36 s
   * - ``queue``
     - 81 s
   * - ``trigger-free``
     - 19 s
   * - ``trigger-skip-head``
     - 30 s
   * - ``strobe``
     - 5 s
   * - ``px-formal-sim``
     - about 25 s, most of it the Verilator build (19 s)
   * - ``px-formal``, two jobs at a time
     - 2 min 3 s

With a load average of about 18 the same run took 3 min 2 s, the longest
proof being ``queue`` at 116 s, so every proof stays far inside its 900 s.

Every proof passed, the cover was reached, and no property fails on the
RTL. In the simulation (seed 7) the lane wrote 8,907 tracked records,
dropped 438 records for a full memory and closed 49,798 crossings with
records, the queue harness handed out 25,009 picked entries, and the
trigger unit popped 34,247 entries, skipped 14,732 triggers and held a skip
entry at the head with an entry behind it in 366 cycles, with no assertion
failing.

Planted test bugs
-----------------

The table ``dv/px/mutants/mutants.tsv`` holds 30 deliberate test bugs. Each
is a one-line change to the RTL that is applied to a copy of the tree and run
against the unit test named in its row, never switched on in the product.
The lines were drawn once with ``make px-mutants-draw`` (seed
``shoreline-px``), which picks 15 lines with ``shuf`` from the control files
and 15 from the datapath files, and takes each fault from the fixed list of
operators in ``dv/mutants/draw.py``. Later draws only add rows.

A row whose line moves keeps its old and new text and gets the new line
number. A row leaves the table only if its line is gone or it does not
build, with the reason in ``dv/px/mutants/removed.tsv``, and ``make
px-mutants-redraw`` then draws a row of the same class in its place. M02 and
M03 left when the capture was changed to form each table request from the
voted capture state, which removed both lines, and a redraw of two control
lines (seed ``shoreline-px-redraw-1``) added M31 and M32.

.. list-table::
   :header-rows: 1

   * - Class
     - Files
     - Test
   * - Control
     - timing, fast-command decode, slot count, run configuration
     - ``px-unit-timing``
   * - Control
     - slow control, register file, counters
     - ``px-unit-slow``
   * - Control
     - drain lanes and lane control
     - ``px-unit-lane``
   * - Control
     - BX table (the closer)
     - ``px-unit-table``
   * - Control
     - trigger unit, capture, skip runs, trigger queue
     - ``px-unit-trigger``
   * - Control
     - readout sequencer
     - ``px-unit-readout``
   * - Datapath
     - entry encoder and decoder, queue RAM
     - ``px-unit-trigger``
   * - Datapath
     - hit RAM, hit memory, flop array, count array
     - ``px-unit-lane``
   * - Datapath
     - table RAM
     - ``px-unit-table``
   * - Datapath
     - output FIFO, group scan, readout words
     - ``px-unit-readout``
   * - Datapath
     - label history
     - ``px-unit-timing``

Every file has a unit test, so no row runs ``px-top-test``. A build error
or a wall-clock time-out is not a kill, and the cycle watchdog of a
testbench is. ``make px-mutants`` first builds and runs every named test on
an unchanged copy, which must pass, so that a broken testbench cannot pass
for a kill. It then runs every row, hands each survivor that is not waived
to the Yosys equivalence check of ``dv/mutants/prove.py``, and fails on any
row that ends neither killed, proved nor waived. The claims, with their
reasons, are listed in ``dv/px/mutants/equivalent.tsv``, and waivers would
go in ``dv/px/mutants/waivers.tsv``, which is empty. M11 stays in
``equivalent.tsv`` so that its proof with the input copies alike runs in
every ``px-mutants`` run.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - Killed by the unit test as drawn
     - 22
   * - Killed by a check added for the survivor
     - 2 (M06, M30)
   * - Proved equivalent
     - 5 (M04, M07, M17, M23, M25)
   * - Proved only with the input copies alike, counted as waived
     - 1 (M11)

M06 and M30 raise the TMR mismatch event of the trigger unit and of the
readout in every counted cycle, which breaks the rule of the Counters
section that counters 35 and 36 count only cycles with a mismatch. Both
testbenches only checked that some event was seen. Each now ends with a
glitch-free phase (``b_tmr_quiet``) in which the event count must not move.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

The proof elaborates the module of the changed file twice, once with the
mutant, matches the two signal by signal and proves the match with a
two-cycle induction (``equiv_make``, ``equiv_simple`` and
``equiv_induct``). The memory macros are cut: each macro instance is
removed, its outputs become inputs shared by the original and the mutant,
and its inputs become outputs that must agree. This holds for any macro
contents. With the macros mapped to flops instead, the proofs of M04 and M25
had not closed after 50 and 10 minutes, and with the cut each takes a few
seconds.

- M04 changes the default of the BX table's row response, and every field
  of the response is assigned after the default.
- M07 changes the default of a read view of the register file that is
  overwritten at every mapped global address.
- M17, M23 and M25 run a loop one past the last element of a packed array
  (in the output FIFO and the slot vote of the hit memory), which only
  touches bits that do not exist.
- M11 shifts a one instead of a zero into ``flight_last`` of the readout
  sequencer when no record is requested. ``flight_last`` is only read
  together with the flight bit beside it, which is then zero.

The bits of M11 sit in the triplicated sequencer state, so the claim leaves
only those bits unmatched, given as bit ranges of the state vectors, and
every other bit must still match. The proof runs on the harness
``sl_px_read_seq_agreed``, which drives the three copies of every input of
the sequencer alike. The mutant can change the voted pop when two input
copies are upset in different ways in one cycle (two copies request a
record with different size limits while the third makes no request). The
rules of the Upsets section of the interface specification cover one flip
at a time. With one copy upset we expect the voted bit to be the same,
but the proof does not cover it, so M11 counts as one of the two waivers
that the requirements allow.

Run time and CI
~~~~~~~~~~~~~~~

Each copy builds its testbench once and runs it for a few seconds, so the
C++ of the copies is compiled without optimization (``OPT_FAST=-O0``). The
slow-control testbench is the exception. It runs 16 ms of I2C traffic,
which took 267 s without optimization on an idle machine and ran past the
900 s limit of a row beside the other CI lanes, so its evaluation code is
compiled with ``-O1`` (74 s for build and run on an idle machine).
On this machine, under load, the readout testbench built in 569 s with the
default ``-Os`` and in 215 s without optimization a few minutes later, and
its run grew from 1 s to 5 s of CPU time. Rows start in order of how many
rows share their testbench, so the 14 readout builds (13 rows and the
unchanged copy) come first and no long build is left for the end.

We also tried sharing compiled objects between the copies through a
compiler wrapper keyed on the compiled file, its flags and the model's
headers. Two readout rows that their test kills then passed it, because
Verilator compiles most of the model through files that only include other
C++ files, so a changed source never reached the key. The wrapper was
dropped.

The whole target passed twice on this machine with three rows at a time
(``make px-mutants PX_MUTANT_JOBS=3``), with 24 rows killed and 6 proved
each time. The runs took 42.3 minutes (64 CPU minutes) and 29.9 minutes (52
CPU minutes), of which the proofs took 4 and 1.5 minutes, most of it the
register-file proof of M07. The machine was shared with a place-and-route
run and other builds at a load average of 17 to 20, so the figures are
pessimistic. After the last merges, the rows of the timing and slow-control
testbenches (M01, M07, M26 and M32) and their unchanged copies were run
again with ``--only``, because their RTL or testbench had changed, and M07
was proved again. The other rows' files had not changed since the second
run.

CI runs the target as the part ``pxmutants`` in a lane of its own with four
rows at a time, so that it can use all eight cores once the other lanes end.
In the last full ``.ci/run`` (15.4 minutes on a clean clone) the part took
14.7 minutes, as long as the PX lane.

Gate-level simulation
---------------------

The netlist of ``make px-synth`` is simulated with the platform's RVT cell
models and the macro models of ``rtl/macros``, outside CI.

``make px-gl-xstart`` runs the netlist in Icarus Verilog, where every flop
and macro word starts at X. The testbench (``dv/px/gl``) holds ``rst_n`` low
for 30 cycles, releases it 5 cycles before a bunch marker and runs 64
crossings with idle drains and four triggers. At the reset latency of 400
each trigger gives a ``NO_DATA`` event. The run fails if the outputs are
already known before the reset, if ``out_strobe``, ``busy``, ``ts``,
``hit_ready``, ``sda_oe`` or ``out_data`` is unknown in any cycle from the
second cycle of reset on, if an output differs from its reset value before
the first slot, from the slot timing of ``ts`` and ``out_strobe`` or from an
idle ``busy``, ``hit_ready`` and ``sda_oe`` after it, or if no event word
leaves.

``make px-gl-top`` builds the harness, scoreboard and model of
``dv/px/top`` with the netlist in place of the RTL, using the two-state
sequential cell models of ``dv/gl``, and runs one test from random initial
state (``smoke`` on seed 1 unless ``PX_GL_TEST`` and ``PX_GL_SEED`` say
otherwise). The run is scored exactly as an RTL run.

Both ran on the netlist of commit c39196b, whose RTL is the current one
(125,377 cells, +1,312 ps of setup slack with ideal clocks), and
``px-gl-top`` also on seeds 2 and 3 on the netlist of commit 7809b44,
before each I2C synchronizer chain took its own reset copy.

.. list-table::
   :header-rows: 1

   * - Check
     - Measured
     - Target
   * - ``px-gl-xstart``
     - Every output known and as expected in all 553 cycles from the second
       cycle of reset to the end of crossing 63, 63 strobes and four
       ``NO_DATA`` events (8 event words). Compiled in 18 s, ran in 57 s.
     - every control output known from the end of reset on
   * - ``px-gl-top``
     - ``smoke`` passes on seed 1 in 113 s, with 27 events and 155 hit
       words, ``busy`` in 450,440 cycles and every counter read as the
       model predicts. On the earlier netlist seeds 1, 2 and 3
       (``PX_GL_SEED``) passed with 27, 30 and 37 events.
     - pass

Verilating the netlist took 159 s and compiling the model 99 s at two
jobs, on a machine shared with layout runs. No other top-level test and no
upset run have been run on the netlist, and no netlist after layout has been
simulated.
