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
   * - Full-design timing
     - ``make synth`` of ``olt_top`` missed 480 MHz in three units, first
       seen in that run: ``olt_ctx`` -118.0 ps (``paddr_i`` through the
       register file's combinational request into the fetch staging
       register), ``olt_acqbuf`` -138.2 ps and ``olt_peak`` -91.2 ps. Every
       other unit met with at least +140.9 ps. The ``olt_ctx`` path has had
       no attempt yet. The capture buffer and peak paths were then pipelined
       (two attempts each) and ``olt_acq`` alone, synthesized with the
       earlier flow script, ends at -252.2 ps on 18 endpoints: 12 inside
       ``olt_acq_mul`` (a 32-bit partial add and select in one cycle) and the
       two 32-bit rate adds of the hand-off (``carr_rate_q`` -128 ps,
       ``code_rate_q`` -109 ps). The full design has not been synthesized
       again since those changes.
   * - Layout
     - ``make pnr`` does not exist yet. A trial of the stock OpenROAD flow on
       ``olt_dma`` alone (outside the repository) routed every net with no
       DRC violation and met setup at both corners (+385.3 ps slow), but
       missed hold at the fast corner by 41.15 ps on 207 endpoints, because
       the port delays use the slow corner's clock-tree latency. No
       gate-level simulation was run.
   * - CI time
     - CI runs every stage on two jobs and is aimed at half an hour. With
       every top-level test but four in CI, the coverage build and the 30
       mutants (nine of which rebuild the whole design), it took 77 min 30 s under
       ``taskset -c 0,1 .ci/run`` (``doc/verification.rst``), of which the
       mutants took about 33 minutes.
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
   * - Mutants without a kill
     - Of the nine tracking rows, five are killed by ``track_test``, row 26
       is waived (it changes only an unused lint helper and cannot be read by
       slang or eqy), and rows 30, 31 and 32 survive without a test or a
       proof (``dv/mutants/known.csv``). Rows 5, 11 and 13 are proved
       equivalent by eqy, which is not part of CI.
   * - Code SRAM APB stall
     - The 64-cycle bound on APB accesses to the code SRAM holds only while
       acquisition leaves some of its fourth cycles unused. The proof of the
       34-cycle wait assumes at most 5 acquisition requests in a burst and
       then one every 16 cycles, which is not proved on the replica
       generator, and it is composed from separate proofs of the arbiter and
       the code SRAM.
   * - Very short codes
     - A code of 1 to 3 chips at the highest code rate with ``INT_LEN`` 1
       dumps faster than the loop engine's 150-cycle rule per channel, and
       nothing refuses such a descriptor; an assertion catches it in
       simulation.
   * - 10.23 Mcps acquisition
     - Coherent length is limited to 1 ms for 10.23 Mcps codes, because the
       snapshot holds 1 ms at two samples per chip. L5-band signals are
       expected to be handed over from the L1 band.
   * - Resampler rate before a search
     - The specification does not say that ``RESAMPLE_RATE`` must be stable
       for one output sample (up to 256 frames) before ``START``. A search
       started sooner captures and hands off with a slightly drifted phase.
   * - Formal proofs not written
     - The dump queue (nothing lost or duplicated, arrival order) and the
       hand-off against APB on one channel are not proved. A dump-queue
       harness exists in ``dv/formal/pending`` and has never been run.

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
   * - Coverage figures
     - ``make coverage`` measures line, branch and cover-point coverage of
       the top-level tests only; the unit benches are not built for
       coverage.
   * - Doubled strobes
     - No test doubles a strobe, so ``cover_band_strobe_doubled`` is missed.
       The sample source can double one, but the harness's reference model
       has no input for the extra sample.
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
   * - Time base restart during a search
     - The gap before a later capture of a multi-capture dwell is kept as a
       frame count. If the time base is disabled and enabled again during
       such a search, the count starts again at zero, and the next capture
       waits until the count passes the old value. The specification does
       not say what a search does across a restart.
   * - Lane file length
     - ``olt_lane.sv`` has 603 lines that are neither blank nor comment,
       just over the 600-line guide.
