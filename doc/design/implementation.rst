Implementation
--------------

Synthesis and timing
~~~~~~~~~~~~~~~~~~~~

The block is synthesized with Yosys and timed with OpenSTA on ASAP7 at the
slow corner (RVT, SS) and 480 MHz, a period of 2,083 ps. You run it on the
full design or on one unit alone::

   make synth SYN_TOP=olt_dma SYN_FILELIST=rtl/olt_dma.f SYN_OUT=build/syn/olt_dma

Without arguments it synthesizes ``olt_top`` from ``rtl/olt.f`` into
``build/syn``. The design is read with ``read_slang`` and ``SYNTHESIS``
defined, so assertions are left out. Every RAM wrapper over 4,096 bits is
built from the ``fakeram7`` macros, which are read from their Liberty files as
black boxes. The units named in ``SYN_KEEP`` keep their boundaries and
everything inside a unit is flattened, so that the mapper can buffer nets that
fan out into submodules. The make target exits with an error when the worst
setup slack is negative.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Output
     - Contents
   * - ``cells.txt``, ``cells_flat.txt``
     - Cell counts per unit and for the flat netlist
   * - ``timing_summary.txt``
     - Period, worst setup slack and total negative slack
   * - ``timing_groups.rpt``
     - The worst path into each of the 40 worst registers
   * - ``timing_endpoints.rpt``
     - Every failing endpoint
   * - ``timing_paths.rpt``, ``timing_hold.rpt``
     - The 100 worst setup paths and the 5 worst hold paths

The figures are pessimistic, for three reasons. ABC in this tool set crashes
on the AO, OA and SEQ libraries and in its ``&nf`` mapper, so the flow maps
with the classic ``map`` command onto the SIMPLE and INVBUF cells only, and
adders come out as chains of two-input gates. Timing is taken before
placement, with an ideal clock, no wire load and no buffering across unit
boundaries. A unit synthesized alone gives a third of the cycle to the logic
outside each of its ports, which a port-to-port path inside the block does
not need. The results are therefore a guide to where the RTL must be
pipelined, not a sign-off.

Timing exceptions
~~~~~~~~~~~~~~~~~

``syn/constraints.sdc`` holds the clock, the port delays and three
exceptions. There is no multicycle path.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Exception
     - Reason
   * - False path from ``rst_ni``
     - The reset is asynchronous and its release is synchronized by
       ``olt_rst_sync``. The reset tree is not buffered before placement, so
       recovery and removal are checked after placement.
   * - False path to every ``RESETN`` and ``SETN`` pin
     - The same reset tree, seen at the flops. Only data pins are timed.
   * - False path from ``time_mark_i``
     - The time mark is asynchronous and enters a two-flop synchronizer
       (``olt_sync_2ff``).

Every other input has a maximum delay of a third of the period and a minimum
of zero, and every output has the same and a load of 2 fF.

Results
~~~~~~~

Each unit was synthesized alone with the command in the table and
``SYN_OUT=build/syn/<unit>``. The figures of ``olt_time``, ``olt_codemem``,
``olt_dfe`` and ``olt_loop`` are from the RTL after their pipelining for
480 MHz.

.. list-table::
   :header-rows: 1
   :widths: 16 34 12 12 14 12

   * - Unit
     - Command
     - Cells
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
   * - ``olt_dma``
     - ``make synth SYN_TOP=olt_dma SYN_FILELIST=rtl/olt_dma.f``
     - 18,995
     - +160.3
     - 0
     - 0
   * - ``olt_regs``
     - ``make synth SYN_TOP=olt_regs SYN_FILELIST=rtl/olt_regs.f``
     - 992
     - +228.7
     - 0
     - 0
   * - ``olt_time``
     - ``make synth SYN_TOP=olt_time SYN_FILELIST=rtl/olt_time.f``
     - 12,416
     - -154.9
     - -9,564
     - 135
   * - ``olt_codemem``
     - ``make synth SYN_TOP=olt_codemem SYN_FILELIST=rtl/olt_codemem.f``
     - 2,313
     - +494.2
     - 0
     - 0
   * - ``olt_dfe``
     - ``make synth SYN_TOP=olt_dfe SYN_FILELIST=rtl/olt_dfe.f``
     - 27,153
     - -61.4
     - -253
     - 10
   * - ``olt_loop``
     - ``make synth SYN_TOP=olt_loop SYN_FILELIST=rtl/olt_loop.f``
     - 85,499
     - -148.5
     - -5,172
     - 61

The cell counts include the fakeram macros as one cell each.

``olt_ctx`` was run with its submodules kept apart (``SYN_KEEP="olt_ctx
olt_lane* olt_shadow* olt_dump_queue* olt_meas_latch* olt_handoff* olt_corr*
olt_code* olt_bank_ram*"``), because the flattened run did not finish within
20 CPU minutes and 9 GB. It has 2,032,265 cells, most of them storage built
from flops: the shadow descriptors (491,505 cells), the dump queue (8 banks of
46,651), the lane contexts (8 of 26,933) and the measurement latch (8 of
20,533). Its worst slack of -192,539 ps comes from read addresses that fan out
unbuffered into those banks, so it shows where storage must move into RAM
macros rather than a logic depth. ``olt_acq`` was run the same way, with its
capture buffer and peak detector kept apart and the cell array flattened into
the unit (45 minutes). It has 912,671 cells, and its worst slack of -74,100 ps comes
from the drain control enables that fan out, unbuffered, to the 1,024 cells.
``olt_top`` has not been synthesized. Its units add up to about three million
cells in this flow, most of them flop storage in ``olt_ctx`` and ``olt_acq``,
which must move into RAM macros before the full design can be mapped.

Worst paths
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Unit
     - Slack (ps)
     - Path
   * - ``olt_dma``
     - +160.3
     - ``drop_count_q`` to itself: the 32-bit saturating drop counter
   * - ``olt_regs``
     - +228.7
     - ``paddr_i`` to the unit request ports: the address decode
   * - ``olt_time``
     - -154.9
     - ``pps_period_q`` through the 32-bit subtract of the offset step of the
       PPS sequencer into ``work_q``
   * - ``olt_codemem``
     - +494.2
     - Registered grant to the request register
   * - ``olt_dfe``
     - -61.4
     - Sample valid through the histogram window compare into ``seq_q``
   * - ``olt_loop``
     - -148.5
     - Loop filter stage: the variable gain shift and a 33-bit add in one
       stage

DMA timing
~~~~~~~~~~

The first runs of ``olt_dma`` failed by 646 to 838 ps. The full check stepped the
allocation index (a 16-bit increment and a compare with ``SIZE``), compared
it with ``RD_IDX``, and fed the result through the accept and drop decisions
into the burst grant, the address register and the 32-bit drop counter in one
cycle. It is now registered in two steps: ``alloc_next_q`` holds the next
index and ``room_q`` the result of the compare. A ring accepts or refuses a
record only once its settle count has run out, which happens 2 (dump) or 3
(measurement) cycles after an allocation, a flush, or a ``BASE`` or ``SIZE``
write, and is longer than both steps. The drop counter adds the drops of the
previous cycle. A write to ``RD_IDX`` reaches ``room_q`` one cycle later,
which can drop a record that would just have fitted but never overwrites an
unread one. The measurement burst length select and the page offset add were
not on a failing path (+380.0 ps into ``burst_addr_q``).

Mutation testing
~~~~~~~~~~~~~~~~

``dv/mutants/table.csv`` lists deliberate test bugs: one-line faults in the
RTL that the unit tests must catch. ``dv/mutants/README.rst`` describes how
they are drawn and run. You run them with::

   make mutants UNITS="dma dfe platform loop acq"

.. list-table::
   :header-rows: 1

   * - Unit
     - Share
     - Rows
     - Test
     - Killed
     - Proved equivalent
     - Waived
   * - ``dma``
     - 3
     - 1 to 3
     - ``test-dma``
     - 3
     - 0
     - 0
   * - ``dfe``
     - 4
     - 4 to 7
     - ``dfe_test``
     - 3
     - 1 (row 5)
     - 0
   * - ``platform``
     - 3
     - 8 to 10
     - ``platform_test``
     - 3
     - 0
     - 0
   * - ``loop``
     - 5
     - 11 to 15
     - ``loop_test``
     - 3
     - 2 (rows 11 and 13)
     - 0
   * - ``acq``
     - 7
     - 16 to 22
     - ``acq_test``
     - 6
     - 0
     - 1 (row 16)
   * - ``track``
     - 8
     - not drawn
     -
     -
     -
     -

Rows 5, 11 and 13 survive their tests because the fault cannot change an
output. Rows 5 and 13 add a loop pass whose only write falls outside its
array, and row 11 moves the lower clamp onto the value that truncation
already gives. Each is proved equivalent to the original module by eqy, which
you run with::

   python3 dv/mutants/eqy/run_eqy.py --build build --id 5 --id 11 --id 13

It prints PASS for a row only when eqy exits cleanly and reports the
designs equivalent. Row 11 is partitioned by single bits and takes about
8 minutes at two jobs. Row 16 is waived in ``dv/mutants/waivers.csv``. It
removes the settle wait before the peak logic is told that a grid or
refinement has drained, so the search ends 8 cycles earlier per drain while
every result stays the same. The specification fixes no cycle count that a
test could check.

The counts come from one run of ``make mutants`` over the five units and from
single runs of ``run.py --id`` for rows 17 and 21, which the ``far_bins``
case and the missing-capture check of ``acq_test`` kill. The whole table has
not been run again since those two changes.

The ``track`` share is drawn in the landing where its own unit tests first
pass.
