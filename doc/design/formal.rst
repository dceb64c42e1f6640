Formal proofs
-------------

The units whose faults are hardest to reach in simulation carry formal
proofs: the code SRAM arbiter and port, the register file, the front-end
requantizer and the DMA ring and AXI write manager. Each property is written
twice. A proof harness in ``dv/formal/*_fv.sv`` instantiates the unit,
constrains its inputs with assumptions and states the property as a clocked
assertion of one expression, which SymbiYosys reads through ``read_slang``.
The same property is written as a concurrent assertion in a checker module
(``dv/formal/olt_unit_sva.sv`` and ``dv/formal/dma_bind.sv``), bound into the
unit and run by Verilator on random stimulus.

You run the proofs with ``make formal`` and the simulation with
``make formal_sva``. ``make formal`` runs every task of every ``.sby`` file
in ``dv/formal``, reads the property list from each elaborated model and the
result of each property from the SymbiYosys status database, and prints one
row per property. It fails on any failed, undecided or missing property and
on any tool error. A property listed in ``dv/formal/known_issues.txt`` is
reported as a known issue instead, and fails the run if it passes, so the
list stays current. Each task stops after 600 seconds and its open
properties then count as undecided. Work directories and counterexample traces are written
to ``build/formal/<file>_<task>``.

Proofs run at the real widths of ``olt_pkg``. Where a range comes from a
register rather than a width, the harness restricts it: the DMA ring is
proved for ``SIZE`` up to 5 with 16-bit indices.

Engines
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Engine
     - Use
   * - ``abc pdr``
     - Unbounded proofs of every safety property except those below
   * - ``smtbmc bitwuzla``
     - k-induction of depth 4 for the AXI address properties, which carry
       40-bit addresses that ``pdr`` handles slowly
   * - ``smtbmc yices``
     - Bounded proof of the code SRAM data properties (24 cycles from
       reset) and the cover tasks that show the bounds are reached

Properties
~~~~~~~~~~

Results are from ``make formal``. "Unbounded" means a complete proof from
reset. A cover row gives the step at which the trace reaches the bound.

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Property
     - Statement
     - Result
   * - ``arb_one_owner_a``
     - At most one of the lanes, acquisition and APB owns an SRAM cycle
     - Unbounded
   * - ``arb_grant_requested_a``
     - Every grant answers a request
     - Unbounded
   * - ``arb_lane_cycle_a``
     - In three cycles of every four a lane is granted whenever one requests
     - Unbounded
   * - ``arb_acq_cycle_a``
     - In the fourth cycle acquisition is granted whenever it requests
     - Unbounded
   * - ``arb_apb_unused_cycle_a``
     - APB is granted only in a fourth cycle that acquisition leaves unused
       or in a lane cycle that no lane requests
     - Unbounded
   * - ``arb_lane_wait_a``
     - A lane request waits at most 10 cycles, with all lanes, acquisition
       and APB requesting
     - Unbounded, each lane
   * - ``arb_acq_wait_a``
     - An acquisition request waits at most 3 cycles
     - Unbounded
   * - ``arb_lane_wait_reached_c``, ``arb_acq_wait_reached_c``
     - The waits of 10 and 3 cycles occur, so the bounds are tight
     - Reached at steps 14 and 5
   * - ``cm_rsp_in_order_a``
     - Each lane and acquisition response answers the oldest open request of
       that port and carries its tag
     - Unbounded, each port
   * - ``cm_rsp_latency_a``
     - Every request taken is answered within 2 cycles, so none is lost
     - Unbounded, each port
   * - ``cm_shadow_room_a``
     - No port has more than 3 requests open (keeps the harness queue exact)
     - Unbounded, each port
   * - ``cm_apb_once_a``
     - One APB window access is in flight at a time and is answered once
     - Unbounded
   * - ``cm_rsp_data_a``, ``cm_apb_data_a``
     - A lane, acquisition or APB read returns the word last written over APB
     - 24 cycles
   * - ``regs_slverr_with_ready_a``
     - ``PSLVERR`` is high only with ``PREADY``
     - Unbounded
   * - ``regs_ready_in_access_a``
     - ``PREADY`` is high only in an access cycle
     - Unbounded
   * - ``regs_refused_read_zero_a``
     - A refused transfer returns zero read data
     - Unbounded
   * - ``regs_refused_write_a``
     - A refused write changes no global register and starts no soft reset
     - Unbounded
   * - ``regs_strobe_low_no_unit_a``
     - A write with a strobe low reaches no unit
     - Unbounded
   * - ``regs_w1c_event_wins_a``
     - An interrupt event in the cycle of its W1C clear leaves the bit set
     - Unbounded
   * - ``regs_one_unit_a``
     - At most one unit register port is requested at a time
     - Unbounded
   * - ``regs_srst_stall_strobe_ok_a``
     - ``PREADY`` never rises for an access to a unit whose soft reset is
       pending or running, except for a write with a strobe low, which the
       register file refuses by itself
     - Unbounded
   * - ``rq_range_a``
     - Both outputs of the requantizer lie in -3 to 3
     - Unbounded
   * - ``rq_blank_zero_a``
     - A blanked sample leaves as exactly zero
     - Unbounded
   * - ``rq_sign_a``
     - A sample that is not blanked keeps its sign or becomes zero
     - Unbounded
   * - ``dma_idx_below_size_a``
     - The allocation index and ``WR_IDX`` stay below ``SIZE``
     - Unbounded
   * - ``dma_wr_behind_alloc_a``
     - ``WR_IDX`` never passes the allocation index, counted from ``RD_IDX``
     - Unbounded
   * - ``dma_full_check_a``
     - At most ``SIZE`` - 1 records are unread, and the allocation index is
       ``RD_IDX`` plus that count, so no record is placed over an unread one
     - Unbounded
   * - ``dma_ring_full_c``, ``dma_ring_wrap_c``
     - The ring fills and refuses a record, and the indices wrap
     - Reached at steps 16 and 20
   * - ``dma_w_after_aw_a``
     - Write data of a burst is never ahead of its address
     - Unbounded
   * - ``dma_w_beats_a``
     - Every burst has exactly ``AWLEN`` + 1 beats with ``WLAST`` on the last
     - Unbounded
   * - ``dma_w_source_a``
     - Beats are taken only from the ring that owns the burst, after its
       address is accepted
     - Unbounded
   * - ``dma_outstanding_a``
     - At most 8 bursts are outstanding
     - Unbounded
   * - ``dma_meas_first_a``
     - The dump ring is granted only when the measurement ring does not
       request
     - Unbounded
   * - ``dma_resp_routed_a``
     - Each write response goes to the ring of its burst, with that burst's
       last flag and response code
     - Unbounded
   * - ``dma_tally_match_a``, ``dma_slot_match_a``
     - Helper invariants: the harness counts of grants, addresses, beats and
       responses follow the write manager's own pointers, and every burst in
       flight holds the ring, length and last flag that the harness recorded
       for it. They let ``pdr`` finish the write and response tasks quickly.
     - Unbounded
   * - ``dma_aw_fixed_a``
     - Every address uses ID 0 and the fixed size, burst, cache, protection
       and strobe values
     - Unbounded
   * - ``dma_aw_in_page_a``
     - No burst crosses a 4 KB boundary
     - Unbounded
   * - ``dma_aw_as_granted_a``
     - The address and length sent are those of the granted burst
     - Unbounded

A full ``make formal`` run took about 7 minutes on two cores of a machine that
other jobs kept fully loaded, most of it in the AXI write-manager tasks.

Assumptions and what the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every harness starts from reset and applies no later reset. The simulation
bench applies two resets in mid-run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Harness
     - Assumptions and gaps
   * - Arbiter
     - None on the requests. The APB stall bound of 64 cycles is not proved,
       because lanes and acquisition that request in every cycle can hold
       APB off indefinitely. It depends on the acquisition request rate and
       is checked in simulation by the code SRAM's own assertion.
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
   * - DMA ring
     - The dump-ring instance only; the measurement ring differs in its
       address pipeline. ``SIZE`` is 0 or 2 to 5. ``BASE`` and ``SIZE``
       change only by a write while the ring is disabled with nothing in
       flight, as the register rules require, and a ``SIZE`` write clears
       ``RD_IDX``. ``RD_IDX`` only moves forward over published records.
       The scheduler places a record only when the ring accepts, each record
       is one burst with one response, and at most 8 are in flight.
   * - DMA AXI
     - Sources offer bursts inside one 4 KB page, so the proof shows that
       the write manager sends them unchanged. The splitting of the
       measurement record in ``olt_dma_meas`` and the rule that no dump
       burst is granted inside a measurement record are not proved. The
       subordinate answers only bursts whose data it has taken. Data values
       are not checked, only beat counts, order and source.

Simulation of the same properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal_sva`` builds ``dv/formal/olt_formal_tb.sv`` with Verilator and
runs 200,000 cycles (``FORMAL_CYCLES``) at seed ``FORMAL_SEED``, which takes
about 20 seconds. The bench
drives each unit within the same assumptions as its harness: lane loads
change every 4,096 cycles up to every lane requesting in every cycle, APB
transfers hit every unit with random strobes while soft resets run, the DMA
ring is resized, reset and filled by a firmware model, and the AXI
subordinate applies random backpressure. Acquisition requests are kept
sparse, as its replica FIFO makes them, because a dense acquisition load
breaks the APB stall bound noted above. The bench prints what the stimulus
reached, fails on any assertion failure or if it does not finish.

Three harness-only properties have no twin in the bench:
``cm_shadow_room_a``, which only keeps the harness queue exact, and the
helpers ``dma_tally_match_a`` and ``dma_slot_match_a``. The code SRAM checker
states the latency more strictly, as an answer exactly 2 cycles after the
grant, and adds ``cm_rsp_requested_a`` and ``cm_apb_requested_a`` for answers
without a request.

