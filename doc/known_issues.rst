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
   * - Layout
     - ``make pnr PNR_UNITS=olt_dma`` routed every net with no DRC violation
       and met setup at both corners and hold at the slow corner, but missed
       hold at the fast corner by 20.09 ps on 133 output ports, because the
       70 ps output-hold uncertainty of ``syn/pnr/constraint.sdc`` also
       applies at sign-off and the detailed route takes about 40 ps after
       the last hold repair. This is the second layout attempt on this unit
       (the first, without the uncertainty and with hold repaired at the
       slow corner only, missed fast-corner hold by 41.15 ps). Timed by hand
       without the two uncertainty lines, the same routed layout meets hold
       at both corners with +3.26 ps, which is not a make-target figure.
       ``olt_regs``, ``olt_time``, ``olt_dfe`` and
       ``olt_codemem`` have not been laid out, ``olt_ctx``, ``olt_loop`` and
       ``olt_acq`` have no reduced-size configuration, and no gate-level
       simulation of a synthesized netlist was run.
   * - Input hold at the fast corner
     - The ports are timed against one neighbour clock latency of 300 ps at
       both corners, which makes input hold at the fast corner optimistic by
       up to about 170 ps. A latency range of 100 to 300 ps exceeded the
       resizer's buffer limit on ``olt_dma``.
   * - CI time
     - CI runs every stage on two jobs and is aimed at half an hour. With
       every top-level test but four in CI, the coverage build, the proofs
       and the 30 mutants, it took 77 min 37 s under ``taskset -c 0,1
       .ci/run`` (``doc/verification.rst``), of which the tests took about
       34 minutes, the proofs about 14 and the mutants about 19.
   * - Descriptor write rate
     - A descriptor word write is a read-modify-write of the channel's
       shadow row and takes about 5 cycles instead of 3, so writing all 96
       descriptors takes about 970 frames. A start sample must leave room for
       that when firmware writes many descriptors before their ``GO``.

Features not built or not reachable
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Mutant without a kill
     - Of the nine tracking rows, seven are killed by ``track_test``. Row 37
       starts the shadow store's write-back priority loop two passes past
       the four lanes of its bank. The read is zero in simulation, so no
       test can tell the row apart, and undefined after synthesis, where
       eqy finds a counterexample (``dv/mutants/known.csv``). It needs a
       waiver, and none is granted. Rows 5, 11, 13 and 32 are proved
       equivalent by eqy, which is not part of CI.
   * - 10.23 Mcps acquisition
     - Coherent length is limited to 1 ms for 10.23 Mcps codes, because the
       snapshot holds 1 ms at two samples per chip. L5-band signals are
       expected to be handed over from the L1 band.
   * - Formal proofs at reduced size
     - The dump queue is proved only with two lanes dumping and for 12
       cycles from reset, and its drain bound is checked only in
       simulation. The hand-off is proved with channels 0 to 3 in use,
       behind abstract lanes and shadow port, and its 12-cycle answer bound
       rests on an assumed shadow port wait of 9 cycles (``make formal``).

Tests not run, failing or weak
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Long tests outside CI
     - ``make test_long`` holds ``top_20ms`` and ``top_meas_hold`` (about 9.7
       million cycles each, one 20 ms integration and an epoch held across
       the next epoch), ``top_int_change_ca`` (two 20 ms integrations, about
       23 million cycles) and the ``acq_cold`` scenario (eight cold
       searches, about 56 million cycles). Together they would add more than
       a quarter to the CI time. All four passed against this design,
       ``top_20ms`` and ``top_meas_hold`` in a run of the whole suite and the
       other two on their own.
   * - ``top_int_change`` on short codes
     - The CI form of the ``INT_LEN`` change runs on 0.1 ms code periods.
       The loop engine scales the FLL and the C/N0 as if a code period were
       1 ms, so the loops run with gains that do not suit these periods;
       dumps still match the model bit for bit.
   * - Platform lane-load limit
     - ``platform_test`` fails a load of 96 lane requests that takes more
       than 130 cycles from the requests to the last answer. The figure
       depends on where in the group of four the requests start: with
       acquisition requesting in every cycle, 96 requests started at
       another position in the group took 131 cycles in a trial run, while
       each request still met its own bound. The suite's cases start where the
       load takes 130 cycles or less.
   * - Coverage figures
     - ``make coverage`` measures line, branch and cover-point coverage of
       the top-level tests only; the unit benches are not built for
       coverage.
   * - Doubled strobes
     - No test doubles a strobe, so ``cover_band_strobe_doubled`` is missed.
       The sample source can double one, but the harness's reference model
       has no input for the extra sample.
   * - Requantizer reset thresholds
     - The reset values of ``REQ_THRESH`` (64, 128 and 192 in Q.6) fall
       exactly on the 4-bit input codes 1, 2 and 3. With DC removal on, a
       DC estimate a fraction of an LSB either side of zero moves code 1 or
       code -1 (not both) between levels 0 and 1, so the output carries a
       low-frequency offset that follows the estimate's sign. A probe of the
       model with one C/A signal at 45 dB-Hz gave 42.3 dB-Hz from the
       prompt's statistics with the reset thresholds and 44.2 dB-Hz with
       thresholds 32, 96 and 160, over 400 dumps of 1 ms. BOC(1,1) signals,
       which have little power near zero frequency, lost about 0.4 dB in
       the same probe over 100 dumps of 4 ms.
   * - Notch without a tone
     - An adapting section with no CW present stays near its starting phase
       for seconds. Started from its reset phase (0 Hz) it costs 8.9 dB of
       correlator SNR on a signal near 0 Hz (``make notch_loss``, front-end
       section of the specification). Firmware must keep ``ADAPT`` clear
       without a CW or start the section away from the band centre.
   * - DMA read index
     - A ``RD_IDX`` write reaches the registered room check one cycle late,
       so a record can be dropped in the cycle right after a slot is freed.
       It never overwrites an unread record.
   * - DMA mutant 3
     - Mutant 3 is caught only by the stress test's floor on published
       records, a throughput check rather than a data check.
   * - Time base carry
     - No test runs 2\ :sup:`32` frames, so the carry between the upper words
       of the sample count is checked only by an assertion.
   * - BOC second run
     - The length of a BOC search's first run is not specified, so the
       testbench cannot compute the second run's capture. It runs the model
       on every possible capture and, when the design keeps run 1, takes the
       one that ``CAPTURE_COUNT`` names. The first run's capture is not
       visible when run 1 is kept.
   * - Cold searches at the top level
     - In an earlier run at 40 dB-Hz, before the capture start was fixed, two
       of eight searches (PRN 3 and PRN 8) ended 266 Hz and 258 Hz from truth
       after the 250 Hz refinement, one refinement step off, although their
       code phase was within half a chip and both tracked. ``make
       acq_trials`` (20 of 20) does not show this; the cause has not been
       analysed. With the fixed capture start, ``--prn 3 --cn0 40 --seed 1``
       matched the model and found PRN 3 at -3,000 Hz (truth -2,929 Hz).
   * - Interference coverage
     - ``top_notch`` runs both notch sections of both bands on a CW each,
       one section per band at a time, without tracking channels. The
       jammer scenario, with pulses and tracking channels, runs on band 0
       section 0 only, and two CWs on one band are not run at the top level.
   * - Hand-off meeting a start
     - ``top_handoff_go`` runs a hand-off during a stream of ``GO`` writes
       to the same lane, but does not prove that the two met in one cycle.
       Two configuration writes in one cycle cannot be seen at the ports and
       rest on the assertion ``one_config_write_a``.
   * - Hand-off hold at the ports
     - ``acq_handoff_apb_race`` sweeps back-to-back APB writes to the chosen
       channel over the cycles around the hand-off, but never sees one
       refused, because an access that meets the hand-off waits for its
       ``GO`` instead. The refusal is shown only by the hand-off proof's
       cover ``ho_race_refused_c`` (``make formal_handoff``). The hold also
       relies on the register port starting an access no sooner than three
       cycles after a ``CH_POOL`` write, as ``olt_regs`` does.
   * - Time base restart at the top level
     - ``acq_test`` (case ``dwell_restart``) restarts the time base between
       two captures of a 3 ms x 4 dwell, but no top-level test does, and the
       top-level reference model places later captures by sample count and
       has no ``STATUS.RESTART``. A search that meets a restart makes no
       hand-off even when the restart came before the capture that won,
       which the specification states.
