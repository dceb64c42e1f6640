Storage
-------

Every store of more than 4,096 bits, with the copies of all lanes counted
together, is a RAM macro behind a wrapper unless it is read and written in
every cycle. The lane contexts are the only such stores and stay in flops.
The wrappers ``olt_ram_1p`` and ``olt_ram_1r1w`` take a ``Macro`` parameter
that the instance sets when the store as a whole passes the limit, so a
per-lane copy of 12 entries still maps to a macro. The synthesis build
(``OLT_ASAP7_MACROS``) tiles one-port arrays from ``fakeram7`` macros and
one-read one-write arrays from ``fakeregfile`` macros. Simulation uses the
behavioural arrays, which read the old word when a read and a write meet.

.. list-table:: Stores of the block
   :header-rows: 1
   :widths: 22 16 10 52

   * - Store
     - Size
     - Ports
     - Use
   * - Code SRAM
     - 16,384 x 32
     - 1
     - Memory and secondary codes, lanes, acquisition and APB
   * - Snapshot SRAM
     - 5,120 x 32
     - 1
     - Acquisition capture and replay
   * - DMA staging
     - 256 x 256
     - 1
     - Dump and measurement records for the AXI write path
   * - Loop state
     - 96 x 512
     - 1
     - Integrators and detector state of ``olt_loop``
   * - Shadow descriptors
     - 2 x 48 x 768
     - 1 each
     - Descriptor rows, lanes 0 to 3 and lanes 4 to 7
   * - Armed fields
     - 8 x 12 x 80
     - 1R1W each
     - Boundary fields of an armed channel
   * - Loop configuration
     - 288 x 213
     - 1R1W
     - Three entries a channel in ``olt_loop``
   * - Dump queue
     - 8 x 12 x 396
     - 1 each
     - One store per lane, one entry per slot
   * - Measurement latch
     - 8 x 12 x 256
     - 1 each
     - One store per lane, one entry per slot
   * - Code word buffers
     - 16 x 24 x 32
     - 1R1W each
     - Current and next 32-chip primary and secondary words of a lane
   * - Non-coherent sums
     - 4 x 256 x 25
     - 1R1W each
     - One bank per drain pipeline of ``olt_acq``, two ``fakeregfile_128x64``
       each
   * - Lane contexts
     - 8 x 12 x 831
     - flops
     - Seven banks a lane, read and written in every cycle

Shadow descriptors
~~~~~~~~~~~~~~~~~~

A channel's 24 descriptor words are one row of 768 bits. Lanes 0 to 3 use
bank 0 and lanes 4 to 7 bank 1, each a one-port RAM of 48 rows. A row is
read or written whole in one cycle. A register write of one word is a
read-modify-write: the row is read, the word is merged with its reserved bits
cleared, and the row is written back. The bank's port does nothing else
between the read and the write, so the merge never loses a concurrent
change. After reset every row is written with zeros, one row of each bank
per cycle, so descriptor accesses and hand-offs wait 48 cycles.

Each bank's port serves, by fixed priority:

1. ``START_COUNT`` write-back of a lane (read-modify-write)
2. hand-off row write
3. register access (read, read-modify-write, or the ``ARM`` fetch)
4. start fetch

A register access is started only in a cycle where no start fetch has waited
for more than one register access, so neither starves. Write-backs are at
most one per start and hand-offs one per search, so a register access waits
at most 4 write-backs (12 cycles), one hand-off and one start fetch, 16
cycles in all.

Start
~~~~~

``GO`` is taken by the channel's read stage exactly as before, and the
channel reads waiting from that read stage on. Only the start's fields are
now loaded afterwards. The take sets the channel's fetch request and records
``S0``, the take frame's count plus 128, in the context. Each lane has one
staging register. A fetch engine per bank picks a lane of its bank whose
staging register is free and that has a request, takes that lane's lowest
requesting slot, reads the row, and fills the staging register with every
field that the lane uses from both groups (about 420 bits) and a new loop
configuration selector. In the same cycle it writes the row's loop
configuration into ``olt_loop`` (see below). A hand-off never writes a
staging register, so a staged start is never overwritten. The channel's next read stage
consumes the staging register and loads the fields into the context.

At that load the start sample ``S`` is ``START_COUNT`` with
``START_AT_COUNT`` set and ``S0`` otherwise. With ``START_AT_COUNT`` set and
``START_COUNT`` below ``S0`` the start is refused: the channel returns to
idle, ``CH_LATE`` is set and ``late_start_o`` pulses. A start whose
``INT_LEN x L`` is below 20, with the loaded fields or with the ``INT_LEN``
of an ``ARM`` accepted before the load, is refused in the same way and sets
``CH_REFUSED``. Otherwise the lane raises a write-back request with the slot
and ``S`` when it computed ``S``, and rewinds and fills as before. A channel
has no rewind, fill or code word request before its load.

A lane's staging register is consumed at most 12 cycles after it was filled,
so with all twelve channels of a lane taking ``GO`` in one frame the last
one loads about 12 frames after its take. Its rewind (21 frames), up to four
memory-code word fetches (at most 512 cycles, 43 frames) and fill (43
frames) then end 119 frames after the take, inside the 128-frame lead. A
hand-off writes the row and sets the channel's ``GO`` as a register write
would, and its start is fetched the same way.

The interface changes as follows. The state field reads waiting from the
take, and a refused late or short start returns it to idle at the load, at
most 200 cycles after the take. A start-group or update-group write that
completes before the load may be taken by the start; the order is free.
``START_COUNT`` reads ``S`` at most 200 cycles after the take.

Arm and commit
~~~~~~~~~~~~~~

A ``CH_CTRL`` write that sets ``ARM`` on a waiting or active channel whose
``ARM`` is clear reads the channel's row and writes the boundary fields into
the lane's armed store before it is answered: both rates with their load
bits, ``INT_LEN``, ``SPACING``, both loop modes and the new loop
configuration selector (80 bits). The armed store is a 1R1W RAM of 12
entries per lane (7,680 bits in all, so a macro). Before the armed store is
written, the ``INT_LEN`` of the row is checked against a two-bit class of
the running ``L`` that the load recorded, and a short one refuses the write.
An ``ARM`` accepted before the load leaves a two-bit class of its
``INT_LEN`` for the load to check instead. The same fetch writes the loop
configuration into ``olt_loop``. ``ARM`` then reaches the read stage
``CtrlLatency`` cycles after the write completes, exactly as before, and the
read stage of an integration's last sample samples it as before. On a commit
the lane reads the armed store in the stage that decides the boundary and
applies the fields in the next. The commit never reads the shadow, so a
descriptor write that lands in the boundary cycle cannot reach it: an
update-group write to an armed channel is refused, and one to an unarmed
channel waits for its own ``ARM``. Writing ``ARM`` while it is already set
fetches nothing. An assertion checks that a commit reads an armed entry that
was written after the channel's last commit or start (``field_arrived_a``),
and that a load consumes a staging register filled for its own channel.

Loop configuration
~~~~~~~~~~~~~~~~~~

The 213 bits of loop gains, thresholds and ``CODE_MS`` do not pass through
the lane.
``olt_loop`` keeps three entries per channel in a 1R1W RAM of 288 words, and
each dump carries a two-bit selector that names the entry its integration ran
under. Every start fetch and ``ARM`` fetch writes the configuration from the
row into an entry that is in use neither by the channel's current
integration nor by a dump of the channel that is still in the queue (each
channel has at most one), and hands the new selector to the lane with the
staging register or the armed store. ``olt_ctx`` keeps the selector of each
channel's current integration, and the dump queue the selector of each
queued dump, so the choice is a small table per channel. A fetch happens only
on an idle channel (``GO``) or on one whose ``ARM`` is clear, so no third
entry can be waiting to commit, and three entries always leave one free. A
start runs under its own entry from the first sample, and a commit switches
the selector at the boundary, so the dump that ends the old integration still
names the old entry.

Only one fetch in the whole engine writes the configuration in a cycle: the
start fetch engines of both banks and the ``ARM`` fetch of the register port
share one grant, so the RAM's write port never sees two writes.

``olt_loop`` reads the configuration entry in the cycle after it accepts a
dump, and the dump queue reports the channel's dump as queued until then, so
a fetch can never overwrite the entry between the accept and the read. When
the dump is the last one before a commit (flag ``commit``), ``olt_loop``
reports the channel on ``commit_taken``. ``olt_ctx`` keeps a commit-waiting
bit per channel, set by the lane's commit and cleared by a stop, and clears
``ARM`` on ``commit_taken`` only while that bit is set. A ``commit_taken``
of a channel stopped and restarted in the meantime is therefore ignored.
``ARM`` reads zero when both the lane and the loop engine have the new
configuration, at most 800 cycles after the boundary's read stage (96 queued
dumps at 8 cycles each). The lane commits once per armed entry, because the
lane's armed flag clears at the boundary while ``ARM`` stays set until
``commit_taken``.

Dump queue
~~~~~~~~~~

A dump entry carries only what ``olt_loop`` uses: the sample count, the ten
correlations and the saturation flag, both generation counts and rates,
``INT_LEN``, the discriminator type, both loop modes, the configuration
selector, the ``commit`` flag and the first bit (396 bits). Each lane
writes its dumps into its own one-port store of 12 entries (two
``fakeram7_64x256``), one slot per cycle, in the stage that decides the
dump. A 96-entry order FIFO of slot and lane mask (12 bits a row, flops)
records the order as before.

The output side reads the head's lowest remaining lane at that slot and
presents the entry one cycle later. A lane write has priority over a read of
the same store, and a read that meets one is repeated in the next cycle. A
lane writes in at most 12 consecutive cycles of a frame, so a read waits at
most 12 cycles, and all 96 channels dumping in one sample leave the queue
within 96 x 8 + 12 cycles. The latency budget becomes 12 (dump window) + 12
(write stall) + 95 x 8 + 150 + 12 + 12 = 958 cycles of 1,200.

Measurement latch
~~~~~~~~~~~~~~~~~

Each lane writes its 256-bit measurement entries into its own one-port
store of 12 entries (one ``fakeram7_64x256``) in the epoch frame, one slot
per cycle. ``olt_dma``
reads one entry a cycle while the latch is held. The latch is taken at the start
of the epoch frame for the drop decision, but ``meas_valid`` rises only after
the last lane has written slot 11, and ``olt_dma`` reads only after that, so
a read never meets a write. The header (count, sequence number, dropped count and valid mask)
stays in flops.

Pending updates
~~~~~~~~~~~~~~~

``olt_loop`` sends updates at least 8 cycles apart, which is a stated rule
of its output with an assertion, and an update merges at the channel's next
read stage, at most 12 cycles after it arrives, so a lane holds at most two
pending updates at once. Each lane keeps a two-entry
pending buffer with slot tags in flops instead of a 12-entry store, and an
assertion checks that it never overflows.

An update merges only into an active channel. Lock and C/N0 of an update
that meets a waiting channel are dropped with its rates. A channel restarted
after a stop is waiting for at least 128 frames (1,536 cycles) after the
take, longer than any update of its previous run can take to arrive, so a
stale update never sets the lock flags or C/N0 of the new run. The
interface's row for an update that arrives for a stopped or restarted channel
says so.

Lane pipeline
~~~~~~~~~~~~~

Stage registers carry only the fields their stage and the later stages use.
Each context bank is addressed so that its word arrives in the stage that
uses it: the accumulators are read for the accumulate stage, the signal
configuration for the generator stage. A bank read two stages later than its
slot's read stage is still written back before that slot's next read, which
an assertion checks for every bank. ``olt_lane`` is split into the context
and pipeline control, the start and commit logic, and the dump and
measurement outputs.

Clock gating
~~~~~~~~~~~~

``olt_clk_gate`` is a latch-and-AND in simulation and the ASAP7 integrated
clock gate in synthesis. A lane's clock runs while any of its channels is
waiting or active, while an event, a fetch request, a staging register, an
armed-store write, a pending update or a code word response is on its way to
it, in the frame before and the frame of a taken measurement epoch, so that
every lane writes its twelve entries (invalid where idle), and for one frame
after the last of these ends, so that its last write-backs finish. The dump
queue and measurement latch stores and their read ports are in ``olt_ctx`` on
the ungated clock. The acquisition cell array and replay path run from the
acquisition start until the last drain has been taken by ``olt_peak``.
``olt_peak`` and the snapshot banks and read side of ``olt_acqbuf`` stop
between searches, and the dump staging, measurement source and AXI write
manager of ``olt_dma`` stop while both rings are idle, and the filter of
a notch section stops while it is disabled and holds no feedback (see the
acquisition, DMA and front end sections). A register that must change while its unit is gated is
never behind the gate.
