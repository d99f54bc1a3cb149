Shoreline-AE microarchitecture
==============================

The block is a fixed pipeline clocked at 440 MHz with eleven cycles per
crossing. Nothing in the datapath stalls. Every unit works to the slot, and
every latency in it is a fixed number of cycles, timed from the triplicated
cycle and crossing-sequence counters of ``sl_timing``.

.. code-block:: text

    link_data x12 ──> sl_link_align ──> sl_unpack_norm ──> sl_mac_array ──> sl_frame_builder ──> out_data x6
                            ^                  ^              ^      ^             ^               out_strobe
                            |                  |              |      |             |
    fcmd, bx_marker ──> sl_timing (counters, crossing history, commit sequencing)
                                                              |      |
                                                  sl_weight_store (512 x 72 SRAM, loader, repair, scrub)
                                                                     |
    scl, sda <──> sl_slow_ctrl (I2C target, TMR register file, counters)

We harden the block selectively, after the method of the master's thesis
on a radiation-tolerant CAN node for satellite sub-systems (Stellenbosch
University, 2014), chapter 3, section Mitigation Schemes.
Control registers are triplicated with voter feedback, buffer memories carry
SEC-DED codes, and input pins are voted or filtered against transients. The
weights are not triplicated. They sit in parity-checked rotating rings that
are reloaded from a checked master copy in the weight SRAM.

Conventions
-----------

- Every unit takes ``clk_i`` and ``rst_ni[2:0]``, the outputs of the three
  reset synchronizers. Copy ``k`` of a triplicated register is reset by
  ``rst_ni[k]``. A control flop that is not triplicated is reset by
  ``rst_vote_ni``, the majority of the three, and a datapath flop that
  nothing reads before it is loaded has no reset.
- A signal that crosses between units as three copies (type ``[2:0]`` or an
  array of three) stays triplicated until the register it steers, where each
  copy feeds its own copy of the register, or it is voted at the point of
  use. No single flop feeds all three copies of a triplicated register.
- Datapath payloads (``aligned_t``, ``feat_t`` and ``acc_t`` of the class
  ``sl_types#(CFG)``, and the context ``sl_ctx_t``) are single copies. A flip in them spoils at most one
  frame.
- ``tick_i[k].cyc`` is the crossing cycle (0 to 10), ``tick_i[k].seq`` the
  crossing sequence number and ``tick_i[k].run`` is high once slots run.
  The MAC cycle is ``(cyc - 7) mod 11``.
- Events are one-cycle pulses on ``evt_o``, a ``sl_evt_t`` in which each
  unit drives only its own bits and leaves the rest zero. ``sl_top`` ORs the
  vectors.

Building blocks
---------------

.. list-table::
   :header-rows: 1

   * - Module
     - Ports
     - Behaviour
   * - ``sl_tmr_reg #(WIDTH, RESET_VALUE)``
     - ``clk_i``, ``rst_ni[2:0]``, ``d_i[2:0][WIDTH-1:0]``,
       ``q_o[WIDTH-1:0]``, ``copies_o[2:0][WIDTH-1:0]``, ``mismatch_o``
     - Three copies, copy ``k`` loads ``d_i[k]`` every cycle and resets
       with ``rst_ni[k]``. ``q_o`` is the bitwise majority, ``mismatch_o``
       is high when the copies differ. Voter feedback is the caller's next
       state computed from ``q_o`` and driven to all three ``d_i``.
   * - ``sl_voter #(WIDTH)``
     - ``in_i[2:0][WIDTH-1:0]``, ``out_o``, ``mismatch_o``
     - Bitwise majority of three copies.
   * - ``sl_secded_enc #(DATA_W)``
     - ``data_i``, ``code_o[CODE_W-1:0]``
     - Extended Hamming code, ``CODE_W = DATA_W + sl_ecc_bits(DATA_W)``.
   * - ``sl_secded_dec #(DATA_W)``
     - ``code_i``, ``data_o``, ``single_o``, ``double_o``
     - Corrects one error, flags two.
   * - ``sl_ram_flop #(WORDS, WIDTH, NUM_READ)``
     - ``clk_i``, ``we_i``, ``waddr_i``, ``wdata_i``,
       ``raddr_i[NUM_READ]``, ``rdata_o[NUM_READ]``
     - Flop array of at most 4,096 bits, not reset. Read data is registered
       and appears the cycle after the address. A read of the address
       written in the same cycle returns the old word.
   * - ``sl_sram_weight``
     - ``clk_i``, ``ce_i``, ``we_i``, ``addr_i[8:0]``, ``wdata_i[71:0]``,
       ``rbank_i``, ``rdata_o[71:0]``
     - The 512 x 72 weight SRAM, one port, read data the cycle after the
       address. Built from two ``fakeram_256x64`` macros (data, one per
       bank) and one ``fakeram_512x8`` macro (check bits). ``rbank_i``
       picks the data macro in the data cycle and must come from voted
       state, because check bits paired with the other bank's data can be
       miscorrected.
   * - ``sl_rst_gen``
     - ``clk_i``, ``rst_ni``, ``rst_no[2:0]``, ``rst_vote_no``
     - Three two-flop synchronizers, asynchronous assertion and
       synchronous release. ``rst_vote_no`` is their majority.
   * - ``sl_sync #(WIDTH)``
     - ``clk_i``, ``rst_ni``, ``d_i``, ``q_o``
     - Two-flop synchronizer for asynchronous pins.
   * - ``sl_csa_tree #(NUM_IN, NUM_OUT, WIDTH)``
     - ``rows_i[NUM_IN]``, ``rows_o[NUM_OUT]``, ``WIDTH`` bits each
     - Levels of 3:2 compressors, no carry-propagate add. The output rows
       add up to the input rows modulo ``2^WIDTH``. Used by the normalizer
       sum, the normalizer multipliers and the MAC trees.
   * - ``sl_slot_phase #(SLOT_CYCLES)``
     - ``clk_i``, ``rst_ni[2:0]``, ``bx_marker_i``, ``run_o``,
       ``run_next_o``, ``cyc_o``, ``first_slot_o``, ``boundary_o``,
       ``run_copies_o``, ``cyc_copies_o``, ``phase_error_o``, ``mismatch_o``
     - Triplicated slot phase. The cycle counter restarts on every marker
       until a marker comes exactly one slot after the previous one, and
       then runs freely. ``boundary_o`` is the last cycle of a running
       crossing and ``phase_error_o`` a marker off cycle 0 once running.
   * - ``sl_i2c_port #(reg_req_t, reg_rsp_t, STABLE, SDA_SKEW, ADDR_HIGH)``
     - ``clk_i``, ``rst_ni[2:0]``, ``rst_vote_ni``, ``scl_i``, ``sda_i``,
       ``addr_i[2:0]``, ``req_o``, ``rsp_i``, ``pull_o``, ``mismatch_o``
     - Three chains of pin synchronizers and spike filters, in which a new
       level must hold ``STABLE`` cycles, with SDA delayed ``SDA_SKEW``
       cycles more. The filtered levels are voted, and the voted lines drive
       the I2C target at address ``{ADDR_HIGH, addr_i}``.
   * - ``sl_error_reg #(WIDTH)``
     - ``clk_i``, ``rst_ni[2:0]``, ``set_i``, ``clear_i``, ``error_o``,
       ``mismatch_o``
     - Triplicated sticky error flags. A flag set in the cycle of a clear
       stays set.

Triplicated flops carry a ``keep`` attribute so that synthesis does not
merge the copies, and the three reset synchronizers are kept apart the same
way.

Unit boundaries
---------------

Times are given from the aligned read of a frame, in cycle 0 of crossing
``r``. ``r+1 c6`` means cycle 6 of crossing ``r + 1``.

.. list-table::
   :header-rows: 1

   * - Point
     - Time
     - Budget
   * - Alignment buffers read, ECC, stamp check
     - ``r c0`` to ``r c2``
     - 3 cycles
   * - ``aligned`` valid (``sl_types#(CFG)::aligned_t``), held 11 cycles
     - from ``r c3``
     -
   * - Decode, carry-save sum, leading one, reciprocal, 4 feature cycles
     - ``r c3`` to ``r+1 c5``
     - 14 cycles
   * - ``features`` valid (``sl_types#(CFG)::feat_t``), held 11 cycles
     - from ``r+1 c6``
     -
   * - Convolution, MAC cycles 0 to 3 of slot ``M(r+1)``
     - ``r+1 c7`` to ``r+1 c10``
     -
   * - Dense layer, MAC cycles 4 to 10 of slot ``M(r+2)``
     - ``r+3 c0`` to ``r+3 c6``
     -
   * - ``acc`` valid (``sl_types#(CFG)::acc_t``), held 11 cycles
     - from ``r+4 c0``
     - 28 cycles from features
   * - Requantize, L1, threshold, CRC, ECC, delay-line write
     - ``r+4 c0`` to ``r+4 c8``
     - 9 cycles
   * - Delay-line read, correct, output register
     - ``x-1 c9`` to ``x c0``
     - 2 cycles

MAC slot ``M(x)`` runs from ``x c7`` to ``x+1 c6``. It computes the
convolution of the frame read in ``x - 1`` and the dense layer of the frame
read in ``x - 2``. The activation buffer is a ping-pong pair because the
convolution of one frame writes while the dense layer of the previous frame
still reads.

sl_timing
~~~~~~~~~

Inputs: ``fcmd_i``, ``bx_marker_i``, ``tcfg_shadow_i`` (``sl_tcfg_t``
from the register file), ``commit_req_i[2:0]`` (one-cycle pulse per copy,
already validated), ``store_sts_i`` (``sl_store_sts_t``),
``pointuse_done_i[2:0]``. Every input with three copies is voted at the
commit sequencer. A commit taken while the voted ``init_done`` is low waits
in the check state and sends its check pulse once ``init_done`` is set.

.. list-table::
   :header-rows: 1

   * - Output
     - Type
     - Timing
   * - ``tick_o``
     - ``sl_tick_t [2:0]``
     - every cycle
   * - ``tcfg_o``
     - ``sl_tcfg_t [2:0]``
     - active ``L``, ``A``, ``N``; change in cycle 0 of a boundary crossing
   * - ``rd_seq_o``
     - ``[2:0][SeqW-1:0]``
     - ``seq - A``, sender crossing read in this crossing
   * - ``rd_xrec_o``
     - ``sl_xrec_t``
     - record of ``rd_seq``, corrected, valid from ``c2`` of the crossing
   * - ``sync_hist_o``
     - ``[2:0][15:0]``
     - bit ``i`` is the ``sync`` flag of crossing ``seq - i``
   * - ``link_reset_o``
     - ``[2:0]``
     - pulse in ``c10`` of the crossing that received LINK_RESET, so every
       lane is down at the aligned read of the next crossing
   * - ``slot_o``
     - ``[2:0]`` of ``sl_slot_e``
     - state of slot ``M(x)``, valid through crossing ``x``
   * - ``cfg_switch_o``
     - ``[2:0]``
     - pulse in ``c0`` of ``x_0``
   * - ``wr_seq_o``
     - ``[2:0][SeqW-1:0]``
     - sender crossing of the frame written to the delay line in this
       crossing, ``rd_seq`` of four crossings before
   * - ``out_seq_o``
     - ``[2:0][SeqW-1:0]``
     - sender crossing to send in the next crossing, ``seq + 1 - L``,
       valid from ``c8``
   * - ``out_xrec_o``
     - ``sl_xrec_t``
     - record of ``out_seq``, corrected, valid from ``c9``
   * - ``out_warm_o``
     - ``[2:0]``
     - the next output crossing is in the warm-up
   * - ``store_cmd_o``
     - ``sl_store_cmd_t``
     - commit commands to the weight store
   * - ``commit_o``
     - ``sl_commit_e``
     - voted commit state, for the register file
   * - ``pending_o``
     - ``[2:0]``
     - a commit is pending
   * - ``commit_err_o``
     - ``[1:0]``
     - pulses: [0] shadow check failed, [1] loader failed
   * - ``loaded_o``, ``set_id_o``, ``running_o``
     - 1 each
     - voted status
   * - ``bx_o``, ``orbit_o``
     - ``BxW``, ``OrbitW``
     - voted counters
   * - ``evt_o``
     - ``sl_evt_t``
     - timing, fast-command, orbit, history and marker events

The slot phase comes from ``sl_slot_phase``, which Shoreline-PX uses too.
The crossing history is a 16-entry SEC-DED flop array of ``sl_xrec_t``
written in ``c0`` of every crossing at ``seq mod 16``. It has two read
ports, one for ``rd_seq`` and one for ``out_seq``.

sl_link_align
~~~~~~~~~~~~~

Inputs: ``link_data_i``, ``link_valid_i``, ``tick_i``, ``tcfg_i``,
``rd_seq_i``, ``rd_xrec_i``, ``sync_hist_i``, ``link_reset_i``,
``lane_enable_i[11:0]`` (voted register), ``lane_realign_i[11:0]``
(one-cycle pulses). Outputs: ``aligned_o`` (``sl_types#(CFG)::aligned_t``, context
fields ``tag``, ``sync``, ``orbit_err``, ``lane_down``, ``lane_err`` set and
the others zero), ``lane_status_o[11:0]`` (``sl_lane_status_t``),
``evt_o``.

Each lane has a 16 x 44 flop buffer. An entry is ``{valid, stamp[3:0],
word[31:0]}`` under a (44,37) SEC-DED code, which is the (39,32) code
extended over the stamp and valid bit so that a flip in them is corrected
too. The write address is ``(seq - D) mod 16`` and the stamp is bits 7:4 of
``seq - D``. Lock state, candidate, ``D``, rotation, locked cycle, miss
counts and the crossing of the locking SYNC are triplicated per lane.

Captures trail the strobe by four cycles, but the strobe check runs on the
pin in slot cycles. A strobe loss or LINK_RESET in ``c10`` sets a leaving
flag, which makes the lane unusable and shows it unlocked at once. The drop
itself waits until ``c4`` of the next crossing, when the strobe of ``c10``
has been evaluated, so the strobes of the old crossing are still handled in
the old state.

sl_unpack_norm
~~~~~~~~~~~~~~

Inputs: ``aligned_i``, ``tick_i``, ``fcfg_i`` (shadow), ``cfg_switch_i``.
Outputs: ``features_o`` (``sl_types#(CFG)::feat_t``, context adds ``zero_sum``,
``saturated``, ``energy``), ``evt_o``. The normalizer keeps its own
triplicated active ``NORM_SCALE``. It uses twelve 5 x 14 multipliers over
four cycles, one row of every tile per cycle, each taking the code
mantissa ``u_c`` and the reciprocal ``R``. The product is shifted right by
``n - 1`` and the bit below the feature LSB is added back, which rounds it
with an 8-bit increment instead of a full-width add.

The reciprocal table (2,048 entries of 14 bits) is a constant table
generated by ``rtl/gen/gen_recip.py``. It is split into eight banks of 256
entries selected by the top three index bits, because the flow refuses an
inferred memory over 4,096 bits.

The sum takes three cycles from ``r c3``, and the leading one, the
normalization and the table lookup take one each. The frame register loads
in ``r c9``. Row ``q`` is decoded ``q`` cycles after ``r c10``, multiplied
in two cycles (compression, then the carry-propagate add) and rounded and
clamped in the third, so the last row goes out in ``r+1 c5``.

sl_mac_array
~~~~~~~~~~~~

Inputs: ``features_i``, ``tick_i``, ``slot_i``, ``cfg_switch_i``, ``fcfg_i``
(shadow), ``wbus_i`` (``sl_types#(CFG)::wbus_t``). Outputs: ``acc_o`` (``sl_types#(CFG)::acc_t``,
context adds ``weight_err`` and the merged ``slot``), ``repair_o``
(``sl_types#(CFG)::repair_t``), ``evt_o``. It keeps triplicated active copies of the
convolution biases and shift. The activation buffer's bank select, the MAC
cycle of the context pipeline and the slot state taken in MAC cycle 0 each
steer two frames in one cycle, so they are triplicated as well and voted
where they are used.

Each lane's ring rotates every cycle, so its head holds the word of the
current MAC cycle. When ``wbus_i`` is valid (majority of its three copies)
and its group (majority) is the lane's group ``n div 10``, the bus word
replaces the head for the multiply and is written at the tail. The ring
word is ``{parity, weight[5:0]}`` with even parity over all seven bits. A
head word that fails parity is still used, marks the frame it feeds with
``weight_err``, and names its group on ``repair_o`` in the cycle after that
MAC cycle. The merged ``slot`` in the context of ``acc_o`` is
``SlotUnloaded`` if either slot of the frame was unloaded, else
``SlotReload`` if either was a reload slot, else the set.

sl_weight_store
~~~~~~~~~~~~~~~

Inputs: ``tick_i``, ``repair_i``, ``store_cmd_i``, ``wreq_i``
(``sl_wreq_t``). Outputs: ``wbus_o``, ``store_sts_o``, ``wrsp_o``
(``sl_wrsp_t``), ``evt_o``.

The word for MAC cycle ``m`` and group ``q`` is on ``wbus_o`` during MAC
cycle ``m``, with parity generated from the decoder output before any
register. Bus valid, group and the SRAM address are triplicated, and the
data macro is picked by the bank bit of the triplicated data-stage
address. After
``store_cmd_i.swap`` the active bank toggles and the loader delivers all
253 words, one per cycle, each at its own MAC cycle, starting with slot
``M(x_w)``, then copies the new active bank to the shadow bank. A repair
requested in MAC cycle ``m`` is delivered in MAC cycle ``m`` of the next
slot. It is read from the bank that was active at that slot's MAC cycle 0
grant, kept in the triplicated ``slot_bank`` register, so a repair granted
just after a swap still reads the old set for a slot that runs it. A window access is granted or refused only
while the loader is idle and no check or swap pulse arrives, so it never
takes a free cycle of the load or the copy.

The rings are not reset. After the SRAM initialization their power-up
content fails parity and is replaced by repairs from the zeroed bank. Each
MAC cycle gets one repair per slot, so a triplicated counter holds
``INIT_DONE`` back for 26 running slots (23 groups, the slot of the last
delivery and a partial first slot). No window access, check or load can
therefore meet these repairs, and the repair count starts at ``INIT_DONE``.

sl_frame_builder
~~~~~~~~~~~~~~~~

Inputs: ``acc_i``, ``tick_i``, ``tcfg_i``, ``wr_seq_i``, ``out_seq_i``,
``out_xrec_i``, ``out_warm_i``, ``cfg_switch_i``, ``fcfg_i`` (shadow).
Outputs: ``out_data_o``, ``out_strobe_o``, ``pointuse_done_o[2:0]`` (pulse
per copy when the frame read in ``x_0`` has been written to the delay
line, from a triplicated register), ``evt_o``.

It keeps triplicated active copies of the dense biases, dense shift,
latent reference and threshold. The delay line is a 16 x 206 flop array of
``{valid, stamp[3:0], frame[191:0]}`` under a (206,197) SEC-DED code,
addressed by ``wr_seq mod 16`` for writes and ``out_seq mod 16`` for reads.
The last sender crossing sent is triplicated. The output strobe register
is triplicated without feedback, since it loads every cycle, and its copies
are voted at ``out_strobe_o``. The output frame register is a single copy.
The output stage takes the tick vote of the builder.

sl_slow_ctrl
~~~~~~~~~~~~

Inputs: ``scl_i``, ``sda_i``, ``i2c_addr_i``, ``evt_i`` (OR of every
unit's events), ``lane_status_i``, ``commit_i``, ``pending_i``,
``commit_err_i``, ``loaded_i``, ``set_id_i``, ``running_i``, ``bx_i``,
``orbit_i``, ``tcfg_i`` (active), ``store_sts_i``, ``wrsp_i``.
Outputs: ``sda_oe_o``, ``fcfg_o`` (voted shadow), ``tcfg_shadow_o``,
``commit_req_o[2:0]``, ``lane_enable_o``, ``lane_realign_o``, ``wreq_o``,
``evt_o``.

The pins reach the I2C target through ``sl_i2c_port``, with spike filters
of 24 cycles and the upper address bits ``0b0110``. Shoreline-PX uses the
same port with its own filter length and address. Each pin goes through
three synchronizer and filter chains whose outputs are voted. With one
chain, a flip in a synchronizer during an SCL fall restarts the filter and
delays the filtered edge past the SDA skew, so a controller with zero data
hold (which the I2C specification allows) would be seen sending a START or
STOP. The voted edges follow the chain that is second to change, and the
chains may differ for a cycle at every pin edge, so their disagreement is
not counted as an upset. The I2C target has
triplicated state, shift and address registers. The register file, counters
and error flags (``sl_error_reg``) are triplicated with voter feedback. The register request and response, and the weight window request
and response, are the type parameters ``reg_req_t``, ``reg_rsp_t``,
``wreq_t`` and ``wrsp_t``.

Hardening map
-------------

.. list-table::
   :header-rows: 1

   * - State
     - Protection
     - Effect of one flip
   * - Counters, FSMs, pointers, lock state, bank select, commit state,
       register file, active configuration copies, I2C target
     - TMR with voter feedback
     - corrected next cycle, no frame affected
   * - Alignment buffers, delay line, crossing history
     - SEC-DED per word, with stamp
     - corrected on read, no frame affected
   * - Weight SRAM
     - (72,64) SEC-DED, scrubbed
     - corrected on read and by the scrubber
   * - Weight rings
     - parity, reload from the SRAM
     - at most one frame spoiled, and it is flagged
   * - MAC array bank select, MAC cycle and slot state, and every select
       of a protected word
     - TMR, voted at the point of use
     - outvoted, no frame affected
   * - Pipeline, operand and product registers, context
     - none
     - at most one frame spoiled
   * - Fast-command, link and I2C pins
     - three-sample vote, spike filter, three voted I2C pin chains
     - a single transient or synchronizer flip has no effect
   * - Output strobe register
     - three copies voted at the port
     - outvoted, no strobe lost or added
   * - Output frame register
     - none
     - that one frame spoiled
   * - Reset synchronizers
     - one per copy, single-copy flops reset by the majority
     - one copy reset for a cycle and restored by the vote, no frame
       affected
