Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and got only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second review of the
plan added six more cases. Each row gives the failing case, its severity,
what the design does about it and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-1
     - Buffers addressed by BX tag: with N mod 16 small, tag N-r and the
       next orbit's tag 0 share an entry, and an early or late ORBIT_START
       makes ``now - L`` skip or repeat a tag.
     - serious
     - A triplicated crossing sequence counter that no fast command touches
       addresses and stamps the alignment buffers and the delay line. BX is
       payload only.
     - ``uc1_l8_a3``, ``uc1_l16``, ``fast_commands``, ``orbit_4081``
   * - DR-2
     - The SYNC word is decoded as channel energies and can raise the
       anomaly flag with a clean status.
     - serious
     - The SYNC crossing is marked from the crossing history, and its frame
       is sent empty with ``SYNC``.
     - every top-level test (the SYNC frame of each orbit is compared)
   * - DR-3
     - New biases and shifts applied to frames still computed with old
       weights.
     - serious
     - Each point of use switches when the first new-set frame reaches it.
     - ``uc4``, and the switch checks of ``unit-norm``, ``unit-mac``, ``unit-frame``
   * - DR-4
     - Two rings per lane repaired from the ring of the other set.
     - serious
     - One ring per lane, repairs only from the SRAM bank of the ring's
       set, dropped when the bank roles changed.
     - ``unit-store`` (repair dropped after a bank swap)
   * - DR-5
     - Two rings per lane cost more flops than triplicating the weights.
     - serious
     - One ring per lane, 17,248 flops, with a reload window for commits.
     - by construction (224 x 11 x 7 ring flops in ``sl_mac_array``)
   * - DR-6
     - Rings switched at the predicted wrap while words were still old.
     - serious
     - The first new-set frame is the first after the loader finishes.
       Frames in between are empty with ``RELOAD``.
     - ``unit-timing`` (late loader, early orbit start while loading)
   * - DR-7
     - Shadow writes reopened before every point of use had switched, and
       the shadow bank held the set before last.
     - serious
     - The commit stays pending until the last point of use switched and
       the new active bank was copied to the shadow bank.
     - ``unit-timing`` (Copy waits for both), ``uc4`` (refused writes)
   * - DR-8
     - A scrub write-back of stale data overwrote a software write.
     - serious
     - A pending write-back is cancelled when another write hits its
       address.
     - ``unit-store`` (window write against a pending write-back)
   * - DR-9
     - Two 32-bit adds per stage do not fit 2.27 ns.
     - serious
     - Multi-operand sums are carry-save with one carry-propagate add per
       stage.
     - ``make synth`` timing report
   * - DR-10
     - The MAC budget counted operand issue only.
     - minor
     - Every stage is counted in the microarchitecture note, and P is 5.
     - every top-level test checks ``t + L`` with no tolerance
   * - DR-11
     - Context flops steered lasting state.
     - serious
     - Commit state is triplicated to each point of use, and buffer
       addresses and stamps come from the triplicated counters.
     - ``unit-norm``, ``unit-mac``, ``unit-frame`` (one switch copy missing or stray), ``fi-full`` (commit state and active copies flipped during a commit)
   * - DR-12
     - One reset synchronizer fed every copy, and one registered
       fast-command decode could fake a resync.
     - serious
     - Three reset synchronizers, one per copy, and the fast command is
       voted from three sample registers and decoded into each copy.
     - ``unit-timing``, ``fast_commands`` (one-sample transients)
   * - DR-13
     - Stale alignment-buffer entries read as this crossing's data.
     - serious
     - Stamp and valid bit per entry, lock refused while ``D >= A``, and
       capture at the locked cycle.
     - ``unit-align`` (refused lock, stamp errors), ``lock_loss``
   * - DR-14
     - A ring flip spoils a frame, and Hamming ring words were asked for.
     - serious
     - Not adopted. The requirements fix parity rings reloaded before the
       next slot. A ring flip spoils at most the frame computed with it,
       and that frame is flagged.
     - ``uc1_l8_a3``, ``uc1_l16`` (ring flips), ``unit-mac``, ``fi-full``
   * - DR-15
     - A double-error word could be delivered with fresh parity.
     - minor
     - A double-error word is never delivered. It is counted and flagged.
     - ``unit-store`` (double error met by the loader)
   * - DR-16
     - Random power-up SRAM contents saturate the error counters.
     - minor
     - The store writes both banks with zero codewords after reset.
     - ``unit-store`` (zero words after reset)
   * - DR-17
     - A flip in the I2C target's shift or address register stores a wrong
       configuration.
     - minor
     - The target's state, shift and address registers are triplicated.
     - ``fi-ci``, ``fi-full`` (I2C target flipped during transfers, registers compared afterwards)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-18
     - Synthesis merges the three copies of every triplicated register,
       because the three reset synchronizers are identical and so are the
       copies' next-state logic. The netlist then has no redundancy.
     - serious
     - The reset synchronizers are kept as separate modules in synthesis,
       so every copy has its own reset net and cannot be merged. ``make
       synth`` fails unless every bit of every triplicated register keeps
       exactly three copies in the netlist (3,006 bits), and ``gl-upset``
       flips 300 copy flops of the netlist with every frame intact.
     - ``make synth``
   * - DR-19
     - One flipped bit in the SYNC word drops a lane for two orbits.
     - serious
     - A lane drops lock only when SYNC is missing on two consecutive
       orbits. The miss flag is triplicated.
     - ``lock_loss``, ``unit-align``
   * - DR-20
     - The slot phase depends on how the reset release resolves, and may
       differ by a cycle between resets.
     - serious
     - The PLL supplies ``bx_marker``. The first slot starts on a marker,
       after two markers 11 cycles apart.
     - ``unit-timing`` (marker pairs, stray and missing markers), ``inputs``
   * - DR-21
     - A flip in the weight delivery path loads a wrong word with good
       parity into ten rings.
     - serious
     - The bus valid, group and SRAM address are triplicated and voted at
       each ring group. Ring parity is generated from the decoder output
       before any register.
     - ``unit-mac`` (one bus copy corrupted), ``unit-store`` (bus parity)
   * - DR-22
     - A commit never completes when orbit starts come before BX reaches
       the window.
     - serious
     - An orbit error that brings BX to 0 while the commit is armed starts
       the window there.
     - ``unit-timing`` (early orbit start while armed)
   * - DR-23
     - A double error in the new bank either mixes two sets or blocks the
       commit.
     - serious
     - The shadow bank is checked before the swap and the commit refused
       on a double error. A double error met by the loader ends the commit
       with ``LOAD_FAIL``, frames become ``NOT_LOADED`` and shadow writes
       reopen.
     - ``unit-store``, ``unit-timing`` (check and load failures)

Design findings
---------------

These cases were found in the design itself, by tests and by reasoning.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-24
     - The frame builder's report that the first new-set frame has passed
       it (``pointuse_done``) reached the commit sequencer as one wire from
       one flop. One upset could end a commit's pending state a few
       crossings early.
     - serious
     - The report is a triplicated register whose copies follow their own
       tick copies, and the sequencer votes the three copies.
     - ``unit-timing`` (one copy raised alone, one copy missing),
       ``unit-frame`` (one copy flipped, one tick copy upset)
   * - DR-25
     - The old SYNC word overlapped itself by one bit. A data word
       ``{SYNC[30:0], 1}`` before SYNC at rotation 31 made the
       lowest-rotation rule lock at rotation 0.
     - serious
     - SYNC is ``0x25C31E5B``, which has no border and can therefore match
       at most one rotation of any window.
     - ``unit-align`` (neighbours shaped like SYNC shifted by 1 to 31 bits
       on both sides, at all 32 rotations)
   * - DR-26
     - A commit taken during the 512-cycle SRAM initialization sent its
       check to a store that ignored it, and stayed pending until the next
       reset.
     - minor, because a commit cannot arrive over I2C that early
     - The sequencer holds the commit in the check state and starts the
       check once ``init_done`` is set.
     - ``unit-timing`` (commit in the first cycle after the first and the
       second reset copy is released, during the initialization, with
       skewed ``init_done`` copies)
   * - DR-27
     - The weight store served a waiting window access in free cycles of
       the last loader slot and of the copy. A read then saw the old
       contents, and a shadow write could be overwritten by the copy.
     - minor, because the register file refuses window commands while a
       commit is pending
     - A window access is served or refused only while the loader is idle.
     - ``unit-store`` (read held over a load and copy, write refused after
       a check, shadow write during a load)
   * - DR-28
     - Every flop kept in one copy, the output frame and strobe register
       among them, was reset from synchronizer 0. A flip in that
       synchronizer dropped or spoiled a frame, and a flip during the
       release could move the release of those flops.
     - serious
     - Those flops are reset by the majority of the three synchronizers,
       generated in ``sl_rst_gen``. One synchronizer alone cannot pulse it
       or move its release.
     - ``unit-prim`` (every synchronizer flop flipped in every cycle
       around the release), ``fi-reset`` run by ``fi-ci``
   * - DR-29
     - ``out_strobe`` came from one flop, so one upset dropped a strobe or
       added one in the wrong cycle.
     - serious
     - The strobe register is triplicated and voted at the port.
     - ``formal`` (strobe proof with one copy flipped in any cycle),
       ``unit-prim``, ``unit-frame`` (one copy flipped each way)
   * - DR-30
     - When the reset synchronizers released one cycle apart, the timing
       unit counted one register mismatch on counter 0. Its slot-phase
       counter runs before the first slot, so the early copy had already
       moved on when the late one left reset.
     - minor, because no frame is affected
     - Timing mismatches are counted from the second cycle after two copies
       are out of reset. The two-bit release mask that gates them is
       triplicated, so a pulse on one synchronizer does not clear it.
     - ``unit-timing`` (commit requests and ``bx_marker`` in the cycles of
       staggered releases, no count expected)
   * - DR-31
     - The arming chain that gates slow-control mismatches had its first
       flop on synchronizer 0 and the others on synchronizers 1 and 2. A
       pulse on synchronizer 0 cleared the chain, and a slow-control upset
       two or three cycles later went uncounted.
     - minor, because no frame is affected
     - The chain is replaced by the same triplicated release mask as in the
       timing unit.
     - ``unit-slow`` (synchronizer 0 pulsed, then one counter copy flipped
       zero to five cycles later)
   * - DR-32
     - The fault injection asserted ``rst_n`` only at power-up. A reset
       while frames flow, at an arbitrary slot phase and with a
       synchronizer upset around its release, was never shown to bring the
       frames back.
     - serious
     - The interface specification states that such a reset acts as the
       power-up reset. The restart stimulus of ``fi-reset`` asserts
       ``rst_n`` in mid-run, sets the block up again, and flips every
       synchronizer bit in every cycle around the release.
     - ``fi-reset`` run by ``fi-ci``, ``reset_rst_n``
