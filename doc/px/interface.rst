Shoreline-PX interface specification
====================================

Shoreline-PX is the hit buffer and trigger matcher of a hybrid pixel
readout chip. The pixel matrix stamps every hit with the crossing number
that the block drives to it, and eight column-group drains hand the hits
over in time order. The block keeps every hit for the trigger latency
``L``. For each trigger it sends one event with the hits of the triggered
crossings on four output links and frees the rest. The block runs on one
320 MHz clock that is locked to the 40 MHz bunch clock, so every crossing
is a slot of exactly 8 core cycles, numbered 0 to 7.

This document specifies what is seen at the ports and in the registers, to
the level a testbench or a reference model needs. The internal
organisation is in the Shoreline-PX microarchitecture note.

Ports
-----

All inputs are sampled on the rising edge of ``clk``. All outputs come from
flops, except ``out_strobe``, ``busy``, ``ts`` and ``hit_ready``, which are
the majority of three flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 320 MHz, locked to the bunch clock.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``bx_marker``
     - in
     - 1
     - Bunch-phase marker. High for one cycle in every 8, in crossing
       cycle 0.
   * - ``fcmd``
     - in
     - 8
     - Fast command, one code per crossing.
   * - ``ts``
     - out
     - 9
     - Timestamp for the matrix, the crossing sequence number mod 512.
   * - ``hit_valid``
     - in
     - 8
     - Drain ``g`` offers a record.
   * - ``hit_data``
     - in
     - 8 x 25
     - Record of drain ``g`` in bits ``[25g+24:25g]``.
   * - ``hit_ready``
     - out
     - 8
     - Lane ``g`` takes the record in this cycle if ``hit_valid[g]`` is
       high.
   * - ``out_data``
     - out
     - 4 x 32
     - Output words. Link ``j`` carries bits ``[32j+31:32j]``.
   * - ``out_strobe``
     - out
     - 1
     - High for one cycle per crossing, in crossing cycle 0, when new words
       appear on ``out_data``.
   * - ``busy``
     - out
     - 1
     - The trigger queue holds at least ``BUSY_LEVEL`` entries.
   * - ``scl_i``
     - in
     - 1
     - I2C clock.
   * - ``sda_i``
     - in
     - 1
     - I2C data, as seen on the pad.
   * - ``sda_oe``
     - out
     - 1
     - Pulls SDA low when high (open drain).
   * - ``i2c_addr``
     - in
     - 3
     - Strap pins, the low three bits of the I2C target address.

Clock, reset and the slot
-------------------------

Reset
~~~~~

While ``rst_n`` is low every control register is held at its reset value,
``out_strobe``, ``busy``, ``hit_ready`` and ``sda_oe`` are low,
``out_data`` is zero, ``ts`` is 511 and no I2C byte is acknowledged. The
release of ``rst_n`` passes through three reset synchronizers, one for each
copy of the triplicated state, and takes effect two or three cycles after
the rising edge. Memories and buffers are not reset. Every pointer that
addresses them is, so nothing written before the reset is ever read.

A reset asserted while events flow takes effect at once, at any slot phase,
and the block then starts exactly as after power-up. Records, queued events
and words that have not left are lost, and the shadow registers are back
at their reset values. The pixel matrix must be reset with the block,
because a hit latched before the reset carries a timestamp that the block
cannot tell from a new one.

No port accepts a transfer while the logic behind it is in reset.
``hit_ready`` is low, and fast commands, ``bx_marker`` and I2C transfers are
ignored. The rules of the autoencoder for a staggered release apply
unchanged: a unit's triplicated state takes a request only when at least
two of its copies are out of reset, copies released a cycle apart disagree
until the late copy has loaded once, and such a release is not counted as
a mismatch. A pulse on one synchronizer output resets that copy of every
triplicated register alone, and the vote restores it in the next cycle.
Flops kept in one copy are reset by the majority of the three synchronizer
outputs.

The first slot
~~~~~~~~~~~~~~

After the reset release the timing unit watches ``bx_marker``. The first
slot is the crossing whose cycle 0 is a ``bx_marker`` cycle that follows
the previous ``bx_marker`` cycle by exactly 8 cycles. Both markers must
come after the internal reset release. A transient restarts the count, so
the first slot starts at the second regular marker after the last
transient, and a transient between the first two regular markers delays it
by one crossing. In the first slot the crossing sequence number, the BX
counter, the orbit counter and the event counter are zero, and the buffer
starts filling (the start crossing ``s`` is 0).
``STATUS.RUNNING`` is set from the first slot on.

From then on the slot counts by itself. A later marker outside cycle 0 is
counted as a phase error and otherwise ignored. Until the first slot,
``hit_ready`` and ``out_strobe`` stay low and ``ts`` holds 511, so a hit
latched before the first slot is late in every crossing. The block knows
the first slot only in its cycle 0, so ``ts`` becomes 0 in cycle 1 of the
first slot, ``hit_ready`` rises in cycle 2 of it, and the first
``out_strobe`` is in cycle 0 of crossing 1.

Crossing numbers
~~~~~~~~~~~~~~~~

The crossing sequence number ``c`` counts every slot, wraps at 512 and is
touched by no fast command. ``ts`` holds ``c`` from cycle 0 to cycle 7 of
crossing ``c``, except in the first slot (see above). Every rule below that subtracts crossing numbers does so
mod 512. Because ``L`` is at most 500, no rule compares crossings more than
502 apart.

The start crossing ``s`` is the first slot after reset, or the crossing
after a RESYNC. The buffer holds no record with a timestamp before ``s``.
``since(c) = c - s`` counts the crossings since the start and saturates at
1023.

Fast commands
-------------

``fcmd`` holds one code for a whole crossing. The code of crossing ``k``
must be stable from cycle 3 to cycle 7. The block samples it in cycles 4,
5 and 6, votes bit by bit, and decodes the voted byte in cycle 7 against
the 16 codewords of the (8,4) extended Hamming code. A byte at distance one
from a codeword is corrected to it and counted. A byte at distance two or
more from every codeword is counted as detected and treated as IDLE.
Commands are decoded only while the slot runs. Their effects start in
crossing ``k + 1``.

.. list-table::
   :header-rows: 1

   * - Code
     - Command
     - Effect, for a code received in crossing ``k``
   * - ``0x00``
     - IDLE
     - none
   * - ``0x1E``
     - ORBIT_START
     - Crossing ``k + 1`` has BX 0. If crossing ``k`` did not have BX
       ``N - 1``, this is an orbit error and is counted. The orbit counter
       advances.
   * - ``0x33``
     - COUNTER_RESET
     - The orbit counter is zero in crossing ``k + 1`` and the next trigger
       gets event number 0. BX is unchanged. The current skip run is
       closed.
   * - ``0x4B``
     - TRIGGER
     - One event for crossing ``t = k - L``, see below.
   * - ``0x55``
     - RESYNC
     - Restart of the buffer, see below.
   * - others
     - reserved
     - none (``0x2D`` LINK_RESET of the autoencoder table is reserved
       here)

The BX counter runs from 0 to ``N - 1``. A crossing with BX ``N - 1`` or
above is followed by BX 0, so a smaller ``N`` applied at a RESYNC takes
effect without reaching the reserved label. ``N`` is at most 4,095, so BX
labels end at 4,094 and 4,095 is free as a reserved label. The orbit
counter (24 bits, wrapping) advances once in every crossing with BX 0 that
follows a crossing with another BX, whether by wrap or by ORBIT_START. A
COUNTER_RESET takes precedence, so the orbit counter is zero in crossing
``k + 1`` even if that crossing begins an orbit.

Hit records
-----------

Record format
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 24:16
     - Timestamp ``ts``, the value of ``ts`` that the pixel latched
   * - 15:13
     - Column within the group
   * - 12:4
     - Row
   * - 3:0
     - Time over threshold (ToT)

Acceptance
~~~~~~~~~~

A record is taken when ``hit_valid[g]`` and ``hit_ready[g]`` are both high.
Its age is ``a = c - ts``, with ``c`` the crossing of the cycle in which it
is taken. The lane applies these rules in order, with the active
configuration:

#. Group masked (``GROUP_MASK`` bit clear): the record is drained and
   dropped without a count.
#. Late: ``a > D`` or ``a > since(c)``. Dropped and counted as late. A
   record from the future reads as very old and is late too.
#. Out of order: the group's last accepted timestamp ``u`` is still open
   and the record is older than ``u`` (``a > c - u``). Dropped and counted
   as out of order. ``u`` is open from the acceptance of its record until
   crossing ``u`` is closed (see Closing), and no ``u`` is open after reset
   or RESYNC. Once ``u`` is closed, any record with ``a <= D`` is in order,
   however long the group was quiet.
#. Full: the group's memory already holds 512 records that are not yet
   freed. Dropped, counted as full, and crossing ``ts`` of the group is
   marked lost.
#. Otherwise the record is accepted, and it becomes ``u``.

A record equal in timestamp to ``u`` is in order. Every accepted record is
written to the memory and kept until every event that holds it has been
sent. The count and lost mark of every crossing start at zero at ``s``. Each group's records
are kept in arrival order, which, by the rules above, is timestamp order.

Flow control
~~~~~~~~~~~~

Each lane has an input FIFO of 8 records and writes 4 records per crossing
into its memory. A record taken in cycle ``h`` is held in the lane's port
register in cycle ``h + 1`` and in its check register in cycle ``h + 2``,
where it is dropped or enters the FIFO. The oldest record leaves the FIFO
in each write slot (cycles 0, 2, 4 and 6) that follows a cycle in which the
FIFO held a record. While the slot runs, ``hit_ready[g]`` is high in a
cycle when, in the cycle before, the records in the FIFO, in the port and
check registers and taken in that cycle, less one leaving the FIFO in that
cycle, were fewer than 8, and in cycle 1 of the start crossing after a
RESYNC. A record under check therefore holds its place until it is dropped.
A drain that offers at most 4 records in every crossing never sees
``hit_ready`` low while the slot runs. The memory is never the cause of
backpressure: a full memory drops records instead.

Closing
~~~~~~~

In every crossing ``c`` with ``since(c) > D`` the block closes crossing
``b = c - D - 1``. No record with timestamp ``b`` can be accepted from then
on. The closed crossing's row holds, for each group, the position after its
last record with a timestamp up to ``b``, its lost mark, and the BX label
that crossing ``b`` had.

Triggers and events
-------------------

Trigger
~~~~~~~

A TRIGGER decoded in crossing ``k`` asks for the hits of crossings ``t`` to
``t + W - 1``, where ``t = k - L``. It gets the current event number, and
the event counter (16 bits) then increments and wraps. The event is
captured in crossing ``k + 1`` and holds:

- every accepted record of a group in the mask whose timestamp lies in the
  window, once, in group order and then in arrival order;
- the BX label that crossing ``t`` had;
- ``HITS_LOST`` if a crossing of the window at or after ``s`` is marked
  lost in any group, taken from the rows read without a double error;
- ``NO_DATA`` if the window began before the start (``t`` before ``s``,
  that is ``since(k) < L``). Such an event holds the records of the window
  from ``s`` on, and its BX label is 4,095 if crossing ``t`` is before
  ``s``.

A trigger with ``t = s`` is not ``NO_DATA`` and holds every record of its
window, because the buffer held nothing before ``s``.

A row not written since the start gives the start value whatever its
double-error flag, because it may hold anything. A double error in the
table row of crossing ``t - 1`` or of any crossing of the window gives an event without hits, with ``MEM_ERROR`` set and, if the
row of ``t`` is among them, BX label 4,095.

A double error in the count entry of crossing ``b`` in a group, or in the
held closing count of ``b``, cannot be corrected. The block then takes the
count of ``b`` in that group as zero and marks ``b`` lost in that group.
The rows from ``b`` on then place the group's records wrongly, and the
memory keeps up to the lost count of records more than it needs, so it
can fill earlier. Every event of a trigger decoded before the next RESYNC whose
window ends at or after ``b`` (``t + W - 1`` at or after ``b``) is sent
without hits and with ``MEM_ERROR`` set. Its BX label and ``HITS_LOST``
come from the rows as for any other event, and a skipped trigger still
gives its ``SKIPPED`` event. Events whose window ends before
``b`` are not affected, and neither are events of triggers decoded after
the RESYNC. The error takes effect at the closing of ``b``, which also sets
``ERROR.RESYNC_NEEDED``. If a RESYNC comes before that closing, the entry
is discarded with the others and has no effect.

The rule ``L >= D + W + 3`` guarantees that every crossing of the window
has been closed when the event is captured. At ``L = D + W + 3``, a record
of crossing ``t + W - 1`` accepted in cycle 7 of crossing ``t + W - 1 + D``
is in the event of ``t``.

Queue, skipped triggers and busy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Captured events wait in a queue of 32 entries. An entry counts in the
queue from the end of the crossing in which it enters until the strobe
that carries its last trailer. The count taken in cycle 0, after that
cycle's strobe, decides the crossing: ``busy`` is high from cycle 2 of the
crossing to cycle 1 of the next while that count is at least
``BUSY_LEVEL``, and ``QUEUE_LEVEL`` reads it.

A trigger captured in a crossing whose count is 32, or that finds older
skipped triggers still waiting, is skipped. Its event number is used all the same. Consecutive
skipped triggers form a run (first event number, count). Up to four runs
wait in a skip FIFO. A COUNTER_RESET closes the current run, so a run never
spans a counter reset, and a run also closes when it reaches 65,535
triggers. In every crossing whose count is below 32, the oldest run enters the
queue as one entry, and the crossing's trigger is then captured only if
the count plus that entry is still below 32 and no other run waits. The
readout sends it as one empty event per skipped trigger, with numbers
``first`` to ``first + count - 1``, BX label 4,095 and ``SKIPPED`` set.
Every trigger therefore produces exactly one event, in order, and event
numbers stay contiguous.

Only if a fifth run would be needed are triggers lost. Each lost trigger is
counted in counter 27 only, sets ``ERROR.SKIP_OVERFLOW``, and its event
number is missing from the output.

Readout
~~~~~~~

The readout takes the queue entries in order. For an event it sends a
header, one hit word per record of groups 0 to 7, and a trailer. It reads at
most ``SIZE_LIMIT`` records of the event and sets ``TRUNCATED`` if any
record was not read, so with ``SIZE_LIMIT`` 0 an event has no hit words
and ``TRUNCATED`` is set if its window held records. A record that cannot
be corrected (a double error in
the hit memory) counts as read but is not sent, and the event gets
``MEM_ERROR``.

Output
~~~~~~

Words wait in an output FIFO. In cycle 0 of every crossing from crossing 1
on, ``out_strobe`` is high and ``out_data`` carries the next four
words of the FIFO on links 0 to 3, in order. A link without a word carries
the IDLE word. ``out_data`` holds its value until the next strobe.

- With the queue and the output FIFO empty, the header of a trigger
  decoded in crossing ``k`` leaves in crossing ``k + 3`` at the latest.
- While events wait, the readout keeps up with the links. No link carries
  an IDLE word in crossing ``x`` while an event captured in crossing
  ``x - 3`` or earlier still has words to send, except one IDLE word for
  each record of such an event dropped for a double error.

Event format
~~~~~~~~~~~~

Every word begins with a 2-bit type in bits 31:30.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - IDLE
     - 31:0
     - ``0x2AAA_AAAA``
   * - HEADER
     - 31:30 = ``01``, 29:28 zero, 27:12, 11:0
     - Event number, BX label
   * - HIT
     - 31:30 = ``10``, 29:27, 26:24, 23:15, 14:11, 10:9, 8:0 zero
     - Group, column, row, ToT, offset ``ts - t`` in the window
   * - TRAILER
     - 31:30 = ``11``, 29:20, 19:14, 13:8 zero, 7:0
     - Hit count, flags, CRC-8

The trailer flags are, from bit 19 down: ``SKIPPED``, ``TRUNCATED``,
``HITS_LOST``, ``MEM_ERROR``, ``NO_DATA`` and ``RESYNC``. The hit count is
the number of hit words of the event. A skipped-trigger event is a header
with BX label 4,095 and a trailer with hit count 0 and only ``SKIPPED``
set.

The CRC covers the header and the hit words of the event in order. It uses
the polynomial ``x^8 + x^4 + x^3 + x^2 + 1`` (0x1D), a zero initial value
and no final inversion. Each word is shifted in from bit 31 down to bit 0,
and the register's bit 7 is the trailer's bit 7. This is the CRC-8/GSM-A of
the usual catalogues, whose check value over the ASCII string
``123456789`` is 0x37. A header ``0x4000_0FFF`` alone gives 0xF3.

RESYNC
~~~~~~

A RESYNC decoded in crossing ``r`` restarts the buffer at crossing
``s = r + 1``:

- The event being sent ends at once with a trailer that has ``RESYNC``
  set, carries the hit count and CRC of the words sent, and keeps the flags
  gathered so far. ``TRUNCATED`` is set only if the readout had reached
  ``SIZE_LIMIT`` before the cut. A record whose read is still under way is
  not sent. An event whose header has not yet been written is dropped with
  the queue. Words already in the output FIFO are sent.
- Queued entries and skip runs are dropped, and so are the records held in
  the lane FIFOs and memories. A record taken in cycle 6 or 7 of crossing
  ``r`` is not yet checked when the RESYNC takes effect, so it is dropped
  with them, whatever its group, age or order. Counter 43 adds, over the
  groups, the records between the free pointer and the reservation pointer
  and the records taken but not yet checked. Counter 44
  adds the queue entries whose header had not been written and the skip
  runs still waiting. A skip entry with no event open at the RESYNC counts
  as one, even if some of its events were sent.
- The event counter restarts at 0, and the shadow configuration is applied
  if it passes the checks below.
- BX, orbit and crossing counters are unchanged.

Triggers decoded after the RESYNC whose window begins before ``s`` give
``NO_DATA`` events.

Configuration
-------------

The run configuration (``L``, ``W``, ``D``, group mask, size limit, busy
level and orbit length ``N``) lives in shadow registers. It is applied at
reset, with the reset values, and at each RESYNC, if every check passes:

- ``16 <= L <= 500``, ``1 <= W <= 4``, ``D <= 24`` and
  ``L >= D + W + 3``;
- ``1 <= BUSY_LEVEL <= 32``;
- ``N >= 16``.

If any check fails, the whole set is refused, the active configuration
stays, and ``ERROR.CONFIG_REFUSED`` is set. The RESYNC itself still takes
place. The active values can be read back.

Slow control
------------

I2C target
~~~~~~~~~~

The target address is ``0b0101`` followed by ``i2c_addr[2:0]``. SCL and SDA
pass through synchronizers and a filter that ignores any pulse shorter
than 18 cycles (56.25 ns). The target samples SDA on the rising edge of SCL
and changes SDA at most 40 cycles after the falling edge of SCL. It runs up
to 1 MHz.

The target sees an SCL edge 18 cycles after it reaches the pin and an SDA
edge 20 cycles after. A level first sampled at the clock edge that starts
cycle ``k`` is seen in cycle ``k + 18`` on SCL and ``k + 20`` on SDA. A
written byte takes effect when the target sees the SCL fall that ends its
eighth bit, as it starts the ACK. The target writes it in the next cycle,
and the register holds it from the cycle after. A read byte is taken from
its register in the cycle after the target sees the SCL fall that ends the
address byte, or the SCL rise of the controller's ACK of the byte before.

- A write transfer is START, address with R/W low, the register address
  high byte, the register address low byte, then data bytes. Each data
  byte is written to the current register address, which then increments.
- A read transfer is START (or repeated START), address with R/W high, then
  bytes read from the current register address, which increments after
  each byte. The controller ACKs to continue and NACKs the last byte.
- The register address is kept between transfers.
- The target ACKs its own address and every byte of a write transfer,
  including bytes written to unmapped or read-only registers. It ACKs no
  other address and does nothing while in reset. A START that begins in
  reset or within 40 cycles after the release may or may not be seen.
- A STOP or START in the middle of a byte abandons that byte.

Register access
~~~~~~~~~~~~~~~

Registers are 8 bits at 16-bit byte addresses. An access to an unmapped
address reads as zero, is not written and sets ``ERROR.UNMAPPED``, and so
does a write to a read-only register. Bits outside a register's fields are
not stored and read as zero. A multi-byte live value (counters, BX, orbit
count, event counter) is read atomically: reading its lowest byte captures
the whole value, and reading its other bytes returns the captured value.
Shadow registers can be written at any time and take effect at the next
RESYNC.

Register map
~~~~~~~~~~~~

Access: RO read only, WO write only (reads zero), SH shadow (read and
write, applied at RESYNC). Multi-byte values are little-endian.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x50
     -
   * - 0x0001
     - ``VERSION``
     - RO
     - 0x01
     -
   * - 0x0002
     - ``CONTROL``
     - WO
     - 0x00
     - [1] ``CLEAR_COUNTERS``, [2] ``CLEAR_ERRORS``
   * - 0x0003
     - ``STATUS``
     - RO
     - 0x00
     - [0] ``RUNNING``, [1] ``BUSY``
   * - 0x0005
     - ``ERROR``
     - RO
     - 0x00
     - sticky, cleared by ``CONTROL.CLEAR_ERRORS`` only: [0]
       ``CONFIG_REFUSED``, [1] ``SKIP_OVERFLOW``, [2] ``RESYNC_NEEDED``,
       [7] ``UNMAPPED``
   * - 0x0010, 0x0011
     - ``LATENCY``
     - SH
     - 400
     - 9 bits, ``L``
   * - 0x0012
     - ``WINDOW``
     - SH
     - 2
     - [2:0] ``W``
   * - 0x0013
     - ``DRAIN``
     - SH
     - 16
     - [4:0] ``D``
   * - 0x0014
     - ``GROUP_MASK``
     - SH
     - 0xFF
     - bit per group, 1 enables
   * - 0x0016, 0x0017
     - ``SIZE_LIMIT``
     - SH
     - 1023
     - 10 bits, hit words per event
   * - 0x0018
     - ``BUSY_LEVEL``
     - SH
     - 24
     - [5:0]
   * - 0x001A, 0x001B
     - ``ORBIT_LEN``
     - SH
     - 3564
     - 12 bits, ``N``
   * - 0x0040, 0x0041
     - ``BX``
     - RO
     - 0
     - 12 bits
   * - 0x0042 to 0x0044
     - ``ORBIT_COUNT``
     - RO
     - 0
     - 24 bits
   * - 0x0046, 0x0047
     - ``EVENT_COUNT``
     - RO
     - 0
     - number of the next trigger
   * - 0x0048
     - ``QUEUE_LEVEL``
     - RO
     - 0
     - [5:0] queue entries
   * - 0x0050 to 0x005B
     - ``ACTIVE_*``
     - RO
     - as the shadow
     - active values, at the shadow address plus 0x40. The holes (0x0055
       and 0x0059) are unmapped, and the bytes are read live, since they
       change only at a RESYNC.
   * - 0x0300 + 2i
     - ``COUNTER[i]``
     - RO
     - 0
     - 16-bit saturating counters, table below

Counters
~~~~~~~~

Each counter saturates at 0xFFFF and is cleared by
``CONTROL.CLEAR_COUNTERS``. Counters 0 to 42 count the cycles in which at
least one of their events occurred. Counters 43 and 44 add a number at each
RESYNC.

.. list-table::
   :header-rows: 1

   * - i
     - Counter
   * - 0 to 7
     - Records of group ``i`` dropped as late
   * - 8 to 15
     - Records of group ``i - 8`` dropped as out of order
   * - 16 to 23
     - Records of group ``i - 16`` dropped for a full memory
   * - 24
     - TRIGGER commands decoded
   * - 25
     - Triggers skipped (queued later as skip runs)
   * - 26
     - Events sent (trailers written)
   * - 27
     - Triggers lost to a fifth skip run
   * - 28
     - Single errors corrected in records read from the hit memory
   * - 29
     - Hit-memory double errors
   * - 30
     - Single errors corrected in the other buffers (record checks at the
       port, lane FIFOs, count arrays, BX table, label history, trigger
       queue, output FIFO)
   * - 31
     - Double errors in the other buffers
   * - 32 to 37
     - Triplicated-register mismatches in timing, lanes, BX table,
       trigger unit, readout and slow control
   * - 38
     - Fast-command codes corrected
   * - 39
     - Fast-command codes detected as uncorrectable
   * - 40
     - Orbit errors
   * - 41
     - Phase errors (``bx_marker`` outside cycle 0)
   * - 42
     - RESYNC commands
   * - 43
     - Records discarded by RESYNC (held in the lanes and memories)
   * - 44
     - Queue entries discarded by RESYNC

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Behaviour
   * - Fast-command byte one bit off a codeword
     - Corrected and counted
   * - Fast-command byte two bits off
     - Treated as IDLE and counted
   * - ORBIT_START not on BX ``N - 1``
     - BX resynchronised, counted
   * - ``bx_marker`` off cycle 0
     - Counted, slot unchanged
   * - Single error in a record in the hit memory
     - Corrected when read, counted (28), the record is sent intact
   * - Double error in a record in the hit memory
     - Record not sent, event flagged ``MEM_ERROR``, counted (29)
   * - Single error in a record at the port check or in the lane FIFO
     - Corrected, counted (30), the record is sent intact
   * - Double error in a record in the lane FIFO
     - Counted (31). The record keeps its address and is written as a
       double error, so it is not sent, its event gets ``MEM_ERROR`` and
       the read counts it again (29).
   * - Double error in a record at the port check
     - Record dropped before it gets an address, counted (31)
   * - Three or more flipped bits in one hit-memory word
     - Beyond the code. The record is either sent with wrong content and
       counted as a single error (28), or dropped as a double error (29,
       ``MEM_ERROR``). The event keeps a correct hit count and CRC over the
       words sent, and no other event is affected.
   * - Double error in the count entry or the held closing count of
       crossing ``b``
     - Counted (31) at each read of the entry. The count is taken as zero
       and ``b`` is marked lost in that group. Until the next RESYNC every
       event whose window ends at or after ``b`` is sent without hits and
       with ``MEM_ERROR``. ``RESYNC_NEEDED`` is set.
   * - Single error in a count array, BX table row, label history, queue
       entry or output FIFO word
     - Corrected and counted (30). A queue entry may be read, and its
       error counted, once or twice while it waits.
   * - Double error in a BX table row of a window or of ``t - 1``
     - Event without hits, ``MEM_ERROR``, counted (31)
   * - Double error in the BX table row read for the free pointer
     - Free pointer unchanged in that crossing, counted (31)
   * - Double error in another buffer
     - Counted. The affected event may be wrong.
   * - Trigger queue full
     - Trigger skipped, sent later as a ``SKIPPED`` event
   * - Fifth skip run needed
     - Trigger lost, ``SKIP_OVERFLOW``, counted
   * - Shadow configuration fails a check at RESYNC
     - Active configuration kept, ``CONFIG_REFUSED``

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two fast commands in one crossing
     - Impossible, one code per crossing.
   * - A skip run and the crossing's trigger for the last queue entry
     - The run enters the queue and the trigger is skipped.
   * - Two skip runs waiting and room for two entries
     - The oldest run enters the queue, and the crossing's trigger is
       skipped behind the other run.
   * - An event sent whole in the crossing it was captured in
     - No record from its start on is freed in that crossing.
   * - COUNTER_RESET while a skip run is open
     - The run is closed. The next trigger gets number 0, whether it is
       skipped or captured.
   * - RESYNC while a trigger of the previous crossing is being captured
     - The captured event is dropped with the queue.
   * - Shadow write in the crossing of a RESYNC
     - The values held in cycle 7 of crossing ``r`` are applied. A byte
       written in cycle 7 or later takes effect at the next RESYNC.
   * - A record taken in the cycle its crossing ``ts`` is closed
     - Impossible. A record of crossing ``b`` taken in crossing ``c`` is
       late.
   * - A record accepted in cycle 7 of crossing ``b + D``
     - Counted in crossing ``b``'s row, which is closed in the next
       crossing.
   * - Memory full while the readout frees records
     - A record is accepted if the space was freed in an earlier cycle.
       Which cycle frees the space is not specified, so a test may only
       check that every dropped record was counted and marked lost.
   * - RESYNC while the readout is between events
     - Counters 43 and 44 depend on how far the readout had got, so a test
       checks them against the records and entries that could have been
       waiting.
   * - ``CLEAR_COUNTERS`` and an event in the same cycle
     - The counter reads zero afterwards.
   * - Reading a counter's low byte in the cycle of an event
     - The captured value may or may not include that event.

Upsets
------

These rules hold for a single flip of any flop of the block:

- No flip moves ``out_strobe``, ``ts`` or ``hit_ready``, and none sets an
  ``ERROR`` bit.
- A flip in triplicated or ECC-protected state changes no event. No event
  or hit is lost, duplicated, reordered, corrupted or delayed, and
  ``busy`` does not move.
- A flip in a datapath flop spoils at most one event, and delays or skips
  no other event.

The counters above report the corrections.
