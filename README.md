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
- Normalization by a reciprocal table to 8-bit features, a grouped 3x3
  convolution (3 tiles x 8 filters) and a 96-to-16 dense layer on 224
  multipliers at 97.4% utilization.
- Parity-checked weight rings that are repaired from a (72,64) SEC-DED
  weight SRAM in the next slot, a scrubber, and a reload-window commit that
  never mixes two weight sets in a frame.
- L1 anomaly flag, compressed energy sum and CRC-8 in every frame, and a
  SEC-DED delay line addressed by a crossing sequence counter.
- Triplicated control state with voter feedback, three reset synchronizers
  and upset counters readable over I2C.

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
the fault injection. `make synth` synthesizes the full design for ASAP7 and
reports slow-corner timing, and `make fi-full` runs all 20,000 flips; neither
is part of CI.

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys,
OpenROAD-flow-scripts for synthesis, and Python 3 with NumPy, onnx and
onnxruntime (installed by `.ci/run`).

## Measured results

All figures come from runs on this machine. The make target that measured
each one is named with it.

| Result | Measured | Target | Make target |
| --- | --- | --- | --- |
| Frame timing | every frame of every top-level test in cycle 0 of crossing `t + L`, `out_strobe` once per 11 cycles, zero cycles of deviation | zero deviation | `top-test` |
| Fixed depth `P` | 5 crossings (`uc1_l8_a3` runs at `L = 8`, `A = 3`) | 5 or fewer | `top-test` |
| Multiplier utilization | 2,400 products in 2,464 lane-cycles (97.4%) | 97.4% | `unit-mac` |
| Latent codes against the reference model | bit-exact in every compared frame of 5 encoder cases | bit-exact | `top-test` |
| Convolution and dense accumulators against onnxruntime | 0 mismatches in 1,110 frames | all match | `encoder-check` |
| Latent codes within 2 LSB of the floating-point network on the 8-bit features | 99.81% to 100% per case | 99% | `encoder-check` |
| Latent codes within 2 LSB of a floating-point encoder fed with channel values | 82.8% to 100% per case | 99% | `encoder-check` (missed, see known issues) |
| Worst setup slack, ASAP7 slow corner, synthesized netlist | +753 ps at 2,270 ps | positive | `synth` |
| Worst hold slack, same netlist | -19 ps, only at flops fed straight from input pins | positive | `synth` |
| Standard-cell area after synthesis | 46,953 µm², 300,000 cells | | `synth` |
| Triplicated flops left in the netlist | 2,966 in each of the three copies | three equal sets | `synth` |
| Formal proofs | triplicated register and output strobe proved unbounded | pass | `formal` |
| Fault injection, 20,000 single-flop flips over two stimuli | no latency slip, no frame changed by triplicated or ECC state, no ring or datapath flip spoiling more than one frame, every spoiled ring frame flagged; 1 miss on the count rule for an SRAM word read three times, since widened | no miss | `fi-full` |
| Fault injection, CI share | 4,000 flips, no miss | no miss | `fi-ci` |
| RTL line and branch coverage | 99.1% of lines, 96.6% of branches, all 20 cover points hit | 90% | `coverage` |
| Planted test bugs | 23 of 30 killed by their tests, 5 proved equivalent, 2 waived with reasons | 30, at most two waived | `mutants` |

Timing after synthesis uses ideal clocks and no wires, and the reset nets are
not yet buffered, so only the data-pin paths are reported. The worst paths
run from the weight SRAM's read data through the SEC-DED decoder and
re-encoder into the scrubber's write-back word and the loader's copy word
(1,498 ps). The five hold violations are the I2C synchronizer and link
sample flops, which take input pins directly with a zero minimum input
delay and ideal clocks; input buffering in layout is expected to clear them,
and the I2C pins are asynchronous anyway. Place and route
(`make pnr`) has not been run yet: the full design is about 300,000 cells,
far past what routes here in one piece, and the unit-by-unit layout flow
is not written.

## Known issues

Each line is a check that is unmet, a weakness found by a test, a probe or
by reasoning, or a part not yet built.

- The latent codes agree within 2 LSB with a floating-point encoder fed
  with the channel values for only 82.8% (`ae_trained`) and 88.7%
  (`ae_random0`) of codes, against the 99% target (`encoder-check`). The
  floor to 8-bit features loses up to one LSB per feature and the trained
  convolution amplifies it. Against the floating-point network fed with the
  block's own 8-bit features the figure is 99.8% to 100%.
- Place and route (`make pnr`) is not written and has not been run, and the
  synthesized netlist has not been simulated from X in Icarus. The
  synthesized netlist has five hold violations of up to 19 ps at flops fed
  straight from input pins (`synth`).
- Upsets have not been injected into the synthesized netlist, and the
  fault-injection campaign runs on the RTL only.
- The reset synchronizers hold 6 flop bits, which uniform draws rarely hit,
  and no flips were aimed at them. A flip in synchronizer 0 pulses the reset
  of every flop that is not triplicated and uses copy 0 (for example the
  output frame and strobe register), which by reasoning can drop a frame.
- `fi-full` has not been run again since its SRAM count rule was widened
  from two to four reads.
- `pointuse_done`, the frame builder's report that the first new-set frame
  has passed it, reaches the commit sequencer as one wire. An upset there can
  end a commit's pending state a few crossings early.
- The SYNC word overlaps itself by one bit. A data word of
  `{SYNC[30:0], 1}` just before SYNC at rotation 31 makes the lowest-rotation
  rule pick rotation 0, so a link whose data repeated that pattern every orbit
  would lock at a wrong rotation.
- The normalizer uses twelve 22 x 9 multipliers although the decoded values
  have only 5 significant bits, so a 5 x 9 multiplier and a shift would do.
- The weight store serves a waiting window access in free cycles of the last
  loader slot, before `load_done`.
- The commit sequencer does not wait for the SRAM initialization after reset.
  A commit cannot arrive over I2C within those 512 cycles.
- The top-level tests run on one seed, and the model does not predict
  `LOAD_FAIL`, `COMMIT_SRAM` or SRAM upsets at the top level. These are
  tested in `unit-store` and `unit-timing` only.
