Shoreline-PX microarchitecture
==============================

The block is built from six units under ``sl_px_top``. Every record is
SEC-DED encoded at the drain port and stays encoded until the readout
decodes it, so a flip anywhere on its way is corrected. Control state is
triplicated with voter feedback. Copy ``k`` of every triplicated register
is reset by reset synchronizer ``k``, and every single-copy control flop
by the majority of the three.

.. code-block:: text

   hit_valid/ready/data x8 --> sl_px_hit_in --> sl_px_hit_mem (8 x 512, SEC-DED) --> sl_px_readout --> out_data x4
                                    |                ^                                    ^
                             closing counts          | free pointers                      | queue head
                                    v                |                                    |
                              sl_px_bx_table (512 rows) <--> sl_px_trigger (capture, queue, skip runs, busy)
                                                                  ^
   fcmd, bx_marker --> sl_px_timing (slot, crossing, BX, orbit, event counter, commands)
   scl, sda <--> sl_px_slow_ctrl (I2C target, register file, counters)

Pointers
--------

Each group's memory is a circular buffer of 512 records with four pointers
of 10 bits (address and wrap bit):

- reservation: records accepted, owned by the lane;
- write: records written, owned by the lane's writer;
- closing: records of closed crossings, owned by the table;
- free: start of the oldest record still needed, owned by the trigger unit.

A record is given its address when it is accepted, so the closing pointer
can run ahead of the write pointer by the records still in the lane FIFO.
The lane is full when reservation minus free is 512. The rule
``L >= D + W + 3`` keeps every record of a window written before the
readout can reach it, because a lane FIFO of 8 records empties in two
crossings.

The free pointer is the start of the queue head (the event being sent or
the next one), or with an empty queue the end pointer of row ``c - L - 2``
(the start of a trigger decoded in crossing ``c - 1`` and captured in
``c``). Until that row has been written since the start it keeps its start
value, and a double error in that row leaves it unchanged. A skip entry
holds no records, so while one is the head the free pointer follows the
entry behind it, or row ``c - L - 2`` if there is none. Otherwise a long
run of skipped triggers would hold records that no event needs and fill
the memory. A skip entry carries, as its start, the free value of an empty
queue in the crossing it entered the queue, so the pointer never moves
backwards.

A lane writes the count of a record taken in cycle ``k`` by the end of
cycle ``k + 3``, so the closing read in cycle 3 sees a record taken in cycle
7 of the crossing before. The last accepted timestamp is open until its
crossing is closed. The free-pointer row is read in cycle 0, ahead of the
capture rows, because an event captured in a crossing can be sent whole
before a later read of that crossing would answer, and the pointer would
then step back to the row of the crossing before.

The count array of each lane is cleared entry by entry ahead of use after
reset and RESYNC. The lane corrects a record at the port check, where the
acceptance rules need its fields, and again when it leaves the FIFO, so
errors in the lane are counted as buffer errors and the memory receives a
clean code (see Drain lanes).

The queue count that decides skips and ``busy`` is not the occupancy of
the queue memory. An entry leaves the memory when its trailer enters the
output FIFO (``pop``), which frees its records, but it leaves the count
only when its last trailer leaves on the links. The readout marks the last
trailer of each entry in the output FIFO and reports at each strobe how
many such trailers it sent (``retire``), so the count follows what the
ports show.

Slot schedule
-------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Output words and ``out_strobe``. Command pulses (``cmd``) and the
       trigger of the previous crossing's decode are valid.
   * - 0, 2, 4, 6
     - Hit-memory write slots, one record per group.
   * - 1, 3, 5, 7
     - Hit-memory read slots for the readout.
   * - 0 to 5
     - Table reads by the trigger unit: the free-pointer row and up to
       ``W + 1`` capture rows.
   * - 3
     - Lanes read and clear the closing crossing's count entry.
   * - 4
     - Closing counts valid to the table.
   * - 4 to 6
     - Fast-command samples in 4, 5 and 6.
   * - 6
     - Closing write of the table row.
   * - 7
     - Fast-command decode.

Unit interfaces
---------------

Signals with three copies feed the matching copy of a triplicated register
in the receiver. Types are those of ``sl_px_pkg``.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Copies
     - Meaning
   * - ``tick`` (``sl_px_tick_t``)
     - timing
     - all
     - 3
     - Slot running, cycle, crossing ``c`` mod 512 and ``since(c)``.
   * - ``rcfg`` (``sl_px_rcfg_t``)
     - timing
     - all
     - 3
     - Active run configuration.
   * - ``rcfg_shadow``
     - slow control
     - timing
     - 1
     - Shadow configuration, checked and applied at RESYNC.
   * - ``cmd`` (``sl_px_cmd_t``)
     - timing
     - lanes, table, trigger, readout
     - 3
     - RESYNC and COUNTER_RESET pulses in cycle 0 of crossing ``k + 1``.
   * - ``trig`` (``sl_px_trig_t``)
     - timing
     - trigger
     - 3
     - Trigger of the previous crossing's decode, cycle 0, with ``t`` and
       the event number.
   * - ``close`` (``sl_px_close_t``)
     - timing
     - lanes, table
     - 3
     - Crossing ``b = c - D - 1`` and whether it is at or after the start,
       held for the whole crossing.
   * - ``close_bx``
     - timing
     - table
     - 1
     - BX label of crossing ``b`` from the SEC-DED label history, held from
       cycle 2 to the end of the crossing.
   * - ``counts`` (``sl_px_counts_t``)
     - lanes
     - table
     - 1
     - Count, lost mark and double-error mark of crossing ``b`` per group,
       from cycle 4.
   * - ``free`` (``8 x PtrW``)
     - trigger
     - lanes
     - 3
     - Free pointer per group. Only moves forward.
   * - ``mem_wr`` (``sl_px_mem_wr_t``, 8)
     - lanes
     - hit memory
     - 1
     - One encoded record per group in each write slot.
   * - ``mem_rd_req`` / ``mem_rd_rsp``
     - readout / hit memory
     - hit memory / readout
     - 1
     - Read request in a read slot, corrected record exactly
       ``MemReadLatency`` cycles later.
   * - ``row_req`` / ``row_rsp``
     - trigger / table
     - table / trigger
     - 1
     - Table read in cycles 0 to 5, decoded row exactly
       ``TableReadLatency`` cycles later, with whether it was written since
       the start.
   * - ``head`` (``sl_px_event_t``), ``head_valid``
     - trigger
     - readout
     - 1, 3
     - Queue head, decoded and held while valid.
   * - ``pop``
     - readout
     - trigger
     - 3
     - One-cycle pulse once the head's trailer is in the output FIFO. The
       head is not valid in the next cycle.
   * - ``retire`` (2 bits)
     - readout
     - trigger
     - 3
     - Entries whose last trailer left at this strobe (0 to 2), cycle 0.
   * - ``evt`` (``sl_px_evt_t``)
     - every unit
     - slow control
     - 1
     - Counter events, ORed in the top.
   * - ``skip_lost``
     - trigger
     - slow control
     - 1
     - A trigger was lost to a fifth run, voted, for ``ERROR.SKIP_OVERFLOW``.
   * - ``lost_count``
     - table
     - slow control
     - 1
     - A closing count was lost to a double error, voted, for
       ``ERROR.RESYNC_NEEDED``.

Timing
------

``sl_px_timing`` holds the slot phase (run flag, marker seen, cycle), the
crossing state (sequence number, ``since``, BX, orbit, event number), the
command pulses, ``ts`` and the active run configuration, each in a
triplicated register with voter feedback. The slot phase is the shared
``sl_slot_phase``. One ``sl_fcmd_vote`` samples
``fcmd`` in cycles 4 to 6 and decodes in cycle 7, which is also the last
cycle of the slot, so the decoded command feeds the next value of every
copy at the edge into cycle 0 of crossing ``k + 1``. Counters, pulses and
the active configuration therefore all change at that edge.

The first-slot marker is only seen at the end of its cycle 0. The run flag,
``STATUS.RUNNING`` and ``ts`` leave their reset values in cycle 1 of the
first slot, and the first ``out_strobe`` falls in crossing 1. ``ts`` is its
own triplicated register with reset value 511, loaded with the next
sequence number while the slot runs.

The orbit counter advances when BX becomes 0 from another value, so an
ORBIT_START in a crossing with BX 0 does not count an orbit twice (it is
still an orbit error).

``close`` is computed for each copy from that copy's sequence number,
``since`` and ``D``, so a flip reaches one copy of the receivers only. The
BX label history is a 32-entry flop array of 18-bit SEC-DED words
(``sl_ram_flop``). The label of crossing ``c`` is written in cycle 1 of
``c``, row ``b`` is read in cycle 0, and the corrected label is held on
``close_bx`` from cycle 2. Corrections are counted only while ``close`` is
valid, because older rows may not have been written since the reset.

At a RESYNC, ``sl_px_run_cfg`` checks the shadow values held in cycle 7 of
crossing ``r`` against the rules of the Configuration section and loads
them whole, or keeps the active set and pulses ``cfg_refused`` to slow
control in cycle 0 of ``r + 1``.

Besides the shared signals, the timing unit drives these to slow control.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``running_o``
     - Slot running, voted.
   * - ``bx_o``, ``orbit_o``, ``event_count_o``
     - Voted BX, orbit count and number of the next trigger.
   * - ``cfg_refused_o``
     - One-cycle pulse when a RESYNC refused the shadow set.

Drain lanes
-----------

``sl_px_hit_in`` holds eight ``sl_px_hit_lane`` instances, the sum for
counter 43 and the lanes' events. A record goes through these stages,
counted from the cycle ``h`` in which it is taken:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``h``
     - Port: the record is encoded (31 bits) and registered.
   * - ``h + 1``
     - Check: the code is decoded, the mask and late rules are applied, and
       the corrected record is encoded again.
   * - ``h + 2``
     - Decision: out of order, then full. An accepted record takes the
       reservation pointer as its address and enters the FIFO.
   * - ``h + 3``
     - Count: entry ``ts mod 32`` is incremented, or marked lost after a
       full drop.

A record taken in cycle 7 (6) is still in the check (decision) stage in
cycle 0 (1) of the next crossing, so those stages step back one crossing
in those cycles to use the crossing and ``since`` of the take. The check
flags, the last accepted timestamp ``u``, the pointers and ``hit_ready``
form one triplicated register per lane. Each copy's next value comes from the voted
state and that copy's ``tick``, ``rcfg``, ``cmd`` and ``free``. The codes
are single flops protected by their own SEC-DED.

We keep ``u`` with an open mark, set at every acceptance and cleared once
the age of ``u`` passes ``D``. The order check therefore never compares
with a ``u`` whose crossing has closed, however long the group stays
quiet.

The FIFO has 8 slots indexed by the low bits of the reservation and write
pointers, so a record's address is the write pointer when it leaves and is
not stored. The writer reads the head in cycles 1, 3, 5 and 7, corrects it,
encodes it again and drives it on ``mem_wr`` in the following write slot.
A head with a double error is written with two bits inverted rather than
skipped. Its address was counted at closing, and an older record left there
would read as valid. The readout reports the poisoned word as a memory
double error.

``hit_ready`` is set one cycle ahead in the lane's triplicated register and
leaves through the vote. It is high while the records in the FIFO, in the
port and check registers and taken in this cycle, less one written in this
cycle, are fewer than 8. Records under check hold FIFO space until they are
dropped, so the FIFO cannot overflow. A single ready flop would let one
flip hold back a record of age ``D`` into the next crossing, where it is
late and missing from every event whose window holds it, or let a ninth
record in. The decision still drops such a ninth record and counts a
buffer double error.

Count array
~~~~~~~~~~~

Each lane has 32 entries of a 10-bit count and a lost mark, stored as 16-bit
SEC-DED words in flops (``sl_px_flop_array``) with an update port and a
clear port. In cycle 3 of a crossing with ``close.valid`` the lane reads
entry ``b mod 32`` into a hold register and clears it. The hold register
keeps the code and ``counts`` is its decoded value, so an upset while the
table reads it is corrected. A record of crossing ``b`` taken in cycle 7 of
crossing ``b + D`` updates its entry in cycle 2 of the closing crossing, one
cycle before the read. The assertion ``a_close_after_updates`` checks that
no update of the entry being closed comes at or after the read.

The array is never cleared at once. Entry ``c + 1`` is cleared in cycle 5 of
every crossing ``c``, and entry 0 in every cycle before the first slot. A
record of crossing ``c`` has a timestamp from ``c - D`` to ``c``, so nothing
reaches entry ``c + 1`` before crossing ``c + 1``, and in steady operation
the entry is already clear from its own closing. After a RESYNC decoded in
crossing ``r``, entry ``s`` was cleared in ``r`` and every later entry is
cleared the crossing before it can be used, while no entry is read before
its closing. We chose this over a valid bit per entry because those bits
would be control state whose flip clears a count, so they would need
triplicating (96 flops per lane), whereas the rolling clear uses the clear
port in a cycle where it is idle.

A double error in an entry cannot be corrected, and a wrong count would
shift the closing pointer of the group until the next RESYNC. We make the
damage safe and visible instead:

- An update that reads a double error writes the entry back with two bits
  inverted, so the error survives until the closing read.
- A hold register with a double error gives the table a count of zero, a
  lost mark and ``counts.bad``. With a zero count the closing pointer can
  only lag the records, so the free pointer never passes a record still
  needed and never moves backwards.

RESYNC
~~~~~~

In cycle 0 of the start crossing the lane restarts the reservation and
write pointers, clears the open mark of ``u`` and empties the port and
check registers. The two records these can hold were taken in cycles 6 and
7 of crossing ``r`` and have not been judged yet. They are discarded with
the buffered records, whatever their group, age or order. The lane's share
of counter 43 is reservation minus free plus those records, taken in cycle
0 while ``free`` still holds its old value. ``sl_px_hit_in`` adds the eight
shares and drives the sum on ``discard_o`` for one cycle, in cycle 2. The
trigger unit restarts its free pointers at the same edge as the lanes (new
value from cycle 1), which the lane assertions on ``free`` rely on.

Hit memory
----------

``sl_px_hit_mem`` holds one ``sl_px_hit_ram`` per group, two
``fakeram7_256x32`` macros selected by address bit 8. The voted slot cycle
decides the port: lanes write in even cycles and the readout reads in odd
cycles. A request outside its slot is ignored and fails an assertion. The
word of the requested group is registered encoded at the end of the
macro's output cycle, so the decoded record, ``single_err`` and
``double_err`` reach ``mem_rd_rsp`` exactly two cycles after the request.
Corrections and double errors are counted once per read.

BX table
--------

``sl_px_bx_table`` keeps the eight closing pointers, the lost-count flag and
its read pipeline in one triplicated register. In cycle 4 of a crossing
with ``close.valid`` each copy adds ``counts.count[g]`` to its pointer. In
cycle 6 the voted pointers, ``counts.lost``, ``close_bx`` and the
lost-count flag are encoded (101 data bits, 109-bit code) and written to
row ``b`` of two ``fakeram_256x128`` macros behind ``sl_px_table_ram``.

The lost-count flag is set when ``counts.bad`` is seen in cycles 4 to 6 of
a closing and is cleared only by RESYNC. Every row closed while it is set
carries it as ``suspect``, row ``b`` included, because its end is already
short by the lost count. The voted ``lost_count_o`` pulses in the cycle
after each such sighting and sets ``ERROR.RESYNC_NEEDED``. A read asked for in cycle 6 would collide with
that write, so it is dropped and fails an assertion.

A read in cycle ``t`` is answered in ``t + 2``. The macro word is registered
encoded in ``t + 1`` and decoded onto ``row_rsp``. ``written`` is set in
cycle ``t`` from the start rule, age ``c - row`` at most ``since(c)``, which
matches the rows actually written for every row at least ``D + 2``
crossings old. That covers every row the trigger unit asks for.
Corrections and double errors are counted for written rows only, because
the others may hold any content from power-up.

Trigger unit
------------

``sl_px_trigger`` holds the capture (``sl_px_capture``), the skip FIFO
(``sl_px_skip_runs``), the queue (``sl_px_trig_queue``) and, in its own
triplicated register, the queue count, the entries that entered in this
crossing, busy and the free pointers. Each copy's next value comes from the
voted state and that copy's ``tick``, ``rcfg``, ``cmd``, ``trig``, ``pop``
and ``retire``.

Row ``c - L - 2`` is both the free-pointer row of crossing ``c`` and row
``t - 1`` of the trigger captured in ``c``, so it is read once, in cycle 0.
Rows ``t`` to ``t + W - 1`` follow in cycles 1 to ``W``, and the last row
is back in cycle ``W + 2``. Each request is formed in its own cycle from
the voted crossing and capture state, so no single flop can send a read to
another row and move the free value. A row not written since the start gives
the start value 0 and BX label 4,095, and its double-error flag is ignored
because such a row may hold anything. A double error in a written row of
the capture empties the event and sets ``MEM_ERROR``, and in the free row
it also keeps the free value of the previous crossing. A written row
marked ``suspect`` empties the event in the same way, but its ends, label
and lost marks are used as usual, for the free value too. HITS_LOST is the
OR of the lost marks of the clean written rows.

The capture state, including the event number, label, flags and stop
pointers being gathered, is one triplicated register. These fields decide
how many records an event reads, so a single copy of them could make one
event read up to a whole memory and delay every event behind it. The
entry leaves the voted state straight into the queue's encoder.

In cycle 0 the unit takes the count after the strobe's ``retire``, moves
the oldest run into the queue if the count is below 32, then captures the
trigger or adds it to the skip FIFO. A trigger lost to a fifth run is given
to slow control as ``skip_lost_o`` from the voted step, besides its counter
event. The run is written in cycle 3 with the
free value read in cycle 2 as its start and stop, and the capture is
written in cycle 7. Both count from cycle 0 of the next crossing. The count
drives ``QUEUE_LEVEL``, and ``busy`` is loaded from it at the end of
cycle 1.

Entries are 217 bits, stored as four SEC-DED segments of 55 bits (62-bit
codes, 248 of the 256 macro bits) in one ``fakeram7_64x256`` behind
``sl_px_queue_ram``. The head and next stages are codeword registers filled
from the macro in cycles without a write. The head is decoded on the way
out, so an upset there never reaches ``head``, and a stage with a single
error is written back corrected, so each error is counted once. An entry
with a double error leaves as an empty event with ``MEM_ERROR``, never as a
skip run, and holds the free pointers. The head stage is refilled only in a
cycle without a pop, so after a pop the next head is valid two cycles
later. A capture into an empty queue is the head from cycle 2 of the next
crossing.

The free pointers follow the rule of the Pointers section, and they hold
whenever the next value is not known yet (a head being fetched, or the
entry behind a skip head not yet staged).

A RESYNC empties the queue, the skip FIFO and the stages in cycle 0 of
crossing ``r + 1``. The readout pops, in that cycle, an entry whose header
it wrote, so the entries still stored are those dropped unseen.
``discard_o`` carries their number plus the runs still waiting in cycle 1.
A skip entry that had sent some of its events and had none open at the
RESYNC counts as dropped.

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``busy_o``
     - Voted busy, from cycle 2 to cycle 1 of the next crossing.
   * - ``level_o``
     - Queue count of the crossing, for ``QUEUE_LEVEL``.
   * - ``discard_o``
     - Entries dropped by a RESYNC, in cycle 1, otherwise zero.

Readout
-------

``sl_px_read_seq`` keeps the event state in one triplicated register:
open event, records left, the record to request, records requested, the
requests in flight, the pending trailer of an event without reads, the pop
and the event index of a skip entry. The CRC, the hit count, TRUNCATED,
MEM_ERROR and the groups of the requests in flight are payload in one copy.

The header is written in the head's first valid cycle if the output FIFO
has room for two words. If that cycle is a read slot the first record is
requested at once, straight from the head through the group scan, and later
requests are set one cycle ahead. ``sl_px_group_scan`` finds the next
non-empty range in the cycle of a request, so an empty group costs no read
slot. A response becomes a hit word in the cycle it arrives. The last one
is written together with the trailer, and the pop goes out in that cycle.
An event boundary therefore costs one read slot and brings two words, which
keeps the output ahead of the links. With two slots lost per boundary the
readout only just keeps up, and we saw a dropped record surface as an IDLE
word after its event had ended.

The FIFO level, the trailer of the open event and the requests in flight
never exceed 16 words. A header needs room for itself and its trailer, and
a request one word, so a trailer (including a RESYNC trailer) always fits.
``SIZE_LIMIT`` counts requested records, so a record lost to a double error
still counts.

The output FIFO (``sl_px_out_fifo``) holds 16 words of 33 bits, the word
and a mark for the last trailer of an entry, as 40-bit SEC-DED codes in
flops with two write ports. In cycle 7 the four oldest words are decoded
into the ``out_data`` register, and the triplicated strobe and ``retire``
(the marks among those words) are set for cycle 0.

At a RESYNC the open event's trailer is written with RESYNC set in cycle 0
of ``r + 1`` from the words written so far, and the pop leaves in the same
cycle. A request set for that cycle is withheld, and responses still due
are ignored.

The first request of an event runs from the trigger unit's head stage,
through its decoder and the group scan, to the hit-memory macro address in
one cycle. It is the longest path of the two units.

Slow control
------------

``sl_px_slow_ctrl`` takes the pins through ``sl_i2c_port``, the three voted
chains of two-flop synchronizers and spike filters and the I2C target shared
with the autoencoder, here with upper address bits ``0b0101`` and filters
of 18 cycles. SDA is filtered two cycles later than SCL, as in the
autoencoder, and one synchronizer flip cannot move a filtered edge. The register
file keeps the shadow set (reset values ``RcfgReset``) and the captured
upper bytes of the multi-byte live values in triplicated registers, and the
sticky error bits in the shared ``sl_error_reg``. The 45 counters are one triplicated
register of 16-bit saturating counts. A clear wins over an event in the
same cycle.

Counters 43 and 44 add, in every cycle, the numbers that the lanes and the
trigger unit drive on ``discard_o``. These are zero outside a RESYNC, so no
strobe is needed. The sticky ``ERROR`` bits are set only from voted
state: ``CONFIG_REFUSED`` from the timing unit's triplicated refusal
pulse, ``SKIP_OVERFLOW`` from ``skip_lost_i``, ``RESYNC_NEEDED`` from
``lost_count_i`` and ``UNMAPPED`` from the triplicated I2C target. The
counter event registers are single copies, so a flip there can add a
count but sets no error bit.

.. list-table::
   :header-rows: 1

   * - Port
     - From
     - Meaning
   * - ``discard_hits_i``
     - lanes
     - Records dropped by a RESYNC, added to counter 43.
   * - ``discard_entries_i``
     - trigger
     - Queue entries and skip runs dropped by a RESYNC, added to counter
       44.
   * - ``busy_i``, ``queue_level_i``
     - trigger
     - ``STATUS.BUSY`` and ``QUEUE_LEVEL``.
   * - ``running_i``, ``bx_i``, ``orbit_i``, ``event_count_i``,
       ``cfg_refused_i``
     - timing
     - ``STATUS.RUNNING``, live values and ``ERROR.CONFIG_REFUSED``.
   * - ``skip_lost_i``
     - trigger
     - ``ERROR.SKIP_OVERFLOW``.
   * - ``lost_count_i``
     - table
     - ``ERROR.RESYNC_NEEDED``.
   * - ``rcfg_i`` (3 copies)
     - timing
     - Active set for ``ACTIVE_*``, voted in the register file.

Registers
---------

``sw/sl_px_regs.h`` gives software the register map and the counter
indices. ``dv/px/sw/check_regs.py`` compares it with the register map and
counter table of the interface specification and fails on any
disagreement. The bytes 0x0055 and 0x0059 inside the ``ACTIVE_*`` range
mirror the holes between the shadow registers and are unmapped. The upper
bytes of the active values are read live, since only the values listed as
live in the specification are captured.
