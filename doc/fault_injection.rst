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
``--no-assert`` in ``build/fi``. A flip that breaks an internal assertion
is expected, so assertions are off and the campaign judges the ports only.

- During the unflipped run the harness hook records the inputs and outputs
  of every cycle of the span and saves the model state every eight
  crossings.
- A flip restores the checkpoint before its cycle, replays the recorded
  inputs and inverts the bit after the inputs of its cycle are applied, so
  the flipped value is seen by the logic of that cycle.
- A backdoor weight load that falls inside the replayed cycles is written
  into the SRAM arrays again, in the same cycle as in the unflipped run.
- The run is watched for 24 crossings after the flip (64 for the weight
  SRAM, which needs a full scrub sweep), to the next checkpoint. Then every
  flop is compared with the unflipped run, and the watch goes on for up to
  128 more crossings until the state matches.

The upset counters and the sequencing of the SRAM port and scrubber are
left out of the state comparison. A repair read or a scrub write-back
shifts the scrubber to another phase for good, which is correct behaviour.

Each stimulus runs in its own process, which forks four workers after the
unflipped run, and the workers share the checkpoints.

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
     - ``sl_tmr_reg`` copies ``g_copy[k].copy_q`` (43 registers)
     - 8,898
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
     - Everything else, by unit: ``u_mac`` 10,272, ``u_align`` 3,544,
       ``u_norm`` 2,487, ``u_frame`` 1,660, ``u_store`` 547, ``u_timing`` 92,
       ``u_slow`` 11
     - 18,613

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
- a frame changed by a ring flop does not carry ``WEIGHT_ERR``;
- the upset counters disagree with the table below;
- a register-file register, after the vote, differs from the unflipped run
  at the end of the watch, which for a flip during a transfer lasts until
  the transfer has landed.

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
     - not checked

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
so an SRAM flip in the same interval is watched until 64 crossings after
the end of the commit. Flips whose state still differs at the end of the watch
are printed as ``LATENT`` and counted apart.

Results
-------

The numbers below were measured with ``make fi-full FI_JOBS=3``, seed 1,
10,000 flips per stimulus, on the RTL with the majority reset, the
triplicated strobe register and the triplicated point-of-use report, and
with the current counting rule. The idle stimulus took 322 s and the commit
stimulus 353 s, each after an unflipped run of 17 s and 33 s.

``make fi-full FI_JOBS=4`` was run again on the release RTL, which adds the
reset release mask and the repair read from the bank of its delivery slot.
It gave 20,000 flips with no miss.

``make fi-full FI_JOBS=3`` was run again on the RTL with the shared I2C port
and its three voted pin chains (commit 8698594), seed 1. It gave one miss in
20,000 flips: a flip of ``u_mac.bank_q``, the registered crossing parity
that selects the activation buffer's banks, at crossing 10083 cycle 2
spoiled frames 10087 and 10088 (latent codes and CRC, no counter raised).
The flop is a single copy of control state that the MAC array keeps as a
datapath register, and the miss is listed in the known issues.

.. list-table::
   :header-rows: 1

   * - Group
     - Idle flips
     - Commit flips
     - Misses
     - Frames changed
     - Counted
   * - ``sl_tmr_reg`` copies
     - 997
     - 4,474
     - 0
     - 0
     - 5,471
   * - Reset synchronizers
     - 1
     - 0
     - 0
     - 0
     - 0
   * - Weight SRAM
     - 3,962
     - 1,938
     - 0
     - 0
     - 5,886
   * - Alignment buffers
     - 888
     - 475
     - 0
     - 0
     - 274
   * - Delay line
     - 307
     - 200
     - 0
     - 0
     - 88
   * - Crossing history
     - 42
     - 17
     - 0
     - 0
     - 43
   * - Weight rings
     - 1,926
     - 1,810
     - 0
     - 2,827
     - 3,702
   * - Datapath
     - 1,877
     - 1,086
     - 0
     - 629
     - not checked

The commit stimulus reached its target areas as follows. A flip is listed
under an area when its flop and cycle fall in it, whether it was drawn
for the area or uniformly.

.. list-table::
   :header-rows: 1

   * - Area
     - Flips
     - Misses
     - Frames changed
   * - Commit state
     - 865
     - 0
     - 0
   * - Loader and weight bus
     - 843
     - 0
     - 0
   * - Weight rings during loading
     - 892
     - 0
     - 9
   * - Active configuration at the switch
     - 813
     - 0
     - 0
   * - I2C target
     - 800
     - 0
     - 0
   * - I2C filters and register file
     - 1,416
     - 0
     - 0

No flip slipped the latency, disturbed ``sda_oe``, changed a frame from
protected state, changed more than one frame or left a register-file
register different after a transfer. Every frame changed by a ring flip
carried ``WEIGHT_ERR``. No flip left state behind, and no triplicated flip
went uncounted. Of the triplicated flips, 16 were counted on more than one
counter or twice, and every one of them was explained by a register that
took the bad copy. A uniform draw over all flops reached the six
synchronizer flops only once, which is why the reset share below aims at
them.

The ``fi-ci`` target ran 4,000 flips (2,000 per stimulus) without a miss
in 90 s, including an incremental build.

We ran the reset share with ``make FI_JOBS=2 fi-ci``, seed 1. Its 1,000
flips (528 in the release window, 472 later) gave no miss, no changed
frame and no state left behind. The unflipped run took 15 s and the flips
26 s with two workers. The same share run on the RTL from before the
majority reset gave 46 misses in 1,000 flips, all of them in synchronizer
0. Of these, 30 flips changed ``out_strobe`` and a frame, 17 disturbed
``sda_oe`` and 2 broke the counter rule, and 12 misses fell in the release
window.

The restart stimulus with one reset was run with ``make -o fi-build
fi-reset FI_JOBS=2``, seed 1, on the RTL with the triplicated release
masks in the timing unit and slow control. Its 700 flips (528 in the mid-run
release window, 172 in the rest of the span) gave no miss, no changed frame
and no state left behind. A flip that moved the release of one synchronizer
by a cycle added no count, and a flip that pulsed one synchronizer after the
release added one or two counts on counters 0, 4 and 6.

With eleven resets, one in every slot cycle, ``make fi-ci FI_JOBS=2``
passed on seed 1. The unflipped run matched the model before and after
every reset, and its 1,000 flips (528 covering the first mid-run release
window, 291 landing next to a fall of ``rst_n``) gave no miss, no changed
frame and no state left behind. The stimulus took 21 s for the unflipped
run and 21 s for the flips, with the machine shared with other jobs. Run by
hand one after the other on that machine, the stimulus with one reset and
700 flips took 20 s and 24 s, and the one with eleven resets and 1,000
flips 36 s, so the share grew by about 15 s. The campaign binary was also
run by hand on seeds 2 and 3 with 1,000 flips each and no miss.

Running
-------

``make -f dv/fi/fi.mk fi-build`` builds the model and the flop list.
The ``fi-ci`` target runs the first 2,000 flips of the idle and the commit
stimulus, then the reset share (``fi-reset``, 1,000 flips of the reset
stimulus and 1,000 of the restart stimulus). ``fi-full`` runs 10,000 flips
of the idle and the commit stimulus. ``FI_SEED``, ``FI_JOBS``,
``FI_CI_FLIPS``, ``FI_RESET_FLIPS`` and ``FI_RESTART_FLIPS`` can be set on
the command line, and the last two must be at least 528. The logs (one per
stimulus) and the summary are in ``build/fi``, and the last line of the
summary has the form ``fi: N passed, M failed``.
