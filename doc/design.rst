Olot-GNSS design guide
======================

This guide describes how Olot-GNSS is built: its units, the signals between
them, the pipelines and the slot schedule, and the budgets behind the
targets. What is visible at the ports and registers is specified in
``interface.rst``; this guide explains how the RTL delivers it.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Unit
     - Count
     - Job
   * - ``olt_regs``
     - 1
     - APB4 subordinate, address decode to the units' register ports,
       interrupt status, soft resets
   * - ``olt_time``
     - 1
     - Reset synchronizer, frame lock to band 0, strobe alignment and
       slips, 64-bit sample count, measurement epoch, PPS, time mark
   * - ``olt_dfe``
     - 2
     - DC removal, AGC histogram, pulse blanker, two adaptive notches,
       requantization to 3-bit I/Q
   * - ``olt_ctx``
     - 1
     - Eight lanes of 12 slots: context store, shadow descriptors, start,
       commit and stop, update merge, dump queue, measurement latch
   * - ``olt_code``
     - 8
     - Per-lane code generator, chip history and tap selection
   * - ``olt_corr``
     - 8
     - Per-lane carrier NCO, wipe-off and five complex accumulators
   * - ``olt_codemem``
     - 1
     - Code SRAM and its arbiter for the lanes, acquisition and APB
   * - ``olt_loop``
     - 1
     - CORDIC discriminators, carrier and code loops, lock detectors, C/N0,
       dump records
   * - ``olt_dma``
     - 1
     - Dump and measurement rings over AXI4, staging RAM, interrupt
       coalescing, idle read channels
   * - ``olt_acqbuf``, ``olt_acq``, ``olt_peak``
     - 1 each
     - Snapshot capture, 1,024-cell search, peak detection and hand-off

Size parameters
~~~~~~~~~~~~~~~

Two sizes are parameters of the RTL, set on ``olt_top`` and passed down to
the unit. Their defaults are the package constants, which give the block
specified in ``interface.rst``. A smaller value builds the same RTL with
fewer lanes or cells, which the layout uses for the two units that are too
large to place and route whole.

.. list-table::
   :header-rows: 1
   :widths: 14 16 10 60

   * - Parameter
     - Units
     - Default
     - What follows from it
   * - ``Lanes``
     - ``olt_top``, ``olt_ctx``, ``olt_dma`` (as ``Channels``)
     - 8
     - Lanes, channels (12 per lane), code SRAM ports in use, shadow banks
       (one for a single lane, else two of ``Lanes / 2`` lanes), hand-off
       pool, dump queue depth, measurement latch stores, the entries that
       the DMA reads from them, channel vectors of the tracking registers
       and the end of the descriptor window
   * - ``Cells``
     - ``olt_top``, ``olt_acq``
     - 1,024
     - Code-phase cells, passes per search (``ceil(2L / Cells)``), drain
       length (``Cells / 4``), broadcast groups of 16 cells, the sums' RAM
       depth, the replica preload and the pass field of the drain tags

``Lanes`` must be a power of two of at most 8, and ``Cells`` a power of two
of at least 64, which elaboration checks. Channel and lane numbers keep the
package widths at every size, so every record and register field is laid
out as in the full block. With fewer than eight lanes the unused code SRAM
ports of ``olt_codemem`` are tied idle in ``olt_top``, and the loop engine,
DMA and register file keep their 96-channel tables, of which only the first
``12 x Lanes`` channels are used.

The measurement record keeps its layout and its 96 entries at every size,
so firmware and the ring size do not depend on the build. ``olt_top``
passes ``12 x Lanes`` to ``olt_dma`` as its ``Channels`` parameter. The DMA
reads only the entries of those channels from the measurement latch,
releases the latch after the last of them, and writes every later entry as
32 zero bytes, with its valid bit in the header clear. A record therefore
takes as many beats and bursts as in the full block. The reference model
takes the channel count from the build and expects the same zero entries.

The layout runs ``olt_ctx`` at ``Lanes = 1`` and ``olt_acq`` at
``Cells = 64`` (see the layout section of ``design/implementation.rst``).
``make lint`` checks both reduced units and a reduced ``olt_top``
(``Lanes = 1``, ``Cells = 64``), and ``make elab`` elaborates that reduced
top as well as the full one. ``make top_track_reduced`` runs ``top_track``
on the reduced ``olt_top`` (``REDUCED_PARAMS``, by default ``Lanes=1
Cells=64``), and ``SIM_PARAMS`` sets the parameters of any harness build
(``make sim SIM_PARAMS="Lanes=1 Cells=64" BUILD=build/reduced``).

Signals between units
---------------------

The types are defined in ``rtl/olt_pkg.sv`` and the wiring in
``rtl/olt_top.sv``.

Register ports
~~~~~~~~~~~~~~

``olt_regs`` forwards each APB access to the unit that owns the address as
an ``olt_csr_req_t``. The request stays valid, with the full byte address,
until the unit returns ``ready`` for one cycle together with ``rdata`` and
``err``. A unit answers within 64 cycles. The request is offered from the APB
setup cycle on. For the access to complete in the second access cycle, as
register accesses must, the unit returns ``ready`` no later than the cycle
after ``valid`` first rises; a registered ready
(``ready_q <= valid && !ready_q``) meets this. ``err`` makes the APB transfer
end with ``PSLVERR``; the unit must then have changed nothing. Each soft
reset is a one-cycle ``srst_req`` pulse; the unit raises ``srst_busy`` from
the next cycle until the reset has ended, and ``olt_regs`` stalls accesses
to the unit's range while the bit is pending or busy. Interrupt events are
one-cycle pulses into ``IRQ_STATUS``.

The request is low in the cycle after every ``ready``, because ``olt_regs``
ends the APB transfer in that cycle. The hand-off proof assumes this request
gap at the tracking engine's port, and ``request_gap_a`` checks it there in
every simulation. The tracking engine answers a ``CH_POOL`` write in its
second cycle, so the gap leaves no access starting in the two cycles after
the write's first cycle. ``pool_write_gap_a`` checks that consequence in
simulation, and the hand-off proof proves it as ``ho_pool_write_gap_a``.

Frame and slot
~~~~~~~~~~~~~~

``olt_time`` locks its slot counter to band 0 and presents each frame's raw
samples (``raw_valid``, ``raw_sample``) 12 cycles after the frame's band-0
strobe, a zero sample for a band without a strobe. Each ``olt_dfe`` returns
its 3-bit sample with ``sample_valid`` at most 10 cycles later. ``olt_time``
then presents ``frame`` (sample count, both bands' samples, epoch flag) 24
cycles after the band-0 strobe and holds it for 12 cycles, with ``slot``
counting 0 to 11 from that cycle. The lane reads the context of slot ``s``
in the cycle where ``slot`` equals ``s``.

The sample count is loaded with the ``CountStart`` parameter of ``olt_top``
while the time base is stopped, and with the next count at the end of each
frame. ``CountStart`` is 0 in a product build and serves only to place the
carry into ``COUNT_HI`` within reach of a test (see Verification
parameters in the interface specification). At 0 it leaves the ``olt_time`` netlist
unchanged: ``make synth SYN_TOP=olt_time SYN_FILELIST=rtl/olt_time.f``
writes the same netlist, byte for byte, with and without the parameter
(8,093 cells and 1,388 flops). ``make top_count_carry``
builds the harness with ``CountStart=64'hFFFF15A0`` (60,000 frames before
the carry) in ``build/carry``, and the reference model takes the value from
the build through the testbench's ``count_start_o``.

Code SRAM ports
~~~~~~~~~~~~~~~

Each lane has an ``olt_code_req_t`` port with a ready: a request is taken
in a cycle where both ``valid`` and ``ready`` are high. The response comes
back later on ``olt_code_rsp_t`` with the request's tag (the slot), in
request order for that lane. Acquisition has the same kind of port.

Dumps, updates and records
~~~~~~~~~~~~~~~~~~~~~~~~~~

``olt_ctx`` offers dumps to ``olt_loop`` as a valid and ready stream of
``olt_dump_t`` in the order the channels dumped. ``olt_loop`` accepts one at
least every 8 cycles and answers each with one ``olt_update_t`` pulse, which
``olt_ctx`` always accepts. Updates leave ``olt_loop`` at least 8 cycles
apart. Each dump names, in ``cfg_select``, the loop configuration entry that
its integration ran under, and ``commit`` marks the last dump before a
commit, which ``olt_loop`` reports on ``commit_taken`` when it accepts it.
A start or ``ARM`` fetch writes a configuration entry through
``cfg_write`` (``olt_cfg_write_t``), at most one a cycle. ``olt_loop`` offers each dump record to
``olt_dma`` for one cycle with ``rec_valid``; if ``rec_ready`` (the staging
RAM has room) is low in that cycle, the record is dropped and counted. The
staging RAM takes a record at most every 4 cycles, so a record offered within
3 cycles of the previous one sees ``rec_ready`` low.

Measurement latch
~~~~~~~~~~~~~~~~~

``olt_ctx`` raises ``meas_valid`` when the latch holds an epoch and keeps
the header on ``meas_hdr``. ``olt_dma`` reads entry ``meas_rd_idx`` with
``meas_rd_en`` and gets it on ``meas_rd_data`` in the next cycle. A one-cycle
``meas_release`` frees the latch; ``meas_valid`` falls in the next cycle.

Hand-off
~~~~~~~~

``olt_peak`` presents an ``olt_handoff_req_t`` and holds it until
``olt_ctx`` returns ``done`` for one cycle, with ``ok`` and the channel
chosen, or ``ok`` low when no pooled idle channel was free.

Test probe
~~~~~~~~~~

``olt_ctx_shared`` drives an internal signal ``merge_probe`` of type
``olt_merge_probe_t``: valid for one cycle per merged update, with the
channel and the sample count of the frame whose slot merged it. Up to eight
lanes can merge in one cycle; such merges are reported one per cycle in turn,
each with the merging frame's count, so a delayed report stays exact. The
top-level testbench reads it to build the dump-to-update latency histogram. It has no
effect on the design.

.. include:: design/storage.rst

.. include:: design/codemem.rst

.. include:: design/tracking.rst

.. include:: design/loop.rst

.. include:: design/dma.rst

.. include:: design/frontend.rst

.. include:: design/acquisition.rst

.. include:: design/formal.rst

.. include:: design/budgets.rst

.. include:: design/implementation.rst
