Known issues
============

This list holds every missing feature, failing or unrun test, missed target
and known weakness of the block, one line each with its reason. A release has
all its features and no known data corruption or hang, so the block is not
ready for release while this list has entries in the first two sections.

Missed targets and sizes
------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason and best figure
   * - Tracking engine area
     - ``olt_ctx`` synthesizes to about 2.0 million cells (336,000 flops)
       because the shadow descriptors, the dump queue, the lane contexts and
       the measurement latch are built from flops. The shadow descriptors and
       the dump queue must move into SRAM macros behind the one-port wrapper.
       Measured by ``make synth SYN_TOP=olt_ctx SYN_FILELIST=rtl/olt_ctx.f``
       with submodules kept apart; a flat run did not finish on this machine.
   * - Tracking engine timing
     - The same run reports -192,539 ps, dominated by unbuffered read-address
       fan-out into the flop-built storage; no path-level figure exists yet.
   * - Acquisition timing
     - ``olt_acq`` synthesizes to about 913,000 cells with -74,100 ps, from
       unbuffered drain enables that fan out to the 1,024 cells (``make synth
       SYN_TOP=olt_acq SYN_FILELIST=rtl/olt_acq.f``, submodules kept apart).
       The fan-out needs a registered distribution tree.
   * - Full-design synthesis
     - ``make synth`` of ``olt_top`` was not run, because the tracking engine
       and acquisition at their present size do not map on this machine.
   * - Unit timing at 480 MHz
     - After two attempts per path: ``olt_time`` -154.9 ps (32-bit adds in
       the epoch and PPS sequencer), ``olt_loop`` -148.5 ps (44-bit
       integrator add with saturation), ``olt_dfe`` -61.4 ps (a shared
       strobe net and a 33-bit accumulate). ``olt_dma`` (+160.3 ps),
       ``olt_codemem`` (+494.2 ps) and ``olt_regs`` (+228.7 ps) meet. All
       figures come from ``make synth`` with the classic ABC mapper on the
       SIMPLE and INVBUF cells only, because the installed ABC crashes on the
       AO and OA libraries, so they are pessimistic.
   * - Layout
     - ``make pnr`` does not exist yet; no layout, gate-level simulation or
       fast-corner hold check was run.

Features not built or not reachable
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Coverage
     - ``make coverage`` does not exist yet; line, branch and cover-point
       figures are not measured.
   * - Tracking engine mutants
     - The tracking engine's share of the mutant table (8 rows) is not drawn
       yet. Its catching tests are top-level tests, and each mutant would
       rebuild the whole design (about 4 minutes), which the CI budget does
       not hold with the other shares.
   * - Mutant waiver
     - Mutant 16 (acquisition drain settle wait skipped) is waived: it only
       ends each drain 8 cycles earlier, and the specification fixes no
       cycle count that a test could check. Mutants 5, 11 and 13 are proved
       equivalent by eqy (``dv/mutants/eqy/run_eqy.py``), which is not part
       of CI because the proof of mutant 11 takes about 8 minutes.
   * - Code SRAM APB stall
     - The 64-cycle bound on APB accesses to the code SRAM holds only while
       acquisition leaves some of its fourth cycles unused. With saturated
       lanes and acquisition requesting in every fourth cycle, APB can wait
       without bound. The bound is asserted, not guaranteed.
   * - Very short codes
     - A code of 1 to 3 chips at the highest code rate with ``INT_LEN`` 1
       dumps faster than the loop engine's 150-cycle rule per channel, and
       nothing refuses such a descriptor; an assertion catches it in
       simulation.
   * - 10.23 Mcps acquisition
     - Coherent length is limited to 1 ms for 10.23 Mcps codes, because the
       snapshot holds 1 ms at two samples per chip. L5-band signals are
       expected to be handed over from the L1 band.

Tests not run, failing or weak
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Long top-level tests
     - The design simulates at about 12,000 to 17,000 cycles per second, so
       the longer top-level tests are in ``dv/tests/suite_long.txt``
       (``make test_long``) and not in the CI suite. ``doc/verification.rst``
       gives the result of each.
   * - Loop engine code epoch
     - The loop engine takes one code epoch as 1 ms for the FLL scaling and
       the C/N0 offset. For 4 ms or 10 ms codes firmware must scale the gains
       and correct the C/N0.
   * - Loop engine weak dumps
     - Normalization only shifts right, so dumps whose largest correlation is
       below 2\ :sup:`10` reach the CORDIC unscaled, with angle errors of
       tens of LSB. This matches the model and is an accuracy limit.
   * - Frequency lock threshold
     - The frequency lock detector uses ``PLI_THRESH`` because the
       descriptor has no separate frequency threshold.
   * - Notch without a tone
     - With adaptation on and no CW present, the notch phase wanders and
       removes a little noise wherever it sits; the specification gives no
       figure for this loss.
   * - DMA read index
     - A ``RD_IDX`` write reaches the registered room check one cycle late,
       so a record can be dropped in the cycle right after a slot is freed.
       It never overwrites an unread record.
   * - DMA mutant 3
     - Mutant 3 is caught only by the stress test's floor on published
       records, a throughput check rather than a data check.
   * - Formal bounds
     - The code SRAM read-data proofs are bounded at 24 cycles. The
       measurement record's 4 KB split and the rule that no dump burst lands
       inside a measurement record are not proved. Formal harnesses reset
       only at the start.
   * - Acquisition BOC rerun
     - The quarter-chip BOC rerun is covered by one smoke test; its grid is
       not compared with the model.
   * - Acquisition unit bench
     - The acquisition unit bench drives one frame per cycle, not one per 12
       cycles, and its soft-reset test does not cover a reset with a code
       SRAM read or a hand-off in flight.
   * - Time base carry
     - No test runs 2\ :sup:`32` frames, so the carry between the upper words
       of the sample count is checked only by an assertion.
   * - Acquisition at the top level
     - ``acq_no_free_channel`` failed once on a test bug and was not run
       again after its fix; ``acq_memcode_beside_96`` and the ``acq_cold``
       scenario were not run to completion. BOC searches, multi-capture
       dwells and the refinement are not exercised at the top level, and the
       capture start frame is taken from the design because the
       specification does not fix it.
   * - Measurement latch held across an epoch
     - ``top_meas_hold`` (long suite) is a listed failing test. The header of
       a held record changed when a later epoch was dropped, which the DMA's
       ``header_stable_a`` assertion caught; the header now keeps the dropped
       count of its own epoch. After that change the test reads
       ``IRQ_STATUS.EPOCH_DROP`` already set about 100 frames before the
       second epoch, which has not been analysed yet (test timing or
       design).
   * - Descriptor reset value
     - ``regs_reset`` does not read the descriptor words before writing
       them, so their zero reset value is not checked at the top level.
   * - Interference coverage
     - The jammer scenario checks notch section 0 on band 0 only, with
       shortened lock windows; notch section 1 and band-1 interference are
       not run at the top level.
   * - Seeds
     - Every long top-level test runs with one seed.
   * - Soft-reset tolerance
     - The soft-reset tests accept missing dump records in a window around
       the reset, because the specification does not fix which queued dumps
       are discarded. Records that arrive must still match the model.
