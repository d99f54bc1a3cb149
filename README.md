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
the fault injection. Every random top-level test runs on three fixed seeds.
`make synth` synthesizes the full design for ASAP7 and reports slow-corner
timing, `make fi-full` runs all 20,000 flips, `make pnr` lays out the units
and `make gl-xstart`, `gl-top` and `gl-upset` simulate the synthesized
netlist; none of these is part of CI.

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
OpenROAD-flow-scripts for synthesis and layout, Icarus Verilog for the
gate-level start from X, and Python 3 with NumPy, onnx and
onnxruntime (installed by `.ci/run`).

## Measured results

All figures come from runs on this machine. The make target that measured
each one is named with it.

| Result | Measured | Target | Make target |
| --- | --- | --- | --- |
| Frame timing | every frame of every top-level test, 70 runs over three seeds, in cycle 0 of crossing `t + L`, `out_strobe` once per 11 cycles, zero cycles of deviation | zero deviation | `top-test` |
| Fixed depth `P` | 5 crossings (`uc1_l8_a3` runs at `L = 8`, `A = 3`) | 5 or fewer | `top-test` |
| Multiplier utilization | 2,400 products in 2,464 lane-cycles (97.4%) | 97.4% | `unit-mac` |
| Feature before rounding against `x_c * 2^k / S`, every code, scale and mantissa | within 0.0694 LSB; features within 0.5643 LSB | 0.08 LSB, 0.58 LSB | `unit-norm` |
| Latent codes against the reference model | bit-exact in every compared frame of 5 encoder cases on three seeds | bit-exact | `top-test` |
| Convolution, dense and latent values against onnxruntime | 0 mismatches in 1,110 frames | all match | `encoder-check` |
| Latent codes within 2 LSB of the floating-point network on the block's 8-bit features | 99.84% to 100% per case | 99% | `encoder-check` |
| Latent codes within 2 LSB of a floating-point encoder fed with channel values | 99.79% to 100% in four cases, 91.93% in `random_showers` | 99% | `encoder-check` (missed in one case, see known issues) |
| Worst setup slack, ASAP7 slow corner, synthesized netlist | +665 ps at 2,270 ps | positive | `synth` |
| Worst hold slack, same netlist | -19 ps, only at flops fed straight from input pins | positive | `synth` |
| Standard-cell area after synthesis | 46,049 µm², 293,931 cells | | `synth` |
| Triplicated flops left in the netlist | 2,969 in each of the three copies, majority reset on one majority cell | three equal sets | `synth` |
| Netlist from X in Icarus | `out_strobe`, `sda_oe` and the status bits known in all 440 cycles of the first 40 crossings, a strobe in cycle 0 of every crossing | every control output known | `gl-xstart` |
| Layout of `sl_timing` (full size, 6,182 cells) | 6,190 of 6,190 nets routed, 0 DRC, setup +672.8 ps (WC) and +887.6 ps (BC), hold +10.0 ps (WC) and +15.7 ps (BC), 820.7 µm² | routed, clean, no negative slack | `pnr-sl_timing` |
| Layout of `sl_weight_store` (full size, 5,671 cells, with its fakeram macros) | 5,860 of 5,860 nets routed, 0 DRC, setup +298.1 ps (WC) and +1,293.5 ps (BC), hold +40.3 ps (WC) and +10.3 ps (BC), 2,394.4 µm² | routed, clean, no negative slack | `pnr-sl_weight_store` |
| Formal proofs | triplicated register, and output strobe with one copy of any phase or strobe register flipped in any cycle, proved unbounded | pass | `formal` |
| Fault injection, 20,000 single-flop flips over two stimuli | no miss: no latency slip, no frame changed by triplicated or ECC state, no ring or datapath flip spoiling more than one frame, every spoiled ring frame flagged | no miss | `fi-full` |
| Fault injection, CI share | 4,000 flips over two stimuli and 1,000 flips aimed at the six reset-synchronizer flops around the release, no miss | no miss | `fi-ci` |
| RTL line and branch coverage | 99.6% of lines, 96.7% of branches, all 20 cover points hit | 90% | `coverage` |
| Planted test bugs | 23 of 30 killed by their tests, 6 proved equivalent, 1 waived with its reason | 30, at most two waived | `mutants` |

Timing after synthesis uses ideal clocks and no wires, and the reset nets are
not yet buffered, so only the data-pin paths are reported. The worst paths
run from the weight SRAM's read data through the SEC-DED decoder and
re-encoder into the scrubber's write-back word and the loader's copy word
(1,586 ps). The five hold violations are the I2C synchronizer and link
sample flops, which take input pins directly with a zero minimum input
delay and ideal clocks.

Place and route runs unit by unit (`make pnr`, outside CI) from one
`syn/pnr/config.mk` and one `syn/pnr/unit.sdc`. The SDC gives every port
separate minimum and maximum delays, taken from the neighbour that drives
or receives it (`make pnr-budget` measures them on the full-size
synthesized units), so that every path between two units is budgeted to
one cycle in total. Units past 40,000 cells are laid out at a reduced size
of the same RTL: `sl_link_align` with 4 links, and `sl_mac_array` with one
tile, 4 filters, 8 latent codes and 36 lanes. Their full-size cell counts
from the flow's synthesis (`pnr-sizes`) are:

| Unit | Cells | Area (µm²) | Laid out at |
| --- | --- | --- | --- |
| `sl_timing` | 5,835 | 786 | full size |
| `sl_link_align` | 72,233 | 10,151 | 4 links |
| `sl_unpack_norm` | 26,810 | 3,608 | full size |
| `sl_mac_array` | 136,923 | 21,978 | 1 tile, 4 filters, 8 latents, 36 lanes (22,784 cells) |
| `sl_weight_store` | 5,010 | 2,289 | full size |
| `sl_frame_builder` | 37,510 | 5,276 | full size |
| `sl_slow_ctrl` | 22,469 | 3,414 | full size |

These counts, the port budget and both layouts above were made on the RTL
before the normalizer rewrite and the majority reset.

## Known issues

Each line is a check that is unmet, a weakness found by a test, a probe or
by reasoning, or a part not yet built.

- In the `random_showers` case only 91.93% of latent codes fall within
  2 LSB of the floating-point encoder fed with channel values, against 99%
  (`encoder-check`, listed in `dv/known_failures.tsv` so that it is reported
  without failing CI). Its full-range random weights on showers spread over
  three tiles turn the rounding of small 8-bit features (13 to 50) into
  several activation LSB. With a scale of 8 or 9 instead of 7 the figure was
  96.5% and 98.2% in trial runs that are not committed. The other four cases
  reach 99.79% to 100%, and against the float network fed with the block's
  own features every case is at 99.84% or more.
- Place and route is signed off for `sl_timing` and `sl_weight_store` only.
  The first layout of `sl_weight_store` missed hold at the BC corner by
  6.2 ps on a wire into the fakeram's write-data pin (50 ps hold in its
  library), and the second, with a 20 ps hold margin in the repair step,
  passed. `sl_slow_ctrl` and `sl_mac_array` were stopped in detailed
  routing after more than an hour, and `sl_link_align`, `sl_unpack_norm`
  and `sl_frame_builder` have not been laid out, so the five input-pin hold
  violations of synthesis are not yet shown closed.
  `make pnr` has not run end to end.
- The layouts, the port budget in `syn/pnr/unit.sdc` and the unit cell
  counts come from the RTL before the normalizer rewrite and the majority
  reset. The new `rst_vote_ni` ports have no budget yet, so `make
  pnr-budget` must run again before `make pnr`.
- The unit port types (`sl_aligned_t`, `sl_feat_t`, `sl_acc_t`,
  `sl_fcfg_t`) are sized from the package's default configuration, not the
  unit's `CFG` parameter. At the reduced layout sizes the ports are then
  silently truncated or zero-filled (`sl_mac_array` bias and shift, `acc`,
  and `sl_link_align`'s aligned word), so those reduced configurations are
  not functionally correct and have not been simulated.
- The Verilator model of the synthesized netlist did not finish building
  (56 minutes of verilation, then over half an hour per C++ file), so
  `gl-top` has not passed a harness test and `gl-upset` has injected no
  upset into the netlist. Only `gl-xstart` has run on the netlist.
- The synthesized netlist has five hold violations of up to 19 ps at flops
  fed straight from input pins, with ideal clocks and a zero minimum input
  delay (`synth`).
- `gl-xstart` covers 40 crossings with idle inputs and ends before the
  512-cycle SRAM initialization is over.
- When the reset synchronizers release one cycle apart, the timing unit
  counts one register mismatch (counter 0), because its slot-phase counter
  runs before the first slot. `unit-timing` expects that count.
- In slow control the first flop of the arming chain stays on synchronizer
  0, so a pulse on that synchronizer can stop slow-control mismatches from
  being counted for one cycle.
- The reset share of the fault injection flips the synchronizers around the
  power-up release only. It never asserts `rst_n` while frames flow.
- A COMMIT before the SRAM initialization ends and a window access during a
  load cannot be reached through I2C at legal speeds, so their specified
  behaviour (the commit is held, the access waits) is tested in
  `unit-timing` and `unit-store` only.
- The specification leaves open the scrub period, whether a double error is
  counted again on every sweep, which loader slot meets a given word and
  when a repair is read. The top-level model accepts each outcome the
  specification allows (a single error must be written back within 160
  crossings, counter 8 has a lower bound only), so those orders are not
  checked exactly.
- CI misses its half-hour aim: a full `.ci/run` on a clean clone took
  32.4 minutes here, of which the three-seed `top-test` took about 4.
