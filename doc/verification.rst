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
       after the reset copies are released, the longest armed wait and an
       early orbit start while armed under a smaller new ``N`` (also on the
       crossing of the window start)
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
       configuration switch, multiplier utilization, a flip of every copy of
       the bank select, MAC cycle and slot state in every cycle of the slot
       (no frame changed, one MAC event each) and of 20 single flops (at
       most one frame changed)
   * - ``unit-store``
     - ``sl_weight_store``
     - zero initialization, loader delivery of all 253 words, repair timing
       and dropping after a bank swap, port arbitration, scrubber
       write-back and its cancellation, double errors in check and load,
       window accesses waiting through a check, a load and a copy, the ring
       fill before ``INIT_DONE`` (repairs served and not counted, none
       without a running slot), a flip of one copy of the data-stage bank
       bit in every scrub, check, load and copy read of a commit per copy
       (no SRAM word, error event, bus word or window read changed)
   * - ``unit-frame``
     - ``sl_frame_builder``
     - requantization, L1, anomaly, CRC, empty frames, warm-up, the gap and
       drop rules when ``L`` changes, delay-line upsets, the three
       point-of-use copies
   * - ``unit-slow``
     - ``sl_slow_ctrl``
     - I2C protocol and timing, every register's reset value and access,
       commit validation, refused shadow writes, the weight window,
       counters, spike filtering, a flip in one pin chain's synchronizer or
       SDA skew stage at every edge of a zero-hold and a minimum-setup
       controller, reset in the middle of a transfer

Top-level tests
---------------

``make top-test`` runs these through ``sl_top``. Every test except
``model_self``, which draws nothing, runs on the seeds 1, 2 and 3
(``TOP_SEEDS``), each run in its own process and ``TOP_JOBS`` at a time, the
longest first. ``smoke`` runs on seed 7 only (``TOP_FIXED_RUNS``). On that
seed the random power-up values leave ``sda_oe`` high until the first clock
edge, because Verilator clears a flop only on a falling edge of its reset
net, so the run checks that the harness gives that edge in reset. The encoder cases keep their accumulator dumps for
``encoder-check`` from seed 1. A failing run listed under ``top-test`` in
``dv/known_failures.tsv`` (by test, or by test and seed) is reported as a
known failure and does not fail the target.

.. list-table::
   :header-rows: 1

   * - Test
     - What it exercises
   * - ``model_self``
     - the model against hand-computed values (fast-command table, channel
       code, energy, CRC)
   * - ``smoke``
     - the standard setup and one register read, every frame compared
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
       active bank and a data bit of the shadow bank, each written back
       within one sweep of the scrubber and counted once, then read over the
       window
   * - ``commit_sram``
     - a double error in the shadow bank refusing a COMMIT with
       ``COMMIT_SRAM``, a window read reporting ``DOUBLE``, the word
       rewritten over the window and the set then committed
   * - ``load_fail``
     - a double error appearing between the check and the window,
       ``LOAD_FAIL`` in the slot that loads the word, ``NOT_LOADED`` frames,
       shadow writes taken again and a second commit of the rewritten set
   * - ``reset_commit``
     - a COMMIT and a window write as the first I2C transfer after
       ``rst_n``, and a COMMIT landing next to the crossing after a
       LINK_RESET
   * - ``ring_swap``
     - ring parity failures whose repairs are granted from cycle 8 of
       ``x_w - 1`` to cycle 4 of ``x_w``, around the bank swap of two
       commits, each repair delivered from the set of its slot
   * - ``stress_commit``
     - back-to-back commits changing ``L``, ``A`` and ``N``, early
       ORBIT_START while armed and during the load, a COMMIT during the load
       (refused as busy), one just after a commit ends, and a window write
       racing that end
   * - ``stress_links``
     - one realigned lane per slot cycle 0 to 10, LINK_RESET and link stops
       around commits, ``A`` too small for some lanes (no stamp mismatch
       counted for them) and raised again
   * - ``stress_fcmd``
     - ORBIT_START and COUNTER_RESET on the last crossing of an orbit, on
       BX 0 and repeated, and corrupted codes, while a commit is armed and
       loads
   * - ``stress_regs``
     - every counter byte read while errors occur, writes to read-only and
       unmapped addresses with CLEAR_COUNTERS in the same transfer, a refused
       out-of-range set and an abandoned byte
   * - ``case:<name>``
     - the encoder cases of ``dv/tests/cases``, latent codes bit-exact
       against the model
   * - ``early_orbit_start``
     - a commit to ``N = 100`` armed under ``N = 3564`` after the window
       start, then ORBIT_START near BX 2000, the window, switch, frames,
       status and counters from the next crossing on
   * - ``counter11_reset``, ``counter11_restart``
     - counter 11 read as zero after a reset with no traffic, later and
       after a commit, and counters 7 to 11 read as zero after a reset in
       mid-traffic, before and after a new commit
   * - ``late_marker``
     - ``bx_marker`` first seen about 78,000 cycles after ``rst_n`` rises,
       with the shadow writes, a COMMIT and a read of STATUS (pending, in
       its check, ``INIT_DONE`` low) before it, ORBIT_START codes before and
       after the check must have ended, ``x_w`` and ``x_0 = x_w + 24``
       through the frames, and counters 7 to 14 after the commit

The model predicts SRAM upsets from the specification's scrubber and
counting rules, and the scoreboard compares every run with that one model.
The loader slot that meets a word, the double error counted at every scrub
read and the refused lane that counts no stamp mismatch at the switch are
predicted exactly. The scrubber's phase is not known to the model, because
it moves with the start of every check and window access, which follows the
landing of an I2C byte. The model therefore counts the free port cycles
after an upset, with the cycles that may be lost taken in full for the
latest bound and not at all for the earliest, and places every scrub read of
the word within one sweep. A single error must be written back within one
sweep of free cycles, and a double error adds one count in every sweep.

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
random weight sets. One calibration rule applies to every set:

- ``NORM_SCALE`` is 8, at which a channel carrying the whole sum reaches
  full scale, so a feature clamps only where one channel carries more than
  255/256 of the sum.
- Each shift is the smallest at which no activation and no latent clamps on
  512 crossings of the set's own input kind.

``make gen-check`` (in CI) writes the cases again into ``build/gen/cases``
and fails unless every file equals the committed one. It also checks the
reciprocal table against ``rtl/gen/gen_recip.py``, and takes about 8 s.
The generator sums its matrix products in a fixed order in NumPy rather than
in BLAS, because the BLAS kernel chosen for the processor changed the
trained weights in their last bits. With that, the trained network was the
same bit for bit under OpenBLAS forced to other kernels, one or eight
threads, the C library's maths without FMA, and NumPy 1.26.4, 2.0.2, 2.2.6
and 2.4.6, and the case files were identical. The shower profiles still take
their exponentials from the maths library, but no channel value lies closer
than 4e-8 (relative) to a code boundary, so a last-bit difference cannot
change a code.

Error budget
~~~~~~~~~~~~

``make encoder-budget`` (outside CI, under a minute) starts from the
floating-point encoder and applies the block's quantization one step at a
time: the features as the block rounds and clamps them, then the rounded
and clamped activations, then the rounded and clamped latents, which is the
block's own arithmetic. The floating-point encoder has the same clamps, so
each step adds only its rounding, and a clamp acts on both sides alike. Two
probe columns keep one more fraction bit (9 bits at the same scale and
clamp), first on the activations and then on the features as well. The
last column counts only codes whose reference is above zero. The table
gives the share of latent codes within 2 LSB in percent.

.. list-table::
   :header-rows: 1

   * - Case
     - ``k`` / conv / dense shift
     - Features
     - Activations
     - Latents
     - 9-bit activations
     - 9-bit both
     - Nonzero reference
   * - ``ae_trained``
     - 8 / 5 / 5
     - 100.00
     - 99.90
     - 99.90
     - 100.00
     - 100.00
     - 99.89
   * - ``ae_random0``
     - 8 / 6 / 6
     - 100.00
     - 100.00
     - 100.00
     - 100.00
     - 100.00
     - 100.00
   * - ``ae_random1``
     - 8 / 6 / 6
     - 100.00
     - 100.00
     - 100.00
     - 100.00
     - 100.00
     - 100.00
   * - ``random_showers``
     - 8 / 5 / 5
     - 99.11
     - 96.51
     - 96.51
     - 98.85
     - 100.00
     - 92.36
   * - ``narrow_core``
     - 8 / 4 / 5
     - 100.00
     - 99.10
     - 99.10
     - 99.93
     - 100.00
     - 98.24

In the reference, 0.11% of the nonzero features and 0.11% of the nonzero
latents of ``random_showers`` lie above their clamp, the latents because its
512 calibration crossings did not reach the largest latent of its 120 case
crossings. No other case clamps more than 0.06% of its features, and no
case clamps an activation. The target also prints the mean number of
nonzero activations per crossing, the share of reference codes at zero
and the latent error before rounding.

It then runs the generator again at four values of ``NORM_SCALE``, with
the shifts calibrated anew for each. Each cell gives three shares in
percent: latent codes within 2 LSB for the block, the same after the
feature step alone, and case crossings with a clamped feature.

.. list-table::
   :header-rows: 1

   * - Case
     - ``k = 7``
     - ``k = 8``
     - ``k = 9``
     - ``k = 10``
   * - ``ae_trained``
     - 98.96 / 99.71 / 0.0
     - 99.90 / 100.00 / 1.3
     - 95.77 / 100.00 / 10.0
     - 99.98 / 100.00 / 34.0
   * - ``ae_random0``
     - 99.88 / 100.00 / 0.0
     - 100.00 / 100.00 / 0.0
     - 100.00 / 100.00 / 6.3
     - 99.98 / 100.00 / 32.7
   * - ``ae_random1``
     - 99.73 / 99.94 / 0.0
     - 100.00 / 100.00 / 1.0
     - 99.98 / 100.00 / 11.3
     - 100.00 / 100.00 / 38.3
   * - ``random_showers``
     - 91.93 / 93.33 / 0.0
     - 96.51 / 99.11 / 2.5
     - 98.23 / 100.00 / 11.7
     - 100.00 / 100.00 / 37.5
   * - ``narrow_core``
     - 98.75 / 99.65 / 0.0
     - 99.10 / 100.00 / 0.0
     - 99.79 / 100.00 / 67.8
     - 100.00 / 100.00 / 85.6

What we read from these runs:

- At 7, where no feature can clamp, the feature rounding alone leaves
  93.33% of the codes of ``random_showers`` within 2 LSB and the whole
  block 91.93%. At 8 the case reaches 96.51%. ``narrow_core`` passes at 8
  with 99.10%, and its 99.79% at 9 comes with a clamped feature on 67.8% of
  its crossings.
- A scale above 8 gains accuracy only by clamping the largest feature of
  many crossings, up to 37.5% of those of ``random_showers`` at 10, and the
  trained set drops to 95.77% at 9 through its activations. We keep 8.
- At 8 the miss of ``random_showers`` is the rounding of the 8-bit features
  (0.89 points) and 8-bit activations (2.60 points). The latent rounding
  adds nothing, and the few clamps act alike on both sides. With one more bit on both, every code
  lies within 2 LSB. The full-range random dense weights sum the rounding
  of about 40 nonzero activations and divide by only 2^5, which leaves an
  error of 1.35 LSB rms on the nonzero latents (0.58 to 0.95 LSB in the
  other cases).
- Between 49% and 57% of the reference codes of the random sets are zero
  after ReLU and agree trivially (7% of those of the trained set). Over the
  nonzero ones, ``random_showers`` reaches 92.36% and ``narrow_core``
  98.24%. The check counts every code, as the requirement's figure does.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of this section. The triplicated
register and the output strobe are proved unbounded (``abc pdr``).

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

Weight store
~~~~~~~~~~~~

The weight-store harness (``sl_store_port_fv``) drives the real
``sl_weight_store`` at full size. Its slot counter runs once started, commit
pulses come only while the loader is idle, window requests are held until
their response, and any repair group below 23 may be requested in any cycle.
The SRAM macros are cut points, so every read returns an arbitrary word with
or without single and double errors. The three reset copies are released
together and no flop is upset. Three tasks of ``sl_store_port.sby`` prove
these properties unbounded with ``abc pdr``:

- ``grant``: at most one requester gets the SRAM port in a cycle, only a
  requester that asks is granted, and the next SRAM access is the granted
  requester's operation.
- ``repair``: a request raised in the cycle after MAC cycle ``m`` of slot
  ``x`` for group ``q`` is granted 7 cycles later, in the grant cycle whose
  read reaches the bus in MAC cycle ``m`` of slot ``x + 1``, and it reads
  word ``23m + q`` of the bank that was active when slot ``x + 1`` took
  its MAC cycle 0 grant, which is the bank of the set that slot runs. In MAC
  cycle ``m`` of slot ``x + 1`` the bus carries that word with all three
  valid copies set and group ``q``. If the read had a double error, the bus
  is idle in that cycle instead. The repair requester is never granted
  without such a request.
- ``scrub``: a scrub write-back lands only on the address whose scrub read
  produced it and writes that read's corrected word. No SRAM write to that
  address comes between the read and the write-back.

Every copy of a triplicated register has the same input in this harness, so
the script merges the copies (``opt_merge``). This keeps the model exact.
Without the merge, the scrub proof was stopped undecided after 13 minutes.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Time
   * - ``grant``
     - proved
     - 2 to 13 s
   * - ``repair``
     - proved
     - 5 to 51 s
   * - ``scrub``
     - proved
     - 28 to 181 s

The times span three runs on an 8-core machine that other jobs shared.

The RTL carries the same properties as concurrent assertions
(``a_one_grant``, ``a_repair_grant``, ``a_repair_requested``,
``a_repair_bus``, ``a_repair_bus_group`` and ``a_scrub_fresh``), which
``unit-store`` and the top-level tests check in Verilator. We planted six
faults, each in its own copy of the RTL, and each made its assertion fire
in ``unit-store`` and its proof fail, with a counterexample just after the
512-cycle SRAM initialization:

- the write-back granted beside a window access (``a_one_grant``),
- the repair read one cycle early (``a_repair_requested``),
- the repair read one word off (``a_repair_grant``),
- a repair delivered across a bank swap (``a_repair_bus``),
- a repair delivered with the wrong group (``a_repair_bus_group``),
- a pending write-back that a window write does not cancel
  (``a_scrub_fresh``).

These six faults were planted in the RTL from before the repair read the
bank of its delivery slot, when a repair across a swap was still dropped.
After that change the ``repair`` task and ``unit-store`` pass on the new RTL
and reject the old one, which reads the new bank for a repair delivered
into ``M(x_w - 1)``.

Commit sequencer
~~~~~~~~~~~~~~~~

Two harnesses share ``sl_commit_env_fv``, in which the real slot counter
drives the real commit sequencer and weight store at full size. The SRAM
macros are cut points, so a check, a load or a copy may meet a double error
in any word. The shadow timing registers hold a legal value that does not
change while a commit is pending, the weight window is idle (it is served
only below the loader and only while the loader is idle), and the frame
builder's point-of-use counter is rebuilt from the switch pulse. The reset
copies are released together and no flop is upset. The environment also
states the sequencer and loader invariants that both proofs use: which
loader states each commit state allows, and in which states each check,
swap, load and copy pulse can occur.

- ``sl_commit_bound``: with no ring repair, a commit is pending for at most
  1,541 cycles outside its armed wait, counted from ``INIT_DONE``. The BX
  counter stays below ``N`` and steps by one at every boundary without an
  orbit error, ``L``, ``A`` and ``N`` do not change while the commit is
  armed, and the window starts at the first boundary to BX ``N - 25 + A`` or
  at an orbit error. Together these give the bound of the interface
  specification. ``abc pdr`` did not close this proof in 25 minutes, so the
  harness also states the invariants that make it inductive (the loader's
  progress and port pipeline against cycles counted from ``x_w``, the BX
  counter against those crossings, and the point-of-use counter), and
  ``smtbmc`` proves all of them together by 4-step induction.
- ``sl_commit_sets``: the tracker ``sl_set_track_fv`` reduces every ring
  word to the SRAM bank it was read from, taken from the address in the port
  register two cycles before the bus, and keeps the bank of the set in use,
  which is the bank that was active at the last switch pulse. Whenever the
  slot state that the MAC array takes in crossing cycle 7 names a set, every
  word at the ring heads must come from that bank. A repair of any group may
  be requested in any cycle. ``abc pdr`` gave no result on this property in
  40 minutes, so the harness states the invariants that make it inductive,
  and ``smtbmc`` proves them with it by 4-step induction at full size (3
  steps are enough, and the harness closes in the same way at two weight
  groups with ``GROUPS=2``). The invariants give the bank behind a repair
  or a load in the port, data and bus stages, the bank latched for the slot
  being granted, the slot state and set bank in each commit state, and the
  ring words that the loader has replaced. The first crossing of the window
  needs its own terms, because the banks swap at the end of its cycle 0
  while the slot read in ``x_w - 1`` still runs the old set up to cycle 6.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Time (``make formal``)
   * - ``sl_commit_bound``
     - proved unbounded (induction)
     - 7 to 18 s
   * - ``sl_commit_sets``
     - proved unbounded (induction)
     - 23 to 31 s

The times come from runs on an 8-core machine that other jobs shared.

The bound proof rejects two copies of the RTL with a planted fault (a copy
state held to the next orbit boundary, and a window BX one too high).

The weight-set harness found a real fault before the proof closed. In
cycle 0 of ``x_w`` the bank roles swap, and a repair granted in cycles 1 to
3 of ``x_w`` read the new active bank. It was delivered in MAC cycles 8 to
10 of ``M(x_w - 1)``, which still runs the old set, so the dense layer of the
frame read in ``x_w - 3`` used one word of the new set. ``a_set_words``
fired in a copy of ``ring_commit`` with one more ring flip. The weight
store now reads every repair from the bank that was active at the MAC
cycle 0 grant of its delivery slot, and ``ring_swap`` covers the case.
On a copy of the RTL that reads a repair from the bank active at its grant,
as before the fix, the induction fails: after the swap in cycle 0 of
``x_w``, a repair granted in cycle 1 reads the new bank while the slot it
is delivered into still runs the old set. From reset, a bounded run of the
same property at two weight groups (``smtbmc``, with the inputs steered to
two commits in a row by an early ORBIT_START while armed and a COMMIT
whenever idle, and a repair requested in cycle 5 while armed) reaches that
counterexample in step 711, when the word arrives in cycle 4 of ``x_w``. In
the same copy ``a_set_words`` fires in ``ring_swap`` in crossing cycles 4
to 6 of ``x_w``, and so does ``a_repair_bank`` in the weight store.

The same properties are checked in simulation. ``a_armed_wait`` in
``sl_commit_seq`` counts the crossings of the armed wait against the ``N``
active while the commit is armed.
``dv/formal/sl_commit_sva_fv.sv`` is bound into ``sl_top`` by the top-level
build and holds ``a_commit_busy_bound`` (the cycle bound, widened by 11
cycles for every repair granted while the commit is pending) and
``a_set_words`` (the weight-set property, through the same tracker).
``a_armed_wait`` holds in ``unit-timing``, and all three hold in
``ring_commit`` (three seeds), ``commit_sram`` and ``uc4`` (two seeds
each), ``load_fail`` and ``reset_commit``. Each fired on a copy of the RTL
with one planted fault: a window BX that is never matched
(``a_armed_wait``, in ``unit-timing``), a copy state held to the next orbit
boundary (``a_commit_busy_bound``, in ``uc4``) and load slots marked with
the set (``a_set_words``, in ``uc4``).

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
       reset, and from the first slot on, for 60 crossings, ``out_strobe``,
       ``sda_oe`` and the 12 status bits of ``out_data`` are known in every
       cycle and ``out_strobe`` is high in cycle 0 of every crossing from 1.
       The SRAM initialization must end 512 to 528 cycles after the release,
       and at least 110 cycles are checked after it.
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

We keep one Verilator model for ``gl-top`` and ``gl-upset``. The PDK flop
models wait on a timing-check notifier, which Verilator schedules per flop,
so its run time grew with the square of the flop count. The Verilator build
therefore takes its flops and latches from ``dv/gl/sl_gl_cells.v``, two-state
models written from the Liberty ``ff`` and ``latch`` groups, and the
combinational cells from the PDK. Icarus keeps every PDK model. Only the
copy flops of the triplicated registers are public: ``gl-build`` gives them
a ``_copy`` cell variant, found by instance name, and the driver flips their
state between two clock edges. The C++ is split at 2,000 statements per
function and compiled at ``-O0``.

Results
~~~~~~~

All four targets ran on the netlist of the current RTL (commit 5d60efd,
294,348 cells, 3,006 flop bits in three copies each), while ``make pnr``
ran on the same machine.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Time
   * - ``gl-build``
     - built, 9,018 copy flops public, 277 C++ files
     - 352 s of verilation, 117 s of C++
   * - ``gl-xstart``
     - 660 cycles over 60 crossings, 168 of them after the initialization,
       59 frames, no unknown output
     - 22 s to compile, 100 s to run
   * - ``gl-top``
     - ``smoke`` passes: weights loaded and committed, every frame compared
       with the model
     - 36 s
   * - ``gl-upset``
     - 300 flips into 57 triplicated registers (255 distinct flops), every
       frame matches the model, the copies agree again within two cycles,
       no latent flip
     - 64 s for 11,838 crossings

The registers hit include the slot phase, the sequence, BX and orbit
counters, the commit state, the active bank and the register file. The
driver places its commit with the shared ``place_commit`` of
``dv/top/sl_setup.h``, as the top-level tests and the fault-injection plans
do.

Only ``gl-xstart`` is short enough for CI, and only once a netlist is at
hand, because ``make synth`` is not part of CI.

Current RTL
-----------

On the current RTL (commit 5d60efd) we ran a full ``.ci/run`` on a clean
clone with an empty HOME, which passed every part in 15.4 minutes with 98
top-level runs, coverage at 99.4% of lines and 96.2% of branches, 23 AE
and 24 PX planted bugs killed and no fault-injection miss. We also ran
``fi-full`` (20,000 uniform and 3,000 aimed flips, no miss, on commit
0a3590e, whose RTL is the current one), plain ``make synth`` and plain
``make pnr`` on clean clones, both of which passed for both blocks, and the
four gate-level targets above.
