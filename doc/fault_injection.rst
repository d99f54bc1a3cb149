Fault injection
===============

We flip single flops of ``sl_top`` in a Verilator model and compare every
output frame with an unflipped run of the same stimulus. The unflipped run
goes through the top-level harness, so each of its frames is also checked
against the reference model. The campaign covers use case 2 of the
requirements: 20,000 flips of random flop bits at random cycles.

How a flip is run
-----------------

The model is built with ``--public-flat-rw``, ``--savable`` and
``--no-assert`` in ``build/fi``. A flip that breaks an internal assertion
is expected, so assertions are off and the campaign judges the ports only.

- The stimulus is use-case-1 traffic on a 64-crossing orbit with ``L = 12``
  and ``A = 5``, twelve locked links with delays of 0 to 4 and an on-time
  ``ORBIT_START`` on every orbit. Biases stay at their reset values to keep
  the I2C set-up short.
- During the unflipped run the harness hook records the inputs and outputs
  of every cycle of a 1,536-crossing span and saves the model state every
  eight crossings.
- A flip restores the checkpoint before its cycle, replays the recorded
  inputs and inverts the bit after the inputs of its cycle are applied, so
  the flipped value is seen by the logic of that cycle.
- The run is watched for 24 crossings after the flip (64 for the weight
  SRAM, which needs a full scrub sweep), to the next checkpoint. Then every
  flop is compared with the unflipped run, and the watch goes on for up to
  128 more crossings until the state matches.

The upset counters and the sequencing of the SRAM port and scrubber are
left out of the state comparison. A repair read or a scrub write-back
shifts the scrubber to another phase for good, which is correct behaviour.

The process forks four workers after the unflipped run, and they share the
checkpoints. The campaign reaches about 51 flips per second on four cores.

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
     - ``sl_tmr_reg`` copies ``g_copy[k].copy_q`` (129 variables)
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
       ``u_norm`` 3,322, ``u_frame`` 1,664, ``u_store`` 547, ``u_timing`` 92,
       ``u_slow`` 11
     - 19,452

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
- ``sda_oe`` differs from the unflipped run;
- a triplicated or ECC flop changed any frame;
- a ring or datapath flop changed more than one frame;
- a frame changed by a ring flop does not carry ``WEIGHT_ERR``;
- the upset counters disagree with the table below.

.. list-table::
   :header-rows: 1

   * - Flop
     - Counter increments against the unflipped run
   * - ``sl_tmr_reg`` copy
     - exactly one on the counter of its unit (0 to 6), none elsewhere
   * - Reset synchronizer
     - any on counters 0 to 6, none elsewhere
   * - Alignment buffer
     - 0 or 1 on counter 9, none elsewhere
   * - Delay line
     - 0 or 1 on counter 10, none elsewhere
   * - Crossing history
     - 0 to 2 on counter 18 (two read ports), none elsewhere
   * - Weight SRAM
     - 1 or 2 on counter 7, none elsewhere
   * - Ring word
     - exactly one on counter 11, none elsewhere
   * - Datapath
     - not checked

A buffer entry is counted only when it is read before it is rewritten, so
zero is allowed there. Flips whose state still differs at the end of the
watch are printed as ``LATENT`` and counted apart.

Results
-------

Seed 1, 20,000 flips, 391 s with four workers.

.. list-table::
   :header-rows: 1

   * - Group
     - Flips
     - Misses
     - Frames changed
     - Counted
   * - ``sl_tmr_reg`` copies
     - 1,914
     - 5
     - 0
     - 1,914
   * - Reset synchronizers
     - 1
     - 0
     - 0
     - 0
   * - Weight SRAM
     - 7,939
     - 0
     - 0
     - 7,939
   * - Alignment buffers
     - 1,786
     - 0
     - 0
     - 360
   * - Delay line
     - 705
     - 0
     - 0
     - 91
   * - Crossing history
     - 57
     - 0
     - 0
     - 43
   * - Weight rings
     - 3,680
     - 0
     - 3,622
     - 3,680
   * - Datapath
     - 3,918
     - 0
     - 919
     - not checked

No flip slipped the latency, disturbed ``sda_oe``, changed a frame from
protected state, or changed more than one frame. Every frame changed by a
ring flip carried ``WEIGHT_ERR``. No flip left state behind.

The five misses are all counter misses of triplicated registers whose
copies feed the next stage copy by copy:

- Three flips in ``u_timing.u_commit.u_tcfg`` and ``u_timing.u_count.u_phase``
  were counted on counter 0 and also on counter 5, because the frame
  builder votes the same copies at the point of use (for example copy 0
  bit 17 of ``u_tcfg`` in cycle 10 of crossing 9938).
- Two flips in ``u_store.u_result`` were counted twice on counter 4,
  because the bad copy is loaded into the matching copy of the bus
  register before it is outvoted (for example copy 2 bit 14 in cycle 5 of
  crossing 9323).

No frame was affected in either case. The specification does not say
whether one upset may be counted in two cycles or in two units, so the
rule or the specification has to be settled.

The campaign hits the reset synchronizers once in 20,000 flips because
they hold six bits, so their result says little.

Running
-------

``make -f dv/fi/fi.mk fi-build`` builds the model and the flop list.
The ``fi-ci`` target runs the first 4,000 flips of the seed-1 list (about
two minutes after the build), and ``fi-full`` runs all 20,000. ``FI_SEED``, ``FI_JOBS`` and
``FI_CI_FLIPS`` can be set on the command line. The log and the summary
are in ``build/fi``, and the last line of the summary has the form
``fi: N passed, M failed``.
