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
     - ``make pnr`` lays out the block as the 19 partitions of the README,
       each below the specification's limit of 40,000 cells in the flow's
       synthesis, which its sign-off now checks. All 19 pass sign-off
       (README), but not all on layouts of this tree's flow:

       * ``olt_lane_core``, ``olt_ctx_shared``, ``olt_loop_engine``,
         ``olt_acqbuf``, ``olt_acq_feed`` and ``olt_acq_chain`` were laid
         out with the present flow and sign-off
         (``doc/design/implementation.rst``, Layouts with the port delays
         on the unit's tree). ``olt_lane_core`` passed in its fourth
         attempt on the present RTL, after the repair on a flop's clock pin
         and after its register files turned their pins to the core.
       * The other partitions were laid out on the present RTL before the
         sign-off gained its checks of cell count, corners, clocks, port
         delays, ``check_setup``, parasitics and the DRC report. Their flow
         settings are unchanged, and the checks that do not need a routed
         layout passed on each of them after floorplanning, but their
         routed layouts were not signed off again. ``olt_dfe`` and
         ``olt_codemem`` pass with layouts made before their port entries,
         which they have not been timed against, and which are not in this
         tree's build folder.
       * A plain ``make pnr`` of all 19 partitions in one run was not made.
       * The thinnest margins are the BC hold of ``olt_loop_engine``
         (+2.59 ps) and ``olt_lane_core``'s setup at WC.
       * Outside ``OLT_IO_REFERENCE_UNITS`` the repair sees one corner's
         port latency at both corners. Sign-off takes the mean insertion
         delay without the spread of the tree, one SPEF for both corners,
         one Liberty corner for the ASAP7 macros, and does not check slew,
         capacitance or fanout limits.
       * ``olt_ctx_shared`` is laid out at ``Lanes = 1`` (97,498 cells at
         full size) and the acquisition partitions at ``Cells = 64``, the
         reduced size of their parent ``olt_acq``. ``olt_acq_control``,
         ``olt_acq_feed`` and ``olt_peak`` would fit whole at full size
         (10,947, 3,142 and 37,519 cells) but were not laid out so.
   * - Gate-level simulation
     - On the present RTL, the whole reduced netlist of ``make
       gates_reduced`` (``Lanes = 1``, ``Cells = 64``, 303,355 cells)
       passes ``top_track`` and ``top_gate_path`` bit for bit and leaves
       reset from X in Icarus with every control output known (README).
       The full-size block has not been simulated as gates. At full size
       only ``olt_regs``, ``olt_time``, ``olt_dfe``, ``olt_codemem``,
       ``olt_dma`` and ``olt_loop`` were, inside the RTL of the rest
       (``make gates``), on the RTL before the idle clock gates, the
       first-dump rule and the notch change. No delays are simulated. The
       gate-level netlists keep the merge probe register of
       ``olt_ctx_shared`` for the harness, which the netlist of ``make
       synth`` does not have.
   * - CI time
     - CI is aimed at half an hour. The last ``.ci/run`` on the present RTL
       took 60 min 2 s (3,602 s) under ``taskset -c 0,1`` while layouts ran
       on the other six cores, so it is no measure of an idle machine, and
       no run on an idle machine was made. An earlier run under the same
       kind of load took 38 min 6 s. Earlier runs on two loaded cores
       and their stage times are in ``doc/verification.rst`` (CI time).
       Most of the time is simulation of the design, and the longest runs,
       such as ``top_e1_track`` and ``top_jammer_cn0``, need their full
       C/N0 windows. The concurrent assertions add to it, and no cheaper
       form of them has been tried.
   * - Loop multiplier margin
     - The loop engine alone meets 480 MHz by +42.1 ps (``make synth
       SYN_TOP=olt_loop SYN_FILELIST=rtl/olt_loop.f``), on the discriminator
       multiply. The mapping of the loop multipliers moves by a few hundred
       picoseconds with small changes nearby, so the margin is thin.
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
   * - Mutants proved equivalent or waived
     - Rows 5, 11, 13 and 32 are proved equivalent by eqy on the present
       table, rows 11 and 13 with their lines in the clocked blocks of the
       loop engine's gated pipeline. eqy is not part of CI. Row 32 closes
       only when sat has 120 s per partition. With 20 s, sat gave up on
       ``stopping_next`` on a loaded machine, and abc pdr, which takes
       undefined bits as free on each side, found a difference at a slot
       input of 13, past the 12 slots, in logic that the fault does not
       change. Row 37 is waived (``dv/mutants/waivers.csv``), because its
       extra loop passes read bits that are zero in simulation and undefined
       after synthesis.
   * - 10.23 Mcps acquisition
     - Coherent length is limited to 1 ms for 10.23 Mcps codes, because the
       snapshot holds 1 ms at two samples per chip. L5-band signals are
       expected to be handed over from the L1 band.
   * - Formal proofs at reduced size
     - The dump queue is proved bounded only: for 12 cycles from reset with
       two lanes dumping, and for 11 cycles with a four-channel queue whose
       covers reach a fill, a refusal and a drain. An unbounded proof did
       not finish. The drain bound is checked only in simulation. The
       hand-off is proved with channels 0 to 3 in use, behind abstract
       lanes and shadow port, and its 12-cycle answer bound rests on an
       assumed shadow port wait of 9 cycles. The DMA record proofs see the
       engines' clock gate as a wire, so the gate itself is checked in
       simulation only (``make formal``). The replica FIFO is proved for
       code lengths of 256 to 287 chips only, and longer codes rest on an
       argument that no tool checks (formal proofs section of the design).
       The replica task took 82 s of CPU time, which
       on a machine loaded to an eighth of a core each can still come near
       the 600 s limit of a task.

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
       a quarter to the CI time, and ``acq_cold`` alone would keep one CI
       worker busy for more than 20 minutes. Seed 1 of
       ``top_jammer_band1`` (about 4.4 million cycles) was moved there as
       well to shorten CI, and its seed 2 still runs in CI. ``top_count_carry``
       is there because it needs a second harness build of several minutes. On the
       present RTL, one ``make test_long TEST_JOBS=2`` run on two cores,
       with the Python environment of ``.ci/run`` on the path, passed all 8
       runs in 947 s: ``acq_cold`` (947 s), ``top_count_carry`` seeds 1
       and 2, ``top_int_change_ca``, ``top_20ms``, ``top_meas_hold``,
       ``top_jammer_cn0`` seeds 2 and 3 and ``top_jammer_band1`` seed 1.
       ``make test_long``, unlike ``.ci/run``, does not install SciPy,
       which the jammer runs need.
   * - Full-design synthesis
     - ``make synth`` of the whole block was not run on the present RTL,
       because the time went to the layouts. Its last run, on the RTL
       before the counted rewind of the code generator, met 480 MHz by
       +111.1 ps (README). ``make ports`` gives the changed ``olt_lane_core``
       +96.9 ps on its own netlist.
   * - Closing edge of the lane clock
     - The last edge before a lane's clock gate closes clears the stage
       valid flags unless an event in that cycle keeps the gate open. No
       top-level test places a loop update, ``GO``, epoch, ``ARM`` write or
       staged start in exactly that cycle. The case was run in a bench of
       ``olt_lane`` alone that is not in the repository.
   * - Reduced size of ``top_go_stopped``
     - CI builds the full-size harness only. ``top_go_stopped`` also passed
       on a harness built with ``SIM_PARAMS="Lanes=1 Cells=64"``, run by
       hand, and fails there on the RTL before the mend. ``make sim_model``,
       the model behind the pins, does not restart the count on a time base
       restart, so the test fails on it from the second run on.
   * - ``regs_byte_offsets``
     - Each read at byte offset 1, 2 or 3 is compared with the aligned read
       of the same register just before it, so the test checks that bits 1:0
       are ignored, and the values themselves only where other register
       tests check them against the model (``LATENCY_MAX`` against the
       merge probe).
   * - Hand-off LFSR states at INIT
     - No test hands a channel over at a state chip of 0 or ``RESET_CHIP``
       with ``INIT`` bits above the stage count, where the hand-off writes
       ``INIT`` masked to the stages.
   * - ``top_int_change`` on short codes
     - The CI form of the ``INT_LEN`` change runs on 0.1 ms code periods.
       The loop engine scales the FLL and the C/N0 as if a code period were
       1 ms, so the loops run with gains that do not suit these periods;
       dumps still match the model bit for bit.
   * - Coverage figures
     - ``make coverage`` measures line, branch and cover-point coverage of
       the top-level tests only; the unit benches are not built for
       coverage.
   * - Notch without a tone
     - An adapting section with no CW present stays near its starting phase
       for seconds. Started from its reset phase (0 Hz) it costs 1.2 dB of
       correlator SNR on a signal near 0 Hz (``make notch_loss``, front-end
       section of the specification). Firmware should keep ``ADAPT`` clear
       without a CW or start the section away from the band centre. With
       both sections adapting from +1 MHz and -1 MHz the sections drift
       away from the band centre, and the same target measures 0.06 dB
       ± 0.07 dB with no CW and, with one CW at +2.3 MHz, 0.06 dB ± 0.16 dB
       against section 0 alone (``SEED`` 1, after 20 ms of settling). In the
       first few milliseconds of the one-CW case the spare section sits
       near -0.3 MHz, inside the signal's main lobe.
   * - Valid before ready at the top level
     - The DMA unit test ``ready_after_valid`` and the top-level test
       ``axi_ready_after_valid`` run a memory that raises ``awready`` and
       ``wready`` only beside their valid. The top-level test runs
       ``top_gate_path`` (three channels, about 40 bursts, one measurement
       record) with every record compared with the model, and it fails on
       missing records when mutant row 3, which waits for ``wready``, is
       applied to a copy. It is the only top-level test in that mode. The
       others, including the error, reset and 96-channel tests, draw the
       readies whatever the valid.
   * - Time base carry
     - ``top_count_carry`` reaches the carry into ``COUNT_HI`` on a harness
       built with the verification parameter ``CountStart`` 60,000 frames
       before it, and checks the ``COUNT_LO`` and ``COUNT_HI`` pairs, dump
       and measurement records, starts, a hand-off, an epoch, ``pps_o`` and
       time marks across it against the model. What remains: the test
       reaches its counts through the parameter and never through
       2\ :sup:`32` frames of operation. The wrap of the count at
       2\ :sup:`64` is proved on ``olt_time`` alone and not tested. Of the
       other tests only ``top_count_carry`` runs at a ``CountStart`` above
       0. The time base properties have no concurrent twin in the
       testbenches.
   * - Cold searches through the front end
     - The refinement keeps the strongest of the grid frequency and the half
       steps either side. At 40 dB-Hz noise moves the largest sum by about
       90 Hz rms, so a search can end one half step off, which is more than
       250 Hz from truth when the truth lies near a half step. Two searches
       of an earlier top-level run (PRN 3 and PRN 8 of ``--prn 1-8 --seed
       1``, truth -234.0 Hz and +1,991.9 Hz) ended so. ``make
       acq_front_trials SEED=1 TRIALS=180`` runs cold searches through the
       model's front end, with every register at its reset value, and
       found 178 of 180 (phase within half a chip, frequency within
       250 Hz), against 172 of 180 with the earlier reset thresholds of
       one, two and three input steps. ``make acq_trials`` (20 of 20) feeds
       the engine ideal 3-bit samples and does not include the front end.
       In single-PRN top-level runs with the earlier thresholds the design
       matched the model for PRN 3 seeds 1 to 3 and PRN 8 seeds 1 to 4,
       and PRN 8 seed 3 ended with ``DETECT`` clear (peak 1.98 times the
       floor, threshold 2), so it made no hand-off. With the new thresholds
       the ``acq_cold`` scenario of ``make test_long`` (``--prn 1-8 --cn0 40
       --seed 1``) found 8 of 8 within half a chip and 250 Hz, also in the
       ``make test_long`` run on the present RTL. The scenario fails only on
       a mismatch with the model, not on this count. The single-PRN runs
       were not repeated.
   * - C/N0 under interference
     - ``top_jammer_cn0`` holds the mean of four windows of 8 dumps within
       3 dB of truth, and passes with seeds 1, 2 and 3, at 1.8 dB below
       truth in the worst channel. On the model (``make jammer_budget``,
       front-end section of the design) the dumps lie 1.8 dB below truth.
       The front end costs 1.1 dB, mostly for blanking 5 % of the samples
       and for the notch bandwidth, and the correlator with its loops
       0.7 dB. One window of 8 dumps spreads by 1.6 to 1.7 dB rms, so the
       mean of four spreads by about 0.85 dB, and a channel can be
       expected to miss the limit in about 8 % of seeds. Seeds 2 and 3 run
       in ``make test_long`` only, because each run takes about 16 million
       cycles. The specification states no C/N0 accuracy under
       interference.
   * - Correlator loss near zero carrier frequency
     - With the band at zero IF, a channel whose carrier turns less than
       about one cycle per dump does not average the 8-phase carrier
       table's phase error. On the model a channel at +100 Hz lost 0.57 dB
       in the correlator with its loops open, against 0.21 and 0.23 dB at
       -1.8 and +2.0 kHz (``make jammer_budget BUDGET_ARGS="--open-loop
       1"``). These figures come from C/N0 estimates over windows of 8
       dumps. Against the noise-free signal the table costs 0.26 dB on all
       three channels (``make loop_loss``), and the rest at +100 Hz is the
       table's phase error changing from dump to dump, which the estimate
       reads as noise. Closing the loops cost another 0.3 to 0.45 dB, which
       the next two lines explain.
   * - Code discriminator offset behind the notches
     - With both notch sections on, the open-loop code discriminator at
       spacing 2 is zero with the replica 0.028 to 0.038 chips early,
       because the sections' phase response skews the correlation peak.
       The DLL settles 0.028 to 0.039 chips early and loses 0.23 to 0.33 dB
       of signal in the band-1 jammer scenario (``make loop_loss``). The
       design states this bias as a property of the front end (front-end
       section). At spacing 1 it lost about 0.1 dB less in a 400 ms run.
       The specification states no code accuracy under interference.
   * - C/N0 estimate with the loops closed
     - The carrier loop turns the NCO after each dump by part of that
       dump's noise, so the estimate over a window of 8 dumps reads about
       0.2 dB lower with the loops closed than with the NCO words from
       truth, although the signal loses less than 0.05 dB without
       interference (``make loop_loss``). The FLL gains of the tests, which
       stay on after pull-in, add to it.
   * - Two-tone notch coverage at the top level
     - ``top_jammer_band1`` and ``top_notch_two_tone`` apply the two-tone
       limits on the design at spacings of 1 MHz and 5.4 to 6.0 MHz. The
       other spacings of the stated range are run only on the bit-exact
       NumPy copy of the cascade (``make notch_two_tone``). The limits
       need the sections started apart, and the worst frequency error over
       360 runs of that script was 4.0 kHz against the 5 kHz limit.
   * - First dump in ``top_e1_track``
     - The channels started 23 us before an epoch read 43.78 dB-Hz over
       their first full windows (``make test T=top_e1_track SEED=1``). A
       copy of the model changed back to run the loop filters on a first
       dump, built behind the harness's pins (``make sim_model``), read
       43.35 dB-Hz, so the 3 dB check also passes without the rule. The loss of about 3 dB that led to the rule was
       not seen in this configuration. The rule itself is checked by the
       bit-exact comparison of the dumps. The design without the rule
       failed it against the present model at the first dump of every
       channel (``top_jammer_cn0``, seed 1), on the record's rates.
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
       relies on the register port's request being low in the cycle after
       every ready, as ``olt_regs`` drives it. The hand-off proof assumes
       this gap. In simulation ``request_gap_a`` checks it, and
       ``pool_write_gap_a`` checks its consequence that no access starts
       in the two cycles after a ``CH_POOL`` write. No proof covers
       ``olt_regs`` together with the hand-off.
   * - Notch filter clock
     - While a disabled section's filter clock is stopped, its registers
       other than the step sequence and ``k`` keep stale values, and that
       they are reloaded before their next use rests on the schedule (design
       guide, section "Front end", Filter clock). No assertion compares
       them with an ungated copy, and ``FilterQuiet_A`` restates the
       enable. The argument is checked by the bit-exact comparisons of
       ``dfe_test`` (the ``notch`` case disables section 1 for 25 samples
       and enables it again) and of the notch and jammer tests.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Reset release across partitions
     - One synchronizer flop in ``olt_time`` drives the asynchronous reset
       of every flop of the block. Each layout times its own ``rst_ni`` as
       an input with a third of the cycle, so the release from that flop
       through the reset tree into the 19 partitions is never timed as one
       path. The chip's integration must time the recovery and removal of
       that tree, or a release flop per partition would have to be added.
   * - Acquisition LFSR stages
     - The interface gives 1 to 14 stages, and a search is not refused for
       0 or 15. The acquisition generator (``olt_acq_pkg``) and the tracking
       generator (``olt_code``) treat those two values differently, so a
       hand-off with them would not track what was found. Firmware must
       write 1 to 14.
   * - Hand-off during the acquisition soft reset
     - A hand-off that the channels answer while the soft reset waits for
       it loads its channel and clears its ``CH_POOL`` bit without setting
       ``HO_DONE``, ``HO_OK`` or ``HO_CHANNEL``, so firmware finds the
       channel only through ``CH_POOL`` (acquisition interface, soft reset).
       No test checks the status after such a reset.
   * - ``GO`` just before a time base stop
     - A ``GO`` whose take falls in the last frame read before ``CTRL.ENABLE``
       stops the time base is taken in that frame, and its load then has
       no read stage until the time base runs again. The specification
       does not say how the start sample and the load's bound apply in that
       case, and no test runs it.
   * - Free-clock registers of an idle lane
     - The stage 1 registers of the read stage, the pending update buffer
       and the armed store run on the free clock, so that an event needs no
       lane clock in its own cycle. The stage 1 registers take a new pass in
       every frame cycle also on an idle lane.
   * - Port table pairs without a driver entry
     - The APB address, write flag and data reach ``csr_req_i`` of every
       unit as wires through ``olt_regs`` from pins timed a third of the
       cycle outside the block, so the entries of those receivers (910 to
       1,440 ps) are not paired with an output entry. They leave that third
       and the wires of ``olt_regs``. ``kill_o`` of ``olt_ctx_shared``
       (1,210 ps) also reaches ``kill_i`` of ``olt_lane_ctx_acc``, which
       has no entry, because synthesis removes the logic behind that input.
       Every other receiver entry is paired with its driver so that the two
       add up to at least 2,213 ps. The hand-off request of ``olt_peak``
       into ``olt_ctx_shared`` reaches it at about 512 ps on synthesized
       netlists against the 694 ps assumed, which leaves less than the
       table's usual allowance for wires.
   * - Unused flush inputs
     - ``olt_lock_cn0``, ``olt_loop_disc`` and ``olt_loop_filter`` have a
       ``flush_i`` input that ``olt_loop`` ties low. The input and the logic
       behind it stay in their partition layouts.
   * - Assertions not written
     - No assertion checks that a PPS or epoch term falls on ``START + m x
       PERIOD`` (``olt_time_seq``), that the CORDIC answers every C/N0
       ratio request of ``olt_lock_cn0`` (the engine's schedule check leaves
       that user out), or that the address, write flag and data of a time
       base register request stay stable while it waits (``csr_stable_a``
       checks the valid only).
   * - Repeated code
     - ``olt_lfsr_cfg_t`` repeats the fields of ``olt_lfsr_def_t`` with a
       state added, ``olt_loop_state_t`` repeats the fields of
       ``olt_lock_state_t``, ``olt_armed_t`` the first eight fields of
       ``olt_update_grp_t``, and the acquisition package has its own LFSR
       step and output functions beside those of ``olt_code``. The stage
       valid shift register is written in each of the three loop
       partitions. Folding these changes the netlists of partitions that
       have signed off, so each fold needs an equivalence proof.
