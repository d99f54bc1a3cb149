Fault injection
===============

We flip single flops of ``sl_top`` in a Verilator model and compare every
output frame with an unflipped run of the same stimulus. The unflipped run
goes through the top-level harness, so each of its frames is also checked
against the reference model. The campaign covers use case 2 of the
requirements: 20,000 flips of single flop bits, split between a stimulus
with I2C idle and one that commits a new set while I2C transfers run.

How a flip is run
-----------------

The model is built with ``--public-flat-rw``, ``--savable`` and
``--no-assert`` in ``$(BUILD)/fi``. A flip that breaks an internal
assertion is expected, so assertions are off and the campaign judges the
ports, the upset counters and the state left at the end of the watch.

- During the unflipped run the harness hook records the inputs and outputs
  of every cycle of the span and the voted port, loader and bus state of
  the weight store (for the aimed flips), and saves the model state every
  eight crossings.
- A flip restores the checkpoint before its cycle, replays the recorded
  inputs and inverts the bit after the inputs of its cycle are applied, so
  the flipped value is seen by the logic of that cycle.
- A backdoor weight load that falls inside the replayed cycles is written
  into the SRAM arrays again, in the same cycle as in the unflipped run.
- The run is watched for 24 crossings after the flip, to the next
  checkpoint. A flip that can leave an SRAM word wrong (the SRAM arrays,
  the SRAM write data, the loader copy word, the scrubber write-back word
  and every aimed flip with a planted error) is watched for 64, a full
  scrub sweep. Then every flop is compared with the unflipped run, and the
  watch goes on for up to 128 more crossings until the state matches.

The state comparison leaves out the upset counters, which the counter rule
judges, and the store state that only follows the scrubber's phase. A
repair read or a scrub write-back takes SRAM port cycles, and the
scrubber then runs at another phase for good, which is correct behaviour.
This state is the scrubber (its pointer, write-back slot and write-back
word), the address stage (``u_port`` and ``wdata_q``), the macro read
registers (``rd_out``), the data stage (``u_result``) and the bus word
``word_q``, which is loaded from every read. Two holding registers are
left out as well, because each is loaded before every use and a wrong
value left in one is never read. They are the window response ``rsp_q``,
loaded in the edge that enters ``WinDone``, and the loader copy word
``copy_word_q``, loaded by every copy read before its copy write. The rest
of the store is compared, the loader and the window included, since a
repair that moves a loader word by a slot has settled by the end of the
watch.

Each stimulus runs in its own process, which forks ``FI_JOBS`` workers
after the unflipped run, and the workers share the checkpoints.

Stimuli
-------

The flips are split evenly between two stimuli, selected with
``--stimulus``. Both run twelve locked links with delays of 0 to 4, ``L =
12``, ``A = 5`` and an on-time ``ORBIT_START`` on every orbit.

- ``idle`` is use-case-1 traffic on a 64-crossing orbit. No commit runs
  and I2C is idle during its 1,536-crossing span. Biases stay at their
  reset values to keep the I2C set-up short.
- ``commit`` loads a second set during its span. New weights go into the
  shadow bank by backdoor and new shadow registers over I2C (``L = 13``,
  ``A = 6``, new shifts, scale and threshold) before the span. The span
  opens with the ``COMMIT`` write, then a read of ``LATENCY`` runs through
  the reload window, and a write of ``THRESHOLD`` follows once the commit
  has ended. The span is about 4,900 crossings, and I2C is busy for all of
  it.

The orbit of the commit stimulus is 256 crossings long. A written byte
lands somewhere in a range of about 64 crossings, so on a 64-crossing
orbit the model cannot tell which window the commit takes. The ``COMMIT``
write is moved in steps of three crossings until the model can tell.

In the idle stimulus the bit and the cycle of a flip are drawn uniformly.
In the commit stimulus half of the flips, chosen at random, are drawn that
way, and the rest go to one of the target areas below, chosen with equal
weight, with the bit and cycle drawn uniformly within the area. The areas
hold few bits for a short time, and a uniform draw would reach them a
handful of times.

.. list-table::
   :header-rows: 1

   * - Area
     - Flops
     - Time
   * - Commit state
     - ``u_timing.u_commit``, ``u_slow.u_regfile.u_commit``, ``u_ctrl`` and
       ``u_error``
     - from the commit write landing to the end of the copy
   * - Loader and weight bus
     - ``u_store.u_loader``, ``u_bus``, ``u_port`` and ``u_win``
     - from the window crossing ``x_w`` to the loader done
   * - Weight rings
     - ``u_mac.g_ring[q].u_ring.ring_q``
     - from ``x_w`` to the loader done
   * - Active configuration
     - ``u_tcfg``, ``u_frame.u_active`` and ``u_switch``, ``u_mac.u_cfg`` and
       ``u_switch``, ``u_norm.u_scale``, ``u_store.u_active``
     - two crossings before the orbit boundary to one after ``x_0``
   * - I2C target
     - ``u_slow.u_i2c.u_target``
     - during the three transfers
   * - I2C filters and register file
     - ``u_slow.u_i2c.g_chain[k]`` (synchronizers and spike filters) and
       ``u_slow.u_regfile``
     - during the three transfers

A flip during a transfer whose state has not recovered by the end of the
watch is followed until the transfer has landed, so that a wrong register
write is seen.

Aimed flips
-----------

The flops below lie between triplicated or SEC-DED-protected state and its
check. Each holds a few bits and matters in one cycle, so a uniform draw
reaches it well under once in 20,000 flips. The aimed flips follow the
uniform ones in the idle and the commit stimulus (``--aimed``), go round
the groups in turn and take a random bit and cycle of the group. A group
whose cycles do not occur in a stimulus (loads, checks and copies in the
idle stimulus) is left out there. The cycles come from the voted store
state recorded in the unflipped run or from the crossing cycle in which
the RTL reads or writes the flop. The list names its flops, and a name
missing from the flop list stops the campaign.

.. list-table::
   :header-rows: 1

   * - Group
     - Flops and cycles
     - Why aimed
   * - SRAM read-bank select
     - bank bit of the data-stage address, in each copy of
       ``u_store.u_result``, in the data cycle of a scrub, load, check and
       copy read (one group per copy and read)
     - It picks the data macro that goes with the check bits. A wrong
       pairing is a double error, or a wrong word that the decoder takes
       for a single error and the scrubber writes back as a clean codeword.
   * - SRAM macro read registers
     - ``rd_out`` of the check macro and of the data macro of the read's
       bank, same data cycles
     - It holds the codeword between the arrays and the decoder.
   * - MAC bank select, MAC cycle, slot state
     - each copy of ``u_mac.u_bank``, and the copies of ``u_mac_cycle`` and
       ``u_conv_slot``, any cycle (the single flop ``u_mac.bank_q`` where
       the RTL still has it)
     - Each steers two frames. The bank select writes the activations of
       one frame and reads those of another.
   * - Weight bus word
     - ``u_store.word_q``, lanes of the group on the bus, in a load delivery
     - It lies between the decoder and the ring parity.
   * - Loader copy word, SRAM write data
     - ``u_store.u_loader.copy_word_q`` in the copy-write grant,
       ``u_store.wdata_q`` in the address stage of a copy write
     - They hold the codeword between the decoder and the shadow bank.
   * - Scrubber write-back word, SRAM write data
     - ``u_store.u_scrub.wb_word_q`` in the write-back grant, ``wdata_q`` in
       its address stage, after a planted error
     - They hold the corrected codeword between the decoder and the
       write-back.
   * - Delay line
     - ``u_frame.u_dline.code_q`` in crossing cycle 8 (write),
       ``u_dline.u_ram.rdata_o`` in cycle 10 (output)
     - They hold the codeword between the encoder, the array and the
       decoder.
   * - Alignment buffers
     - ``u_buf.rdata_o`` of the 12 lanes in cycle 1; ``entry_q``,
       ``single_q``, ``double_q`` and ``u_align.rd_stamp_q[1]`` in cycle 2
       (check)
     - The read registers come before the decoder, and the decoded entry,
       its flags and the stamp come before the stamp check.
   * - Crossing history
     - ``u_timing.u_hist.u_ram.rdata_o``, rd port in cycle 2, out port in
       cycle 9
     - It holds the codeword between the array and the decoder.

A write-back follows only a corrected error, so each write-back flip first
plants a single error in a random bit of the word that a scrub read meets,
in the cycle before the read's data cycle. In the flipped run the harness
checks that the write-back is pending, or in the address stage, in the
flipped cycle. A flip that finds its flop idle is printed as ``not in
use``, and the summary fails a group of three or more flips none of which
found its flop in use.

We do not aim at ``u_mac.repair_q`` and ``u_store.repair_group_q``, which
come after the ring parity check. Without a pending repair a flip of them
at most delivers a correct word again, and one during a repair needs a
second upset. Nor do we aim at ``rsp_q``, which comes after the decoder
and holds only window reads, and the stimuli make none.

Reset synchronizers
-------------------

The six flops of the three reset synchronizers have their own stimulus,
``reset``, because uniform draws over some 100,000 bits almost never reach
them. It is the idle stimulus with its span moved to the start of the run.
The span opens four crossings before the first slot, while ``rst_n`` is
still low, and ends where the idle span begins. It therefore covers the
release, the SRAM initialization, the I2C set-up, the first commit and two
orbits of loaded frames.

- The first 528 flips take every synchronizer bit in every cycle of the
  first eight crossings of the span. These are the last 22 cycles with
  ``rst_n`` low, the release and the first four slots.
- The other flips take a random bit and a random cycle in the rest of the
  span.

The ``restart`` stimulus of the same share asserts ``rst_n`` while frames
flow, eleven times, once in every cycle of the slot, in an order drawn from
the seed. It sets the block up as the idle stimulus does and lets frames
flow for up to one more orbit before the first reset. Between two resets a
new set is loaded by backdoor and taken with a bare ``COMMIT``, all
registers at their reset values, and its frames flow for 8 to 40 crossings.
On the 3,564-crossing orbit no lane locks in that time, so these frames
read every lane as down. ``rst_n`` stays low for 12 to 40 cycles each time.
After the last reset the full set-up runs again with new weights. The
reference model starts again from its reset state at every release, so the
unflipped run shows that the frames after every re-initialization match the
model and that the strobe watchdog stays quiet. The span opens 16 crossings
before the first fall of ``rst_n`` and ends two orbits after the first frame
of the last set.

- The first 528 flips take every synchronizer bit in every cycle of the
  eight crossings that start four crossings before the first slot after
  the first release, as at power-up.
- Every second one of the other flips takes a random bit in a random cycle
  from two crossings before a fall of ``rst_n`` to one crossing after it,
  with the eleven falls drawn with equal weight. The rest take a random bit
  and a random cycle in the rest of the span.

The pass rules are the same as for the other stimuli. A synchronizer flip
must not change ``out_strobe`` in any cycle or any frame, which rules out a
lost, added or moved frame, and it may add counts on counters 0 to 6 only.

Flop classes
------------

The flop list is taken from Verilator's elaborated tree
(``dv/fi/flops.py``). A flop is a variable written by a nonblocking
assignment in an edge-clocked block. A second elaboration with
``SYNTHESIS`` defined marks the flops that exist only for assertions, and
these are excluded. Every other flop must be public in the model, or the
campaign stops.

.. list-table::
   :header-rows: 1

   * - Class
     - Flops
     - Bits
   * - Triplicated
     - ``sl_tmr_reg`` copies ``g_copy[k].copy_q`` (57 registers)
     - 9,024
   * -
     - Reset synchronizers in ``u_rst_gen``
     - 6
   * - ECC
     - Weight SRAM macro arrays ``mem``
     - 36,864
   * -
     - Alignment buffers ``mem_q``
     - 8,448
   * -
     - Delay line ``mem_q``
     - 3,296
   * -
     - Crossing history ``mem_q``
     - 320
   * - Ring
     - ``u_mac.g_ring[q].u_ring.ring_q``
     - 17,248
   * - Datapath
     - Everything else, by unit: ``u_mac`` 10,267, ``u_align`` 3,544,
       ``u_norm`` 2,051, ``u_frame`` 1,658, ``u_store`` 546, ``u_timing`` 92,
       ``u_slow`` 20
     - 18,178

The datapath class includes the registered read ports of the flop arrays
(``rdata_o``) and the read registers of the SRAM macros (``rd_out``).

The excluded flops are listed in the log with their reason. They are the
assertion references under ```ifndef SYNTHESIS`` (``expected_q`` of the
normalizer sum and multipliers, ``shadow_scale_q`` and ``switch_q`` of the
normalizer, ``shift_q`` of the requantizer) and the history registers that
Verilator makes for ``$past`` and sequences. No flop is excluded as
constant.

Pass rules
----------

A flip is a miss when any of these holds:

- ``out_strobe`` differs from the unflipped run in any cycle, or a frame
  equals a non-empty unflipped frame of another crossing within 16
  crossings (latency slip);
- ``sda_oe`` differs from the unflipped run, which covers every byte read
  over I2C;
- a triplicated or ECC flop changed any frame;
- a ring or datapath flop changed more than one frame;
- a frame changed by a ring word or by the bus word ``word_q`` does not
  carry ``WEIGHT_ERR``;
- the state at the end of the watch differs from the unflipped run, other
  than a pending repair (below);
- the upset counters disagree with the tables below;
- a register-file register, after the vote, differs from the unflipped run
  at the end of the watch, which for a flip during a transfer lasts until
  the transfer has landed.

Two differences at the end of the watch are pending repairs, which a
counter reports and the design repairs by itself:

- an SRAM word one bit off its unflipped codeword, which the scrubber
  corrects within a sweep and counter 7 counts;
- a ring word with bad parity, which its next read flags and reloads and
  counter 11 counts.

They are printed as ``PENDING`` and counted apart. Any other difference is
a miss, for example an SRAM word two or more bits off (a wrong clean
codeword among them), a ring word with good parity and wrong content, or
any other flop. Such a word spoils no frame inside the watch when the
rings were loaded before the flip, but it spoils every frame that uses it
after its next repair or the next commit.

.. list-table::
   :header-rows: 1

   * - Flop
     - Counter increments against the unflipped run
   * - ``sl_tmr_reg`` copy
     - one on the counter of its unit (0 to 6), plus one on the counter of
       every unit whose registers took the bad copy, none elsewhere
   * - Reset synchronizer
     - any on counters 0 to 6, none elsewhere
   * - Alignment buffer
     - 0 or 1 on counter 9, none elsewhere
   * - Delay line
     - 0 or 1 on counter 10, none elsewhere
   * - Crossing history
     - 0 to 2 on counter 18 (two read ports), none elsewhere
   * - Weight SRAM
     - 1 to 4 on counter 7 (the check, the loader, the copy and a repair
       can each read the word before the scrubber), none elsewhere
   * - Ring word
     - exactly one on counter 11, none elsewhere
   * - Datapath
     - the table below

A register took the bad copy when, in a cycle between the flip and the
counter check, the same copy index of that register disagreed alone with
the other two. The flipped register itself does not count. When the taker
is in the flipped register's own unit, its counter may go up by two. These
are the cases that the counting paragraph of the interface specification
allows. A triplicated flip that is counted nowhere is still a miss.

A buffer entry is counted only when it is read before it is rewritten, so
zero is allowed there. Two more cases of the commit stimulus allow zero:

- an SRAM word of the bank that the copy rewrites, flipped between 64
  crossings before the commit write lands and the end of the commit,
  because the copy may overwrite it before any read;
- a ring word flipped between ``x_w`` and the loader done, because the
  loader may rewrite it before a frame reads it.

The commit check and the loader take SRAM port cycles from the scrubber,
so a flip that can leave an SRAM word wrong in the same interval is
watched until 64 crossings after the end of the commit.

A counter counts only its own events. A single-copy flop feeds every copy
of a triplicated register alike and puts at most one wrong bit into one
codeword, so a datapath flip may raise only the counters below, by at most
the count given. Apart from a flip of an event register, which is one
false event, counters 0 to 6 and 8 never count a datapath flip.

.. list-table::
   :header-rows: 1

   * - Datapath flops
     - Allowed increments
   * - SRAM macro read registers ``rd_out``
     - 0 or 1 on counter 7 (one read meets it)
   * - ``u_store.wdata_q``, ``u_loader.copy_word_q``, ``u_scrub.wb_word_q``
     - 0 to 4 on counter 7 (a written single error, read as an SRAM flip)
   * - ``u_store.word_q``, ``u_mac.repair_q``
     - 0 or 1 on counter 11 (a word that fails parity, a repair request)
   * - Alignment lanes ``g_lane[l]``
     - 0 or 1 on counter 9 and 0 or 1 on counter 16
   * - ``u_align.rd_stamp_q``
     - 0 or 1 on counter 16
   * - Delay line ``u_dline``
     - 0 or 1 on counter 10
   * - Crossing history ``u_hist``
     - 0 to 2 on counter 18
   * - Event registers ``evt_q``, ``tmr_evt_q``
     - one count on one counter at most
   * - Every other datapath flop
     - none

What is not checked for datapath flops is that a flip is counted at all.
The specification defines no event for an upset of unprotected state, so
a frame spoiled by one may carry no flag and raise no counter, and an
ECC read-path flop flipped outside its read or write cycle is never used.
An aimed flip in the use cycle of an SEC-DED path (macro read registers,
SRAM write data, copy word, write-back word, delay line, alignment-buffer
and crossing-history read registers) must be counted on the counter of
that array (7, 10, 9 or 18), and one of the bus word on counter 11. A
planted error adds one to the allowed range of counter 7 and must be
counted there.

Results
-------

All runs used seed 1, ``FI_JOBS=3`` and ``FI_BUILD_JOBS=2`` on a machine
shared with a layout run, so the times are only a guide.

``make fi-full`` on the RTL and testbench of commit 0a3590e ran 20,000
uniform and 3,000 aimed flips with no miss, no state left wrong and no
pending repair. This RTL chooses the SRAM data bank from the voted data
stage, holds ``INIT_DONE`` until the rings are filled, and triplicates the
MAC bank select, MAC cycle and slot state. The idle stimulus took 194 s
and the commit stimulus 243 s, after unflipped runs of 11 s and 24 s, and
the whole target took 10 min 44 s with the build.

.. list-table::
   :header-rows: 1

   * - Uniform flips
     - Idle
     - Commit
     - Misses
     - Frames changed
     - Counted
   * - ``sl_tmr_reg`` copies
     - 998
     - 4,427
     - 0
     - 0
     - 5,425
   * - Weight SRAM
     - 3,935
     - 1,958
     - 0
     - 0
     - 5,880
   * - Alignment buffers
     - 924
     - 507
     - 0
     - 0
     - 268
   * - Delay line
     - 346
     - 171
     - 0
     - 0
     - 70
   * - Crossing history
     - 35
     - 23
     - 0
     - 0
     - 49
   * - Weight rings
     - 1,808
     - 1,775
     - 0
     - 2,672
     - 3,547
   * - Datapath
     - 1,954
     - 1,139
     - 0
     - 658
     - no lower bound

No uniform draw reached a reset synchronizer, which the reset share aims at.
Of the triplicated flips, 14 were counted on two counters or twice, each
explained by a register that took the bad copy. The commit stimulus's
target areas took 864 flips in the commit state, 843 in the loader and
weight bus, 892 in the rings while loading (9 frames changed, all flagged),
817 in the active configuration, 798 in the I2C target and 1,396 in the I2C
filters and register file, with no miss.

.. list-table::
   :header-rows: 1

   * - Aimed flips, both stimuli
     - Flips
     - Misses
     - Frames changed
     - Counted
   * - SRAM read-bank select, 3 copies, scrub, load, check and copy reads
     - 804
     - 0
     - 0
     - 804 on counter 4
   * - SRAM macro read registers, the four reads
     - 267
     - 0
     - 0
     - 267 on counter 7
   * - MAC bank select copies
     - 386
     - 0
     - 0
     - 386 on counter 3
   * - MAC cycle copies, slot state copies
     - 256
     - 0
     - 0
     - 256 on counter 3
   * - Weight bus word
     - 45
     - 0
     - 0
     - 45 on counter 11
   * - Loader copy word, SRAM write data of copy writes
     - 90
     - 0
     - 0
     - 90 on counter 7
   * - Write-back word, SRAM write data of write-backs
     - 256
     - 0
     - 0
     - 256 on counter 7
   * - Delay-line write word and read register
     - 256
     - 0
     - 0
     - 256 on counter 10
   * - Alignment-buffer read registers
     - 128
     - 0
     - 0
     - 128 on counter 9
   * - Alignment checked entries and flags, check stamp
     - 256
     - 0
     - 226
     - not required
   * - Crossing-history read registers, both ports
     - 256
     - 0
     - 0
     - 256 on counter 18

Every aimed flip found its flop in use. The alignment entries and stamp
changed at most one frame per flip, by zeroing a lane with ``LANE_ERR`` or
by changing one lane word.

``make fi-ci`` on commit f481c2d, whose RTL and top-level testbench are
the same, ran 4,000 uniform and 600 aimed flips and the reset share of
1,000 reset and 1,000 restart flips with no miss, in 5 min 15 s with the
build. Run without the build on commit 0a3590e it took 169 s, against
156 s with ``FI_CI_AIMED=0``.

No miss remains on the current RTL. The campaign does not check that a
datapath flip is counted (see the pass rules), does not reach the window
response ``rsp_q``, which no stimulus reads, and makes no flip during a
pending ring repair, which would need two upsets.

Running
-------

``make -f dv/fi/fi.mk fi-build`` builds the model and the flop list. The
``fi-ci`` target runs 2,000 uniform and 300 aimed flips of each of the idle
and the commit stimulus, then the reset share (``fi-reset``, 1,000 flips of
the reset stimulus and 1,000 of the restart stimulus). ``fi-full`` runs
10,000 uniform and 1,500 aimed flips of each of the idle and the commit
stimulus. ``FI_SEED``, ``FI_JOBS``, ``FI_CI_FLIPS``, ``FI_FULL_FLIPS``,
``FI_CI_AIMED``, ``FI_FULL_AIMED``, ``FI_RESET_FLIPS`` and
``FI_RESTART_FLIPS`` can be set on the command line, and the last two must
be at least 528. The logs (one per stimulus) and the summary are in
``$(BUILD)/fi``. The summary lists every miss with its flop, cycle, frames
and counters, and its last line has the form ``fi: N passed, M failed``.
