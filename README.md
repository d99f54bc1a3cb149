# Shoreline

This repository holds two radiation-tolerant blocks for front-end ASICs of
a hadron-collider detector upgrade. Each has its own top, file list,
specification, tests and sign-off, and they share only the primitives in
`rtl/prim` (triplicated register, SEC-DED, reset generator, fast-command
vote, I2C target, CRC-8).

- Shoreline-AE (`sl_top`, `rtl/sl.f`, `doc/`) is a neural autoencoder for a
  calorimeter concentrator.
- Shoreline-PX (`sl_px_top`, `rtl/px/sl_px.f`, `doc/px/`) is the hit buffer
  and trigger matcher of a pixel readout chip.

## Shoreline-AE

Shoreline-AE is a radiation-tolerant neural autoencoder block for the
front-end concentrator ASIC of a calorimeter trigger. On every bunch
crossing it takes 48 trigger-cell channels from 12 input links, encodes
them with a small convolutional network into 16 nine-bit latent codes, and
sends one 192-bit frame on 6 output links exactly `L` crossings later
(`L` from 8 to 16). It runs on one 440 MHz clock, locked to the 40 MHz bunch
clock, with 11 cycles per crossing. Single-event upsets in control state,
buffers and weights are corrected without losing a frame.

```
 link_data x12 ─> sl_link_align ─> sl_unpack_norm ─> sl_mac_array ─> sl_frame_builder ─> out_data x6
 link_valid x12       ^                  ^             ^      ^             ^              out_strobe
                      │                  │             │      │             │
 fcmd, bx_marker ─> sl_timing (slot, crossing, BX and orbit counters, history, commit)
                                                       │      │
                                      sl_weight_store (512 x 72 SEC-DED SRAM, loader, repair, scrub)
                                                              │
 scl, sda <──> sl_slow_ctrl (I2C target, triplicated register file, upset counters)
```

### Features

- Fixed latency: a frame for crossing `t` leaves in cycle 0 of crossing
  `t + L`, with a fixed pipeline depth of 5 crossings from the aligned read.
- 12 link lanes with 32-rotation SYNC search, lock on two consecutive
  orbits, stamped SEC-DED alignment buffers and single-lane realignment under
  traffic.
- Fast commands from an (8,4) extended Hamming table, three-sample vote,
  single-error correction and double-error detection.
- Normalization to 8-bit features rounded to nearest, from a 12-bit
  mantissa of the channel sum and a midpoint reciprocal table, a grouped 3x3
  convolution (3 tiles x 8 filters) and a 96-to-16 dense layer on 224
  multipliers at 97.4% utilization.
- Parity-checked weight rings that are repaired from a (72,64) SEC-DED
  weight SRAM in the next slot, a scrubber, and a reload-window commit that
  never mixes two weight sets in a frame.
- L1 anomaly flag, compressed energy sum and CRC-8 in every frame, and a
  SEC-DED delay line addressed by a crossing sequence counter.
- Triplicated control state with voter feedback, three reset synchronizers
  whose majority resets every single-copy flop, a triplicated output strobe
  register voted at the port, and upset counters readable over I2C.

The interface, registers and arithmetic are specified in
`doc/interface.rst`. The internal organisation is in
`doc/microarchitecture.rst` and the review findings in
`doc/design_review.rst`. Software uses `sw/sl_regs.h`.

## Shoreline-PX

Shoreline-PX keeps every pixel hit for the trigger latency `L` (16 to 500
crossings) and sends, for each trigger, one event with the hits of the
triggered crossings on four 32-bit output links. The pixel matrix stamps
hits with the crossing number `ts` that the block drives, and eight
column-group drains hand them over in time order. It runs on one 320 MHz
clock, locked to the 40 MHz bunch clock, with 8 cycles per crossing.

```
 hit_valid/ready/data x8 --> sl_px_hit_in --> sl_px_hit_mem (8 x 512 records, SEC-DED) --> sl_px_readout --> out_data x4
                                  |                 ^                                          ^              out_strobe
                           counts per crossing      | free pointers                            | queue head
                                  v                 |                                          |
                            sl_px_bx_table (512 rows) <--> sl_px_trigger (capture, queue, skip runs, busy) --> busy
                                                                  ^
 fcmd, bx_marker --> sl_px_timing (slot, crossing, BX, orbit and event counters, commands) --> ts
 scl, sda <--> sl_px_slow_ctrl (I2C target, triplicated register file, counters)
```

### Features

- Eight drain lanes with valid/ready, at most one record per cycle each, 4
  records per crossing sustained per group. Records are SEC-DED encoded at
  the port and checked for lateness (drain limit `D` up to 24 crossings),
  order and space on the corrected fields.
- An address is reserved at acceptance, so every counted record is written.
  A full memory drops records instead of stalling a drain, and marks the
  crossing lost.
- A BX table of 512 rows closes one crossing per crossing. Each trigger is
  captured from it as eight ranges, so no later write can change a queued
  event.
- A trigger queue of 32 SEC-DED entries and a four-run skip FIFO, so every
  trigger gives exactly one event, in order, with contiguous event numbers.
  Skipped triggers are sent as empty `SKIPPED` events, and `busy` is raised
  at a programmed level.
- Events of header, hit words and trailer with hit count, flags and CRC-8.
  A size limit truncates an event, and RESYNC restarts the buffer and ends
  the current event with a flagged trailer.
- Triplicated control state with voter feedback, SEC-DED on every memory
  and buffer, a three-sample vote on the fast-command byte, and 45 counters
  readable over I2C.

The ports, rules and registers are specified in `doc/px/interface.rst`,
the organisation in `doc/px/microarchitecture.rst`, the review findings in
`doc/px/design_review.rst`, the verification in `doc/px/verification.rst`
and the fault injection in `doc/px/fault_injection.rst`. Software uses
`sw/sl_px_regs.h`.

## Using it

The test command, which CI runs, is:

```
make ci
```

It runs, for each block, lint (Verilator `-Wall`, slang and the Verible
format check), elaboration checks in Yosys, the register-header checks, the
unit and top-level tests, the formal proofs, coverage, the CI share of the
fault injection and the planted-bug (mutant) runs, and for Shoreline-AE also
the check that the reciprocal table and the encoder test cases equal their
generators' output and the encoder check against onnxruntime. The parts run
side by side in eight lanes, and each part's log lands in
`build/parts`. Every random top-level test runs on three fixed seeds.

Outside CI, `make synth` synthesizes both blocks at full size for ASAP7
and judges their slow-corner timing, and `make pnr` lays out every unit of
both blocks, one unit at a time on every core (`PNR_CORES`, `PNR_JOBS`),
and fails if any layout misses. Per block:

- Shoreline-AE: `make ae-synth` synthesizes the block, `make fi-full` runs
  all 20,000 flips, `make ae-pnr` or `make pnr-<unit>` lays out its units,
  `make unit-reduced` runs the MAC and aligner
  testbenches at the reduced layout sizes, `make encoder-budget` measures
  the float-encoder error step by step, and `make gl-xstart`, `gl-top` and
  `gl-upset` simulate the synthesized netlist.
- Shoreline-PX: `make model` model-checks the buffer protocol with Murphi
  (it installs the Debian package rumur), `make px-fi-full` runs 20,000
  flips, `make px-synth` synthesizes the block, `make px-pnr` or `make
  px-pnr-<unit>` lays out its units, and `make px-gl-xstart` and `px-gl-top` simulate the
  synthesized netlist.

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
rumur, OpenROAD-flow-scripts for synthesis and layout, Icarus Verilog for the
gate-level start from X, and Python 3 with NumPy, onnx and
onnxruntime (installed by `.ci/run`).

## State of Shoreline-AE

The current RTL has every feature listed above, and no known data
corruption or hang. For it (commit 5d60efd) we ran, on this machine:

- a full `.ci/run` on a clean clone with an empty HOME, which covers every
  item of `make ci`,
- `fi-full` (20,000 uniform and 3,000 aimed flips, no miss),
- plain `make synth` on a clean clone, which passed for both blocks in 15
  minutes, and `gl-xstart`, `gl-top` and `gl-upset` on its netlist,
- plain `make pnr` on a clean clone, which laid out all 7 autoencoder units
  and all 7 Shoreline-PX units one after another on 8 threads, each unit
  passing, in 2 h 42 min at a peak of 13.5 GB (`sl_frame_builder`).

The known issues below give the open points.

## Measured results

All figures come from runs on this machine. The make target that measured
each one is named with it.

### Shoreline-AE

| Result | Measured | Target | Make target |
| --- | --- | --- | --- |
| Frame timing | every frame of every top-level test, 98 runs (three seeds, and `smoke` on seed 7 as well), in cycle 0 of crossing `t + L`, `out_strobe` once per 11 cycles, zero cycles of deviation | zero deviation | `top-test` |
| Fixed depth `P` | 5 crossings (`uc1_l8_a3` runs at `L = 8`, `A = 3`) | 5 or fewer | `top-test` |
| Multiplier utilization | 2,400 products in 2,464 lane-cycles (97.4%) | 97.4% | `unit-mac` |
| Feature before rounding against `x_c * 2^k / S`, every code, scale and mantissa | within 0.0694 LSB; features within 0.5643 LSB | 0.08 LSB, 0.58 LSB | `unit-norm` |
| Latent codes against the reference model | bit-exact in every compared frame of 5 encoder cases on three seeds | bit-exact | `top-test` |
| Convolution, dense and latent values against onnxruntime | 0 mismatches in 1,110 frames | all match | `encoder-check` |
| Latent codes within 2 LSB of the floating-point network on the block's 8-bit features | 99.43% to 100% per case | 99% | `encoder-check` |
| Latent codes within 2 LSB of a floating-point encoder fed with channel values | 99.10% to 100% in four cases, 96.51% in `random_showers` | 99% | `encoder-check` (missed in one case, see known issues), steps in `encoder-budget` |
| Worst setup slack, ASAP7 slow corner, synthesized netlist | +646.5 ps at 2,270 ps (SRAM read data through SEC-DED into the scrubber's write-back word) | positive | `ae-synth` |
| Worst hold slack of paths launched by a flop or macro, same netlist | +47.3 ps | positive | `ae-synth` |
| Hold slack of paths from input pins, same netlist | -18.9 ps at worst, at 402 flops that take an input pin straight (the link sample flops and the I2C synchronizers' first flops), with ideal clocks and no wires, and repaired in the layouts of `sl_link_align` and `sl_slow_ctrl` | judged by layout | `ae-synth`, `pnr-sl_link_align`, `pnr-sl_slow_ctrl` |
| Standard-cell area after synthesis | 46,101 µm², 294,348 cells | | `ae-synth` |
| Triplicated flops left in the netlist | 3,006 flop bits, every one in exactly three copies of one flop type, the majority reset one MAJ cell fed by the three reset synchronizers | three copies of every bit | `ae-synth` |
| Netlist from X in Icarus | `out_strobe`, `sda_oe` and the status bits known in all 660 cycles of the first 60 crossings, 168 of them after the SRAM initialization, in 100 s | every control output known | `gl-xstart` |
| Harness test on the netlist | `smoke` passes, weights committed and every frame equal to the model's, in 36 s after 352 s of verilation | pass | `gl-top` |
| Single flips into the netlist's triplicated copies | 300 flips into 57 triplicated registers (255 distinct flops), no frame slipped or wrong, slowest recovery 2 cycles | no miss, at least 300 flips | `gl-upset` |
| Layout of `sl_timing` (full size) | 6,640 of 6,640 nets routed, 0 DRC, setup +792.8 ps (WC) and +994.0 ps (BC), hold +26.3 ps (WC) and +19.3 ps (BC), 857.7 µm², 6,627 cells, 5 min | routed, clean, no negative slack | `pnr` |
| Layout of `sl_weight_store` (full size, with its fakeram macros) | 6,099 of 6,099 nets routed, 0 DRC, setup +332.0 ps (WC) and +1,319.8 ps (BC), hold +27.2 ps (WC) and +12.6 ps (BC), 2,421.7 µm², 5,908 cells, 5 min | routed, clean, no negative slack | `pnr` |
| Layout of `sl_slow_ctrl` (full size) | 25,812 of 25,812 nets routed, 0 DRC, setup +755.7 ps (WC) and +1,386.3 ps (BC), hold +30.6 ps (WC) and +23.7 ps (BC), 3,790.6 µm², 25,637 cells, 21 min, 11.5 GB | routed, clean, no negative slack | `pnr` |
| Layout of `sl_mac_array` (reduced) | 23,836 of 23,836 nets routed, 0 DRC, setup +1,105.4 ps (WC) and +1,317.4 ps (BC), hold +34.9 ps (WC) and +25.9 ps (BC), 3,844.9 µm², 23,714 cells, 13 min, 9.2 GB | routed, clean, no negative slack | `pnr` |
| Layout of `sl_link_align` (reduced) | 25,937 of 25,937 nets routed, 0 DRC, setup +1,013.2 ps (WC) and +1,419.3 ps (BC), hold +24.0 ps (WC) and +21.9 ps (BC), 3,637.2 µm², 25,849 cells, 13 min, 9.5 GB | routed, clean, no negative slack | `pnr` |
| Layout of `sl_unpack_norm` (full size) | 22,216 of 22,216 nets routed, 0 DRC, setup +1,055.1 ps (WC) and +1,608.9 ps (BC), hold +21.7 ps (WC) and +28.1 ps (BC), 2,884.1 µm², 21,887 cells, 13 min, 8.8 GB | routed, clean, no negative slack | `pnr` |
| Layout of `sl_frame_builder` (full size) | 40,100 of 40,100 nets routed, 0 DRC, setup +618.5 ps (WC) and +1,225.0 ps (BC), hold +42.7 ps (WC) and +32.7 ps (BC), 5,597.9 µm², 39,537 cells, 22 min, 13.5 GB | routed, clean, no negative slack | `pnr` |
| Formal proofs | triplicated register and output strobe; weight store: one port grant per cycle, a ring repair granted in its own MAC cycle of the next slot from the bank of that slot, a scrub write-back never on an address written after its read (all unbounded, `abc pdr`); a taken commit ends within `N + 142` crossings (4-step induction) | pass | `formal` |
| Weight sets never mixed in a frame | proved unbounded at full size with ring repairs in any cycle (4-step induction), and the same property holds as `a_set_words` in every top-level run | proved | `formal-commit_sets` |
| Fault injection, 20,000 single-flop flips over two stimuli and 3,000 aimed at the selects and read registers of protected words | no miss on the current RTL (commit 0a3590e): no latency slip, no frame changed by triplicated or ECC state, no ring or datapath flip spoiling more than one frame, every spoiled ring frame flagged, and no SRAM or ring word left wrong other than a pending, counted repair | no miss | `fi-full` |
| Fault injection, CI share | 4,000 flips over two stimuli and 600 aimed, 1,000 flips around the power-up release and 1,000 around eleven resets in mid-run, one in every slot cycle, no miss | no miss | `fi-ci` |
| RTL line and branch coverage | 99.4% of lines, 96.2% of branches, all 20 cover points hit | 90%, every cover point | `coverage` |
| Planted test bugs | 23 of 30 killed by their tests, 6 proved equivalent, 1 waived with its reason | 30, at most two waived | `mutants` |
| CI run time | 15.4 minutes for both blocks on a clean clone with an empty HOME (commit 5d60efd), the longest parts `px` (14.7 minutes) and `pxmutants` (14.7 minutes) on their lanes | under 30 minutes | `.ci/run` |

The synthesis and gate-level figures come from one `make synth` netlist of
the current RTL (commit 5d60efd), and the layout figures from one plain
`make pnr` of the same commit, with the time and, where above 8 GB, the
peak memory of each unit on 8 threads. Timing after synthesis uses ideal
clocks and no wires, and the reset nets are not yet buffered, so only the
data-pin paths are judged. `ae-synth` fails on negative setup slack, on
negative hold slack of a path launched by a flop or macro, on a module left
as a black box, and on any triplicated flop bit without exactly three
copies. Hold from input pins is printed only, because a flop that takes a
pin with a zero minimum input delay cannot meet hold before layout adds
delay in front of it. The unit layouts keep the zero minimum delay on those
pins and judge their hold after repair. In the `sl_link_align` layout the
worst such path (`link_data_i[36]` to its sample flop) meets hold by 44.2 ps
(WC) and 21.9 ps (BC) through two hold buffers and an input buffer, and in
`sl_slow_ctrl` the I2C pins meet it by 48.6 ps (WC) and 23.7 ps (BC).

Place and route runs unit by unit (`make pnr`, outside CI) from one
`syn/pnr/config.mk` and one `syn/pnr/unit.sdc`. The SDC gives every port
separate minimum and maximum delays, taken from the neighbour that drives
or receives it (`make pnr-budget` measures them on the full-size
synthesized units), so that every path between two units is budgeted to
one cycle in total. The delays count from the clock at one of the unit's
own flops, because at the top level a neighbour launches and captures at
the same insertion delay. The I2C pins keep the pin budget with no
exception, because they only feed synchronizers. Units past 40,000 cells
are laid out at a reduced size of the same RTL: `sl_link_align` with 4
links, and `sl_mac_array` with one tile, 4 filters, 8 latent codes, 36
lanes, a dense width of 3 and 4 weight groups. Their full-size cell counts
from the flow's synthesis (`pnr-sizes`) are:

| Unit | Cells | Area (µm²) | Laid out at |
| --- | --- | --- | --- |
| `sl_timing` | 5,916 | 794 | full size |
| `sl_link_align` | 72,233 | 10,151 | 4 links |
| `sl_unpack_norm` | 20,845 | 2,758 | full size |
| `sl_mac_array` | 136,492 | 21,948 | 1 tile, 4 filters, 8 latents, 36 lanes |
| `sl_weight_store` | 4,870 | 2,275 | full size |
| `sl_frame_builder` | 37,399 | 5,278 | full size |
| `sl_slow_ctrl` | 22,473 | 3,400 | full size |

These counts and the port budget come from the released RTL. The worst
unit-to-unit path of the budget sums to 1,365 ps of the 2,270 ps period
(`pnr-budget`).

### Shoreline-PX

| Result | Measured | Target | Make target |
| --- | --- | --- | --- |
| Events against the reference model | every header, hit word and trailer of 91 runs (30 tests on three seeds and the model self-check) as the model predicts | bit-exact | `px-top-test` |
| Reference load: 0.4 hits per group per crossing in clusters of 1 to 4, one trigger per 40 crossings, `L` = 500, `W` = 4, 100,000 crossings | 2,471 to 2,499 events and about 320,000 records per seed, every event exact, no record dropped and no trigger skipped | no drop, no skip | `px-top-test` (`reference`) |
| Sustained rate | 4 records per crossing in every group, 96,000 records per seed, none dropped and no drain held | 4 per crossing | `px-top-test` (`sustained`) |
| Header latency with an idle queue | by crossing `k + 3` for every such trigger | `k + 3` | `px-top-test` |
| IDLE words while events wait | none beyond the rule of the specification in any run | none | `px-top-test` |
| Unit testbenches | timing, slow control, lanes, count array, BX table, trigger unit, readout and a smoke run of the top pass | pass | `px-unit` |
| Protocol models | buffer model at five sizes (0.24 to 1.9 million states) and cycle model at two sizes (up to 3.4 million states) pass, and four counterexample runs stop on their expected errors | pass | `model` |
| Formal proofs | lane pointers, a record written once at its reserved address, every closing count equal to the records accepted for its crossing, queue order, trigger count, free pointer, output strobe (unbounded); lane data (bounded at 40 cycles); a skip entry at the queue head with an entry behind it, reached in step 44 (cover) | pass | `px-formal` |
| Fault injection | 20,000 flips over the reference load and a trigger-heavy load with skip runs and RESYNC, no miss: no flip moved `out_strobe`, `ts` or `hit_ready` or set an `ERROR` bit, no triplicated or ECC flip changed or moved an event or moved `busy`, and no datapath flip spoiled more than one event or delayed another, on the final RTL (commit 8698594); 2,000 in CI, no miss | no miss | `px-fi-full`, `px-fi-ci` |
| RTL line and branch coverage | 97.8% of lines and 97.9% of branches, all 53 cover points hit | 90%, every cover point | `px-coverage` |
| Planted test bugs | 30 rows: 24 killed by their unit tests, 5 proved equivalent, and M11 proved only with its input copies alike, which we count as one waiver | 30, at most two waived | `px-mutants` |
| Worst setup slack, ASAP7 slow corner, synthesized netlist | +1,312 ps at 3,125 ps (the readout's first read from the trigger queue's head) | positive | `px-synth` |
| Worst hold slack of paths launched by a flop or macro, same netlist | +54.8 ps | positive | `px-synth` |
| Hold slack of paths from input pins, same netlist | -18.9 ps at the six first flops of the I2C synchronizers, which take the pins straight, with ideal clocks and no wires, and repaired in the layout of `sl_px_slow_ctrl` | judged by layout | `px-synth`, `px-pnr-sl_px_slow_ctrl` |
| Area after synthesis | 26,530 µm² with the 19 memory macros, 125,377 cells | | `px-synth` |
| Netlist from X in Icarus | `out_strobe`, `busy`, `ts`, `hit_ready`, `sda_oe` and `out_data` known and as expected in all 553 cycles from the second cycle of reset to the end of 64 crossings, with four `NO_DATA` events sent | every control output known from the end of reset on | `px-gl-xstart` |
| Harness test on the netlist | `smoke` passes on seed 1 (27 events and 155 hit words as the model predicts, `busy` as predicted in 450,440 cycles, 113 s), and passed on seeds 1, 2 and 3 (27, 30 and 37 events) on the netlist of commit 7809b44 | pass | `px-gl-top` |
| Unit port budget | worst unit-to-unit path 2,216 ps of 3,125 ps, from the trigger queue's head through the readout to the hit memory's read request | within the period | `px-pnr-budget` |
| Layout of `sl_px_timing` | 7,315 of 7,315 nets routed, 0 DRC, setup +1,673.3 ps (WC) and +1,826.5 ps (BC), hold +39.7 ps (WC) and +17.7 ps (BC), 975.5 µm², 7,298 cells, 5 min | routed, clean, no negative slack | `pnr` |
| Layout of `sl_px_hit_in` (4 lanes) | 36,421 of 36,421 nets routed, 0 DRC, setup +1,230.6 ps (WC) and +1,825.1 ps (BC), hold +41.1 ps (WC) and +19.3 ps (BC), 4,729.3 µm², 36,278 cells, 21 min, 12.7 GB | routed, clean, no negative slack | `pnr` |
| Layout of `sl_px_hit_mem` (16 macros) | 3,762 of 3,762 nets routed, 0 DRC, setup +1,044.8 ps (WC) and +1,274.2 ps (BC), hold +48.2 ps (WC) and +23.3 ps (BC), 5,873.9 µm², 2,936 cells, 4 min | routed, clean, no negative slack | `pnr` |
| Layout of `sl_px_bx_table` (2 macros) | 4,783 of 4,783 nets routed, 0 DRC, setup +1,539.3 ps (WC) and +1,951.6 ps (BC), hold +37.4 ps (WC) and +23.8 ps (BC), 3,365.8 µm², 4,364 cells, 4 min | routed, clean, no negative slack | `pnr` |
| Layout of `sl_px_trigger` (1 macro) | 21,888 of 21,888 nets routed, 0 DRC, setup +560.8 ps (WC) and +1,266.2 ps (BC), hold +28.6 ps (WC) and +31.8 ps (BC), 4,299.5 µm², 21,412 cells, 14 min, 9.2 GB | routed, clean, no negative slack | `pnr` |
| Layout of `sl_px_readout` | 12,256 of 12,256 nets routed, 0 DRC, setup +827.5 ps (WC) and +1,552.4 ps (BC), hold +35.2 ps (WC) and +32.0 ps (BC), 1,486.7 µm², 12,029 cells, 9 min | routed, clean, no negative slack | `pnr` |
| Layout of `sl_px_slow_ctrl` | 19,142 of 19,142 nets routed, 0 DRC, setup +1,773.9 ps (WC) and +1,998.8 ps (BC), hold +25.5 ps (WC) and +26.3 ps (BC), 3,001.8 µm², 19,010 cells, 13 min, 8.9 GB | routed, clean, no negative slack | `pnr` |

The synthesis figures come from the `make synth` netlist of the current
RTL (commit 5d60efd), which gives the same timing, area and cell count as
the netlist of commit c39196b on which the gate-level figures were measured.
The RTL of both commits is the same. The layout figures come from the plain
`make pnr` run above. Timing after synthesis uses ideal clocks and no wires.

Place and route runs unit by unit (`make px-pnr`, outside CI, one unit at a
time) with the autoencoder's layout settings and scripts, from one
`syn/px/unit_config.mk` and one `syn/px/unit.sdc`. The units hold the 16
`fakeram7_256x32` macros of the hit memory, the two `fakeram_256x128` of the
BX table and the `fakeram7_64x256` of the trigger queue, which go in with
their LEF and Liberty files and the platform's macro power grid. The SDC
gives every port separate minimum and maximum delays from a port budget
measured on the full-size synthesized units (`make px-pnr-budget`), as for
the autoencoder. The hit input unit, the trigger unit and the readout have logic from
inputs to outputs (among them the memory write and read requests), so the
budget carries arrivals through them and a path across three units is budgeted whole.
A smaller configuration of the whole block was not an option, because the
package sizes the interface types for eight groups and the units other than
the hit input unit alone sum to 60,177 cells. The hit input unit is past
40,000 cells and is laid out with 4 of its 8 lanes. The full-size cell
counts from the flow's synthesis (`px-pnr-sizes`) are:

| Unit | Cells | Area (µm²) | Laid out at |
| --- | --- | --- | --- |
| `sl_px_timing` | 6,277 | 883 | full size |
| `sl_px_hit_in` | 69,433 | 9,025 | 4 lanes (34,734 cells) |
| `sl_px_hit_mem` | 1,608 | 5,656 with 16 macros | full size |
| `sl_px_bx_table` | 3,808 | 3,252 with 2 macros | full size |
| `sl_px_trigger` | 19,502 | 4,074 with 1 macro | full size |
| `sl_px_readout` | 11,213 | 1,405 | full size |
| `sl_px_slow_ctrl` | 17,769 | 2,804 | full size |

These counts and the port budget come from the RTL at commit 7809b44,
before each I2C synchronizer chain took its own reset copy.

## Known issues

Each line is a check that is unmet, a weakness found by a test, a probe or
by reasoning, or a part not yet built.

### Shoreline-AE

- In the `random_showers` case only 96.51% of latent codes fall within
  2 LSB of the floating-point encoder fed with channel values, against 99%
  (`encoder-check`, listed in `dv/known_failures.tsv` so that it is reported
  without failing CI). Every case runs at `NORM_SCALE` 8 (at 7 this case
  reaches 91.93%). `encoder-budget` applies the block's steps one
  at a time: rounding the 8-bit features leaves 99.11%, rounding the 8-bit
  activations 96.51%, and the latent rounding and the clamps change
  nothing. With one more bit on features and activations every code is
  within 2 LSB, so the miss comes from the widths that the requirements fix.
  Scales of 9 and 10 reach 98.23% and 100% only by clamping a feature on
  11.7% and 37.5% of the crossings. The other four cases reach 99.10%
  (`narrow_core`) to 100%.
- Hold from input pins is judged only in the layouts, not by `make synth`.
  With ideal clocks and the zero minimum input delay, the 402 flops that
  take a pin straight miss their hold time by up to 18.9 ps in the
  synthesized netlists of both blocks (the I2C synchronizers' first flops
  and, in the autoencoder, the link sample flops). `sl_link_align` is laid
  out with 4 of its 12 lanes, so the hold repair of the other 8 lanes'
  sample flops is taken to go as for the first four.
- The unit layouts count port delays from the clock at one of the unit's
  own flops. A chip pin is therefore taken to be launched by a flop at the
  same clock insertion delay, which holds for neighbours on this clock tree
  but is not checked at the block's boundary.
- The reset generator (`sl_rst_gen`) and the few gates of `sl_top` between
  units (the event OR) sit in no unit layout. Their paths are carried by
  the port budget only.
- The fakeram macros come with one Liberty corner, so the BC corner times
  the weight SRAM with its slow model.
- The layout flow reruns a unit when its RTL or SDC changes, but not when
  only `syn/pnr/config.mk`, a reduced configuration, a die size or a macro
  placement file changes. After such a change the unit's folder in
  `build/pnr` must be removed by hand, or `make pnr` judges the old layout.
- The port delays of `syn/constraint.sdc` are set by name patterns, and no
  check fails if a renamed port no longer matches one. Today every port has
  both delays. `hold_ws_all` of the synthesis check compares only the single
  worst hold path with the worst flop- and pin-launched ones.
- The two commit proofs rest on about 120 invariants in their harnesses
  (21 of them shared through the common environment) that read RTL internals
  by path, and the commit-bound proof assumes no ring repair. The proof
  harnesses release the three reset copies together, upset no flop and merge
  the triplicated copies, so staggered releases and upsets are covered by
  simulation and fault injection only.
- `gl-top` and `gl-upset` stay out of CI, because they need a netlist from
  `make synth` and about 8 minutes to verilate and compile it. `gl-xstart`
  reads three internal nets by their RTL names.
- The unit testbenches and the fault-injection share test the rule that a
  staggered reset release counts no mismatch in the timing unit and slow
  control only. The mid-run reset share asserts `rst_n` once in every slot
  cycle, but on one seed in CI, so with one order and one set of reset
  lengths.
- Every unit takes its payload types from the class `sl_types`, sized from
  its `CFG`. Verilator 5.052 stops with an internal error on a parameter that
  holds one of these types, so the register file keeps the frame
  configuration fields in a struct of its own and copies them to its port by
  name. Verilator 5.052 also needs a `sed` on the generated save and restore
  code to build the `--savable` fault-injection model with the class
  (`dv/fi/fi.mk`).
- A window access during a load cannot be reached through I2C at legal
  speeds, so its specified behaviour (the access waits) is tested in
  `unit-store` only. A COMMIT before `INIT_DONE` can be reached only with
  `bx_marker` starting late, which `late_marker` does at the top level.
- The model cannot know the scrubber's phase, which moves with every check
  and window access, so it checks each scrub read only to within one sweep.
  A counter read also accepts any capture crossing of its I2C transfer, so a
  double error left in the SRAM during a read is checked to within about 35
  counts of counter 8.
- The proof, mutant and fault-injection time-outs are wall-clock, so a
  heavily loaded machine can fail CI on a time-out.
- The lanes of `make ci` oversubscribe the eight cores, so the longest
  parts, the PX lane and the PX planted test bugs, wait for CPU much of the
  time. The last full `.ci/run` took 15.4 minutes, but an earlier one on
  this machine took 33.2 minutes, so the run time depends on the load.
- The alignment unit compares every lane's buffer entry with one expected
  stamp register (`u_align.rd_stamp_q`). A flip of it in the check cycle
  rejects all 12 lanes of one frame, which reads as zero with `LANE_ERR`
  and adds one stamp mismatch. That is within the datapath rule of one
  frame, but taking the stamp straight from the voted read sequence would
  avoid it. Not changed.
- The repair request's group (`u_store.repair_group_q`) and the window
  response (`u_store.rsp_q`) are single copies. A flip of the group during a
  pending repair, which needs an earlier ring upset, sends a correct word to
  another group, so the failing group stays flagged for one more slot. A
  flip of the response can give software one wrong window read. Neither is
  aimed at by the fault injection.

### Shoreline-PX

- The layout caveats of the autoencoder apply to these units as well: port
  delays count from the clock at a unit flop, the fakeram macros have one
  Liberty corner, the reset generator and the gates of `sl_px_top` between
  units sit in no layout, and a changed config, die size or macro
  placement file does not rerun a unit. `sl_px_hit_in` is laid out with 4
  of its 8 lanes, so the hold repair of the other lanes' input flops is
  taken to go as for the first four.
- The hit memory passes hold repair at CTS with a small margin. Its about
  500 port-to-macro paths start at a 43 ps minimum input delay and end at
  the macro's 50 ps hold time, so repair adds about 840 hold buffers, which
  stays under the resizer's cap of 20% of the instance count only because
  the rows cut by the macros carry 3,578 end cells. The hit input unit
  already holds these outputs for 50 ps (its minimum output delay), so the
  budget counts that hold twice. A change of the logic or floorplan can
  reach the cap (RSZ-0060).
- The port timing gives one slack per port, so the budget pairs every input
  of a unit that has logic to an output with every such output. Some paths
  through the hit input unit, the trigger unit and the readout are
  therefore budgeted longer than they are.
- The hit input unit is laid out with 4 lanes, so its shared inputs drive
  half the load of the full unit and the other four lanes are taken to lay
  out as the first four do.
- Only `smoke` has run on a netlist, on seed 1 for the netlist of the
  current RTL, and neither gate-level target is part of CI.
- Synthesis merged the three I2C synchronizer chains of `sl_i2c_port`,
  which then shared their input and reset, so the `px-synth` netlist of
  commit 7809b44 held only the flops of `g_chain[2]`, and one flip there
  reached all three spike filters. Each chain's synchronizer now takes its
  own reset copy, and the `px-synth` netlist of commit a635ca7 holds the
  four synchronizer flops of every chain, as does the `px-synth` netlist of
  the current RTL.
- `px-mutants` is one of the two longest parts of CI (14.7 minutes with four
  rows at a time in the last `.ci/run`), so it sets the CI time.
- The proof of M11 (`flight_last` of the readout sequencer) holds only with
  the three copies of the sequencer's inputs alike, that is without an
  upset, so we count M11 as a waiver. With two copies upset in different
  ways in one cycle the mutant can change the voted pop, which the upset
  rules of the specification do not cover, and the case of one upset copy
  is argued, not proved.
- The hit memory's read-valid and bank-select flops are single copies, so a
  flip spoils one read. In a `px-fi-full` run before `hit_ready` was
  triplicated, one flip of the read group register (`read_group_q`) dropped
  a hit word of one event, and the 17 events behind it left up to a
  crossing early, which the upset rule allows because none was delayed.
- The closing pointer against the reservation pointer is not proved. Each
  closing is proved to move it past exactly the records accepted for its
  crossing, but the relation between the two pointers needs the sum over
  the 32 count slots as an invariant, and no try with it closed. It is
  checked in simulation only, in `px-formal-sim` against the harness count
  of open records and by a lane assertion in `px-unit-lane`,
  `px-unit-smoke` and `px-top-test`.
- The Murphi models leave out BX labels, the size limit, SEC-DED, the mask,
  busy, the output FIFO, reset, upsets and configuration changes, and the
  cycle model covers one group without RESYNC.
- Which records a nearly full memory accepts is left open by the
  specification, so in `free_order` about 2,000 of 4,700 records of group 0
  are checked only against bounds.
- Verilator does not count a line that leaves a function by an early
  `return`, so 15 lines of `sl_px_regfile` read as missed in `px-coverage`.
