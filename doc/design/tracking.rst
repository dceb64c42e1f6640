Tracking engine
---------------

The tracking engine (``olt_ctx``) holds the 96 channels in eight lanes
(``olt_lane``) of twelve slots. Each lane owns one code generator
(``olt_code``) and one carrier and correlator datapath (``olt_corr``), and
processes one channel per cycle: the channel of slot ``s`` is read in the
cycle where ``slot_i`` equals ``s``, advanced by one sample and written back
before its next read twelve cycles later. All lanes work on the same slot in
the same cycle, so every channel sees frame ``n`` within one 12-cycle window.
Beside the lanes, ``olt_ctx_shared`` holds the logic that all lanes share:
the soft reset, the frame line, the shadow descriptors (``olt_shadow``), the
start and ``ARM`` fetches (``olt_fetch``), the channel control flags, the
dump queue (``olt_dump_queue``), the measurement latch (``olt_meas_latch``),
the hand-off port (``olt_handoff``) and the latency monitor
(``olt_merge_monitor``). ``olt_ctx`` itself contains only the lane
instances, ``olt_ctx_shared``, the wiring between them and the lane lockstep
assertion, so that the lanes and the shared logic can be laid out apart.

.. list-table:: Tracking engine files
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``olt_ctx.sv``
     - Lane instances, ``olt_ctx_shared`` and their wiring
   * - ``olt_ctx_shared.sv``
     - Soft reset, frame line, measurement enable, slot choice of the lane
       control bits, loop update routing and the instances of the shared
       blocks below
   * - ``olt_ctx_csr.sv``
     - Register decode, the register access state machine and the
       short-integration check of an ``ARM`` write
   * - ``olt_ctx_flags.sv``
     - Channel flags (``GO``, stop, ``ARM``, commit wait, pool, late,
       refused), the smallest ``INT_LEN`` of each running ``L``, the
       ``INT_LEN`` of each early ``ARM``,
       and control events on their way to the read stage
   * - ``olt_lane.sv``
     - State decode, merge, stage registers, boundary and commit, context
       of a running pass
   * - ``olt_lane_read.sv``
     - Lane clock gate, pending updates, read stage, stage 1 registers,
       channel state
   * - ``olt_lane_ctx.sv``
     - Context banks as two layout partitions, slot of each stage
   * - ``olt_lane_ctx_dyn.sv``
     - Per-sample state and tap offset banks, slot of each stage, their
       write-back enables and context hazard check
   * - ``olt_lane_ctx_acc.sv``
     - Signal, start count, accumulator and update banks, their write-back
       enables and context hazard check
   * - ``olt_lane_start.sv``
     - Armed store, start values from the staging register, late-start
       compare and short-integration check, boundary fields of a load or
       commit
   * - ``olt_lane_out.sv``
     - Dump record, measurement entry, merge and latency outputs
   * - ``olt_lane_check.sv``
     - Simulation checks of a lane: every sample correlated once per
       integration, NCO phases continuous
   * - ``olt_code.sv``
     - Code NCO, tap phases, chip history, LFSR and memory-code generator,
       code word buffers and fetch, tap offset multiplier
   * - ``olt_corr.sv``
     - Carrier NCO, cycle count, mixer, ten saturating accumulators
   * - ``olt_shadow.sv``
     - Descriptor rows in two one-port banks of 48 x 768 bits, the clear
       after reset and the port arbiter
   * - ``olt_fetch.sv``
     - Fetch requests, staging registers, ``ARM`` fetch, configuration
       entry choice and the ``cfg_write`` port
   * - ``olt_dump_queue.sv``
     - Per-lane dump stores and the dump order FIFO
   * - ``olt_meas_latch.sv``
     - Per-lane entry stores, header, drop decision
   * - ``olt_handoff.sv``
     - Choice of the pooled channel, its descriptor write and the hold on
       that channel until the write
   * - ``olt_merge_monitor.sv``
     - ``LATENCY_MAX`` and the ``merge_probe`` queue
   * - ``olt_bank_ram.sv``
     - Slot store split into 1R1W banks of at most 4,096 bits
   * - ``olt_track_pkg.sv``
     - Context records, descriptor word map, channel to lane and slot

Lane pipeline
~~~~~~~~~~~~~

The lane pipeline has ten stages. Stage 0 is the read stage. Each context
bank is addressed one stage before the stage that first uses its word, so
the accumulators arrive in the accumulate stage and the generator
configuration in the generator stage. The stage registers carry only the
fields that their stage and the later ones use. The last write-back is in
stage 9, so a slot is written back at most nine cycles after its read and
three cycles before its next one. No stage holds more than one wide add or
compare in series.

.. list-table:: Lane stages
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 0
     - Read the ``dyn``, ``sel`` and ``offset`` banks and the pending
       update. Sample ``GO``, ``ARM`` and the stop flag of the slot, consume
       the staging register, take the frame's samples and the measurement
       enable.
   * - 1
     - Decode the channel state (running, correlating, rewinding, filling).
       Merge the pending update. Select the band. Form the four outer tap
       phases ``frac + (2 - t) d r`` (one 40-bit add each, in parallel). Look
       up the carrier table and mix. Form the measurement entry. Read the
       ``start`` bank.
   * - 2
     - Pick each tap's chip from the 43-chip history and apply BOC. Add the
       code rate to the fraction and the carrier rate to the phase. Compare
       ``count + 43`` with the start sample to begin the fill. Read the
       current code words. Write the measurement entry. Read the ``gen`` and
       ``acc`` banks.
   * - 3
     - Accumulate the five taps into the ten accumulators with
       saturation. Step the carrier cycle count. Advance the prompt chip and
       detect the code epoch. Run one generator step (fill or tracking) or
       one rewind step. Read the ``upd`` bank.
   * - 4
     - Count the epoch and decide the integration boundary. Decide the
       commit and read the armed store. Raise word fetch needs and pick one
       request.
   * - 5
     - Write the dump. Write back the accumulators. Apply the commit or the
       load values. Push the code word request. Compare the start sample,
       first half, and test ``INT_LEN x L`` of the loaded fields.
   * - 6
     - Finish the late-start compare and the short check. Write back the per-sample state, the
       signal, start and update configuration and the channel state. Raise
       the ``START_COUNT`` write-back. Start the tap offset multiply.
   * - 7, 8
     - Tap offset ``d x r``: three pairs, then two sums
   * - 9
     - Write back the tap offset

Context layout
~~~~~~~~~~~~~~

A channel's context is 831 bits in seven records. Each record is one bank
per lane, a ``olt_ram_1r1w`` of 12 words behind ``olt_bank_ram``, so the
engine has 56 context banks. The widest bank is 12 x 341 = 4,092 bits.
``olt_bank_ram`` keeps its enables off for an address past its depth, which
only flops that have not yet seen reset can present, and asserts that this
never happens after reset.

.. list-table:: Context banks
   :header-rows: 1
   :widths: 12 8 8 16 56

   * - Bank
     - Bits
     - Read
     - Written
     - Fields
   * - ``dyn``
     - 341
     - stage 0
     - stage 6
     - Carrier phase, rate and cycle count; prompt chip, fraction, code
       rate, epoch count and secondary index; lock and C/N0; low 16 bits of
       the last dump's sample count and an awaiting-update bit; generator
       chip, secondary index, count of periods before the start period and
       both LFSR states; the 43-chip history;
       fetch needs; rewind and fill counters
   * - ``sel``
     - 3
     - stage 0
     - stage 6, load
     - Band, BOC, discriminator
   * - ``offset``
     - 38
     - stage 0
     - stage 9
     - Tap offset ``d x r`` for the next sample
   * - ``start``
     - 64
     - stage 1
     - stage 6, take and load
     - ``S0`` from the take, then the start sample ``S``
   * - ``gen``
     - 129
     - stage 2
     - stage 6, load
     - Code source, memory and secondary slots, code and secondary lengths,
       LFSR taps, stages, initial states and reset chips
   * - ``acc``
     - 242
     - stage 2
     - stage 5
     - Ten 24-bit accumulators, the saturation flag and the first bit (set
       by a load, cleared by a dump)
   * - ``upd``
     - 15
     - stage 3
     - stage 6, load and commit
     - ``INT_LEN``, ``SPACING``, loop modes, configuration selector

The channel state (idle, waiting, active), a starting bit and both
generation counts are flops per channel, because the register port reads
them at any time and the generation counts must be zero after reset. A bank
is open for a slot from its read until the stage that writes it back, and
a concurrent assertion checks for every bank that no slot is read while it
is open (``read_after_writeback_a``).

Lane clock
~~~~~~~~~~

Each lane runs its pipeline from stage 2 on, its context banks and its code
and carrier datapaths from its own clock, gated by ``olt_clk_gate``. The
clock runs from the cycle after any of these holds, and for one frame (12
cycles) after the last of them ends, so that the last pass finishes its
write-backs:

- a channel of the lane is waiting, active or starting
- ``GO`` or a stop is presented at the read stage, or the staging register
  of the lane is filled
- the armed store or the pending buffer is written, or the pending buffer
  holds an update
- a code word request is queued or its response is outstanding
- the measurement enable of a taken epoch frame is high, so that every lane
  writes its 12 entries
- the tracking soft reset is active

The enable is a flop in ``olt_lane_read``, set from these terms one cycle
ahead, and the same flop drives the gates of ``olt_lane_core``,
``olt_lane_ctx_dyn`` and ``olt_lane_ctx_acc``, so the three gated clocks have
the same edges. Because the gate opens a cycle after the event that wakes
it, every register that an event writes in its own cycle runs on the free
clock: the stage 1 registers of the read stage, the pending buffer and the
armed store. The context banks read at stage 0 on the gated clock, which is
open whenever the channel of the pass is busy, and the read of an idle
channel's pass is used for nothing. The channel state, starting bits,
generation counts, the hold counter and the slot of every stage also stay on
the free clock. The slot line keeps every lane's dump, measurement and merge
slot equal to the others', which ``olt_ctx_shared``, the dump queue and the
measurement latch rely on.

After the hold only idle passes are in flight, and the last edge before the
gate closes clears the stage valid flags, so a lane reopens with no pass in
flight and its stopped stage registers hold nothing that reads or writes a
bank or raises an output. This holds also while the time base is stopped
and the slot line stands at slot 0. The hazard tracking of
``read_after_writeback_a`` runs on the free clock and forgets every pass
while the gate is closed. The dump queue and the measurement latch are in
``olt_ctx_shared`` and run from the free clock.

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
two for the secondary code, each with a pointer and valid bits in flops.
Every lane keeps its primary and its secondary words in one 24 x 32
one-read one-write RAM each (``olt_ram_1r1w`` with ``Macro`` set, one
``fakeregfile_32x46`` in the synthesis build), 16 RAMs and 12,288 bits in
all. The word is read in stage 2 for the generator step of stage 3, and a
response is written in the cycle it arrives. When the generator enters a new word, the pointer
flips and the word after it is requested into the buffer just left. A
channel has at most one request queued or outstanding, which is tagged with
its slot, so responses need no order beyond the port's own. A restart while
a request is outstanding marks it stale and its response is dropped. Codes
of at most 32 chips, and secondary codes of at most 32 bits while the index
is below ``SEC_LEN``, stay in one word and are never fetched again. An
index at or above ``SEC_LEN`` runs on through the words to 1,023, so its
words are fetched as it enters them. Assertions flag a word that is not in its
buffer when the generator reads it (``primary_word_late_a``,
``secondary_word_late_a``).

Start and fill
~~~~~~~~~~~~~~

A start has two steps in the lane. The read stage that takes ``GO`` (the
take) only marks the channel as starting and writes ``S0``, the take
frame's count plus 128, into the ``start`` bank.
The take also raises the channel's fetch request in ``olt_fetch``. The
fetch engine of the channel's shadow bank picks the lowest lane of the bank
whose staging register is free and that has a request, takes that lane's
lowest requesting slot and reads the row. In the next cycle it fills the
lane's staging register (``olt_stage_t``) with the start group and the
update group, chooses a loop configuration entry and writes the row's loop
configuration into ``olt_loop`` on ``cfg_write``. The channel's next read
stage consumes the staging register (``stage_take``) and loads the fields
(the load). The lane reads the fields in stage 5 of the load, so a consumed
staging register keeps them for ten cycles and is refilled only after
that.

At the load the start sample ``S`` is ``START_COUNT`` with
``START_AT_COUNT`` set and ``S0`` otherwise. With ``START_AT_COUNT`` set and
``START_COUNT`` below ``S0`` the start is refused in stage 6: the channel
returns to idle, ``CH_LATE`` is set and ``late_start_o`` pulses. Otherwise
the channel becomes waiting, takes every field of both groups, advances
both generation counts, and stage 6 raises the ``START_COUNT`` write-back
when it computed ``S``. ``olt_shadow`` keeps one write-back per lane and
serves it as a read-modify-write, so the lane never waits. A channel has no
rewind, fill or code word request before its load.

The load also applies the short-integration rule (``MinIntChips``, 20
chips). Only ``L`` of 1 to 19 can make an ``INT_LEN`` of 1 or more short, so
stage 5 turns ``L`` into the smallest ``INT_LEN`` it allows (20 for ``L`` of
1, 10 for 2, down to 2 for 10 to 19 and 1 for 20 or more, from a constant
table), and a 5-bit compare with ``INT_LEN`` (0 taken as 1) gives the
result, with no multiplier. ``L`` of 0 is always short. Stage 6 applies the
same compare to the ``INT_LEN`` of an ``ARM`` accepted before the load,
which ``olt_ctx_flags`` holds per channel. A short start is refused like a late one: the channel returns to
idle, ``ARM`` clears, ``CH_REFUSED`` is set and ``refused_o`` pulses into
``IRQ_STATUS.REFUSED``. A start that is late and short sets both bits. An
accepted load records the smallest ``INT_LEN`` of its ``L`` in
``olt_ctx_flags`` (5 bits per channel) for the ``ARM`` checks of the
running channel. Hand-off starts load the same way.

A stop taken between the take and the load clears the fetch request. A
staging register that was already filled is consumed at the channel's next
read stage and dropped, which is also the read stage that takes a new
``GO``, so a stale fill never reaches a later start.

While waiting, the channel first steps its generator chip and secondary
index back by 21 chips, one per frame, to reach the chip whose LFSR states
the descriptor gives. It then raises its fetch needs. In frame ``S - 43``
the fill starts: 43 generator steps, one per frame from ``S - 43`` to
``S - 1``, shift chips ``START_CHIP - 21`` to ``START_CHIP + 21`` into the
history. Frame ``S`` is the first correlated sample.

The rewind counts the code periods it steps back across. An index at or
above ``SEC_LEN`` and index 0 both step back to ``SEC_LEN - 1``, so the
fill cannot find the start period's index by stepping forward. At each
period it enters, it takes ``START_SEC`` less the periods still to go
while that count is at most ``START_SEC``, and the forward step only in
the earlier periods that the rewind reached by wrapping. When the start
period's index is at or above ``SEC_LEN``, the fill counts up through
``SEC_LEN`` into the following words, so the word after the current one
is fetched at the end of the rewind and whenever the fill enters a word. Because ``S`` is at
least 128 frames after the start, the rewind and up to four word fetches end
long before the fill begins.

Commit and merge
~~~~~~~~~~~~~~~~

A ``CH_CTRL`` write that sets ``ARM`` on a waiting or active channel whose
``ARM`` is clear reads the channel's row before it is answered. In the
cycle after the read, ``olt_fetch`` writes the boundary fields
(``olt_armed_t``: both rates with their load bits, ``INT_LEN``,
``SPACING``, both loop modes and the new configuration selector) into the
lane's armed store and the loop configuration into ``olt_loop``. The
control event then leaves as for any ``CH_CTRL`` write, so ``ARM`` reaches
the read stage ``CtrlLatency`` cycles after ``PREADY``.

In that cycle, and before anything is written, ``olt_ctx_csr`` reads the
row's ``INT_LEN``. On a channel that has loaded, the write is refused with
``pslverr_o`` when it is below the smallest ``INT_LEN`` recorded for the
running ``L``. On a channel that has not loaded, the write is accepted and
its ``INT_LEN`` goes into the early ``ARM`` record, which the load reads in stage 6 and which clears at the load, at a
stop and at a ``GO`` written as zero. A load in stage 6 in the cycle of the
check is not in the flags yet, so the check takes that load's outcome and
smallest ``INT_LEN`` from the lane. An ``ARM`` whose channel goes idle before the
check (its start refused in that cycle or earlier) is refused as on an idle
channel. Every ``ARM`` is thus checked once, either at its write or at the
load.

The lane sees ``ARM`` only while the channel's commit-waiting bit is clear.
When the read-stage sample turns out to be the last of its integration
(stage 4), the lane reads the armed store and, in stage 5, takes
``INT_LEN``, ``SPACING``, the loop modes and the selector, and each rate
whose load bit is set, advancing that generation count. The dump that ends
the integration carries the old selector and the ``commit`` flag. The
commit sets the commit-waiting bit, and ``ARM`` clears when ``olt_loop``
reports that dump on ``commit_taken`` while the bit is set. A stop clears
both, so a ``commit_taken`` of an earlier run is ignored. The advance from
the last sample has already used the old rate (stage 2), and the tap offset
for the first sample of the new integration uses the new rate and spacing.

``olt_loop`` keeps three configuration entries per channel. ``olt_fetch``
tracks for every channel the entry of the running integration, the entry of
a staged start, the entry of an armed commit and the entry of a dump still
in the queue (held one cycle past its hand-over, while ``olt_loop`` reads
it), and each fetch writes the lowest entry that none of them names. A fetch
happens only on a channel whose old run is over or whose ``ARM`` is clear,
so at most two entries are named and one is always free. The start fetch
engines of both banks and the ``ARM`` fetch share one grant, so
``cfg_write`` carries at most one write per cycle.

An update from ``olt_loop`` is written into the lane's two-entry pending
buffer, tagged with its slot, in the cycle it arrives and merges in the
channel's next read stage. Updates arrive at least 8 cycles apart and wait
at most 12 cycles, so two entries suffice (``pending_overflow_a``). Only an
active channel merges: stage 1 takes lock and C/N0 and each rate whose apply
bit is set and whose generation count matches, and a waiting or idle
channel drops the whole update. The merged rates drive the advance of that sample,
while its taps still use the stored offset. A commit in the same pass then
overwrites a loaded rate. The merge probe and the latency maximum are fed
from stage 2.

Dump queue
~~~~~~~~~~

A dumping channel writes its ``olt_dump_t`` (396 bits) into its own entry
of the lane's dump store. Each lane has one store, a one-port RAM of 12
entries (``olt_ram_1p`` with ``Macro`` set, two ``fakeram7_64x256`` in the
synthesis build), and all lanes write on the same slot in a cycle. In the
same cycle the queue pushes one order entry, the slot and a mask of the
lanes that dumped, into a 96-entry FIFO in flops. A push into an empty FIFO
goes straight to the head register when it is free.

The output side reads the store of the head's lowest remaining lane at the
head's slot and presents the entry on ``dump_o`` one cycle later. It issues
a read only when the output is empty or taken in that cycle, so the store
holds the presented word while ``dump_ready_i`` is low. A lane write has
priority over a read of the same store, and the read is repeated in the
next cycle. A lane writes its store in at most 12 consecutive cycles, so a
read waits at most 12 cycles (``read_wait_a``). Dumps leave in order of
frame, slot and lane.

Each channel has one entry, so the queue holds at most 96 dumps and
tracking never waits. A channel that dumps again before its previous dump
has been read loses the new dump (``overflow_a``). This needs integrations
shorter than the queue's worst drain time of 96 x 8 + 12 cycles (65
frames), far below a code period.

Measurement latch
~~~~~~~~~~~~~~~~~

In the first cycle of an epoch frame, the latch takes the epoch when it is
free, or when ``meas_release_i`` frees it in that cycle. Otherwise the epoch
is dropped, the drop count advances and ``epoch_drop_o`` pulses. Every epoch
advances the sequence number. A taken epoch enables the entry write of every
lane for the twelve slots of that frame. Each lane writes its entry in stage
2 from the stage-1 values of the sample, and ``meas_valid_o`` rises after
slot 11 has been written. ``olt_dma`` reads an entry one cycle after
``meas_rd_en_i``.

Each lane keeps its 12 entries in a one-port RAM of 256-bit words
(``olt_ram_1p`` with ``Macro`` set, one ``fakeram7_64x256`` in the synthesis
build). The header (count, sequence number, dropped count and valid mask)
stays in flops. Entries are written only while the record fills and read
only while ``meas_valid_o`` is high, which rises after the last write, so
the two never meet on the port (``port_shared_a``). An assertion checks that every entry of a record was
written in its epoch frame (``entry_one_sample_a``).

Registers and hand-off
~~~~~~~~~~~~~~~~~~~~~~

``olt_ctx`` answers a register access one cycle after it sees the request,
or later for descriptor words, which go through the shadow port. In the
first cycle of an access ``olt_ctx_csr`` registers the decoded channel,
lane, slot and word and the refusal of a descriptor write. The shadow port,
the fetch and the flags see only these registers, so the APB address ends at
a flop inside the tracking engine and never reaches the staging registers in
the cycle it arrives.
``olt_regs`` completes the APB transfer with ``PREADY`` in the cycle after
that answer. A ``CH_CTRL`` write travels through three event registers, so
``GO``, ``ARM`` and a stop reach a read stage exactly ``CtrlLatency`` cycles
after ``PREADY``. While an event is on its way, descriptor accesses wait, so
their ``ARM`` and idle checks see it. The channel registers at 0x600 always
answer in the second access cycle.

A channel's 24 descriptor words are one row of 768 bits. Lanes 0 to 3 use
bank 0 and lanes 4 to 7 bank 1, each an ``olt_ram_1p`` macro of 48 rows. A
descriptor read reads the row and returns the word in the next cycle. A
word write reads the row and, in the next cycle, writes it back with the
word merged and its reserved bits cleared. The bank does nothing else
between the two, so the merge never loses a ``START_COUNT`` write-back.
After reset ``olt_shadow`` writes zeros into one row of each bank per cycle,
and descriptor accesses and hand-offs wait the 48 cycles this takes.

Each bank's port serves, by fixed priority:

.. list-table:: Shadow port priority
   :header-rows: 1
   :widths: 10 30 60

   * - Order
     - Request
     - Port cycles
   * - 1
     - ``START_COUNT`` write-back of a lane
     - 2 (read, merged write)
   * - 2
     - Hand-off row write
     - 1
   * - 3
     - Register read, word write or ``ARM`` fetch
     - 1, or 2 for a write
   * - 4
     - Start fetch
     - 1

A register access is started only in a cycle where the bank's start fetch
has not already waited for one register access, so neither starves. The
``ARM`` fetch and the start fetches of both banks need the configuration
grant as well, which goes to the ``ARM`` fetch first and to the banks in
turn. A register access waits at most for four write-backs, one hand-off
and one start fetch (11 cycles) on top of the control events, well inside
the 64-cycle stall bound (``access_bound_a``).

The hand-off port copies the free set (pooled, idle, no ``GO`` pending) into
a register, picks the lowest channel in the next cycle, and requests the
bank port for the row write in the third, together with clearing the pool
bit. ``done`` follows one cycle after the write and the channel's ``GO``
reaches its read stage ``CtrlLatency`` cycles after ``done``. From there the
start is taken and fetched as for a register ``GO``, and a hand-off never
writes a staging register.

From the cycle after the pick until the row write, ``olt_handoff`` holds the
chosen channel (``own_o`` with ``channel_o``, both from flops).
``olt_ctx_csr`` refuses a descriptor or ``CH_CTRL`` write to a channel that
is pooled or held, in the first cycle of the access and into the same
refusal register as before, so the added path is one 7-bit compare beside
the pool bit's multiplexer. An APB ``CH_POOL`` write that clears the chosen
bit after the take therefore cannot let a ``GO`` or a descriptor word in
before the hand-off's own. The take and pick cycles need no hold, because
the channel's pool bit is still set then and no access starts in the two
cycles after a ``CH_POOL`` write clears it. From the row write until ``GO``
is pending, the hand-off's control event makes descriptor accesses wait.
The hand-off proof states this window (see `Formal proofs`_).

The hold rests on one rule of the register port, which the hand-off proof
assumes: the request is low in the cycle after every ready
(``request_gap_a``). A ``CH_POOL`` write is answered in its second cycle,
so the next access starts at least three cycles after the write's first
cycle (``pool_write_gap_a`` in ``olt_ctx_csr``, proved as
``ho_pool_write_gap_a``). Without the gap a ``CH_POOL`` write that followed
the ready of a ``GO`` write at once would pool the channel a cycle before
its ``GO`` is pending, and a hand-off taking the pool then loads a channel
that APB has started. The proof without that gap fails ``ho_load_idle_a``.

The tracking soft reset kills every pipeline stage for twelve cycles, sets
every channel idle, clears ``GO``, stop, ``ARM`` and commit-waiting flags,
the early ``ARM`` records,
fetch requests, staging registers and pending updates,
and releases the measurement latch. The dump queue is not flushed. The kill
reaches ``srst_req_i`` in the cycle in which the write completes, and a
dump leaves the lane in stage 5 only if no kill cycle falls in stages 0 to
4, so a dump whose read stage is five or more cycles before the write's
completion reaches the queue and the loop engine. Its update later meets an
idle channel and is dropped. A load completes in stage 6 on the same terms,
so a load read six or more cycles before the completion sets its
``CH_LATE`` and ``CH_REFUSED`` bits and interrupt events, and its
``START_COUNT`` write-back is queued. Write-backs are not killed: the
shadow port keeps serving them through the reset, and the last of at most
four per bank is written at most 8 cycles after the completion, before the
reset ends (``count_after_kill_a``). A
read-modify-write already started on a shadow bank completes. Descriptors,
``CH_POOL``, ``CH_LATE``, ``CH_REFUSED``, ``LATENCY_MAX``, the sequence number and the drop
count keep their values. Code word responses that arrive afterwards are
absorbed.

Decisions where the specification is open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Behaviour
   * - ``GO``, the state field and ``CH_ACTIVE`` after a ``GO`` write
     - Follow the write at once: a start on its way reads as waiting and a
       stop on its way as idle; a refused late start clears them at its
       load. The state field after a ``GO`` written while a stop is on its
       way is the exception given below.
   * - ``GO`` written 0 before the start is taken
     - Cancels the start; no late check and no ``CH_LATE``
   * - ``GO`` written 1 while a stop is on its way
     - Starts the channel again at the first read stage after the stop.
       Until the stop's read stage the state field reads the lane's state
       from before the stop (active or waiting), not waiting.
   * - ``GO`` written 1 after the stop is taken, while the lane's state
       still reads active
     - ``olt_ctx_flags`` holds a stopping flag from the stop's take until
       the lane's state reads idle. The channel counts as idle for ``GO``
       writes and reads idle, or waiting once ``GO`` is set, so the write
       starts it at the next read stage
   * - ``ARM`` while a stop is on its way
     - Refused, as on an idle channel
   * - Start-group or update-group write after ``GO``, before the load
     - Taken by that start when it reaches the row before the start fetch
   * - ``ARM`` while a start is pending
     - Accepted, and commits at the first boundary after the start
   * - ``ARM`` whose check meets the load of its channel in the same cycle
     - Checked against the ``L`` of that load, and refused when the load is
       refused
   * - ``ARM`` accepted while waiting, on its way to the read stage when
       its start is refused
     - Dropped; the channel stays idle and ``GO`` reads 0
   * - LFSR with 0 or more than 14 stages
     - Outputs 0
   * - Update for an idle or waiting channel, or one stopping in that slot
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

Verification
~~~~~~~~~~~~

The tracking engine has no testbench of its own. The verification guide,
section "Tracking engine", lists the top-level tests that check it.
