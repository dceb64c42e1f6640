Tracking engine
---------------

The tracking engine (``olt_ctx``) holds the 96 channels in eight lanes
(``olt_lane``) of twelve slots. Each lane owns one code generator
(``olt_code``) and one carrier and correlator datapath (``olt_corr``), and
processes one channel per cycle: the channel of slot ``s`` is read in the
cycle where ``slot_i`` equals ``s``, advanced by one sample and written back
before its next read twelve cycles later. All lanes work on the same slot in
the same cycle, so every channel sees frame ``n`` within one 12-cycle window.
Around the lanes, ``olt_ctx`` holds the shadow descriptors (``olt_shadow``),
the channel control flags, the dump queue (``olt_dump_queue``), the
measurement latch (``olt_meas_latch``), the hand-off port (``olt_handoff``)
and the latency monitor (``olt_merge_monitor``).

.. list-table:: Tracking engine files
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``olt_ctx.sv``
     - Register decode, channel flags, control events, soft reset, frame
       line
   * - ``olt_lane.sv``
     - Context banks, read stage, merge, start, commit, stop, dump and
       measurement outputs
   * - ``olt_code.sv``
     - Code NCO, tap phases, chip history, LFSR and memory-code generator,
       code word buffers and fetch, tap offset multiplier
   * - ``olt_corr.sv``
     - Carrier NCO, cycle count, mixer, ten saturating accumulators
   * - ``olt_shadow.sv``
     - Descriptor words, one 12 x 32 RAM per word and lane
   * - ``olt_dump_queue.sv``
     - Per-lane dump stores and the dump order FIFO
   * - ``olt_meas_latch.sv``
     - Per-lane entry stores, header, drop decision
   * - ``olt_handoff.sv``
     - Choice of the pooled channel and its descriptor write
   * - ``olt_merge_monitor.sv``
     - ``LATENCY_MAX`` and the ``merge_probe`` queue
   * - ``olt_bank_ram.sv``
     - Slot store split into 1R1W banks of at most 4,096 bits
   * - ``olt_track_pkg.sv``
     - Context records, descriptor word map, channel to lane and slot

Lane pipeline
~~~~~~~~~~~~~

The lane pipeline has ten stages. Stage 0 is the read stage. Every context
bank is addressed in stage 0 and delivers its word in stage 1. The last
write-back is in stage 9, so a slot is written back at most nine cycles after
its read and three cycles before its next one. No stage holds more than one
wide add or compare in series.

.. list-table:: Lane stages
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 0
     - Read the context banks and the pending update. Sample ``GO``,
       ``ARM`` and the stop flag of the slot, take the frame's samples and
       the measurement enable.
   * - 1
     - Decode the channel state (running, correlating, rewinding, filling).
       Merge the pending update. Select the band. Form the four outer tap
       phases ``frac + (2 - t) d r`` (one 40-bit add each, in parallel). Look
       up the carrier table and mix. Form the measurement entry.
   * - 2
     - Pick each tap's chip from the 43-chip history and apply BOC. Add the
       code rate to the fraction and the carrier rate to the phase. Compare
       ``count + 43`` with the start sample to begin the fill. Read the
       current code words. Write the measurement entry.
   * - 3
     - Accumulate the five taps into the ten accumulators with
       saturation. Step the carrier cycle count. Advance the prompt chip and
       detect the code epoch. Run one generator step (fill or tracking) or
       one rewind step.
   * - 4
     - Count the epoch and decide the integration boundary. Decide the
       commit. Read the shadow update group (commit) or the whole descriptor
       (start). Raise word fetch needs and pick one request.
   * - 5
     - Write the dump. Write back the accumulators. Apply the commit or the
       start values. Push the code word request. Compare the start sample,
       first half.
   * - 6
     - Finish the late-start compare. Write back the per-sample state, the
       signal and update configuration and the channel state. Write
       ``START_COUNT`` back to the shadow. Start the tap offset multiply.
   * - 7, 8
     - Tap offset ``d x r``: three pairs, then two sums
   * - 9
     - Write back the tap offset

Context layout
~~~~~~~~~~~~~~

A channel's context is 1,016 bits in five records. Each record is one bank
per lane, a ``olt_ram_1r1w`` of 12 words behind ``olt_bank_ram``, so the
engine has 40 context banks. The widest bank is 12 x 336 = 4,032 bits.
``olt_bank_ram`` keeps its enables off for an address past its depth, which
only flops that have not yet seen reset can present, and asserts that this
never happens after reset.

.. list-table:: Context banks
   :header-rows: 1
   :widths: 14 10 12 64

   * - Bank
     - Bits
     - Written
     - Fields
   * - ``dyn``
     - 336
     - stage 6
     - Carrier phase, rate and cycle count; prompt chip, fraction, code
       rate, epoch count and secondary index; lock and C/N0; low 16 bits of
       the last dump's sample count and an awaiting-update bit; generator
       chip, secondary index and both LFSR states; the 43-chip history;
       fetch needs; rewind and fill counters
   * - ``acc``
     - 241
     - stage 5
     - Ten 24-bit accumulators and the saturation flag
   * - ``sig``
     - 196
     - stage 6, start only
     - Band, code source, BOC, discriminator, memory and secondary slots,
       code and secondary lengths, LFSR taps, stages, initial states and
       reset chips, start sample
   * - ``upd``
     - 205
     - stage 6, start and commit
     - ``INT_LEN``, ``SPACING``, loop modes, loop configuration
   * - ``offset``
     - 38
     - stage 9
     - Tap offset ``d x r`` for the next sample

The channel state (idle, waiting, active), a starting bit and both
generation counts are flops per channel, because the register port reads
them at any time and the generation counts must be zero after reset.
Concurrent assertions check that no slot is read before its last write-back
(``read_after_writeback_a``).

Code generator and taps
~~~~~~~~~~~~~~~~~~~~~~~

The code NCO runs at the prompt. The history holds chips ``H[-21]`` to
``H[+21]`` around the prompt's chip, and the generator holds the state of
the next chip to enter, ``H[+22]``. When the fraction carries, the history
shifts by one, the generator's chip enters at ``H[+21]`` and the generator
steps. The generator keeps its own chip index and secondary index, so it
reloads ``INIT`` at chip 0 and at ``RESET_CHIP`` and picks the secondary
bit of the code period that the chip belongs to. Both secondary indices
wrap on reaching ``SEC_LEN`` and at 1,024. Each tap uses the stored
offset ``D = d x r``: very early adds ``2D``, early ``D``, late subtracts
``D`` and very late ``2D``. The whole part of the tap phase selects
``H[k]`` and bit 31 is the BOC subcarrier. The offset is recomputed on every
pass from the rate and spacing that are written back, so a merge or a commit
moves the taps from the next sample on.

Memory codes use two 32-chip buffers per channel for the primary code and
two for the secondary code, in per-lane 24 x 32 RAMs, each with a pointer
and valid bits in flops. When the generator enters a new word, the pointer
flips and the word after it is requested into the buffer just left. A
channel has at most one request queued or outstanding, which is tagged with
its slot, so responses need no order beyond the port's own. A restart while
a request is outstanding marks it stale and its response is dropped. Codes
of at most 32 chips (and secondary codes of at most 32 bits) stay in one
word and are never fetched again. Assertions flag a word that is not in its
buffer when the generator reads it (``primary_word_late_a``,
``secondary_word_late_a``).

Start and fill
~~~~~~~~~~~~~~

The read stage that takes ``GO`` reads the whole shadow descriptor in stage
4. The start sample ``S`` is ``START_COUNT``, or the frame count plus 128
without ``START_AT_COUNT``. With ``START_AT_COUNT`` set, ``S`` below the
frame count plus 128 is refused in stage 6: the channel stays idle,
``CH_LATE`` is set and ``late_start_o`` pulses. Otherwise the channel
becomes waiting, takes every field of both groups, advances both generation
counts, and stage 6 writes ``S`` back into ``START_COUNT`` when it was
computed.

While waiting, the channel first steps its generator chip and secondary
index back by 21 chips, one per frame, to reach the chip whose LFSR states
the descriptor gives. It then raises its fetch needs. In frame ``S - 43``
the fill starts: 43 generator steps, one per frame from ``S - 43`` to
``S - 1``, shift chips ``START_CHIP - 21`` to ``START_CHIP + 21`` into the
history. Frame ``S`` is the first correlated sample. Because ``S`` is at
least 128 frames after the start, the rewind and up to four word fetches end
long before the fill begins.

Commit and merge
~~~~~~~~~~~~~~~~

``ARM`` is sampled in the read stage. When that sample turns out to be the
last of its integration (stage 4), the lane reads the update group and, in
stage 5, takes ``INT_LEN``, ``SPACING``, loop modes and configuration, and
each rate whose load bit is set, advancing that generation count. The
advance from the last sample has already used the old rate (stage 2), and
the tap offset for the first sample of the new integration uses the new
rate and spacing. ``ARM`` clears in stage 5.

An update from ``olt_loop`` is written into the lane's 12-entry pending
store in the cycle it arrives and merges in the channel's next read stage.
Stage 1 takes lock and C/N0 and each rate whose apply bit is set and whose
generation count matches. The merged rates drive the advance of that sample,
while its taps still use the stored offset. A commit in the same pass then
overwrites a loaded rate. The merge probe and the latency maximum are fed
from stage 2.

Dump queue
~~~~~~~~~~

A dumping channel writes its ``olt_dump_t`` (584 bits) into its own entry
of the lane's dump store, two banks of 12 x 292 bits. In the same cycle the
queue pushes one order entry, the slot and a mask of the lanes that dumped,
into a 96-entry FIFO. The output side reads the head entry, serves its lanes
from the lowest up and presents one dump at a time on ``dump_valid_o``.
Dumps therefore leave in order of frame, slot and lane. Each channel has
one entry, so the queue holds at most 96 dumps and tracking never waits. A
channel that dumps again before its previous dump has left the queue loses
the new dump (``overflow_a``). This needs integrations shorter than the
queue's worst drain time of 96 x 8 cycles (64 frames), far below a code
period.

Measurement latch
~~~~~~~~~~~~~~~~~

In the first cycle of an epoch frame, the latch takes the epoch when it is
free, or when ``meas_release_i`` frees it in that cycle. Otherwise the epoch
is dropped, the drop count advances and ``epoch_drop_o`` pulses. Every epoch
advances the sequence number. A taken epoch enables the entry write of every
lane for the twelve slots of that frame. Each lane writes its entry in stage
2 from the stage-1 values of the sample, and ``meas_valid_o`` rises after
slot 11 has been written. ``olt_dma`` reads an entry one cycle after
``meas_rd_en_i``. An assertion checks that every entry of a record was
written in its epoch frame (``entry_one_sample_a``).

Registers and hand-off
~~~~~~~~~~~~~~~~~~~~~~

``olt_ctx`` answers an access one cycle after it sees the request, or later
for descriptor words while a lane uses the shadow port. ``olt_regs``
completes the APB transfer with ``PREADY`` in the cycle after that answer.
A ``CH_CTRL`` write travels through three event registers, so ``GO``,
``ARM`` and a stop reach a read stage exactly ``CtrlLatency`` cycles after
``PREADY``. While an event is on its way, descriptor accesses wait, so
their ``ARM`` and idle checks see it. The channel registers at 0x600 always
answer in the second access cycle. Descriptor words of a channel whose start
is being taken (stages 0 to 6) also wait, so a read after the start returns
the ``START_COUNT`` it wrote back.

The shadow RAMs have no reset, so after reset ``olt_shadow`` writes zero into
every descriptor word, one slot of all words per cycle, and descriptor
accesses and hand-offs wait the 12 cycles this takes.

The hand-off port copies the free set (pooled, idle, no ``GO`` pending) into
a register, picks the lowest channel in the next cycle, and writes all 23
descriptor words in the third, together with clearing the pool bit. ``done``
follows one cycle later and the channel's ``GO`` reaches its read stage
``CtrlLatency`` cycles after ``done``.

The tracking soft reset kills every pipeline stage for twelve cycles, sets
every channel idle, clears ``GO``, stop and ``ARM`` flags and pending
updates, flushes the dump queue and releases the measurement latch.
Descriptors, ``CH_POOL``, ``CH_LATE``, ``LATENCY_MAX``, the sequence number
and the drop count keep their values. Code word responses that arrive
afterwards are absorbed.

Decisions where the specification is open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Behaviour
   * - ``GO``, the state field and ``CH_ACTIVE`` after a ``GO`` write
     - Follow the write at once: a start on its way reads as waiting and a
       stop on its way as idle; a refused late start clears them
   * - ``GO`` written 0 before the start is taken
     - Cancels the start; no late check and no ``CH_LATE``
   * - ``GO`` written 1 while a stop is on its way
     - Starts the channel again at the first read stage after the stop
   * - ``ARM`` while a stop is on its way
     - Refused, as on an idle channel
   * - Start-group write after ``GO``, before the state reads waiting
     - Taken by that start or not; the order is free
   * - ``ARM`` while a start is pending
     - Accepted, and commits at the first boundary after the start
   * - LFSR with 0 or more than 14 stages
     - Outputs 0
   * - Update for an idle channel, or one stopping in that slot
     - Discarded without a merge, no probe event
   * - ``LATENCY_MAX``
     - Taken at merges of the first update after each dump, 16 bits; a
       latency seen in the cycle of a read starts the new maximum
   * - ``merge_probe`` with several lanes merging in one cycle
     - Events leave one per cycle, lowest lane first, with the merge frame's
       count
   * - Epoch decision
     - In the epoch frame's slot 0 read stage; a release in that cycle
       frees the latch in time

Correlator widths and quantization loss
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The widths follow the quantization-loss method of the dissertation on an
area- and energy-efficient digital GNSS receiver, chapter 3 (analytical
correlator quantization loss): the losses of the sample quantizer and of the
baseband mixer are found separately at low signal-to-noise ratio and added.
The dissertation tabulates the sample quantizer loss for mid-riser
quantizers (0.16 dB at 3 bits) and the mixer loss only as a curve, so
``dv/scripts/quant_loss.py`` computes both for this design's levels.

.. list-table:: Correlator quantization loss (``python3 dv/scripts/quant_loss.py``)
   :header-rows: 1
   :widths: 50 20 30

   * - Stage
     - Loss
     - Condition
   * - Sample, -3 to 3 (7 levels)
     - 0.208 dB
     - Threshold step 0.651 sigma
   * - Carrier table, 8 phases, levels 1 and 2
     - 0.246 dB
     - Carrier phase uniform
   * - Correlator in all
     - 0.455 dB
     -

Every row of the table has the magnitude square root of 5, so the mixer
scales the noise equally in every octant and its loss comes from the
45-degree phase steps and the 4.1-degree offset of each step's centre
alone. The wiped-off sample is at most 9 in magnitude, so 800,000 samples
(20 ms) reach 7,200,000 and stay below the 24-bit limit of 8,388,607. The
code replica and the accumulators add no loss.

Debug bench
~~~~~~~~~~~

``dv/unit/track/run.sh`` builds ``olt_ctx`` with a bench that drives frames,
register accesses, a code SRAM with random grants, a loop engine stand-in
and a measurement reader, and compares every dump, measurement entry and
merge probe event with a channel model in the bench. The directed sequence
covers LFSR and memory codes with secondary codes, BOC, all spacings, five
lanes dumping in one cycle, a commit, stop and automatic restart, a late
start, hand-off, an epoch drop, ``LATENCY_MAX`` and the soft reset. The
stress sequence starts all 96 channels on one sample with a loop stand-in
that accepts one dump every 8 cycles and answers 150 cycles later.

.. list-table:: Debug bench results (``dv/unit/track/run.sh``, seed 1)
   :header-rows: 1
   :widths: 30 70

   * - Sequence
     - Result
   * - Directed
     - 831 checks passed, 0 failed: 107 dumps, 106 merges, 3 records, 1
       drop
   * - Stress
     - 3,023 checks passed, 0 failed: 313 dumps; ``LATENCY_MAX`` 77
       frames (924 cycles)

The channel model in the bench was written from the interface specification
by the designer of the RTL, so it is not an independent reference.
