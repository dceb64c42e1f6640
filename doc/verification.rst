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
       payloads while stalled and idle read channels. In its
       ready-after-valid mode it raises ``AWREADY`` and ``WREADY`` only in
       a cycle whose valid is high, each at its set chance, and the design
       is evaluated again with the raised ready. A valid that changes when
       its ready rises is an error. The draws are the same in both modes,
       so a test that leaves the mode off runs the same cycles as before
       the mode existed.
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

Where a test's purpose is tracking accuracy, its firmware may clear
``FLL_K1`` and ``FLL_K2`` after pull-in and commit them with ``ARM``, as
navigation firmware normally does. The FLL assist is meant for pull-in, and
left on it adds its 1 ms discriminator noise to the carrier loop (loop
engine section of the design).

The design is built with ``--assert`` and starts from random register and
memory contents (``--x-assign unique --x-initial unique``, seeded from
``--seed``). The harness prints its progress every 200,000 cycles and ends
with a ``RESULT <name> PASS`` or ``FAIL`` line.

Dump records are compared per channel, so the k-th record of a channel in
the ring must equal the k-th dump of that channel in the model.
Measurement records are compared in epoch order. A test fails when a record
differs, when the model expects a record that never arrives, or when a
record arrives that the model did not produce.

Tracking engine
~~~~~~~~~~~~~~~

``olt_ctx`` has no testbench of its own. The top-level tests below check its
dumps, measurement entries and merges at the ports.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Behaviour
     - Tests
   * - Refusals, reset values and ``paddr_i`` bits 1:0 of the tracking
       registers
     - ``regs_refused``, ``regs_reset``, ``regs_byte_offsets``
   * - Dumps on LFSR codes, memory codes with a secondary code, BOC(1,1)
       and spacings 1 to 40
     - ``top_track``, ``top_short_boundary``, ``top_memcode_rewind``,
       ``top_e1_track``, ``top_spacing``
   * - LFSR field bits above the stage count, a secondary index at or
       above ``SEC_LEN``
     - ``top_lfsr_high_bits``, ``top_sec_high_start``,
       ``top_sec_start_at_len``
   * - Every channel dumping in one sample, ``LATENCY_MAX``
     - ``top_all96``, ``top_latency_def``
   * - Commits of spacing and rates, 96 commits on one sample, writes to an
       armed shadow refused
     - ``top_spacing``, ``top_arm96``, ``top_arm_stop``
   * - Stop and restart, ``START_COUNT`` written back
     - ``top_arm_stop``, ``top_memcode_rewind``, ``top_short_refused``
   * - Late and short starts, ``ARM`` checked at its write or at the load
     - ``top_short_refused``, ``top_short_arm``, ``top_late_arm``,
       ``top_arm_running_len``
   * - Hand-off to the lowest pooled channel, one after another, and with
       no free channel
     - ``acq_handoff_wrap``, ``acq_handoff_spacing``, ``acq_no_free_channel``
   * - Measurement entries
     - ``top_track``, ``top_arm96``, ``acq_handoff_spacing``
   * - Epoch dropped while the latch is held
     - ``top_meas_hold`` (long suite only)
   * - Tracking soft reset
     - ``reset_soft_track``, ``top_short_refused``

Three checks would need signals inside ``olt_ctx`` and are not made. The
top-level model takes each update's merge sample from the probe, so the
latency is checked but not that the update merges in the channel's first
read stage after it arrives. Code words and loop updates reach ``olt_ctx``
only from the code SRAM and the loop engine, with the delays that they
produce, so no test answers code words after random grant delays or sends
updates after random delays with stale generation counts and clear apply
bits.

DMA unit testbench
~~~~~~~~~~~~~~~~~~

``test-dma`` runs the unit testbench of ``olt_dma`` (design guide, DMA
rings, Unit testbench). Its memory normally draws ``awready`` and ``wready``
at random in every cycle, whatever the valid. In ``ready_after_valid`` it
raises each ready, with a chance of 0.7, only in a cycle in which the
matching valid is high. The AXI4 rules allow a subordinate to wait for the
valid, and forbid a manager to wait for the ready (AMBA AXI protocol
specification, sections Handshake process and Dependencies between channel
handshake signals), so the unit must send every record to such a memory.
The test runs dump records and two epochs, lets the firmware model read for
4,000 more cycles, and then requires that every record handed to the unit
is in its ring and equal to the bench's formatting from the interface
specification, with no drops and one interrupt per record.

Mutant row 3 (``||`` to ``&&`` in the load condition of the write data
register of ``olt_dma_axi``) loads a beat only while ``wready`` is high and
the register is empty, so it waits for the ready. Against a memory that
draws its readies freely it only slows the write data to at most one beat
every two cycles, and only the floor of ``stress`` on published records
caught it. ``ready_after_valid`` now kills it on missing data:
``make mutants UNITS=dma MUTANT_IDS=3`` stopped at ``dump records published:
got 0 want 128`` and ``measurement records published: got 0 want 1``, and
a copy with the row applied failed the same way at seeds 2 and 3.
``make mutants UNITS=dma`` killed all three rows, rows 1 and 2 in ``regs``
by the assertions ``engine_quiet_a`` and ``resp_after_data_a``.
``test-dma`` passed seeds 1 and 2 with the new test, and
``python3 dv/formal/run_unit_sva.py --bench dma --own-runs``, which now
also runs ``ready_after_valid``, passed 9 of 9. The test runs 8,616
cycles in 0.02 s of CPU time. ``make test-dma`` took 0.83 to 0.98 s of CPU
time before and 0.79 to 0.81 s after, three runs each on a loaded machine,
so the change is within the spread. At the top level,
``axi_ready_after_valid`` runs the AXI memory of the harness in the same
mode (see the test plan).

The harness builds before and after the mode was added gave the same log,
apart from the run time, and the same cycle count for ``top_gate_path``
seeds 1 and 3 (22,216 and 21,086 cycles), ``top_track`` seed 3
(1,456,354), ``axi_backpressure`` seeds 1 and 2 (1,011,582 each),
``axi_error_dump`` seed 1 (1,967,008), ``axi_error_meas`` seed 1
(1,005,576) and ``reset_soft_ring`` seed 1 (562,191).

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Command
     - Effect
   * - ``make test``
     - Builds ``build/olt_sim`` and runs every test in
       ``dv/tests/suite.txt``, ``TEST_JOBS`` at a time (default 2)
   * - ``make test COVERAGE=1``
     - Runs the same suite with the top-level tests on the coverage build
       (``build/coverage/olt_sim``), each run leaving its coverage data in
       ``build/coverage/data``
   * - ``make coverage``
     - Runs the suite's top-level tests on the coverage build and reports
       line, branch and cover-point coverage of the RTL. With
       ``COVERAGE=1`` it reports on the data of the last ``make test
       COVERAGE=1`` instead.
   * - ``make test_long``
     - Runs every test in ``dv/tests/suite_long.txt``
   * - ``make acq_cold_scenario``
     - Runs ``olt_sim --scenario acq_cold --prn 1-8 --cn0 40`` (long suite)
   * - ``make sim SIM_THREADS=2``
     - Builds the harness with the design evaluated on two threads
   * - ``make top_track_reduced SEED=3``
     - Builds the harness on ``olt_top`` at ``Lanes = 1`` and ``Cells = 64``
       (``REDUCED_PARAMS``) in ``build/reduced`` and runs ``top_track``,
       outside CI. ``SIM_PARAMS`` sets the parameters of any harness build.
       The model expects zero entries for the channels that the build lacks.
   * - ``make top_count_carry SEED=1``
     - Builds the harness with ``CountStart=64'hFFFF15A0`` (``CARRY_PARAMS``)
       in ``build/carry`` and runs ``top_count_carry``. ``make test_long``
       runs it as a ``make`` row of its suite, so the second build, which
       takes several minutes, stays out of CI.
   * - ``make test T=top_track SEED=3``
     - Runs one test with one seed, from either suite
   * - ``make sim``
     - Builds ``build/olt_sim`` (objects in ``build/sim``)
   * - ``./build/olt_sim --list``
     - Lists the tests and scenarios
   * - ``./build/olt_sim --scenario open_sky --sats 24 --ms 10 --seed 7``
     - Runs a sky of GPS C/A satellites with the epoch near the end of the
       run and prints per-channel prompt power, code and carrier error
       against truth, lock bits, C/N0 and the latency histogram
   * - ``make open_sky_scenario``
     - Runs the command above with ``SEED`` in place of 7
   * - ``./build/olt_sim --scenario jammer --cw-offset 2.3e6 --pulse-duty 0.05``
     - Runs four C/A channels on band 0 with a CW and pulsed
       interference, notch section 0 adapting and the blanker on, and
       prints the notch frequency every 0.5 ms
   * - ``make latency_target``
     - Runs ``top_all96`` and prints the worst dump-to-update latency
   * - ``make meas_target``
     - Runs ``top_meas_latency`` and prints the epoch-to-memory time
   * - ``make acq_speed``
     - Runs one full GPS C/A search (41 bins, 1 ms x 10) on the
       acquisition unit bench and prints its cycles from the end of the
       capture to done
   * - ``make acq_trials``
     - Runs 20 seeded C/A searches at 40 dB-Hz on the acquisition unit
       bench and counts those within half a chip and 250 Hz of truth
   * - ``make loop_pll_target``
     - Runs the loop engine's unit bench and the model's double-precision
       loop on the same noise at 35 dB-Hz and prints both phase-error
       deviations
   * - ``make tb_selftest``
     - Checks the APB driver, the AXI memory and the watchdog against C++
       stand-ins, without the design
   * - ``make acq_front_trials``
     - Runs ``TRIALS`` cold C/A searches at 40 dB-Hz from seed ``SEED``
       through the model's front end and acquisition grid, without the
       design, and counts those within half a chip and 250 Hz of truth
       (``REQ_THRESH`` overrides the requantizer thresholds)
   * - ``make notch_loss``
     - Measures the correlator SNR loss of adapting notch sections on the
       model's front end (``dv/scripts/notch_loss.cpp`` and
       ``notch_loss.py``): section 0 alone with no tone, from the reset
       phase and from +10 MHz, and both sections from +1 MHz and -1 MHz,
       with no tone and with one CW
   * - ``make jammer_budget``
     - Runs the band-1 scenario of ``top_jammer_band1`` on the model for
       1,000 ms and prints the C/N0 after every front-end stage, at the
       correlator dumps and from the loop engine's windows
       (``dv/scripts/jammer_budget.cpp``). ``BUDGET_ARGS`` sets other
       front-end settings, such as ``--thresh 768``, or ``--clean 1`` for
       the signals alone.
   * - ``make loop_loss``
     - Runs the band-1 channels of ``top_jammer_band1`` on the model with
       the loops closed and open, without interference and then with the
       test's CWs and pulses (``dv/scripts/loop_loss.cpp``), and fails when
       the closed-loop signal loss exceeds the loss that the configured
       loop bandwidths give by more than 0.1 dB (loop engine section of the
       design). ``LOSS_ARGS`` passes other settings, such as ``--fll 0``.
   * - ``make notch_two_tone``
     - Runs the notch cascade's arithmetic in NumPy
       (``dv/scripts/notch_two_tone.py``) on the two-tone case of the
       interface specification, 10 seeds from ``SEED`` for each spacing and
       pair of amplitudes, and applies its limits. It does not run the
       design or the model.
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

The CI suite, ``dv/tests/suite.txt``, holds the unit tests and every
top-level test outside ``make test_long``, with the stimulus of a test drawn from its seed on two seeds.
A test whose stimulus is fixed (the seed changes only the noise, the AXI
ready pattern left at 100 % and the random start state) runs on one seed.
``make test_long`` keeps what does not fit the CI budget: the ``acq_cold``
scenario with eight PRNs, ``top_int_change_ca``, ``top_20ms``,
``top_meas_hold``, seeds 2 and 3 of ``top_jammer_cn0`` and seed 1 of
``top_jammer_band1``, whose seed 2 runs in CI.
``doc/known_issues.rst`` gives the reason for each. The runner starts the
make targets first and then the top-level runs in order of their cycle
limits, longest first, so that the two workers finish close together.

CI runs ``.ci/run``, which calls ``make lint``, ``elab``, ``test``,
``coverage``, ``formal`` and ``mutants`` in turn with ``COVERAGE=1``,
``TEST_JOBS=2``, ``MUTANT_JOBS=2`` and ``SIM_THREADS=1``, so the top-level
tests run once, on the coverage build, and ``make coverage`` reports on
their data. ``make test`` also writes ``build/test_results.json``, which
lists every run with its result and a hash of the sources. ``make mutants``
reads it to skip the clean run of a test that already passed on the same
sources, and reads the coverage data of the tracking cases to run each
tracking mutant only against the cases that execute its line (see
``dv/mutants/README.rst``). ``make formal`` reads the runs of ``test-dma``
and ``platform_test`` from it, whose benches carry the formal checkers.

Gate-level test
---------------

``top_track`` takes 1,456,354 cycles, because its C/A channel integrates for
1 ms and its epoch comes 2 ms after the start. A cycle of the netlist of
``make gates_reduced`` costs far more than a cycle of the RTL, so
``top_gate_path`` takes the same path through the block in about 21,000
cycles (20,896 to 22,255 on seeds 1 to 12). It runs in CI on the RTL at full size, and on the reduced netlist
with ``make gates_path_reduced``.

The test uses channels 0, 5 and 11, which every build has, with both loops
in hardware mode. The codes run at 10.23 Mcps, so that an integration lasts
246 to 364 frames.

.. list-table::
   :header-rows: 1
   :widths: 12 10 46 12 20

   * - Channel
     - Band
     - Code and spacing
     - ``INT_LEN``
     - Signal
   * - 0
     - 0
     - 63-chip memory code with BOC(1,1), spacing 1
     - 1
     - Satellite at 60 dB-Hz
   * - 5
     - 1
     - 41-chip memory code with a 10-bit secondary code, spacing 2
     - 2
     - Satellite at 60 dB-Hz
   * - 11
     - 0
     - 31-chip code of a 5-stage and a 4-stage LFSR, spacing 3
     - 3
     - Noise and the other band-0 signal only

Each channel starts 300 frames after the time base and ends its first
integration at its first code epoch. Between its second and third dumps the
test arms both loops to firmware mode without loading a rate. The epoch
comes 110 frames after the last of the second dumps, so every channel has
merged at least one update that its loops acted on. The run ends once every
channel has dumped four times and the epoch's record has had 4,800 cycles to
reach memory.

The test fails unless all of the following hold:

* Every dump record and the measurement record read from the rings equal
  the model. Each channel has at least four dump records, the first with
  its first bit set and the fourth in firmware mode for both loops.
* The fourth dump of each channel reports the rates of the third dump's
  update, and these differ from the start rates in at least one loop. The
  loops move the rates by a few hertz, which changes no correlation of an
  integration this short, so the fourth dump is where you see that the
  NCOs ran on the loop's words.
* The measurement entry of each channel carries the rates of the last update
  merged by the epoch (counted from the merge probe), and the code phase of
  channels 0 and 5 is within half a chip of the generator's truth.
* The dump-to-update latency is at most 1,200 cycles and ``LATENCY_MAX``
  agrees, the measurement record is in memory within 4,800 cycles of the
  epoch, and ``DROP_COUNT`` of both rings and ``LOOP_DROP_COUNT`` read zero.

Unlike ``top_track``, the test runs no C/A code and no 1 ms integration.
Neither test has enough dumps for a lock flag or a C/N0 estimate to be set.
The test was run against two altered copies of the harness, whose model
applied the updates two frames late or did not apply their rates. It
failed on the measurement entries with both, and with the second also on
the fourth dumps. Neither copy is kept in the repository.

You run it with these commands, the second and third at the reduced size
on the RTL:

::

   make test T=top_gate_path SEED=3
   make BUILD=build/reduced SIM_PARAMS="Lanes=1 Cells=64" sim
   build/reduced/olt_sim --test top_gate_path --seed 3
   make gates_path_reduced

``make gates_path_reduced`` synthesizes the reduced netlist if it is
missing, builds the harness on it with the options of ``make
gates_track_reduced`` (``GATES_REDUCED_ARGS``) and runs ``top_gate_path``
with ``GATES_SEED`` (3), stopped after ``GATES_TRACK_LIMIT`` seconds. The
reduced RTL run prints the same lines as the full-size one apart from the
speed line, on seeds 1 and 3.

The CPU times below are user times under ``/usr/bin/time`` of the command
that the make target runs, on a machine shared with other builds (load
average 14 to 20).

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Run
     - Cycles
     - CPU time
   * - ``top_track`` seed 3, RTL, ``make test T=top_track SEED=3``
     - 1,456,354
     - 9.3 s
   * - ``top_track`` seed 3, reduced RTL, ``make top_track_reduced SEED=3``
     - 1,456,354
     - 4.4 s
   * - ``top_gate_path`` seed 3, RTL, ``make test T=top_gate_path SEED=3``
     - 21,086
     - 0.18 to 0.23 s
   * - ``top_gate_path`` seed 3, reduced RTL, ``build/reduced/olt_sim``
       built as above
     - 21,086
     - 0.09 to 0.10 s
   * - Harness build on the reduced netlist, ``make gates_path_reduced``
     - None
     - 520 s elapsed, 2.6 GB
   * - ``top_gate_path`` seed 3, reduced netlist, ``make gates_path_reduced``
     - 21,086
     - 3.6 s elapsed
   * - ``top_track`` seed 3, reduced netlist, ``make gates_track_reduced``
     - 1,456,354
     - 229 s elapsed

Harness speed
-------------

A profile of ``top_track`` seed 3 (``perf record`` on the plain build,
1,456,354 cycles) puts about 96 % of the time in the verilated design and
the Verilator runtime. One combinational function, the stage logic of the
loop engine's pipeline (``olt_loop_filter``, ``olt_lock_cn0`` and the
discriminators), takes 47 %, because Verilator evaluates it every cycle
whether or not a dump is in the pipeline. Sampling the assertion operands takes 12 % and the sequential
blocks most of the rest. The harness, the reference model and the signal
generator take about 3 % together, because they already do their work once
per sample or per record (ring draining, the reference model and the
acquisition bench's front end), so per-cycle work in the harness is not
where the time goes.

The loop engine's pipeline now runs on a gated clock with its stage logic in
the clocked blocks (design guide, section "Loop engine", Clock gate), so
Verilator evaluates that logic only while a dump is in the pipeline. The
plain builds before and after the gate were run side by side under
``/usr/bin/time`` with the command that ``make test T=<test> SEED=<seed>``
runs. The machine was shared with other builds and a layout run (load
average 21 to 36 on 8 cores), so the wall times follow the load more than
the design and only the CPU times are compared. Where a test was run twice,
both runs are given.

.. list-table::
   :header-rows: 1
   :widths: 26 14 30 30

   * - Test
     - Cycles
     - CPU time before and after
     - Wall time before and after
   * - ``top_track`` seed 3
     - 1,456,354
     - 53.3 s, 36.0 s; 22.5 s, 13.5 s
     - 159 s, 145 s; 119 s, 53 s
   * - ``top_all96`` seed 1
     - 1,486,269
     - 53.8 s, 61.4 s; 43.8 s, 31.2 s
     - 146 s, 161 s; 181 s, 78 s
   * - ``top_e1_track`` seed 1
     - 7,741,869
     - 350 s; 208 s
     - 1,406 s; 731 s
   * - ``top_int_change`` seed 1
     - 3,236,433
     - 95.5 s; 37.3 s
     - 191 s; 184 s
   * - ``top_fw_loops`` seed 1
     - 3,380,381
     - 90.9 s; 45.8 s
     - 181 s; 232 s

Each pair ended on the same cycle, printed the same log apart from the run
time, and matched the model on every dump and measurement record.

The harness evaluates the design twice per cycle: with the new inputs and
the clock low, then at the rising edge. Nothing in the design acts on the
falling edge, and every evaluation samples all assertion operands, so the
clock falls together with the next inputs rather than in an evaluation of
its own. In a profile of the same run, the loop engine's share rose from
46.8 % to 49.9 %, which points to about 6 % less CPU time. Four pairs of
runs side by side on a shared machine (``olt_sim --test top_track --seed
3``, old and new plain builds) took 131.6 s and 129.4 s of CPU time in all,
2 % less, with pairs ranging from 15 % faster to 7 % slower. The 83
top-level runs that the CI suite then held passed on the coverage build
with this change, each ending on the same cycle as before, and their merged coverage
(``make coverage COVERAGE=1``) gave the same line, branch and cover-point
figures.

The design and the harness are compiled at ``-O2`` (``OPT_FAST``), the
Verilator runtime at ``-O2`` (``OPT_GLOBAL``) and the run-once code at
``-O0`` (``OPT_SLOW``). No level goes in ``CFLAGS``, which Verilator's
makefile places after ``OPT_SLOW``. In the coverage build the run-once code
holds the table of 12,732 coverage points in one function, which took GCC
more than six minutes at ``-O2``. ``--x-assign unique`` and ``--x-initial
unique`` stay, because the random start state of every test depends on
them. ``SIM_THREADS`` sets Verilator's ``--threads``. Two threads help only
where a core is free beside each test job, so CI, with two jobs on two
cores, builds with one.

Idle logic
~~~~~~~~~~

To find logic that is evaluated while it has no work, ``top_track`` seed 3
and ``acq_multi_dwell`` seed 1 were profiled with ``perf record`` on a plain
build compiled with ``-g``. Each sample was charged to the RTL instance
named by the variables on its line of the generated code. The shares of the
CPU time, with the clock gates of the loop engine, lanes, peak logic,
snapshot read side and DMA engines in place and before the notch filter
clock, were:

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Part
     - ``top_track`` seed 3
     - ``acq_multi_dwell`` seed 1
   * - Sampling the operands of the concurrent assertions
     - 29.2 %
     - 25.6 %
   * - ``olt_ctx`` outside the lanes (fetch, dump queue, shadow, hand-off,
       flags, measurement latch, frame line)
     - 18.8 %
     - 16.0 %
   * - Lanes 1 to 7, which hold no channel, and their ports
     - 9.1 %
     - 7.4 %
   * - Harness, reference model and Verilator runtime
     - 9.2 %
     - 19.6 %
   * - Lane 0
     - 7.0 %
     - 2.1 %
   * - Both front ends
     - 5.9 %
     - 5.4 %
   * - Acquisition (``olt_acq`` with its buffer and peak logic)
     - 5.7 %
     - 10.2 %
   * - DMA, time base, loop engine and the rest
     - 15.4 %
     - 14.2 %

The largest share, the sampling of assertion operands, is taken in every
evaluation whatever the clocks do. Half of it is the lanes' operands, among
them the model arrays of ``olt_lane_check``, and about a quarter is the
copying of wide vectors such as the loop engine's stage registers for
``gate_hold_*_a``. The idle lanes' own share is the read stage, the channel
state and the slot line, which the lane clock keeps on the free-running
clock (design guide, section "Tracking engine", Lane clock). Of the front
ends, the four notch sections took 3.3 % and 3.1 %, although every test but
the notch and jammer tests leaves them disabled. Their filter now has a
clock of its own (design guide, section "Front end", Filter clock). The
resampler and capture writer of ``olt_acqbuf`` are not gated outside a
capture, because the start of a capture and the hand-off depend on the
resampler's phase since the last soft reset. The acquisition sequencer,
registers and replica generator took 2.4 % of the tracking test together,
and the histogram and requantizer of each band about 0.3 %, which is too
little for a gate of their own.

In a profile of the gated build, made before ``FilterHeld_A`` was narrowed
to the step sequence and ``k``, the four sections took 2.4 % and 2.3 %. The
rest is their coefficient pipeline, output register and phase, which stay on
the free-running clock, so the gate saves about 1 % of the CPU time of these
tests. The builds before and after the notch filter clock were run side by
side under ``/usr/bin/time`` (``olt_sim --test <test> --seed <seed>``, load
average 13 to 17 on 8 cores):

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Test
     - CPU time before
     - CPU time after
   * - ``top_track`` seed 3, 1,456,354 cycles, three pairs
     - 13.3 s, 14.7 s, 12.6 s
     - 14.3 s, 12.3 s, 12.5 s
   * - ``acq_multi_dwell`` seed 1, 3,584,359 cycles, two pairs
     - 42.5 s, 37.0 s
     - 40.1 s, 33.1 s

The pairs range from 8 % slower to 17 % faster, so the load of the shared
machine hides a 1 % saving. Each pair printed the same log apart from the
run time and the names of temporary files.

Measured figures
----------------

The dump-to-update latency is measured as the specification defines it:
from the read stage of an integration's last sample (frame ``n``, from the
dump record) to the read stage of the first sample processed with the
update's rates, which is the frame after the merge (``m + 1``, from the
merge probe). Both read stages are in the same slot, so the figure is
``12 (m + 1 - n)`` cycles. The measurement figure runs from the band-0
strobe of the epoch frame to the last write response of the record. Every
figure in the table was measured on the present design and model, and each
but the CI time is also quoted in the README.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Limit
     - Make target and result
   * - Dump to update, 96 channels dumping in one sample
     - 1,200 cycles
     - ``make latency_target``: 840 cycles (70 frames), equal to
       ``LATENCY_MAX``
   * - Measurement record in memory after the epoch, 200-cycle latency
     - 4,800 cycles
     - ``make meas_target``: 906 cycles
   * - Full GPS C/A search, 2,046 phases x 41 bins, 1 ms x 10
     - 1,920,000 cycles (4 ms)
     - ``make acq_speed``: 1,724,737 cycles from the end of the capture to
       done (``SEARCH_CYCLES`` 1,723,191)
   * - C/A searches at 40 dB-Hz within half a chip and 250 Hz
     - 19 of 20
     - ``make acq_trials``: 20 of 20, largest errors 0.22 chip and 180 Hz
   * - Cold C/A searches at 40 dB-Hz through the front end, on the model
     - 19 of 20
     - ``make acq_front_trials SEED=1 TRIALS=180``: 178 of 180
   * - Fixed-point PLL phase-error deviation at 35 dB-Hz against double
       precision
     - within 5 %
     - ``make loop_pll_target``: 4.4097 against 4.4100 degrees
   * - Wall time of CI
     - Aimed at half an hour
     - ``.ci/run`` on the CI machine: passed in 30 min 49 s (1,849 s), on
       the sources before ``axi_ready_after_valid`` joined the suite

CI time
-------

CI runs every stage on two jobs whatever the machine, so its wall time is
about the same on two cores as on more. The last CI run passed ``.ci/run``
in 30 min 49 s (1,849 s) on the CI machine, 49 s over the half hour that CI
aims at. Its stage times are not given here. ``axi_ready_after_valid``
joined the suite after that run. Its two runs took 0.3 s each under
``make test T=axi_ready_after_valid`` (1.1 s and 0.5 s for the whole
``make`` call), and the self-test cases added beside it run in
``tb_selftest``.

Before it, ``taskset -c 0,1 .ci/run`` in a clean clone on the present RTL
and the CI suite of then (113 runs, 104 of them top-level), beside layouts
and builds on the other six cores, took 49 min 9 s. Lint, elab, all 113 test runs,
coverage (see Coverage) and the 106 properties that ``make formal`` then
held passed, and its mutant stage failed on three rows whose lines had
moved. With the rows moved, ``make mutants`` passed alone (25 killed, 4
proved equivalent, 1 waived).

The stage times below come from two earlier runs of ``taskset -c 0,1
.ci/run`` in a clean clone with an empty ``HOME``, on older sources. During
the 45-minute run the other six cores ran two layouts in their detailed
routing (``make pnr PNR_UNITS=olt_dfe`` and ``olt_dma``), and during the
run before a full synthesis and a layout, so cores 0 and 1 shared the
machine with them. The stage times are read from the times of the files
that each stage writes. Run and property counts in this section are those
of the sources of each run. The present ``make formal`` holds 121
properties (formal proofs section of the design).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stage
     - Wall time, 45-minute run
     - Wall time, the run before
   * - Set-up, ``make lint``, ``make elab`` and the coverage build of the
       harness
     - 4 min 12 s
     - 5 min 43 s
   * - ``make test`` (108 runs on two workers) and ``make coverage``
     - 27 min 28 s
     - 39 min 37 s
   * - ``make formal`` (104 properties and the checker runs)
     - 4 min 50 s
     - 17 min 26 s
   * - ``make mutants``, 30 rows on two workers
     - 8 min 44 s
     - 12 min 37 s
   * - Whole run
     - 45 min 14 s, every stage passed (the README's command alone
       2,696 s)
     - 75 min 23 s, passed (the mutant stage in its second run)

Part of the difference between the two runs is load. Five changes shorten
the stages without removing a check:

* The hold checks of the loop engine's clock gate and the lane checks
  assert one-bit signals that hold the same expressions, instead of
  ``$stable`` of whole stage registers and compares that index the check's
  arrays. Verilator samples the operands of every concurrent assertion on
  every evaluation, and it now copies about 3 kB each time instead of
  19 kB. ``top_track`` seed 3 and ``top_restart`` seed 1 take 18 to 40 %
  less CPU time (paired runs on a loaded machine).
* Twelve top-level tests end once their checks are done (see the tests'
  rows below), which cuts about 6 million of the 149 million cycles of the
  top-level runs.
* The slow proof tasks with several assertions combine them into one
  output for ``abc pdr``, and the code SRAM data proof uses ``abc bmc3`` at
  the same 24-cycle depth (see Formal and mutant stages).
* The formal checkers of the DMA and platform benches are built into the
  benches that ``make test`` runs, and ``make formal`` reads their results
  from ``build/test_results.json``.
* Each disabled notch section stops its filter clock. Its effect on the run
  time is about 1 %.

The test stage took 61 % of the 45-minute run, and in it
``top_e1_track`` and ``top_cn0_first``, which need their full C/N0
windows, were the two longest runs.

The ten longest runs of ``make test`` in an earlier run (71 min 6 s) took
a third of the test stage, and every one is a top-level test that tracks for several
milliseconds of signal:

.. list-table::
   :header-rows: 1
   :widths: 40 10 25 25

   * - Test
     - Seed
     - Cycles
     - Seconds
   * - ``top_e1_track``
     - 1
     - 7,741,869
     - 389.5
   * - ``top_restart``
     - 1
     - 5,305,861
     - 142.7
   * - ``top_restart``
     - 2
     - 5,305,864
     - 134.5
   * - ``acq_handoff_spacing``
     - 1
     - 3,328,853
     - 125.0
   * - ``acq_handoff_spacing``
     - 2
     - 3,328,853
     - 118.1
   * - ``top_mixed_ownership``
     - 1
     - 3,621,067
     - 115.2
   * - ``top_mixed_ownership``
     - 2
     - 3,621,064
     - 114.3
   * - ``top_fw_loops``
     - 2
     - 3,380,381
     - 110.4
   * - ``top_spacing``
     - 1
     - 2,894,168
     - 106.5
   * - ``acq_multi_dwell``
     - 1
     - 3,584,359
     - 103.4

The runs together took 4,122 s on two workers that finished within a few
seconds of each other, so the order of the list gains nothing more. The
harness runs at 20,000 to 46,000 cycles per second, slowest with all 96
channels tracking.

Three changes since that run shorten the stages without changing a check.
The stage figures below were measured with ``taskset -c 0,1`` on a machine
whose other cores, and at times cores 0 and 1 as well, were loaded by other
builds and runs, so the CPU times are the fairer comparison.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Stage and command
     - Before
     - After
   * - ``make lint``
     - 11 s
     - unchanged
   * - ``make elab``
     - 54 s
     - unchanged
   * - ``make sim_coverage`` in a clean tree, compiler cache off
     - 10 min 55 s (681 s CPU)
     - 4 min 27 s (219 s CPU)
   * - ``make sim`` in a clean tree, compiler cache off
     - 2 min 54 s (230 s CPU)
     - 177 s CPU (the wall time, 11 min 18 s, was taken with the proofs
       sharing the two cores)
   * - ``make test`` and ``make coverage``, CPU time of the top-level runs
     - 100 %
     - about 94 % from the ``perf record`` shares of ``top_track`` seed 3,
       98 % in four paired runs (see Harness speed)
   * - ``make formal``, proofs
     - 718 s, the sum over the proof files of each file's longest task in
       the CI run
     - 15 min 32 s (653 s CPU) on the loaded machine, 89 properties, none
       failing; about 460 s when the task times of the CI run are scheduled
       on two workers, longest first

The coverage build is faster because its run-once code is now compiled at
``-O0`` (see Harness speed). ``make formal`` now runs every task of every
proof file on one pool of two workers, the longest first, instead of one
file at a time with its own tasks side by side, which left a core idle
behind every file's longest task. The engines, depths and properties are
unchanged. The after figure is from ``taskset -c 0,1 make formal_proofs``
on the loaded machine, where single tasks took up to seven times as long as
in the CI run (``olt_acq_replica:primed`` 490 s against 71 s), so it is not a
fair comparison. An earlier run under heavier load was starved of CPU time,
and two proofs reached their 600 s limit. ``make mutants`` is unchanged.

These changes were not timed in a whole ``.ci/run`` of their own. The
whole runs above came later. The runs of
``make test_long`` stay outside CI, because they hold about 98 million
cycles, and ``acq_cold`` alone, about 56 million cycles in one run, would
keep one worker busy for more than 20 minutes at the harness's speed.

Each mutant copy is elaborated with slang, as ``make lint`` reads it, before
it is built. This adds 0.1 to 0.4 s to a row, against 14 to 361 s for its
build and test. The tracking share was run again with this step
(``make mutants UNITS=track MUTANT_JOBS=2`` on six cores shared with other
jobs) and took 14 min 41 s: about 2.5 minutes for the clean run of
``track_test`` and 144 s per row on average. Seven of its nine rows were
killed, and rows 32 and 37 passed the test. Row 32 was then proved
equivalent by eqy in about 8 minutes (``python3
dv/mutants/eqy/run_eqy.py --id 32 --depth 1 --sat-timeout 20``), and row 37
is now waived. On a loaded machine that sat limit proved too short, so the
proof now gives sat 120 s per partition. The whole ``make mutants`` stage
was not timed with this step alone. The whole runs of ``.ci/run`` above
came later and include it.

Reusing the test stage
~~~~~~~~~~~~~~~~~~~~~~

In the run above, ``make mutants`` repeated work that ``make test`` had
already done, and its tracking rows each ran all eight cases of
``track_test`` to the end. The mutant stage now reuses the test stage in
three ways, and no test, proof or mutant leaves CI:

- The clean run of a test is skipped when the record of ``make test``
  (``build/test_results.json``) shows that every run of the test passed on
  the same sources. In CI this removes the clean copy of the tree, a plain
  harness build and the eight tracking cases, and the build and run of the
  five unit testbenches.
- A tracking row runs only the cases whose coverage data from ``make test
  COVERAGE=1`` does not show its line unexecuted, fastest first.
- Each case runs with ``--stop-on-error``, so the harness ends it at the
  first failed check. A row is still judged by the test's own messages, and
  only the cycle watchdog or a check can kill it.

The test and coverage stages are unchanged. The dump queue gained two proof
tasks, ``olt_dump_queue:small`` and ``olt_dump_queue:cover`` (see the formal
proofs in the design documents).

These changes were measured in a copy of the sources made with ``git
archive`` while the machine ran other builds, layouts and proofs, with a load
average of 25 to 32 on its 8 cores. Cores 6 and 7, which every timed command
was bound to with ``taskset -c 6,7``, were shared with those jobs, so every
wall time below is inflated by that load, and the CPU time is the fairer
figure. The compiler cache (``CCACHE_DIR``) was one that other builds of
the same sources had already filled, while CI starts with an empty one.

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - Command
     - Wall time
     - CPU time
   * - ``make lint``
     - 19 to 45 s
     - not taken
   * - ``make elab``
     - 250 s and 600 s (54 s in the 71-minute run)
     - not taken
   * - ``make sim_coverage`` (inside ``make test COVERAGE=1``)
     - 389 s
     - not taken
   * - ``python3 dv/run_tests.py --suite`` with the eight tracking cases,
       ``COVERAGE=1``
     - 366 s
     - 201 s
   * - ``python3 dv/run_tests.py --suite`` with the five unit tests that
       mutant rows name (``taskset -c 4,5``)
     - 611 s
     - 340 s
   * - ``make mutants UNITS=track MUTANT_JOBS=2``, with the record of the
       tracking cases
     - 22 min 48 s, 7 killed, row 32 equivalent, row 37 waived
     - 919 s
   * - ``python3 dv/formal/run_formal.py olt_dump_queue`` (all three tasks
       on two workers)
     - 321 s (``bmc``), 229 s (``small``), 20 s (``cover``)
     - not taken

The tracking rows, in the new scheme:

.. list-table::
   :header-rows: 1
   :widths: 10 30 20 20 20

   * - Row
     - Cases run
     - Build
     - Run
     - Result
   * - 23
     - 2 of 8 reach the line, the second kills it
     - 57 s
     - 65 s
     - Killed
   * - 24
     - 8 of 8, the fifth kills it
     - 56 s
     - 25 s
     - Killed
   * - 25
     - 8 of 8, the first kills it at cycle 722
     - 32 s
     - 1 s
     - Killed
   * - 28
     - 8 of 8, the first kills it
     - 93 s
     - 1 s
     - Killed
   * - 29
     - 8 of 8, the first kills it
     - 167 s
     - 2 s
     - Killed
   * - 30
     - 8, no point holds its line, the fourth kills it
     - 40 s
     - 21 s
     - Killed
   * - 32
     - 8 of 8, all passed
     - 86 s
     - 458 s
     - Equivalent
   * - 36
     - 8 of 8, the first kills it at cycle 118
     - 316 s
     - 1 s
     - Killed
   * - 37
     - 8 of 8, all passed
     - 526 s
     - 231 s
     - Waived

The build of the mutated harness now takes most of a killed row. It varies
from 32 s to 526 s with how much of the generated code the compiler cache
still holds and with the load. The two survivors run every case to the end,
as before.

The old scheme was run on the same rows for comparison, in a copy of the
tree before these changes (``make mutants UNITS=track MUTANT_JOBS=2`` under
``taskset -c 4,5``, at the same load). Its builds found in the compiler
cache the objects that the run above had just compiled, so they took 19 to
39 s each, and the stage totals favour it. The run time, without the
builds, compares fairly:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Tracking share
     - Before (clean run and all cases)
     - After
   * - Clean run of ``track_test``
     - 34 s build, 463 s run
     - none
   * - Runs of the nine rows
     - 1,058 s (row 23 311 s, row 30 191 s, rows 32 and 37 500 s)
     - 805 s (row 23 65 s, row 30 21 s, rows 32 and 37 689 s)
   * - Whole share, wall and CPU
     - 19 min 58 s, 742 s CPU, with a warm cache
     - 22 min 48 s, 919 s CPU, with a cold cache for the mutants

Run time fell from 1,521 s to 805 s. The rows that are killed now cost
little more than their build, and the two survivors, which must run every
case, take most of what is left. In CI the compiler cache starts empty, so
the old scheme also paid for the clean harness build there, which this
comparison does not show.

The unit share (``make mutants UNITS="dma dfe platform loop acq"
MUTANT_JOBS=2``, ``taskset -c 6,7``) took 23 min 9 s and 1,295 s of CPU time
with the record of the five unit tests, and killed 18 rows, with rows 5, 11
and 13 proved equivalent. It ran no clean run, and the clean runs it skipped
took 611 s (340 s of CPU time) when run as a suite. Row 33 alone took 590 s
of run time, because ``acq_test`` ran all ten of its cases after the first
failed. ``acq_test`` now ends at its first failing case under the mutant
runner (``ACQ_ARGS=--stop-on-error``), and row 33 then took 80 s of run
time and was killed by the second case (``make mutants UNITS=acq
MUTANT_IDS=33``, ``taskset -c 6,7``). Rows 18, 22 and 34 ran 171 to 200 s
each in the unit share and were not run again with this change.

Stage times before and after, each with the command and load it was
measured under:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Stage
     - Before: ``taskset -c 6,7 .ci/run`` in a clean clone, other cores
       loaded by synthesis and layout
     - After: commands above, load average 25 to 32 on 8 cores
   * - Set-up, ``make lint``, ``make elab`` and the coverage build
     - 3 min 9 s
     - 45 s, 600 s and 389 s, inflated by the load
   * - ``make test`` and ``make coverage``
     - 36 min 0 s
     - Unchanged, not measured again
   * - ``make formal``
     - 8 min 54 s
     - Two more dump queue tasks of 229 s and 20 s under load, not
       measured as a stage
   * - ``make mutants``
     - 24 min 48 s
     - Tracking share 22 min 48 s and unit share 23 min 9 s, run one after
       the other under load
   * - Whole run
     - 71 min 6 s, passed
     - Not measured

These changes were not timed in a whole ``.ci/run`` of their own, and no
stage was measured on idle cores. The test stage, which holds half of the
71 minutes, is unchanged by them, and no test was shortened. To see what
the idle clock gates of the loop engine, peak logic, snapshot read side and
DMA engines leave of it, a plain harness was built from the sources of that
time with those clock gates added (``make sim``) and run beside the harness
without them, one run on each of cores 4 and 5 and then with the cores
swapped (``olt_sim --test top_track --seed 3``, 1,456,354 cycles in both,
load average about 17):

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Harness
     - CPU time, first pair
     - CPU time, second pair
   * - Without the clock gates
     - 37.0 s
     - 46.8 s
   * - With the clock gates
     - 16.0 s
     - 19.8 s

The gated design took about 43 % of the CPU time of the design without
the gates in this tracking test. One pair of ``olt_sim --test acq_multi_dwell --seed 1``
(3,584,359 cycles in both, cores 4 and 5) took 59.1 s of CPU time with the
gates and 101.0 s without, 58 %. The other tests were not timed, so the
saving over the whole test stage is not known.

Formal and mutant stages
~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` spends nearly all of its time in a few ``pdr`` tasks and,
before the change below, in building and running the DMA and platform
testbenches a second time. Each proof task was timed from its SymbiYosys
log (``build/formal/<file>_<task>/logfile.txt``, process time), and the
whole stage with ``/usr/bin/time``, on two workers while layout runs kept
the machine at a load average of 17 to 22 on 8 cores. Under that load the
same task with the same engine varied by up to 70 % between runs (the APB
window task took 88 s and 149 s), so only large differences count. The
CPU times of the tasks whose engine changed, after from the passing run
in the last table:

.. list-table::
   :header-rows: 1
   :widths: 34 26 20 20

   * - Task
     - Engine, before and after
     - CPU time before
     - CPU time after
   * - ``olt_dma_axi:response`` (12 assertions)
     - ``abc pdr``, ``abc orpos; pdr``
     - 226 s
     - 58 s
   * - ``olt_dma_axi:write`` (12 assertions)
     - ``abc pdr``, ``abc orpos; pdr``
     - 121 s
     - 49 s
   * - ``olt_handoff:prove`` (17 assertions)
     - ``abc pdr``, ``abc orpos; pdr``
     - 64 s
     - 37 s
   * - ``olt_codemem:data`` (24 cycles)
     - ``smtbmc bitwuzla``, ``abc bmc3``
     - 67 s
     - 14 s
   * - Seven small ``pdr`` tasks
     - ``abc pdr``, ``abc orpos; pdr``
     - 46 s
     - 48 s

The properties, the depths of the bounded proofs and the unbounded modes
are unchanged (see the formal proofs in the design documents, Engines).
``pdr`` on several outputs works through them one at a time with a time
limit on each and restarts, which on the AXI response task cost 958,254
SAT calls against 348,006 for the same proof with the outputs ORed
together (``yosys-abc`` on the task's model with the command that
SymbiYosys runs). A failing assertion is still named, because SymbiYosys
replays the trace on the whole model. A run on a copy of the requantizer
harness with a deliberate test bug reported ``rq_range_a`` failed at
step 3.

The DMA and platform testbenches are now built with their checkers by
``make test`` itself, and ``formal_unit_sva`` reads their runs from
``build/test_results.json``. A run counts only if the record was made on
the present sources, including the four checker files that the benches
bind in, and shows ``test-dma`` and ``platform_test`` passed at
``FORMAL_SEED``. A missing or stale record fails the step. The platform
testbench now runs at the seed of ``make`` (``+verilator+seed``), where it
used to run at Verilator's default seed, and it is built by a make rule, so
a mutant row's build step and run step no longer call Verilator twice.
``test-dma`` passed seeds 1 and 2 with the checkers, ``large_ring``
included, and ``platform_test`` passed seed 1 (``python3 dv/run_tests.py``
with a suite of these two targets). The checkers make the platform run
about ten times slower: it took 153 s of CPU time with them and 15.6 s
without (the bench of the tree before the change, run alone). The test
stage therefore grows by about 140 s of CPU time, against about 270 s that
``formal_unit_sva`` no longer spends on building and running that bench
and the DMA bench.

Tried and left as they were:

- The replica and APB window tasks hold one assertion each. ``pdr`` with
  structural flop priorities (``-y``) took 167 s of CPU time on
  ``olt_acq_replica:keep`` (118 and 120 s without) and 186 s on
  ``olt_apb_code:prove`` (88 to 149 s without). With CTG handling
  (``-c``) ``olt_acq_replica:primed`` took 179 s (59 to 202 s without).
  Without the anytime schedule ``primed`` had not finished after 194 s.
- ``btor btormc`` on ``olt_dump_queue:bmc`` had reached depth 6 of 12
  after 3 minutes, against 44 s for ``abc bmc3`` to depth 12.
- Elaborating a task takes 1 s, and 8 s for the hand-off, so the tasks of
  one file still elaborate on their own.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Before
     - After
   * - ``formal_proofs``, 104 properties
     - about 14 min 20 s, 1,045 s CPU (sum over the tasks), all passed
     - about 5 min 30 s, 564 s CPU (sum over the tasks), all passed
   * - ``formal_unit_sva``, 10 checks
     - 4 min 53 s, 294 s CPU, in a copy of the tree with an empty
       compiler cache, all passed
     - 12 s, 15 s CPU, all passed (the hand-off bench, whose build took
       20 s with an empty cache)
   * - ``make formal``
     - not run as one command, the two steps add up to about 19 minutes
       and 1,339 s CPU
     - 5 min 43 s, 602 s CPU, all passed

The first full run of ``make formal`` on the new engines failed:
``olt_acq_replica:keep``, whose engine is unchanged, reached its 600 s limit
at a load average of about 18, where the run before took 181 s and the next
two runs 82 s and 129 s. ``pdr`` restarts its schedule on wall-clock time
limits, so the work it does grows with the load. The run was repeated and
passed as above. The same can happen in CI on a loaded machine.

The replica proofs now run at code lengths of 256 to 287 chips, as one task
that ORs both assertions and runs ``pdr`` without the anytime schedule (see
the formal proofs in the design documents). It took 82 s of CPU time in
two runs, against 118 to 120 s for ``keep`` and 59 to 202 s for ``primed``
at the full range of lengths (see the list of tries above), and without the
anytime schedule its work does not grow with the load. At a load average of
about 20 on 8 cores the earlier ``keep`` task reached its 600 s limit, and
so did ``primed`` at the reduced range with its anytime schedule, although
it took 51 s of CPU time alone. ``python3 dv/formal/run_formal.py
olt_acq_replica`` passed the single task in 186 s of wall time on the same
loaded machine. A later whole ``make formal FORMAL_OWN_RUNS=1`` passed
all 121 properties of ``formal_proofs`` and the 10 checks of
``formal_unit_sva`` (formal proofs section of the design).

``make mutants UNITS="dma platform" MUTANT_JOBS=2`` ran the six DMA and
platform rows against the benches with the checkers, with the record of
``test-dma`` and ``platform_test``, and killed all six as before (47 s with
the shared compiler cache already holding the unmutated objects). Each was
killed by an assertion of the RTL or by the test's own check, not by a
bound checker.

Test plan
---------

The status column gives a run of each test against the design, with the
seed used, and the suite column says whether the test runs in CI
(``dv/tests/suite.txt``) or in ``make test_long``
(``dv/tests/suite_long.txt``). Every CI test also passed on all of its
seeds in the last CI run (see Status). Every record read from memory in
these runs is compared with the model, so a pass includes that comparison.

.. list-table::
   :header-rows: 1
   :widths: 20 40 12 28

   * - Test
     - What it checks
     - Suite
     - Status
   * - ``tb_selftest``
     - APB driver, AXI memory checks (each rule fires on a faulty manager),
       error injection, the ready-after-valid mode (legal bursts complete,
       no ready rises without its valid, a manager that waits for
       ``WREADY`` stalls) and watchdog, without the design
     - CI
     - Pass, seeds 1 and 2
   * - ``regs_reset``
     - Reset value of every register that has one: global, time base,
       PPS and time mark, ring indices and status, channel vectors, every
       mapped descriptor word of all 96 channels (``CH_CTRL``, the start
       and the update group, 2,304 words), front-end registers of both
       bands against the model's front end, acquisition registers.
       Read-write registers with reserved bits, descriptor words written
       with legal random values and read back, the hand-off update and
       loop words (``HO_UPD``, ``HO_LOOP_CFG0`` to ``HO_LOOP_CFG6``) written
       and read back, the code SRAM window.
     - CI
     - Pass, seeds 1 and 2 (13,699 cycles)
   * - ``regs_refused``
     - ``PSLVERR`` and no state change for unmapped addresses, read-only
       registers, partial strobes, epoch period range, locked epoch and ring
       registers, ``RD_IDX`` range, ``INT_LEN`` and ``SPACING`` ranges, the
       same 20 ``INT_LEN``, ``SPACING`` and ``CODE_MS`` cases on ``HO_UPD``
       and ``UPD_CTRL`` with the outcome from the model (14 refused, up to
       ``CODE_MS x INT_LEN`` of 20 taken), arm on an idle channel, pooled
       channels (each descriptor word written with a known value before the
       refused write)
     - CI
     - Pass, seed 1. An earlier form of ``HO_UPD`` took ``CODE_MS`` 21 and
       31 with ``INT_LEN`` 1; it was fixed.
   * - ``regs_w1c``
     - A write of one to ``IRQ_STATUS.SLIP`` swept cycle by cycle across a
       new slip: exactly one offset leaves the bit set with ``irq_o`` never
       falling, earlier offsets show a dip and later ones clear it. No slip
       is lost.
     - CI
     - Pass, seed 1
   * - ``regs_byte_offsets``
     - Every register of 0x000 to 0x7FF read with ``paddr_i`` bits 1:0 at 1,
       2 and 3 must answer without ``PSLVERR`` and with the value of the
       aligned read just before it, first after reset and again with the
       read-write registers written. Each read-write register written at
       bits 1:0 of 1 to 3 must read back as the aligned write of the same
       value. The mapped descriptor words of one channel and two code SRAM
       words are read the same way, and one of each is written at every
       byte offset. A channel then tracks a 511-chip memory code, and after each
       of six dumps ``LATENCY_MAX`` is read at one byte offset (all four in
       turn), where it must give the merge latency from the probe, and
       again at the next offset, where the read-clear must give 0.
     - CI
     - Pass, seed 1 (152,319 cycles, six dumps matched, a latency of 7
       frames after each)
   * - ``top_track``
     - One C/A channel end to end: descriptor, ``GO``, dumps and one
       measurement record against the model, latency, ``LATENCY_MAX``,
       code phase against truth
     - CI
     - Pass, seed 3. The code error at the epoch is 0.0001 chip.
   * - ``top_gate_path``
     - Three channels of lane 0 on short codes at 10.23 Mcps: dumps, loop
       updates reaching the NCOs, a commit to firmware mode, one
       measurement record, latency and drop counters (`Gate-level test`_)
     - CI
     - Pass, seeds 1 and 3
   * - ``top_all96``
     - All 96 channels dumping in one sample, records against the model,
       latency at most 1,200 cycles (``make latency_target``)
     - CI
     - Pass, seed 1, worst latency 840 cycles
   * - ``top_go96``
     - ``GO`` to all 96 channels in consecutive writes, counted and
       uncounted starts, one late start refused, descriptor words zero after
       reset, state, ``START_COUNT`` and first dumps against the model
     - CI
     - Pass, seeds 1 and 2 (about 86,000 cycles)
   * - ``top_arm96``
     - All 96 channels armed for one boundary with changed ``INT_LEN``,
       ``SPACING``, rates, modes and gains; refused update-group writes while
       armed; ``ARM`` clear within 800 cycles; dumps and the record on the
       boundary against the model
     - CI
     - Pass, seeds 1 and 2 (about 228,000 cycles)
   * - ``top_restart95``
     - Channel 95 committing where all 96 dump, then stopped, started and
       armed while its commit dump is still queued; configuration of every
       later dump, ``ARM`` until its own commit, lock and C/N0 of the new
       run at the epoch
     - CI
     - Pass, seeds 1 and 2
   * - ``top_epoch_idle``
     - Epochs with most lanes idle and one lane stopped between them, every
       entry against the model
     - CI
     - Pass, seeds 1 and 2
   * - ``top_fetch_mix``
     - 48 ``ARM`` fetches on one shadow bank interleaved with 48 start
       fetches on the other, each channel with its own gains
     - CI
     - Pass, seeds 1 and 2
   * - ``top_stop_go``
     - Stop and ``GO`` in consecutive accesses at twelve placements against
       the read stage, state reads and dumps against the model
     - CI
     - Pass, seeds 1 and 2
   * - ``top_handoff_go``
     - A hand-off to pooled channel 7 during a stream of ``GO`` writes to
       lane 0
     - CI
     - Pass, seed 1 (about 810,000 cycles)
   * - ``acq_handoff_apb_race``
     - A hand-off to pooled channel 40 while APB clears its pool bit and
       writes ``GO`` and descriptor words to it back to back, at offsets
       from -20 to -8 cycles of ``HO_DONE``: one start only, with the
       hand-off's or the APB descriptor as the pool bit decided, first dumps
       against the model. ``request_gap_a`` checks the register port's
       request gap, and ``pool_write_gap_a`` the gap after each ``CH_POOL``
       write, here as in every test.
     - CI
     - Pass, seed 1 (about 2.13 million cycles)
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
       reset, tracking afterwards until three dump records match (at most
       2 ms)
     - CI
     - Pass, seeds 4 and 5 (606,314 and 871,448 cycles)
   * - ``top_pps_mark``
     - ``pps_o`` compared with the model's time base in every cycle for
       four PPS sequences (both sides of the ``c + 8`` rule, a one-cycle
       width, a width that keeps the output high). A time mark in each of
       the 12 slots with its capture, ``OVERRUN``, release and ``irq_o``
       rise at ``k + 5``, and an edge detected in the release cycle.
     - CI
     - Pass, seeds 1 and 2 (3,360 cycles with seed 1). ``pps_o`` matches
       the model in every cycle, every capture matches, and ``irq_o`` rises
       at ``k + 5`` in every slot.
   * - ``top_count_carry``
     - On the harness built with ``CountStart=64'hFFFF15A0``, 60,000 frames
       before the carry into ``COUNT_HI`` (``make top_count_carry``):
       ``COUNT_LO`` and ``COUNT_HI`` pairs in frames 2\ :sup:`32` - 2,
       2\ :sup:`32` and 2\ :sup:`32` + 3, and a pair whose ``COUNT_LO``
       is read in frame 2\ :sup:`32` - 1 and whose ``COUNT_HI`` is read in
       frame 2\ :sup:`32` (it must read 0). A 1 ms channel whose
       integration ends on frame 2\ :sup:`32` - 1 and one whose
       integration runs from 2\ :sup:`32` - 34,999 to 2\ :sup:`32` +
       4,999. A start at ``START_COUNT`` 2\ :sup:`32` + 1,000
       (``START_COUNT_HI`` 1) whose ``GO`` comes before the carry, and a
       ``GO`` without ``START_AT_COUNT`` taken at 2\ :sup:`32` - 92 whose
       ``START_COUNT`` must read back 2\ :sup:`32` + 36. An epoch on frame
       2\ :sup:`32` whose term the block finds from an ``EPOCH_START``
       below the first count. A PPS whose first term, 2\ :sup:`32` + 3,
       is found the same way, with ``pps_o`` compared with the model in
       every cycle. Time marks in frames 2\ :sup:`32` - 1 and
       2\ :sup:`32` with ``TM_COUNT_LO`` and ``TM_COUNT_HI``. A search of a
       511-chip memory code whose capture starts at 2\ :sup:`32` - 46,013
       and whose hand-off to pool channel 17 starts at 2\ :sup:`32` +
       6,793, with the descriptor compared word for word. Dump and
       measurement records are compared with the model bit for bit.
     - Long
     - Pass, seeds 1 and 2 (887,693 cycles each, 13.5 and 14.2 s of run
       time on two cores shared with other jobs, 8 dump records and one
       measurement record). The second harness build in ``build/carry``
       adds 142 s to 317 s of wall time to ``make test_long`` (of 317 s,
       Verilator took 6 s and the C++ compile 309 s on two jobs, with
       other builds on the same cores). As a deliberate test bug
       on a copy of ``rtl``, a late check in ``olt_lane_start`` that takes
       the upper halves of the start sample and the start lead as equal
       fails the test: the start at ``START_COUNT_HI`` 1 is refused and
       its dump record is missing.
   * - ``top_latency_def``
     - Worst latency of each batch of 96 merges, from the probe and the dump
       frame, equals ``LATENCY_MAX``
     - CI
     - Pass, seed 1. Each batch of 96 merges has a worst latency of 69
       frames, equal to ``LATENCY_MAX``.
   * - ``top_short_refused``
     - Starts with ``INT_LEN x L`` below 20 (L 19 and ``INT_LEN`` 1, late
       and short with L 7 and ``INT_LEN`` 2, L 1 and ``INT_LEN`` 19 without
       ``START_AT_COUNT``, whose ``START_COUNT`` must still read ``S``)
       refused at the load in each word of ``CH_REFUSED``, both vectors kept
       through the tracking soft reset, W1C clearing, ``INT_LEN`` 0 from
       reset taken as 1 (L 19 refused, L 20 loaded and stopped before its
       start sample, because its ``SPACING`` is 0 too), and a valid restart
       with L 19 and ``INT_LEN`` 2
     - CI
     - Pass, seed 1 (89,341 cycles). Passes on ``olt_sim_model``, seed 1.
   * - ``top_arm_running_len``
     - ``CODE_LEN`` rewritten for the next start on two running channels,
       then an ``ARM`` that the running ``L`` accepts and the new one would
       refuse, and one the other way round, with ``PSLVERR``, ``ARM``,
       ``CH_REFUSED``, the dumps and a restart on the new ``CODE_LEN``
       against the model
     - CI
     - Pass, seeds 1 and 2 (about 123,000 cycles)
   * - ``top_late_arm``
     - A late start with ``ARM`` written before its load, and one late and
       short: status and interrupt bits, ``ARM`` cleared and the armed
       group discarded on a later start
     - CI
     - Pass, seeds 1 and 2 (about 72,000 cycles)
   * - ``top_short_boundary``
     - Integrations of exactly 20 chips (L 20 with ``INT_LEN`` 1, L 1 with
       20, L 2 with 10, L 4 with 5) and of 21 chips (L 7 with 3) start and
       dump bit for bit against the model
     - CI
     - Pass, seeds 1 and 2, 9 or 10 dumps per channel (100,136 cycles)
   * - ``top_short_arm``
     - ``ARM`` to ``INT_LEN`` 9 on a running L 2 channel with ``INT_LEN``
       10 refused with ``PSLVERR`` while it dumps on with ``INT_LEN`` 10, a
       later ``ARM`` to 12 taken, and an ``ARM`` to 9 written before the
       load. Accepted, that ``ARM`` must refuse the start and clear. Refused
       at its write, it leaves a start that is either refused or waiting,
       because the start may take the ``INT_LEN`` written after ``GO``
     - CI
     - Pass, seeds 1 and 2 (113,259 cycles). The design takes the ``ARM``
       before the load and refuses the start, and channel 5 gives 4 dumps
       with ``INT_LEN`` 10 after the refused ``ARM`` and 4 with 12.
   * - ``top_e1_track``
     - 96 channels on 24 Galileo E1 signals (4,092-chip BOC(1,1) memory
       codes, ``CODE_MS`` 4) with ``INT_LEN`` 1 and 2: dumps bit for bit
       against the model, C/N0 and ``FD`` against the generator's truth
       within chi-square and noise bounds, loops in hardware and with the
       carrier held off by 10 or 20 Hz. The satellites sit at seeded points
       of the code period. The 24 channels of the first group (4 ms, loops
       in hardware) each start 920 samples (23 us) before a code epoch,
       which their first record's sample count must show within 2 samples,
       and the harmonic mean of their first full C/N0 windows, taken over
       all 24 channels, must lie within 3 dB of truth. Every channel's
       figure is printed. One window of four dumps spreads by more than
       3 dB, so the limit is applied to the group. The other 72 channels
       start together, and the 8 ms channels start in the second code
       period of an integration, so every first dump comes within 4 ms and
       the run stays at 20 ms. The first full C/N0 window ends with the
       fifth or third dump, and ``FD`` is checked from the third dump.
     - CI
     - Pass, seed 1 (9,672,903 cycles, 384 records, 107 s of CPU time),
       mean ``FD`` error within 0.57 Hz, C/N0 43.78 dB-Hz (4 ms, started
       23 us before an epoch, channels from 38.10 to 52.93 dB-Hz) and
       43.66 dB-Hz (8 ms).
   * - ``top_weak_disc``
     - 24 C/A channels at 25 dB-Hz with 1 ms integrations: ``PD``, ``FD``
       and ``CD`` of each record against the double-precision loop on the
       same correlations, within bounds from the CORDIC's truncation. Every
       channel dumps first within 1 ms of its start, so the run ends 4 ms
       after the start with the four dumps per channel that the test needs.
     - CI
     - Pass, seed 1 (1,948,506 cycles, 97 dumps compared), worst ``PD``
       error 9.78 LSB
   * - ``top_fli_thresh``
     - Frequency lock against ``FLI_THRESH`` apart from ``PLI_THRESH``
       (``ARM`` that lowers ``FLI_THRESH``, ``PLI_THRESH`` of 0, ``ARM``
       that changes ``CODE_MS``), lock flags of seven dumps per channel.
       The first dump counts in neither detector, so phase lock is
       expected from dump 2 and frequency lock from dump 3.
     - CI
     - Pass, seed 1 (2.99 M cycles)
   * - ``top_cn0_first``
     - 24 channels on 10,230-chip memory codes at 10.23 Mcps (1 ms code
       periods), eight each at 48, 44 and 40 dB-Hz, started 600 to 3,000
       chips before a code epoch, so that the first integration is 6 % to
       29 % of a period. Dumps and the measurement record bit for bit
       against the model. The first bit is set on the first dump alone,
       C/N0 reads zero and code lock clear until the first full window of
       16 dumps ends with the seventeenth dump, and code lock is set there
       and at the epoch that follows. The harmonic mean of each group's
       first full window, taken over linear values as in
       ``top_e1_track``, must lie within 3 dB of the generator's C/N0. One
       window of 16 dumps spreads by about 1.3 dB rms at these values, so
       the limit is applied to each group of eight. Memory codes are used
       because the other satellites' cross-correlation then costs about
       0.3 dB, against about 2 dB for 24 C/A codes. With the first dump
       left in the window, as before the first-dump rule, the model reads
       42.1, 39.7 and 37.2 dB-Hz on seed 1 and the test fails.
     - CI
     - Pass, seeds 1 and 2 (8.03 M cycles each). Seed 1 reads 47.20,
       42.30 and 38.81 dB-Hz and seed 2 46.89, 42.44 and 38.33 dB-Hz,
       about 1.2 to 1.7 dB below truth, which is the correlator's
       quantization loss and the cross-correlation. With the loops held on
       the first dump, seed 1 (8,026,527 cycles) reads 47.18, 42.30 and
       38.79 dB-Hz. Seed 2 was not run again.
   * - ``regs_upd_time``
     - ``UPD_CTRL`` with ``CODE_MS x INT_LEN`` of 20 accepted and of 21 or
       more refused, ``LOOP_CFG6`` reserved bits, 0x68 to 0x7C refused
     - CI
     - Pass, seed 1
   * - ``corner_epoch_dump``
     - A code rollover, a dump and an epoch on one sample
     - CI
     - Pass, seed 1
   * - ``corner_ring_full``
     - All 96 channels dump into a ring that fills and then is full: drop
       counts, unread records untouched, later records match
     - CI
     - Pass, seed 1. 223 dump records match.
   * - ``corner_room_rule``
     - A measurement ring of two records, full, freed by a ``RD_IDX``
       write that completes one cycle after, in and one cycle before the
       record's decision cycle (38 cycles after the band-0 strobe of the
       epoch frame), each on an epoch moved a few hundred frames ahead.
       ``WR_IDX`` and ``DROP_COUNT`` after each record must equal those of
       the model's ring, which takes a write from its completion cycle,
       and every record written must match the model. A last record
       checks that the late write freed the slot.
     - CI
     - Pass, seeds 1 and 2 (45,957 and 43,785 cycles). The record decided
       one cycle before the write is dropped and counted, and the two
       decided in and after the write's cycle are written.
   * - ``corner_arm_boundary``
     - ``ARM`` completing exactly ``CtrlLatency`` cycles before the read
       stage of an integration's last sample, and one cycle later
     - CI
     - Pass, seed 1
   * - ``top_spacing``
     - Spacing 40, 1, 40 on a 10.23 Mcps memory code with the prompt
       continuous. Dumps 1 and 2 run at spacing 40 and give the reference.
       Spacing 1 is armed after dump 1 and applies to the third
       integration, spacing 40 is armed after dump 2 and applies to the
       fourth, and the run ends with dump 4.
     - CI
     - Pass, seed 1 (2,210,567 cycles)
   * - ``top_mixed_ownership``
     - Carrier loop in firmware committing a rate every integration, code
       loop in hardware, code lock held. Six rates commit on consecutive
       boundaries, each armed 200 frames after the dump before its
       boundary (the first 200 frames after the start when the first
       boundary is at least 2,200 frames after it), and the run ends with
       the dump of the integration at the sixth rate. Code lock is set
       when the first C/N0 window of four dumps completes with the fifth
       dump.
     - CI
     - Pass, seeds 1 and 2 (2,990,476 and 3,351,628 cycles)
   * - ``top_restart``
     - Stop, restart on another PRN and Doppler, carrier loop taken into
       firmware and handed back, first dump at the new rate, phase lock.
       The first channel is stopped 200 frames after its first dump. Five
       integrations follow the hand-back, so that a hand-back that lost the
       loop state would clear phase lock (three failing dumps at
       ``LOCK_COUNT`` 3) before the last dump.
     - CI
     - Pass, seeds 1 and 2 (4,445,485 and 4,806,637 cycles)
   * - ``top_fw_loops``
     - Both loops in firmware, lock and C/N0 in the measurement record.
       The first C/N0 window of four dumps completes with the fifth dump,
       so the epoch is placed 333 frames after it and the run ends with
       the sixth dump.
     - CI
     - Pass, seeds 1 and 2 (2,510,456 and 2,871,614 cycles). Lock and C/N0
       in the measurement record match the model.
   * - ``top_arm_stop``
     - Arm, refused update-group write, stop, rewrite and restart
     - CI
     - Pass, seed 1
   * - ``top_memcode_start``
     - Memory-code start 127 frames after ``GO`` refused as late, 128
       frames started, and a start with ``START_AT_COUNT`` off
     - CI
     - Pass, seed 1. A lead of 127 frames is refused as late, and 128
       frames starts the channel.
   * - ``top_memcode_96``
     - 96 memory-code channels entering a new code word in one frame
     - CI
     - Pass, seed 1
   * - ``top_memcode_rewind``
     - 80 memory-code starts in three rounds whose 21-chip rewind crosses a
       code word or the code period, with the very late tap reaching the
       first rewound chip, and a round on rewritten code words
     - CI
     - Pass, seeds 1 and 2. Kills mutant row 30.
   * - ``top_lfsr_high_bits``
     - Four LFSR channels at 0.2 chip per sample whose taps, ``INIT`` and
       state fields carry bits above the stage count, with an odd parity of
       their AND with the taps in the state fields (2 stages, taps 0x1292,
       state 0x24A9, L 100, ``START_CHIP`` 50, spacing 3), in ``INIT`` at
       chip 0, in LFSR 2's ``INIT`` at chip 0 and ``RESET_CHIP``, and in
       every field of both LFSRs. Every dump against the model.
     - CI
     - Pass, seeds 1 and 2 (39,328 cycles)
   * - ``top_sec_high_start``
     - Two LFSR channels (5 stages, L 35, 0.2 chip per sample, spacing 27)
       with every word of their secondary slot written, ``SEC_LEN`` 15
       from ``START_SEC`` 689 and ``SEC_LEN`` 40 from 768 (a rewind into
       the word before, in slot 31), run until the index has passed 1,023
       and then ``SEC_LEN - 1``. Every dump and one measurement record
       after the wrap at 1,024 against the model.
     - CI
     - Pass, seeds 1 and 2 (754,289 cycles)
   * - ``top_sec_start_at_len``
     - 17 LFSR channels (5 stages, 0.2 chip per sample) with ``START_SEC``
       at or just above ``SEC_LEN``, started on one sample. On a random
       secondary slot: 40 of 40, 16 of 15, 1 of 1 and 34 of 33 whose
       start rewinds into one or two earlier periods, 40 of 40 without such
       a rewind, and 64 of 64 and 32 of 32 at L 10 and 13. On slots whose
       bit ``SEC_LEN + k`` is the inverse of bit ``k mod SEC_LEN`` (so an
       index ``SEC_LEN`` too low flips every correlation): 15 of 15 at L 100,
       35 and 7 (``INT_LEN`` 3, a rewind over three periods), 32 of 32 and
       64 of 64 at L 100 and 7, all from ``START_CHIP`` 2 with fraction
       0x12345678, carrier rate 0x01234567 and spacing 17, and rewinds
       that go around a 1-, 2- or 3-bit secondary code 6, 4 and 11 periods
       back (L 4, 5 and 2). Every dump over 5,000 samples and one
       measurement record against the model.
     - CI
     - Pass, seeds 1 and 2 (76,457 cycles). The 12 channels added with the
       mend of the generator's fill fail every dump on the RTL before it
   * - ``top_int_change``
     - ``INT_LEN`` from 1 to 20 without loading rates, on a 1,023-chip
       memory code at 10.23 Mcps (0.1 ms code periods): 20 dumps at
       ``INT_LEN`` 1 and two at 20 against the model
     - CI
     - Pass, seeds 1 and 2, 3,236,393 cycles (25 and 2 dumps matched)
   * - ``top_int_change_ca``
     - The same change on a C/A code, from 1 ms to 20 ms integrations
     - Long
     - Pass, seed 1, in the ``make test_long`` run on the present RTL
       (23,570,002 cycles in an earlier run of its own)
   * - ``top_20ms``
     - One 20 ms integration of a strong noise-free signal started on a
       code-period boundary (800,000 samples), no saturation flag, prompt
       above 2,000,000
     - Long
     - Pass, seed 1, in the ``make test_long`` run on the present RTL. An
       earlier run took 9,710,479 cycles, and its prompt magnitude reached
       5,536,492 of 8,388,607.
   * - ``axi_backpressure``
     - 30 % ``AWREADY`` and 50 % ``WREADY``, every record against the model
     - CI
     - Pass, seed 2. 144 dump records and the measurement record match,
       with up to 8 bursts outstanding.
   * - ``axi_error_dump``
     - SLVERR on one dump record halts the dump ring only, and the ring
       reset resumes it
     - CI
     - Pass, seed 1. The ring halted with SLVERR and resumed after its
       reset, and 29 dump records match.
   * - ``axi_error_meas``
     - DECERR on the measurement record halts the measurement ring only
     - CI
     - Pass, seed 1
   * - ``axi_ready_after_valid``
     - ``top_gate_path`` against the AXI memory in its ready-after-valid
       mode, with 50 % ``AWREADY`` and 70 % ``WREADY``: every dump and
       measurement record against the model, the measurement record within
       4,800 cycles of the epoch, and some transfers on each channel left
       waiting for their ready
     - CI
     - Pass, seeds 1 and 2 (22,216 and 21,988 cycles, 0.3 s each, 40 and 41
       bursts with up to 8 outstanding, measurement record 937 and 938
       cycles after the epoch). A copy with mutant row 3 applied fails at
       seeds 1 and 3 on every dump and measurement record missing, while
       ``top_gate_path`` seed 3 and ``axi_backpressure`` seed 1 pass on it.
   * - ``reset_soft_track``
     - Tracking soft reset in mid-traffic, descriptor access right after
       it, descriptors kept, restart of two channels, which track until
       three more dump records match (at most 2 ms)
     - CI
     - Pass, seeds 1 and 2 (1,322,252 and 1,149,302 cycles)
   * - ``reset_soft_track_edge``
     - Tracking soft reset that completes between the read stages of
       twelve channels dumping on one sample, so the dumps at or before
       ``W - 5`` produce records and the later ones do not
     - CI
     - Pass, seeds 1 and 2 (boundary after slot 5 and after slot 10)
   * - ``reset_soft_track_load``
     - Tracking soft reset swept over every cycle from the take - 6 to the
       take + 214 of a late, a short and a late and short start: the load
       completes with status, interrupt and ``START_COUNT`` write-back when
       its read stage is at or before ``W - 6``, and is dropped whole
       otherwise
     - CI
     - Pass, seeds 1 and 2
   * - ``reset_soft_ring``
     - Dump ring soft reset with bursts in flight, ring register access
       right after it, later records match. The channels track until 12
       records after the reset match (at most 2 ms).
     - CI
     - Pass, seeds 1 and 2 (562,191 and 557,487 cycles). The reset came
       with one burst outstanding.
   * - ``reset_soft_acq``
     - Acquisition soft reset of an idle engine while channels track:
       ``ACQ_CODE_LEN`` kept, access right after the reset, tracking
       records unaffected. The channels track until six dump records match
       (at most 2 ms).
     - CI
     - Pass, seeds 1 and 2 (852,275 and 876,305 cycles)
   * - ``top_meas_hold``
     - Epochs at 100 Hz with every write address stalled from before the
       first epoch to after the second, so the latch is held at the second:
       that epoch dropped, ``EPOCH_DROP`` set, the first and third records
       with their sequence numbers and dropped count against the model
     - Long
     - Pass, seed 1, in the ``make test_long`` run on the present RTL
       (see the failure below, which is fixed)
   * - ``top_blank_int``
     - Blanker set to blank every sample of the fourth 1 ms integration of
       a locked channel: ``BLANK_COUNT`` against the model, zero
       correlations and discriminators, zero-power bit, lock cleared, the
       rates it ran under sent again, neighbours not zero power. With
       ``LOCK_COUNT`` 1 and a C/N0 window of two, dump 2 is the first with
       phase, frequency and code lock, so it is the record before the
       blanked one.
     - CI
     - Pass, seeds 1 and 2 (2,051,605 and 2,412,763 cycles). 40,000
       samples blanked, lock 111 before and 000 in the blanked record.
   * - ``top_histogram``
     - Histogram of both bands read in the middle of three windows, with
       three band-0 strobes left out in the first: ``HIST_SEQ`` and all bins
       against the model, ``HIST0`` and ``HIST1`` interrupts
     - CI
     - Pass, seeds 1 and 2, 1,220,715 cycles each
   * - ``top_notch``
     - A CW of amplitude 3 steps in noise of 1.5 steps on each band
       (+2.3 MHz on band 0, -1.5 to -3.25 MHz from the seed on band 1).
       Each band runs one notch section at a time, the other disabled,
       first band 0 section 1 with band 1 section 0 and then the other two,
       with ``RHO_SHIFT`` 5, ``STEP`` 64 and ``P`` from 0. Sixteen
       ``NOTCHk_COEF`` and ``NOTCHk_PHASE`` readings 1,000 samples apart from
       48,000 samples on go to ``dv/tb/notch_response.py``, which computes
       the response with SciPy (``freqz``) and applies the specification's
       limits: median depth at the tone at least 30 dB and every one at least
       20 dB, 1 MHz either side within 1 dB, median tracked frequency within
       5 kHz. After adaptation is stopped, ``NOTCHk_PHASE`` and
       ``NOTCHk_COEF`` must equal the model's.
     - CI
     - Pass, seeds 1 and 2, 1,517,502 cycles each. Median depths 48.3,
       44.8, 40.1 and 44.1 dB with seed 1 (band 0 sections 0 and 1, band 1
       sections 0 and 1) and 43.6, 38.0, 44.7 and 45.1 dB with seed 2 (CW
       at -2.0 MHz on band 1), every depth at least 31.8 dB, response at
       1 MHz -0.04 dB
   * - ``top_jammer_band1``
     - Two CWs of 3 steps in noise of 1.5 steps on band 1 (+2.3 MHz and
       -3.1 MHz less 0.2 MHz times the seed modulo 4, so 5.4 to 6.0 MHz
       apart), pulses at a 5 % duty, the blanker at ``THRESH`` 896 with a
       hold-off of 4, both sections adapting at once from +1 MHz (section 0)
       and -1 MHz (section 1), and three memory-code channels at 10.23 Mcps
       on band 1 (47, 48 and 49 dB-Hz, ``INT_LEN`` 1, ``LOCK_COUNT`` 4,
       ``CN0_WINDOW`` 8). The channels start 2,000 samples after the
       notches and run for one short first dump plus ``max(LOCK_COUNT, M)``
       counted dumps and 0.1 ms, which is 9.1 ms. The epoch is placed
       half a dump earlier, after at least ``LOCK_COUNT`` + 3 counted dumps.
       Sixteen readings of both sections from sample 320,000 after the
       enable, 1,000 samples apart, go to ``dv/tb/notch_response.py``,
       which applies the two-tone limits: the median tracked frequencies
       within 5 kHz of different tones, and at each tone a cascade depth
       (the sum of both sections' depths from readings taken together) with
       a median of at least 30 dB and none below 20 dB. Frozen phases,
       coefficients and ``BLANK_COUNT`` against the model, every dump and
       the measurement record bit for bit, at least 90 % of pulse samples
       blanked, phase lock and code and carrier error within 0.1 chip and
       0.1 cycle at the epoch, the lock bits of every dump against the
       detector rules, and code lock in every dump from the first full
       C/N0 window on. The C/N0 of each window is printed and checked by
       ``top_jammer_cn0``.
     - CI (seed 2), ``make test_long`` (seed 1)
     - Pass, seeds 1 and 2 (4,405,487 and 4,405,484 cycles). Seed 1 has
       the cascade depth medians at +2.3 and -3.3 MHz of 42.8 and 45.7 dB
       (minimum 33.2 dB) and blanked 19,674 samples for 20,000 pulse
       samples, and seed 2 at +2.3 and -3.5 MHz 48.1 and 45.7 dB (minimum
       30.6 dB) with 19,624 blanked. Code error at most 0.004 chip and
       carrier error at most 0.003 cycle at the epoch. After the move, seed
       1 passed with the same figures in ``make test T=top_jammer_band1
       SEED=1`` (28 s of CPU time) and seed 2 in the CI suite.
   * - ``top_jammer_cn0``
     - The ``top_jammer_band1`` scenario and checks, run for one short
       first dump and 32 counted dumps (four C/N0 windows of 8 dumps) and
       0.1 ms, with the epoch half a dump before the fourth window ends.
       Every window's C/N0 is printed, and the mean in dB of each channel's
       four windows must lie within 3 dB of the generator's C/N0. One
       window spreads by about 1.7 dB rms, which is too wide for the limit
       on its own.
     - CI (seed 1), ``make test_long`` (seeds 2 and 3)
     - Pass, seeds 1, 2 and 3 (15,942,599, 15,942,596 and 15,942,533
       cycles). The means read 45.89, 47.35 and 47.58 dB-Hz (seed 1),
       45.19, 46.61 and 48.16 dB-Hz (seed 2) and 46.55, 47.18 and 47.78
       dB-Hz (seed 3) for 47, 48 and 49 dB-Hz. The lowest single window
       read 44.5 dB-Hz. The run takes 92 to 99 s of CPU time per seed,
       against 23 s for the single window before.
   * - ``top_notch_two_tone``
     - Two CWs 6 dB apart (3 and 1.5 steps) in noise of 1.5 steps on each
       band, at the ends of the two-tone limits: on band 0 the stronger at
       +2.3 MHz and the weaker 6 MHz below, on band 1 the weaker at
       +2.3 MHz and the stronger 1 MHz below. Both sections of both bands
       adapt with ``RHO_SHIFT`` 5 and ``STEP`` 64, section 0 from +1 MHz
       (``P`` = 0x066666) and section 1 from -1 MHz (0xF9999A). Sixteen
       readings from sample 320,000 after the enable go to
       ``dv/tb/notch_response.py`` with the two-tone limits, and the frozen
       phases and coefficients of all four sections must equal the model's.
     - CI
     - Pass, seed 1 (4,022,760 cycles). Band 0 has the sections at
       +2.2996 and -3.7014 MHz with cascade depth medians of 45.7 and
       37.3 dB (minimum 28.9 dB), and band 1 at +1.3011 and +2.3010 MHz with
       42.9 and 41.2 dB (minimum 30.2 dB).
   * - ``top_strobe_doubled``
     - 61 doubled band-0 strobes and 28 band-1 strobes, among them the last
       sample of the first dump and frames where both bands double:
       ``SLIP_COUNT``, ``IRQ_STATUS.SLIP``, both histogram windows and the
       dumps against the model
     - CI
     - Pass, seeds 1 and 2 (1.46 million cycles, ``SLIP_COUNT`` 0x001C003D
       with seed 1)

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

``./build/olt_sim --scenario open_sky --sats 24 --ms 10 --seed 7`` tracks
24 GPS C/A satellites of 38 to 50 dB-Hz on band 0 with 1 ms integrations
and the default loop settings, and places the measurement epoch 1,000
frames before the end of the run, so that the record shows the state at the
end. ``make open_sky_scenario`` runs it, and CI runs it with seed 7. For
every channel it prints the prompt power, the code and carrier error
against truth at the epoch, the dumps before the epoch, the lock bits that
the detector windows allow by then, the lock bits held and the C/N0
estimate. The dump-to-NCO latency histogram and the time of the
measurement record in memory follow.

The lock bits are checked against the lock detector rules of the loop
engine specification. The phase and frequency counters and the C/N0 window
count of every channel are replayed from the discriminators in its dump
records, with the first dump after the start left out, and the lock bits
of every record must equal the replay. The measurement entry must hold the
lock bits and C/N0 after the last dump at least 100 frames (1,200 cycles)
before the epoch, or after a later dump before the epoch. With
``LOCK_COUNT`` 10 and ``CN0_WINDOW`` 20 (a window of 16 dumps), phase lock
needs 10 dumps in phase after the first dump, frequency lock 11 and code
lock and a C/N0 estimate 16. A channel has at most 9 dumps after its first
in the 9.975 ms before the epoch, so no lock bit and no C/N0 estimate is
allowed by then. A lock bit set before its window allows it fails the
scenario, as does a channel more than 0.1 chip or 0.1 cycle from truth at
the epoch. The windows allow phase lock from ``--ms 12``, frequency lock
from ``--ms 13`` and code lock from ``--ms 18``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``./build/olt_sim --scenario open_sky --sats 24 --ms 10 --seed 7``
     - Pass, 4,839,822 cycles, run with the loop engine's first-dump rule
       in the design. 240 dump records and the measurement record match
       the model. Every channel had 9 dumps after its first before the
       epoch and holds no lock bit and no C/N0 estimate, as the windows
       allow. Code errors are within 0.0025 chip and carrier errors within
       0.018 cycle of truth. All 240 updates merged 84 cycles after their
       dump, and the measurement record was in memory 906 cycles after the
       epoch.

The scenario ``acq_cold`` runs cold searches of GPS C/A PRNs with
hand-off. Its results are not part of this page.

Coverage
--------

``make coverage`` builds the harness with Verilator's line and user
coverage (``--coverage-line --coverage-user``, objects in
``build/coverage``), runs the top-level tests of the CI suite on it, merges
the data of every run with ``verilator_coverage --write`` and converts it
with ``--write-info``. ``dv/coverage/run_coverage.py`` then counts the line
points (``DA``) and branch points (``BRDA``) of the files under ``rtl/``,
leaves out the lines listed in ``dv/coverage/exclusions.txt`` (each with its
reason), and prints the figures per file and in total. The annotated
sources are written to ``build/coverage/annotated`` and the missed lines to
``build/coverage/missed_lines.txt``. The target fails when the line or the
branch figure is below 90 %, when no data was written, or when a section of
the report (lines, branches, cover points) is empty. The unit benches are
not part of these figures.

The cover points of the test plan are the cover properties of
``dv/coverage/olt_top_cover.sv``, which is bound to ``olt_top`` in the
coverage build only and sees nothing but the ports. Each is reported hit or
missed with its count. A missed cover point does not fail the target. The
harness enables assertions, and with them cover properties, only from the
fifth cycle after a reset ends, so the reset cases (a reset with bursts
outstanding and an access in the first cycle after it) have no cover point.
``reset_hard`` checks both directly and prints the number of bursts
outstanding at the reset.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - Event
   * - ``cover_apb_refused``
     - A transfer completed with ``PSLVERR``
   * - ``cover_apb_stall``
     - An access phase held at least three cycles
   * - ``cover_aw_stall``, ``cover_w_stall``
     - ``AWVALID`` or ``WVALID`` held against a low ready
   * - ``cover_burst_16``
     - A write burst of 16 beats
   * - ``cover_eight_outstanding``
     - Eight write bursts between address and response
   * - ``cover_slverr``, ``cover_decerr``
     - A write response with ``SLVERR`` or ``DECERR``
   * - ``cover_band_strobes_together``
     - Both bands strobing in one cycle
   * - ``cover_band0_strobe_missing``, ``cover_band1_strobe_missing``
     - A strobe more than 12 cycles after the band's last one
   * - ``cover_band_strobe_doubled``
     - A strobe less than 10 cycles after the band's last one
   * - ``cover_irq_rise``, ``cover_irq_fall``
     - ``irq_o`` rising and falling
   * - ``cover_pps_rise``
     - ``pps_o`` rising
   * - ``cover_time_mark_edge``
     - A rising edge on ``time_mark_i``

The figures below come from the last ``.ci/run`` on the present RTL, in a
clean clone pinned to two cores with ``taskset`` (116 runs,
of which 106 are top-level runs that write coverage data), reported by
``dv/coverage/run_coverage.py`` with no line or branch excluded.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Result
   * - Lines of ``rtl/``
     - 90 %
     - 98.7 % (4,949 of 5,014)
   * - Branches of ``rtl/``
     - 90 %
     - 97.9 % (3,760 of 3,839)
   * - Cover points
     - reported
     - 16 of 16 hit

Status
------

No test in ``dv/tests/suite.txt`` carries the known-issue flag, and every
run must pass for CI to pass. The last ``.ci/run`` on the present RTL, in a
clean clone with an empty ``HOME`` under ``taskset -c 0,1`` while a layout
on four threads and the flow's steps of another on one thread ran on the
other cores, passed lint, elab, 127 test runs, coverage (98.9 % of lines,
98.1 % of branches), 121 properties and the mutants (25 killed, 4 proved
equivalent, 1 waived) in 60 min 2 s (3,602 s). The test runs alone took
2,607 s. The
figures in a row of the test plan come from the run that the row names.
The 8 runs of ``make test_long`` passed in one ``make test_long
TEST_JOBS=2`` run on the present RTL in 947 s, with the Python environment
of ``.ci/run`` on the path (``doc/known_issues.rst``).

The earlier coverage run above was made under ``taskset -c 0,1`` on a
loaded machine from a shell without SciPy, and 104 of its 111 runs passed.
Six failed because SciPy could not be imported (``dfe_notch_check``,
``top_notch`` seeds 1 and 2, ``top_notch_two_tone``, ``top_jammer_band1``
seed 2 and ``top_jammer_cn0`` seed 1), and ``platform_test`` reached the
runner's 900 s wall-clock limit. Each of the seven passed when run again
with ``make test T=<name> SEED=<n> COVERAGE=1`` and the environment of
``.ci/run`` on the path, so that run's coverage data holds every top-level
run.

Failures found against the design are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Failure
   * - ``top_pps_mark``
     - ``irq_o`` rose in cycle ``k + 5`` after a time-mark edge seen high
       at the end of cycle ``k``, one cycle after ``IRQ_STATUS.TIME_MARK``,
       while the specification had ``irq_o`` high in the same cycle as an
       enabled status bit. Closed in the specification: ``irq_o`` is
       registered (interface specification, Global registers), so ``k + 5``
       is the specified rise, and the test checks it.
   * - ``top_meas_hold``
     - The design's own assertion on the measurement header fired 34 cycles
       before the band-0 strobe of an epoch that came while the latch was
       held, because the held header's dropped count followed the live
       count. Fixed: the latch keeps the dropped count taken with the
       latched epoch.
   * - ``acq_capture_start``, ``acq_cold``
     - A ``CMD.START`` that completes while the first output sample of a
       period is open is captured from that output sample. The capture must
       start with the next period, because the open sample's first frame
       reached the front end before the command. Fixed: the capture gate
       now holds for the command's frame.
   * - ``acq_multi_dwell``
     - Later captures of a multi-capture dwell start at the first period
       after the replay, not at least 4,096 frames after the previous
       capture. Fixed: the gate now holds for 4,096 frames after each
       capture.
   * - ``regs_refused``
     - ``HO_UPD`` took ``CODE_MS`` 21 and 31 with ``INT_LEN`` 1. Fixed:
       ``HO_UPD`` and ``UPD_CTRL`` share one rule.
   * - ``top_short_refused``
     - A start refused as short without ``START_AT_COUNT`` left
       ``START_COUNT`` unwritten. Fixed: the write-back no longer depends on
       the refusal.
   * - ``acq_peak_test``
     - On a tie at the maximum the refinement keeps the cell that drained
       first, not the lowest phase, and a drain still in flight after the
       acquisition soft reset completes the refinement and changes
       ``PEAK0_FREQ`` and ``PEAK0_MAG``. Fixed: the refinement keeps the
       lower phase on a tie, and drains after the soft reset are ignored
       until the next search starts.

Code SRAM lane load
-------------------

``platform_test`` (``dv/unit/platform``) drives the eight lane ports of
``olt_codemem`` directly. Each load queues a request for every slot of every
lane in one cycle, 96 in all, and a lane offers its next request in the
cycle after the previous one is taken. Every request is checked from the
cycle it is first offered to its answer against the 128-cycle bound of the
code SRAM and against the arbiter's worst case of 13 cycles (10 cycles of
waiting, the take and two cycles to the answer). The load is run with the
first offer in each of the four cycles of the arbiter's group, with no
acquisition request, with acquisition requesting in every cycle and with
acquisition requesting one cycle in sixteen beside two APB reads, twelve
loads in all, and the test fails if a position is missed. The specification
gives no figure for the load as a whole, so the time from the load to the
last answer is printed and not checked.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Acquisition requests
     - Longest, offer to answer
     - Last answer after the load
   * - None
     - 10 cycles
     - 99 cycles at every position
   * - Every cycle
     - 13 cycles
     - 130 or 131 cycles
   * - One in sixteen, two APB reads
     - 12 cycles
     - 107 or 108 cycles

The figures are from ``make platform_test``, whose lane loads take about
1,500 cycles of the bench. With acquisition taking every fourth cycle, 96
lane grants need at least 128 cycles, so no arbiter of three lane cycles in
four can answer the last request of such a load within 128 cycles of the
load itself. The bound therefore applies from the offer, and the time that a
request waits behind the other slots of its lane is ``olt_ctx``'s, which
the top-level tests with all 96 channels on memory codes check through the
late-word assertions.

Acquisition unit bench
----------------------

The acquisition unit bench (``dv/unit/acq``, unit testbench section of the
acquisition design) also runs ``make acq_peak_test``, which checks the
peak logic where the grid alone cannot show its rules: tied maxima, and a
soft reset while a drain is still on its way to ``olt_peak``. The cases run
on the CI bench of 1,024 cells, and ``make acq_peak_test_cells64`` runs
them on the 64-cell array outside CI, with the phases scaled to its
16-cell streams.

The ties are made with the correlation sums, not by driving the peak
logic. Each tie case uses a memory code that repeats every ``P``
half-chips, where ``P`` divides ``2L``, so the replica at phase ``p + P``
equals the replica at ``p`` and every cell's sum ``N`` equals that of the
cell ``P`` further on, in every bin, for any samples. The maximum of the
grid and of each refinement frequency is therefore tied exactly. The
resampler runs at one frame per output sample (``RESAMPLE_RATE``
0xFFFFFFFF) and the signal at one half-chip per frame, so a search's
capture count fixes where the signal's phase falls. Because the capture
times do not depend on the samples, the case first runs the same script on
an empty sample file, takes the first capture's count, and then places the
code so that the lowest tied phase lands on the planned cell. Each search
integrates one code period at 70 dB-Hz, and a first search with the signal
in the grid bin checks the peak list, while a second search with
``BIN_CENTRE`` half a bin step lower checks the refinement, whose ``u0 + 1``
then wins. The model gives every expected value. The case also checks on the
model that the maximum is tied as planned and that peak 0 is the lowest
tied phase, because otherwise it would prove nothing.

For the soft reset, the wrapper brings out the drain port and the result
port of ``olt_peak``, with the result in the register layout. The harness
waits for a given grid or refinement drain to reach the peak logic and
takes the soft reset together with a given drain index, at which point it
prints the result port. The model of the soft reset (``soft_reset`` in
``acq_model.py``) keeps the configuration and every result and clears
``BUSY``, so the result registers read after the reset must equal the
values printed at the reset, ``DETECT`` and ``RUN`` must equal the result
port's, and every result register and ``SEARCH_CYCLES`` must read the same
2,000 cycles later. The resets fall at the first and last drain index and
at the index of the signal's cell, and in the refinement drain of
``u0 + 1`` also one index before and after it.

.. list-table::
   :header-rows: 1
   :widths: 20 40 12 28

   * - Test
     - What it checks
     - Suite
     - Status
   * - ``tie_streams``
     - A 384-chip code that repeats every 384 half-chips (24 at 64 cells),
       one bin, one code period per dwell. The maximum is tied at phases 192
       (stream 0, drain cycle 192) and 576 (stream 2, drain cycle 64), at 64
       cells among others at 12, 36 and 60 of the same pass. Peak list
       with the signal in the grid bin, and refinement with it half a bin
       step higher, against the model, so peak 0 must be phase 192 (12)
       both times
     - CI
     - Pass, at both cell counts. Before the fix of the tie rule the
       refinement read phase 576 (36 at 64 cells), the tied cell that
       drains first.
   * - ``tie_within``
     - A 512-chip code that repeats every 128 half-chips (8 at 64 cells),
       so two tied cells in every stream and four tied cells in one drain
       cycle. Peak list and refinement against the model as above, peak 0
       at the lowest phase 64 (4)
     - CI
     - Pass, at both cell counts, also before the fix
   * - ``srst_drain``
     - A 384-chip code with no repeat whose refinement wins at ``u0 + 1``.
       A full search against the model, then nine searches each ended by a
       soft reset: three in the grid drain, one in the refinement drain of
       ``u0 - 1`` and five in that of ``u0 + 1``. Registers after each reset
       against the model of the reset and 2,000 cycles later. A last search
       against the model
     - CI
     - Pass, at both cell counts. Before the fix, a reset taken with index
       0 of the ``u0 + 1`` drain changed ``PEAK0_FREQ`` from 0 to 1 and
       ``PEAK0_MAG`` from 1,068 to 2,112, because the drain still in flight
       completed the refinement.

``make test T=acq_peak_test SEED=1`` took between 3.5 s and 8.4 s of wall
time in three runs with the bench already built (2.7 s to 3.1 s of CPU
time), under ``taskset -c 0,1`` on a loaded machine. The cases share the
bench of ``acq_test``, so they add no build to CI.

Two cases of ``acq_test`` check a rule of the code and of detection against
the NumPy grid of ``acq_model.py``, whose LFSR steps the low ``N`` bits of
the state and the taps and whose ``DETECT`` needs a nonzero peak 0.

.. list-table::
   :header-rows: 1
   :widths: 20 40 12 28

   * - Test
     - What it checks
     - Suite
     - Status
   * - ``lfsr_upper``
     - A 511-chip search of a 9-stage LFSR with taps 0x2B10 and ``INIT``
       0x07FF, whose bits above the stage count hold an odd parity of
       ``INIT & taps`` (bit 9). The case checks on the model that the code
       equals the one without the upper bits and differs from one whose
       first feedback takes them. Peaks, floor, capture, ``DETECT``, the
       hand-off's start chip and LFSR states against the model, and the
       peak within half a chip and 250 Hz of truth
     - CI (``acq_test``)
     - Pass (``NOISE_FLOOR`` 560, peak 0 at phase 245)
   * - ``empty_grid``
     - The stimulus of ``acq_empty_grid`` on the unit bench (``SHIFT`` 7,
       ``RESAMPLE_RATE`` 2\ :sup:`31`, 3 bins, 1 x 2 periods, ``THRESH``
       2.0, a hand-off pool): an empty grid against the model, ``STATUS``
       bits 6:0 reading ``DONE`` alone, no hand-off presented and no
       hand-off failure. Every other case of ``acq_test`` also checks that
       a search without ``DETECT`` presents no hand-off.
     - CI (``acq_test``)
     - Pass

Acquisition at the top level
----------------------------

Acquisition is tested at the top level through the acquisition registers,
with the design's capture path followed by the reference model. The
testbench runs its own front end and resampler on the same samples from
frame 0, so the capture path registers (``ACQ_CFG`` band and shift,
``PREWIPE_RATE``, ``RESAMPLE_RATE`` and ``ACQ_CODE_LEN``) are written before
the time base is enabled and are not changed afterwards. The
testbench takes the completion cycle of ``CMD.START``, finds the first
capture by the specification's rule, takes the later captures of a
multi-capture dwell by the 4,096-frame rule, runs the model's search on them
and compares ``CAPTURE_COUNT``, ``CAPTURE_FRAC``, the four peaks,
``NOISE_FLOOR``, ``DETECT`` and ``STATUS.RUN``. No capture frame is read
from the design. For a BOC search the testbench's resampler takes the
quarter-chip step in the advance of the step frame, which it counts from
the frame that closed the first run's last capture by the specification's
number of replays. The second run's captures start with the first index-0
output sample after that frame. The model searches both runs, and the run
with the larger refined peak 0 (run 0 on a tie) must match the result
registers whole. ``acq_boc`` and ``acq_multi_dwell`` also write the
front-end samples, each run's captures and the model's result for each run
to a file. ``dv/tb/acq_grid.py`` then computes every run again with NumPy
FFT circular correlation (using the functions of the unit bench's
``acq_model.py``), checks that run 1 starts on the time line of run 0
advanced by 2\ :sup:`31`, and compares each run with the model and the kept
run with the result registers. For a hand-off
it reads the chosen channel's descriptor back, takes the computation frame
from ``START_COUNT`` minus 4,096, compares every word with the model's
hand-off descriptor and starts the model's channel on it, so the channel's
dump and measurement records are compared bit for bit. Most tests use a
511-chip memory code at 10.23 Mcps, whose capture takes 1 ms instead of the
10 ms of a GPS C/A capture. You run the cold-search scenario with
``./build/olt_sim --scenario acq_cold --prn 1-8 --cn0 40``; each C/A search
takes about 6.5 million cycles with its 10 ms capture, and eight PRNs took
2,037 s in the ``make test_long`` run on the present RTL.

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
       hand-off descriptor (``CODE_MS`` 1 and ``FLI_THRESH`` 12,000), first
       dumps bit for bit with the prompt above the very early and very late
       taps
     - CI
     - Pass, seed 1
   * - ``acq_handoff_spacing``
     - Three searches handing off into pool channels 5, 6 and 7 with
       ``SPACING`` 1, 20 and 40, dumps and one measurement record against
       the model, code phase within half a chip of truth at the epoch. The
       second hand-off carries ``INT_LEN`` 10 with ``CODE_MS`` 2, the others
       ``INT_LEN`` 20 with ``CODE_MS`` 1, and each has an ``FLI_THRESH``
       (9,000 to 11,000) apart from ``PLI_THRESH`` (3,277) and
       ``LOCK_COUNT`` 2, so that frequency lock shows in the dumps. A model
       that wrote ``FLI_THRESH`` 0 failed both the descriptor readback and
       the dump comparison of this test. The channels hold their code
       rates, so the epoch is placed 333 frames after the predicted third
       dump of the last channel.
     - CI
     - Pass, seeds 1 and 2 (3,314,435 and 3,311,621 cycles)
   * - ``acq_no_free_channel``
     - The only pooled channel is tracking: hand-off failure status,
       ``HANDOFF_FAIL`` and ``ACQ_DONE``, ``irq_o``, result registers
       against the model, the tracking channel undisturbed
     - CI
     - Pass, seed 1, 1,122,872 cycles
   * - ``acq_memcode_beside_96``
     - A memory-code search while 96 memory-code channels read the code
       SRAM: search result against the model and every channel's dumps
     - CI
     - Pass, seed 1, 1,059,023 cycles, 192 dump records matched
   * - ``acq_capture_start``
     - On a 511-chip code at 6 Mcps, whose output samples span three or four
       frames, ``CMD.START`` completing in the ``raw_valid`` cycle of the
       first frame of a period's first output sample, one cycle later and 17
       cycles later (both inside that open output sample): capture frame and
       result against the model
     - CI
     - Pass, seed 1 (2,663,817 cycles). The captures of all three
       placements (frames 3,407, 78,354 and 153,300) match the model.
   * - ``acq_boc``
     - BOC(1,1)-type search on a 511-chip code with the quarter-chip rerun:
       both runs on the captures of the specification against the model and
       NumPy, the quarter-chip offset of run 1, and the kept run against the
       result registers. Odd seeds put the chip edges a quarter chip from run
       0's output boundaries, so run 1 is kept; even seeds keep run 0. A
       search without BOC follows and must capture on the stepped line.
     - CI
     - Pass, seeds 1 and 2 (``make test T=acq_boc``, 1,951,726 cycles each).
       The step frame was 62,438 and run 1 captured at frame 63,937 with
       both seeds. Seed 1 kept run 1 (peak 0 magnitude 13,864 against 4,924
       for run 0), seed 2 kept run 0 (13,067 against 5,065). The following
       search matched the model on the stepped line with both seeds.
   * - ``acq_multi_dwell``
     - Three 10-period coherent sums over two captures per (pass, bin), one
       bin, the refinement on five pairs of fresh captures, hand-off and first
       dumps, against the model and NumPy. The run ends once the second
       dump record of the hand-off channel is read.
     - CI
     - Pass, seed 1 (3,369,361 cycles), every result register against the
       model and NumPy over the 12 captures.
   * - ``acq_restart_search``
     - Two searches of a 511-chip code at 18 Mcps with ``HO_EN`` and a
       pooled channel, each meeting a restart of the time base: the first
       while it waits for its capture, the second after its capture, while
       the grid replays it. ``STATUS.RESTART`` clear before each restart and
       after ``CMD.START``, set after it, and the result registers, ``DONE``,
       no hand-off, ``HANDOFF_FAIL`` clear and ``CH_POOL`` kept against the
       model. The first capture's ``CAPTURE_COUNT`` lies in the new run and
       must place the signal within half a chip and 250 Hz.
     - CI
     - Pass, seed 1 (706,403 cycles, 7.9 s of CPU time). Capture counts 831
       (new run) and 29,220 (old run), code error +0.024 chip.
   * - ``acq_restart_dwell``
     - The search of ``acq_multi_dwell`` (two captures per dwell, 12 in
       all) with ``HO_EN`` and a pooled channel, and the time base
       restarted between the grid dwell's two captures, 1,000 to 3,000
       frames into the gap (seeded). That is more than one code period, so
       a gap counted from the restart or by sample count would open the
       second capture on a later period. The second capture must open on
       the first period that begins at least 4,096 arrivals after the
       first capture closed, counted across both runs.
       ``STATUS.RESTART`` clear before the restart and set after it, the
       result registers and ``DONE`` against the model on the captures
       placed by arrival, no hand-off (``HO_DONE``, ``HO_OK`` and
       ``HANDOFF_FAIL`` clear, ``CH_POOL`` kept, no channel active). The
       winning refinement capture lies in the new run, so ``CAPTURE_COUNT``
       must place the signal within half a chip and 250 Hz.
     - CI
     - Pass, seeds 1 and 2 (2,817,816 and 2,817,702 cycles, 19.0 s and
       20.6 s of CPU time). The first capture closed at arrival 16,720, the
       restart came at arrival 19,656 (seed 1) and 18,642 (seed 2), and the
       second capture opened at arrival 21,281 with both. Code error -0.069
       and +0.131 chip. Two deliberate test bugs, each applied to a copy
       of the model that is not kept in the repository, failed seed 1:
       the hand-off made despite the restart (``STATUS.HO_DONE`` expected
       set) and the gap counted by sample count (the design ends the
       search before the model's last capture closes).
   * - ``acq_empty_grid``
     - A signal on band 0 searched with ``SHIFT`` 7, ``HO_EN``, a 511-chip
       LFSR code, ``RESAMPLE_RATE`` 2\ :sup:`31`, 3 bins, ``COH_LEN`` 1,
       ``NCOH`` 2, ``THRESH`` 2.0 and one pooled channel. Two frames of at
       most 9 go into each output sample, so every snapshot sample
       requantizes to 0 and the grid is empty. The model's peak 0 and floor
       must be 0 and it must not detect. Result registers against the model
       and NumPy, ``ACQ_STATUS`` bits 6:0 reading ``DONE`` alone,
       ``HANDOFF_FAIL`` clear, the channel idle and still pooled, and no
       dump record from it in the 9,000 frames after the search.
     - CI
     - Pass, seed 1 (645,787 cycles). ``ACQ_STATUS`` reads 0x0002.
   * - ``acq_lfsr_upper``
     - A 511-chip LFSR search whose one-stage LFSR 2 has taps 0x1293 and
       ``INIT`` 0x2481, so that ``INIT & taps`` holds bit 7 above the stage.
       By the specification its state stays 1 and the code is LFSR 1
       inverted, and the test's own generator of the rule makes the
       signal. Result registers against the model and NumPy, hand-off
       descriptor words against the model, ``LFSR2_STATE`` of the started
       channel equal to 1, the start phase within half a chip of truth, and
       three dumps with the code rate held (``INT_LEN`` 4) bit for bit, with
       the prompt's magnitude over them more than twice the very early's
       and the very late's. A feedback that takes the upper bits changes
       every chip from chip 1 on, which shifts every grid magnitude
       slightly and gives a hand-off state of 0.
     - CI
     - Pass, seeds 1 and 2 (945,134 and 937,478 cycles). Start chips 327
       and 490, start phase -0.024 and +0.171 chip from truth.
   * - ``top_time_stop_phase``
     - ``CTRL.ENABLE`` cleared 1 to 11 cycles after a band-0 strobe, each
       time after 300 frames, and set again: no design assertion, a
       stopped ``COUNT_LO``, and the count from zero after the last start
     - CI
     - Pass, seed 1 (45,867 cycles, 0.4 s). It found that
       ``dfe_in_window_a`` fired on a sample returning from the front end
       after a stop, which the design drops with its frame. The
       specification now states that rule and the assertion holds only
       while the time base runs.
   * - ``top_go_stopped``
     - ``GO`` written to idle channels in slots 0, 1 and 2 while the time
       base is stopped, together in lane 0 and, where the build has them,
       alone in lanes 3 to 5. The channels run two integrations of a
       31-chip code in each of five runs of the time base, and the first
       four runs end with ``GO`` written as zero and a stop of the time
       base. After the first stop the ``GO`` writes come 54 cycles later.
       After the next three the first ``GO`` is the next access, one cycle
       too late for the last read stage of its channel (slot 0, 1 and 2 in
       turn). After the fourth stop one start is also cancelled and
       written again. While the time base is stopped ``CH_CTRL`` must read
       waiting and ``START_COUNT`` keep its value, after the restart
       ``START_COUNT`` must read the first count plus 128, and every dump
       and the epoch record of each run must equal the model.
     - CI
     - Pass, seed 1 (``make test T=top_go_stopped SEED=1``, 50,967 cycles,
       0.65 s of CPU time), and at ``Lanes = 1`` and ``Cells = 64`` on a
       harness built with ``SIM_PARAMS`` (49,128 cycles)
   * - ``acq_cold`` scenario
     - Cold searches of GPS C/A PRNs with automatic hand-off and tracking
       (``make acq_cold_scenario``)
     - Long
     - Pass, PRN 1 to 8, seed 1, in the ``make test_long`` run on the
       present RTL (2,037 s), every result, dump and measurement against the
       model. The scenario prints how many searches end within half a chip
       and 250 Hz but does not fail on it. An earlier ``make test_long``
       run, after the change to the requantizer's reset thresholds, found 8
       of 8. A run before that change (55,087,468 cycles, also before the
       last change to refused searches) ended PRN 3 and PRN 8 266 Hz and
       258 Hz from truth after the refinement, one step off, with the code
       phase within half a chip, and both tracked (``doc/known_issues.rst``,
       Cold searches through the front end).

