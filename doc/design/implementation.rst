Implementation
--------------

Synthesis and timing
~~~~~~~~~~~~~~~~~~~~

The block is synthesized with Yosys and timed with OpenROAD on ASAP7 at the
slow corner (RVT, SS) and 480 MHz, a period of 2,083 ps. You run it on the
full design, which takes 30 to 105 minutes, or on one unit alone::

   make synth BUILD=build_syn
   make synth SYN_TOP=olt_dma SYN_FILELIST=rtl/olt_dma.f SYN_OUT=build/syn/olt_dma

Without arguments it synthesizes ``olt_top`` from ``rtl/olt.f`` into
``$(BUILD)/syn``. The flow runs these steps:

1. ``read_slang`` reads the file list with ``SYNTHESIS``,
   ``OLT_ASAP7_MACROS`` and ``OLT_ASAP7_CELLS`` defined, together with
   ``olt_ram_1p_macro.sv`` and ``olt_ram_1r1w_macro.sv``. Every RAM wrapper
   instance with ``Macro`` set, and every ``olt_ram_1p`` over 4,096 bits, is
   built from ``fakeram7`` (one port) or ``fakeregfile`` (one read, one write)
   macros, which are read from their Liberty files as black boxes.
   ``olt_clk_gate`` becomes the ``ICGx1_ASAP7_75t_R`` cell.
2. Every array that would stay in flops is listed in ``flop_arrays.txt``. An
   array over 4,096 bits stops the run unless its module matches
   ``SYN_FLOP_ARRAYS``, which by default admits the lane contexts and the
   acquisition cell chains, because both are read and written in every cycle.
3. The units in ``SYN_KEEP`` keep their boundaries and everything inside a
   unit is flattened. The default keeps ``olt_regs``, ``olt_time``, both
   ``olt_dfe``, ``olt_codemem``, ``olt_ctx`` with its eight ``olt_lane``
   and ``olt_ctx_shared``, ``olt_loop`` and its five partitions, ``olt_dma``,
   ``olt_acq``, ``olt_acqbuf``, ``olt_peak``, ``olt_acq_cells`` with
   ``olt_acq_feed`` and its four ``olt_acq_chain``, and ``olt_acq_control``.
4. ``synth`` builds adders as Sklansky prefix trees, ``dfflibmap`` maps the
   flops onto the SEQ library, and ABC maps the logic (see below).
5. OpenROAD reads the netlist with the cell and macro LEF and Liberty files,
   applies ``syn/constraints.sdc``, sets a maximum fanout of 16 and a maximum
   transition of 320 ps (the libraries' ``default_max_transition``), and
   runs ``repair_design -pre_placement`` with the platform's dont-use list.
   The buffers it inserts make a reported path a logic depth and not one
   unbuffered net. Wires have no resistance or capacitance, because nothing
   is placed.
6. ``syn/report.py`` prints, per kept instance, the cells, flops, macros,
   timed endpoints, failing endpoints, worst and total negative slack, then
   the macros by type, the arrays left in flops, the worst path of every
   kept instance, and the run time and peak memory of both tools.

The make target exits with an error when the worst setup slack is negative.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Output
     - Contents
   * - ``cells.txt``
     - Yosys cell counts per module
   * - ``flop_arrays.txt``
     - Arrays mapped to flops, with shape and bits
   * - ``design_rules.rpt``
     - Slew, capacitance and fanout violators left after buffering
   * - ``timing_units.txt``, ``timing_groups.rpt``
     - Endpoints, failing endpoints and slack per kept instance, and the
       worst path of each
   * - ``timing_summary.txt``
     - Period, worst setup slack, total negative slack and inserted buffers
   * - ``timing_endpoints.rpt``
     - Every failing endpoint
   * - ``timing_paths.rpt``, ``timing_hold.rpt``
     - The 100 worst setup paths and the 5 worst hold paths
   * - ``yosys.time``, ``sta.time``
     - Run time in seconds and peak memory in kilobytes

Technology mapping
~~~~~~~~~~~~~~~~~~

ABC maps the logic with ``abc -D 2083`` onto the SIMPLE, INVBUF, AO and OA
libraries, using the default script of Yosys 0.69 for Liberty libraries,
which ends in the delay-oriented ``&nf`` mapper. The cells that the platform
excludes from layout (``*x1p*``, ``*xp*``, ``SDF*`` and ``ICG*``) are
excluded here too. With this tool set ABC ran to completion with these
libraries and ``&nf`` on every unit that was run alone and on the full
design. The SEQ library is not given to ABC, because ``dfflibmap`` maps the
flops before.

An earlier version of the flow mapped with the classic ``map`` command onto
the SIMPLE and INVBUF cells only and timed the netlist without buffering. It
built every adder as a ripple chain of two-input gates (about 2 ns for
32 bits) and reported unbuffered nets of high fanout, such as a sample valid
with a clock-to-output delay of 990 ps, as logic paths. The misses of
``olt_time`` (-154.9 ps) and ``olt_dfe`` (-61.4 ps) were of that kind.

Timing exceptions
~~~~~~~~~~~~~~~~~

``syn/constraints.sdc`` holds the clock, the port delays, the gated clock and
three exceptions. There is no multicycle path.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Constraint
     - Reason
   * - Generated clock ``clk_gated`` on the output of every ``ICG`` cell
     - The clock reaches the gated flops through the clock gate, divided by
       one. The enable is checked against the clock by the cell's own setup
       and hold arcs.
   * - False path from ``rst_ni``
     - The reset is asynchronous and its release is synchronized by
       ``olt_rst_sync`` in ``olt_time``. The reset tree is built in layout,
       where recovery and removal are checked.
   * - False path to every ``RESETN`` and ``SETN`` pin
     - The same reset tree, seen at the flops. Only data pins are timed.
   * - False path from ``time_mark_i``
     - The time mark is asynchronous and enters a two-flop synchronizer
       (``olt_sync_2ff``).

Every other input has a maximum delay of a third of the period and a minimum
of zero, and every output has the same and a load of 2 fF.

Results
~~~~~~~

The full design was synthesized with ``make synth BUILD=build`` and each
unit alone with ``make synth SYN_TOP=<unit> SYN_FILELIST=rtl/<unit>.f
SYN_OUT=build_syn/syn/<unit>``. Cells include the macros, one cell each, and
not the buffers of ``repair_design``. A unit synthesized alone gives a third
of the cycle to the logic outside each of its ports, which its place in the
full design does not need. The full design keeps the boundaries of the
layout partitions (the lanes whole), so every path that crosses a
partition is timed end to end, without wires.

.. list-table:: Full design, ``make synth BUILD=build``
   :header-rows: 1
   :widths: 34 18 18 10 20

   * - Instance
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
   * - ``u_regs``
     - 968
     - 69
     - 0
     - +532.2
   * - ``u_time``
     - 8,100
     - 1,388
     - 0
     - +322.0
   * - ``g_dfe[0].u_dfe``
     - 18,801
     - 2,127
     - 0
     - +565.1
   * - ``g_dfe[1].u_dfe``
     - 18,800
     - 2,127
     - 0
     - +590.9
   * - ``u_codemem``
     - 2,053
     - 352
     - 8
     - +820.2
   * - ``u_dma``
     - 13,184
     - 2,761
     - 1
     - +577.2
   * - ``u_ctx/u_shared``
     - 85,174
     - 17,711
     - 30
     - +210.5
   * - ``u_ctx/g_lane[0..7].u_lane``, each
     - 57,211 to 57,313
     - 15,286 to 15,290
     - 4
     - +539.6 to +708.9
   * - ``u_loop/u_engine``
     - 29,459
     - 7,829
     - 18
     - +831.9
   * - ``u_loop/u_lock``
     - 14,518
     - 8,210
     - 0
     - +607.0
   * - ``u_loop/u_filter``
     - 13,269
     - 6,814
     - 0
     - +360.4
   * - ``u_loop/u_disc``
     - 9,511
     - 4,292
     - 0
     - +302.8
   * - ``u_loop/u_cordic``
     - 6,616
     - 1,037
     - 0
     - +1,018.3
   * - ``u_acq/u_control``
     - 9,226
     - 1,425
     - 0
     - +606.7
   * - ``u_acq/u_acqbuf``
     - 7,032
     - 1,716
     - 20
     - +784.0
   * - ``u_acq/u_cells``
     - 412,237
     - 85,998
     - 8
     - +640.2
   * - ``u_acq/u_peak``
     - 31,062
     - 4,719
     - 0
     - +587.1
   * - ``olt_top`` (ports)
     - 0
     - 0
     - 0
     - +1,196.9
   * - Total
     - 1,138,035
     - 270,879
     - 117
     - +210.5

Every endpoint meets 480 MHz and no endpoint fails. The worst path of the
design (+210.5 ps) lies inside ``olt_ctx_shared``, from the free-channel
register of the hand-off (``u_handoff.handoff_free_q``) into its slot
register. The worst paths that cross a partition start at the APB pins,
which are timed a third of the cycle outside: ``paddr_i`` through the wires
of ``olt_regs`` into the read data of ``olt_ctx_csr`` (+293.5 ps) and
``pwdata_i`` into the PPS sequence of ``olt_time`` (+322.0 ps). No path
from a flop of one partition to a flop of another is among the 100 worst
of either clock, which end at +391.8 ps (``clk``) and +611.0 ps
(``clk_gated``). The full design has 41 clock gates and no latch, and
``repair_design`` added 119,150 buffers. Yosys ran for 21.2 minutes with a
peak of 3.05 GB and OpenROAD for 7.5 minutes with a peak of 6.66 GB, on two
cores of a machine shared with other runs. Most flops are the lane
contexts and the acquisition cell array, which the flow admits as flop
arrays.

The run before, on the RTL before the C/N0 request and the peak
configuration registers (1,143,637 cells, +201.6 ps), had the same worst
path.

.. list-table:: Macros of the full design
   :header-rows: 1
   :widths: 40 20

   * - Macro
     - Count
   * - ``fakeram7_2048x39``
     - 8
   * - ``fakeram7_256x256``
     - 1
   * - ``fakeram7_256x32``
     - 20
   * - ``fakeram7_128x64``
     - 6
   * - ``fakeram7_64x256``
     - 30
   * - ``fakeregfile_128x64``
     - 20
   * - ``fakeregfile_32x46``
     - 32

.. list-table:: Units alone, ``make synth SYN_TOP=<unit> SYN_FILELIST=rtl/<unit>.f SYN_OUT=build_syn/syn/<unit>``
   :header-rows: 1
   :widths: 20 12 10 8 14 36

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
     - Worst path
   * - ``olt_regs``
     - 931
     - 67
     - 0
     - +308.6
     - ``paddr_i`` to ``dfe_csr_req_o``, the address decode
   * - ``olt_time``
     - 8,030
     - 1,386
     - 0
     - +196.3
     - ``csr_req_i`` to ``csr_rsp_o``, the register read
   * - ``olt_dfe``
     - 18,702
     - 2,093
     - 0
     - +630.6
     - Notch coefficient step to the blanker count
   * - ``olt_codemem``
     - 2,081
     - 351
     - 8
     - +669.1
     - ``lane_req_i`` to the arbiter pointer
   * - ``olt_dma``
     - 13,097
     - 2,760
     - 1
     - +541.8
     - ``csr_req_i`` to a ring's write pointer
   * - ``olt_loop``
     - 69,635
     - 27,071
     - 18
     - +42.1
     - ``u_disc.u_mult.a_q`` to ``raw_product_q``, the discriminator multiply

Each of these runs took less than a minute per tool and less than 0.4 GB,
except ``olt_loop``, which took 2.1 minutes in Yosys and 1.2 minutes in
OpenROAD. Its row comes from ``make synth SYN_TOP=olt_loop
SYN_FILELIST=rtl/olt_loop.f SYN_OUT=build/syn/olt_loop``. The same command
gave -18.9 ps on two endpoints when ``olt_loop_mult`` still formed the
signed product in one stage (``u_disc.u_mult.b_q`` to ``product_q[31]`` and
``product_q[32]``). The mapping of this path moves by hundreds of
picoseconds with small changes nearby. A version that differed only in the
width of the sign-term sum gave +398.4 ps with the same command, so the
margin of the loop multipliers should be taken as a few tens of picoseconds.

.. list-table:: Failing paths of the previous full-design run, since fixed
   :header-rows: 1
   :widths: 18 12 70

   * - Instance
     - Slack (ps)
     - Path
   * - ``u_acq/u_acqbuf``
     - -138.2
     - ``u_csr.cfg_q`` of ``olt_acq`` into ``index_q`` through a carry chain of
       about 30 AO and OA cells
   * - ``u_ctx``
     - -118.0
     - ``paddr_i`` at the top port (a third of the cycle outside) through the
       combinational request of ``olt_regs`` into the address compare and
       the fan-out of the fetch staging register ``u_fetch.stage_q``
   * - ``u_acq/u_peak``
     - -91.2
     - ``merge_index_q`` into the sorted list ``u_merge.list_q``

These paths failed in the previous full-design run, before the last
pipelining of the capture buffer and the peak detector and before the
tracking register port was registered. Those two units were then
synthesized on their own, and ``olt_acq`` as a whole, with the earlier flow
script and the macro libraries added, because a full run takes 80 to 105
minutes. Each unit alone gives a third of the cycle to the logic outside its
ports, so these runs are stricter than the full design on port paths.

.. list-table:: Acquisition after the capture-buffer and peak pipelining
   :header-rows: 1
   :widths: 30 15 15 40

   * - Run
     - Worst slack (ps)
     - Failing endpoints
     - Remaining paths
   * - ``olt_acqbuf`` alone, before and after
     - -2,075.8, then -124.6
     - 1,017, then 17
     - Phase add carry into ``index_q``, ``fresh_q`` and ``out_valid_q``;
       the same logic gave +90.7 and +102.5 ps in two other runs
   * - ``olt_peak`` alone, before and after
     - -1,300.1, then -223.0
     - 1,279, then 17
     - ``olt_acq_mul``'s partial add and the hand-off rate adds
   * - ``olt_acq``, after
     - -252.2
     - 18
     - 12 endpoints inside ``olt_acq_mul``, and ``carr_rate_q`` (-128 ps)
       and ``code_rate_q`` (-109 ps) of the hand-off after two attempts

The shift-add multiplier ``olt_acq_mul`` now keeps the upper half of the
product in carry-save form, so a step has no carry chain, and resolves it
with two 16-bit adds after the last step, which adds two cycles to every
product. The hand-off adds its base rates in two 16-bit halves, one cycle
more. Products and rates are unchanged: ``acq_test`` (97 checks against the
model, including the floor, the detection and the hand-off rates and start
chip), ``acq_speed`` and the top-level test ``acq_handoff_wrap`` pass. A
full search takes 4 cycles more (see the acquisition design).

``olt_acq`` was then synthesized alone with the present flow:

.. list-table:: ``make synth SYN_TOP=olt_acq SYN_FILELIST=rtl/olt_acq.f SYN_OUT=build/syn/olt_acq``
   :header-rows: 1
   :widths: 16 12 10 8 10 12 32

   * - Instance
     - Cells
     - Flops
     - Macros
     - Failing endpoints
     - Worst slack (ps)
     - Worst path
   * - ``olt_acq``
     - 422,345
     - 87,297
     - 8
     - 0
     - +409.1
     - ``u_ctrl.freq_q`` into ``u_ctrl.rate_product_q``
   * - ``u_acqbuf``
     - 6,505
     - 1,625
     - 20
     - 0
     - +635.9
     - ``frame_i`` into ``s1_yi_q``
   * - ``u_peak``
     - 30,736
     - 4,703
     - 0
     - 0
     - +530.8
     - A lane's sorted list ``list_q`` into itself

Yosys ran for 57.6 minutes with a peak of 6.55 GB and OpenROAD for 3.8
minutes with a peak of 2.70 GB. No path into the multipliers or the rate
registers is among the 100 worst, which end at +935.1 ps.

The -252.2 ps above came from the earlier flow, which built the multiplier's
33-bit add as a ripple chain. With the present flow the previous multiplier
meets timing too: ``olt_peak`` alone (``make synth SYN_TOP=olt_peak
SYN_FILELIST=rtl/olt_acq.f``) gave +499.5 ps into its ``product_q`` with the
previous RTL and no multiplier path among the 100 worst (down to +577.0 ps)
with the present one. The worst path of ``olt_peak`` alone was then the port
path from ``cfg_i`` into ``cell_count``, at +134.0 and +62.2 ps in the two
runs. ``olt_peak`` now registers the bin count, the exclusion and the code
length before its arithmetic, and ``make synth SYN_TOP=olt_peak
SYN_FILELIST=rtl/olt_acq.f SYN_PARAMS=Cells=64`` gives 31,515 cells and
+533.8 ps, with its worst path inside the multiplier.

``olt_ctx_csr`` now registers the decoded channel, lane, slot, word and
write refusal of a descriptor access in its first cycle, so the shadow, the
fetch and the flags never see ``paddr_i`` in the cycle it arrives, and the
measurement latch counts epochs and drops one cycle after the epoch.
``olt_ctx`` alone then meets 480 MHz with +87.0 ps (``make synth
SYN_TOP=olt_ctx SYN_FILELIST=rtl/olt_ctx.f``). The full-design table above
is from a run after all these changes.

Timing fixes
~~~~~~~~~~~~

``olt_time_seq`` finds the next term of the PPS and epoch sequences with a
restoring division and then adds the offset from the remainder to the next
term. The offset, the period minus the remainder (33 bits), is now formed in
two steps, the low 16 bits with their borrow and then the high 17 bits, and
the step that cleared the offset for a zero remainder is merged into the
second. The search keeps its number of cycles, so the first term and every
edge come in the same cycle as before. The worst path into ``work_q`` has a
slack of +500.4 ps in ``make synth SYN_TOP=olt_time SYN_FILELIST=rtl/olt_time.f
SYN_OUT=build_syn/syn/olt_time``.

``olt_dfe_hist`` closed a window with a 16-bit compare of the window position
and a 32-bit increment of ``HIST_SEQ`` behind the sample valid. The compare
now sets ``last_q`` when the position steps to the last sample, and
``seq_next_q`` holds the next sequence number, prepared in the cycle after
each window ends, so the valid only enables registers. ``HIST_SEQ`` and the
read bins change in the same cycle as before. The worst path into ``seq_q``
has a slack of +1,738.0 ps in ``make synth SYN_TOP=olt_dfe
SYN_FILELIST=rtl/olt_dfe.f SYN_OUT=build_syn/syn/olt_dfe``, and the notch
feedback accumulate (``k_wide_q``), the next one on the earlier list, +815.6 ps.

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

Layout
~~~~~~

The units are placed and routed one at a time with the stock OpenROAD flow
scripts on ASAP7, from one configuration (``syn/pnr/config.mk``) and one
constraint file (``syn/pnr/constraint.sdc``). The run is not part of CI. You
start it with::

   make pnr
   make pnr PNR_UNITS=olt_dma PNR_OUT=build/pnr PNR_CORES=3

``PNR_UNITS`` holds the layouts to run, by default every layout of the
block: the five units laid out whole (``olt_regs``, ``olt_time``,
``olt_dfe``, ``olt_codemem`` and ``olt_dma``) and the partitions of
``olt_ctx``, ``olt_loop`` and ``olt_acq`` (see `Partitions`_ below). The
flow reads the unit's file list with the two macro wrappers, synthesizes it
with its own Yosys script and the slang front end, places the macros,
builds the clock tree and routes the unit, repairing timing at the slow
(WC) and fast (BC) corners. ``PNR_CORES`` sets its threads (2 by default).
The flow's log is ``$(PNR_OUT)/<unit>.log`` and its reports are in
``$(PNR_OUT)/reports/asap7/<unit>/base``. A layout of about 50,000 cells
needs 18 to 20 GB in detailed routing, so it must run alone on a machine of
24 GB.

Partitions
^^^^^^^^^^

The partitions are chosen so that every cell lies in exactly one layout. A
parent that is not laid out contains only instances, wiring and assertions,
so its cells are those of its children. ``olt_ctx`` is such a wrapper around
its lanes and ``olt_ctx_shared``, and ``olt_lane`` around its context banks
(``olt_lane_ctx``) and its datapath (``olt_lane_core``), because a whole
lane is 73,833 cells in the flow's synthesis. The context banks (52,557
cells) are split once more. ``olt_lane_ctx`` is a wrapper around
``olt_lane_ctx_dyn``, which holds the per-sample state (``u_dyn``, the
widest bank) and the tap offset, and ``olt_lane_ctx_acc``, which holds the
signal, start count, accumulator and update banks. The tap offset stays with
the state because its write enable is the state's, delayed by three stages.
The cut leaves both partitions below 30,000 cells, so two can be laid out
side by side. Each holds its own copy of the slot line (stages 1 to 9 in
``olt_lane_ctx_dyn``, 1 to 6 in ``olt_lane_ctx_acc``) and the hazard check
of its own banks. The lane takes its stage slots from the copy in
``olt_lane_ctx_dyn``. All of them are laid out from ``rtl/olt_ctx.f``
(``OLT_FILELIST_<unit>`` in ``syn/pnr/config.mk``). ``olt_top`` is a wrapper
as well: the reset synchronizer is placed in ``olt_time`` and the idle AXI4
read channels are tied off in ``olt_dma``.

No gated clock crosses a partition boundary. A partition whose flops sit
behind a clock gate holds its own gate, and partitions that share an enable
each gate ``clk_i`` with it. ``olt_lane_ctx_dyn``, ``olt_lane_ctx_acc`` and
``olt_lane_core`` each gate the lane clock from the enable flop of
``olt_lane_read``, so the three gated clocks have the same edges. A
first layout of ``olt_lane_core`` with the gated clock as an output port
showed why: clock tree synthesis balanced the port as a sink, inserted 647
delay buffers and built a tree of up to 11 ns.

.. list-table:: Partitions of the tracking engine and the top
   :header-rows: 1
   :widths: 28 18 20 34

   * - Unit
     - Parent
     - Cells
     - Note
   * - ``olt_lane_ctx_dyn``
     - ``olt_lane_ctx``
     - 25,396
     - Per-sample state and tap offset banks of twelve slots in flops,
       4,966 flops, no macro. Eight instances, laid out once
   * - ``olt_lane_ctx_acc``
     - ``olt_lane_ctx``
     - 28,697
     - Signal, start count, accumulator and update banks of twelve slots in
       flops, 5,913 flops, no macro. Eight instances, laid out once
   * - ``olt_lane_core``
     - ``olt_lane``
     - 18,784
     - Read stage, code generator, correlator, start control and dump
       output, with four ``fakeregfile_32x46`` macros. 5,667 port bits, so
       its core is laid out at 18 % utilization
   * - ``olt_ctx_shared``, ``Lanes = 1``
     - ``olt_ctx``
     - 22,891
     - Shadow descriptors, fetch, dump queue, measurement latch, registers
       and flags, hand-off, merge monitor, frame line and soft reset
   * - ``olt_lane_ctx``
     - ``olt_lane``
     - none of its own
     - Wrapper, not laid out
   * - ``olt_lane``
     - ``olt_ctx``
     - none of its own
     - Wrapper, not laid out
   * - ``olt_ctx``
     - ``olt_top``
     - none of its own
     - Wrapper, not laid out
   * - ``olt_top``
     - none
     - none of its own
     - Wrapper, not laid out

The cells are those of the flow's synthesis step alone, run with ``make -f
$FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk OLT_UNIT=<unit> synth``,
and count each macro as one cell. ``olt_ctx_shared`` has 4,790 flops and six
``fakeram7_64x256`` macros in 12,403 um\ :sup:`2`, and its synthesis took
6.1 minutes and 0.23 GB on a shared machine. ``olt_lane_ctx_dyn`` and
``olt_lane_ctx_acc`` took 1.4 and 3.7 minutes at 0.36 GB on two cores. Note
that the flow's synthesis gives a lane about 16,600 cells more than ``make
synth`` (57,118 to 57,226 cells per lane). For the wrappers, Yosys read the
design at ``Lanes = 1`` and ``Cells = 64`` and ran ``proc`` and
``opt_clean``, after which ``olt_top`` and ``olt_ctx`` contained only their
submodule instances. ``olt_lane_ctx``, read the same way as a top with
``--keep-hierarchy``, contains only its two partitions. At a reduced
``Lanes``, ``olt_top`` ties the code ports of the absent lanes to zero,
which synthesis maps to tie cells.

Not every port between ``olt_ctx_shared`` and the lanes is registered on
both sides. The lane kill, the measurement enable, the slot choice of the
lane control bits and the loop update routing leave ``olt_ctx_shared``
through logic and enter logic in the lanes. Their port delays are set net
by net (see `Ports with logic on both sides`_ below).
``olt_ctx_shared`` is laid out at a reduced size of the same RTL (see
`Reduced sizes`_ below). ``olt_acq`` is laid out as its partitions, with
``olt_acq_cells`` split further into ``olt_acq_feed`` and four
``olt_acq_chain``, all but ``olt_acqbuf`` at a reduced size (see
`Acquisition partitions`_ below). ``olt_loop`` is laid out by its five
partitions (see `Loop engine partitions`_ below) and has no reduced-size
configuration.

Port timing in layout
~~~~~~~~~~~~~~~~~~~~~

A port of a unit leads, directly or through logic, to a flop of a
neighbouring unit, and the neighbours sit on the same balanced clock tree as
the unit. A neighbour's flop therefore sees the unit's own clock insertion
delay, which roughly
halves from the slow to the fast corner. The virtual clock ``clk_io``
carries that delay as its source latency, so port hold is checked against
the edge that a neighbour actually sees and not against an ideal one.

One constraint file cannot give a clock a latency per corner.
``constraint.sdc`` therefore holds a table of each unit's mean insertion
delay at WC and at BC, and applies the entry of the corner named by the
environment variable ``OLT_IO_CORNER`` (BC when it is not set). A unit
without an entry takes 300 ps (WC) and 150 ps (BC). Once a unit has been
laid out, its measured delays go into the table.

The table entry only serves placement. The flow's own repair after clock
tree synthesis is turned off (``SKIP_CTS_REPAIR_TIMING``), and
``syn/pnr/cts_repair.tcl`` runs in its place from the ``POST_CTS_TCL``
hook: it measures the mean insertion delay of the tree just built at the
``OLT_IO_CORNER`` corner, sets it as the source latency of ``clk_io``, and
then repairs and legalizes as the flow's step would. The value stays in the
constraints that the flow writes at that step, so the repair after global
routing sees it too. Both corners are repaired against that one value.

That one value is far from the slow corner's edge where a unit's tree is
deep. ``olt_lane_core`` was repaired against its BC mean of 303 ps while its
WC tree averaged 499 ps, so at WC the resizer saw input hold misses of up
to 266 ps that no neighbour would cause, and it put 7,133 hold buffers on
the inputs, whose setup then missed at WC. The units listed in
``OLT_IO_REFERENCE_UNITS`` (``olt_lane_core``, ``olt_ctx_shared`` and
``olt_loop_engine``) are therefore repaired with their port delays moved
from ``clk_io`` to ``clk`` itself, referenced to the clock pin of one of
their own flops (``-reference_pin``), whose arrival follows the tree at each
corner. ``syn/pnr/io_reference.tcl`` picks, after clock tree synthesis, the
flop whose early arrival is closest to the mean insertion delay at both
corners, reads back every port delay as the timer holds it, moves them to
that pin for the repair and back to ``clk_io`` afterwards. The repair after
global routing does the same from the ``PRE_GLOBAL_ROUTE_TCL`` and
``POST_GLOBAL_ROUTE_TCL`` hooks. The constraints written with the layout
are therefore the table's, and sign-off is unchanged. A port whose delay
line cannot be parsed, or a missing reference, stops the flow.

A unit that passes a net through with little of the cycle inside can have
the pins of that net placed side by side. ``syn/pnr/pin_groups.tcl`` runs
before pin placement (``PRE_IO_PLACEMENT_TCL``) for the outputs it lists and
groups each output bit with the input port bits in its fan-in: the lane
kill of ``olt_ctx_shared`` (with the soft reset) and the merged CORDIC
request and committed channel of ``olt_loop_engine``.

Sign-off times each corner with its own value. ``syn/pnr/signoff.tcl``
loads the routed unit with its extracted parasitics and, for each corner:

1. reads the propagated clock arrival at every register and macro clock pin
   that captures a hold check (the late arrival of that corner),
2. writes their mean, minimum and maximum,
3. sets the source latency of ``clk_io`` to the mean,
4. reports the worst setup and hold slack of that corner alone and counts
   its violating endpoints.

Before the corners it checks the unit and the constraints it is timed
with:

* the cell count of the flow's synthesis (``synth_stat.txt``) against the
  specification's limit of 40,000 cells for one layout,
* that ``CORNERS`` holds both WC and BC,
* that ``clk`` is on ``clk_i`` and that no clock has a period above that of
  480 MHz,
* a minimum and a maximum delay on every port but ``clk_i``, as the timer
  writes them back (``signoff.sdc``),
* OpenSTA's ``check_setup`` (unclocked registers, unconstrained endpoints,
  combinational loops, ports without delays), which reports in the log,
* SPEF parasitics on every driver of a net with two or more pins.

It also counts the router's DRC violations (``5_route_drc.rpt``) and the
routed and unrouted signal nets, and writes everything to ``signoff.txt``
next to the flow's reports, with the worst paths in
``signoff_<corner>_setup.rpt`` and ``signoff_<corner>_hold.rpt`` and
``report_clock_latency`` in ``signoff_<corner>_latency.rpt``. ``make pnr``
fails when the summary is missing or lacks the line ``result pass``. The
script writes ``result fail`` when any of the checks above fails, on a
missing or unparsed synthesis or DRC report, a missing ``clk_io``, a
corner without a measured clock sink or timed path, an unparsable figure, a
DRC violation, an unrouted net or a negative slack.

.. list-table:: Settings of the layout
   :header-rows: 1
   :widths: 38 62

   * - Setting
     - Reason
   * - Core clock ``clk`` of 2,083 ps with 20 ps of uncertainty
     - The 480 MHz core clock. ``clk_io`` has the same uncertainty, so every
       path, port or internal, is checked with 20 ps.
   * - Virtual clock ``clk_io`` with the unit's own insertion delay as
       source latency
     - The neighbouring flops sit on the same balanced tree (see above).
   * - Input and output delays of a third of the period (maximum) and
       30 ps (minimum), and a 2 fF load on every output
     - The port is registered on at least one side of its net. The minimum
       is the clock-to-output delay of a neighbouring flop less its hold
       time.
   * - Maximum delays of the ports in ``port_delays``
     - The net has logic on both sides of the boundary (see `Ports with
       logic on both sides`_).
   * - ``HOLD_SLACK_MARGIN`` of 20 ps (40 ps for ``olt_lane_core``)
     - A margin of the repair only, not of the sign-off. Hold is repaired
       after clock tree synthesis and after global routing, and not after
       the detailed route, which moved internal hold slack by up to 9 ps in
       an earlier run, and by up to 27 ps in ``olt_lane_core``.
   * - ``SETUP_SLACK_MARGIN`` of 40 ps for ``olt_lane_core`` and 20 ps for
       ``olt_ctx_shared`` (0 for the others)
     - A margin of the repair only. The start refusal check of
       ``olt_lane_core`` and the lane kill of ``olt_ctx_shared`` keep little
       of the cycle inside the unit.
   * - Port delays on a flop's clock pin during repair for
       ``olt_lane_core``, ``olt_ctx_shared`` and ``olt_loop_engine``
       (``syn/pnr/io_reference.tcl``)
     - Their trees differ most between the corners (see above). The
       constraints written with the layout and read by sign-off are the
       table's.
   * - Pin groups of ``olt_ctx_shared`` and ``olt_loop_engine``
       (``syn/pnr/pin_groups.tcl``)
     - Nets passed through with 110 to 250 ps inside the unit.
   * - ``CORE_UTILIZATION`` of 20 % for ``olt_regs``, 30 % for
       ``olt_codemem`` (40 % for the others)
     - The 826 ports of ``olt_regs`` need a longer die edge than its 968
       cells give. The first detailed route of ``olt_codemem`` at 40 %
       ended its first iteration with 919 violations.
   * - Macros of ``olt_dma``, ``olt_loop``, ``olt_acq`` and ``olt_ctx``
       placed by ``syn/pnr/macros_left.tcl``
     - The automatic macro placer ran for 20 to 33 minutes on these units
       without finishing. The script stacks the macros in columns from the
       lower left corner of the core, a halo apart.
   * - Repair after clock tree synthesis in ``syn/pnr/cts_repair.tcl``,
       with up to 60 % more buffers (``OLT_CTS_MAX_BUFFER_PERCENT``)
     - The repair sees the unit's own new tree (see above). At WC it
       repairs input hold against the BC tree, which is earlier than the
       real edge, and needs more buffers than the resizer's default limit.
   * - ``CTS_ARGS`` of ``olt_loop_engine`` with one macro a leaf
       (``-macro_clustering_size 2 -macro_clustering_max_diameter 30``)
     - Leaves of up to four macro clock pins made the macros up to 107 ps
       (BC) later than the latest flop (see `Clock tree of the loop
       engine`_).
   * - Pins of ``olt_lane_core`` and ``olt_ctx_shared`` on two layers an
       edge, three tracks apart, 2 um from the corners, a layer adjustment
       of 0.10 through ``syn/pnr/fastroute.tcl``, and 18 % utilization for
       ``olt_lane_core``
     - Over 5,000 port bits each, whose edges were congested (see `Pins of
       the partitions beside the lanes`_).
   * - ``SYNTH_MEMORY_MAX_BITS`` of 7,680 for ``olt_dfe`` (4,096 for the
       others)
     - Yosys infers the constant notch sine tables as four 512 x 15
       read-only memories before it maps them to logic. The flow's limit is
       meant for stores.

There is no timing exception: no false path, no multicycle path and no
case analysis. Unlike ``make synth``, the layout builds the reset tree and
checks recovery and removal from ``rst_ni``, which is timed as an input.

Ports with logic on both sides
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A third of the cycle outside each port is only safe when the net is
registered on at least one side. Where a net passes through logic in both
partitions, the two layouts could each use two thirds of the cycle, and
nothing would time the whole path until the partitions are joined. The rule
is therefore:

* A net that is driven from a flop (or a macro output) on one side, or that
  is captured in a flop (or a macro input or clock-gate enable) without
  logic on the other, keeps the default delays.
* Every other net gets a pair of maximum delays in the table
  ``port_delays`` of ``constraint.sdc``: an output delay on the driving
  port and an input delay on the receiving port whose sum is at least
  2,213 ps, the cycle less 20 ps of uncertainty plus 150 ps for the wire
  between the two layouts. Each entry carries the net and its reason.
* A net that passes through a third partition (a feed-through) is split the
  same way at both of its boundaries, so the input and output delays of the
  middle partition leave it its own share of the cycle.

The table is keyed by ``DESIGN_NAME`` and port name, and it is applied after
the default delays, so an entry replaces the default of its port. An entry
on one bit of a bus follows the entry on the bus. The register request has
one: its valid bit is decoded from the APB pins in ``olt_regs``, while the
address and data pass ``olt_regs`` as wires from pins that are timed a
third of the cycle outside the block. The flow stops with an error when a
unit lacks a port that the table names.

The nets were found on the RTL at the sizes of the layout (``Lanes = 1``,
``Cells = 64``). Each partition was synthesized alone with the script of
``make synth``, and each port bit of its netlist was classified by the
cells between it and the nearest flop, macro or clock gate (buffers and
inverters do not count) and by its combinational paths to other ports.
OpenSTA then timed every port with no delay outside, after
``repair_design``, which gives the partition's own delay from each input to
its flops, from its flops to each output, and through each feed-through.
The ports were joined through the parents, which hold only wiring. A
chain of partitions whose own logic, with 150 ps per boundary, does not
fit the cycle with the default delays needs entries. There were 177 such
chains, which cross 83 pairs of ports. They are grouped by net below.

The delays of the table split the cycle so that every own path of a port
in the table keeps the same margin over its synthesized delay, as large as
its chain allows up to twice that delay, and at least 100 ps for the wires
inside its own layout. A registered end or a wire through a partition is
counted at twice its synthesized delay. Output delays are rounded up and
input delays down to 10 ps. The smallest margins are on the register port
of ``olt_time`` (its write path from the APB pins, 984 ps, has 1.10 times
that in its own layout), on the CORDIC requests (1.15 times 786 ps in
``olt_lock_cn0`` and 619 ps in ``olt_cordic``) and on the refusal of the
time base answer (1.19 times 454 ps).

Two RTL changes made the register port of the tracking engine and the time
base answer fit:

* ``olt_ctx_flags`` writes the early ``ARM`` record, and its ``INT_LEN``,
  at the channel that ``olt_ctx_csr`` holds in ``channel_q``. It used the
  channel of the control event, which is the decoded APB address when a
  ``CH_CTRL`` write arrives. The two are equal whenever the record is
  written (``arm_early_channel_a``), so the timing of every access is
  unchanged. Before, the address and the lane start results reached the
  record through the event channel's lane and slot split in about
  1,240 ps (``csr_req_i``) and 1,310 ps (``lane_start_done_i``), which left
  no room for the decode in ``olt_regs`` and the APB pins. After, the worst
  paths from these ports are 836 ps and 680 ps.
* ``olt_time`` no longer zeroes the read data of a refused access. A
  refused read is an unmapped one, whose read data is already zero
  (``refused_read_zero_a``), and ``olt_regs`` zeroes the read data of every
  write, so ``prdata_o`` is unchanged. The write checks on the write data
  thus stay off the read data path to ``olt_regs``.

``make ports`` checks the entries of one partition against its netlist from
``make synth``. It applies ``constraint.sdc`` with the unit's own
``DESIGN_NAME`` and no clock latency on ``clk_io``, buffers as ``make
synth`` does, and reports the worst slack through the ports of every entry.
It fails on a negative slack or a missing port::

   make synth SYN_TOP=olt_lane_core SYN_FILELIST=rtl/olt_ctx.f SYN_OUT=build/syn/olt_lane_core
   make ports SYN_TOP=olt_lane_core SYN_OUT=build/syn/olt_lane_core

Pass ``SYN_PARAMS=Lanes=1`` for ``olt_ctx_shared`` and ``SYN_PARAMS=Cells=64``
for ``olt_acq_control``, ``olt_acq_feed``, ``olt_acq_chain`` and
``olt_peak``, the sizes of their layouts.

.. list-table:: ``make ports`` on each partition's netlist at the size of its layout
   :header-rows: 1
   :widths: 24 12 34 30

   * - Partition
     - Entries
     - Worst slack through an entry (ps)
     - Worst setup slack of the unit (ps)
   * - ``olt_regs``
     - 16
     - +96.5 (``time_csr_rsp_i``)
     - +96.5
   * - ``olt_time``
     - 7
     - +88.5 (``csr_req_i``)
     - +88.5
   * - ``olt_dfe``
     - 2
     - +213.5 (``csr_req_i``)
     - +213.5
   * - ``olt_codemem``
     - 6
     - +231.4 (``csr_req_i``)
     - +231.4
   * - ``olt_dma``
     - 7
     - +149.1 (``rec_ready_o``)
     - +149.1
   * - ``olt_lane_ctx_acc``
     - 3
     - +570.9 (``s0_valid_i``)
     - +570.9
   * - ``olt_lane_ctx_dyn``
     - 4
     - +173.0 (``stage_slot_o``)
     - +173.0
   * - ``olt_lane_core``
     - 24
     - +96.9 (``kill_i``)
     - +96.9
   * - ``olt_ctx_shared``
     - 34
     - +139.3 (``update_i``)
     - +139.3
   * - ``olt_loop_engine``
     - 17
     - +85.1 (``dump_i``)
     - +85.1
   * - ``olt_cordic``
     - 2
     - +114.1 (``req_i``)
     - +114.1
   * - ``olt_loop_disc``
     - 2
     - +219.2 (``cordic_req_o``)
     - +219.2
   * - ``olt_lock_cn0``
     - 3
     - +116.8 (``cordic_req_o``)
     - +116.8
   * - ``olt_loop_filter``
     - 4
     - +671.4 (``integ_i``)
     - +425.8
   * - ``olt_acq_control``
     - 17
     - +109.4 (``replay_idle_i`` to ``peak_wake_o``)
     - +109.4
   * - ``olt_acqbuf``
     - 4
     - +457.7 (``cap_len_i``)
     - +316.9
   * - ``olt_acq_feed``
     - 4
     - +142.0 (``array_run_i`` to ``run_o``)
     - +142.0
   * - ``olt_acq_chain``
     - 1
     - +445.2 (``run_i``)
     - +423.9
   * - ``olt_peak``
     - 4
     - +532.7 (``wake_i``)
     - +465.1

The rows of ``olt_regs``, ``olt_time``, ``olt_dma``, ``olt_lane_ctx_dyn``,
``olt_lane_core``, ``olt_ctx_shared``, ``olt_loop_engine``,
``olt_acq_control`` and ``olt_peak`` are from their netlists on the present
RTL and table, with the entries of the registered drivers. The others are
from earlier netlists of the same RTL, and those of the four loop units
include the entries of the loop clock enable, which pass with at least
+275.5 ps. No entry fails, and every entry has a timed path. An entry
without one fails ``make ports``. ``kill_i`` of ``olt_lane_ctx_acc`` has no entry,
because that input only clears flags that the bank assertions read, so
synthesis removes its logic. These are synthesized netlists without
wires, so the slack is what the layout's own wires may take. The layouts
show how much that can be. In ``olt_lane_ctx_acc``, ``s6_refused_i`` has
+643.6 ps here and +77.42 ps in its routed layout. In ``olt_acq_control``,
``csr_req_i[53]`` has +241.9 ps here and +2.61 ps routed. Note
that ``olt_ctx_shared`` was checked at ``Lanes = 1``, where a lane port
fans in from one lane, and that the table has not yet been used in a
layout.

The boundary nets with logic on both sides, or on a feed-through between
registered ends, and their handling are listed below. Own delays are those
of the partitions alone, in picoseconds, and (a) marks a net that keeps the
default delays because one end is registered.

.. list-table:: Boundary nets that are not registered on both sides, at the sizes of the layout
   :header-rows: 1
   :widths: 22 34 16 28

   * - Net
     - Driver to receiver
     - Own delays (ps)
     - Handling
   * - Lane kill
     - ``olt_ctx_shared.kill_o`` to ``olt_lane_core.kill_i`` and
       ``olt_lane_ctx.kill_i``
     - 276 to 369, 75
     - Output 1,210, inputs 1,010 and 1,320 (``olt_lane_ctx_dyn``)
   * - Frame line and frame valid
     - ``olt_time.frame_o`` through ``olt_ctx_shared`` (wires for the
       frame line) to ``olt_lane_core``
     - 107, then 718
     - (a), inputs of the measurement enable chain 660 and 870
   * - Measurement enable
     - ``olt_ctx_shared.meas_en_o`` to ``olt_lane_core.meas_en_i``, on to
       the lane's enable flop
     - 446 to 379
     - Output 1,030, input 1,200
   * - Slot choice of GO and stop
     - ``olt_ctx_shared.lane_go_o``, ``lane_stop_o`` to ``olt_lane_core``
     - 259, 229 to 315, 373
     - Outputs 1,130 and 1,090, inputs 1,090 and 1,130
   * - Slot choice of ARM
     - ``olt_ctx_shared.lane_arm_o`` to ``olt_lane_core.arm_i``
     - 263 to a flop
     - (a)
   * - Loop update routing
     - ``olt_loop_engine.update_o`` through ``olt_ctx_shared`` to
       ``olt_lane_core.update_slot_i``, ``update_we_i`` and the lane's
       enable flop
     - 138, 698 through, 73 and 364
     - Inputs 430 and 770 of ``olt_ctx_shared``, outputs 560 and 820,
       inputs 1,670 and 1,400
   * - Lane clock enable
     - ``olt_lane_core.gate_en_o``, a flop, to the clock gates of
       ``olt_lane_ctx_dyn`` and ``olt_lane_ctx_acc``
     - a flop to the gate
     - (a)
   * - Read-stage takes and starts
     - ``olt_lane_core`` ``take_go_o``, ``take_stop_o``, ``stage_take_o``,
       ``commit_done_o``, ``count_we_o``, ``start_done_o``,
       ``start_late_o``, ``start_short_o`` to ``olt_ctx_shared``
     - 139 to 317, then 98 to 680
     - Outputs 620 to 1,560, inputs 670 to 1,600
   * - Early ARM and stage slots
     - ``olt_ctx_shared.lane_arm_early_o``, ``lane_arm_int_len_o`` and
       ``olt_lane_ctx.stage_slot_o`` through ``olt_lane_core`` to
       ``olt_ctx_shared`` and ``olt_lane_ctx``
     - 114 to 120, 229 to 444 through
     - Inputs 540, 430 and 360 of ``olt_lane_core``
   * - Bank controls of stages 0 and 6
     - ``olt_lane_core.s0_valid_o``, ``s6_refused_o`` to ``olt_lane_ctx``
     - 73, 361 to 236, 334
     - Outputs 830 and 1,070, inputs 1,400 and 1,150
   * - Lane dumps
     - ``olt_lane_core.dump_valid_o`` to ``olt_ctx_shared``
     - 206 to 467
     - Output 1,370, input 850
   * - Code requests and answers
     - ``olt_lane_core.code_req_o`` to ``olt_codemem.lane_req_i``, and
       ``olt_codemem.acq_rsp_o`` to ``olt_acq_control.code_rsp_i``
     - 199 to 723, 425 to 73
     - Outputs 1,380 and 1,000, inputs 840 and 1,220
   * - Dump hand-over to the loops
     - ``olt_ctx_shared.dump_o`` to ``olt_loop_engine.dump_i``, on as
       ``commit_taken_o``, and ``dump_ready_o`` back
     - 292 to 151, 150 to 247, 198 to 433
     - Outputs 1,420, 1,140 and 1,350, inputs 810, 1,080 and 880
   * - Loop clock-gate enable
     - ``olt_ctx_shared.dump_valid_o`` through ``olt_loop_engine.gate_en_o``
       to the gates of the four loop units
     - 126, 175 through, the gates
     - Output 1,670 of ``olt_ctx_shared``, input 550 and output 690 of
       ``olt_loop_engine``, input 1,530 of each loop unit
   * - CORDIC requests
     - ``olt_loop_disc.cordic_req_o`` and ``olt_lock_cn0.cordic_req_o``
       merged in ``olt_loop_engine`` to ``olt_cordic.req_i``
     - 481 and 747, 36 through, 619
     - Outputs 1,280 and 1,160, inputs 940 and 1,060, output 870, input
       1,350
   * - Dump fields in ``olt_loop``
     - ``olt_loop_engine.cn0_window_o``, ``integ_o`` to ``olt_lock_cn0``,
       ``olt_loop_filter``, and ``carr_apply_o``, ``code_apply_o`` back
     - 416, 334 to 199, 42, and 124 to 41
     - Outputs 890, 850 and 1,060, inputs 1,330, 1,370 and 1,170
   * - Other loop unit fields
     - ``hist_o``, ``lock_o``, ``zero_o``, ``hold_o``, the reseeds, and
       the results of the loop units
     - up to 819 to a flop
     - (a)
   * - Records and measurements
     - ``olt_dma.rec_ready_o`` to ``olt_loop_engine``, ``meas_rd_en_o``
       and ``meas_release_o`` to ``olt_ctx_shared``,
       ``olt_ctx_shared.meas_rd_data_o`` to ``olt_dma``
     - 244 to 925, 397 to 155, 114 to 156, 305 to 103
     - Outputs 1,670, 870 and 910, inputs 550, 1,350, 680 and 1,310
   * - Acquisition wake
     - ``olt_acq_feed.array_idle_o``, ``replay_idle_o`` through
       ``olt_acq_control.peak_wake_o`` to ``olt_peak.wake_i``
     - 260, 59 through, 280
     - Outputs 1,290, inputs 923 and 930, output 963, input 1,250
   * - Array run
     - ``olt_acq_control.array_run_o`` through the gate logic of
       ``olt_acq_feed`` to the clock gates of ``olt_acq_chain``
     - 402 to 102
     - Output 1,010, input 1,210, output 650, input 1,563
   * - Capture and snapshot read
     - ``olt_acq_control`` ``rd_en_o``, ``busy_o``, ``cap_len_o``,
       ``refused_o`` to ``olt_acqbuf``
     - 197 to 448 to 84 to 575
     - Outputs 910 to 1,200, inputs 1,030 to 1,310
   * - Hand-off
     - ``olt_peak.ho_busy_o``, ``ho_done_o``, ``ho_ok_o`` to
       ``olt_acq_control``, on as ``handoff_fail_o``
     - 214 to 88, 108 to 46 through
     - Output 990, inputs 1,230, 990 and 1,010, output 780
   * - APB request valid
     - ``olt_regs.<unit>_csr_req_o[53]`` to ``csr_req_i[53]`` of each unit
     - 79 to 283 from the pins, 176 to 576
     - Outputs 600 to 880, inputs 1,350 to 1,620
   * - APB address and data
     - Pins through ``olt_regs`` (wires) to ``csr_req_i`` of each unit
     - 694 outside, 66 to 840
     - Inputs 910 to 1,440
   * - Register answers
     - ``olt_time.csr_rsp_o`` (read data and refusal) and
       ``olt_codemem.csr_rsp_o`` to ``olt_regs``
     - 317 and 450, 491 to 251, 276 and 253
     - RTL change in ``olt_time``, outputs 540 and 870, inputs 1,680 and
       1,350
   * - Tracking register port
     - Pins through ``olt_regs`` to ``olt_ctx_shared.csr_req_i``
     - 694 outside, 1,244 before, 836 after
     - RTL change in ``olt_ctx_flags``, inputs 910 and 1,470
   * - Interrupt events
     - ``epoch_drop_o``, ``done_o``, ``handoff_fail_o`` to
       ``olt_regs.irq_event_i``
     - 411, 273, 46 to 55
     - Outputs 780, 1,000 and 780, input 1,440
   * - Soft reset and busy
     - ``olt_regs.srst_req_o`` through ``olt_ctx_shared`` as the kill, and
       ``srst_busy_o`` of three units to ``olt_regs``
     - 110, 275 through; 198 to 389
     - Input 610 of ``olt_ctx_shared``, output 1,490, input 760

Four nets were split again after the routed partitions were timed against
the table with ``make pnr_retime PNR_UNITS=<unit> PNR_OUT=build/pnr``. Each
sum stays at 2,213 ps or more, and each partition that passes a net on
keeps its share.

* The refusal of stage 6 reaches every bank flop of ``olt_lane_ctx_acc``
  and ``olt_lane_ctx_dyn`` through a buffer tree of about 600 ps, so 240 ps
  moved from ``olt_lane_core.s6_refused_o`` (830 to 1,070) to the bank
  inputs (1,390 to 1,150). ``make ports`` then gives ``olt_lane_core``
  +189.3 ps on that output, on the path from ``stage_slot_i``.
* The array run of ``olt_acq_chain`` ends at the enable of its clock gate,
  whose clock pin is at the root of the tree (about 6 ps) while the port
  clock carries the mean insertion delay (216 ps), so no layout of the
  chain can recover the difference. Its input went from 1,760 to 1,563 ps
  and the output of ``olt_acq_control`` from 810 to 1,010 ps. The feed's
  input and output moved by 200 ps each, so its own 203 ps are unchanged.
  The old pair between the feed and the chain added up to 2,210 ps.
* The hand-off failure event passes ``olt_acq_control`` in about 176 ps,
  more than its 143 ps share. Its output delay went from 930 to 780 ps,
  which gives the 1,440 ps interrupt input of ``olt_regs`` a sum of
  2,220 ps.
* The peak wake took the 17 ps spare at each of its two boundaries
  (``array_idle_i`` 940 to 923, ``peak_wake_o`` 980 to 963), so both pairs
  add up to exactly 2,213 ps.

.. list-table:: Worst slack of the routed partitions against the table, ``make pnr_retime PNR_UNITS=<unit> PNR_OUT=build/pnr``
   :header-rows: 1
   :widths: 22 26 26 14 12

   * - Partition
     - Setup WC before the new split (ps, endpoints)
     - Setup WC / BC after (ps)
     - Hold WC / BC (ps)
     - Result
   * - ``olt_lane_ctx_acc``
     - -162.58, 660
     - +77.42 / +495.92
     - +59.81 / +19.46
     - pass
   * - ``olt_lane_ctx_dyn``
     - -45.27, 177
     - +67.24 / +353.61
     - +62.42 / +20.31
     - pass
   * - ``olt_acq_control``
     - -33.39, 2
     - +2.61 / +104.28
     - +65.29 / +18.39
     - pass
   * - ``olt_acq_feed``
     - +52.74, 0
     - +52.74 / +134.27
     - +59.70 / +15.18
     - pass
   * - ``olt_acq_chain``
     - -35.00, 1
     - +162.00 / +330.27
     - +57.15 / +17.42
     - pass

After the new split the worst path of ``olt_acq_control`` runs from
``csr_req_i[53]`` into ``u_csr.ho_channel_q[3]`` (+2.61 ps), a port that
kept its entry. Its changed ports have +20.75 ps (``array_idle_i`` to
``peak_wake_o``), +116.61 ps (``ho_done_i`` to ``handoff_fail_o``) and
+618.96 ps (``array_run_o``). The worst path of ``olt_lane_ctx_dyn`` now
starts at ``s0_valid_i``, and ``s6_refused_i`` has +194.73 ps there. The
other partitions were not timed again, because none of their entries
changed. ``olt_lane_core`` and ``olt_peak`` had no routed layout at that
point.

Layout results
~~~~~~~~~~~~~~

Every figure below was measured by ``make pnr PNR_UNITS=<unit>
PNR_OUT=build/pnr PNR_CORES=3`` on the present RTL, on a shared machine with
a load average between 20 and 30. Instances exclude fill and tap cells.
Insertion delays are the mean, minimum and maximum over the clock sinks.
The run time is the sum of the flow's steps and the memory the peak of the
largest step.

Layouts with the port delays on the unit's tree
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These layouts were made on the present RTL and port table with the flow
settings of this tree, the repair on a flop's clock pin for the units of
``OLT_IO_REFERENCE_UNITS`` and the sign-off checks listed under `Port
timing in layout`_. Each ran with ``make pnr PNR_UNITS=<unit>
PNR_OUT=build/pnr PNR_CORES=<threads>``. For ``olt_ctx_shared``,
``olt_lane_core`` and ``olt_loop_engine`` the steps up to placement or
global routing ran first on one thread through the flow's own make targets
with the same configuration, and ``make pnr`` went on from there. The time
is the sum of the flow's steps and the memory the peak of the largest step
(the detailed route).

.. list-table:: Layouts on the present RTL with the present flow, ``make pnr PNR_UNITS=<unit> PNR_OUT=build/pnr PNR_CORES=<threads>``
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12

   * - Partition
     - Cells, utilization
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Insertion WC (ps)
     - Insertion BC (ps)
     - Time, memory, threads
     - Result
   * - ``olt_ctx_shared``
     - 22,891, 32 %
     - +14.26 / +126.81
     - +38.19 / +8.81
     - 329.40 (262.33 to 347.60)
     - 200.14 (178.02 to 218.14)
     - 131 min, 19.2 GB, 3
     - pass
   * - ``olt_acqbuf``
     - 8,148, 43 %
     - +99.16 / +425.98
     - +60.45 / +10.00
     - 405.24 (81.96 to 506.72)
     - 222.99 (52.79 to 354.21)
     - 69 min, 7.5 GB, 2
     - pass
   * - ``olt_acq_feed``
     - 3,106, 56 %
     - +54.28 / +135.31
     - +58.37 / +15.11
     - 173.91 (1.01 to 179.76)
     - 85.06 (1.01 to 88.67)
     - 17 min, 2.2 GB, 2
     - pass
   * - ``olt_acq_chain``
     - 13,381, 41 %
     - +159.49 / +328.95
     - +58.92 / +14.67
     - 217.31 (7.06 to 224.45)
     - 117.18 (7.06 to 122.09)
     - 43 min, 6.0 GB, 2
     - pass
   * - ``olt_lane_core``, third
     - 18,784, 24 %
     - +7.02 / +133.73
     - +40.03 / +12.20
     - 429.44 (77.03 to 589.20)
     - 233.71 (46.21 to 362.23)
     - 109 min, 13.4 GB, 4
     - fail, 2 DRC violations
   * - ``olt_lane_core``, fourth
     - 18,784, 24 %
     - +23.31 / +144.61
     - +40.03 / +11.20
     - 430.58 (78.07 to 545.65)
     - 234.06 (47.42 to 299.90)
     - 80 min, 13.4 GB, 5
     - pass
   * - ``olt_loop_engine``
     - 33,913, 43 %
     - +22.73 / +69.65
     - +20.54 / +2.59
     - 356.24 (115.11 to 388.30)
     - 213.73 (77.53 to 252.01)
     - 104 min, 15.1 GB, 4
     - pass

``olt_acqbuf``, ``olt_acq_feed`` and ``olt_acq_chain`` ran with the
sign-off script before its new checks, which were then run on their routed
layouts with the same result. Every layout above routed every net.

The third layout of ``olt_lane_core`` met timing at both corners, where the
two earlier ones missed by 91.65 and 83.99 ps, because its inputs no longer
carry hold buffers for an edge that no neighbour gives. After clock tree
synthesis the resizer found hold misses of at most 88 ps (the
``fakeregfile_32x46`` macros' 50 ps hold time on inputs from the ports),
against 266 ps when it was repaired against the BC mean alone. The detailed
route ended its 64 iterations with two end-of-line violations on M4 between
the read data pins of one register file, whose pins faced the left die
edge 2 um away. The register files of ``olt_lane_core`` now turn their pins
to the core (``OLT_MACRO_SIDES_olt_lane_core``), as those of
``olt_ctx_shared`` and ``olt_dma`` do.
The fourth layout, with that change and otherwise the same settings,
routed every net with no DRC violation and passed, its worst setup path at
WC being the start refusal check from the stage 6 slot to ``s6_refused_o``
(+23.31 ps).
``olt_loop_engine`` passed in its first layout against its present
entries. Its worst setup path at WC is the committed channel passed from
``dump_i`` to ``commit_taken_o`` (+22.73 ps), whose pins the pin groups
placed side by side, and its worst hold path at BC ends at a register file
of the loop state (+2.59 ps). ``olt_ctx_shared`` passed in its own
sign-off, with the soft reset passed on as the lane kill as its worst setup
path at WC (+14.26 ps).

Layouts of the present RTL and port table
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These layouts were made on the RTL with the counted rewind of the code
generator and on the port table in which every registered driver of a
receiver entry has its own output entry. Each ran with ``make pnr
PNR_UNITS=<unit> PNR_OUT=build/pnr PNR_CORES=<threads>`` on a machine of 8
cores and 23 GB. ``olt_peak``, ``olt_ctx_shared`` and ``olt_lane_core`` ran
with no other layout beside them. The smaller partitions ran one at a time
on two cores beside one of those or beside ``olt_lane_ctx_dyn``. The run
time is the wall-clock time of ``make pnr`` and the memory the peak of the
detailed route. Every layout routed every net with no router DRC violation.

.. list-table:: Layouts on the present RTL, ``make pnr PNR_UNITS=<unit> PNR_OUT=build/pnr PNR_CORES=<threads>``
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 12

   * - Partition
     - Cells, utilization
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Insertion WC (ps)
     - Insertion BC (ps)
     - Time, memory, threads
     - Result
   * - ``olt_peak`` (retime)
     - 37,545, 44 %
     - +187.81 / +494.43
     - +40.04 / +14.45
     - 324.08 (71.53 to 340.49)
     - 182.60 (44.04 to 189.18)
     - 38 min, 13.1 GB, 6
     - pass
   * - ``olt_ctx_shared`` (retime)
     - 22,891, 34 %
     - +0.17 / +110.06
     - +40.03 / +9.56
     - 330.40 (257.56 to 345.23)
     - 200.74 (173.58 to 214.55)
     - 89 min, 21.5 GB, 4
     - pass
   * - ``olt_lane_core``, first
     - 18,784, 25 %
     - -91.65 / +109.97
     - +29.22 / -6.82
     - 440.33 (76.46 to 575.27)
     - 238.64 (45.68 to 335.54)
     - 68 min, 13.6 GB, 3
     - fail
   * - ``olt_lane_core``, second
     - 18,784, 26 %
     - -83.99 / +135.93
     - +40.03 / -3.97
     - 432.12 (78.73 to 566.20)
     - 236.18 (47.61 to 338.68)
     - 74 min, 14.0 GB, 3
     - fail
   * - ``olt_lane_ctx_dyn``
     - 25,396, 31 %
     - +2.24 / +97.20
     - +61.44 / +20.52
     - 317.03 (67.52 to 350.56)
     - 175.38 (40.42 to 187.27)
     - 53 min, 10.1 GB, 3
     - pass
   * - ``olt_time``
     - 9,816, 44 %
     - +24.43 / +203.00
     - +63.24 / +17.89
     - 166.39 (155.24 to 180.18)
     - 93.33 (87.47 to 101.93)
     - 25 min, 4.0 GB, 2
     - pass
   * - ``olt_regs``
     - 1,166, 24 %
     - +18.43 / +205.18
     - +40.06 / +28.21
     - 82.31 (80.83 to 84.06)
     - 43.10 (41.83 to 44.61)
     - 4 min, 1.3 GB, 2
     - pass
   * - ``olt_dma``
     - 16,026, 45 %
     - +89.69 / +239.43
     - +66.70 / +6.11
     - 385.82 (65.31 to 442.08)
     - 207.23 (38.34 to 243.69)
     - 52 min, 7.7 GB, 2
     - pass
   * - ``olt_acq_control``
     - 11,016, 47 %
     - +52.81 / +114.79
     - +64.39 / +18.32
     - 167.48 (154.08 to 177.23)
     - 93.73 (86.21 to 102.56)
     - 25 min, 4.2 GB, 2
     - pass
   * - ``olt_cordic``
     - 8,639, 42 %
     - +95.77 / +395.52
     - +59.67 / +19.37
     - 173.15 (1.65 to 178.15)
     - 91.14 (1.65 to 96.33)
     - 15 min, 3.0 GB, 2
     - pass
   * - ``olt_loop_disc``
     - 10,268, 49 %
     - +183.86 / +369.20
     - +49.12 / +14.10
     - 223.26 (4.06 to 238.03)
     - 115.74 (4.06 to 125.48)
     - 36 min, 5.1 GB, 2
     - pass
   * - ``olt_lock_cn0``
     - 15,955, 50 %
     - +143.89 / +333.19
     - +50.51 / +11.53
     - 257.08 (5.69 to 267.09)
     - 140.41 (5.69 to 149.10)
     - 52 min, 8.0 GB, 2
     - pass
   * - ``olt_loop_filter``
     - 14,374, 50 %
     - +158.07 / +340.41
     - +46.72 / +16.10
     - 240.77 (9.52 to 251.15)
     - 132.32 (9.52 to 141.84)
     - 47 min, 7.1 GB, 2
     - pass

``olt_peak`` and ``olt_ctx_shared`` were laid out before the last entries
of the table were written (the hand-off done and result of ``olt_peak``,
the staged start of ``olt_ctx_shared``, and the read slot of
``olt_ctx_shared`` at 430 ps), so their rows give ``make pnr_retime``
against the present table. ``olt_peak`` gave the same figures in its own
sign-off. The own sign-off of ``olt_ctx_shared`` missed setup at WC by
11.82 ps on 2 endpoints, from ``slot_i`` (then 640 ps) to ``lane_go_o`` and
``lane_stop_o``. Its read slot comes from a flop of ``olt_time`` that the
table now holds to 1,783 ps outside, so the input takes 430 ps, and the
retime passes with ``srst_req_i`` to ``kill_o`` as its worst path
(+0.17 ps). Its detailed route peaked at 21.5 GB with four threads, close to
all that the machine can give one layout.

``olt_lane_core`` missed in both attempts. The first (hold margin 20 ps,
no setup margin) missed setup at WC by 91.65 ps on 4 endpoints, on the path
from the stage 6 slot through the start refusal check to ``s6_refused_o``
(430 ps in, 1,070 ps out), and hold at BC by 6.82 ps on 12 endpoints
between its own flops. For the second, the four bits of the stage 6 slot
were given 320 ps in and 1,893 ps out of ``olt_lane_ctx_dyn``, and the
repair margins were raised to 40 ps of setup and 30 ps of hold. The refusal
path then met setup by +15.90 ps, but the wider hold margin placed about
330 ps of hold buffers on inputs from the context bank, and the second
attempt missed setup at WC by 83.99 ps on 8 endpoints (from ``ctx_dyn_i``
into ``u_out.latency_o``) and hold at BC by 3.97 ps on the armed store
macro. Its third and fourth layouts are described under `Layouts with the
port delays on the unit's tree`_.

Sign-off of the partitions
^^^^^^^^^^^^^^^^^^^^^^^^^^

The table gives the earlier layouts that passed sign-off on the present
partitioning. Where the section above has a layout of a partition on the
present RTL and port table, that layout replaces the row here. Each ran alone or beside one other layout below
30,000 cells, on a machine of 8 cores and 24 GB, with ``make pnr
PNR_UNITS=<unit> PNR_OUT=build/pnr PNR_CORES=<threads>`` pinned to three or
six cores, while other work ran on the remaining two. Each passed in its
first attempt on these settings. Instances exclude fill and tap cells, and
utilization is that of the core. Every layout ended with no router DRC
violation and no unrouted net. Insertion delays are the mean over the clock
sinks with the minimum and maximum in parentheses. The minimum of a
partition with a clock gate is the gate's own clock pin, at the root of its
gated subtree. The run time is the sum of the flow's steps and the memory
the peak of the largest step, except for the two context bank partitions,
whose figures are the wall-clock time of ``make pnr`` and the peak resident
memory of its largest process, measured by ``/usr/bin/time`` while they
ran side by side with other builds on two more cores.

The port delays differ between the layouts. Every layout in the table
except ``olt_loop_filter``, ``olt_time`` and the two context bank
partitions was made with a third of the cycle outside every port, before
the entries of `Ports with logic on both sides`_ were in
``syn/pnr/constraint.sdc``. Sign-off reads the constraints that the flow
wrote with the layout, and `Ports with logic on both sides`_ gives five of
these layouts timed against the table. ``olt_time`` was laid out again on
the present RTL with the entries of the table in force, and
``olt_lane_ctx_dyn`` and ``olt_lane_ctx_acc`` with the present table,
whose lane clock enable comes from a flop of ``olt_lane_core``.

.. list-table:: Partitions that pass sign-off, ``make pnr PNR_UNITS=<unit> PNR_OUT=build/pnr PNR_CORES=<threads>``
   :header-rows: 1
   :widths: 16 12 11 10 10 11 11 11 8

   * - Partition
     - Instances (macros), utilization
     - DRC, nets routed / unrouted
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Insertion WC (ps)
     - Insertion BC (ps)
     - Time, peak memory, threads
     - Result
   * - ``olt_codemem``
     - 3,229 (8 macros), 30 %
     - 0, 3,679 / 0
     - +224.66 / +717.30
     - +70.04 / +16.25
     - 245.57 (201.58 to 255.73)
     - 153.30 (134.09 to 165.69)
     - 20 min, 8.5 GB, 6
     - pass
   * - ``olt_time``
     - 11,392 (0 macros), 44 %
     - 0, 11,393 / 0
     - +26.56 / +300.58
     - +63.31 / +17.64
     - 146.31 (135.22 to 153.35)
     - 82.76 (75.17 to 88.61)
     - 18 min, 4.3 GB, 3
     - pass
   * - ``olt_dfe``
     - 26,179 (0 macros), 42 %
     - 0, 26,120 / 0
     - +454.13 / +948.50
     - +61.31 / +17.48
     - 224.73 (84.37 to 250.34)
     - 129.94 (54.39 to 141.63)
     - 41 min, 7.9 GB, 3
     - pass
   * - ``olt_lane_ctx_acc``
     - 29,752 (0 macros), 32 %
     - 0, 30,015 / 0
     - +252.48 / +515.98
     - +63.49 / +20.48
     - 326.82 (72.47 to 346.92)
     - 183.38 (44.70 to 195.76)
     - 115 min, 11.2 GB, 3
     - pass
   * - ``olt_lane_ctx_dyn``
     - 24,741 (0 macros), 33 %
     - 0, 25,223 / 0
     - +196.83 / +412.01
     - +61.85 / +20.30
     - 315.36 (66.08 to 328.89)
     - 174.18 (38.85 to 186.02)
     - 79 min, 9.6 GB, 3
     - pass
   * - ``olt_acq_chain``
     - 12,672 (0 macros), 41 %
     - 0, 12,609 / 0
     - +611.70 / +1020.14
     - +57.15 / +17.42
     - 216.47 (6.58 to 223.39)
     - 116.41 (6.58 to 121.87)
     - 19 min, 6.2 GB, 3
     - pass
   * - ``olt_acq_feed``
     - 6,458 (0 macros), 56 %
     - 0, 6,571 / 0
     - +524.07 / +605.61
     - +59.70 / +15.18
     - 174.17 (1.38 to 179.02)
     - 85.85 (1.38 to 90.54)
     - 7 min, 2.5 GB, 3
     - pass
   * - ``olt_acq_control``
     - 13,892 (0 macros), 47 %
     - 0, 14,391 / 0
     - +413.08 / +596.72
     - +65.29 / +18.39
     - 169.87 (161.40 to 177.76)
     - 95.98 (90.77 to 102.14)
     - 20 min, 4.4 GB, 3
     - pass
   * - ``olt_cordic``
     - 8,540 (0 macros), 42 %
     - 0, 8,533 / 0
     - +696.04 / +1065.46
     - +57.79 / +18.15
     - 181.32 (1.74 to 189.76)
     - 92.69 (1.74 to 99.02)
     - 11 min, 3.3 GB, 3
     - pass
   * - ``olt_loop_disc``
     - 15,396 (0 macros), 49 %
     - 0, 15,445 / 0
     - +403.33 / +926.96
     - +52.86 / +16.20
     - 221.45 (4.25 to 235.36)
     - 115.85 (4.25 to 124.45)
     - 22 min, 5.4 GB, 3
     - pass
   * - ``olt_lock_cn0``
     - 25,344 (0 macros), 50 %
     - 0, 25,309 / 0
     - +345.84 / +585.23
     - +49.38 / +12.99
     - 258.65 (6.58 to 271.05)
     - 141.80 (6.58 to 156.31)
     - 21 min, 8.8 GB, 6
     - pass
   * - ``olt_peak``
     - 43,487 (0 macros), 44 %
     - 0, 44,076 / 0
     - +233.47 / +519.83
     - +40.04 / +15.90
     - 320.10 (66.24 to 340.54)
     - 178.54 (38.96 to 186.99)
     - 40 min, 13.5 GB, 6
     - pass
   * - ``olt_loop_filter``
     - 22,525 (0 macros), 50 %
     - 0, 22,617 / 0
     - +461.14 / +587.21
     - +47.65 / +11.61
     - 240.57 (9.49 to 257.60)
     - 132.39 (9.49 to 149.35)
     - 35 min, 7.3 GB, 3
     - pass

``olt_regs`` and ``olt_acqbuf`` pass with the layouts described below,
whose RTL has not changed since, and ``olt_dma`` passes on the present RTL
(`Partition layouts`_). ``olt_ctx_shared`` and ``olt_loop_engine`` missed
after two attempts in that round and pass with the layouts under `Layouts
with the port delays on the unit's tree`_. ``olt_peak`` passed in its first attempt (``make pnr
PNR_UNITS=olt_peak PNR_OUT=build/pnr PNR_CORES=6``, alone), 38,443 cells
in the flow's synthesis against the limit of 40,000. Its sign-off measured
4,740 clock arrivals against 4,739 counted sinks. The extra arrival is
probably the clock gate's own pin, which the count leaves out, but this was
not checked.

Since these layouts, the 8-phase carrier table of ``olt_acq_replay``,
``olt_acqbuf`` and ``olt_corr`` and the code fetch fields of ``olt_code`` and
``olt_lane_ctx_acc`` were each written once in a package. Yosys
``equiv_make``, ``equiv_simple`` and ``equiv_induct`` proved every changed
module and the partitions ``olt_acqbuf``, ``olt_acq_feed``,
``olt_lane_core``, ``olt_lane_ctx_acc``, ``olt_lane_ctx_dyn`` and
``olt_acq_chain`` equal to the RTL before the change, on the netlists
before technology mapping, so the layouts stand for the present RTL.

``olt_lock_cn0`` passed in its second attempt (``make pnr
PNR_UNITS=olt_lock_cn0 PNR_OUT=build/pnr PNR_CORES=6``, alone). Its first
(three threads, beside ``olt_time``) routed 25,384 nets with no DRC
violation and missed setup at WC by 27.97 ps on 36 endpoints, all bits of
``cordic_req_o``: the request's valid was an 18-bit compare of the ratio
operands in the request cycle, and it also zeroed the other 42 bits of the
request. The ratio is now classified a stage earlier and the request leaves
the unit from flops, with the same cycle and value at the port, and the
second attempt met setup at WC by +345.84 ps. Two of its 8,210 clock
sinks have no timed path, so they are not in its insertion delays. The
first attempt's figures were 25,413 instances at 50 %, hold +49.55 and
+13.23 ps, insertion 259.00 ps (5.67 to 272.61) at WC and 141.87 ps (5.67
to 154.09) at BC, 35 minutes and 8.3 GB. The minimum of both is the clock
gate's own pin.

Partition layouts
^^^^^^^^^^^^^^^^^

The partitions were laid out alone or two at a time (two only when both are
below 30,000 cells) on a machine of 8 cores and 24 GB, with
``make pnr PNR_UNITS=<unit> PNR_CORES=<threads>`` and other work held to
two cores and a memory group of 4.5 to 7 GB.

``olt_lane_ctx`` was stopped twice by the machine's memory in detailed
routing. The first attempt (six threads, 40 % utilization, on the RTL
before the banks had their own clock gate, with the gated lane clock as a
second clock port) reached the second router iteration and was killed
at 18.4 GB, 33 minutes after it started, with 12,046 violations after the first. The
second (four threads, 30 % utilization) built a tree of 301.53 ps at BC
(99.10 to 338.75 ps over 10,791 sinks), ended its first router iteration
with 12,292 violations (mostly end-of-line keep-out and spacing on M2) and
was killed at 19.7 GB in the second, 53 minutes after it started. Its
global route had 331,451 um of wire and no overflow. Its memory peak is
above what one layout can have beside any other work here, so the banks
were then split into ``olt_lane_ctx_dyn`` and ``olt_lane_ctx_acc`` (see
`Partitions`_), which have not been laid out yet.

``olt_lane_core`` (first attempt, three threads, 12 % utilization because
of its 5,667 port bits) built a tree of 366.96 ps at BC (116.25 to
415.12 ps over 4,505 sinks). After clock tree synthesis its repair left
-110.8 ps of setup at the output ``s6_refused_o``, which passes through
logic from the lane's stage-6 flops, and -107.6 ps of hold at flops of
``u_start_ctrl``. Global routing then ended with 12 overflows (M4 to M7,
at the die edge) after 30 extra iterations and stopped the flow after 14
minutes. A layer adjustment of 0.10 (``ROUTING_LAYER_ADJUSTMENT``) was
then set for the partitions beside the lanes. It took no effect until the
pin settings below, because the platform's ``FASTROUTE_TCL`` fixes the
adjustment of every layer at 0.25 and ignores the variable.

The second attempt of ``olt_lane_core`` (three threads, 18 % utilization,
pins on two layers an edge and the layer adjustment of 0.10 in effect)
passed global routing, ended its first detailed-route iteration with 8,485
violations and had 6,736 at half of the second iteration when the machine's
memory killed it at 13.5 GB, 28 minutes into the route. Another layout and
gate-level and CI builds held most of the other 10 GB of the machine.

``olt_acqbuf`` passed sign-off in its first attempt (``make pnr
PNR_UNITS=olt_acqbuf PNR_CORES=3``, beside ``olt_ctx_shared``): 8,774
um\ :sup:`2` of cells at 43 % with its 20 ``fakeram7_256x32`` macros placed
by script, 4,375 and 29 hold buffers after clock tree synthesis and global
routing, no DRC violation after the detailed route, and 14,419 signal nets
routed with none unrouted. Its insertion delay was 397.00 ps (66.51 to
482.67 ps) at WC and 216.27 ps (39.50 to 335.90 ps) at BC over 1,737
sinks. The worst setup slack was +527.40 ps at WC and +990.68 ps at BC,
the worst hold slack +70.33 ps and +18.86 ps, with no violating endpoint.
The run took 34 minutes with a peak of 8.2 GB in the detailed route.

``olt_ctx_shared`` (first attempt, three threads, 40 % utilization) built
a tree of 346.38 ps at BC (314.32 to 492.28 ps over 4,796 sinks) and added
7,614 hold buffers after clock tree synthesis. Its global routing, congested
at the die edge where its 5,783 port bits sit, was still running its extra
iterations after 95 minutes when the time available ended. The next
attempt has 30 % utilization and the pin settings below.

``olt_loop_engine`` missed after two attempts (six threads, 40 %
utilization, its 18 register files placed by script). The first, with four
columns from the left edge of the core, ended global routing after 20 extra
iterations with an overflow of 8,639 (6,031 on M6 and 1,683 on M4) over the
columns, 736,291 um of wire and 45,102 nets, and stopped the flow after
about 28 minutes. The placer had estimated 0.39 % of the tiles overflowed.
The second, with the columns at both edges and their pins facing the core
10 um apart (``OLT_MACRO_SIDES`` and ``OLT_MACRO_CHANNEL``), routed every
net.

.. list-table:: ``olt_loop_engine``, second attempt, ``make pnr PNR_UNITS=olt_loop_engine PNR_OUT=build/pnr PNR_CORES=6``
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Cells of the flow's synthesis
     - 33,913 (18 macros), 40 % set
   * - DRC, nets routed / unrouted
     - 0, 48,703 / 0
   * - Setup WC / BC (ps)
     - -57.26 (one endpoint) / +4.54
   * - Hold WC / BC (ps)
     - +52.09 / +1.02
   * - Insertion WC (ps)
     - 331.44 (119.06 to 400.51)
   * - Insertion BC (ps)
     - 200.01 (80.39 to 245.06)
   * - Time, peak memory
     - 44 min, 17.0 GB
   * - Result
     - fail, setup at WC

The machine that held the layout was shut down before its timing reports
were read, so the failing endpoint is not known. Its build folder was lost
with it, and the layout has not been timed against the present table with
``make pnr_retime``.

``olt_dma`` passed sign-off in its second attempt on the present RTL (``make
pnr PNR_UNITS=olt_dma PNR_OUT=build/pnr PNR_CORES=3``, beside
``olt_ctx_shared``): 16,026 cells in the flow's synthesis, 45 % utilization
after routing, no DRC violation, 24,319 nets routed with none unrouted,
worst setup +89.69 ps at WC and +239.43 ps at BC, worst hold +66.70 ps and
+6.11 ps, insertion delay 385.82 ps (65.31 to 442.08 ps) at WC and
207.23 ps (38.34 to 243.69 ps) at BC, 30 minutes and a peak of 8.2 GB. Its
first attempt ended global routing with 5 overflows on M5 and M7 at the
left die edge, where the staging macro's pins faced the record input pins,
so ``OLT_MACRO_SIDES`` of ``olt_dma`` is now ``both``.

The second attempt of ``olt_ctx_shared`` (three threads, 30 % utilization,
pin settings of the lane-side partitions, macro pins facing the core)
passed global routing and was killed by the machine's memory at 17.0 GB,
20 % into the first detailed-route iteration with no violation so far,
while ``olt_dma`` ran beside it.

On the present RTL, with the lane clock enable registered and the
code generator, detection and acquisition LFSR mends in, ``olt_acq_control``
passed sign-off in its first attempt (``make pnr PNR_UNITS=olt_acq_control
PNR_CORES=3``, beside ``olt_lane_core``): 11,016 cells in the flow's
synthesis, 13,970 instances at 47 %, no DRC violation, 14,470 nets routed
with none unrouted, worst setup +52.81 ps at WC and +114.79 ps at BC,
worst hold +64.39 ps and +18.32 ps, insertion delay 167.48 ps (154.08 to
177.23 ps) at WC and 93.73 ps (86.21 to 102.56 ps) at BC, 66 minutes wall
clock and 4.7 GB. The third attempt of ``olt_lane_core`` (three threads,
18 %) passed global routing, ended its first detailed-route iteration with
8,325 violations and was killed by the machine's memory at 13.3 GB, 52
minutes into the route, while the full-design synthesis below ran beside
it.

The full-design ``make synth`` on the present RTL gives 1,138,369 cells,
270,887 flops, 117 macros and 41 clock gates, with a worst setup slack of
+111.1 ps and no failing endpoint (Yosys 68.1 minutes at 3.05 GB, OpenROAD
22.2 minutes at 6.61 GB, on a loaded machine). The per-unit figures above
are from the run before these changes.

Pins of the partitions beside the lanes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The pin placer of the flow puts each pin as close to its logic as the
free positions allow, two tracks apart by default, on M4 at the left and
right edges and on M5 at the top and bottom. On ``olt_lane_core`` it
filled two edges completely: the left edge carried a connected pin on
every second M4 track, and the first global route overflowed at the die
edge.
The two partitions now place their pins on two layers an edge (``M4 M6``
in ``IO_PLACER_H``, ``M5 M7`` in ``IO_PLACER_V``), at least three tracks
apart on each layer and 2 um away from the corners (``PLACE_PINS_ARGS``
of ``-min_distance 3 -min_distance_in_tracks -corner_avoidance 2``). An
edge then holds at most 12.2 pins per um, each layer at most one pin in
three tracks, and a full edge pushes pins around the corner. The layer
adjustment of 0.10 is applied by ``syn/pnr/fastroute.tcl``.

The floorplan and placement were run with 2 threads, and the pin density
was measured on ``3_place.odb``::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/pnr/config.mk \
     WORK_HOME=$PWD/build/lane_after NUM_CORES=2 OLT_UNIT=olt_lane_core place
   make pnr_pins PNR_UNITS=olt_lane_core PNR_OUT=build/lane_after

A pin counts as connected when its net reaches a cell or another port. The
other 1,821 pins of ``olt_lane_core`` are inputs that the lane core does
not read, which need a position but no route. The
routing overflow is the estimate of the placer's last routability
iteration (``GPL-0041`` to ``GPL-0043`` in ``3_3_place_gp.log``), with the
layer adjustment of the run. No global routing was run.

.. list-table:: ``olt_lane_core``, floorplan and placement
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure
     - Before
     - Two layers, 2 tracks
     - Two layers, 3 tracks
     - After (also 0.10)
   * - ``CORE_UTILIZATION``, cells over core after placement
     - 12 %, 12.7 %
     - 18 %, 19.0 %
     - 18 %, 19.1 %
     - 18 %, 19.1 %
   * - Die
     - 169.4 x 169.4 um
     - 138.7 x 138.7 um
     - 138.7 x 138.7 um
     - 138.7 x 138.7 um
   * - Pin positions available
     - 6,996
     - 9,820
     - 6,544
     - 6,544
   * - Pins per um, left / right / bottom / top
     - 10.27 / 6.95 / 10.32 / 5.92
     - 12.11 / 7.58 / 17.70 / 3.48
     - 10.72 / 11.11 / 11.80 / 7.24
     - 10.72 / 11.11 / 11.80 / 7.24
   * - Connected pins per um, left / right / bottom / top
     - 10.27 / 2.23 / 4.30 / 5.92
     - 12.11 / 7.41 / 4.74 / 3.48
     - 10.72 / 5.45 / 4.33 / 7.24
     - 10.72 / 5.45 / 4.33 / 7.24
   * - Densest connected edge, per layer
     - 10.27 on M4
     - 6.85 on M4, 5.26 on M6
     - 5.67 on M4, 5.05 on M6
     - 5.67 on M4, 5.05 on M6
   * - Wire length of the port nets (``PPL-0012``)
     - 309,745 um
     - 167,369 um
     - 221,755 um
     - 221,755 um
   * - Layer adjustment
     - 0.25
     - 0.25
     - 0.25
     - 0.10
   * - Estimated routing overflow, overflowed tiles, top 0.5 % congestion
     - 12.80, 193 (0.22 %), 1.017
     - 14.51, 308 (0.52 %), 1.049
     - 11.59, 240 (0.41 %), 1.038
     - 3.87, 92 (0.16 %), 0.985

The die area falls by a third. At 18 % the densest edge carries as many
connected pins per um as the left edge did at 12 %, but on two layers, so
each layer has about half the pins it had. Two layers at the default two
tracks crowded 17.7 pins per um onto the bottom edge, which is why the
distance is three tracks. The two middle columns were run with the
settings given on the command line. Whether global routing of
``olt_lane_core`` now completes has not been tried. Its pins do not yet
follow the positions of the neighbouring lane context banks, which no
layout here models.

``olt_ctx_shared`` keeps 30 % utilization (207.2 um square die, 31.2 %
after placement) and was placed with the old and the new pin settings in
the same way (``make pnr_pins PNR_UNITS=olt_ctx_shared``). Its connected
pins are less crowded than those of ``olt_lane_core`` (8.73 / 5.19 / 7.43
/ 6.17 per um on the left, right, bottom and top edges before, 8.62 /
5.03 / 7.60 / 6.28 after, the left edge now 4.72 per um on M4 and 3.89 on
M6). The placer's estimate fell from an overflow of 915.3 on 9,440 tiles
(7.16 %, top 0.5 % at 1.337) to 336.98 on 4,263 tiles (3.24 %, 1.240).
The second run also had the layer adjustment of 0.10, so the share of the
pins in that is not known.

The rest of the congestion lay over the macros. Each ``fakeram7_64x256``
has its 521 signal pins on its left side on M4, and the macro script
placed the six macros unmirrored in two columns at the left edge of the
core (four, then two). The pins of the first column faced the die edge 3 um
away, and those of the second the back of the first column 4 um away, so
their nets crossed the macros on M6. A global route of the placement
(``global_route -allow_congestion -congestion_iterations 5`` on
``3_3_place_gp.odb``) ended with an overflow of 3,066, 1,769 of it on M6
and 975 on M4, and 94 % of the overflow in the congestion report lay over
the two macro columns. ``syn/pnr/config.mk`` now sets
``OLT_MACRO_SIDES`` to ``both`` for ``olt_ctx_shared``, as for
``olt_loop_engine``: ``syn/pnr/macros_left.tcl`` then mirrors the first
column at the left edge of the core and stands the second at the right
edge, so that every macro pin faces the standard cells.

.. list-table:: ``olt_ctx_shared``, placement on the present RTL (22,758 cells), two threads
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Two columns at the left edge
     - Columns at both edges, pins facing the core
   * - Estimated routing overflow, overflowed tiles, top 0.5 % congestion
       (minimum of the routability iterations)
     - 408.98, 4,249 (3.22 %), 1.304, target not reached
     - 33.76, 217 (0.16 %), 1.031, target reached
   * - Connected pins per um, left / right / bottom / top
     - 8.56 / 4.85 / 8.04 / 6.47
     - 7.71 / 6.40 / 9.49 / 4.33
   * - Global route of ``3_3_place_gp.odb``, overflow and wire
     - 3,066 after 5 extra iterations, 714,145 um, 7 min 28 s
     - none, 395,531 um, 1 min 6 s

The global routes were run before resizing and clock tree synthesis, with
no pin access step, so the routing of a full layout has not been tried.


``olt_regs`` passed both attempts. The second ran with its own table
entry, so the repair saw its real fast-corner tree.

.. list-table:: ``olt_regs``, ``make pnr PNR_UNITS=olt_regs PNR_CORES=3`` (first attempt ``PNR_OUT=build/pnr``, second ``PNR_OUT=build/pnr2``)
   :header-rows: 1
   :widths: 36 32 32

   * - Figure
     - First attempt
     - Second attempt
   * - Table entry used by the repair
     - Default, BC 150 ps
     - ``olt_regs``, BC 43 ps
   * - Instances (timing-repair buffers)
     - 1,593 (841)
     - 1,456 (704)
   * - Hold buffers after clock tree synthesis and global routing
     - 181 and 0
     - 39 and 6
   * - Core area and utilization
     - 620 um\ :sup:`2`, 26 %
     - 620 um\ :sup:`2`, 24 %
   * - Router DRC violations
     - 0
     - 0
   * - Signal nets routed, unrouted
     - 1,937, 0
     - 1,800, 0
   * - Insertion delay, WC (69 sinks)
     - 81.43 ps (79.61 to 82.88)
     - 81.07 ps (79.32 to 82.70)
   * - Insertion delay, BC
     - 42.52 ps (41.26 to 43.67)
     - 42.30 ps (40.92 to 43.73)
   * - Setup, worst slack, WC and BC
     - +222.64 ps and +471.16 ps
     - +218.78 ps and +467.01 ps
   * - Hold, worst slack, WC and BC
     - +19.91 ps and +8.23 ps
     - +40.06 ps and +28.23 ps
   * - Violating endpoints
     - 0
     - 0
   * - Run time and peak memory (3 threads)
     - 25 minutes, 1.6 GB
     - 13 minutes, 1.6 GB
   * - Sign-off
     - Pass
     - Pass

``olt_time`` passed its first attempt, which repaired against the default
entry (BC 150 ps): 11,004 instances (871 timing-repair buffers, 215 and 48
hold buffers), 3,376 um\ :sup:`2` at 44 %, no DRC violation, 11,007 nets
routed and none unrouted. Its insertion delay was 146.48 ps (137.96 to
155.94) at WC and 82.77 ps (76.83 to 91.71) at BC over 1,386 sinks. The
worst setup slack was +13.44 ps at WC and +365.79 ps at BC, the worst hold
slack +40.91 ps and +13.51 ps, with no violating endpoint. The worst setup
path is the combinational register read from ``csr_req_i`` to
``csr_rsp_o``, which gets a third of the cycle from the ports on both
sides. The run took 59 minutes on 3 threads with a peak of 4.3 GB in the
detailed route (``make pnr PNR_UNITS=olt_time PNR_OUT=build/pnr
PNR_CORES=3``).

``olt_codemem`` was laid out once and did not reach sign-off in the time
available. Its detailed route (a core of 68,464 um\ :sup:`2` at 40 % for
its eight ``fakeram7_2048x39`` macros) took 55 minutes and up to 7.4 GB for
the first iteration, which ended with 919 violations, and was stopped in
the second. Its clock tree after global routing was timed with
``syn/pnr/signoff.tcl`` on ``5_1_grt.odb`` with placement parasitics in
place of the extracted ones. These figures, and those of ``olt_time`` at
the same stage, are not sign-off results.

.. list-table:: After global routing, first attempt, placement parasitics
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - ``olt_codemem``
     - ``olt_time``
   * - Core area and utilization
     - 68,464 um\ :sup:`2`, 40 %
     - 3,376 um\ :sup:`2`, 44 %
   * - Hold buffers after clock tree synthesis and global routing
     - 1,097 and 4
     - 215 and 48
   * - Insertion delay, WC
     - 411.89 ps (359.73 to 495.41), 360 sinks
     - 168.56 ps (159.52 to 179.14), 1,386 sinks
   * - Insertion delay, BC
     - 299.22 ps (254.31 to 369.73)
     - 108.14 ps (100.10 to 118.33)
   * - Setup, worst slack, WC and BC
     - +220.23 ps and +818.46 ps
     - +26.29 ps and +365.21 ps
   * - Hold, worst slack, WC and BC
     - +72.45 ps and +19.79 ps
     - +41.80 ps and +20.01 ps

No endpoint of either unit violated at that stage. The measured trees of
``olt_regs``, ``olt_time`` and ``olt_codemem`` are in the table of
``constraint.sdc``.

``olt_dfe`` and ``olt_dma`` were laid out in a later round, described
under `Attempts with the repair against the unit's own tree`_ below.

Known weaknesses of the method:

* Outside ``OLT_IO_REFERENCE_UNITS`` the repair sees one latency for
  ``clk_io`` at both corners. At WC it takes the BC entry, so input hold is
  repaired against an edge earlier than the real one by the difference of
  the two entries, which can add hold buffers, and output hold at WC is
  checked against the right edge at sign-off only. Those units passed with
  it and were not laid out again with the reference pin.
* The reference pin is one flop, not the mean. Its early and late arrivals
  differ by up to about 40 ps at WC, and the repair of hold and of output
  setup uses the early one, so it asks for a little more than sign-off.
* The latency is the mean over the sinks. The spread of a tree (136 ps
  for ``olt_codemem`` at WC) is not added to the port paths.
* Each neighbour's tree is taken to equal the unit's own. In the full
  design the units share one tree, whose insertion delay is not known
  until the whole block is laid out.
* The last hold repair comes before the detailed route, so the 20 ps
  margin can shrink in the route (``olt_regs`` ended its first attempt at
  +8.23 ps at BC).

Reduced sizes
^^^^^^^^^^^^^

``olt_ctx_shared`` and the partitions of ``olt_acq`` are laid out at a
reduced size of the same RTL. The sizes are top-level parameters, set per unit in ``syn/pnr/config.mk``
(``OLT_TOP_PARAMS_<unit>``) and handed to the slang front end as ``-G``
options through the flow's ``VERILOG_TOP_PARAMS``. You start one unit at a
time with::

   make pnr PNR_UNITS=olt_ctx PNR_OUT=build/pnr PNR_CORES=3

.. list-table:: Sizes of the layout
   :header-rows: 1
   :widths: 14 16 70

   * - Unit
     - Size
     - Reason
   * - ``olt_acq`` partitions
     - ``Cells = 64``
     - The smallest array that keeps all four drain pipelines with their
       sums and whole broadcast groups of 16 cells. Each chain is one group
       with one branch, instead of 16 groups on two branches, and the sums
       (1,600 bits) are flops instead of a macro, because they are below
       4,096 bits. The capture buffer, replica generator, sequencer and
       peak detector are built at full size. ``olt_acq`` and
       ``olt_acq_cells`` refuse ``Cells = 32`` at elaboration, because a
       chain of 8 cells would cut a broadcast group in half.
   * - ``olt_ctx_shared``
     - ``Lanes = 1``
     - The shared logic of the smallest tracking engine. It has one shadow
       bank instead of two, so the turn between the banks is not laid out.

The flow's synthesis gives the following sizes, for ``olt_acq`` as one
unit before it was split. For ``olt_ctx`` only the
synthesis step of the flow was run, with the same configuration. Cells count
the macros, one cell each.

.. list-table:: Synthesis step of the layout flow
   :header-rows: 1
   :widths: 22 12 10 28 14 14

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (um\ :sup:`2`)
     - Yosys
   * - ``olt_acq``, ``Cells = 64``
     - 102,404
     - 16,482
     - 20 ``fakeram7_256x32``
     - 21,441
     - 10.2 min, 0.59 GB
   * - ``olt_ctx``, ``Lanes = 1``
     - 94,148
     - 19,172
     - 6 ``fakeram7_64x256``, 4 ``fakeregfile_32x46``
     - 23,022
     - 5.7 min, 0.39 GB

Both reduced units stay well above 40,000 cells, because most of their
logic does not scale with the parameter. In ``olt_acq`` the peak detector,
capture buffer, replica generator and sequencer keep their full size, and
in ``olt_ctx`` one lane alone is about 57,000 cells.

The first attempt on ``olt_acq`` ran ``make pnr PNR_UNITS=olt_acq
PNR_OUT=build/pnr PNR_CORES=3`` in a memory limit of 11 GB, on a shared
machine with a load average near 25. It was stopped after two hours, in
the timing repair that follows global routing, when the time available
ended, so it has no detailed route, DRC or sign-off result. ``olt_ctx`` was not started, because the
layouts run one at a time. The figures up to the stop are these.

.. list-table:: ``olt_acq`` at ``Cells = 64``, first attempt, stopped after global routing
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Instances after placement, after clock tree synthesis
     - 106,800 and 114,422, with 20 ``fakeram7_256x32`` macros
   * - Core area and utilization
     - 53,929 um\ :sup:`2`, 40 %
   * - Setup after placement (ideal clock) and after clock tree synthesis
     - +157.5 ps, then +11.5 ps, no violating endpoint
   * - Hold after clock tree synthesis and its repair
     - -442.6 ps on 422 endpoints, after 3,234 hold buffers
   * - Clock tree
     - About 690 ps from ``clk_i`` to a flop at the slow corner, with
       23 delay buffers, and a skew of 397 ps
   * - Global routing
     - 109,614 nets, no overflow, 686,644 um of wire, 12 % of the routing
       resources
   * - Setup after global routing, before its repair
     - -159.2 ps on 232 endpoints, the worst at register inputs of
       ``u_csr``. The repair had reached -93.3 ps when the run was stopped.
   * - Router DRC, detailed-routed nets, slack at WC and BC after routing
     - Not reached
   * - Run time to the stop
     - Synthesis 10.2 min, floorplan with macro placement 19.5 min,
       placement 35.3 min, clock tree synthesis 13.8 min, global routing
       with its pin access and repairs 38 min to the stop
   * - Peak memory to the stop
     - 3.54 GB for the whole run (the limit's counter), reached in the
       repair after global routing

The worst hold path starts at a port. It runs from ``code_ready_i`` into
``u_replica.req_valid_q``, where the input is timed against the 150 ps
latency of ``clk_io`` and the flop sees the unit's own tree of about
690 ps. The unit therefore needs an insertion delay of its own in the
latency table of ``syn/pnr/constraint.sdc`` before its hold can close.

Detailed routing was not reached, where the memory peaks. The routed
``olt_dma`` (20,610 instances) peaked at 7.4 GB there, and the reduced
``olt_acq`` has more than five times as many instances. A layout of these
units needs either more memory and time than one layout gets on this
machine or a split into smaller units.

The reduced acquisition array is also simulated. ``make acq_test_cells64``
builds the unit testbench with ``Cells = 64`` and runs eight of the ten
tests of ``make acq_test`` against the model with 64 cells a pass:
``refused``, ``code_511``, ``soft_reset``, ``boc``, ``far_bins``,
``frame_12``, ``start_stopped`` and ``busy_writes``. Peaks, noise floor,
capture count and hand-off match the model bit for bit. The search takes 16
times as many passes, so the cycle limits grow alike and the 4 ms search
time does not apply. The two tests with several captures a dwell
(``dwell_3ms_x4`` and ``dwell_restart``) are left out, because their sample
files hold the captures of two passes, and at 64 cells both the bench and
the model run out of samples. A reduced ``olt_ctx`` is linted and elaborated
but not simulated.

Acquisition partitions
^^^^^^^^^^^^^^^^^^^^^^

``olt_acq`` is not laid out as one unit. It contains only the instances and
wiring of four units, and one of them, ``olt_acq_cells``, contains only the
instances and wiring of ``olt_acq_feed`` and four ``olt_acq_chain``, with
one assertion. Each of the resulting partitions is a layout of its own,
read from ``rtl/olt_acq.f`` (``OLT_FILELIST_<unit>`` in
``syn/pnr/config.mk``). The four chains are identical, so ``olt_acq_chain``
is laid out once. All partitions but ``olt_acqbuf`` take ``Cells = 64``,
and ``olt_acqbuf`` places its macros by script. You start one with::

   make pnr PNR_UNITS=olt_acq_chain PNR_OUT=build/pnr PNR_CORES=3

The cell array was first a single partition, ``olt_acq_cells``, of 51,114
cells at ``Cells = 64``, which is above the specification's limit of 40,000
cells for one layout. A smaller ``Cells`` would break the drain structure
(see `Reduced sizes`_), so the array is split along its four drain chains
instead. ``olt_acq_feed`` holds what every cell shares: the replay
wipe-off, the root of the broadcast tree, the drain schedule, the addresses
of the sums, the drain output flags and the clock enable. Each
``olt_acq_chain`` holds its cells with their branch and leaf registers, its
magnitude pipeline and its bank of sums, and gates ``clk_i`` itself with
the enable from the feed. The split changes no cycle of the array, and
``make acq_test`` and ``make acq_test_cells64`` pass on it.

Only the synthesis step of the flow was run, with
``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/pnr/config.mk
WORK_HOME=$PWD/build/flow NUM_CORES=2 OLT_UNIT=<unit> synth``. Cells count
the macros, one cell each, and the Yosys time is its elapsed time on a
shared machine. The figures of ``olt_acqbuf`` and ``olt_peak`` come from an
earlier run on the same RTL of those two units.

.. list-table:: Synthesis step of the layout flow, acquisition partitions
   :header-rows: 1
   :widths: 22 12 10 10 18 14 14

   * - Unit
     - Parent
     - Cells
     - Flops
     - Macros
     - Area (um\ :sup:`2`)
     - Yosys
   * - ``olt_acq_control``
     - ``olt_acq``
     - 11,005
     - 1,429
     - None
     - 1,456
     - 4.6 min, 0.19 GB
   * - ``olt_acqbuf``
     - ``olt_acq``
     - 8,184
     - 1,716
     - 20 ``fakeram7_256x32``
     - 8,120
     - 3.5 min, 0.17 GB
   * - ``olt_acq_feed``, ``Cells = 64``
     - ``olt_acq_cells``
     - 3,158
     - 1,222
     - None
     - 598
     - 0.7 min, 0.17 GB
   * - ``olt_acq_chain``, ``Cells = 64`` (four instances)
     - ``olt_acq_cells``
     - 13,381
     - 1,884
     - None
     - 1,842
     - 4.0 min, 0.18 GB
   * - ``olt_peak``, ``Cells = 64``
     - ``olt_acq``
     - 38,443
     - 4,739
     - None
     - 5,157
     - 1.5 min, 0.41 GB

On the present RTL the flow's synthesis gives ``olt_peak`` 37,545 cells
(``make pnr``). Every partition is below the specification's limit of
40,000 cells, and all but ``olt_peak`` are below 30,000, so two of them can be laid out side
by side. The feed and the four chains come to 56,682 cells and 8,758 flops
in all, against 51,114 cells and 8,732 flops for the array as one
partition in the same step, because each partition is synthesized on its
own. None of the partitions has been placed yet, and ``constraint.sdc`` has
no insertion-delay entry for them, so their first layouts repair against
the default entry.

The partitions meet at ports that are not all registered. The idle flags of
``olt_acq_feed`` pass ``olt_acq_control`` into the clock-gate enable of
``olt_peak``. The array clock enable leaves the sequencer's state decode,
is formed in ``olt_acq_feed`` and reaches the gates of the feed and of all
four chains. The first-period flag and the read address of the sums leave
flops of the feed for the sum adder and the bank of every chain, and the
snapshot read request reaches the banks of ``olt_acqbuf`` through its
address multiplexer. ``make synth`` times these paths as one netlist
without wires. ``make synth SYN_TOP=olt_acq
SYN_FILELIST=rtl/olt_acq.f SYN_PARAMS=Cells=64 SYN_OUT=build/syn/acq64``
keeps every partition and gives 86,180 cells and a worst setup slack of
+448.9 ps (inside ``u_control``, into ``u_ctrl.rate_product_q``) with no
failing endpoint. The worst path of a chain has +956.3 ps, and the path
from the feed's drain tag into the sum of chain 3 has +964.9 ps. Before
the array was split and the cycle count changed, the same run gave
+509.8 ps on the same path of ``u_control``, and the engine before its
first split and the held register write gave +291.0 ps.

The worst setup path after global routing of the first ``olt_acq`` layout
(-159.2 ps) ended at register inputs of ``u_csr``. The flow's netlist of
``olt_acq_control`` (``1_2_yosys.v`` of the synthesis step above) was read
into OpenROAD with the slow-corner libraries and ``syn/pnr/constraint.sdc``
and timed with ``report_checks``, with an ideal clock and no wires. No make
target runs this check. Its worst path into ``u_csr`` ran from bit 31 of the write data
through the ``HO_UPD`` check and the refusal into the write enables of 658
configuration flops. ``olt_acq_csr`` now holds an accepted write for a
cycle and writes the configuration from those flops (see the acquisition
design).

.. list-table:: Worst setup slack into ``u_csr`` from the ports, flow netlist, before placement
   :header-rows: 1
   :widths: 40 30 30

   * - Endpoints
     - Before
     - After
   * - Configuration registers (658)
     - +537.9 ps
     - +1,576.8 ps
   * - Read data, status, start and error (45)
     - +635.4 ps
     - +627.2 ps
   * - Held write (39)
     - None
     - +785.5 ps

After that change the worst path of the partition ran from
``srst_req_i`` into ``u_ctrl.cycles_q[31]`` at +14.5 ps before placement.
ABC had built the 32-bit search cycle count as a ripple chain that begins
with the count enable, and the soft-reset request, which arrives a third of
the cycle late, is a term of that enable. The sequencer now adds each
counted cycle one cycle late and reads the count as the sum (see the
acquisition design), so the request gates one flop and the count reads the
same in every cycle. In the same check on the new netlist (11,005 cells),
the worst path from ``srst_req_i`` into the count has +918.8 ps.

.. list-table:: Worst setup slack of ``olt_acq_control``, flow netlist, before placement
   :header-rows: 1
   :widths: 52 24 24

   * - Path
     - Before
     - After
   * - ``srst_req_i`` into ``u_ctrl.cycles_q``
     - +14.5 ps
     - +918.8 ps
   * - ``srst_req_i`` into any register (``u_ctrl.sample_q[13]``)
     - +14.5 ps
     - +605.8 ps
   * - Ports into ``u_csr`` (``u_csr.ho_channel_q[0]``)
     - +627.2 ps
     - +603.7 ps
   * - Port to port (``ho_done_i`` to ``handoff_fail_o``)
     - +540.1 ps
     - +540.1 ps

The chain was timed the same way. Its worst path runs from ``first_i``
through the sum adder into the registered sum, at +686.9 ps before
placement.

The loop engine alone
^^^^^^^^^^^^^^^^^^^^^

``olt_loop`` has no natural reduced size and was laid out whole, alone on
the machine apart from simulations, with ``make pnr PNR_UNITS=olt_loop
PNR_CORES=4`` from the RTL before its pipeline clock gate and first-dump
rule. The run was stopped after 2 h 25 min, during the pin access of global
routing, where it had spent 80 minutes. Memory was not the limit (2.1 GB at
the peak), time was.

.. list-table:: ``olt_loop``, first attempt, stopped in global routing
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Cells after synthesis in the flow
     - 77,474, with the loop configuration RAM in ``fakeram7_128x64`` macros
   * - Instances after clock tree synthesis
     - 108,796, of which 16,474 hold buffers
   * - Core area and utilization
     - 23,357 um\ :sup:`2`, 46 %
   * - Setup after clock tree synthesis
     - +0.91 ps worst, no violating endpoint
   * - Hold after clock tree synthesis and its repair
     - 20,830 endpoints failed before the repair, which stopped at its
       buffer limit with the data inputs of the configuration macros about
       415 ps short
   * - Run time to the stop
     - Synthesis 5 min, floorplan 20 min, placement 32 min, clock tree
       synthesis 12 min, global routing 80 min to the stop

Its global routing alone ran for more than 80 minutes without finishing.
Note that the configuration RAM is built from ``fakeregfile_128x64`` macros
(``olt_ram_1r1w``) and the state RAM from ``fakeram7_128x64`` macros
(``olt_ram_1p``). Their Liberty files give the same arcs.

Loop engine partitions
^^^^^^^^^^^^^^^^^^^^^^

``olt_loop`` holds only the instances of five partitions and their wiring,
and each partition is laid out alone with ``OLT_UNIT=<partition>``, read
from ``rtl/olt_loop.f``. The figures below come from the flow's synthesis
step alone, ``make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/pnr/config.mk
OLT_UNIT=<partition> synth``, on the present RTL. Area includes the macros.
The Yosys time is the elapsed time of the flow's main synthesis script on a
shared machine, with its CPU time in parentheses.

.. list-table:: Partitions of ``olt_loop`` (parent ``olt_loop``)
   :header-rows: 1
   :widths: 22 12 10 22 14 20

   * - Partition
     - Cells
     - Flops
     - Macros
     - Area (um\ :sup:`2`)
     - Yosys time
   * - ``olt_loop_engine``
     - 33,913
     - 7,829
     - 6 ``fakeram7_128x64``, 12 ``fakeregfile_128x64``
     - 10,520
     - 29 s (27 s)
   * - ``olt_lock_cn0``
     - 15,955
     - 8,210
     - none
     - 3,775
     - 30 s (24 s)
   * - ``olt_loop_filter``
     - 14,374
     - 6,815
     - none
     - 3,306
     - 24 s (23 s)
   * - ``olt_loop_disc``
     - 10,268
     - 4,292
     - none
     - 2,185
     - 39 s (19 s)
   * - ``olt_cordic``
     - 8,639
     - 1,037
     - none
     - 1,189
     - 58 s (24 s)

Every partition is below the specification's limit of 40,000 cells for one
layout. Each
partition has one clock gate of its own on ``clk_i``, and the other four
take their enable from the engine's ``gate_en_o``, so no gated clock
crosses a partition boundary. That enable is formed from ``dump_valid_i``
by logic only, between a flop of ``olt_ctx_shared`` and the clock gates.
Together the partitions have
83,147 cells, against 77,474 for the whole unit in its first layout,
because the mapper no longer optimizes across their boundaries and the RTL
has changed since. Every partition port is timed against ``clk_io`` like
a unit port. The CORDIC requests and some of the dump fields have logic on
both sides, so their ports have their own delays (see `Ports with logic on
both sides`_). None of the partitions has been placed
or routed yet, apart from the short run described below.

Hold at the loop engine's macros
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The Liberty files of both macros give these figures, the same at every
input slew and load, from one typical operating condition that the flow
uses at both corners.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Arc or pin
     - Value
   * - Setup of data, address and enables to the rising clock
     - 50 ps
   * - Hold of data, address and enables after the rising clock
     - 50 ps
   * - Clock to read data
     - 218 ps
   * - Clock pin capacitance
     - 25 fF (two pins on ``fakeregfile_128x64``), against 5 fF on a data
       pin and 0.52 fF on the clock pin of ``DFFHQNx1``
   * - Clock insertion inside the macro
     - None (no clock tree path arc)

Without an internal insertion delay the macro captures on the edge at its
pin, and clock tree synthesis has nothing inside the macro to balance
against. Hold at a data, address or enable pin needs the launched value to
arrive 50 ps plus 20 ps of uncertainty after the clock edge at the macro's
own pin. In the first layout the write data, address and enable of the
configuration macros came straight from ``cfg_write_i``, launched at the
latency of ``clk_io`` plus 30 ps, and that run took the latency from the
constraint file and not from the unit's own tree. A shortfall of 415 ps
therefore means the macro clock pins were reached at least 375 ps after
the edge that the ports were timed from. The repair had to add about that
delay to each of the 735 write pins of the twelve macros (213 data bits in
three rows, seven address bits and an enable per macro), about 20 buffers
a pin, besides the other failing endpoints, and 16,474 buffers were not
enough.

A short run of the flow up to clock tree synthesis on ``olt_loop_engine``
(``make -f $(FLOW_HOME)/Makefile ... OLT_UNIT=olt_loop_engine cts``, with
the macro pins launched on the falling edge as a trial) showed the tree
itself. Clock tree synthesis found two nets: ``clk_i`` with 31 sinks (the
30 macro clock pins and, by count, the clock gate), built with a path depth of 2 to 3 buffers and 247 um of
average sink wire, and ``clk_i_regs`` for the flops, with a depth of 5 to
6 and 33 delay buffers inserted to balance the two. ``clk_i_regs`` took
7,299 of the 8,398 flops, and the others, among them every flop behind the
pipeline clock gate, were in neither net. ``cts_repair.tcl`` then measured
8,429 sinks between 177.20 and 2,032.56 ps at BC (mean 912.69 ps). With
the macro pins this early against the launching flops, the falling-edge
launch left 1,341 setup violations, the worst -810.8 ps at a configuration
macro, and the trial was withdrawn. That run was stopped in its repair, so
it gives no hold figure.

The hold shortfall is therefore one of skew and not of the macro's arcs.
In that run the macro pins sat on a short tree of their own, the ports were
timed from a single latency, and the gated flops were not balanced, so a
pin could be early or late against its launch by most of a period.

Clock tree of the loop engine
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

On the present RTL and flow the flops behind the pipeline clock gate are
built and balanced. Clock tree synthesis of ``olt_loop_engine`` finds three
nets: ``clk_i`` for the 30 macro clock pins and the clock pin of the gate,
``clk_i_regs`` for the 6,730 free flops, and ``pipe_clk`` behind the gate
for the 1,099 gated flops. Because the macros get a tree of their own, the
flow then balances the latency of the three trees with delay buffers, and
the gated flops end inside the range of the free flops at BC and within
7 ps of it at WC. The run above (8,398 flops, on earlier RTL), in which
the gated flops were in no net, did not recur. The
``ICGx1_ASAP7_75t_R`` cell already carries the Liberty clock-gating
attributes (``clock_gating_integrated_cell``, ``clock_gate_clock_pin``),
so ``olt_clk_gate`` is unchanged. Note that ``-no_insertion_delay``, which
puts the macros into the flop tree, also turns that balancing off and left
the gated flops 140 ps late at BC, and that ``-balance_levels`` is
obsolete in the installed OpenROAD.

The macro pins were the outliers. The flow grouped up to four macro clock
pins of 25 fF each under one leaf buffer, in clusters up to 67 um across.
Every pin of the ASAP7 macros is on their left edge, which faces the halo
of the column before, so no buffer can sit next to a clock pin. The latest
pin (``u_cfg``, row 0, column 2) was reached 124 ps after its leaf buffer,
at a slew of 295 ps (BC). ``CTS_ARGS`` of ``olt_loop_engine`` now gives
every macro a leaf of its own (``-macro_clustering_size 2
-macro_clustering_max_diameter 30``, two pins because a register file has
its read and write clock at one point). A size of 1 crashes the installed
clock tree synthesis.

You measure the tree after the flow's clock tree step with::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/pnr/config.mk \
     WORK_HOME=$PWD/build/flow NUM_CORES=2 OLT_UNIT=olt_loop_engine cts
   make pnr_tree PNR_UNITS=olt_loop_engine PNR_OUT=build/flow

``pnr_tree`` runs ``syn/pnr/tree_report.tcl`` on ``4_1_cts.odb`` with
placement parasitics. It reads the clock arrival at every register and
macro clock pin that has a hold check, as the repair and the sign-off do,
sorts the pins into free flops, gated flops (behind an ``ICG`` cell),
macro pins and the clock gate itself, and reports their minimum, mean and
maximum at both corners. With ``clk_io`` at the mean of that corner it
then reports the worst hold slack over the data, address and enable pins
of the macros. The rows below come from that command before the change
(``PNR_OUT=build/flow_before``) and after it, on one placement. Both runs
include the repair of ``cts_repair.tcl``, and 7,860 of the 7,865 clock
pins have a hold check.

.. list-table:: Insertion delay of ``olt_loop_engine`` after clock tree synthesis, min / mean / max in ps
   :header-rows: 1
   :widths: 28 36 36

   * - Sinks
     - Before
     - After
   * - Free flops (6,730), WC
     - 446.93 / 471.59 / 519.55
     - 447.53 / 472.19 / 520.16
   * - Gated flops (1,099), WC
     - 469.60 / 493.43 / 521.61
     - 474.94 / 498.76 / 526.95
   * - Macro pins (30), WC
     - 422.40 / 526.08 / 637.34
     - 355.43 / 484.73 / 581.27
   * - Free flops, BC
     - 290.06 / 312.41 / 359.20
     - 290.40 / 312.75 / 359.55
   * - Gated flops, BC
     - 308.06 / 330.10 / 357.05
     - 311.56 / 333.60 / 360.55
   * - Macro pins, BC
     - 292.25 / 369.69 / 466.30
     - 267.24 / 338.60 / 406.35
   * - Clock pin of the gate, WC and BC
     - 249.86 and 185.61
     - 253.61 and 188.55
   * - Spread over flops and macro pins, WC and BC
     - 214.94 and 176.24
     - 225.84 and 139.11
   * - Hold buffers of the repair (endpoints failing before it)
     - 7,431 (5,585)
     - 6,860 (5,404)
   * - Worst hold slack at the macro pins after the repair, WC and BC
     - +95.58 and +2.77, none violating
     - +97.23 and +10.17, none violating

The latest macro pin now arrives 56 ps (WC) and 60 ps (BC) earlier, and
every macro pin lies within 54 ps (WC) and 46 ps (BC) of the latest flop,
against 116 ps and 107 ps before. The change also made some macro pins
early. At WC the first macro pin arrives 92 ps before the first flop, so
the spread over flops and macros grew by 11 ps there. An early capture at
a macro costs setup and not hold, and the repair after clock tree
synthesis found no setup violation. The clock pin of the gate is early by
design, because its subtree follows it.

Other settings were tried with a scratch script that runs the flow's
``clock_tree_synthesis`` call on the same ``3_place.odb`` and measures like
``pnr_tree`` without the repair. The script is not part of the repository.

.. list-table:: Trials on one placement, macro pins min / mean / max in ps
   :header-rows: 1
   :widths: 40 30 30

   * - ``clock_tree_synthesis`` options beyond the flow's
     - BC
     - WC
   * - None (flow default)
     - 292.25 / 369.69 / 466.30
     - 422.40 / 526.08 / 637.34
   * - ``-no_insertion_delay -balance_levels`` (gated flops 415.63 /
       437.69 / 464.60 at BC)
     - 366.65 / 447.09 / 496.40
     - 484.68 / 569.95 / 619.12
   * - ``-macro_clustering_size 1``
     - Crash
     - Crash
   * - ``-macro_clustering_size 2 -macro_clustering_max_diameter 15``
       (free flops 21 ps later)
     - 250.66 / 340.24 / 404.42
     - 339.42 / 498.25 / 587.51
   * - ``-macro_clustering_size 2 -macro_clustering_max_diameter 30``
       (chosen)
     - 267.24 / 338.60 / 406.35
     - 355.43 / 484.73 / 581.27
   * - ``-macro_clustering_size 2 -macro_clustering_max_diameter 60``
     - 256.39 / 337.16 / 468.58
     - 346.04 / 485.26 / 655.48
   * - As chosen, with ``-distance_between_buffers 20``
     - 266.83 / 355.30 / 422.89
     - 369.14 / 509.92 / 612.85

A floorplan with the macros mirrored, so that their pins face a 5 um
channel between the columns, was also laid out to clock tree synthesis
with the chosen options. It brought the macro pins to 222.18 / 321.75 /
362.04 ps at BC, but that placement left free flops up to 474.08 ps at BC
(654.34 ps at WC) and needed 7,238 hold buffers, so it was not kept.

Attempts with the repair against the unit's own tree
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A later round ran ``olt_dfe``, ``olt_dma``, ``olt_codemem``, ``olt_loop``,
``olt_acq`` (``Cells = 64``) and ``olt_ctx`` (``Lanes = 1``) side by side,
from the RTL before two later changes: the filter clock of each notch
section in ``olt_dfe`` and the ``Channels`` parameter of ``olt_dma``, which
leaves its logic at full size as it was. Each ran with ``make pnr PNR_UNITS=<unit> PNR_OUT=build/pnr``
(one thread for the first three at the start, two for the others), in one
memory group of 17 GB on a machine shared with simulations and synthesis.
The repair after clock tree synthesis and the scripted macro placement
described above were added during that round.

``olt_dma`` passed sign-off in its second attempt of the round. The first,
with the flow's own repair after clock tree synthesis against the default
entry (BC 150 ps), stopped there when the hold repair reached the resizer's
buffer limit (3,804 hold buffers, worst hold -226 ps), because its tree is
much deeper than that entry. The second ran the repair of
``syn/pnr/cts_repair.tcl``, which set ``clk_io`` to the new BC tree of
268.03 ps (70.10 to 290.71 ps over 2,763 sinks) and added 4,873 hold
buffers. Its measured trees are now the ``olt_dma`` entry of the table.

.. list-table:: ``olt_dma``, second attempt of the round
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Instances (timing-repair buffers), macros
     - 23,883 (6,900), one ``fakeram7_256x256``
   * - Core area and utilization
     - 12,398 um\ :sup:`2`, 45 %
   * - Router DRC violations
     - 0 (after five iterations)
   * - Signal nets routed, unrouted
     - 24,009, 0
   * - Insertion delay, WC (2,763 sinks)
     - 409.80 ps (70.03 to 502.90)
   * - Insertion delay, BC
     - 219.39 ps (42.77 to 271.02)
   * - Setup, worst slack, WC and BC
     - +214.48 ps and +855.22 ps
   * - Hold, worst slack, WC and BC
     - +66.08 ps and +11.25 ps
   * - Violating endpoints
     - 0
   * - Run time from placement and peak memory
     - 2 h 5 min, 8.1 GB in the detailed route
   * - Sign-off
     - Pass

The spread of the tree (70 to 503 ps at WC) comes from the register block,
which sits on the free clock, against the engines behind their clock gate.
Clock tree synthesis builds the two subtrees apart and balances them only
partly, so hold between them is repaired with buffers.

``olt_dfe`` passed sign-off in its first attempt, which still had the
flow's own repair after clock tree synthesis against the default entry
(BC 150 ps), because its tree of about 105 ps at BC is close to it. It has
27,171 instances (846 timing-repair buffers, 152 and 2 hold buffers) on
7,771 um\ :sup:`2` at 42 %, no DRC violation at the end of the route, and
25,974 signal nets routed with none unrouted. Its insertion delay was
178.11 ps (166.51 to 186.84) at WC and 105.21 ps (97.92 to 111.07) at BC
over 2,105 sinks. The worst setup slack was +456.25 ps at WC and
+937.65 ps at BC, the worst hold slack +62.59 ps and +17.29 ps, with no
violating endpoint. The run took 2 h 59 min on one thread with a peak of
7.5 GB in the detailed route. The present ``olt_dfe``, with the filter
clock gates of its notch sections, has not been laid out.

The other units of the round did not finish:

* ``olt_codemem`` (second attempt, ``CORE_UTILIZATION`` 30 %) reached
  detailed routing after 23 minutes. Its first iteration stood at 301
  violations at 80 % after 70 minutes (the first attempt ended that
  iteration with 919), when the memory group's limit stopped it at
  7.75 GB.
* ``olt_loop`` (second attempt, whole) was placed with 82,462 instances and
  18 macros and stopped by the same limit in its detailed placement, so its
  hold at the configuration macros after clock tree synthesis was not seen
  again.
* ``olt_acq`` at ``Cells = 64`` (second attempt) was stopped in global
  placement to free memory for the smaller units.
* ``olt_ctx`` at ``Lanes = 1`` (first attempt) was globally placed with
  its 10 macros and stopped by the memory limit in the placement repair.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The whole block is simulated as gates at the reduced size of the layout
(``Lanes = 1``, ``Cells = 64``), and single units can be simulated as gates
at full size inside the RTL of the rest. Neither run is part of CI. You
start them with::

   make gates_reduced
   make gates_track_reduced
   make gates_path_reduced
   make gates
   make gates GATES_UNITS="olt_regs olt_time" GATES_OUT=build/gates_small

``make gates_reduced`` is ``make gates`` with ``GATES_UNITS=olt_top
GATES_PARAMS="Lanes=1 Cells=64" GATES_OUT=build/gates_top GATES_FLAT=1``
and the Verilator and C++ options of ``GATES_REDUCED_VOPT`` and
``GATES_REDUCED_COPT``. ``make gates_track_reduced`` runs only its netlist
and ``top_track`` steps, and ``make gates_path_reduced`` runs the netlist
step and ``top_gate_path`` (``make gates_path``) in its place. With ``olt_top`` in ``GATES_UNITS``
(it must then be alone), ``make gates_netlists`` synthesizes the whole
``olt_top`` with the top-level parameters of ``GATES_PARAMS`` into one
netlist, which keeps the unit boundaries of ``make synth``. Every unit and
the top-level glue are then gates, and nothing of the RTL is left in either
run but the packages that the testbench imports.

Any other unit in ``GATES_UNITS`` is synthesized alone at its full size with
``syn/synth.ys.tcl``, exactly as ``make synth SYN_TOP=<unit>`` does but
without the static timing, into ``$(GATES_NETS)/<unit>/<unit>.v`` (by
default ``GATES_NETS`` is ``GATES_OUT``, which is ``$(BUILD)/gates``). A
netlist that is already there is reused. The default list holds
``olt_regs``, ``olt_time``, ``olt_dfe``, ``olt_codemem``, ``olt_dma`` and
``olt_loop``, and ``olt_ctx`` and ``olt_acq`` stay RTL in that run. Both
``olt_dfe`` instances use the one netlist.

The combinational cells are simulated with the PDK's own Verilog models,
read from ``$(FLOW_HOME)/platforms/asap7/verilog/stdcell`` at run time. The
build drops their user-defined primitives and time scales, which no
combinational cell uses. The sequential cells, the clock gates and the
``fakeram7`` and ``fakeregfile`` macros have models of their own in
``dv/gates``, because the PDK's sequential models are built from primitives
that Verilator does not take and on delayed signals that only an SDF
annotation drives, and because the PDK's macro models OR the written word into
the old one. The macro models read before write, drive an unknown word in a
cycle without a read, and lose every word on an unknown enable or address.
A flop with an unknown reset or set goes unknown.

Verilator does not finish a build of the whole reduced netlist as cell
instances in hours, inlined or not. With ``GATES_FLAT=1``,
``dv/gates/olt_gates_flat.tcl`` has Yosys write the netlist of ``olt_top``
again before Verilator reads it. Each output of a combinational cell
becomes one lookup table of at most six inputs, which ABC derives from the
PDK's model of that cell alone, so the cells and their connections stay as
synthesized. ``dv/gates/olt_gates_tables.tcl`` first proves with Yosys that
every table equals the gates of its model, and the build stops if one does
not. The tables are put in place of the cell instances, and the
flops become the flops of ``dv/gates/olt_gates_flops.v``, which are
two-state like Verilator and take reset ahead of set as the Icarus models
do. The clock gates, the scan flops, the latches and the macros stay
instances of their models in ``dv/gates``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Run
   * - ``make gates_reset``
     - Icarus, from an unknown state. ``tb_gates_reset`` holds ``rst_ni``
       low for 16 cycles with the clock running and releases it, then checks
       in each of the next 400 cycles that ``pready_o``, ``pslverr_o``,
       ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o``,
       ``m_axi_arvalid_o``, ``m_axi_rready_o``, ``irq_o`` and ``pps_o`` are 0
       or 1. It reads one register in the middle of the window. Nothing is
       given an initial value, so every flop and RAM word starts unknown.
   * - ``make gates_track``
     - The Verilator harness of ``make test`` with the netlists in place of
       the RTL, running ``top_track`` with seed 3 (``GATES_SEED``). The
       harness is built with the parameters of ``GATES_PARAMS``, so that the
       model expects the channel count of the netlist. The checks are those
       of the RTL run: every dump and measurement record bit-exact against
       the model, the dump-to-update latency and the measured code phase.
       A run longer than ``GATES_TRACK_LIMIT`` seconds (10,800) is stopped
       and fails.
   * - ``make gates_path``
     - The same harness running ``top_gate_path`` with ``GATES_SEED``, the
       path of ``top_track`` in about 21,000 cycles
       (``doc/verification.rst``, Gate-level test), with the same time limit.

The harness reads the merge probe ``u_dut.u_ctx.u_shared.merge_probe``
through the hierarchy, and the model places each loop update at the merge
that the probe reports. The gate flow therefore synthesizes with
``OLT_KEEP_PROBES`` defined, which puts a keep attribute on that net in
``olt_ctx_shared``, so its 72 bits survive as single-bit nets of the
``olt_ctx_shared`` netlist.
``dv/gates/gates_filelist.py`` finds them and writes
``olt_gates_probe.svh``, which ``tb_top`` includes when ``OLT_GATES_TOP`` is
defined, and it stops with an error when a bit is missing. Note that the
netlists of the gate-level runs hold the probe register of the merge
monitor (72 flops), which the netlists of ``make synth`` and of the layout
leave out because nothing reads it there.

With single units, Icarus cannot read the SystemVerilog of the RTL units, so
``dv/gates/olt_gates_rtl.tcl`` reads the whole design with Yosys as the
simulators see it (without the ASAP7 macros and cells), runs ``proc``, points
the replaced units at their netlists and writes the rest as plain Verilog
(``olt_top_rtl.v``). The RTL units in that Icarus run are therefore this
word-level form of ``olt_ctx``, ``olt_acq`` and the top-level glue, with
their flops and arrays starting unknown as well. For Verilator,
``dv/gates/gates_filelist.py`` writes ``rtl/olt.f`` without the files of the
replaced units and adds the netlists and models. With the whole
``olt_top``, both simulators read only the netlist, the cell and macro
models, and (Verilator) the packages of the testbench.

Reduced ``olt_top``
^^^^^^^^^^^^^^^^^^^

The netlist of the present RTL has 303,355 cells. It passes both harness
runs and the reset check. Every dump and measurement record matches the
model bit for bit. The times are elapsed times of ``make gates_reduced``
and then ``make gates_path_reduced`` on six cores beside one layout.

.. list-table:: Whole reduced netlist of the present RTL
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Result
   * - Netlist (netlist step)
     - 303,355 cells, 252 s, 1.1 GB
   * - Icarus from X (reset step)
     - Pass, 3,600 checks of 9 outputs over 400 cycles; 24 s, 1.3 GB as
       the step reports it
   * - Cells as lookup tables
     - 67 s, 2.7 GB
   * - Verilator harness
     - Built in 591 s, 2.6 GB
   * - ``top_track`` seed 3
     - Pass, 1,456,354 cycles in 297 s
   * - ``top_gate_path`` seed 3
     - Pass, 21,086 cycles in 4.8 s

The cells of the present netlist have not been counted by unit. The
figures below come from earlier netlists of older RTL, made by the steps
of ``make gates_reduced``, run one at a time as ``make gates_netlists``,
``make gates_reset`` and ``make gates_track`` with ``GATES_UNITS=olt_top
GATES_PARAMS="Lanes=1 Cells=64"``, on a shared machine with a load average
near 18. Cells count the macros, one cell each.

.. list-table:: Earlier netlist of ``olt_top`` at ``Lanes = 1``, ``Cells = 64``
   :header-rows: 1
   :widths: 34 14 12 40

   * - Unit
     - Cells
     - Flops
     - Macros
   * - ``olt_loop``
     - 69,723
     - 27,071
     - 6 ``fakeram7_128x64``, 12 ``fakeregfile_128x64``
   * - ``olt_acq`` with ``olt_acqbuf`` and ``olt_peak``
     - 84,868
     - 16,560
     - 20 ``fakeram7_256x32``
   * - ``olt_ctx`` with its lane
     - 81,144
     - 21,246
     - 6 ``fakeram7_64x256``, 4 ``fakeregfile_32x46``
   * - ``olt_dfe``, two instances
     - 37,456
     - 4,210
     - none
   * - ``olt_dma``
     - 12,629
     - 2,761
     - 1 ``fakeram7_256x256``
   * - ``olt_time``
     - 8,125
     - 1,386
     - none
   * - ``olt_codemem``
     - 2,062
     - 352
     - 8 ``fakeram7_2048x39``
   * - ``olt_regs``
     - 968
     - 69
     - none
   * - Top-level glue
     - 77
     - 2
     - none
   * - Total
     - 297,052
     - 73,657
     - 57

.. list-table:: Runs on the earlier reduced netlists
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Time
     - Peak memory
   * - Yosys, ``make gates_netlists``
     - 816 s
     - 1.1 GB
   * - Icarus compile, ``make gates_reset``
     - 394 s
     - 3.0 GB
   * - Icarus run, ``make gates_reset``
     - 47.3 s
     - 1.3 GB
   * - Yosys tables, ``make gates_track_reduced``
     - 308 s
     - 2.6 GB
   * - Verilator front end, ``make gates_track_reduced``
     - 10 min 21 s
     - 2.7 GB
   * - C++ compile, ``make gates_track_reduced``
     - Not finished, see below
     - Not measured
   * - ``top_track`` seed 3, ``make gates_track_reduced``
     - Not run
     - None

``make gates_reset`` passed on the whole earlier netlist. Every one of the
nine control outputs was 0 or 1 in each of the 400 cycles after reset (3,600
checks), and the register read in the middle of the window returned the
block's identifier (0x4F4C5401).

The last four rows come from a later synthesis of the same size, 296,679
cells in 968 s at 1.1 GB, because the RTL had changed in between. That
netlist was made from the RTL before the layout partitions and before the
present first-dump rule of the loop engine.

On that earlier netlist Verilator did not finish a harness with the cells
as instances. With its default options it was stopped after 44 minutes in
its front end at 3.0 GB (on the ``olt_loop`` part alone, 339 of its 420 s
went to module inlining). With ``-fno-inline -fno-dfg`` the front end took
38 minutes at 5.1 GB and wrote 652 C++ files (426 MB) whose two
precompiled headers did not compile in 23 minutes. With the cells written
out as gates, one statement per gate of the PDK's models, the front end was
killed at 3.6 GB by the 7 GB memory limit that it shared with other builds.
With one lookup table per cell output (220,785 tables, 73,701 flops, 17,369
inverters after the flops, 10 clock gates and 57 macros), the front end
finished in 10 min 21 s at 2.7 GB and wrote 172 C++ files (250 MB), and the
precompiled headers took 4 min 39 s. That compile ran with
``GATES_REDUCED_COPT`` (``-O1`` for the per-cycle code, ``-O0`` for the
rest) and two jobs at about a quarter of a core each, and it was stopped after 62 minutes with 164 of
the 172 files compiled. The lookup tables of ``GATES_FLAT`` are the form
that the harness of the present netlist is built from.

The RTL harness at the same size passes the same test (``make
top_track_reduced SEED=3``): 1,456,354 cycles, 3 dump records and 1
measurement record bit-exact against the model, a worst dump-to-update
latency of 7 frames (84 cycles), the record in memory 906 cycles after the
epoch and a code error of -0.0000 chips, in 11.3 s. Its output is
identical, line for line, to that of the full-size RTL harness apart from
the speed line. A build whose model expects the full-size entries fails
the same run on the entries of channels 12 to 95, so the zero entries are
compared.

No timing was simulated (no SDF), so the runs check the function of the
mapped logic, the flop mapping and the reset, and not their delays. The
full-size ``olt_top`` netlist of ``make synth`` was not simulated.

Single units at full size
^^^^^^^^^^^^^^^^^^^^^^^^^

The figures below come from ``make gates_netlists``, ``make gates_track``
and ``make gates_reset`` on the default list, on a shared machine with a load
average near 19. They are from the RTL before the idle clock gates, the
first-dump rule and the notch change, and were not repeated. Cells count the
macros, one cell each.

.. list-table:: Netlists, ``make gates_netlists``
   :header-rows: 1
   :widths: 22 14 12 28 12 12

   * - Unit
     - Cells
     - Flops
     - Macros
     - Yosys (s)
     - Peak (MB)
   * - ``olt_regs``
     - 968
     - 69
     - none
     - 2.8
     - 97
   * - ``olt_time``
     - 8,030
     - 1,386
     - none
     - 11.0
     - 114
   * - ``olt_dfe``
     - 18,702
     - 2,093
     - none
     - 23.4
     - 169
   * - ``olt_codemem``
     - 2,080
     - 352
     - 8 ``fakeram7_2048x39``
     - 3.7
     - 101
   * - ``olt_dma``
     - 13,097
     - 2,760
     - 1 ``fakeram7_256x256``
     - 11.3
     - 127
   * - ``olt_loop``
     - 69,417
     - 26,890
     - 6 ``fakeram7_128x64``, 12 ``fakeregfile_128x64``
     - 108.6
     - 535
   * - ``olt_ctx``, with ``GATES_UNITS=olt_ctx`` and not simulated
     - 541,244
     - 139,887
     - 30 ``fakeram7_64x256``, 32 ``fakeregfile_32x46``
     - 594.2
     - 1,220

``make gates_track`` passed. ``top_track`` with seed 3 ran 1,456,354 cycles,
matched 3 dump records and 1 measurement record against the model, saw a
worst dump-to-update latency of 7 frames and a code error of -0.0001 chips
at the epoch. Its output is identical, line for line, to that of the RTL
harness (``make sim``, then ``build/olt_sim --test top_track --seed 3``)
on the same sources, apart from the speed line. The harness took 1,506 s to
build with a peak of 2.4 GB and the run took 479.5 s (3,037 cycles per
second). The RTL harness ran the same test in 71.1 s on the same machine.

``make gates_reset`` passed. Every one of the nine control outputs was 0 or
1 in each of the 400 cycles after reset (3,600 checks), and the register read
in the middle of the window returned the block's identifier (0x4F4C5401).
Yosys wrote ``olt_top_rtl.v`` in 120 s with a peak of 1.1 GB. Icarus took
1,984 s and 3.4 GB to compile the bench, most of it in its net connection
and signal lookup, which grow with the size of a net and of a scope
(``olt_loop`` alone takes about 4 minutes). The run itself took 30.7 s and
1.0 GB. The check was also run once against a stand-in ``olt_top`` that left
``irq_o`` unknown, which is not kept in the repository, and it failed on
all 400 cycles.

``olt_acq`` was not synthesized at full size for this run, because it takes
about an hour and 6.6 GB alone. ``olt_ctx`` was synthesized at full size but
not simulated. The Icarus compile time grows with the size of a net and of
a scope, and no compile with its 541,244 cells was run to its end.

Mutation testing
~~~~~~~~~~~~~~~~

``dv/mutants/table.csv`` lists deliberate test bugs: one-line faults in the
RTL that a test must catch. ``dv/mutants/README.rst`` describes how they are
drawn and run. You run them with::

   make mutants

The table holds 30 rows, 15 on control lines. Rows 16, 17, 19, 26, 27, 31,
35 and one earlier draw of row 32 left it, for the reasons listed in
``dv/mutants/README.rst``: the lines of rows 16, 17 and 19 are gone after
the acquisition changes, and the others did not build. Later draws added
rows 32 to 34, 36 and 37. Rows whose text moved to another line were
renumbered to that line.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Test
     - Killed
     - Proved equivalent
     - Waived
     - Listed as known issues
   * - ``dma``
     - 1 to 3
     - ``test-dma``
     - 3
     - 0
     - 0
     - 0
   * - ``dfe``
     - 4 to 7
     - ``dfe_test``
     - 3
     - 1 (row 5)
     - 0
     - 0
   * - ``platform``
     - 8 to 10
     - ``platform_test``
     - 3
     - 0
     - 0
     - 0
   * - ``loop``
     - 11 to 15
     - ``loop_test``
     - 3
     - 2 (rows 11 and 13)
     - 0
     - 0
   * - ``acq``
     - 18, 20 to 22, 33, 34
     - ``acq_test``
     - 6
     - 0
     - 0
     - 0
   * - ``track``
     - 23 to 25, 28 to 30, 32, 36, 37
     - ``track_test``
     - 7
     - 1 (row 32)
     - 1 (row 37)
     - 0

``track_test`` runs eight short top-level tests of the tracking engine
against the model (``TRACK_CASES`` in ``dv/dv.mk``), so each tracking mutant
rebuilds the whole harness. Row 23 survived its first run and is killed since
``corner_arm_boundary`` joined the list. Row 30 is killed since
``top_memcode_rewind`` joined it: the fault changes the very late tap of a
memory-code start whose first rewound chip is the last chip of a code word.
Every mutated copy is elaborated with slang, as ``make lint`` reads it,
before it is built, so rows 26, 31 and 35, which Verilator built but slang
rejects, left the table. Row 37 starts a priority loop two passes past the
four lanes of a shadow bank. Those passes read past the vector, which is
zero in simulation and undefined after synthesis, where eqy finds a
counterexample, so no test can catch the row. It is waived in
``dv/mutants/waivers.csv`` with that reason.

Rows 5, 11, 13 and 32 survive their tests because the fault cannot change
an output. Rows 5 and 13 add a loop pass whose only write falls outside its
array, row 32 adds a pass that reads only past its arrays and elaborates to
nothing, and row 11 moves the lower clamp onto the value that truncation
already gives. Each is proved equivalent to the original module by eqy, which
you run with::

   python3 dv/mutants/eqy/run_eqy.py --build build --id 5 --id 11 --id 13
   python3 dv/mutants/eqy/run_eqy.py --build build --id 32 --depth 1 --sat-timeout 120

The second command sends the partitions that sat leaves undecided after
120 seconds to abc pdr without x propagation. Keep that limit. abc pdr
takes an undefined bit as a free value on each side, so on
``stopping_next``, whose out-of-range slot reads are undefined, it finds a
difference that the fault does not cause. With a limit of 20 seconds on a
loaded machine, sat gave up on that partition and the proof failed.

It prints PASS for a row only when eqy exits cleanly and reports the designs
equivalent. All four were proved again on the present table, rows 11 and 13
with their lines in the clocked blocks of the loop engine's gated pipeline.
The proofs of rows 5, 11 and 13 took 44 s, 2 min 8 s and 41 s, and that of
row 32 took 23 min 26 s, on a machine shared with other jobs. eqy is not
part of CI because of the time of row 32.
