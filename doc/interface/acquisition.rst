Acquisition
-----------

The acquisition engine searches one code over a grid of code phases and
Doppler bins and reports the four strongest peaks. It takes one band of the
frame after the front end, removes the search centre frequency, resamples
to two samples per chip and captures a snapshot of up to 20,480 samples.
It then replays the snapshot against 1,024 code-phase cells, one Doppler
bin at a time. When hand-off is enabled and the best peak passes the
threshold, it starts a tracking channel from the hand-off pool on the
signal it found.

Capture
~~~~~~~

The capture path runs on every frame, whether a search is in progress or
not. For each frame ``n`` it takes the sample ``(I, Q)`` of band ``BAND``
and wipes it off with the pre-wipe NCO, whose phase ``theta`` starts at
zero after reset and after the acquisition soft reset. Sample ``n`` uses
``theta(n)``, and then ``theta(n+1) = theta(n) + PREWIPE_RATE`` modulo
2\ :sup:`32`. The mixer is the one of the tracking channels (see `Carrier
wipe-off`_): ``p = theta[31:29]`` selects ``cos`` and ``sin`` from the same
table, ``yI = I cos + Q sin`` and ``yQ = Q cos - I sin``.

The resampler has a 32-bit fraction ``phi`` and a half-chip index ``h``
that counts 0 to ``2L - 1`` and wraps. Both start at zero after reset and
after the acquisition soft reset, as ``theta`` does. Sample ``n`` is added
to the output sample with index ``h``. The resampler then forms
``phi + RESAMPLE_RATE``, plus 2\ :sup:`31` when a quarter-chip step is
pending (see `BOC searches`_), as an unsigned sum. The number of carries
out of bit 31 (0, 1 or 2) advances ``h``, and a carry of one or more
closes the output sample: its sums ``sI`` and ``sQ`` over every sample
added to it are requantized to 4 bits as

``q = clamp((s + 2^(SHIFT-1)) >> SHIFT, -7, 7)``

with an arithmetic shift, and with no rounding term when ``SHIFT`` is 0.
``RESAMPLE_RATE`` is the half-chip rate in half-chips per sample times
2\ :sup:`32`, including the code Doppler of the search centre (0x0D182A99
for GPS C/A with no Doppler). It must be at least 2\ :sup:`24`, so that an
output sample never sums more than 256 front-end samples.

A capture stores ``K x T`` consecutive output samples at snapshot indices 0
to ``K x T - 1``, where ``T = COH_LEN x 2L`` is the coherent length in
samples and ``K = floor(20,480 / T)`` is the number of whole coherent
periods that fit. It starts with an output sample whose index ``h`` is 0.
The engine records the sample count ``C0`` of the first frame added to
snapshot sample 0 and the fraction ``F0`` (``phi`` before that frame's
advance). Every capture therefore starts on a code-period boundary of the
same resampled time line, and snapshot index ``k`` lies ``k`` half-chips
after ``C0`` on that line.

The frame that starts each capture is fixed as follows, so that you can
tell which samples a search used:

* The first capture of a search starts with the first output sample of
  index 0 whose first frame reaches the front end (its ``raw_valid`` cycle)
  in the cycle in which the ``CMD.START`` write completes or later. An output
  sample that is already open when the command completes is never part of
  the capture, even when its index is 0, so no sample of a capture is older
  than the command.
* Every later capture of the same run (multi-capture dwells and their
  refinement) starts with the first output sample of index 0 whose first
  frame is at least 4,096 frames after the frame that closed the last
  sample of the capture before it. The gap covers the replay of one
  capture, so the spacing of the captures does not depend on how long the
  replay takes. For a 1 ms code the next capture therefore starts one code
  period after the previous one ends. The frames of the gap are counted as
  they reach the engine, not by their sample counts, so a restart of the
  time base never lengthens it (see `Time base restart during a search`_).
* The first capture of the second run of a BOC search starts with the first
  output sample of index 0 whose first frame comes after the step frame of
  the search (see `BOC searches`_).

Search grid
~~~~~~~~~~~

The code has ``L`` chips. Half-chip ``x`` (0 to ``2L - 1``) of the replica
is chip ``x >> 1`` of the code, which is formed exactly as for a tracking
channel (see `Code generator and replica`_) with no secondary code. A chip
of 0 stands for +1 and 1 for -1. When ``BOC`` is set, the value of an odd
half-chip is negated.

The frequencies of the grid are counted in half steps. Bin ``b`` (0 to
``NUM_BINS - 1``) has the frequency index ``u = 2b - (NUM_BINS - 1)``, and
a replay at frequency index ``u`` wipes off with the rate

``w(u) = BIN_CENTRE + floor(u x BIN_STEP / 2)`` modulo 2\ :sup:`32`

in cycles per snapshot sample times 2\ :sup:`32`. Every replay of a
capture starts with the phase 0 at snapshot sample 0 and advances by
``w(u)`` per snapshot sample. The 4-bit snapshot sample ``(I, Q)`` is mixed
with the 3-bit table as above, so ``zI`` and ``zQ`` are at most 21 in
magnitude.

The code phase ``p`` of a cell is counted in half-chips, 0 to ``2L - 1``.
Pass ``q`` (0 to ``ceil(2L / 1024) - 1``) covers the phases
``p = 1024 q + c`` for cell ``c`` (0 to 1,023). Cells whose ``p`` is
``2L`` or more are computed but never reported. For coherent period ``m``
the cell forms the 20-bit sums

``SI(p, u, m) = sum over k of r((k - p) mod 2L) x zI(k)``

and likewise ``SQ``, over the snapshot samples ``k`` of period ``m``, where
``r`` is the replica value (+1 or -1). Coherent period ``m`` of a capture
covers snapshot samples ``m T`` to ``m T + T - 1`` of that capture. The
magnitude of a coherent sum is

``M = max(|SI|, |SQ|) + floor(min(|SI|, |SQ|) / 2)``

and the non-coherent sum ``N(p, u)`` is the 25-bit sum of ``M`` over the
``NCOH`` coherent periods of the dwell. When the dwell needs more periods
than one capture holds (``NCOH > K``), each (pass, bin) takes
``ceil(NCOH / K)`` captures of its own, and its periods are the first
``NCOH`` periods of those captures in order. Otherwise one capture serves
every pass and bin of the search.

The search visits the passes in order, and within a pass the bins in
order.

Peaks
~~~~~

The peak list holds four entries, each with a code phase ``p``, a bin
``b``, a frequency index ``u`` and a magnitude. Two cells are near when
their circular phase distance ``min(|p1 - p2|, 2L - |p1 - p2|)`` is at most
``EXCL`` and their bins differ by at most one.

The grid's cells reach the peak logic in four streams. Stream ``s``
carries the cells ``c`` with ``c >> 8 = s``, ordered by pass, then bin,
then cell. Each stream keeps its own list, starting empty, and updates it
with each of its cells in turn by the following rule. A cell that is near
an entry of equal or larger magnitude is dropped. Otherwise every entry
near the cell is removed, and the cell is inserted behind the entries of
equal or larger magnitude. The list keeps its first four entries. At the
end of the grid the four stream lists are merged by the same rule into an
empty list, taking stream 0's entries first, in list order, then stream 1,
2 and 3. Peak 0 of the merged list is a cell of the largest ``N`` in the
grid.

The noise floor is

``FLOOR = min(floor(SUM x RECIP / 2^40), 2^32 - 1)``, with
``RECIP = floor(2^40 / (2L x NUM_BINS))``

where ``SUM`` is the sum of ``N`` over every reported cell of the grid.

Refinement
~~~~~~~~~~

After the grid, the engine refines peak 0 in frequency. It replays the
pass of peak 0 at the frequency indices ``u0 - 1`` and ``u0 + 1`` (250 Hz
either side for 500 Hz bins) on the same capture, and keeps the strongest
of the three frequencies. For each refinement frequency the candidate is
the cell of the pass with the largest ``N`` (the lowest ``p`` on a tie) and
replaces peak 0 when its ``N`` is larger than peak 0's. Peak 0 keeps the
bin ``b`` of the grid's peak 0, so its ``u`` can then differ from
``2b - (NUM_BINS - 1)``.

When the search used more than one capture per (pass, bin), a result from
the grid can be up to a minute old. The refinement then replays the pass
of peak 0 at the five frequency indices ``u0 - 2`` to ``u0 + 2`` (the
winning bin, its neighbours and the half steps between), each on fresh
captures, and peak 0 becomes the strongest cell of those five replays,
whatever the grid found. ``CAPTURE_COUNT`` and ``CAPTURE_FRAC`` are then
those of the first capture of the winning frequency. Frequency indices
beyond the grid's are allowed in both cases.

Detection is decided on the refined peak 0:

``DETECT = (PEAK0_MAG > 0 and PEAK0_MAG x 16 >= THRESH x FLOOR)``

BOC searches
~~~~~~~~~~~~

With half-chip integrate and dump, a BOC(1,1) signal whose chip edges fall
a quarter chip from the output boundaries loses up to 12 dB. A search with
``BOC`` set therefore runs twice. The first run is a complete search
(grid, floor and refinement). The resampler then takes one quarter-chip
step (2\ :sup:`31` added in one advance), and the second run repeats the
search on new captures. The step stays in the resampler's time line
after the search, so every later search runs on the stepped line.

The step is added in the advance of the step frame, which is the frame
that reaches the engine exactly ``R x 4,096`` frames after the frame that
closed the last sample of the first run's last capture. ``R`` is the
number of replays of that capture:

* ``R = P x NUM_BINS + 2`` when one capture serves the whole run
  (``NCOH <= K``), where ``P = ceil(2L / 1024)`` is the number of passes.
* ``R = 1`` when each (pass, bin) takes captures of its own
  (``NCOH > K``).

The frames are counted as they reach the engine, as in the gap between
captures, so a restart of the time base neither shortens nor lengthens the
wait. The second run's first capture starts with the first output sample
of index 0 whose first frame comes after the step frame, and its later
captures follow the gap rule above. The step frame does not depend on how
long the first run's replays take, because the first run always ends
before it. For example, a search of a 511-chip code with 3 bins and one
capture has ``R = 5``, so the step frame comes 20,480 frames after the
first run's capture closes. The result of the run
with the larger refined peak 0 magnitude is kept whole (peaks, floor,
capture count and fraction), the first run on a tie. ``STATUS.RUN`` says
which one. The worst loss is then that of an eighth of a chip, about 4 dB.
A BOC search takes more than twice as long as the same search without BOC.

Hand-off
~~~~~~~~

When ``HO_EN`` is set and ``DETECT`` holds, the engine builds a descriptor
and hands it to the lowest-numbered idle channel whose ``CH_POOL`` bit is
set. The start sample is ``S = C + 4,096``, where ``C`` is the sample count
of the frame in which the hand-off computation begins. With ``p``, ``u``
from peak 0, ``C0`` and ``F0`` from its capture, ``R = HO_CODE_RATE +
floor(u x HO_CODE_STEP / 2)`` modulo 2\ :sup:`32` and
``D = (S - C0)`` modulo 2\ :sup:`32`, the code phase in chips times
2\ :sup:`32` is

``X = ((2L - p) mod 2L) x 2^31 + floor(F0 / 2) + D x R``

and the descriptor's ``START_FRAC`` is ``X mod 2^32`` and ``START_CHIP``
is ``floor(X / 2^32) mod L``. The descriptor's fields are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``BAND``, ``CODE_SRC``, ``BOC``, ``MEM_SLOT``, ``L``
     - The search's
   * - ``DISC``, ``SEC_LEN``, ``SEC_SLOT``
     - ``HO_SIGNAL``
   * - ``START_AT_COUNT``, ``START_COUNT``
     - 1 and ``S``
   * - LFSR taps, stages, ``INIT``, ``RESET_CHIP``
     - The search's
   * - ``LFSR1_STATE``, ``LFSR2_STATE``
     - The states of chip ``(START_CHIP - 21) mod L``
   * - ``START_CHIP``, ``START_FRAC``
     - From ``X``
   * - ``START_EPOCH``, ``START_SEC``, ``START_PHASE``
     - 0
   * - ``CARR_RATE``
     - ``HO_CARR_RATE + floor(u x HO_CARR_STEP / 2)`` modulo 2\ :sup:`32`
   * - ``CODE_RATE``
     - ``R``
   * - ``LOAD_CARR``, ``LOAD_CODE``
     - 1
   * - ``INT_LEN``, ``SPACING``, ``CARR_MODE``, ``CODE_MODE``, ``CODE_MS``
     - ``HO_UPD``
   * - Loop configuration
     - ``HO_LOOP_CFG0`` to ``HO_LOOP_CFG6``

The channel is written and started as if by ``GO`` with
``START_AT_COUNT`` set, and its ``CH_POOL`` bit is cleared. ``STATUS``
reports the hand-off with ``HO_DONE``, ``HO_OK`` and ``HO_CHANNEL``. When
no pooled channel is idle, ``HO_OK`` is 0, ``IRQ_STATUS.HANDOFF_FAIL`` is
set and the search result stays in the registers. ``D`` must stay below
2\ :sup:`32` frames, which holds for any search shorter than 107 s.

Time base restart during a search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The capture path works on the frames that reach it. While the time base is
stopped, no frames arrive, so the pre-wipe NCO, the resampler, an open
capture and the gap before the next capture all wait, and a search that
needs a capture waits with them. When the time base is started again, its
sample count begins at zero, but the capture path goes on where it stopped:
the open output sample keeps summing and the resampled time line does not
jump. A search therefore runs to its end across a restart. Its captures,
grid, peaks, floor and refinement are those of a search in which the frames
of the new run had followed those of the old run without a break, and a
capture that spans the stop joins samples from both runs.

The sample counts do not carry over. ``C0`` is the count of the capture's
first frame in the run in which that frame arrived, and ``S = C + 4,096``
belongs to the run in which the hand-off begins, so ``D = S - C0`` means
nothing when a restart lies between the two. The engine therefore detects a
restart and leaves out the hand-off. A restart is detected when a frame of
count 0 reaches the engine while ``BUSY`` is set, after another frame has
reached it while ``BUSY`` was set. A frame reaches the engine 12 cycles
after its ``raw_valid`` cycle. A search started while the time base is
stopped is not affected when the time base starts. After a detected
restart:

* ``STATUS.RESTART`` is set until the next accepted ``CMD.START``.
* The search finishes as usual (grid, refinement, ``DETECT``, ``DONE`` and
  ``IRQ_STATUS.ACQ_DONE``), and every result register holds what the rules
  above give.
* No hand-off is made, even with ``HO_EN`` and ``DETECT``. ``HO_DONE`` and
  ``HO_OK`` stay 0, no channel is loaded and
  ``IRQ_STATUS.HANDOFF_FAIL`` is not set.

``CAPTURE_COUNT`` and ``CAPTURE_FRAC`` can still start a channel when you
know that the capture they name began after the restart (the count is then
in the running time base). Otherwise start a new search. A restart that
comes after the hand-off has begun (after frame ``C``) does not stop it, so
``HO_DONE`` and ``RESTART`` can both be set. The channel's ``START_COUNT``
is then a count of the old run, and you must load that channel again.

Commands, errors and timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing ``CMD.START`` starts a search with the configuration in the
registers. The search is refused, ``STATUS.REFUSED`` is set, no search
runs, ``IRQ_STATUS.ACQ_DONE`` is set and ``DONE`` stays 0 when any of these
holds:

* ``L`` is below 256, or above 10,230 for a memory code;
* ``COH_LEN`` is 0 or above 10, or ``COH_LEN x 2L`` exceeds 20,480 (a
  coherent period must fit one capture, so a 10.23 Mcps code is limited to
  1 ms);
* ``NCOH`` is 0 or above 16, or ``NUM_BINS`` is 0 or above 128.

A ``CMD.START`` while ``STATUS.BUSY`` is set is ignored and sets
``STATUS.ERROR``; the search in progress is not disturbed. An accepted
start clears ``DONE``, ``ERROR``, ``REFUSED``, ``DETECT``, ``RESTART`` and
the hand-off bits. At the end of a search ``BUSY`` clears, ``DONE`` is set and
``IRQ_STATUS.ACQ_DONE`` is set, after the hand-off when there is one.

A write to any register other than ``ACQ_CMD`` is refused with ``PSLVERR``
when ``BUSY`` is set in its first access cycle, and it changes no register.
``BUSY`` is set at the latest in the cycle after the ``CMD.START`` transfer
completes, so the next transfer always sees it. It clears in the cycle in
which ``DONE`` or ``REFUSED`` is set, or by the soft reset below. A search
and its hand-off therefore use exactly the configuration that the
registers held when ``CMD.START`` completed. A write of ``ACQ_CMD`` with
``START`` clear is accepted and has no effect.

The acquisition soft reset abandons the search, waits for an outstanding
code SRAM read and a hand-off already presented to the channels, and
returns the engine to idle. It clears ``BUSY`` and leaves the
configuration and result registers as they were. A hand-off that the
channels answer during the reset still loads its channel and clears its
``CH_POOL`` bit, but it is not reported: ``HO_DONE``, ``HO_OK``,
``HO_CHANNEL`` and ``IRQ_STATUS.HANDOFF_FAIL`` keep their values. After a
soft reset that may have met a hand-off, read ``CH_POOL`` to find a channel
that was started.

``SEARCH_CYCLES`` counts the cycles from the first replayed sample to the
end of the search, excluding the time spent waiting for captures. A full
GPS C/A search (2,046 phases, 41 bins of 500 Hz, 1 ms x 10) takes at most
1,920,000 cycles by this count.

Acquisition registers (0x00500)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Registers are RW and reset to zero unless stated.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x500
     - ``ACQ_CMD``
     - WO
     - bit 0 ``START``. Reads zero.
   * - 0x504
     - ``ACQ_CFG``
     - RW
     - bit 0 ``BAND``; bit 1 ``CODE_SRC`` (0 LFSR, 1 memory); bit 2
       ``BOC``; bit 3 ``HO_EN``; bits 6:4 ``SHIFT`` (reset value 3);
       bits 13:8 ``MEM_SLOT``
   * - 0x508
     - ``ACQ_CODE_LEN``
     - RW
     - bits 13:0 ``L``
   * - 0x50C
     - ``ACQ_LFSR1_TAPS``
     - RW
     - bits 13:0 taps; bits 19:16 stages (1 to 14)
   * - 0x510
     - ``ACQ_LFSR1_INIT``
     - RW
     - bits 13:0 ``INIT``; bits 29:16 ``RESET_CHIP``
   * - 0x514, 0x518
     - ``ACQ_LFSR2_*``
     - RW
     - As for LFSR 1
   * - 0x51C
     - ``PREWIPE_RATE``
     - RW
     - Signed search centre rate, cycles per frame times 2\ :sup:`32`
   * - 0x520
     - ``RESAMPLE_RATE``
     - RW
     - Half-chips per frame times 2\ :sup:`32`
   * - 0x524
     - ``BIN_CENTRE``
     - RW
     - Signed, cycles per snapshot sample times 2\ :sup:`32`
   * - 0x528
     - ``BIN_STEP``
     - RW
     - Signed bin step, cycles per snapshot sample times 2\ :sup:`32`
   * - 0x52C
     - ``ACQ_DWELL``
     - RW
     - bits 7:0 ``NUM_BINS``; bits 11:8 ``COH_LEN`` (code periods); bits
       20:16 ``NCOH``
   * - 0x530
     - ``ACQ_DETECT``
     - RW
     - bits 15:0 ``THRESH`` (unsigned, four fractional bits); bits 22:16
       ``EXCL`` (half-chips)
   * - 0x534
     - ``HO_SIGNAL``
     - RW
     - bit 0 ``DISC``; bits 14:4 ``SEC_LEN``; bits 20:16 ``SEC_SLOT``
   * - 0x538
     - ``HO_UPD``
     - RW
     - bits 12:8 ``INT_LEN``; bits 21:16 ``SPACING``; bit 24
       ``CARR_MODE``; bit 25 ``CODE_MODE``; bits 31:27 ``CODE_MS``, as in
       ``UPD_CTRL`` and refused by the same rules
   * - 0x53C
     - ``HO_CARR_RATE``
     - RW
     - Signed carrier rate at frequency index 0, cycles per frame times
       2\ :sup:`32`
   * - 0x540
     - ``HO_CARR_STEP``
     - RW
     - Signed carrier rate per bin step, same unit
   * - 0x544
     - ``HO_CODE_RATE``
     - RW
     - Code rate at frequency index 0, chips per frame times 2\ :sup:`32`
   * - 0x548
     - ``HO_CODE_STEP``
     - RW
     - Signed code rate per bin step, same unit
   * - 0x54C to 0x564
     - ``HO_LOOP_CFG0`` to ``HO_LOOP_CFG6``
     - RW
     - As ``LOOP_CFG0`` to ``LOOP_CFG6`` of a descriptor
   * - 0x570
     - ``ACQ_STATUS``
     - RO
     - bit 0 ``BUSY``; 1 ``DONE``; 2 ``ERROR``; 3 ``REFUSED``; 4
       ``DETECT``; 5 ``HO_DONE``; 6 ``HO_OK``; 7 ``RUN``; bits 14:8
       ``HO_CHANNEL``; 15 ``RESTART``
   * - 0x574
     - ``NOISE_FLOOR``
     - RO
     - ``FLOOR``
   * - 0x578
     - ``CAPTURE_COUNT_LO``
     - RO
     - ``C0`` bits 31:0
   * - 0x57C
     - ``CAPTURE_COUNT_HI``
     - RO
     - ``C0`` bits 63:32
   * - 0x580
     - ``CAPTURE_FRAC``
     - RO
     - ``F0``
   * - 0x584
     - ``SEARCH_CYCLES``
     - RO
     - Cycles of the last search
   * - 0x590 + 0x10 k
     - ``PEAKk_POS``
     - RO
     - Peak ``k`` (0 to 3): bits 14:0 ``p``; bits 22:16 ``b``
   * - 0x594 + 0x10 k
     - ``PEAKk_FREQ``
     - RO
     - ``u``, signed, sign-extended
   * - 0x598 + 0x10 k
     - ``PEAKk_MAG``
     - RO
     - ``N``, bits 24:0

A peak entry that was never filled reads zero. ``HO_EN`` with no pooled
channel is allowed, and gives a hand-off failure.
