# Shoreline-AE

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

## Features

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

## Using it

The test command, which CI runs, is:

```
make ci
```

It runs lint (Verilator `-Wall`, slang and the Verible format check),
elaboration checks in Yosys, the register-header and generated-table checks,
the unit and top-level tests, the encoder check against onnxruntime, the
formal proofs, the planted-bug (mutant) runs, coverage and the CI share of
the fault injection. The parts run side by side in five lanes, and each
part's log lands in `build/parts`. Every random top-level test runs on three
fixed seeds. `make synth` synthesizes the full design for ASAP7 and reports
slow-corner timing, `make fi-full` runs all 20,000 flips, `make pnr` lays out
the units, `make unit-reduced` runs the MAC and aligner testbenches at the
reduced layout sizes, and `make gl-xstart`, `gl-top` and `gl-upset` simulate
the synthesized netlist. None of these is part of CI.

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
OpenROAD-flow-scripts for synthesis and layout, Icarus Verilog for the
gate-level start from X, and Python 3 with NumPy, onnx and
onnxruntime (installed by `.ci/run`).

## Release 1.0

Release 1.0 has every feature listed above, and no known data corruption or
hang. For it we ran, on this machine:

- a full `.ci/run` on a clean clone with an empty HOME, twice (passed in
  50.3 minutes with layouts running at the lowest priority, and in 25.7
  minutes on an otherwise idle machine), which covers every item of
  `make ci` on the released RTL,
- `fi-full` on the released RTL (20,000 flips, no miss),
- `make pnr` unit by unit, with the outcome per unit in the table below,
- `gl-xstart`, `gl-top` and `gl-upset` on a netlist synthesized before the
  last RTL changes of the release (the reset release mask, the
  configuration-sized ports and the repair-bank fix).

Not run for it: the weight-set proof to a result (it was then undecided),
`gl-top` and `gl-upset` on a netlist of the released RTL, and `make synth`
of the released RTL. The known issues below give the open points.

## Measured results

All figures come from runs on this machine. The make target that measured
each one is named with it.

| Result | Measured | Target | Make target |
| --- | --- | --- | --- |
| Frame timing | every frame of every top-level test, 85 runs over three seeds, in cycle 0 of crossing `t + L`, `out_strobe` once per 11 cycles, zero cycles of deviation | zero deviation | `top-test` |
| Fixed depth `P` | 5 crossings (`uc1_l8_a3` runs at `L = 8`, `A = 3`) | 5 or fewer | `top-test` |
| Multiplier utilization | 2,400 products in 2,464 lane-cycles (97.4%) | 97.4% | `unit-mac` |
| Feature before rounding against `x_c * 2^k / S`, every code, scale and mantissa | within 0.0694 LSB; features within 0.5643 LSB | 0.08 LSB, 0.58 LSB | `unit-norm` |
| Latent codes against the reference model | bit-exact in every compared frame of 5 encoder cases on three seeds | bit-exact | `top-test` |
| Convolution, dense and latent values against onnxruntime | 0 mismatches in 1,110 frames | all match | `encoder-check` |
| Latent codes within 2 LSB of the floating-point network on the block's 8-bit features | 99.43% to 100% per case | 99% | `encoder-check` |
| Latent codes within 2 LSB of a floating-point encoder fed with channel values | 99.10% to 100% in four cases, 96.51% in `random_showers` | 99% | `encoder-check` (missed in one case, see known issues), steps in `encoder-budget` |
| Worst setup slack, ASAP7 slow corner, synthesized netlist | +665 ps at 2,270 ps | positive | `synth` |
| Worst hold slack, same netlist | -19 ps, only at flops fed straight from input pins | positive | `synth` |
| Standard-cell area after synthesis | 46,049 µm², 293,931 cells | | `synth` |
| Triplicated flops left in the netlist | 2,969 in each of the three copies, majority reset on one majority cell | three equal sets | `synth` |
| Netlist from X in Icarus | `out_strobe`, `sda_oe` and the status bits known in all 660 cycles of the first 60 crossings, 168 of them after the SRAM initialization | every control output known | `gl-xstart` |
| Harness test on the netlist | `smoke` passes, weights committed and every frame equal to the model's, in 377 s | pass | `gl-top` |
| Single flips into the netlist's triplicated copies | 300 flips into all 45 triplicated registers (260 flops), no frame slipped or wrong | no miss, at least 300 flips | `gl-upset` |
| Layout of `sl_timing` (full size) | 6,666 of 6,666 nets routed, 0 DRC, setup +797.9 ps (WC) and +982.6 ps (BC), hold +27.9 ps (WC) and +19.4 ps (BC), 858.2 µm², 6,651 cells | routed, clean, no negative slack | `pnr-sl_timing` |
| Layout of `sl_weight_store` (full size, with its fakeram macros) | 5,724 of 5,724 nets routed, 0 DRC, setup +470.6 ps (WC) and +1,355.4 ps (BC), hold +23.4 ps (WC) and +10.9 ps (BC), 2,384.1 µm², 5,532 cells | routed, clean, no negative slack | `pnr-sl_weight_store` |
| Layouts of `sl_link_align`, `sl_unpack_norm`, `sl_mac_array`, `sl_frame_builder` and `sl_slow_ctrl` | not finished: each passed CTS and global routing with WC setup slack from +546 to +1,045 ps, then stopped in detailed routing | routed, clean, no negative slack | `pnr-<unit>` (missed, see known issues) |
| Formal proofs | triplicated register and output strobe; weight store: one port grant per cycle, a ring repair granted in its own MAC cycle of the next slot from the bank of that slot, a scrub write-back never on an address written after its read (all unbounded, `abc pdr`); a taken commit ends within `N + 142` crossings (4-step induction) | pass | `formal` |
| Weight sets never mixed in a frame | proved unbounded at full size with ring repairs in any cycle (4-step induction), and the same property holds as `a_set_words` in every top-level run | proved | `formal-commit_sets` |
| Fault injection, 20,000 single-flop flips over two stimuli | no miss on the released RTL: no latency slip, no frame changed by triplicated or ECC state, no ring or datapath flip spoiling more than one frame, every spoiled ring frame flagged | no miss | `fi-full` |
| Fault injection, CI share | 4,000 flips over two stimuli, 1,000 flips around the power-up release and 1,000 around eleven resets in mid-run, one in every slot cycle, no miss | no miss | `fi-ci` |
| RTL line and branch coverage | 99.5% of lines, 96.7% of branches, all 20 cover points hit | 90%, every cover point | `coverage` |
| Planted test bugs | 23 of 30 killed by their tests, 6 proved equivalent, 1 waived with its reason | 30, at most two waived | `mutants` |
| CI run time | 25.7 minutes on a clean clone with an empty HOME, on an otherwise idle machine (50.3 minutes with layouts running beside it) | under 30 minutes | `.ci/run` |

The synthesis figures come from the RTL before the release mask, the
configuration-sized ports and the repair-bank fix, and `make synth` has not
run on the released RTL. Timing after synthesis uses ideal clocks and no
wires, and the reset nets are not yet buffered, so only the data-pin paths
are reported. The worst paths run from the weight SRAM's read data through
the SEC-DED decoder and re-encoder into the scrubber's write-back word and
the loader's copy word (1,586 ps). The five hold violations are the I2C
synchronizer and link sample flops, which take input pins directly with a
zero minimum input delay and ideal clocks.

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
| `sl_timing` | 5,878 | 788 | full size |
| `sl_link_align` | 72,233 | 10,151 | 4 links |
| `sl_unpack_norm` | 20,845 | 2,758 | full size |
| `sl_mac_array` | 136,492 | 21,948 | 1 tile, 4 filters, 8 latents, 36 lanes |
| `sl_weight_store` | 4,852 | 2,276 | full size |
| `sl_frame_builder` | 37,399 | 5,278 | full size |
| `sl_slow_ctrl` | 22,469 | 3,414 | full size |

These counts and the port budget come from the RTL before the release mask
and the repair-bank fix, which add a few triplicated flops to `sl_timing`,
`sl_slow_ctrl` and `sl_weight_store` and change no port.

## Known issues

Each line is a check that is unmet, a weakness found by a test, a probe or
by reasoning, or a part not yet built.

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
- Place and route is signed off for `sl_timing` (released RTL) and
  `sl_weight_store` (RTL before the repair-bank fix, which adds one
  triplicated flop and a bank select on the repair address). The other five
  units are not signed off after two attempts each. No failing timing path
  was found. Every second attempt passed CTS and global routing with
  positive WC setup slack, and the misses are run time and memory in
  detailed routing (7 to 9 GB and over 45 minutes per unit at two threads):
  - `sl_frame_builder`: the first attempt failed in CTS, when hold repair
    reached its buffer limit at -191 ps, because the port delays then
    counted from the ideal clock edge. The second passed global routing at
    +546.2 ps and was killed for memory in detailed routing.
  - `sl_unpack_norm`: the first attempt was stopped in detailed routing when
    the SDC changed. The second passed global routing at +1,032.4 ps and was
    killed for memory at 70% of the first detailed-routing pass.
  - `sl_mac_array` (reduced): the first attempt was stopped in detailed
    routing after more than an hour. The second passed global routing at
    +725.3 ps and was killed for memory at 70% of the first pass.
  - `sl_link_align` (reduced): the first attempt was stopped in global
    routing when the SDC changed. The second passed global routing at
    +941.0 ps and was stopped at 90% of the first pass (3,131 open
    violations) to free memory for CI.
  - `sl_slow_ctrl`: the first attempt was stopped in detailed routing after
    more than an hour. The second passed global routing at +1,045.2 ps and
    was stopped at 50% of the first pass (1,674 open violations).
  The five input-pin hold violations of synthesis sit in `sl_link_align` and
  `sl_slow_ctrl`, so they are not yet shown closed by layout.
- The two commit proofs rest on about 120 invariants in their harnesses
  (21 of them shared through the common environment) that read RTL internals
  by path, and the commit-bound proof assumes no ring repair. The proof
  harnesses release the three reset copies together, upset no flop and merge
  the triplicated copies, so staggered releases and upsets are covered by
  simulation and fault injection only.
- The gate-level runs used a netlist synthesized before the last RTL changes
  of the release, and `gl-upset` ran with its own copy of the commit search.
  It now uses the shared one of the top-level tests and the fault-injection
  plans, with the same start, step and span, and has not run since. The
  Verilator model of the netlist takes about an hour to verilate (one
  inlining step grows with the square of the number of flops of one type),
  so `gl-top` and `gl-upset` stay out of CI. `gl-xstart` reads three
  internal nets by their RTL names.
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
- A COMMIT before the SRAM initialization ends and a window access during a
  load cannot be reached through I2C at legal speeds, so their specified
  behaviour (the commit is held, the access waits) is tested in
  `unit-timing` and `unit-store` only.
- The model cannot know the scrubber's phase, which moves with every check
  and window access, so it checks each scrub read only to within one sweep.
  A counter read also accepts any capture crossing of its I2C transfer, so a
  double error left in the SRAM during a read is checked to within about 35
  counts of counter 8.
- The proof, mutant and fault-injection time-outs are wall-clock, so a
  heavily loaded machine can fail CI on a time-out.
- CI meets its half-hour aim only on an otherwise idle machine. The lanes
  ask for about 22 threads on 8 cores, and with layouts running at the
  lowest priority beside it a full `.ci/run` took 50.3 minutes.
