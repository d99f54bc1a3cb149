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

The count array of each lane is cleared at reset and at RESYNC, because
the closing read reaches an entry only 32 crossings after the start. The
lane decodes a record once, at the port check, to apply the acceptance
rules to the corrected fields. It carries the code as received into the
FIFO and the memory, so errors on the way are corrected and counted when
the readout reads the record.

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
     - Count and lost mark of crossing ``b`` per group, from cycle 4.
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
