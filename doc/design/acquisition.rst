Acquisition engine
------------------

The acquisition engine (``olt_acq``) contains only the instances and wiring
of four units. Three of them are laid out on their own, and ``olt_acq_cells``
is itself split into a feed and four cell chains, each laid out on its own:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Contains
   * - ``olt_acq_control``
     - The register file (``olt_acq_csr``), the sequencer (``olt_acq_ctrl``),
       the replica generator (``olt_acq_replica``), the soft-reset hold, the
       peak wake and the interrupt events
   * - ``olt_acqbuf``
     - The capture buffer and its snapshot banks
   * - ``olt_acq_cells``
     - Only the instances and wiring of ``olt_acq_feed`` and four
       ``olt_acq_chain``, and the assertion that ties their drain pipelines
       together
   * - ``olt_acq_feed``
     - The replay wipe-off (``olt_acq_replay``), the root of the broadcast
       tree, the drain schedule, the addresses of the non-coherent sums, the
       drain output flags and tag, the idle flags and the clock enable of
       the array
   * - ``olt_acq_chain``
     - One chain of 256 cells with its two branch and 16 leaf registers,
       its magnitude pipeline and its bank of non-coherent sums
   * - ``olt_peak``
     - The peak logic and its hand-off unit (``olt_peak_handoff``)

The types and constants are in ``rtl/acq/olt_acq_pkg.sv``. The types whose
widths follow from the cell count (the period tag, the replay issue, the
replayed item and the drain output) are typedefs of the parameterized class
``olt_acq_types``, so every unit takes ``Cells`` as its only parameter and
elaborates as a top of its own. The file list is ``rtl/olt_acq.f``.

Register file
~~~~~~~~~~~~~

``olt_acq_csr`` registers its response in the cycle in which a request
arrives, and the start pulse, the status bits and the refusal of a write
while ``BUSY`` is set are decided in that cycle. An accepted write is held
for one cycle in a write flag with its offset and data, and the
configuration takes it from these flops in the next cycle. The decode of the
request therefore drives a few flops, not the enables of every
configuration register. This was the worst path after global routing of the
first layout of ``olt_acq`` (see the implementation notes). The write still
lands before the transfer completes, so the next transfer and every search
see the new value, and the timing at the ports is unchanged.

Capture buffer
~~~~~~~~~~~~~~

The buffer takes the frame in the cycle where ``slot`` is 0, so it works
on one sample per frame. A first stage wipes off the search centre with the
pre-wipe NCO and the 3-bit table. A second stage adds the mixer output into
the open output sample and advances the resampler fraction with one 33-bit
add, whose carries (0 to 2) close the output sample and advance the
half-chip index. A pending half-chip step is folded into the added rate a
cycle ahead, and both wrapped index steps are formed beside the add, so the
carries only select. A third stage requantizes to 4 bits, a fourth packs
four samples into a word, and the word is written in the cycle after it is
complete. The shift, code length and capture length are registered inside
the buffer, so a change takes effect a cycle after it is written. The
snapshot is 20 one-port banks of 256 x 32 words (``olt_ram_1p``), which
map to the ASAP7 ``fakeram7_256x32`` macro. The capture and the replay
never use the banks in the same cycle, because the sequencer only replays
between captures and the capture done pulse rises with the last write.

Every access, write or replay read, is registered before it reaches the
banks, as one enable per bank and one copy of the row address per bank, so
that no net drives the pins of all 20 macros. The bank of each read is then
held as a one-hot select, and the read word passes an AND-OR selection into
a register, so read data reaches ``olt_acq_replay`` three cycles after the
read request.

Capture gate
~~~~~~~~~~~~

Each output sample carries a mark, set from its first frame at the
resampler stage, that says whether a capture may start with it. A capture
starts with the first output sample of index 0 that closes with its mark
set while the buffer is armed. Three events move the gate, and each also
clears the marks of the samples already open, because they began before
the event:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Frames that may open a capture
   * - ``CMD.START`` accepted
     - Frames that reach the resampler at least 14 cycles after the start
       pulse (a 13-cycle hold). The pulse comes one cycle before the APB
       ready, and a frame reaches the resampler 13 cycles after its
       ``raw_valid`` cycle (12 in the time base, one in the mixer), so these
       are exactly the frames whose ``raw_valid`` cycle is the completion
       cycle or later.
   * - Last sample of a capture written
     - The frame 4,096 frames after the closing frame, and every frame
       after it. The buffer numbers the frames that reach the resampler
       with a 13-bit index of its own, and the closing frame's index
       travels with each output sample. The gap ends on the frame whose
       index equals the closing index plus 4,096, which cannot be missed
       because the index steps by one per frame and the capture's end is
       seen at most a few frames after the closing frame (an assertion
       checks fewer than 16).
   * - Quarter-chip step taken
     - Frames after the step frame, the one whose advance takes the step,
       so the first capture of a BOC search's second run opens on the
       stepped line.

The index does not follow the time base count, so a restart of the time
base, which begins the count again at zero, neither holds nor shortens the
gap. A frame count would instead have waited until the new count passed
the old one.

Because the first capture of a run may start 14 cycles after the command,
the sequencer arms the buffer in the cycle after the configuration check,
before it has computed the capture length. That length is read only at the
last sample of the capture, which is at least 10,240 samples away, while the
set-up ends within about 60 cycles. A search refused by the set-up cancels
the armed capture. The second run of a BOC search is armed when the first
run ends. Every other capture is armed when the sequencer has replayed the
previous one.

In the first run of a BOC search the sequencer gives the buffer the wait
``R x 4,096`` frames, with ``R = P x NUM_BINS + 2`` for a search with one
capture and ``R = 1`` for a multi-capture search. The product is formed in
free-running registers from the configuration, two cycles after the set-up,
long before any capture closes. When a capture of that run closes, the
buffer loads a 25-bit down-counter with the wait less the frames that have
passed since the closing frame, and holds the gate shut. A request for
another capture of the same run cancels the count, so only the run's last
capture times the step. The step is taken on the frame at which the count
runs out, provided the sequencer has reported the end of the first run by
then. Otherwise it is taken on the next frame after that report, and the
assertion ``step_late_a`` fails unless frames have come faster than one
per 12 cycles since the command.

The wait gives each replay of the last capture one capture gap, 49,152
cycles at the front-end rate. A replay takes at most 20,480 cycles, a pass
adds at most an LFSR step of 10,239 chips and the 1,024-cycle preload, and
the grid end adds about 400 cycles, so the first run always ends before
the step frame and the second run's first capture does not depend on its
length. The snapshot cannot be written earlier, because the first run
replays its last capture up to its end. The price is that the wait is
sized for the longest replay, not the actual one. At one frame per cycle,
as in the unit testbenches, the first run may end after the step frame,
and the step then follows the end.

A later capture follows its gap only when it is armed before its first
sample of index 0 after the gap closes. The longest time from the end of
one capture of a multi-capture dwell to the request for the next is about
32,200 cycles: one replay of at most 20,480 samples, then, when the grid
ends, the last drains, the merge, reciprocal and floor (about 400 cycles),
and for the refinement pass an LFSR step of up to 10,239 chips and the
1,024-cycle preload. At 12 cycles per frame that is about 2,700 frames, so
every allowed setting fits the 4,096-frame gap. At one frame per cycle, as
in most unit testbench cases, it does not, and a later capture then starts
with the first eligible sample after its request.

Time base restart
~~~~~~~~~~~~~~~~~

The buffer flags a restart when it takes a frame of count 0 while the
sequencer is busy and after it has taken another frame of the same search.
The flag and the frame mark are cleared by the start pulse. The flag is
registered on the same edge as the live count that the hand-off reads as
``C``, so the hand-off never sees a count of the new run without the flag.
``olt_peak`` starts the hand-off unit only when the flag is clear, and
otherwise acknowledges the hand-off command at once, so the sequencer ends
the search as it does without ``HO_EN``. The zero test of the 64-bit count
is a reduction of the frame register's output in front of one flop.

Sequencer and replay
~~~~~~~~~~~~~~~~~~~~

At a start the sequencer checks the configuration, arms the first capture,
forms the coherent length ``T`` by repeated addition, and counts how many
periods fit a capture by repeated subtraction, so no divider is needed. A
finished capture is held as a flag until the sequencer waits for it, so the
first capture may end while a pass is still being set up. It then runs the
grid with the pass loop outside the bin loop and, in a multi-capture dwell,
the capture loop inside the bin loop. The refinement reuses the same loops
with a list of two (or five) frequency indices and one pass.

The replay issues one snapshot sample per cycle. It reads a word every
fourth sample and relies on the RAM wrapper holding its read data between
reads. The bin NCO restarts at phase 0 at the first sample of every capture
replay. Its rate is formed in two cycles at each dwell start (one 10 x 32
multiply, then one add), which costs three idle cycles per bin. The
sequencer hands each issued sample to ``olt_acq_replay``, which delays it
by three stages while the snapshot word is read and registered and wipes it
off in the next stage, so an item reaches the array four cycles after its
issue.

The search cycle count (``SEARCH_CYCLES``) adds each counted cycle one
cycle late and reads as the sum of the count and that pending step. The
soft-reset request therefore only gates the step flop and never enters the
carry chain of the 32-bit incrementer, where the flow's synthesis had put it
at the end of the worst path of ``olt_acq_control``. The register reads the
same value in every cycle as a plain counter would.

Replica generator
~~~~~~~~~~~~~~~~~

For an LFSR code the generator steps from chip 0 to the pass's first chip
(``(-1023 - 1024 q) mod 2L`` half-chips) at one chip per cycle, then gives
one half-chip per cycle. For a memory code it starts at the right word and
keeps a four-word FIFO filled over the code SRAM port. A request stays on
the port until it is taken, even across a restart, and a response from an
older start is dropped by its generation in the tag. The FIFO depth follows
from the arbiter's worst rate of one grant in eight cycles (see `Acquisition
replica FIFO`_).

Cell array
~~~~~~~~~~

The replayed item (sample, replica bit and flags) passes a registered tree
of one root, eight branches and 64 leaves, and each leaf register drives a
group of 16 cells. The 1,024-stage replica register shifts once per item.
The preload shifts 1,024 replica bits before the first sample of a pass, and
after that the bit shifted in with sample ``t`` is the replica of sample
``t + 1``. Because a replay is a whole number of code periods, the register
is back at the pass's start alignment after every bin, so the bins of one
pass replay back to back.

Each cell holds a 20-bit I and Q coherent sum and a 20-bit holding register
pair. The last sample of a coherent period moves the sum into the holding
register and restarts it, so no sample is lost. The coherent sums are read
and written with every item, and the holding registers are loaded all at
once and then shifted as chains, so both stay in flops. The cells are
written as arrays with one loop per step, which keeps the Verilator model
fast.

Every branch and leaf register carries a ``keep`` attribute. Without it
synthesis merges the identical copies of a level into one register that
drives all 1,024 cells unbuffered.

The root sits in ``olt_acq_feed``, and each ``olt_acq_chain`` holds the
branches and leaves of its own 256 cells. The replica register runs through
the four chains in order. The first cell of chain 0 takes the replica bit
from the feed's local copy of the flags, which carries the same bit as every
leaf in the same cycle, and the first cell of every other chain takes it
from the last cell of the chain before.

Drain schedule
~~~~~~~~~~~~~~

The holding registers form four chains of 256 cells (chain ``s`` is cells
``256 s`` to ``256 s + 255``, head first). A local copy of the item flags
runs beside the tree, two registers deep, so the drain starts in the cycle
where the last sample of a period reaches the leaves (cycle 0 below). The
hold-shift enable passes its own tree of eight branch and 64 leaf registers,
and a local two-register copy delays it alike for the chain heads.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Step for cell ``256 s + k`` (``k`` 0 to 255)
   * - 1 to 256
     - Drain counter asserts the hold-shift enable at the tree root
   * - 3 + k
     - Chain head holds the cell and the chains shift
   * - 5 + k
     - Read of entry ``k`` in bank ``s`` of the non-coherent sums
   * - 6 + k
     - Magnitude out of the three-stage pipeline (absolute values, order,
       add half the smaller), added to the read word, or taken alone in the
       first period of a dwell
   * - 7 + k
     - Sum registered on the drain output and written back to entry ``k``

A drain therefore ends 262 cycles after it starts, which is shorter than the
shortest coherent period (512 samples for a 256-chip code). Each entry is
read and written once per drain, and its write (cycle ``7 + k``) comes
before the next drain can read it, so no read ever meets a write to the same
address. An assertion checks that too, and another that a drain never
starts while the previous one is still active. The first period of a dwell
writes the magnitudes without reading the banks.

During the last drain of a dwell the drain output also goes to ``olt_peak``,
four sums per cycle, with the pass, bin and frequency of the dwell. When the
last sample of a grid or refinement has been issued, the sequencer waits
until the replay path and the array report idle and then sends the end
command to the peak logic. The array is idle in the cycle after its last
drain output, which is the cycle where ``olt_peak`` registers that output.
Its candidates are in the stream lists two cycles later. The merge does not
advance while a registered drain or a stream list stage still holds a
candidate, so it never reads a list that is about to change. The grid sum
is read only after the merge and the 41-cycle reciprocal, and the refined
peak 0 only when the 48-cycle detection product is ready, so no settle time
is added before the command.

Storage and clock gating
~~~~~~~~~~~~~~~~~~~~~~~~

The non-coherent sums (25 bits) are four banks of 256 entries in
``olt_ram_1r1w`` with ``Macro`` set, one bank per drain pipeline, read and
written back only by that pipeline. The synthesis build tiles each bank from
two ``fakeregfile_128x64`` macros.

The replay wipe-off and the whole array, with its four banks, run on gated
clocks from five ``olt_clk_gate`` instances, one in ``olt_acq_feed`` and one
in each chain, so that no gated clock crosses a partition boundary. The feed
forms the one enable and hands it to the chains, so all five clocks run in
the same cycles. The enable is set while the sequencer is in a state
that can issue to the array (run start, pass set-up, preload, rate set-up,
replay and drain wait) and while any flag is still on its way through the
replay stages, the tree or a drain. The clock therefore runs only within a
search, from its start to the cycle after the last drain has been taken by
``olt_peak``, and also stops in between while the sequencer waits for a
capture or for the peak logic. Because the gated registers are idle whenever
the clock stops, nothing behind the gate has to change while it is off. The
sequencer, the capture buffer, the replica generator (whose code port
handshake and response count must follow a read that is answered after a
soft reset), the peak logic, the hand-off unit and the registers stay on
the free-running clock. The soft reset is held until the gated path is idle
as well, so the clock always stops cleanly.

``olt_peak`` and the snapshot side of ``olt_acqbuf`` have clock gates of
their own, which are closed between searches.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Clock
     - Registers behind it
     - Runs while
   * - ``u_peak.peak_clk``
     - All of ``olt_peak``: candidate lists, noise-floor sum, refinement,
       reciprocal and threshold arithmetic, results, hand-off unit
     - ``olt_acq_control`` wakes it (a search, the array clock running, or
       the cycle after the configuration takes a write), a command, a soft
       reset, a hand-off or an answer pulse is under way, and for 15 cycles
       after all of these, including the 15 cycles after reset
   * - ``u_acqbuf.snap_clk``
     - Snapshot banks, their enables and row copies, read select and the
       read word register
     - A replay read or a capture write is asked for or under way, one cycle
       after, and the first cycle after reset

Every enable term is taken from the cycle in which the gated register is
due to change, so the gates add no cycle to the search time or to the
hand-off. The peak logic keeps registered copies of the configuration
(``L``, ``2L``, ``NUM_BINS``, ``EXCL`` and the hand-off rates) and forms the
cell count from them a cycle later, so it is woken in the cycle after the
configuration takes a register write and the copies settle within the
15-cycle tail. The resampler, the capture
gate and the capture writer stay on the free-running clock, because they
follow the live frames all the time, and the registers read the peak
results from their flops while the clock is stopped. Each unit asserts on
the free-running clock that, while its gate is closed, no register behind
it is due to change (``peak_quiet_a``, ``snap_quiet_a``), which compares
each free-loading stage with its input and checks that no valid, command or
pulse is set.

Peak logic
~~~~~~~~~~

Each of the four streams updates its own four-entry list with one
candidate per cycle. A first stage registers the candidate with its
exclusion window, the lowest and highest phase modulo ``2L`` and the
neighbouring bins, so the list stage only compares each entry against
these bounds and the magnitude. The list stage finds the near entries,
drops the candidate when a near entry is at least as strong, and otherwise
removes the near entries and inserts the candidate in order. The list
update remains a one-cycle loop because each candidate must see the list
left by the previous one. At the grid's end a fifth list merges the sixteen
entries in 19 cycles, because each entry is registered after the 16-way
select and then passes the same two stages. The grid sum adds the four
magnitudes of a cycle in two registered stages, and is kept as a 32-bit low
half with its carry added to the 16-bit high half a cycle later. The code
length, ``NUM_BINS`` and ``EXCL`` are registered inside the peak logic, and
the cell count ``2L x NUM_BINS`` is formed from these copies, so no
arithmetic follows the configuration port in the same cycle. The reciprocal
``floor(2^40 / (2L x NUM_BINS))`` comes from a 41-cycle restoring divider
and the floor from a shift-add multiplier of 50 cycles, both sequential, so
no divide operator is used. The multiplier keeps the upper half of the
product in carry-save form while it steps through the 48 multiplier bits, so
a step has no carry chain, and then resolves it with two 16-bit adds. Detection reuses the multiplier for
``THRESH x FLOOR``. During a refinement replay a three-stage pipeline keeps
the strongest cell of the pass, and at the end of each refinement frequency
it replaces peak 0 when it is stronger. The four streams deliver cells
``k``, ``Cells/4 + k`` and so on in the same cycle, so the pipeline compares
the phase as well as the magnitude to keep the lowest ``p`` on a tie.

The array finishes the drains that are in flight when a soft reset comes.
The peak logic ignores every drain from the reset until the next run start,
so these drains change neither the lists nor the result registers.

For a BOC search the peak logic saves the first run's result and, after
the second run, keeps the stronger one.

Hand-off
~~~~~~~~

The hand-off unit forms the start sample and the two rates. Each rate
product is split into two 10 x 16 multiplies, whose sum takes one cycle and
the add of the base rate two, in 16-bit halves. It then forms
``(S - C0) x R`` with the same shift-add multiplier (34 cycles for 32 bits), adds the capture phase over three cycles (two
16-bit halves of the fraction, then the carry into the chip), reduces the chip modulo ``L`` with
a 32-cycle restoring divider and steps an LFSR copy from chip 0 to
``(START_CHIP - 21) mod L``. The longest step is 16,382 cycles, well
inside the 4,096-frame lead (49,152 cycles). It then holds
``olt_handoff_req_t`` until ``olt_ctx`` answers.

Cycle budget
~~~~~~~~~~~~

An issued sample reaches the cell leaves seven cycles later (four replay
stages, root, branch and leaf), and the drain of its period ends 262 cycles
after that. Both latencies are paid once at the end of the grid and once at
the end of the refinement, because the drains of the other periods overlap
the replay of the next ones.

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
     - about 780
     - At the end of the grid and of the refinement, 270 cycles of tree
       and drain latency each
   * - Total
     - about 1,724,700
     - Target 1,920,000

The measured figures (``make acq_speed``, one 41-bin 1 ms x 10 C/A search
at 40 dB-Hz) are 1,724,737 cycles from the end of the capture to done and
1,723,191 in ``SEARCH_CYCLES``, which starts at the first replayed sample.
The capture of 10 ms of signal comes before these cycles and is not part of
the figure. In the same run the clock of the replay path and cells was
enabled for 1,724,569 cycles between the start and done, so it stayed off
during the capture, and it was off at done.
The bench's code SRAM port grants one cycle in eight. The figures are the
same as with one cycle in four, because the replica FIFO keeps the replay
fed at either rate.

Unit testbench
~~~~~~~~~~~~~~

The unit testbench in ``dv/unit/acq`` drives ``olt_acq`` through a small
SystemVerilog wrapper (``tb_acq.sv``) and a C++ harness (``tb_acq.cpp``)
that models the frame source, the code SRAM port (one cycle in eight,
the arbiter's worst case, with in-order answers) and the channel pool. ``acq_model.py`` generates the
signals (C/A Gold codes, a 511-chip m-sequence, carrier and code Doppler,
noise at a set C/N0, 3-bit quantization at 40 Msps) and computes the
expected results from the specification: the capture from the reported
capture count and fraction, the grid by NumPy FFT circular correlation,
the peak lists, floor, refinement and hand-off. ``acq_run.py`` runs the
cases and compares. The harness prints each capture's count and fraction so
that the model can rebuild multi-capture dwells.

The harness presents a frame for ``--frame-cycles`` cycles (1 to 12) with
``slot`` counting from 0, as the time base does. Most cases use one cycle
per frame to shorten the captures, which the capture buffer allows because
it takes the frame in the cycle where ``slot`` is 0. The ``frame_12`` case
runs at the top-level rate of 12 cycles per frame.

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
     - 511-chip memory code with hand-off. A soft reset while a code SRAM
       read is in flight ends only after the read is answered, and one
       while a hand-off is presented ends only after the channels answer
       it. Each clears ``BUSY`` and is followed at once by a register read.
       A third search then matches the model in every result and hand-off
       field
     - ``make acq_test``
   * - ``boc``
     - BOC search: two captures a quarter chip apart, signal found
     - ``make acq_test``
   * - ``dwell_3ms_x4``
     - C/A, 3 bins, 3 ms x 4: 22 captures, grid, refinement on fresh
       captures and hand-off against the model, signal found, no edge of
       the peak or snapshot clock in 300 idle cycles after the search
     - ``make acq_test``
   * - ``far_bins``
     - Two copies of one code 64 bins apart at the same phase: the peak
       list against the model holds both
     - ``make acq_test``
   * - ``frame_12``
     - C/A, 5 bins, 1 ms x 2, one frame every 12 cycles: peaks, floor,
       capture, detection and hand-off against the model, signal found
     - ``make acq_test``
   * - ``dwell_restart``
     - C/A, 3 bins, 3 ms x 4, with the frames stopped for 50,000 cycles
       after the eighth capture and the count restarted at zero: the ninth
       capture where the specification's gap puts it, grid, peaks, floor and
       refinement against the model, ``RESTART`` set, no hand-off and no
       failure event, done within the bound below, signal found
     - ``make acq_test``
   * - ``start_stopped``
     - 511-chip LFSR code, 5 bins, 1 ms x 2, started while the frames are
       stopped, which then begin at count zero: ``RESTART`` clear, results
       and hand-off against the model
     - ``make acq_test``
   * - ``busy_writes``
     - 511-chip LFSR code, 5 bins, 1 ms x 2: a write to every configuration
       register right after the start and two during the hand-off are
       refused, the registers read back unchanged, the search and hand-off
       match the model of the first configuration, and a write after done
       is taken
     - ``make acq_test``
   * - Search time
     - Full C/A search (41 bins, 1 ms x 10): cycles, grid against the
       model, clock of the cells stopped during the capture and after done,
       no edge of the peak or snapshot clock in 300 idle cycles after the
       search
     - ``make acq_speed``
   * - Trials
     - 20 seeded C/A searches at 40 dB-Hz, phase within half a chip and
       frequency within 250 Hz in at least 19
     - ``make acq_trials``

``make acq_peak_test`` runs the peak tie and soft-reset cases on the same
bench (verification document, Acquisition unit bench).

The harness can stop the frames after a given capture of the search and
send them again with the count restarted at zero, on the same sample
stream, as the time base does when it is disabled and enabled. The
``dwell_restart`` case maps the counts after the restart back to sample
indices for the model. Its time bound is the pause, plus ``SEARCH_CYCLES``,
plus 4,096 cycles of set-up, plus for each capture the 4,096-frame gap, one
code period and the capture itself at
``ceil(2^32 / RESAMPLE_RATE)`` frames per output sample and 64 cycles of
pipeline. Without the frame index of the gap, the ninth capture would wait
for the new count to pass the old one, about 3.2 million frames.

The resampler runs on every frame, also before the rates are written, so
``frame_12`` starts its search 256 frames after the register writes. The
model assumes one rate from the first frame of a capture on, and at 12
cycles per frame the first capture could otherwise begin with an output
sample that was opened under the reset rate.

In the last run of ``make acq_trials`` all 20 seeded searches (seeds 0 to
19, random PRN, code phase and Doppler within 10 kHz, 40 dB-Hz) found the
phase within half a chip and the frequency within 250 Hz. The largest
errors were 0.22 chip and 180 Hz.
