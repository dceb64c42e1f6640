Olot-GNSS verification
======================

The top-level tests drive ``olt_top`` from a C++ harness built with
Verilator. The harness plays the part of the host: it writes descriptors
over APB, answers the AXI writes with a memory model, feeds both bands with
samples from the reference model's signal generator, and reads the dump and
measurement rings as firmware would. Every record read from memory is
compared bit for bit with the C++ reference model in ``dv/model``, which is
written from ``doc/interface.rst`` alone. No expected value is taken from
the design.

Testbench
---------

``dv/tb/tb_top.sv`` wraps ``olt_top`` and adds one output group, the merge
probe of ``u_ctx`` (valid, channel and the merging frame's sample count),
which is the only internal signal the testbench reads. Everything else is
seen at the ports.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Function
   * - APB driver
     - One transfer at a time. Checks the wait state of the first access
       cycle, the 64-cycle stall bound and ``PSLVERR`` on every transfer.
   * - AXI memory
     - Write-only memory with a write latency of 200 cycles by default,
       seeded random ``AWREADY`` and ``WREADY``, and error responses on
       chosen address ranges or burst numbers. It checks the 4 KB rule, 1 to
       16 beats, ID 0, INCR, 8-byte beats, full strobes, ``WLAST``, data
       never ahead of its address, at most 8 bursts outstanding, stable
       payloads while stalled and idle read channels.
   * - Sample source
     - Drives both bands with a strobe every 12 cycles. Frame 0 is the
       first strobe after ``CTRL.ENABLE``, and from then on sample ``n`` of
       the signal generator is frame ``n``. Strobes can be left out or
       doubled on chosen frames.
   * - Firmware
     - Writes descriptors from ``olt_model::Descriptor``, sets ``GO``,
       arms commits and stops channels. It drains both rings by reading
       ``WR_IDX``, reading the records from memory and writing ``RD_IDX``.
   * - Reference model
     - Runs 120 frames behind the design on the same raw samples. ``GO``,
       ``ARM`` and stop take effect at the first read stage at least two
       cycles after the write completes, and each NCO update is merged in
       the frame that the merge probe reports. A front-end register write
       reaches the model's front end from the first frame whose raw sample
       reaches the front end at or after the write's completion.
   * - Watchdog
     - Every test has a cycle limit, and a test that reaches it fails.
       An assertion inside the design also ends the test as a failure.

The design is built with ``--assert`` and starts from random register and
memory contents (``--x-assign unique --x-initial unique``, seeded from
``--seed``). The harness prints its progress every 200,000 cycles and ends
with a ``RESULT <name> PASS`` or ``FAIL`` line.

Dump records are compared per channel, so the k-th record of a channel in
the ring must equal the k-th dump of that channel in the model.
Measurement records are compared in epoch order. A test fails when a record
differs, when the model expects a record that never arrives, or when a
record arrives that the model did not produce.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Command
     - Effect
   * - ``make test``
     - Builds ``build/olt_sim`` and runs every test in
       ``dv/tests/suite.txt`` on two workers
   * - ``make test_long``
     - Runs every test in ``dv/tests/suite_long.txt`` on two workers
   * - ``make test T=top_track SEED=3``
     - Runs one test with one seed, from either suite
   * - ``make sim``
     - Builds ``build/olt_sim`` (objects in ``build/sim``)
   * - ``./build/olt_sim --list``
     - Lists the tests and scenarios
   * - ``./build/olt_sim --scenario open_sky --sats 24 --ms 10 --seed 7``
     - Runs a sky of GPS C/A satellites and prints per-channel prompt
       power, code and carrier error against truth, and the latency
       histogram
   * - ``./build/olt_sim --scenario jammer --cw-offset 2.3e6 --pulse-duty 0.05``
     - Runs four C/A channels on band 0 with a CW and pulsed
       interference, notch section 0 adapting and the blanker on, and
       prints the notch frequency every 0.5 ms
   * - ``make latency_target``
     - Runs ``top_all96`` and prints the worst dump-to-update latency
   * - ``make meas_target``
     - Runs ``top_meas_latency`` and prints the epoch-to-memory time
   * - ``make tb_selftest``
     - Checks the APB driver, the AXI memory and the watchdog against C++
       stand-ins, without the design
   * - ``make sim_model``
     - Builds ``build/sim/olt_sim_model``, the harness with the reference
       model behind the pins instead of the design, to check the harness.
       It has no PPS, time-mark, front-end or acquisition registers.

Each line of a suite file gives a test name, its kind (``top`` for
``olt_sim --test``, ``make`` for a make target), its seeds and a flag that
marks a known issue. A known issue that fails is reported as such and does
not fail the run, and one that passes is reported as an unexpected pass.
Every other failure, time-out or test that cannot run fails the run. Logs go
to ``build/sim/logs``.

The CI suite, ``dv/tests/suite.txt``, holds the unit tests, the register
tests and the top-level tests that the 10-minute budget of ``make test``
leaves room for: the single-channel, 96-channel, measurement-latency,
hard-reset and PPS tests. The design simulates at about 12,000 to 17,000
cycles a second and one millisecond of samples is 480,000 cycles, so each
of the other top-level tests takes from 1.5 minutes to more than 30
(``top_int_change`` runs 23.6 million cycles). They are kept in
``dv/tests/suite_long.txt`` and run only with ``make test_long``, which
allows one run 3,600 s of wall time instead of the 900 s of ``make
test``.

Measured figures
----------------

The dump-to-update latency is measured as the specification defines it:
from the read stage of an integration's last sample (frame ``n``, from the
dump record) to the read stage of the first sample processed with the
update's rates, which is the frame after the merge (``m + 1``, from the
merge probe). Both read stages are in the same slot, so the figure is
``12 (m + 1 - n)`` cycles. The measurement figure runs from the band-0
strobe of the epoch frame to the last write response of the record.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Limit
     - Make target and result
   * - Dump to update, 96 channels dumping in one sample
     - 1,200 cycles
     - ``make latency_target``: 828 cycles (69 frames), equal to
       ``LATENCY_MAX``
   * - Measurement record in memory after the epoch, 200-cycle latency
     - 4,800 cycles
     - ``make meas_target``: 906 cycles
   * - Wall time of ``make test`` on two workers
     - About 10 minutes
     - ``make test``: 443 s with ``build/olt_sim`` up to date. A
       rebuild of ``build/olt_sim`` after a change to the design, its file
       list or the set of testbench files took 213 to 268 s more, and one
       after an edit of a single testbench file took 3 s. A run that
       verilates the design again therefore takes about 11 to 12 minutes.

Test plan
---------

The status column gives the last run of each test against the design, with
the seed used. Every record read from memory in these runs is compared with
the model, so a pass includes that comparison.

.. list-table::
   :header-rows: 1
   :widths: 20 40 12 28

   * - Test
     - What it checks
     - Suite
     - Status
   * - ``tb_selftest``
     - APB driver, AXI memory checks (each rule fires on a faulty manager),
       error injection and watchdog, without the design
     - CI
     - Pass, seeds 1 and 2
   * - ``regs_reset``
     - Reset value of every register that has one: global, time base,
       PPS and time mark, ring indices and status, channel vectors,
       ``CH_CTRL`` of all 96 channels, front-end registers of both bands
       against the model's front end, acquisition registers. Read-write
       registers with reserved bits, descriptor words written with legal
       random values and read back, the code SRAM window. Descriptor
       words are not read before they are written, so their zero reset
       value is not checked here.
     - CI
     - Pass, seed 1
   * - ``regs_refused``
     - ``PSLVERR`` and no state change for unmapped addresses, read-only
       registers, partial strobes, epoch period range, locked epoch and ring
       registers, ``RD_IDX`` range, ``INT_LEN`` and ``SPACING`` ranges, arm
       on an idle channel, pooled channels (each descriptor word written
       with a known value before the refused write)
     - CI
     - Pass, seed 1
   * - ``regs_w1c``
     - A write of one to ``IRQ_STATUS.SLIP`` swept cycle by cycle across a
       new slip: exactly one offset leaves the bit set with ``irq_o`` never
       falling, earlier offsets show a dip and later ones clear it. No slip
       is lost.
     - CI
     - Pass, seed 1
   * - ``top_track``
     - One C/A channel end to end: descriptor, ``GO``, dumps and one
       measurement record against the model, latency, ``LATENCY_MAX``,
       code phase against truth
     - CI
     - Pass, seed 3. The code error at the epoch is 0.0001 chip.
   * - ``top_all96``
     - All 96 channels dumping in one sample, records against the model,
       latency at most 1,200 cycles (``make latency_target``)
     - CI
     - Pass, seed 1, worst latency 828 cycles
   * - ``top_meas_latency``
     - Measurement record in memory within 4,800 cycles of an epoch that
       follows a dump of all 96 channels (``make meas_target``)
     - CI
     - Pass, seed 1, 906 cycles
   * - ``reset_hard``
     - Hard reset with bursts outstanding, quiet outputs during reset and
       release, a read in the first cycle after reset, reset values of
       registers written before the reset, ``CH_CTRL`` of the channels
       that were active, a descriptor written and read back after the
       reset, tracking afterwards
     - CI
     - Pass, seed 4
   * - ``top_pps_mark``
     - ``pps_o`` compared with the model's time base in every cycle for
       four PPS sequences (both sides of the ``c + 8`` rule, a one-cycle
       width, a width that keeps the output high). A time mark in each of
       the 12 slots with its capture, ``OVERRUN``, release and ``irq_o``
       rise at ``k + 4``, and an edge detected in the release cycle.
     - CI
     - Known issue, seeds 1 and 2. ``pps_o`` matches the model in every
       cycle and every capture matches, but ``irq_o`` rises at ``k + 5``
       instead of ``k + 4`` for every slot.
   * - ``top_latency_def``
     - Worst latency of each batch of 96 merges, from the probe and the dump
       frame, equals ``LATENCY_MAX``
     - Long
     - Pass, seed 1. Each batch of 96 merges has a worst latency of 69
       frames, equal to ``LATENCY_MAX``.
   * - ``corner_epoch_dump``
     - A code rollover, a dump and an epoch on one sample
     - Long
     - Pass, seed 1
   * - ``corner_ring_full``
     - All 96 channels dump into a ring that fills and then is full: drop
       counts, unread records untouched, later records match
     - Long
     - Pass, seed 1. 223 dump records match.
   * - ``corner_arm_boundary``
     - ``ARM`` completing exactly ``CtrlLatency`` cycles before the read
       stage of an integration's last sample, and one cycle later
     - Long
     - Pass, seed 1
   * - ``top_spacing``
     - Spacing 40, 1, 40 on a 10.23 Mcps memory code with the prompt
       continuous
     - Long
     - Pass, seed 1
   * - ``top_mixed_ownership``
     - Carrier loop in firmware committing a rate every integration, code
       loop in hardware, code lock held
     - Long
     - Pass, seed 1
   * - ``top_restart``
     - Stop, restart on another PRN and Doppler, carrier loop taken into
       firmware and handed back, first dump at the new rate, phase lock
     - Long
     - Pass, seed 1
   * - ``top_fw_loops``
     - Both loops in firmware, lock and C/N0 in the measurement record
     - Long
     - Pass, seed 1. Lock and C/N0 in the measurement record match the
       model.
   * - ``top_arm_stop``
     - Arm, refused update-group write, stop, rewrite and restart
     - Long
     - Pass, seed 1
   * - ``top_memcode_start``
     - Memory-code start 127 frames after ``GO`` refused as late, 128
       frames started, and a start with ``START_AT_COUNT`` off
     - Long
     - Pass, seed 1. A lead of 127 frames is refused as late, and 128
       frames starts the channel.
   * - ``top_memcode_96``
     - 96 memory-code channels entering a new code word in one frame
     - Long
     - Pass, seed 1
   * - ``top_int_change``
     - ``INT_LEN`` from 1 to 20 without loading rates
     - Long
     - Pass, seed 1
   * - ``top_20ms``
     - 20 ms integrations of a strong noise-free signal, no saturation flag
     - Long
     - Pass, seed 1
   * - ``axi_backpressure``
     - 30 % ``AWREADY`` and 50 % ``WREADY``, every record against the model
     - Long
     - Pass, seed 2. 144 dump records and the measurement record match,
       with up to 8 bursts outstanding.
   * - ``axi_error_dump``
     - SLVERR on one dump record halts the dump ring only, and the ring
       reset resumes it
     - Long
     - Pass, seed 1. The ring halted with SLVERR and resumed after its
       reset, and 29 dump records match.
   * - ``axi_error_meas``
     - DECERR on the measurement record halts the measurement ring only
     - Long
     - Pass, seed 1
   * - ``reset_soft_track``
     - Tracking soft reset in mid-traffic, descriptor access right after
       it, descriptors kept, restart
     - Long
     - Pass, seed 1
   * - ``reset_soft_ring``
     - Dump ring soft reset with bursts in flight, ring register access
       right after it, later records match
     - Long
     - Pass, seed 1. The reset came with one burst outstanding.
   * - ``reset_soft_acq``
     - Acquisition soft reset of an idle engine while channels track:
       ``ACQ_CODE_LEN`` kept, access right after the reset, tracking
       records unaffected
     - Long
     - Pass, seed 1
   * - ``top_meas_hold``
     - Epochs at 100 Hz with every write address stalled from before the
       first epoch to after the second, so the latch is held at the second:
       that epoch dropped, ``EPOCH_DROP`` set, the first and third records
       with their sequence numbers and dropped count against the model
     - Long
     - Known issue, seed 1. A design assertion on the measurement header
       fires 34 cycles before the band-0 strobe of the second epoch, and
       the run stops there.
   * - ``top_blank_int``
     - Blanker set to blank every sample of one whole 1 ms integration of a
       locked channel: ``BLANK_COUNT`` against the model, zero
       correlations and discriminators, zero-power bit, lock cleared, the
       rates it ran under sent again, neighbours not zero power
     - Long
     - Pass, seed 1. 40,000 samples blanked, lock 111 before and 000 in
       the blanked record.
   * - ``top_histogram``
     - Histogram of both bands read in the middle of three windows:
       ``HIST_SEQ`` and all bins against the model, ``HIST0`` and
       ``HIST1`` interrupts
     - Long
     - Pass, seed 1

Scenarios
---------

The scenarios print a report against the generator's truth and compare
every record with the model as the tests do.

``./build/olt_sim --scenario jammer --cw-offset 2.3e6 --pulse-duty 0.05``
adds a CW 3.5 dB above the noise of one component and pulses 20 dB above it
with a 5 % duty every 40,000 samples to band 0. Notch section 0 adapts with
``RHO_SHIFT`` 5 and ``STEP`` 64, and the blanker blanks above 12 input
steps with a hold-off of 4 samples. The scenario checks that the median
notch frequency from 48,000 samples after the enable on is within 5 kHz of
the CW, that ``NOTCH0_PHASE`` and ``BLANK_COUNT`` equal the model's once
adaptation and blanking are stopped, that at least 90 % of the pulse samples
are blanked, and that each channel is within 0.1 chip and 0.1 cycle of
truth with phase and code lock at the epoch. Loop settings are the default
ones with ``LOCK_COUNT`` and ``CN0_WINDOW`` of 4, so that lock can be
reached within the run.

The scenario passed with seed 1 and the default 10 ms: the median notch
frequency was 2,300,873 Hz over 19 readings, 26,506 samples were blanked
for 22,000 pulse samples, every channel had phase, frequency and code lock
within 0.0014 chip and 0.008 cycle of truth at the epoch, and 40 dump
records and the measurement record match the model.

``./build/olt_sim --scenario open_sky --sats 24 --ms 10 --seed 7`` passed
against the design: 240 dump records and the measurement record match the
model, every code error at the epoch is within 0.0021 chip and every
carrier error within 0.024 cycle of truth, and the latency histogram has 17
updates at 72 cycles and 223 at 84 cycles. With the default loop settings
no channel has set lock by the epoch 5 ms after the start.

The scenario ``acq_cold`` runs cold searches of GPS C/A PRNs with
hand-off. Its results are not part of this page.

Status
------

``make test`` passed in its last run: 17 runs passed, none failed and the
two seeds of ``top_pps_mark`` failed as a known issue. ``make test_long``
was not run as a whole. Each of its tests was run on its own with the seed
given in the suite, and the table above gives those results.
``top_20ms``, ``top_int_change``, ``top_mixed_ownership`` and
``top_restart`` ran against the design as built before the last change to
``rtl/olt.f``, and were not run again after it.

Failures found against the design are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Failure
   * - ``top_pps_mark``
     - ``irq_o`` rises in cycle ``k + 5`` after a time-mark edge seen high
       at the end of cycle ``k``. ``IRQ_STATUS.TIME_MARK`` must be set from
       cycle ``k + 4``, and ``irq_o`` is high while a set status bit is
       enabled.
   * - ``top_meas_hold``
     - The design's own assertion on the measurement header fails when an
       epoch comes while the latch is held, so the dropped epoch and the
       records after it could not be compared.

Acquisition at the top level
----------------------------

Acquisition is tested at the top level through the acquisition registers,
with the design's capture path followed by the reference model. The
testbench runs its own front end and resampler on the same samples from
frame 0, so the capture path registers (``ACQ_CFG`` band and shift,
``PREWIPE_RATE``, ``RESAMPLE_RATE`` and ``ACQ_CODE_LEN``) are written before
the time base is enabled and are not changed afterwards. After each search
the testbench finds ``CAPTURE_COUNT`` among the model's code-period
boundaries, checks ``CAPTURE_FRAC``, runs the model's search on that capture
and compares the four peaks, ``NOISE_FLOOR`` and ``DETECT``. For a hand-off
it reads the chosen channel's descriptor back, takes the computation frame
from ``START_COUNT`` minus 4,096, compares every word with the model's
hand-off descriptor and starts the model's channel on it, so the channel's
dump and measurement records are compared bit for bit. Most tests use a
511-chip memory code at 10.23 Mcps, whose capture takes 1 ms instead of the
10 ms of a GPS C/A capture. You run the cold-search scenario with
``./build/olt_sim --scenario acq_cold --prn 1-8 --cn0 40``; each C/A search
takes about 7 million cycles, so one PRN runs for about 15 minutes.

.. list-table::
   :header-rows: 1
   :widths: 20 40 12 28

   * - Test
     - What it checks
     - Suite
     - Status
   * - ``acq_busy``
     - A refused start (``REFUSED`` and ``ACQ_DONE`` without ``DONE``),
       ``CMD.START`` while busy ignored with ``ERROR``, a register write
       while busy refused, the search in progress undisturbed, and
       ``ERROR`` cleared by the next accepted start
     - CI
     - Pass, seed 1
   * - ``acq_handoff_wrap``
     - Peak 0 in the last chip of a 511-chip code, so the propagated phase
       wraps past the code length at once. Peaks, floor, capture count and
       fraction against the model, descriptor words against the model's
       hand-off descriptor, first dumps bit for bit with the prompt above
       the very early and very late taps
     - long
     - Pass, seed 1
   * - ``acq_handoff_spacing``
     - Three searches handing off into pool channels 5, 6 and 7 with
       ``SPACING`` 1, 20 and 40, dumps and one measurement record against
       the model, code phase within half a chip of truth at the epoch
     - long
     - Pass, seed 1
   * - ``acq_no_free_channel``
     - The only pooled channel is tracking: hand-off failure status,
       ``HANDOFF_FAIL`` and ``ACQ_DONE``, ``irq_o``, result registers
       against the model, the tracking channel undisturbed
     - long
     - Failed once on a test bug (the run ended after one of the two dumps
       it checks); lengthened by 1 ms and not run again
   * - ``acq_memcode_beside_96``
     - A memory-code search while 96 memory-code channels read the code
       SRAM: search result against the model and every channel's dumps
     - long
     - Not run to completion
   * - ``acq_cold`` scenario
     - Cold searches of GPS C/A PRNs with automatic hand-off and tracking
     - none
     - Not run to completion (one PRN reached 4.8 million cycles)

