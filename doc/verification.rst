Verification
============

The block has one transaction-level reference model (``dv/model``), written
from the interface specification without reading the RTL. A C++ Verilator
harness (``dv/top``) drives ``sl_top`` through its ports with a PLL model, 12
link models, a fast-command model and an I2C controller model, and a
scoreboard compares every output frame with the model at its crossing. The
hardest units also have a SystemVerilog testbench of their own, each with a
model of the unit written from the specification. Every test runs on a fixed
seed, from random initial state (``+verilator+rand+reset+2``) and with
assertions on.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - Main checks
   * - ``unit-prim``
     - building blocks
     - SEC-DED codec at four widths with single and double flips, the
       triplicated register under upsets, the concurrent form of both
       proofs, the reset majority with every synchronizer flop flipped in
       every cycle from two before the release to eight after it
   * - ``unit-timing``
     - ``sl_timing``
     - slot start from the marker, fast-command correction and detection,
       orbit errors, crossing history, commit sequencing in the normal case,
       with an early orbit start while armed and while loading, with a late
       loader, a check failure and a load failure, one point-of-use copy
       upset, commits during the SRAM initialization and in the first cycle
       after the reset copies are released
   * - ``unit-align``
     - ``sl_link_align``
     - lock after two orbits with the sender's delay, rotation and cycle,
       refused lock, lost and extra strobes, one and two missing SYNC words,
       LINK_RESET, single-lane realign, a change of ``A``, buffer upsets,
       neighbours shaped like SYNC shifted by 1 to 31 bits at all 32
       rotations
   * - ``unit-norm``
     - ``sl_unpack_norm``
     - every feature, energy and flag against the formulas, every ``k``,
       zero and saturated sums, the configuration switch at ``x_0``
   * - ``unit-mac``
     - ``sl_mac_array``
     - convolution sums and dense accumulators against the formulas, ring
       parity failures and their repair, slot-state merging, the
       configuration switch, multiplier utilization
   * - ``unit-store``
     - ``sl_weight_store``
     - zero initialization, loader delivery of all 253 words, repair timing
       and dropping after a bank swap, port arbitration, scrubber
       write-back and its cancellation, double errors in check and load,
       window accesses waiting through a check, a load and a copy
   * - ``unit-frame``
     - ``sl_frame_builder``
     - requantization, L1, anomaly, CRC, empty frames, warm-up, the gap and
       drop rules when ``L`` changes, delay-line upsets, the three
       point-of-use copies
   * - ``unit-slow``
     - ``sl_slow_ctrl``
     - I2C protocol and timing, every register's reset value and access,
       commit validation, refused shadow writes, the weight window,
       counters, spike filtering, reset in the middle of a transfer

Top-level tests
---------------

``make top-test`` runs these through ``sl_top``. Every test except
``model_self``, which draws nothing, runs on the seeds 1, 2 and 3
(``TOP_SEEDS``), each run in its own process and ``TOP_JOBS`` at a time, the
longest first. The encoder cases keep their accumulator dumps for
``encoder-check`` from seed 1.

.. list-table::
   :header-rows: 1

   * - Test
     - What it exercises
   * - ``model_self``
     - the model against hand-computed values (fast-command table, channel
       code, energy, CRC)
   * - ``uc1_l8_a3``, ``uc1_l16``
     - use case 1: 10,000 crossings of traffic with a single-lane realign,
       an early and a late ORBIT_START and three ring repairs, at ``L = 8,
       A = 3`` and at ``L = 16``
   * - ``fast_commands``
     - ORBIT_START one crossing early, single-bit and double-bit code
       errors, one-sample transients
   * - ``inputs``
     - all-zero sums, saturated channels, a bunch-marker glitch
   * - ``lock_loss``
     - lost and extra strobes, data transients, one and two missing SYNC
       words, a link that stops mid-orbit and comes back
   * - ``orbit_min``, ``orbit_3564``, ``orbit_4081``
     - orbit lengths of 64, 3,564 and 4,081 crossings
   * - ``reset_rst_n``, ``reset_link``, ``reset_counter``
     - each reset alone in mid-traffic, then an access on every port in the
       first cycle after it
   * - ``uc4``
     - use case 4: new weights and registers over I2C during traffic, applied
       at the next orbit boundary, no frame mixing two sets, shadow writes
       refused while pending
   * - ``ring_commit``
     - ring parity failures around three commits: in the slot that holds the
       bank swap (before and after the swap), in the slot before it and in
       the first frame of the new set, with the repair count after each
   * - ``sram_scrub``
     - single SRAM errors during traffic in a data bit and a check bit of the
       active bank and a data bit of the shadow bank, each written back and
       counted once, then read over the window
   * - ``commit_sram``
     - a double error in the shadow bank refusing a COMMIT with
       ``COMMIT_SRAM``, a window read reporting ``DOUBLE``, the word
       rewritten over the window and the set then committed
   * - ``load_fail``
     - a double error appearing between the check and the window,
       ``LOAD_FAIL``, ``NOT_LOADED`` frames, shadow writes taken again and a
       second commit of the rewritten set
   * - ``reset_commit``
     - a COMMIT and a window write as the first I2C transfer after
       ``rst_n``, and a COMMIT landing next to the crossing after a
       LINK_RESET
   * - ``case:<name>``
     - the encoder cases of ``dv/tests/cases``, latent codes bit-exact
       against the model

The model predicts SRAM upsets from the specification's counting rule. It
takes a single error to be written back by the scrubber within 160
crossings, because the specification gives no scrub period, and tests read
nothing of such a word in between. Where the specification leaves an outcome
open, the harness builds one model for each outcome and keeps the closest.
These outcomes are the loader slot that meets a double error and whether a
repair read before a bank swap and delivered after it is dropped.

Encoder checks
--------------

``make encoder-check`` reads the convolution and dense accumulators that the
case tests recorded from the RTL. onnxruntime runs the same integer weights
through ``ConvInteger`` and ``MatMulInteger`` on features computed from the
specification's formula, and every accumulator must match. The latent codes
sent by the RTL must equal those requantized from the onnxruntime sums.

The latent codes are also compared with a floating-point encoder. It runs
the same network in float64 on ``x_c * 2^k / S`` (clamped at 255), with the
same integer weights and biases. Each shift becomes a division by
``2^shift``, ReLU and the clamps at 255 and 511 are kept, and only the
latent code is rounded to nearest. In every case at least 99% of the codes
must lie within 2 LSB of it. The same limit applies to the float network
fed with the block's own 8-bit features, which separates the feature
rounding from the rest of the arithmetic.

The cases are synthetic showers and noise written by ``dv/py/train.py``.
They carry the weights of a small autoencoder it trains in NumPy and four
random weight sets. The shifts of every set are calibrated on 512 crossings
of its own input kind, as the smallest that clamp no activation and no
latent on them.

Formal proofs
-------------

``make formal`` runs two SymbiYosys proofs, both unbounded (``abc pdr``).

- ``sl_tmr_reg``: the voted output never differs from an unprotected
  reference under any single-copy upset, and the copies agree again one
  cycle after the upset.
- Output strobe: with the real slot counter (``sl_slot_count``) driving the
  real output stage (``sl_frame_out``), ``out_strobe`` fires exactly 11
  cycles after the previous one and never leaves a longer gap, whatever bit
  of one copy of the cycle, sequence or run state flips in any cycle (never
  two cycles running). Because the phase register takes its next state from
  the voted value, a flip in one copy shows on that copy's output for one
  cycle only, which is where the harness applies it. The property also
  holds with any one copy of the strobe register flipped in any cycle.
  Those copies reload every cycle, so the harness inverts one of them for
  one cycle ahead of the vote, as the frame builder places it.

Both harnesses (``dv/formal``) carry the same properties as concurrent
assertions, and ``unit-prim`` runs them in Verilator under random upsets.
Both proofs were checked against planted faults (a voter that follows one
copy, an extra strobe cycle, a strobe vote that follows one copy), which
they reject.

Planted bugs
------------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line test bugs, drawn
with ``shuf`` across the units by ``dv/mutants/draw.py`` (15 in control
logic, 15 in the datapath), each with the operator that made it and the test
that must catch it. ``make mutants`` applies each to a copy of the tree and
runs its test. A build error or a wall-clock time-out is not a kill.

Two rows of the first draw did not build (a generate ``if`` turned into its
opposite) and left the table, and ``make mutants-redraw`` drew two datapath
rows in their place (M31 and M32). M28, a generate loop running one channel
past the last, does not build under slang, the lint tool of the shipped
build, so it left the table too, and a third redraw
(``REDRAW_COUNT=1 REDRAW_SEED=shoreline-redraw-2``) added M33.

- 23 are killed by their unit testbench.
- 6 survive because they cannot change any output (loops running one past
  the last index, an initial value that is always overwritten, read views of
  unmapped addresses). ``dv/mutants/prove.py`` proves each equivalent to the
  original module with Yosys equivalence checking (``equiv_make``,
  ``equiv_simple`` and ``equiv_induct``, the engine that eqy runs on each
  partition). eqy itself did not finish partitioning the normalizer within
  15 minutes, so it is not used. The claims and reasons are in
  ``dv/mutants/equivalent.tsv``.
- 1 is waived, with its reason in ``dv/mutants/waivers.tsv``: M09 changes
  the activation of idle lanes whose products never reach a sum.

Coverage
--------

``make coverage`` builds the unit testbenches and the top-level harness with
Verilator's line and branch coverage in ``build/cov``, runs them, merges the
data and checks it with ``dv/cov/report.py`` against 90% of lines and
branches in ``rtl/``. Exclusions are listed with their reasons in
``dv/cov/exclusions.tsv``: functions that only run while the design is
elaborated, and two case defaults that cannot be reached. The test plan's
cover points are ``cover property`` statements in ``dv/cov/sl_cover.sv``,
bound into the RTL, and every one must be hit.

Verilator counts lines of procedural code only, so continuous assignments
are measured through the branches of their conditional operators, and
``sl_top``, ``sl_voter``, ``sl_rst_gen`` and the package have no points. It
also does not count a branch that leaves a function by an early ``return``,
which leaves a few reachable branches in ``sl_link_align``,
``sl_mac_array`` and ``sl_regfile`` reported as missed. The one real gap is
the shadow-bank copy waiting for the SRAM port in ``sl_weight_loader``,
which needs a ring repair during the copy.

The target leaves out ``uc4_full``, whose 13 minutes under coverage added no
line or branch over the other tests when measured.

Gate-level simulation
---------------------

The targets in ``dv/gl`` run the netlist that ``make synth`` writes
(``1_2_yosys.v``), with the ASAP7 cell models of the platform (the ``RVT``
files and ``empty.v``) and the fakeram models of ``rtl/macros``. They find
the triplicated flops by the cell names that synthesis gives them
(``<register>.g_copy[k].copy_q[<bit>]``), so they follow the RTL without a
list of nets. None of them is part of CI.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - What it checks
   * - ``gl-xstart``
     - Icarus Verilog 13
     - The netlist starts from X (no initial values), with ``out_strobe``
       and ``sda_oe`` unknown before ``rst_n`` falls. Outputs are zero in
       reset, and from the first slot on, for 40 crossings, ``out_strobe``,
       ``sda_oe`` and the 12 status bits of ``out_data`` are known in every
       cycle and ``out_strobe`` is high in cycle 0 of every crossing from 1.
   * - ``gl-top``
     - Verilator
     - One test of the top-level harness on the netlist (``GL_TEST``,
       ``smoke`` by default), every frame compared with the model.
   * - ``gl-upset``
     - Verilator
     - ``GL_FLIPS`` (300) single flips into copies of the triplicated
       registers through the harness, drawn in turn over every register,
       during a commit of a second weight set and a register read over I2C.
       Every frame is compared with the model, the copies must agree again
       within two crossings, and a flip is applied only when every register
       agrees.

We keep one Verilator model for ``gl-top`` and ``gl-upset``. The state
variable of every flop cell is made public (``dv/gl/sl_gl.vlt``), and the
driver flips it between two clock edges. Verilator decodes the escaped
instance names of the netlist, so the harness finds the SRAM macros under
their RTL scope names. The weight rings and convolution sums are flattened
into cells, so the harness asks for them only in tests that flip rings or
dump sums. The tests that run on the netlist are therefore those without
ring flips or encoder dumps.

Results
~~~~~~~

``gl-xstart`` was run on the netlist of the current RTL, from a ``make
synth`` that took 36 minutes here and reported 2,969 flops in each of the
three copies. The Verilator build was tried on the netlist of the RTL
before the normalizer rewrite and the majority reset (2,966 flops per
copy).

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Time
   * - ``gl-xstart``
     - 440 cycles checked over 40 crossings, 39 frames, no unknown output.
       The frames are empty with ``STAMP`` during the warm-up, then empty
       with ``NOT_LOADED``.
     - 38 to 72 s to compile and 137 to 193 s to run
   * - ``gl-top``
     - not run, the Verilator build was stopped before it finished
     - 56 minutes of verilation at 8.2 GB, then 27 minutes for one of the
       four C++ class files and over 35 minutes for another, at up to
       6.6 GB each
   * - ``gl-upset``
     - not run, same model
     -

Only ``gl-xstart`` is short enough for CI, and only once a netlist is at
hand, because ``make synth`` is not part of CI. The Verilator targets need
more than an hour and a half to build.

Icarus runs the netlist at about 2.5 cycles per second on this machine, so
a harness test of tens of thousands of cycles is out of its reach, and
``gl-xstart`` ends before the weight store has finished its SRAM
initialization. Verilator spends most of its time in its front end: a
quarter of the netlist takes 90 seconds to lint, and the whole netlist did
not finish linting in ten minutes.
