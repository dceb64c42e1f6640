Design review
=============

Before design work, concrete cases were worked through the plan: operations
that meet on one state, full queues, errors and resets in mid-operation, and
the budgets. The cases found in a second pass over the plan are marked R2.
Each row gives the failing case, its severity, the fix or the reason for
none, and the test or run that covers it. A covering test named
here is listed in ``doc/verification.rst`` with its current status; a test
that has not been run yet, or that fails, is also listed in
``doc/known_issues.rst``.

Tracking path
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - An L5 channel at spacing 40 commits spacing 1. With the generator
       feeding the very-early tap, the prompt jumps 78 samples (about 20
       chips), the measured phase steps and the next integration is 78
       samples short.
     - high
     - The code NCO runs at the prompt's phase, and each tap takes its chip
       from a 43-chip history at a code offset of a multiple of the
       spacing. A spacing change moves the outer taps only.
     - ``top_spacing``: spacing 40, 1, 40 on a tracking channel, prompt
       continuity and integration lengths against the model
   * - 2
     - Carrier loop in firmware, code loop in hardware, and firmware commits
       a carrier rate every integration. One generation count per channel
       drops every hardware code update and each commit reloads the stale
       shadow code rate, so the DLL never closes.
     - high
     - One generation count per loop and a load bit per rate. A commit loads
       and advances only the flagged loop, and each half of an update is
       checked against its own loop's count.
     - ``top_mixed_ownership``: many commits, code lock held, dumps against
       the model
   * - 3
     - Channel 40 tracked +3,200 Hz, is stopped and restarted on a -1,750 Hz
       signal. The loop state still holds +3,200 Hz and the first update
       steps the carrier by about 5 kHz. Handing a loop back from firmware
       does the same.
     - high
     - Dumps carry both generation counts and the rates in effect. The loop
       engine reseeds a loop from the dump on a changed count or a return to
       hardware, and clears the FLL history, lock and C/N0.
     - ``top_restart``: stop, restart with another PRN and Doppler, hand a
       loop back; ``loop_test`` reseed cases
   * - 4
     - Both loops in firmware: no update is sent, so lock and C/N0 in the
       context freeze and the measurement has no source for them.
     - medium
     - One update per dump with an apply bit per rate. Lock and C/N0 always
       merge.
     - ``top_fw_loops``: lock and C/N0 in measurement records against the
       model
   * - 5
     - Firmware arms channel 30, then clears go before the boundary. Arm
       never clears, every shadow write is refused and the channel is lost.
     - medium
     - A stop and the tracking soft reset clear arm and discard the armed
       group. Arm on an idle channel is refused.
     - ``top_arm_stop``: arm, stop, rewrite and restart
   * - 6
     - A memory-code channel starts with start-at-count off and its slot
       comes one cycle later. No start word has been fetched, so the first
       samples use the previous occupant's words.
     - high
     - Go fetches the words the start needs, and the start sample is at
       least 128 frames after go. Closer start counts are refused as late.
     - ``top_memcode_start``: start-at-count off and the shortest allowed
       lead, first dump against the model
   * - 7
     - Hand-off at spacing 20 writes the signal's phase into a generator
       that runs ahead of the prompt, so the prompt starts a chip late with
       no power.
     - high
     - The descriptor gives the prompt's phase at the start sample, and the
       code NCO runs at the prompt's phase.
     - ``acq_handoff_spacing``: hand-off at spacings 1, 20 and 40 reaching
       tracking
   * - 8
     - All 96 channels enter a new memory-code word in one frame. 96
       requests take about 96 cycles, and an acquisition memory-code
       replica starves behind them. An APB window access also waits without
       bound while every lane requests and acquisition requests in every
       fourth cycle.
     - medium
     - The arbiter gives three cycles in four to the lanes. Acquisition
       and APB take turns in the fourth when both wait, so acquisition is
       granted at least one cycle in eight and an APB window access has at
       most 10 wait states. Lanes are answered within 128 cycles, and the
       four-word replica FIFO is proved never to run dry at one grant in
       eight cycles.
     - ``top_memcode_96`` with assertions on; ``acq_memcode_beside_96``
       runs a memory-code search beside 96 memory-code channels;
       ``platform_test`` reads over APB beside every lane and acquisition
       requesting in every cycle, and answers every one of 96 lane requests
       within 128 cycles of its offer with the load started at each cycle
       of the group of four; ``apb_code_stall_a`` and
       ``rep_keeps_up_a`` in ``make formal``
   * - 9
     - A 3-bit sample times a 3-bit carrier gives up to 24 per sample, which
       overflows 24 bits over 20 ms. Clean high-C/N0 inputs saturate.
     - medium
     - Samples are limited to -3 to 3 and the carrier table never has two
       entries of magnitude 2 in one row, so the mixer output is at most 9.
       Saturation and its flag remain.
     - ``top_20ms``: 20 ms integrations at high C/N0, no saturation flag,
       dumps against the model
   * - 10 (R2 1)
     - All 96 channels dump in one sample. With the generator 80 frames
       ahead of the prompt, a new code rate reaches the prompt 960 cycles
       after the merge, about 1,905 cycles after the dump, against a limit
       of 1,200 cycles to the first sample correlated with the new NCO
       words. Measuring to the merge only hid it.
     - high
     - The code NCO runs at the prompt's phase, so the advance after the
       merge already uses the new code rate for every tap. The fixed lead
       is gone from the start, boundary and measurement logic.
     - ``latency_target`` (``top_all96``) and ``top_latency_def``
   * - 11 (R2 5)
     - A channel moves from 1 ms to 20 ms integrations without loading
       rates, so neither generation count changes. The C/N0 window mixes
       prompts of both lengths and reads about 17 dB-Hz on a perfect
       signal, and the FLL scales a 10.5 ms spacing as 1 ms.
     - medium
     - The loop engine compares each dump's integration length with the
       last one. On a change it clears the FLL history and restarts the lock
       and C/N0 windows, keeping the loop integrators and the last reported
       values.
     - ``loop_test`` integration-length case; ``top_int_change``
   * - 12 (R2 6)
     - Epochs at 100 Hz and AXI backpressure hold the latch for epoch K.
       With code fields taken 80 frames before the epoch, a latch released
       in between gives a record with code fields of K and carrier fields
       of K+1.
     - high
     - Every field is taken on the epoch frame itself, and the decision to
       drop an epoch is made once, on that frame.
     - ``top_meas_hold``: epochs at 100 Hz with a slow memory, dropped
       epochs counted and every record against the model

Acquisition
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 13
     - C/A search with 3 ms coherent and 4 non-coherent sums: the fourth
       coherent sum spans two captures taken at different times. For 10.23
       Mcps codes the snapshot holds 1 ms, not 10.
     - high
     - A capture holds whole coherent periods only. The coherent length is
       limited to 1 ms for 10.23 Mcps codes and a longer one is refused with
       a status.
     - ``acq_test`` cases ``dwell_3ms_x4`` (against the NumPy grid) and
       ``refused`` (2 ms on a 10.23 Mcps code)
   * - 14
     - GLONASS 511-chip search: 766 cycles between the last drain of one
       bin and the first of the next, but a one-a-cycle scan of 1,024 sums
       needs 1,024.
     - medium
     - The peak unit takes the four drain outputs directly during each
       bin's last drain.
     - ``acq_test`` case ``code_511``: 511-chip search against the NumPy
       grid
   * - 15 (R2 2)
     - A Galileo E1 signal whose chip edges fall a quarter chip from the
       resampler's half-chip boundaries correlates at 0.25 of its peak, a
       12 dB loss, and four cells share the magnitude. More non-coherent
       sums do not help because every capture shares one alignment.
     - high
     - BOC searches run a second time with the resampler phase moved by a
       quarter chip, and the stronger result is kept (worst loss about
       4 dB). The step is taken a fixed number of frames after the first
       run's last capture closes, one 4,096-frame gap per replay of that
       capture, so the second run's capture follows from the settings and
       not from the length of the first run.
     - ``acq_test`` case ``boc`` (a smoke test: two captures a quarter chip
       apart, signal found), ``acq_boc`` against the model, assertion
       ``step_late_a``
   * - 16 (R2 3)
     - E1 with 4 ms coherent, 16 non-coherent sums and 128 bins takes about
       65 s. Hand-off then extrapolates the code phase over about 60 s, and
       a 62 Hz bin error grows into 2.4 chips.
     - high
     - When a search used more than one capture, the winning bin and its
       neighbours are searched again on a fresh capture before hand-off,
       with that capture's code phase and sample count.
     - ``acq_test`` case ``dwell_3ms_x4``: re-search on fresh captures and
       hand-off against the model
   * - 17 (R2 4)
     - True Doppler 240 Hz from one bin and 260 Hz from the next: at 40
       dB-Hz the wrong bin wins about four times in ten, so about 7% of
       random trials fail and a set of 20 misses 19 about 40% of the time.
     - high
     - After the search the winning pass is replayed at 250 Hz either side
       of the best bin and the strongest frequency is reported.
     - ``acq_trials``

Found while writing the specification
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 18
     - Firmware commits new loop gains at the boundary of integration K. The
       loop engine serves the dump of K about 1,000 cycles later and, if it
       read the channel's configuration then, would apply the new gains to
       a dump integrated under the old ones.
     - medium
     - Each dump names the loop engine's configuration entry that its
       integration ran under, and a commit switches the entry at the
       boundary (see the storage change below).
     - ``loop_test`` configuration cases; ``top_mixed_ownership``
   * - 19
     - With start-at-count off the start sample depends on when the go write
       lands, which firmware cannot know to the frame, so it cannot predict
       the phases it will read in the first records.
     - low
     - The block writes the start sample it chose back into
       ``START_COUNT``.
     - ``top_track`` reads the start sample back and checks the first dump
   * - 20
     - An update merge and a commit land in one slot. Without a rule the
       merged rate, the committed rate and the generation counts can be
       combined in more than one way, and the model and the RTL drift.
     - medium
     - The update merges first against the counts before the commit and
       drives that sample's advance; a rate loaded by the commit replaces it
       from the next advance and advances the count.
     - ``top_mixed_ownership`` with commits every integration

Storage change
--------------

The storage of the tracking engine moved into RAM macros (``design.rst``,
section Storage). The changed plan was reviewed in the same way before its
RTL, and these cases were found. The first case was found in a draft that
filled the staging register at the ``GO`` write; the plan then moved the
start fetch after the take.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 21
     - A ``GO`` write fills lane 0's staging register for channel 3, whose
       read stage is 10 cycles away. A hand-off to pooled channel 7 (also
       lane 0) fills the same register in the next cycle, so channel 3's
       start is lost although its write was answered.
     - high
     - The start is fetched after the read stage has taken ``GO``, by a
       fetch engine that fills only a free staging register. A hand-off
       writes the row and sets ``GO`` like a register write and never
       touches a staging register.
     - ``top_handoff_go``: GO churn on lane 0 while a hand-off starts pooled channel 7; no test proves the two met in one cycle
   * - 22
     - A start fetch of bank 1 and a hand-off or ``ARM`` fetch of bank 0 both
       write the loop configuration RAM in one cycle, and one write is
       lost, so a channel runs under old or unwritten gains.
     - high
     - One grant serves every fetch that writes the configuration, so the
       RAM's write port sees at most one write a cycle (asserted).
     - ``top_fetch_mix``: 48 ARM fetches on bank 0 interleaved with 48 start fetches on bank 1, each channel with its own gains; the single write is asserted (``one_config_write_a``)
   * - 23
     - Channel 95 commits at a boundary where all 96 channels dump, so its
       dump naming entry A is last in the queue. It is stopped, started
       and armed before that dump reaches the loop engine. With two entries
       the start's fetch overwrites A, the old dump is processed with the
       new gains, and its late ``commit_taken`` clears the new ``ARM``
       before it has committed.
     - high
     - Three entries per channel, and a fetch writes one that neither the
       current integration nor the channel's queued dump names. A
       commit-waiting bit, set by the lane's commit and cleared by a stop,
       lets ``commit_taken`` clear ``ARM`` only for the commit it belongs
       to.
     - ``top_restart95``: channel 95 stopped, started and armed while its commit dump is still queued
   * - 24
     - A stop and a ``GO`` written in consecutive accesses reach the same
       read stage. A draft that fetched at the ``GO`` write saw an active
       channel, fetched nothing, and lost the restart.
     - medium
     - ``GO`` is taken by the read stage exactly as before the change, after
       the stop, and the fetch follows the take.
     - ``top_stop_go``: stop and GO in consecutive accesses at twelve placements
   * - 25
     - Lanes 2 to 7 have no active channel and their clocks are gated. At
       a taken epoch they write no measurement entries, so the record
       carries stale or unwritten entries for 72 channels.
     - high
     - The lane clock runs in the frame before and the frame of a taken
       epoch, and the dump and measurement stores sit in ``olt_ctx`` on the
       ungated clock.
     - ``top_epoch_idle``: epochs with most lanes idle, every entry against the model
   * - 26
     - Channel 95 dumps last of 96, is stopped and started again. The old
       run's update arrives about 900 cycles later and sets lock and C/N0
       of the new run, which an epoch before the new run's first update
       then latches as valid and locked.
     - medium
     - An update merges only into an active channel. A restarted channel
       is waiting for at least 1,536 cycles, longer than any update of its
       previous run takes to arrive.
     - ``top_restart95``: the new run's entry at the epoch before its first update
   * - 27
     - The measurement latch is taken at the start of the epoch frame. A
       DMA read from then on meets the lanes' writes on a one-port store and
       returns the previous epoch's entry.
     - low
     - ``meas_valid`` rises only after the last lane write of the frame,
       and the DMA reads only after it.
     - ``top_epoch_idle``, ``top_arm96`` and ``top_restart95`` compare whole records with the model

The review recomputed the budgets with these fixes: dump to updated NCO with
96 channels dumping in one sample about 946 cycles (limit 1,200), ``ARM``
clear at most about 786 cycles after the boundary, a register access waits
at most about 14 cycles for the shadow port, an access in the first cycle
after reset at most 51 cycles (limit 64), and the start lead closes with
about 100 frames to spare. The two-entry pending-update buffer needs updates
at least 7 cycles apart, so the loop engine's 8-cycle spacing is a stated
output rule with an assertion.

Integration time, short integrations and code SRAM turns
--------------------------------------------------------

The change that gives the loop engine the true integration time, refuses
short integrations and alternates the fourth code SRAM cycle was reviewed
in the same way before its RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 28
     - The first rule asked for 4 chips per integration. At ``MaxCodeRate``
       96 channels with ``L`` = 4 and ``INT_LEN`` 1 dump every 15 or 16
       frames, while the engine takes one dump in 8 cycles, so only 22 of
       96 have left the queue before the next round. Later dumps overwrite
       unread queue entries without a count, and the latency and ``ARM``
       clear bounds break.
     - high
     - An integration must span 20 chips, which takes 76.9 frames at
       ``MaxCodeRate``. The queue drains 96 dumps in 768 cycles, inside the
       76 frames (912 cycles) between two dumps of a channel.
     - ``top_short_boundary`` (20-chip boundary three ways, dumps against
       the model), ``top_short_refused``
   * - 29
     - A hand-off has no way to set ``CODE_MS`` or ``FLI_THRESH``. An E1
       hand-off runs with ``FD`` four times too large and C/N0 6 dB high,
       and frequency lock needs ``FD`` of exactly 0.
     - medium
     - ``HO_UPD`` carries ``CODE_MS`` and ``HO_LOOP_CFG6`` carries
       ``FLI_THRESH``. ``HO_UPD`` is refused by the rules of ``UPD_CTRL``.
     - ``acq_handoff_spacing`` (``CODE_MS`` 2, ``FLI_THRESH`` apart from
       ``PLI_THRESH``, dumps and descriptor against the model),
       ``regs_refused``
   * - 30
     - An ``ARM`` that completes just before the load reaches the lane after
       the load has passed, so neither the write check nor the load check
       sees it, and a short commit runs.
     - medium
     - The write check takes a load in its final stage from the lane, and
       an ``ARM`` fetched before any load leaves its ``INT_LEN`` for the
       load. The specification lets either check take it, never neither.
     - ``top_short_arm`` (early short ``ARM``)
   * - 31
     - An ``ARM`` check that reads ``CODE_LEN`` from the row sees the code
       of the next start when firmware has already written it, and accepts
       or refuses the wrong commit.
     - medium
     - The load records the smallest ``INT_LEN`` of the running ``L`` for
       each channel, and the ``ARM`` check never reads ``CODE_LEN``.
     - ``top_arm_running_len`` (``CODE_LEN`` rewritten before an accepted
       and a refused ``ARM``)
   * - 32
     - A refused start with ``ARM`` pending leaves ``ARM`` set on an idle
       channel, which blocks update-group writes and commits stale fields
       on the next run.
     - medium
     - Every refused start, late or short, clears ``ARM`` and discards the
       armed update group.
     - ``top_short_refused`` (short), ``top_late_arm`` (late, and late and
       short)
   * - 33
     - ``INT_LEN`` at its reset value of 0 makes ``INT_LEN x L`` zero, so a
       channel whose ``UPD_CTRL`` was never written would be refused,
       unlike the correlator, which takes 0 as 1.
     - low
     - ``INT_LEN`` of 0 is taken as 1 in the rule.
     - ``top_short_refused`` (``INT_LEN`` 0 with ``L`` 19 and 20)
   * - 34
     - A tracking soft reset that lands on a refused load: the status bits
       and the ``START_COUNT`` write-back of that load have no stated cut.
     - low
     - A load whose read stage is at or before ``W - 6`` completes with its
       status bits, interrupt bits and ``START_COUNT`` write-back, and a
       later one is dropped whole. The write-backs are no longer cleared by
       the reset.
     - ``reset_soft_track_load`` (every placement from the take - 6 to the
       take + 214)
   * - 35
     - Two-way normalization stated for "every CORDIC pair" would also
       change the C/N0 ratio pair, whose rule shifts right only.
     - low
     - The specification states the two-way rule for the FLL pair only,
       and the correlator pairs enter circular vectoring with the shared
       shift.
     - ``top_weak_disc``, loop unit bench (``weak``)
   * - 36
     - ``FD`` "per ms for every code period" is false for a code whose
       period is not a whole number of ms.
     - low
     - The specification states ``FD`` for a code of ``CODE_MS`` ms.
     - ``top_int_change`` on 0.1 ms codes (listed)
   * - 37
     - APB clears the pool bit of the channel that a hand-off has just
       chosen and writes ``GO`` to it before the hand-off's row write. The
       channel starts with the APB descriptor and is started again by the
       hand-off.
     - medium
     - The hand-off holds the channel from its take until its ``GO``, and
       every descriptor and ``CH_CTRL`` write to it is refused in that time.
     - ``make formal_handoff`` (``ho_owned_*``, cover
       ``ho_race_refused_c``), ``acq_handoff_apb_race``
   * - 38
     - The time base is stopped and started again between two captures of
       a multi-capture dwell. The capture gap compares sample counts, so
       the next capture waits until the new count passes the old one, up
       to 2\ :sup:`32` frames, and the hand-off's start sample mixes counts
       of two time base runs.
     - medium
     - The gap counts the frames the resampler sees, and a search that
       meets a restart finishes with ``STATUS.RESTART`` set and no hand-off.
     - ``acq_test`` (cases ``dwell_restart`` and ``start_stopped``),
       ``acq_restart_dwell``

First dump and pipeline clock gate
----------------------------------

The cases below were worked through the specification of the change that
leaves the first dump after a start out of the lock detectors and the C/N0
window, and of the clock gate on the loop engine's pipeline, before their
RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 39
     - A channel starts in mid-period (``START_CHIP`` not 0 or
       ``START_EPOCH`` not 0), so its first integration spans a fraction of
       ``INT_LEN`` code periods. Its small prompt sets the window shift, and
       one dump of a different amplitude in the window lowers the
       narrowband-to-wideband ratio. Signals of 47 and 48 dB-Hz read
       33 dB-Hz and code lock fails.
     - high
     - The lanes mark the integration that begins at the start sample, and
       the dump carries the first bit. The loop engine leaves that dump out
       of the C/N0 window and the lock counters. Scaling it by its length
       was not chosen, because the length is not known to the engine and
       the leave-out is exact.
     - ``loop_test`` (``first_dump``, ``random``), ``top_jammer_band1``,
       ``top_e1_track``, ``top_cn0_first`` (first integrations of 6 % to 29 % of a period,
       C/N0 of the first full window within 3 dB of truth)
   * - 40
     - The second dump's ``FD`` uses the first dump's prompt as history,
       but the centres of the two integrations are less than ``t`` apart,
       so ``FD`` is too small and may pass ``FLI_THRESH``.
     - medium
     - A first dump stores no FLL history, so the second dump has ``FD``
       zero and leaves the frequency lock counter alone.
     - ``loop_test`` (``first_dump``)
   * - 41
     - A channel with both loops in firmware is stopped and started on
       another signal. Neither loop reseeds, so the C/N0 window and lock
       counters of the old signal carry into the new run.
     - medium
     - A first dump clears the FLL history, lock counters and flags, the
       C/N0 window and ``cn0`` whatever the loop modes.
     - ``loop_test`` (``random``, first bit with random modes)
   * - 42
     - A dump is offered in the cycle in which the last stage empties and
       the clock gate would close, or a gated pipeline misses the accept
       edge and adds a cycle to every latency.
     - high
     - The enable is ``dump_valid_i`` or any valid stage, and the gate's
       latch takes it while the clock is low, so the accept edge passes.
       ``gate_open_a`` and the ``gate_hold_*_a`` assertions check the gate
       on the free clock.
     - ``loop_test`` (``config`` offers dumps in every grid phase),
       ``make latency_target``
   * - 51
     - An E1 channel started 23 to 54 us before its code epoch has a first
       integration of that length, which drove the loop filters with the
       gains of a full integration. The first full C/N0 window read about
       3 dB low.
     - high
     - The carrier and code loops do not use a first dump. As for a
       zero-power dump, both apply bits are clear and the update carries
       the dump's rates, and the integrators change only by a reseed.
     - ``top_e1_track`` (channels started at arbitrary points of the code
       period), ``loop_test``

Ring room rule
--------------

The cases below were worked through the rule that places a record against a
``RD_IDX`` write while it was specified, before its assertion and proof
were written.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 43
     - Firmware frees the last slot of a full ring, and a record is decided
       in the cycle after the register has taken the write. The check still
       compares with the old ``RD_IDX`` and drops the record, and no cycle
       was stated, so a testbench could not tell this drop from a lost
       slot.
     - medium
     - The specification states that a ``RD_IDX`` write frees room for
       records decided in its completion cycle (``pready_o`` high) and
       later. The ring compares with the register of the previous cycle,
       which is that cycle at the ports, and an assertion checks it.
     - ``test-dma`` (``room_edge``, decisions from 3 cycles before to 2
       after the completion), ``make formal`` (``dma_room_rule_a``,
       ``dma_room_edge_c``), ``room_rule_a``
   * - 44
     - A measurement record is decided when ``meas_valid`` rises, which
       the specification did not tie to any port, so a test could not place
       a record on a given cycle of a ``RD_IDX`` write.
     - low
     - The specification gives the decision cycle of a measurement record
       (38 cycles after the band-0 strobe of the epoch frame) and the
       cases that delay it, and says that a dump record's decision cycle
       depends on traffic.
     - ``corner_room_rule`` (decisions one cycle before, in and one cycle
       after the completion of a ``RD_IDX`` write)

Idle clock gates
----------------

The cases below were worked through the clock gates of ``olt_peak``, the
snapshot side of ``olt_acqbuf`` and the ``olt_dma`` engines before their RTL
was written.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 45
     - The staging RAM writes in even cycles and reads in odd ones by a
       toggling flop. Behind the engine gate it stops while the rings are
       idle, so after the next record the write cycles fall one cycle off
       and ``rec_ready`` and the bursts move against the ungated design.
     - medium
     - The parity flop stays on the free-running clock and is passed in.
     - ``test-dma`` (every test ends on the same cycle as before the gate)
   * - 46
     - ``BREADY`` is registered and rises in the first cycle after reset.
       With the engine gate closed from reset it would stay low until the
       first record.
     - low
     - The engine clock runs in the first cycle after reset.
     - ``engine_quiet_a`` (``BREADY`` low while gated), ``test-dma``
       (``reset``)
   * - 47
     - ``olt_peak`` registers ``2L``, the cell count and the hand-off rates
       from the configuration every cycle. A write between searches leaves
       them stale behind the closed gate, and the cell count needs two
       edges.
     - medium
     - ``olt_acq`` wakes the peak logic in the cycle after every register
       write, and the 15-cycle tail covers the second edge.
     - ``peak_quiet_a`` (compares both with the configuration),
       ``acq_test``
   * - 48
     - An acquisition soft reset in mid-search sends the sequencer idle at
       once, but drains still leave the array until it is empty, and a
       hand-off request may still be on the port.
     - medium
     - The wake term includes the array clock enable, and a hand-off keeps
       the peak clock running until its answer.
     - ``reset_soft_acq``, ``peak_quiet_a``
   * - 49
     - The snapshot read word register loads every cycle from the selected
       bank. A gate that closes with the last read would keep the word of
       the cycle before the bank output changed.
     - medium
     - The snapshot clock runs one cycle after the last bank access or
       read select load.
     - ``snap_quiet_a`` (compares the register with its input), ``acq_test``

Notch cascade with two interferers
----------------------------------

The change that adapts both notch sections on the cascade output was
worked through on a bit-exact NumPy copy of the cascade arithmetic
(``dv/scripts/notch_two_tone.py``) before its RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 50
     - Two CWs of 3 steps at +2.3 MHz and -3.1 MHz in noise of 1.5 steps,
       both sections adapting on their own outputs from +1 MHz and -1 MHz.
       Section 0 sees both tones and settles 3.5 to 6.4 kHz below its own
       (seeds 1 to 10), and its median depth falls to 29.9 to 35.3 dB.
       With its tone 6 dB weaker than the other, section 0 leaves its tone
       altogether.
     - medium
     - Both sections adapt on the output of section 1. Holding section 1
       until section 0 settles leaves the bias, and starting the sections
       apart only chooses the tones. The interface specification states
       two-tone limits with the sections started at +1 MHz and -1 MHz.
     - ``make notch_two_tone``, ``dfe_test`` (case ``notch``),
       ``top_jammer_band1``

Time base stop
--------------

The top-level test of a time base restart during a search was written from
the specification alone and found this case.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 52
     - ``CTRL.ENABLE`` is cleared with the write completing 1 to 6 cycles
       after a band-0 strobe. That sample is still in the front end and
       returns after the time base has stopped, which fired the assertion
       ``dfe_in_window_a``. The specification put no rule on when the bit
       may be cleared or on the frame in flight.
     - low
     - The specification allows the write in any cycle and states that the
       frame in flight is dropped whole, as the design did. The assertion
       holds while the time base runs.
     - ``top_time_stop_phase``, ``acq_restart_search``

Registered lane clock enable
----------------------------

The lane clock enable became a flop that drives the clock gates of
``olt_lane_core``, ``olt_lane_ctx_dyn`` and ``olt_lane_ctx_acc``, with the
registers that an event writes in its own cycle moved to the free clock.
The change was worked through cycle by cycle against the tracking RTL
before it was laid out, with GO, stop, loop updates, ARM writes, code word
answers, the soft reset, epochs and time base stops meeting a closed or
closing gate. One fault was found.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 53
     - The last edge before the gate closes clears the stage valid flags.
       An event (loop update, GO, epoch, ARM write or staged start) in
       exactly that cycle keeps the gate open, but the flags were cleared
       all the same, so the banks' hazard tracking kept the flushed passes
       open and ``read_after_writeback_a`` fired when their slots were read
       again.
     - medium
     - The flags are cleared only where no event keeps the gate open. The
       flushed passes are idle, so nothing at the ports changed.
     - A bench of ``olt_lane`` alone placed each event in that cycle, with
       and without the fix. It is not in the repository, and no top-level
       test places an event in that cycle.
