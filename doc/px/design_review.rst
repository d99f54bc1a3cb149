Shoreline-PX design review
==========================

The plan was reviewed before design work by a reviewer who had no part in
it and got only the requirements and the plan. The specification and the
microarchitecture note that came out of the plan were then reviewed the
same way, with only the requirements, the specification, the note and the
package of interface types. Each reviewer worked concrete cases through the
design and reported only faults that a case could show. Each row gives the
failing case, its severity, what the design does about it and the test or
run that covers it.

Review of the plan
------------------

The recomputed budgets held: the table port serves 7 of 8 cycles, the
hit-memory slots 8 of 16, 512 rows cover ``L`` up to 500, a group holds
about 200 of 512 records at the reference load, and the output is about 9%
busy.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 28 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - PX-DR-1
     - The order check compared a record with the group's last accepted
       timestamp mod 512. After 515 quiet crossings the old timestamp reads
       as 3 crossings old, so on-time records are dropped as out of order.
     - serious
     - The order check applies only while the last accepted timestamp is
       open, that is until its crossing is closed.
     - ``quiet``, ``records``, ``lane`` unit test
   * - PX-DR-2
     - After reset the free pointer read table rows that were never
       written, and a random row that decodes clean stopped a group for
       good. Clearing 512 rows takes up to 512 crossings.
     - serious
     - No clear. The crossings since the start tell which rows are
       written, the free pointers hold their start value until then, and a
       capture that needs an unwritten row flags ``NO_DATA``.
     - ``no_data``, ``reset``, ``table`` unit test
   * - PX-DR-3
     - The full test ignored records still in the input FIFO, so a counted
       record could not be written and every later event was shifted.
     - serious
     - The address is reserved at acceptance against the free pointer, so
       every counted record is written and the closer reads only counts.
     - ``full``, ``sustained``, ``lane`` unit test
   * - PX-DR-4
     - A flip in a lane's input register turned ``ts`` 100 into 108, which
       became the last timestamp, so later records of 101 to 107 were
       dropped and several events were spoiled.
     - serious
     - Records are SEC-DED encoded before the first flop and checked on the
       corrected fields, and the last timestamp is triplicated.
     - ``lane`` unit test (flips in the port register and the
       last-timestamp copies), ``px-fi-ci``
   * - PX-DR-5
     - A skip entry carried no BX label, and a COUNTER_RESET inside a run
       gave wrong event numbers.
     - serious
     - Skipped events carry the reserved label 4,095. Runs wait in a
       four-run skip FIFO, and a COUNTER_RESET closes the current run.
     - ``bursts``, ``busy``, ``skip_resync``

Review of the specification
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 28 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - PX-R2-1
     - The last accepted timestamp ``u`` was judged open by its age mod
       512, so after 512 quiet crossings a stale ``u`` read as 5
       crossings old and dropped an on-time record as out of order.
     - serious
     - ``u`` is open from its acceptance until its crossing is closed.
       The lane keeps an open mark that ends when the age passes ``D``.
     - ``quiet`` (515 and 1,539 quiet crossings), ``lane`` unit test
   * - PX-R2-2
     - The count array was never cleared. After a RESYNC a count left in
       slot 3 by crossing 995 was read for crossing 1027, so an event
       sent records of later crossings.
     - serious
     - Every count and lost mark is zero at the start. The lane clears
       entry ``c + 1`` in every crossing ``c`` and entry 0 before the
       first slot.
     - ``resync``, ``no_data``, ``lane`` unit test
   * - PX-R2-3
     - A skip entry at the head held the free pointer for the whole run,
       so 200 skipped triggers at 4 records per crossing filled the
       memory and later events lost their hits.
     - serious
     - While a skip entry is the head, the free pointer follows the entry
       behind it, or row ``c - L - 2`` if there is none.
     - ``bursts``, ``skip_resync``, ``trigger`` unit test
   * - PX-R2-4
     - The specification counted lane FIFO errors at the port check while
       the note carried the code unchecked, and a dropped FIFO record
       would have left an old record at its reserved address.
     - serious
     - The lane corrects a record at the port check and again when it
       leaves the FIFO. A FIFO double error is written as a double error
       at its address, so its event gets ``MEM_ERROR``.
     - ``lane`` unit test (flips in the FIFO), ``mem_error``
   * - PX-R2-5
     - The rule of no IDLE word while events wait contradicted the header
       deadline of ``k + 3``, because the first crossing of a new event
       cannot be full.
     - serious
     - No IDLE word is sent in crossing ``x`` while an event captured in
       ``x - 3`` or earlier has words left, except one per double-error
       drop.
     - every top-level test (the scoreboard checks the rule in every
       crossing), ``latency``
   * - PX-R2-6
     - The readout had no slack over 4 words per crossing, so a double
       error or a pipeline bubble at an event boundary left an IDLE word.
     - minor
     - A double-error drop may leave one IDLE word. Headers and trailers
       use no read slot.
     - ``mem_error``, ``reference``
   * - PX-R2-7
     - The skip decision and ``busy`` depended on the cycle of the
       internal pop, which the ports do not show.
     - serious
     - An entry counts until the strobe that carries its last trailer,
       reported by the readout as ``retire``. The count in cycle 0
       decides the crossing.
     - ``busy``, ``bursts``
   * - PX-R2-8
     - Whether a double-error record counts against ``SIZE_LIMIT`` was
       open, which gave three different trailers.
     - serious
     - ``SIZE_LIMIT`` counts records read, a dropped record included, and
       ``TRUNCATED`` means records were not read.
     - ``size_limit``, ``mem_error``
   * - PX-R2-9
     - A double error in row ``t - 1`` or in the free-pointer row had no
       outcome, so garbage could become a free pointer.
     - serious
     - A double error in row ``t - 1`` or a window row gives an event
       without hits and ``MEM_ERROR`` (BX 4,095 for row ``t``). The free
       pointer keeps its value.
     - ``mem_error``, ``trigger`` unit test
   * - PX-R2-10
     - Hits latched before the first slot carried ``ts`` 0 and were taken
       as hits of crossing 0.
     - serious
     - ``ts`` holds 511 until the first slot, so such hits are late. The
       matrix must be reset with the block.
     - ``smoke``, ``reset``
   * - PX-R2-11
     - A smaller ``N`` applied at a RESYNC while BX was above it let BX
       run to the reserved label 4,095.
     - serious
     - A crossing with BX ``N - 1`` or above is followed by BX 0.
     - ``orbit_resync``
   * - PX-R2-12
     - The orbit counter could advance once or twice for an ORBIT_START
       on BX ``N - 1``, and ``RUNNING`` was undefined.
     - minor
     - The orbit counter advances once per crossing with BX 0 that
       follows another BX, COUNTER_RESET first. ``RUNNING`` is set from
       the first slot.
     - ``orbit``, ``registers``, ``timing`` unit test
   * - PX-R2-13
     - Counters 43 and 44 had no exact definition.
     - minor
     - Both are defined, with the bounds that a RESYNC between events
       allows.
     - ``resync``, ``skip_resync``
   * - PX-R2-14
     - A ``NO_DATA`` event could take a lost mark from before the start.
     - minor
     - Only crossings at or after ``s`` set ``HITS_LOST``.
     - ``no_data``, ``full``
   * - PX-R2-15
     - The CRC text allowed two bit orders.
     - minor
     - The CRC is named CRC-8/GSM-A with its check value and a worked
       header.
     - ``model_self``, ``scoreboard``
   * - PX-R2-16
     - The drain guarantee used an undefined average and could not be
       tested.
     - minor
     - A drain that offers at most 4 records in every crossing never sees
       ``hit_ready`` low.
     - ``sustained``
   * - PX-R2-17
     - The Meeting requests row on COUNTER_RESET inside a run gave the
       wrong number for a captured trigger.
     - minor
     - The next trigger gets number 0, whether it is skipped or captured.
     - ``bursts``
