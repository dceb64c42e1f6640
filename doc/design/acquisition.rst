Acquisition engine
------------------

The acquisition engine (``olt_acq``) holds the capture buffer
(``olt_acqbuf``), the sequencer and replay path (``olt_acq_ctrl``), the
replica generator (``olt_acq_replica``), the 1,024-cell array
(``olt_acq_array``), the peak logic (``olt_peak``) with its hand-off unit
(``olt_peak_handoff``) and the register file (``olt_acq_csr``). Its types and
constants are in ``rtl/acq/olt_acq_pkg.sv`` and its file list is
``rtl/olt_acq.f``.

Capture buffer
~~~~~~~~~~~~~~

The buffer takes the frame in the cycle where ``slot`` is 0, so it works
on one sample per frame. A first stage wipes off the search centre with the
pre-wipe NCO and the 3-bit table. A second stage adds the mixer output into
the open output sample and advances the resampler fraction with one 34-bit
add, whose carries (0 to 2) close the output sample and advance the
half-chip index. A third stage requantizes to 4 bits and packs four samples
into a word. The snapshot is 20 one-port banks of 256 x 32 words
(``olt_ram_1p``), which map to the ASAP7 ``fakeram7_256x32`` macro. The
capture and the replay never use the banks in the same cycle, because the
sequencer only replays between captures.

Sequencer and replay
~~~~~~~~~~~~~~~~~~~~

At a start the sequencer checks the configuration, forms the coherent
length ``T`` by repeated addition, and counts how many periods fit a
capture by repeated subtraction, so no divider is needed. It then runs the
grid with the pass loop outside the bin loop and, in a multi-capture dwell,
the capture loop inside the bin loop. The refinement reuses the same loops
with a list of two (or five) frequency indices and one pass.

The replay issues one snapshot sample per cycle. It reads a word every
fourth sample and relies on the RAM wrapper holding its read data between
reads. The bin NCO restarts at phase 0 at the first sample of every capture
replay. Its rate is formed in two cycles at each dwell start (one 10 x 32
multiply, then one add), which costs three idle cycles per bin.

Replica generator
~~~~~~~~~~~~~~~~~

For an LFSR code the generator steps from chip 0 to the pass's first chip
(``(-1023 - 1024 q) mod 2L`` half-chips) at one chip per cycle, then gives
one half-chip per cycle. For a memory code it starts at the right word and
keeps a four-word FIFO filled over the code SRAM port. A request stays on
the port until it is taken, even across a restart, and a response from an
older start is dropped by its generation in the tag.

Cell array
~~~~~~~~~~

The replayed item (sample, replica bit and flags) passes a registered
fan-out of one root, eight branches and 64 leaves, and each leaf drives 16
cells. The 1,024-stage replica register shifts once per item. The preload
shifts 1,024 replica bits before the first sample of a pass, and after that
the bit shifted in with sample ``t`` is the replica of sample ``t + 1``.
Because a replay is a whole number of code periods, the register is back
at the pass's start alignment after every bin, so the bins of one pass
replay back to back.

Each cell holds a 20-bit I and Q coherent sum, a 20-bit holding register
pair and a 25-bit non-coherent sum. The last sample of a coherent period
moves the sum into the holding register and restarts it, so no sample is
lost. The cells are written as arrays with one loop per step, which keeps
the Verilator model fast.

Drain schedule
~~~~~~~~~~~~~~

The holding registers form four chains of 256 cells (chain ``s`` is cells
``256 s`` to ``256 s + 255``, head first). A drain starts when the last
sample of a period reaches the leaves and shifts the chains for 256 cycles.
Each chain head feeds a three-stage magnitude pipeline (absolute values,
order, add half the smaller). Three cycles after each hold shift the
non-coherent ring of the chain rotates once, and the value that enters the
ring tail is the ring head plus the magnitude, or the magnitude alone in
the first period of a dwell. After 256 rotations every cell is back in
place. The drain and the ring control pass their own two-level register
fan-out, matched by local delays at the chain heads. A drain takes about
265 cycles, which is shorter than the shortest coherent period (512
samples for a 256-chip code), and an assertion checks that a drain never
overlaps the next.

During the last drain of a dwell the ring inputs also go to ``olt_peak``,
four per cycle, with the pass, bin and frequency of the dwell.

Peak logic
~~~~~~~~~~

Each of the four streams updates its own four-entry list in one cycle per
candidate: it finds the near entries, drops the candidate when a near entry
is at least as strong, and otherwise removes the near entries and inserts
the candidate in order. At the grid's end a fifth list merges the sixteen
entries in 16 cycles. The grid sum is kept as a 32-bit low half with its
carry added to the 16-bit high half a cycle later. The reciprocal
``floor(2^40 / (2L x NUM_BINS))`` comes from a 41-cycle restoring divider
and the floor from a 48-cycle shift-add multiplier, both sequential, so no
divide operator is used. Detection reuses the multiplier for
``THRESH x FLOOR``. During a refinement replay a three-stage pipeline keeps
the strongest cell of the pass, and at the end of each refinement frequency
it replaces peak 0 when it is stronger.

For a BOC search the peak logic saves the first run's result and, after
the second run, keeps the stronger one.

Hand-off
~~~~~~~~

The hand-off unit forms the start sample, the two rates (one 10 x 32
multiply each), ``(S - C0) x R`` with a 32-cycle shift-add multiplier, adds
the capture phase in two 32-bit halves, reduces the chip modulo ``L`` with
a 32-cycle restoring divider and steps an LFSR copy from chip 0 to
``(START_CHIP - 21) mod L``. The longest step is 16,382 cycles, well
inside the 4,096-frame lead (49,152 cycles). It then holds
``olt_handoff_req_t`` until ``olt_ctx`` answers.

Cycle budget
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Step of a full GPS C/A search
     - Cycles
     - Note
   * - Replay, 2 passes x 41 bins x 20,460 samples
     - 1,677,720
     - One sample per cycle, bins back to back
   * - Rate set-up, 3 cycles per bin and refinement frequency
     - 129
     -
   * - Pass set-up, replica stepping and preload
     - about 5,200
     - Three passes (two grid, one refinement), 1,024 preload cycles each
       and 511 to 1,022 LFSR steps
   * - Refinement, 2 x 20,460 samples
     - 40,920
     -
   * - Last drains, merge, reciprocal, floor, detection
     - about 800
     - At the end of the grid and of the refinement
   * - Total
     - about 1,724,700
     - Target 1,920,000

The measured figures (``make acq_speed``, one 41-bin 1 ms x 10 C/A search
at 40 dB-Hz) are 1,724,746 cycles from the end of the capture to done and
1,723,201 in ``SEARCH_CYCLES``, which starts at the first replayed sample.
The capture of 10 ms of signal comes before these cycles and is not part of
the figure.

Unit testbench
~~~~~~~~~~~~~~

The unit testbench in ``dv/unit/acq`` drives ``olt_acq`` through a small
SystemVerilog wrapper (``tb_acq.sv``) and a C++ harness (``tb_acq.cpp``)
that models the frame source, the code SRAM port (one cycle in four,
in-order answers) and the channel pool. ``acq_model.py`` generates the
signals (C/A Gold codes, a 511-chip m-sequence, carrier and code Doppler,
noise at a set C/N0, 3-bit quantization at 40 Msps) and computes the
expected results from the specification: the capture from the reported
capture count and fraction, the grid by NumPy FFT circular correlation,
the peak lists, floor, refinement and hand-off. ``acq_run.py`` runs the
cases and compares. The harness prints each capture's count and fraction so
that the model can rebuild multi-capture dwells.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Case
     - Checks
     - Target
   * - ``refused``
     - 2 ms coherent length on a 10,230-chip code: ``REFUSED``, no capture
     - ``make acq_test``
   * - ``code_511``
     - 511-chip memory code, 5 bins, 1 ms x 2: peaks, floor, capture,
       detection and hand-off fields against the model; a start while busy
       sets ``ERROR``; a write while busy is refused; no free channel gives
       ``HO_OK`` 0 and the failure event
     - ``make acq_test``
   * - ``soft_reset``
     - Soft reset in mid-search clears ``BUSY``; the next search completes
     - ``make acq_test``
   * - ``boc``
     - BOC search: two captures a quarter chip apart, signal found
     - ``make acq_test``
   * - ``dwell_3ms_x4``
     - C/A, 3 bins, 3 ms x 4: 22 captures, grid, refinement on fresh
       captures and hand-off against the model, signal found
     - ``make acq_test``
   * - Search time
     - Full C/A search (41 bins, 1 ms x 10): cycles, grid against the model
     - ``make acq_speed``
   * - Trials
     - 20 seeded C/A searches at 40 dB-Hz, phase within half a chip and
       frequency within 250 Hz in at least 19
     - ``make acq_trials``

The bench drives one frame every cycle to shorten the captures, which the
capture buffer allows because it works on any frame with ``slot`` 0.

In the last run of ``make acq_trials`` all 20 seeded searches (seeds 0 to
19, random PRN, code phase and Doppler within 10 kHz, 40 dB-Hz) found the
phase within half a chip and the frequency within 250 Hz. The largest
errors were 0.26 chip and 174 Hz.
