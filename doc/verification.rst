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
       the frame that the merge probe reports.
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
   * - ``make test T=top_track SEED=3``
     - Runs one test with one seed
   * - ``make sim``
     - Builds ``build/olt_sim`` (objects in ``build/sim``)
   * - ``./build/olt_sim --list``
     - Lists the tests and scenarios
   * - ``./build/olt_sim --scenario open_sky --sats 24 --ms 10 --seed 7``
     - Runs a sky of GPS C/A satellites and prints per-channel prompt
       power, code and carrier error against truth, and the latency
       histogram
   * - ``make latency_target``
     - Runs ``top_all96`` and prints the worst dump-to-update latency
   * - ``make meas_target``
     - Runs ``top_meas_latency`` and prints the epoch-to-memory time
   * - ``make tb_selftest``
     - Checks the APB driver, the AXI memory and the watchdog against C++
       stand-ins, without the design
   * - ``make sim_model``
     - Builds ``build/sim/olt_sim_model``, the harness with the reference
       model behind the pins instead of the design, to check the harness

Each line of ``dv/tests/suite.txt`` gives a test name, its kind (``top``
for ``olt_sim --test``, ``make`` for a make target), its seeds and a flag
that marks a known issue. A known issue that fails is reported as such and
does not fail the run, and one that passes is reported as an unexpected
pass. Every other failure, time-out or test that cannot run fails
``make test``. Logs go to ``build/sim/logs``.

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

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it checks
     - Command
   * - ``tb_selftest``
     - APB driver, AXI memory checks (each rule fires on a faulty manager),
       error injection and watchdog, without the design
     - ``make test T=tb_selftest``
   * - ``regs_reset``
     - Reset values, read-write registers with reserved bits, descriptor
       fields, the code SRAM window
     - ``make test T=regs_reset``
   * - ``regs_refused``
     - ``PSLVERR`` and no state change for unmapped addresses, read-only
       registers, partial strobes, epoch period range, locked epoch and ring
       registers, ``RD_IDX`` range, ``INT_LEN`` and ``SPACING`` ranges, arm
       on an idle channel, pooled channels
     - ``make test T=regs_refused``
   * - ``regs_w1c``
     - A write of one to ``IRQ_STATUS.SLIP`` swept cycle by cycle across a
       new slip: exactly one offset leaves the bit set with ``irq_o`` never
       falling, earlier offsets show a dip and later ones clear it; no slip
       is lost
     - ``make test T=regs_w1c``
   * - ``top_track``
     - One C/A channel end to end: descriptor, ``GO``, dumps and one
       measurement record against the model, latency, ``LATENCY_MAX``,
       code phase against truth
     - ``make test T=top_track SEED=3``
   * - ``top_all96``
     - All 96 channels dumping in one sample, records against the model,
       latency at most 1,200 cycles
     - ``make latency_target``
   * - ``top_meas_latency``
     - Measurement record in memory within 4,800 cycles of an epoch that
       follows a dump of all 96 channels
     - ``make meas_target``
   * - ``top_latency_def``
     - Worst latency of each batch of 96 merges, from the probe and the dump
       frame, equals ``LATENCY_MAX``
     - ``make test T=top_latency_def``
   * - ``corner_epoch_dump``
     - A code rollover, a dump and an epoch on one sample
     - ``make test T=corner_epoch_dump``
   * - ``corner_ring_full``
     - All 96 channels dump into a ring that fills and then is full: drop
       counts, unread records untouched, later records match
     - ``make test T=corner_ring_full``
   * - ``corner_arm_boundary``
     - ``ARM`` completing exactly ``CtrlLatency`` cycles before the read
       stage of an integration's last sample, and one cycle later
     - ``make test T=corner_arm_boundary``
   * - ``top_spacing``
     - Spacing 40, 1, 40 on a 10.23 Mcps memory code with the prompt
       continuous
     - ``make test T=top_spacing``
   * - ``top_mixed_ownership``
     - Carrier loop in firmware committing a rate every integration, code
       loop in hardware, code lock held
     - ``make test T=top_mixed_ownership``
   * - ``top_restart``
     - Stop, restart on another PRN and Doppler, carrier loop taken into
       firmware and handed back, first dump at the new rate, phase lock
     - ``make test T=top_restart``
   * - ``top_fw_loops``
     - Both loops in firmware, lock and C/N0 in the measurement record
     - ``make test T=top_fw_loops``
   * - ``top_arm_stop``
     - Arm, refused update-group write, stop, rewrite and restart
     - ``make test T=top_arm_stop``
   * - ``top_memcode_start``
     - Memory-code start 127 frames after ``GO`` refused as late, 128
       frames started; a start with ``START_AT_COUNT`` off
     - ``make test T=top_memcode_start``
   * - ``top_memcode_96``
     - 96 memory-code channels entering a new code word in one frame
     - ``make test T=top_memcode_96``
   * - ``top_int_change``
     - ``INT_LEN`` from 1 to 20 without loading rates
     - ``make test T=top_int_change``
   * - ``top_20ms``
     - 20 ms integrations of a strong noise-free signal, no saturation flag
     - ``make test T=top_20ms``
   * - ``axi_backpressure``
     - 30 % ``AWREADY`` and 50 % ``WREADY``, every record against the model
     - ``make test T=axi_backpressure``
   * - ``axi_error_dump``
     - SLVERR on one dump record halts the dump ring only; the ring reset
       resumes it
     - ``make test T=axi_error_dump``
   * - ``axi_error_meas``
     - DECERR on the measurement record halts the measurement ring only
     - ``make test T=axi_error_meas``
   * - ``reset_hard``
     - Hard reset with bursts outstanding, quiet outputs during reset and
       release, a read in the first cycle after reset, tracking afterwards
     - ``make test T=reset_hard``
   * - ``reset_soft_track``
     - Tracking soft reset in mid-traffic, descriptor access right after
       it, descriptors kept, restart
     - ``make test T=reset_soft_track``
   * - ``reset_soft_ring``
     - Dump ring soft reset with bursts in flight, ring register access
       right after it, later records match
     - ``make test T=reset_soft_ring``
   * - ``reset_soft_acq``
     - Acquisition soft reset while channels track: configuration kept,
       tracking records unaffected
     - ``make test T=reset_soft_acq``

The scenarios ``acq_cold`` and ``jammer`` are not available yet. The
harness prints so and exits with a failure.

Status
------

The suite in ``dv/tests/suite.txt`` is the CI suite. The design simulates
at about 11,000 to 17,000 cycles a second, and one millisecond of samples is
480,000 cycles, so the longer tests are kept in ``dv/tests/suite_long.txt``
and run with ``make test_long``. They are not part of ``make test``.

``make test`` took 4 minutes for the tests on two workers after a build of
about 3 minutes. Its last run passed 6 of 9 runs. The 3 failures share one
cause (descriptor words are not reset to zero) and are marked as known
issues in the suite.

The table gives the last run of each test against the design, with the
seed used. Every test in the plan was also run against the reference model
behind the pins (``make sim_model``), which checks the harness but not the
design.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Test
     - Result
     - Notes
   * - ``tb_selftest``
     - pass
     - Seeds 1 to 5
   * - ``regs_reset``
     - fail
     - Known issue. Descriptor words read random values after reset
       instead of zero. Every other register is at its reset value and
       reads back.
   * - ``regs_refused``
     - fail
     - Known issue. Every refusal is seen with ``PSLVERR`` and no state
       change. The two errors are the descriptor reset values above.
   * - ``regs_w1c``
     - pass
     - The clear leaves ``SLIP`` set only at offset 13 of the sweep
   * - ``top_track``
     - pass
     - Seed 3. Dumps and the measurement record match the model bit for
       bit, and the code error at the epoch is 0.0001 chip.
   * - ``top_all96``
     - pass
     - 288 dump records match, and the worst latency is 828 cycles
   * - ``top_meas_latency``
     - pass
     - 288 dump records and the measurement record match (906 cycles)
   * - ``reset_hard``
     - fail
     - Known issue, seed 4. Outputs stay quiet in reset and release, the
       read in the first cycle after reset returns ``ID``, and tracking
       afterwards matches the model. The error is the descriptor reset
       value.
   * - ``top_latency_def``
     - pass
     - Each batch of 96 merges has a worst latency equal to ``LATENCY_MAX``
   * - ``corner_epoch_dump``
     - pass
     - Dump, code rollover and epoch on frame 48,229
   * - ``corner_arm_boundary``
     - pass
     - Arms completed 2 and 1 cycles before the read stage, twice each
   * - ``top_arm_stop``
     - pass
     -
   * - ``top_memcode_start``
     - pass
     - Lead of 127 frames refused as late, 128 started
   * - ``reset_soft_track``
     - pass
     - 17 dump records match, none discarded
   * - ``axi_error_dump``
     - pass
     - Five records published, the ring halted with SLVERR and resumed
       after its reset, and 29 dump records match
   * - ``corner_ring_full``
     - pass
     - Drop counts 65 and 161, unread records untouched, 223 records match
   * - ``axi_backpressure``
     - pass
     - Seed 2
   * - ``top_spacing``
     - pass
     -
   * - ``reset_soft_ring``
     - pass
     -
   * - ``axi_error_meas``
     - pass
     - DECERR halts the measurement ring only
   * - ``top_fw_loops``
     - pass
     - Lock and C/N0 in the measurement record match the model
   * - Other tests
     - not run
     - Run against the reference model behind the pins only

``./build/olt_sim --scenario open_sky --sats 24 --ms 10 --seed 7`` passed
against the design: 240 dump records and the measurement record match the
model, every code error at the epoch is within 0.0021 chip and every
carrier error within 0.024 cycle of truth, and the latency histogram has 17
updates at 72 cycles and 223 at 84 cycles. The scenarios ``acq_cold`` and
``jammer`` are not available.
