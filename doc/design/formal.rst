Formal proofs
-------------

The units whose faults are hardest to reach in simulation carry formal
proofs: the code SRAM arbiter and port, the APB path to the code SRAM, the
acquisition replica FIFO, the register file, the front-end requantizer, the
tracking dump queue, the DMA rings with their record sources and AXI
write manager, the acquisition hand-off against APB register writes, and the
sample count of the time base.
Each property is written twice. A proof harness in
``dv/formal/*_fv.sv`` instantiates the unit, constrains its inputs with
assumptions and states the property as a clocked assertion of one
expression, which SymbiYosys reads through ``read_slang``. The same property
is written as a concurrent assertion in a checker module
(``dv/formal/olt_unit_sva.sv``, ``dv/formal/dma_bind.sv``,
``dv/formal/dma_record_bind.sv`` and ``dv/formal/olt_handoff_sva.sv``),
bound into the unit and run by Verilator on the unit testbenches. The
hand-off harness and its checker take the expected pool bits and channel
ownership from one reference module (``dv/formal/olt_handoff_ref.sv``), so
the proof and the simulation compare the design against the same rules.

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs two steps, which you can also run alone:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Contents
   * - ``formal_proofs``
     - Every task of every ``.sby`` file in ``dv/formal``. The runner reads
       the property list from each elaborated model and the result of each
       property from the SymbiYosys status database, and prints one row per
       property with its task time. It fails on any failed, undecided or
       missing property and on any tool error. Each task stops after 600
       seconds, and its open properties then count as undecided. The tasks
       of every file share two workers, the longest first, each in its own
       work folder.
   * - ``formal_unit_sva``
     - Builds the hand-off bench (``dv/formal/olt_handoff_tb.sv``) with its
       checker bound in and runs 200,000 cycles of it at ``FORMAL_SEED``.
       The DMA testbench (``dv/unit/dma``) and the register file, time
       base and code SRAM testbench (``dv/unit/platform``) carry their
       checkers in ``make test`` already, so their runs are read from the
       record of ``make test`` (``build/test_results.json``) instead of
       being built and run again. The step fails when that record is
       missing or was made on other sources, when ``test-dma`` or
       ``platform_test`` did not pass at ``FORMAL_SEED``, when ``test-dma``
       no longer runs every DMA test listed in the runner, on any
       assertion failure or failing test, and when a checker is missing
       from a built model. ``FORMAL_OWN_RUNS=1`` builds and runs the two
       benches in the formal build folder instead.
   * - ``formal_handoff``
     - Part of the two steps above. Runs only the hand-off proofs and the
       hand-off bench, for work on the hand-off or the register port.
   * - ``formal_sva``
     - Not part of ``make formal``. A random bench
       (``dv/formal/olt_formal_tb.sv``) drives the arbiter, code SRAM,
       register file, requantizer, DMA ring, write manager and dump queue
       within the proof assumptions for 200,000 cycles (``FORMAL_CYCLES``).

A property listed in ``dv/formal/known_issues.txt`` is reported as a known
issue instead, and fails the run if it passes, so the list stays current.
Work directories and counterexample traces are written to
``build/formal/<file>_<task>``.

Proofs run at the real widths of ``olt_pkg``. Where a range comes from a
register rather than a width, the harness restricts it. The dump queue is
proved at a small size, with only two of its eight lanes dumping, and again
as a small queue of two lanes and two slots (four channels). The DMA ring is
proved for ``SIZE`` up to 5 and the DMA record path for ``SIZE`` up to 4,
with 16-bit indices and 40-bit addresses. The hand-off is proved with all 96
channels in the flags, of which channels 0 to 3 (lane 0) can be pooled,
written or started.

Engines
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Engine
     - Use
   * - ``abc pdr``
     - Unbounded proofs of every safety property except those below. A
       task with more than one assertion first ORs them into one output
       (``abc orpos; pdr``), so that ``pdr`` builds one invariant for all of
       them rather than cycling through the outputs with a time limit on
       each. A failure still names its assertion, because SymbiYosys
       replays the trace on the whole model. The APB window task holds one
       assertion and runs ``pdr`` alone. The replica task also turns off
       the anytime schedule that SymbiYosys adds (``abc orpos; pdr -l``),
       because that schedule restarts on wall-clock limits and does more
       work the more the machine is loaded
   * - ``smtbmc bitwuzla``
     - k-induction of depth 4 for the AXI address properties and of depth 6
       for the measurement record split, which carry 40-bit address
       arithmetic that ``pdr`` handles slowly, and of depth 5 for the time
       base, whose 64-bit count ``pdr`` had not proved after 600 s
   * - ``abc bmc3``
     - The bounded proofs of the dump queue (12 cycles from reset with two
       lanes, and 11 cycles from reset as the small queue), which
       ``smtbmc`` takes over ten minutes to reach at those depths, and of
       the code SRAM data properties (24 cycles from reset), which
       ``bmc3`` reached in 12 s of CPU time against 61 s for
       ``smtbmc bitwuzla``
   * - ``smtbmc yices``
     - The cover tasks that show the bounds are reached

Properties and results
~~~~~~~~~~~~~~~~~~~~~~

Results are from ``make formal_proofs`` on two cores of a machine that
other jobs kept loaded. "Unbounded" is a complete proof from reset. A cover
row gives the step at which the trace reaches the bound. The time is that
of the task that holds the property, and every task of one ``.sby`` file
runs in the same call.

.. list-table::
   :header-rows: 1
   :widths: 20 11 31 11 10 6 6 5

   * - Property
     - Unit
     - Statement
     - Engine
     - Depth
     - Result
     - Time
     - Target
   * - ``arb_one_owner_a``
     - Arbiter
     - At most one of the lanes, acquisition and APB owns an SRAM cycle
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``
   * - ``arb_grant_requested_a``
     - Arbiter
     - Every grant answers a request
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``
   * - ``arb_lane_cycle_a``
     - Arbiter
     - In three cycles of every four a lane is granted whenever one requests
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``
   * - ``arb_shared_cycle_a``
     - Arbiter
     - The fourth cycle goes to acquisition or APB whenever one of them
       requests
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``
   * - ``arb_shared_turn_a``
     - Arbiter
     - When both request in the fourth cycle, it goes to the one that did
       not have the last fourth cycle either of them used
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``
   * - ``arb_lane_cycle_unused_a``
     - Arbiter
     - Outside the fourth cycle, APB and acquisition take only a cycle that
       no lane requests, APB first
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``
   * - ``arb_lane_wait_a``
     - Arbiter
     - A lane request waits at most 10 cycles, with all lanes, acquisition
       and APB requesting in any pattern
     - pdr
     - Unbounded, each lane
     - Pass
     - 3 s
     - ``formal``
   * - ``arb_acq_wait_a``, ``arb_apb_wait_a``
     - Arbiter
     - An acquisition request and an APB request each wait at most 7
       cycles, with all requesters in any pattern
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``
   * - ``arb_lane_wait_reached_c``, ``arb_acq_wait_reached_c``,
       ``arb_apb_wait_reached_c``
     - Arbiter
     - The waits of 10, 7 and 7 cycles occur, so the bounds are tight
     - yices
     - 32 cycles
     - Reached at steps 14, 13 and 9
     - 2 s
     - ``formal``
   * - ``apb_code_stall_a``
     - APB window
     - A code SRAM window transfer, from the APB port through the register
       file and the code SRAM, ends with at most 10 wait states, with lanes
       and acquisition requesting at any rate
     - pdr
     - Unbounded
     - Pass
     - 37 s
     - ``formal``
   * - ``apb_code_stall_reached_c``
     - APB window
     - A transfer with 10 wait states occurs
     - yices
     - 24 cycles
     - Reached at step 13
     - 1 s
     - ``formal``
   * - ``rep_primed_a``
     - Replica
     - After a start, the FIFO is full before the third word is finished
     - pdr
     - Unbounded, L 256 to 287
     - Pass
     - 82 s CPU
     - ``formal``
   * - ``rep_keeps_up_a``
     - Replica
     - Once full, the FIFO never runs dry while the generator runs a memory
       code, whatever the replay takes
     - pdr
     - Unbounded, L 256 to 287
     - Pass
     - 82 s CPU
     - ``formal``
   * - ``dq_first_once_a``, ``dq_second_once_a``
     - Dump queue
     - A marked dump leaves the queue once, after it arrived, with its
       channel, so none is duplicated or made up
     - bmc3
     - 12 cycles; small queue 11 cycles
     - Pass
     - 24 s; 229 s
     - ``formal``
   * - ``dq_order_a``
     - Dump queue
     - Two marked dumps leave in arrival order, lanes of one cycle in lane
       order
     - bmc3
     - 12 cycles; small queue 11 cycles
     - Pass
     - 24 s; 229 s
     - ``formal``
   * - ``dq_first_kept_a``, ``dq_second_kept_a``
     - Dump queue
     - Once the queue has drained, every marked dump that arrived has left,
       so none is lost, also when a dump was refused while the queue was full
     - bmc3
     - Small queue 11 cycles
     - Pass
     - 229 s (small queue)
     - ``formal``
   * - ``dq_fill_c``, ``dq_refuse_c``, ``dq_drain_c``
     - Dump queue
     - The small queue fills (all four channels queued), refuses a dump of a
       queued channel while full, and drains to empty after the refusal
     - yices
     - Reached at steps 4, 4 and 9
     - Pass
     - 20 s
     - ``formal``
   * - ``cm_rsp_in_order_a``
     - Code SRAM
     - Each lane and acquisition response answers the oldest open request of
       that port and carries its tag
     - pdr
     - Unbounded, each port
     - Pass
     - 13 s
     - ``formal``
   * - ``cm_rsp_latency_a``
     - Code SRAM
     - Every request taken is answered within 2 cycles, so none is lost
     - pdr
     - Unbounded, each port
     - Pass
     - 13 s
     - ``formal``
   * - ``cm_lane_offer_a``
     - Code SRAM
     - A waiting lane request is offered to the arbiter in every cycle
     - pdr
     - Unbounded
     - Pass
     - 13 s
     - ``formal``
   * - ``cm_apb_latency_a``
     - Code SRAM
     - A waiting APB window access is offered to the arbiter, and it is
       answered exactly 2 cycles after its grant
     - pdr
     - Unbounded
     - Pass
     - 13 s
     - ``formal``
   * - ``cm_shadow_room_a``
     - Code SRAM
     - No port has more than 3 requests open (keeps the harness queue exact)
     - pdr
     - Unbounded, each port
     - Pass
     - 13 s
     - ``formal``
   * - ``cm_apb_once_a``
     - Code SRAM
     - One APB window access is in flight at a time and is answered once
     - pdr
     - Unbounded
     - Pass
     - 13 s
     - ``formal``
   * - ``cm_rsp_data_a``, ``cm_apb_data_a``
     - Code SRAM
     - A lane, acquisition or APB read returns the word last written over APB
     - bmc3
     - 24 cycles
     - Pass
     - 16 s
     - ``formal``
   * - ``regs_*`` (8 properties)
     - Register file
     - APB response rules, refusals, W1C and soft-reset stalls, as listed
       under the register file assumptions below
     - pdr
     - Unbounded
     - Pass
     - 1 s
     - ``formal``
   * - ``rq_range_a``, ``rq_blank_zero_a``, ``rq_sign_a``
     - Requantizer
     - Outputs lie in -3 to 3, a blanked sample leaves as zero, and a sample
       keeps its sign or becomes zero
     - pdr
     - Unbounded
     - Pass
     - 1 s
     - ``formal``
   * - ``dma_idx_below_size_a``
     - DMA ring
     - The allocation index and ``WR_IDX`` stay below ``SIZE``
     - pdr
     - Unbounded, both rings
     - Pass
     - 160 s, 187 s
     - ``formal``
   * - ``dma_wr_behind_alloc_a``
     - DMA ring
     - ``WR_IDX`` never passes the allocation index, counted from ``RD_IDX``
     - pdr
     - Unbounded, both rings
     - Pass
     - 160 s, 187 s
     - ``formal``
   * - ``dma_full_check_a``
     - DMA ring
     - At most ``SIZE`` - 1 records are unread, and the allocation index is
       ``RD_IDX`` plus that count, so the write index never passes the read
       index and no record is placed over an unread one
     - pdr
     - Unbounded, both rings
     - Pass
     - 160 s, 187 s
     - ``formal``
   * - ``dma_publish_on_last_a``
     - DMA ring
     - ``WR_IDX`` moves exactly one record on, and only in the cycle after
       the response to the record's last burst, when none of the record's
       responses was an error and the ring is neither halted nor in soft
       reset
     - pdr
     - Unbounded, both rings
     - Pass
     - 160 s, 187 s
     - ``formal``
   * - ``dma_room_rule_a``
     - DMA ring
     - A decision at an open ring compares the next allocation index with
       ``RD_IDX`` as it stood in the cycle before, so a ``RD_IDX`` write
       frees room from the completion cycle of its APB transfer
     - pdr
     - Unbounded, both rings
     - Pass
     - 160 s, 187 s
     - ``formal``
   * - ``dma_ring_full_c``, ``dma_ring_wrap_c``, ``dma_room_edge_c``
     - DMA ring
     - The ring fills and refuses a record, the indices wrap, and a record
       is placed in the first cycle that sees the room a ``RD_IDX`` write
       freed
     - yices
     - 30 cycles
     - Reached at steps 16, 20 and 7
     - 17 s
     - ``formal``
   * - ``dma_w_after_aw_a``, ``dma_w_beats_a``, ``dma_w_source_a``
     - DMA AXI
     - Write data is never ahead of its address, every burst has exactly
       ``AWLEN`` + 1 beats with ``WLAST`` on the last, and beats come from
       the ring that owns the burst
     - pdr
     - Unbounded
     - Pass
     - 58 s
     - ``formal``
   * - ``dma_outstanding_a``, ``dma_meas_first_a``, ``dma_resp_routed_a``
     - DMA AXI
     - At most 8 bursts are outstanding, the dump ring is granted only when
       the measurement ring does not request, and each response goes to the
       ring of its burst with that burst's last flag and response code
     - pdr
     - Unbounded
     - Pass
     - 70 s
     - ``formal``
   * - ``dma_aw_fixed_a``, ``dma_aw_in_page_a``, ``dma_aw_as_granted_a``
     - DMA AXI
     - Fixed ID and attributes, no burst across 4 KB, and the address and
       length sent are those granted
     - bitwuzla
     - k-induction, 4
     - Pass
     - 2 s
     - ``formal``
   * - ``dma_tally_match_a``, ``dma_slot_match_a``
     - DMA AXI
     - Auxiliary invariants that tie the harness counts to the write manager's
       pointers
     - pdr
     - Unbounded
     - Pass
     - 58 s
     - ``formal``
   * - ``dma_page_a``
     - DMA
     - No AXI burst crosses a 4 KB boundary, with the real dump and
       measurement sources behind the write manager
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``
   * - ``dma_meas_split_a``
     - DMA
     - The bursts of a measurement record start at ``BASE`` + slot x 3,136
       and follow on without gap or overlap to 392 beats, and only the final
       one carries the last flag, so the split never crosses 4 KB (by
       ``dma_page_a``) and never leaves the record
     - bitwuzla
     - k-induction, 6
     - Pass
     - 3 s
     - ``formal``
   * - ``dma_split_slot_a``, ``dma_split_follow_a``
     - DMA
     - Auxiliary invariants that tie the harness slot count and open record to
       the ring's allocation index and the source's burst address
     - bitwuzla
     - k-induction, 6
     - Pass
     - 3 s
     - ``formal``
   * - ``dma_meas_first_burst_c``, ``dma_meas_page_cut_c``,
       ``dma_dump_after_meas_c``
     - DMA
     - A record's first burst, a burst cut short at a 4 KB boundary, and a
       dump burst after the measurement ring halts in mid-record occur from
       reset, so the harness constraints leave the split reachable
     - yices
     - 40 cycles
     - Reached at steps 7, 10 and 21
     - 4 s
     - ``formal``
   * - ``dma_meas_priority_a``
     - DMA
     - The measurement ring has strict priority at burst granularity: no
       dump burst is granted while the measurement source offers one
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``
   * - ``dma_no_dump_in_meas_a``
     - DMA
     - No dump burst is granted between the first and the last burst of a
       measurement record, unless the measurement ring halts or is reset
     - pdr
     - Unbounded
     - Pass
     - 3 s
     - ``formal``

   * - ``ho_apb_no_row_write_a``, ``ho_apb_no_ctrl_event_a``
     - Hand-off
     - No APB descriptor word reaches the shadow row, and no ``GO``, stop
       or ``ARM`` leaves the register port, for a channel whose
       ``CH_POOL`` bit is set
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_apb_refused_a``
     - Hand-off
     - A descriptor write to a channel whose ``CH_POOL`` bit is set when it
       is answered is answered with an error
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_owned_no_row_write_a``, ``ho_owned_no_ctrl_event_a``,
       ``ho_owned_refused_a``
     - Hand-off
     - From the take until the chosen channel's ``GO`` is pending, no APB
       descriptor word reaches its shadow row, no ``GO``, stop or ``ARM``
       of it leaves the register port, and every descriptor or
       ``CH_CTRL`` write to it is answered with an error, also after an
       APB ``CH_POOL`` write has cleared its bit. The chosen channel is the
       lowest pooled idle one at the take. A soft reset or an answer
       without a load ends the window.
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_load_idle_a``
     - Hand-off
     - When it loads, the channel is idle (no ``GO`` pending, not
       starting, not active), so an APB ``GO`` never starts it first
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_load_free_a``, ``ho_load_lowest_a``
     - Hand-off
     - A hand-off loads a channel that was pooled and idle (no ``GO``
       pending, not starting, not active) when the request was taken, and
       the lowest such channel
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_load_still_free_a``
     - Hand-off
     - When it loads, the channel is still pooled and idle, unless an APB
       ``CH_POOL`` write cleared its bit since the take (the hand-off then
       wins)
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_load_clears_pool_a``
     - Hand-off
     - In the cycle after a load the channel's ``CH_POOL`` bit is clear,
       also when an APB write sets it in the load cycle, so APB owns the
       channel from then on
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_pool_exact_a``
     - Hand-off
     - ``CH_POOL`` equals a model that changes only by APB writes to
       ``CH_POOL`` and by the load of the hand-off that takes the channel
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_load_once_a``
     - Hand-off
     - No hand-off loads a channel that an earlier hand-off loaded, unless
       an APB write has set its ``CH_POOL`` bit since
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_none_free_a``, ``ho_found_a``
     - Hand-off
     - With no pooled idle channel at the take, the hand-off loads nothing
       and answers ``ok`` low, so no pool bit changes. With one, it answers
       ``ok`` high unless a tracking soft reset meets it
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_answer_a``
     - Hand-off
     - Each answer belongs to an open request, and ``ok`` and ``channel``
       report the load it made
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_answer_bound_a``
     - Hand-off
     - A request is answered within 12 cycles once the shadow port is ready
       and no tracking soft reset runs, given a port grant within 9 cycles
     - pdr
     - Unbounded
     - Pass
     - 60 s
     - ``formal``
   * - ``ho_pool_write_gap_a``
     - Hand-off
     - No register access starts in the two cycles after the first cycle
       of a ``CH_POOL`` write, which the hold of the chosen channel relies
       on. It follows from the assumed request gap after every ready and
       the answer in the write's second cycle. ``pool_write_gap_a`` in
       ``olt_ctx_csr`` checks the same in every simulation.
     - pdr
     - Unbounded
     - Pass
     - 171 s
     - ``formal``
   * - ``ho_race_load_c``, ``ho_race_refused_c``, ``ho_none_free_c``,
       ``ho_apb_refused_c``, ``ho_second_load_c``, ``ho_answer_bound_c``,
       ``ho_pool_write_gap_c``
     - Hand-off
     - A load after an APB write cleared the chosen bit, an APB ``GO`` to
       the chosen channel after its bit was cleared that is refused before
       the load, an answer with no channel, a refused descriptor write, a
       second load, an answer after exactly 12 cycles, and an access
       starting three cycles after the first cycle of a ``CH_POOL`` write
       occur from reset, so the 12-cycle bound and the three-cycle gap are
       tight
     - yices
     - 24 cycles
     - Reached at steps 6, 9, 5, 6, 10, 15 and 5
     - 112 s
     - ``formal``
   * - ``tb_count_start_a``, ``tb_count_step_a``, ``tb_count_hold_a``
     - Time base
     - The sample count is ``CountStart`` (0 in the proof) in the first
       frame after the enable, steps
       by exactly one (modulo 2\ :sup:`64`) into every later frame across
       every carry, and holds for the rest of the frame
     - bitwuzla
     - k-induction, 5
     - Pass
     - 4 s
     - ``formal``
   * - ``tb_count_frame_a``, ``tb_slot_a``
     - Time base
     - The count and the slot are the frame and slot of the cycle on a grid
       that starts with the first band-0 strobe after the enable
     - bitwuzla
     - k-induction, 5
     - Pass
     - 4 s
     - ``formal``
   * - ``tb_count_lo_a``, ``tb_count_hi_a``
     - Time base
     - A ``COUNT_LO`` read returns bits 31:0 of the frame of its answer cycle,
       and a ``COUNT_HI`` read returns bits 63:32 of the frame of the last
       ``COUNT_LO`` read, so the two words form one count across the carry
       between them
     - bitwuzla
     - k-induction, 5
     - Pass
     - 4 s
     - ``formal``
   * - ``tb_frame_count_a``, ``tb_frame_stopped_a``
     - Time base
     - The lanes see frame ``n`` with count ``n`` from the cycle in which
       frame ``n + 2`` starts, 24 cycles after its own start, and see no
       frame while the time base is stopped
     - bitwuzla
     - k-induction, 5
     - Pass
     - 4 s
     - ``formal``
   * - ``tb_mark_count_a``
     - Time base
     - A time mark is raised 3 cycles after the input was first seen high,
       only when the time base ran in that cycle and the two after it, and
       holds that cycle's frame and slot
     - bitwuzla
     - k-induction, 5
     - Pass
     - 4 s
     - ``formal``
   * - ``tb_count_next_a``, ``tb_count_quarters_a``, ``tb_raw_count_a``,
       ``tb_count_hi_match_a``, ``tb_grid_match_a``
     - Time base
     - Auxiliary invariants for the induction. The next count equals the
       count plus one from slot 4 on (the design's own ``count_next_a``),
       and in slots 1 to 3 its stepped quarters and their carry do. The
       raw stage, the captured ``COUNT_HI`` and the lock and slot registers
       match the grid
     - bitwuzla
     - k-induction, 5
     - Pass
     - 4 s
     - ``formal``

The task times are those of the ``formal_proofs`` printout, except for the
replica rows, which give the CPU time of the task because the machine was
loaded (186 s of wall time in ``python3 dv/formal/run_formal.py
olt_acq_replica``). The rows of
the AXI write manager and of the code SRAM data give the times of a full
``make formal`` with the present engines, on two workers at a load average
of about 15 on 8 cores, which passed all 104 properties and the 10 checks
of ``formal_unit_sva`` in 5 minutes 43 seconds. The hand-off
rows give the times of ``make formal_handoff`` after the register port was
made to refuse writes to the channel that a hand-off holds. It passed all 23
hand-off properties and its bench, and took 1 minute 39 seconds on six
cores. A full ``make formal`` after that change passed all 93 properties of
``formal_proofs`` and the 9 checks of ``formal_unit_sva``, and took 18
minutes 26 seconds on six cores of the loaded machine, with two proof tasks
and two build jobs at a time (hand-off ``prove`` 71 s, ``cover`` 23 s). The
full run before the change passed all 89 properties and took 11 minutes 39
seconds. Tasks of one ``.sby`` file run two at a
time. A full ``make formal`` took 11 minutes 44
seconds on two cores of a machine that other jobs kept loaded (load average
about 7 to 11 on 8 cores), most of it in the AXI write-manager and replica
tasks, and the rest for building and running the two unit testbenches. The
rows of the arbiter, APB window, replica and dump queue give the times of
that run, and the other rows those of an earlier run. ``make formal_sva``
at seed 1 ran its 200,000 cycles with no failing assertion, and the dump
queue took 60,259 dumps in it. The same run with ``dq_kept_a`` added also
passed, and after the bench's last reset the queue filled with all 96
channels once and drained once. The ``small`` and ``cover`` rows of the
dump queue are from ``python3 dv/formal/run_formal.py olt_dump_queue`` on a
machine with a load average of about 30 on 8 cores, where the ``bmc`` task
took 321 s against its 24 s in the run above.

The rows of ``ho_pool_write_gap_a`` and of the hand-off covers give the task
times of a later ``make formal_handoff`` on two shared cores, which passed
all 25 hand-off properties and the bench.

The time base rows give the task time of a full ``make formal
FORMAL_OWN_RUNS=1`` under ``taskset -c 0,1`` at a load average of about 3 on
8 cores. It passed all 121 properties of ``formal_proofs``, the 15 of the
time base among them, and the 10 checks of ``formal_unit_sva``, and took 7
minutes 18 seconds (468 s CPU). A plain ``make formal`` in a fresh clone
passed the same 121 properties and the hand-off bench in 3 minutes 45
seconds, and its ``formal_unit_sva`` step failed on the DMA and platform
checks, because the clone held no record of ``make test``.

Bounds at the ports
~~~~~~~~~~~~~~~~~~~

Two bounds are composed from the rows above rather than proved in one
harness, because ``pdr`` does not finish them on the code SRAM with its
shadow queues within the task time. The APB bound is proved end to end by
``apb_code_stall_a``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Bound
     - Result
     - Composed from
   * - A lane request is answered within 128 cycles with all lanes
       requesting
     - 13 cycles
     - ``cm_lane_offer_a``, ``arb_lane_wait_a`` (10 cycles of waiting, then
       taken) and ``cm_rsp_latency_a`` (answered 2 cycles later)
   * - Acquisition is granted at least one cycle in eight while it
       requests, which the replica proofs assume of the port
     - Taken within 8 cycles of its offer
     - ``arb_acq_wait_a`` (7 cycles of waiting), the ready flop of
       ``olt_codemem`` (taken in the cycle after the pick) and
       ``cm_rsp_latency_a`` (answered 2 cycles later)

``WR_IDX`` is published only after the last write response of a record by
the conjunction of ``dma_meas_split_a`` (only a record's final burst carries
the last flag), ``dma_resp_routed_a`` (a response carries the last flag of
its own burst, and responses return in burst order) and
``dma_publish_on_last_a``.

Replica FIFO at every code length
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A memory-code search runs a code of 256 to 10,230 chips, because a start
with a shorter or longer ``L`` is refused. The replica proofs hold the
length at 256 to 287 chips, where the last word of the code holds 32 chips
(at 256) or 1 to 31 chips. They stand for the longer codes for the reasons
below.

The FIFO count, the request handshake and ``valid_o`` see the code length in
one place only: the chip at which the code wraps, which ends the last word
early. The word addresses and the data enter neither property, and the
harness leaves the data free. To the FIFO a code is therefore a sequence of
pops spaced by whole words of 64 half-chips, with one short word of
``2 (L mod 32)`` half-chips in each period (none when ``L`` is a multiple
of 32), and a start adds a first word that begins anywhere inside a word.
The proved lengths give every value of ``L mod 32``, with eight whole words
between two short words. A longer code with the same remainder only has
more whole words between them.

Those extra whole words give the generator no state that the proved lengths
lack. A whole word lasts at least 64 cycles, and the FIFO refills a popped
word within 13 cycles and a second one within 21 (see the acquisition
replica FIFO in the code SRAM section), so both words that a short word and
the word before it free are back before the first whole word after the short
word ends. From then on each whole word takes one word out and the port puts
it back before the next pop, with the port wait and the replay's stalls as
free as in the proof. The proved lengths run this cycle for up to seven
words before each short word. ``rep_primed_a`` looks at the first three
words after a start only, and every sequence of three word lengths that a
longer code can give there (a partial word, then whole words or the short
word) also follows a start at the proved length with the same remainder.

This argument is not checked by a tool. The proofs cover the two properties
at 256 to 287 chips only, with the 8-cycle port bound composed from the
arbiter proofs and assumed in the harness. In simulation the same two
assertions run inside ``olt_acq_replica`` in every memory-code search, which
is 342 and 511 chips in the top-level tests and 511 chips in the acquisition
testbench. The replica's bits are not checked by the proof. The search
results that the tests compare with the model and with NumPy check them.

Assumptions and what the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every harness starts from reset and applies no later reset. The unit
testbenches apply resets in mid-run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Harness
     - Assumptions and gaps
   * - Arbiter
     - None on the requests.
   * - APB window
     - ``olt_regs`` and ``olt_codemem`` together. The APB manager follows
       the protocol. The other units answer only a request, and a soft
       reset runs only after its request. Lanes and acquisition hold a
       request until it is taken and request at any rate. The RAM wrapper
       is replaced by a model without contents
       (``dv/formal/olt_ram_1p_timing_fv.sv``), because the proof is about
       timing only.
   * - Replica
     - A memory code of 256 to 287 chips in one of the 48 slots, both held
       (see `Replica FIFO at every code length`_ for longer codes). Starts,
       clears and the replay's ready are free. The port takes a request
       within 8 cycles of its first offer (the arbiter bound above) and
       answers it 2 cycles after the take with free data. The LFSR source,
       which has no FIFO, is not part of the harness.
   * - Dump queue
     - The slot counts 0 to 11 from reset and only lanes 0 and 1 dump (the
       small size). The loop engine takes a dump at least every 8 cycles.
       The solver marks two accepted dumps by their counts, and no other
       dump carries either count. The dump stores are replaced by a model
       (``dv/formal/olt_ram_1p_dump_fv.sv``) that keeps, per entry, only
       the mark and the channel. The ``bmc`` task is bounded at 12 cycles
       from reset, so it covers the first few dumps of each lane and not a
       full queue. The ``small`` and ``cover`` tasks (``DQ_SMALL``) use a
       slot count of 0 to 1 and fixed marks (counts 1 and 2, every other
       dump 0), which lose nothing because the queue never reads a count.
       Their queue of four channels fills at step 4, refuses a dump at step
       4 and is empty again at step 9, so the bound of 11 cycles covers a
       fill, a refusal and the drain after it. A lane dumping a queued
       channel is a design error that the RTL's own ``overflow_a`` flags
       in simulation, so the refusal has no simulation counterpart. The
       drain bound of 96 x 8 + 12 cycles of the full queue cannot be reached
       within these depths and is checked only by the concurrent assertion
       below.
   * - Code SRAM
     - Lane, acquisition and APB requests are held until taken. The RAM
       wrapper is replaced by a model that keeps one bit of one word, both
       chosen by the solver and held, and returns free data elsewhere, so
       the data result holds for every word and bit. The data proofs are
       bounded at 24 cycles.
   * - Register file
     - The APB manager follows the protocol. Units answer only a request
       and their answers are otherwise free. A unit raises its soft-reset
       busy only after the request. Refusals inside a unit are that unit's
       responsibility and are not covered.
   * - Requantizer
     - None. Thresholds are free.
   * - Time base
     - The whole ``olt_time`` with free sample strobes, front-end returns,
       register requests and time-mark input. Register addresses are word
       aligned. ``enable_i`` (``CTRL.ENABLE``) is low while the block is in
       reset and in the first cycle after it, because ``olt_regs`` shares
       the block reset and sets the bit at the earliest from a write in that
       cycle. Without that, a time-mark input held high through reset is
       taken as an edge in the first cycle after it, whereas the interface
       places the edge before frame 0. The count is read from the
       design's ``count_q`` and the time-mark capture from its registers.
       The PPS and epoch sequences, the slip counters and the frame's
       samples are not checked. The undefined positions of the count's
       quarter select are left free (``setundef -anyseq``).
   * - DMA ring
     - Both ring instances (``prove`` for the dump ring, ``meas`` for the
       measurement ring). ``SIZE`` is 0 or 2 to 5. ``BASE`` and ``SIZE``
       change only by a write while the ring is disabled with nothing in
       flight, as the register rules require, and a ``SIZE`` write clears
       ``RD_IDX``. ``RD_IDX`` only moves forward over published records.
       The scheduler places a record only when the ring accepts, at most 8
       records are in flight, and a dump record is one burst with one
       response. A measurement record has any number of responses, and the
       ring may see no burst in flight between them.
   * - DMA AXI
     - Sources offer bursts inside one 4 KB page (shown for the real
       sources by ``dma_page_a``). The subordinate answers only bursts whose
       data it has taken. Data values are not checked, only beat counts,
       order and source.
   * - DMA record path
     - The whole ``olt_dma`` with its register file, both rings, the
       measurement source and the write manager. The dump staging RAM is
       replaced by a model (``dv/formal/olt_dma_staging_fv.sv``) that
       offers a head record and beats in any cycle, so dump traffic is
       arbitrary. Register accesses are free, except that a ``SIZE`` write
       carries at most 4. ``meas_valid`` is free. The subordinate answers
       only bursts whose data it has taken, with any response code.
       Record contents are not checked. The engines' clock gate is replaced
       by a model that passes the clock (``dv/formal/olt_clk_gate_fv.sv``),
       so the proofs see the engines in every cycle. That the closed gate
       changes nothing is checked only in simulation, by
       ``engine_quiet_a``.
   * - Hand-off
     - ``olt_ctx_csr``, ``olt_handoff`` and ``olt_ctx_flags`` as
       ``olt_ctx`` connects them (``dv/formal/olt_handoff_slice.sv``), with
       the lanes and the shadow descriptors replaced by free inputs. The
       register port follows ``olt_regs``: a request is held until its
       ready, no request is offered in the cycle after every ready (the
       request gap of the register port, checked in simulation by
       ``request_gap_a``) or while the tracking soft reset runs, and the
       soft reset is otherwise free.
       Acquisition holds a request until its answer and drops it for one
       cycle after. The shadow port is ready from at most 48 cycles after
       reset on, grants only what is requested, answers a register row in
       the cycle after its grant with free data, and grants a waiting
       hand-off row write within 9 cycles. That figure comes from the
       port's priority (one register read-modify-write in progress and the
       ``START_COUNT`` write-backs of four lanes at 2 cycles each) and is
       assumed, not proved, because ``olt_shadow`` is not in the slice. A
       lane takes ``GO`` or stop only as the flags show them, takes
       ``GO`` only of an idle channel, and a channel leaves idle only in
       the cycle after its ``GO`` is taken. Loads, commits and the loop
       engine's commit takes are tied off, so ``ARM`` runs only as far as
       the register port. Only channels 0 to 3 can be pooled, written or
       started (``CH_POOL`` words 1 and 2 are not written).

Concurrent assertions in the unit testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal_unit_sva`` binds the checkers into the DMA testbench
(``u_ring_sva`` in both rings, ``u_axi_sva`` in the write manager and
``u_dma_sva`` in ``olt_dma``) and into the platform testbench
(``u_arbiter_sva``, ``u_codemem_sva`` and ``u_regs_sva``). The checkers
state the proved properties as implications and sequences. They differ from
the harnesses in these points:

- The ring index checks need firmware that moves ``RD_IDX`` forward over
  published records only. The DMA ``regs`` test writes ``RD_IDX`` outside
  that rule on purpose, which suspends them until the ring is emptied by a
  soft reset or a ``SIZE`` write.
- ``cm_lane_answer_a`` and ``cm_apb_stall_a`` check the code SRAM port
  bounds of 128 and 10 cycles, and ``u_regs_sva.apb_code_stall_a`` checks
  that a code SRAM window transfer has its ready within 11 access cycles.
- ``rep_primed_a`` and ``rep_keeps_up_a`` are assertions of
  ``olt_acq_replica`` itself, so they run in every acquisition test, unit
  and top level.
- The dump queue checker (``u_dump_queue_sva``, ``dq_once_a``,
  ``dq_order_a``, ``dq_drain_a`` and ``dq_kept_a``) keeps every accepted
  dump in arrival order and compares each dump taken with the oldest, field
  for field, checks that the oldest leaves within 96 x 8 + 12 cycles of its
  arrival, and that the checker holds no dump once the queue has drained.
  Its cover properties ``dq_fill_c`` and ``dq_drain_c`` mark all 96
  channels queued and the drain after it, and the bench prints how often
  each was reached.
  It runs in the random bench of ``make formal_sva``, which drives the full
  queue (eight lanes, all 96 channels at once in stretches) with a loop
  engine that takes a dump at least every 8 cycles.
- ``dma_record_addr_a`` checks in every ring that a record is placed at
  ``BASE`` + index x record size. It has no proof, because the proofs run
  at a ``SIZE`` of at most 5 (see the open issue below).
- The hand-off checker (``u_handoff_sva``) states the 17 hand-off
  properties as implications, and ``ho_answer_bound_a`` as a bounded
  delay. It is bound into the hand-off slice in a random bench
  (``dv/formal/olt_handoff_tb.sv``) that drives 16 channels of lanes 0 and
  1 within the proof assumptions, with ``CH_POOL``, ``GO``, stop and
  descriptor writes, hand-off requests and tracking soft resets. It does
  not write ``ARM``, because the slice has no loads to retire an early
  ``ARM``. At seed 1 the bench made 2,385 loads and 4,226 answers with no
  channel, 11 hand-offs met a soft reset, 3,400 descriptor writes to
  pooled channels were refused, and 2 writes were refused because a
  hand-off held the channel after its pool bit was cleared.
- The harness-only invariants (``cm_shadow_room_a``, ``dma_tally_match_a``,
  ``dma_slot_match_a``, ``dma_split_slot_a``, ``dma_split_follow_a``) have
  no twin.
- The time base properties have no twin checker. Only the design's own
  ``count_next_a`` runs in simulation, in every test that has the time
  base.

To show that the bound checkers are active, the deliberate test bugs below
were each applied once to a copy of ``rtl`` and run with
``dv/formal/run_unit_sva.py --rtl <copy>``. They are not part of any
target.

.. list-table::
   :header-rows: 1
   :widths: 6 24 30 40

   * - Bug
     - File
     - Change
     - Bound assertions that failed
   * - 1
     - ``olt_dma_meas.sv``
     - Measurement burst not cut at the 4 KB page
     - ``u_axi_sva.dma_aw_in_page_a`` in 5 of 7 DMA tests
   * - 2
     - ``olt_dma_axi.sv``
     - Dump burst granted without checking the measurement request
     - ``u_axi_sva.dma_meas_first_a`` and ``u_dma_sva.dma_no_dump_in_meas_a``
       in 5 of 7 DMA tests
   * - 3
     - ``olt_dma_ring.sv``
     - A record completes on any write response, not only its last
     - ``u_ring_sva.dma_publish_on_last_a`` and ``dma_wr_behind_alloc_a`` in
       the measurement ring, 6 of 7 DMA tests
   * - 4
     - ``olt_dma_ring.sv``
     - The full check always finds room
     - ``u_ring_sva.dma_full_check_a`` and ``dma_wr_behind_alloc_a`` in 4 of
       7 DMA tests
   * - 5
     - ``olt_code_arbiter.sv``
     - APB granted ahead of acquisition in the fourth cycle
     - None (see below)
   * - 6
     - ``olt_code_arbiter.sv``
     - Round-robin pointer never advances
     - ``u_arbiter_sva.arb_lane_wait_a`` for lanes 2 to 7 (and the unit's own
       ``lane_wait_bound_a``)

The unit's own assertions fired as well where they cover the same rule
(``aw_in_page_a``, ``burst_in_page_a`` and ``grant_one_hot_a``).

Bug 5 gives APB the fourth cycle ahead of a waiting acquisition request in
``olt_code_arbiter.sv``. The platform testbench passed with it, because it
never has acquisition and an APB window access waiting in the same fourth
cycle, so that collision is covered by the proofs only. Bugs 5 and 6 were
run on the arbiter before acquisition and APB took turns in the fourth
cycle, and were not repeated after that change.

The same kind of deliberate test bug, each applied once to a copy, shows
that the new proofs can fail:

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - File
     - Change
     - Proof result
   * - ``olt_dma_meas.sv``
     - Measurement burst not cut at the 4 KB page
     - ``dma_page_a`` fails at step 12
   * - ``olt_dma_meas.sv``
     - Page increment dropped from the next burst address
     - ``dma_split_follow_a`` not proved (induction fails)
   * - ``olt_dma_meas.sv``
     - Last flag on any burst of 16 beats or fewer remaining
     - ``dma_meas_split_a`` not proved (induction fails)
   * - ``olt_code_arbiter.sv``
     - APB ahead of acquisition in the fourth cycle (bug 5), run on the
       arbiter before the turn
     - ``arb_acq_cycle_a`` and ``arb_apb_unused_cycle_a`` fail at step 5
   * - ``olt_code_arbiter.sv``
     - APB never granted in an idle lane cycle, run on the arbiter before
       the turn
     - ``arb_apb_wait_a`` fails at step 38
   * - ``olt_code_arbiter.sv``
     - No turn: acquisition always first in the fourth cycle (the arbiter
       before this change)
     - ``arb_apb_wait_a`` fails at step 10 and ``apb_code_stall_a`` at
       step 18
   * - ``olt_time.sv``
     - No carry into bits 47:32 of the next count (the carry between the
       two register words)
     - Induction fails on ``tb_count_quarters_a``, and with that invariant
       removed on ``tb_count_next_a``. The base case passes, because the
       carry is 2\ :sup:`32` frames from reset
   * - ``olt_time.sv``
     - ``COUNT_HI`` reads the live upper half instead of the captured one
     - Induction fails on ``tb_count_hi_a``
   * - ``olt_time.sv``
     - The raw stage takes the next count instead of the count
     - Induction fails on ``tb_raw_count_a`` (the base case of 5 cycles
       ends before the first frame reaches the lanes)
   * - ``olt_dump_queue.sv``
     - Lanes of one head entry read highest first
     - ``abc bmc3`` finds a failure in 12 s, after which SymbiYosys stops
       while converting the trace, so the runner reports all three ``dq_*``
       properties as ERROR. In ``make formal_sva`` (20,000 cycles, seed 1)
       the checker's ``dq_order_a`` fails 2,013 times

The hand-off proofs were shown to fail with the deliberate test bugs below,
each applied once to a copy of ``rtl`` and run with the ``prove`` task alone.
``abc pdr`` stops at the first failing assertion, so where a bug breaks
several properties, a second run kept only the named one. Each bug was also
run through ``dv/formal/run_unit_sva.py --bench handoff --rtl <copy>``, and
the checker reported the failures in the last column. They are not part
of any target.

.. list-table::
   :header-rows: 1
   :widths: 18 30 26 26

   * - File
     - Change
     - Proof result
     - Bound assertions that failed
   * - ``olt_ctx_csr.sv``
     - ``CH_POOL`` left out of the descriptor word refusal
     - ``ho_apb_no_row_write_a`` fails at step 9, and alone
       ``ho_apb_refused_a`` at step 12
     - ``ho_apb_no_row_write_a``, ``ho_apb_refused_a``
   * - ``olt_ctx_csr.sv``
     - ``CH_POOL`` left out of the ``CH_CTRL`` write refusal
     - ``ho_apb_no_ctrl_event_a`` fails at step 5
     - ``ho_apb_no_ctrl_event_a``, ``ho_apb_refused_a``
   * - ``olt_ctx_flags.sv``
     - A load leaves the pool bit set
     - ``ho_load_clears_pool_a`` and ``ho_pool_exact_a`` fail at step 7,
       and alone ``ho_load_once_a`` at step 16
     - ``ho_load_clears_pool_a``, ``ho_pool_exact_a``
   * - ``olt_handoff.sv``
     - The free set is taken as every channel
     - ``ho_load_free_a`` and ``ho_load_still_free_a`` fail at step 5
     - ``ho_load_free_a``, ``ho_load_still_free_a``, ``ho_none_free_a``,
       ``ho_load_once_a``
   * - ``olt_handoff.sv``
     - The highest free channel is picked
     - ``ho_load_lowest_a`` fails at step 5
     - ``ho_load_lowest_a``
   * - ``olt_handoff.sv``
     - ``ok`` is set from the pick, not from the load
     - ``ho_answer_a`` fails at step 6
     - ``ho_answer_a``
   * - ``olt_handoff.sv``
     - The answer does not wait for the row write
     - ``ho_found_a`` fails at step 10
     - ``ho_found_a``
   * - ``olt_handoff.sv``
     - The chosen channel is never held (``own_o`` tied low)
     - ``ho_owned_no_ctrl_event_a`` fails at step 12
     - ``ho_owned_no_ctrl_event_a``, ``ho_owned_no_row_write_a``,
       ``ho_owned_refused_a``
   * - ``olt_handoff.sv``
     - A request is taken only while a channel is free
     - ``ho_load_free_a`` and ``ho_none_free_a`` fail at step 5, and alone
       ``ho_answer_bound_a`` at step 32
     - ``ho_answer_bound_a``

Hand-off response bound
~~~~~~~~~~~~~~~~~~~~~~~

The specification gives no cycle bound for the hand-off answer. It requires
only that the channel start at ``S``, 4,096 frames (49,152 cycles) after the
hand-off computation begins. The hand-off port takes the request, picks the
channel in the next cycle and requests the bank port in the third, and
``done`` follows one cycle after the row write. ``ho_answer_bound_a`` proves
the answer within 12 cycles of a request once the shadow port is ready and
no tracking soft reset runs, given the assumed port wait of 9 cycles.

Not done
~~~~~~~~

- The hand-off proof assumes the 9-cycle wait of the shadow port and does
  not prove it, and it uses abstract lanes with loads and ``ARM`` commits
  tied off (see the assumptions above).
- The dump queue is proved at two lanes for 12 cycles and as a small queue
  of four channels for 11 cycles, with no unbounded proof. ``abc pdr``
  had not finished on either size after several minutes when it was tried,
  and k-induction was not tried. The drain bound of the full queue has no
  proof (see the assumptions above).
- The time base proof ends at the ports of ``olt_time`` and runs at
  ``CountStart`` 0. That the channels and the measurement latch carry the
  frame's count into dump and measurement records is checked only by the
  tests (past 2\ :sup:`32` frames by ``top_count_carry``), and the PPS and
  epoch comparisons against the count are not proved.
