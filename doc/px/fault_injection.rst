Shoreline-PX fault injection
============================

We flip single flops of ``sl_px_top`` in a Verilator model and compare the
links, ``out_strobe``, ``ts``, ``busy`` and ``hit_ready`` with an unflipped
run of the same stimulus. The unflipped run is driven by the top-level
harness and scored against the reference model, so the campaign judges the
flipped block against a run that is itself checked. The target is the Upsets section of
the interface specification, applied to every flop of the block. No single
flip moves ``out_strobe``, ``ts`` or ``hit_ready`` or sets an ``ERROR``
bit. A flip in triplicated or ECC-protected state changes no event and does
not move ``busy``. A flip in a datapath flop spoils at most one event and
delays or skips no other.

The method is the one of the autoencoder campaign (Fault injection):
flops listed from Verilator's elaborated tree, an unflipped run with
checkpoints, flipped replays from the checkpoint before the flip, and a
rule per class of flop.

How a flip is run
-----------------

The model is built in ``build/px-fi`` with ``--public-flat-rw``,
``--savable`` and ``--no-assert`` and the prefix ``Vsl_px_dut``.
``dv/px/fi/Vsl_px_top.h`` gives the top-level harness a ``Vsl_px_top``
that records every eval before passing it on, so the harness, its plans and
its scoreboard run unchanged. The plans are compiled into the campaign
driver from the top-level test source.

- During the unflipped run the recorder keeps the inputs of every eval, the
  outputs at the start of every cycle, the words of every strobe, and
  every access of the macros. A checkpoint (saved model and a copy of every
  flop) is taken every 16 crossings around the regions where flips land.
- A flip restores the checkpoint before its cycle and replays the recorded
  inputs. The bit is inverted right after the edge that ends the previous
  cycle, and one eval with unchanged inputs lets the logic behind it settle,
  asynchronous resets included, before the outputs of the cycle are read.
- Two inputs follow the flipped block rather than the recording. SDA is
  the recorded controller level and the flipped ``sda_oe``. Each drain
  offers its records in the recorded order, from the cycle the unflipped
  run first offered them, and holds a record until the flipped
  ``hit_ready`` takes it.
- From the first checkpoint after the flip, every flop but the upset
  counters is compared with the unflipped run. The replay ends once they
  agree and every drain has handed over as many records, or after 1,100
  crossings (``L = 500`` of the reference load and the 1,000-crossing queue
  backlog of the bursts). It also ends when the only difference left is in
  macro words that the unflipped run neither reads nor writes before the
  end of the watch.

Each stimulus runs in its own process, which forks the workers after the
unflipped run, and the workers share the checkpoints.

Stimuli
-------

Both stimuli are plans of the top-level test, on seed ``PX_FI_SEED``
(default 1).

- ``reference`` is the reference load as it is: ``L = 500``, ``W = 4``,
  0.4 hits per group and crossing and one trigger in 40 crossings for
  100,000 crossings after the I2C set-up.
- ``heavy`` is the ``bursts`` test (``L = 64``, 36 triggers in a row behind
  events of 128 hits, skip runs split by COUNTER_RESET, a fifth run lost)
  with a RESYNC 40 crossings after the last COUNTER_RESET, while the queue
  is full and skip runs wait, and a second burst of 100 triggers 100
  crossings later, which outruns the links so that skip runs form again
  and are sent. The RESYNC changes what the bursts test checks of its full
  queue, so its own checks are dropped and the scoreboard alone judges the
  unflipped run. It sends 31 skipped events and cuts one event at the
  RESYNC.

A flip lands in one of these regions, chosen with the weights given, at a
cycle drawn uniformly in the region.

.. list-table::
   :header-rows: 1

   * - Region
     - Crossings
     - Weight
   * - First slot
     - 3 before the first slot to 4 after it, which covers the end of the
       reset and the release
     - 15
   * - Around each RESYNC
     - 4 before the decode to 12 after it (one in ``reference``, two in
       ``heavy``)
     - 25, shared
   * - Traffic
     - 1,024 from 64 before the first trigger
     - 60

Flop classes
------------

The flop list is made by ``dv/fi/flops.py`` from the elaborated tree of
``sl_px_top``. A second elaboration with ``SYNTHESIS`` defined marks the
214 variables that exist only for assertions (``$past`` history, sequence
states and reference registers such as the lanes' ``closing_q``), which
are left out. Every other flop must be public in the model, or the
campaign stops. Flips are drawn per pool with the weights below and then
uniformly over the bits of the pool, because a uniform draw over all bits
would put nine flips in ten into the macros.

.. list-table::
   :header-rows: 1

   * - Class
     - Pool
     - Flops
     - Bits
     - Weight
   * - Triplicated
     - Triplicated registers
     - ``g_copy[k].copy_q`` of every ``sl_tmr_reg`` (38 registers)
     - 7,389
     - 24
   * -
     - Reset synchronizers
     - ``u_rst_gen.g_sync[k].u_sync.sync_q``
     - 6
     - 8
   * - ECC
     - Hit memory
     - ``mem`` of the 16 ``fakeram7_256x32`` macros
     - 131,072
     - 8
   * -
     - BX table
     - ``mem`` of the two ``fakeram_256x128`` macros
     - 65,536
     - 8
   * -
     - Trigger queue
     - ``mem`` of the ``fakeram7_64x256`` macro
     - 16,384
     - 4
   * -
     - Flop arrays
     - ``mem_q`` of the lane FIFOs and count arrays, the label history and
       the output FIFO
     - 7,296
     - 6
   * -
     - Code registers
     - Registers that hold a codeword decoded where it is used: the lanes'
       ``port_code_q``, ``check_code_q``, ``stage_code_q`` and count
       ``hold_q``, ``rsp_code_q`` of the hit memory and the table,
       ``head_code`` and ``next_code`` of the queue, the label history's
       read register and the macros' ``rd_out``
     - 2,550
     - 6
   * - Datapath
     - Datapath
     - Everything else: counter event registers, the output register
       ``out_data_o``, the readout's load register, the hit
       memory read control, the RESYNC discard sums, the
       I2C synchronizers and filter skew, the fast-command samples
     - 589
     - 32

In a macro pool, half of the flips go to a word that the unflipped run
reads in the region, at a cycle between its last write and the read. The
other half fall uniformly, and these seldom meet a word that an event reads
before it is written again.

Acceptance
----------

The link words of both runs are split into events from the event open at
the start of the replay. IDLE words are skipped wherever they are, and
words outside an event form an event without a header. After a replay
that recovered, the words are the unflipped ones, so both runs are split
on until both stand between events. The two lists are aligned by content
(longest common subsequence), which gives:

- lost events, sent by the unflipped run and not seen whole;
- extra events, seen and not sent by the unflipped run;
- moved events, sent whole and in order, but with their first or last word
  in another crossing, and among them the delayed events, whose first or
  last word is later than in the unflipped run.

A word that turns into a trailer splits its event in two, and the second
part has no header. Such a part is taken with the event it came from. The
number of changed events is the larger of the lost events and the extra
events with a header, or one if only headerless parts were added. An event
is spoiled when it is changed or delayed.

The rule is judged per flop class. A flip is a miss when:

- any flop moved ``out_strobe``, ``ts`` or ``hit_ready`` in any cycle of
  the replay, or
  left a bit of the voted ``ERROR`` register set at a checkpoint where the
  unflipped run had it clear;
- a triplicated or ECC flop changed or moved an event, or moved ``busy``;
- a datapath flop spoiled more than one event.

For a datapath flip, the words that a spoiled event sends after a false
trailer still count with that event, but a later event that they hold back
is spoiled too. An event of another trigger that is delayed, skipped or
changed is therefore a miss, even when it arrives intact. An event that
leaves earlier, because a spoiled event ahead of it lost words, is not
delayed, and the summary lists such flips without judging them.

The summary also reports, without judging them, flips that changed
``sda_oe``, datapath flips that moved ``busy``, flips whose state still
differed at the end of the watch, and flips counted by counters 28 to 37. The summary fails when the harness
did not pass the unflipped run, when a self-test failed, when a worker
is missing or a flip did not run, and on a flip line it cannot parse. A miss
listed in ``dv/px/known_failures.tsv`` as ``px-fi-ci:<stimulus>:<flop>``
or ``px-fi-full:<stimulus>:<flop>`` is printed and does not fail its
target.

Checks of the campaign
----------------------

Before the flips, each stimulus process checks its own machinery, and a
failure stops the campaign.

- A replay without a flip in every region must give back the unflipped
  run, outputs, state and counters.
- Bit 0 flipped in all three ``ts`` copies must move ``ts``.
- Two bits flipped in a hit-memory word before it is read must change an
  event (a double error).
- Link words changed by hand must be counted as the rules say: an event
  number changed is one changed event, a hit word turned into a trailer is
  one changed event, an event replaced by IDLE words is one lost event,
  and an event sent one crossing late is one moved event, which is a miss
  for protected state only. An event changed together with a later event
  sent one crossing late must be a datapath miss.

Results
-------

``make px-fi-full BUILD=build PX_FI_JOBS=2`` ran 10,000 flips of each
stimulus, seed 1, two workers, on the RTL of commit 7809b44 (triplicated capture
load and ``hit_ready``, ``ERROR`` bits set from voted state, the lost-count
rule and the shared error register). Both unflipped runs passed the harness
and every self-test passed. The flips took 247 s (reference) and 140 s
(heavy) after unflipped runs of 31 s and 11 s, and the target took 9 min
30 s with the model rebuilt on the shared machine. In the
table, moved counts the flips that moved an intact event to other
crossings, state left behind the flips whose state still differed from the
unflipped run at the end of the watch, and counted the flips that raised
one of counters 28 to 37. The numbers in parentheses are the flips aimed at
words read later.

After the three I2C pin chains got separate synchronizer resets, ``make
px-fi-full PX_FI_JOBS=3`` ran again on that RTL (commit 8698594), seed 1:
20,000 flips, no miss, 70 s and 61 s for the flips of the two stimuli. The
table below is from the earlier run.

.. list-table::
   :header-rows: 1

   * - Class and pool
     - Flips
     - Misses
     - Changed an event
     - Moved
     - State left behind
     - Counted
   * - Triplicated registers
     - 5,003
     - 0
     - 0
     - 0
     - 0
     - 4,809
   * - Reset synchronizers
     - 1,701
     - 0
     - 0
     - 0
     - 0
     - 1,636
   * - Hit memory (words read later)
     - 1,172 (572)
     - 0 (0)
     - 0 (0)
     - 0 (0)
     - 588 (366)
     - 8 (545)
   * - BX table (words read later)
     - 808 (780)
     - 0 (0)
     - 0 (0)
     - 0 (0)
     - 0 (0)
     - 210 (438)
   * - Trigger queue (words read later)
     - 570 (240)
     - 0 (0)
     - 0 (0)
     - 0 (0)
     - 419 (158)
     - 7 (228)
   * - Flop arrays
     - 1,225
     - 0
     - 0
     - 0
     - 83
     - 251
   * - Code registers
     - 1,186
     - 0
     - 0
     - 0
     - 112
     - 65
   * - Datapath
     - 6,743
     - 0
     - 207
     - 0
     - 835
     - 716

There was no miss. No flip moved ``out_strobe``, ``ts`` or ``hit_ready``
or set an ``ERROR`` bit, no triplicated or ECC flip changed or moved an
event or moved ``busy``, and no datapath flip moved an event. The regions
were reached as drawn: 3,013 flips in the first slot, 5,003 around a RESYNC
and 11,984 in the traffic. Of the 2,561 flips whose state still differed at
the end of the watch, 1,528 were only in macro words that were not read
again, and 784 are in ``held_q`` of the hit input, which is loaded at a
RESYNC and read only in the cycle after it. Most of the rest are lane FIFO
entries, the readout's load register and queue code stages that are not
used again within the watch.

The datapath flips that changed an event changed one each: 175 in the
output register ``out_data_o``, 25 in the readout's load register, 4 in the
hit memory's read group register and 3 in the timing unit's BX label
register. 10 flips of slow control's ``sda_oe_q`` changed ``sda_oe``.

``make px-fi-ci BUILD=build PX_FI_JOBS=2`` runs 1,000 flips of each
stimulus. On the released RTL it passed with no miss in 2,000 flips (12 s
and 10 s of flips after unflipped runs of 26 s and 9 s, with the model
already built). Before the capture load was triplicated it found 8
misses: seven flips of bit 27 of a unit's counter event register set
``ERROR.SKIP_OVERFLOW``, and one flip of the capture's load register made
one event read 1,025 words and delayed the 53 events behind it. A
``px-fi-full`` run before ``hit_ready`` was triplicated also showed a flip
of the read group register that dropped a hit word of one event, after
which the 17 events behind it left up to a crossing early, which is no
delay.

Running
-------

``make px-fi-build`` writes the file list, the flop list and the model.
``px-fi-ci`` runs ``PX_FI_CI_FLIPS`` flips (1,000) and ``px-fi-full``
``PX_FI_FULL_FLIPS`` flips (10,000) of each stimulus. ``PX_FI_SEED``,
``PX_FI_JOBS`` and ``PX_FI_BUILD_JOBS`` can be set on the command line, and
``PX_FI_ARGS`` passes ``--watch``, ``--span`` or ``--flops`` to the
driver. The logs (one per stimulus, with a ``FLIP`` line for every flip)
and the summary are in ``build/px-fi``, and the last line of the summary
has the form ``px-fi-ci: N passed, K known failures, M failed``.
