DMA rings
---------

``olt_dma`` writes dump records and measurement records into their rings
through one AXI4 write manager. Each ring has its own state (indices, error,
drop counter, interrupt coalescing and soft reset) and its own record
source. The two sources share a burst scheduler, which hands out addresses
with the measurement ring first, and the write data follows the addresses in
order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``olt_dma``
     - Unit top level, dump record placement
   * - ``olt_dma_regs``
     - Ring registers at 0x200 and 0x240, access rules, read data
   * - ``olt_dma_ring``
     - One per ring: allocation and full check, record address, write
       response handling, publication, drop counter, interrupt coalescing,
       soft reset
   * - ``olt_dma_staging``
     - Staging RAM of 128 dump records and its read side
   * - ``olt_dma_meas``
     - Measurement record source: header, latch reads, burst splitting
   * - ``olt_dma_rows``
     - Two-row buffer that hands out 64-bit beats, one per source
   * - ``olt_dma_axi``
     - Address register, burst queue, write data register, responses

Staging RAM
~~~~~~~~~~~

A dump record is 512 bits, which fills two rows of the 256 x 256 staging RAM
(``olt_ram_1p``, mapped to ``fakeram7_256x256``). The RAM is written in even
cycles and read in odd cycles, so neither side ever waits for the other.

``olt_loop`` presents a record for one cycle. It is caught in a 512-bit hold
register and written as two rows in the next two write cycles. The hold
register is free again in the cycle of the second row write, so
``rec_ready`` is high when the RAM has room for one more record and the hold
register is empty or finishing. A record can therefore be taken every 4
cycles. A record offered within 3 cycles of the previous one sees
``rec_ready`` low and is dropped by ``olt_loop``. The occupancy count
includes the record in the hold register, so the RAM never overflows.

The read side fills a two-row buffer from which the write data register
takes one beat a cycle. A row lasts 4 beats and a read costs 2 cycles, so
the buffer keeps the write channel busy.

Record placement and drops
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ring keeps an allocation index next to ``WR_IDX``. It advances when a
record is given a slot, and ``WR_IDX`` follows it as records complete. The
full check uses the allocation index, so records in flight count as unread:
a record is dropped when ``(alloc + 1) mod SIZE`` equals ``RD_IDX``, when
the ring is disabled or halted, or when ``SIZE`` is below 2 (its reset value
is 0).

The decision is taken when a record reaches the head of its source. A dump
record at the head of the staging RAM is placed when the ring accepts it and
the scheduler grants its burst, or dropped at once if the ring does not
accept it. A dropped record is skipped by the read side without a RAM read,
at one record a cycle, so a full ring empties the staging RAM quickly and
tracking sees drops in ``DROP_COUNT`` rather than in ``LOOP_DROP_COUNT``. A
measurement record is placed or dropped when ``meas_valid`` rises, and a
dropped epoch releases the latch in the next cycle.

The record address ``BASE + idx x size`` is computed in a short pipeline
from the allocation index, so no running address has to be kept in step
with ``BASE`` and ``SIZE`` writes. A dump record is 64 bytes, which is a
shift. A measurement record is 49 blocks of 64 bytes, and 49 is formed as
32 + 16 + 1 with one add per stage. The address is valid 2 (dump) or 3
(measurement) cycles after the index, ``BASE`` or ``SIZE`` changes, and no
record is accepted or refused before that. The full check is registered in
two steps (the next index, then the compare with ``RD_IDX``), both of which
finish within that settle time.

A decision therefore uses ``RD_IDX`` as the register held it in the cycle
before. ``olt_dma_regs`` takes a write in the cycle it is offered and
answers in the next, and ``olt_regs`` raises ``pready_o`` one cycle after
that, so the register changes in the cycle before the transfer completes
and the full check follows it in the completion cycle. This is the rule of
the interface specification. The assertion ``room_rule_a`` in
``olt_dma_ring`` and the proof ``dma_room_rule_a`` check the unit's side of
it, and the unit test ``room_edge`` places measurement records around the
write. The rule depends on the single cycle that ``olt_regs`` adds, so a
change to the register file's response timing must move this check with it.

Within a measurement record the burst address steps
inside its 4 KB page, and the page number is incremented only on a carry
out of the page offset, to keep a 40-bit add out of the burst length path.

Burst scheduling
~~~~~~~~~~~~~~~~

The scheduler loads the address register whenever it is empty or being
accepted, and fewer than 8 bursts are in flight between grant and write
response. The measurement source wins whenever it has a burst to offer. It
offers one in every cycle of a record until the last burst is granted,
because its address does not depend on its data, so no dump burst is
granted between the first and last burst of a measurement record.

Every grant enters an 8-entry burst queue with its ring, length and a last
flag for the record's final burst. The write data register takes the beats
of the queue entry at the write pointer, from that entry's source, and only
after the entry's address has been accepted, so data is never ahead of its
address. Responses return in queue order, because every burst uses ID 0.

A dump record is one burst of 8 beats. A measurement record is 392 beats,
split into bursts of at most 16 beats that also stop at each 4 KB boundary.
Because ``BASE`` is 64-byte aligned and a measurement record is a whole
number of 64-byte blocks, every record starts on a block and its first burst
can be shorter than 16 beats.

Measurement record
~~~~~~~~~~~~~~~~~~

The record is built as 98 rows of 256 bits: two header rows taken straight
from ``meas_hdr`` and one row per latch entry. An entry is read with
``meas_rd_en`` only when the row buffer has room, so the latch is read as
fast as the write channel drains it. ``meas_release`` is pulsed in the cycle
after entry 95 has been captured, when no more than 9 beats of the record
are left to send. ``meas_valid`` is then ignored until it has been seen low, so a
held level is never taken as a second epoch.

Write responses and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~

A record is published (``WR_IDX`` advances) on the response to its last
burst, when none of its responses was an error and the ring is not halted.
The first SLVERR or DECERR halts the ring in the cycle of that response:
``STATUS`` takes ``ERROR``, ``HALTED`` and the response code, the error
interrupt is pulsed, and no further burst of that ring is granted. The
failed record is neither published nor counted. Records of the halted ring
that were already in flight complete on the bus and are counted in
``DROP_COUNT``, as are all records that reach the ring later. A measurement
record cut short by the halt waits for its outstanding responses, releases
the latch and is abandoned. The other ring is not affected.

Soft reset
~~~~~~~~~~

A ring soft reset sets ``srst_busy`` in the cycle after ``srst_req``. No
burst of that ring is granted from then on, and no response of that ring
publishes, counts or halts. The dump ring refuses new records with
``rec_ready`` low while it is busy. Once the ring has no burst in flight,
one cycle clears the indices, ``RD_IDX``, the error state and the interrupt
counters, empties the staging RAM (dump) or abandons the record and releases
the latch (measurement), and ``srst_busy`` falls in the next cycle.
``DROP_COUNT`` keeps its value. Register accesses to the ring are held while
it is busy, so the first access after the reset sees the cleared ring.

Clock gating
~~~~~~~~~~~~

The dump staging (RAM, hold register, decision flags and row buffer), the
measurement source and the AXI write manager run on ``engine_clk``, which
``olt_clk_gate`` stops while both rings are idle. The register file, both
ring state blocks (indices, full check, drop counters, interrupt
coalescing, soft reset) and the write and read cycle parity of the staging
RAM stay on the free-running clock, so register reads, the room check and
the interrupt timeout work while the engines are stopped, and the staging
RAM keeps its even and odd cycles.

The clock runs in the first cycle after reset, in any cycle with
``rec_valid``, ``meas_valid`` or ``BVALID`` high or a ring in soft reset,
and while the staging RAM, its row buffer or its read pipeline holds a
record, the measurement source is not idle (a record, a release pulse, or
``meas_valid`` not yet seen low) or a burst is between grant and response.
Each of these is taken from the cycle in which the engines act on it, so
the gate adds no cycle to any path and the ports see the same values in
every cycle as without it. The assertion ``engine_quiet_a`` checks on the
free-running clock that no record is taken, decided or read, no burst is
requested, granted or on the bus and no latch access is made while the
clock is stopped, and ``engine_state_held_a`` checks that the engines'
outputs hold. The unit test ``basic`` counts the edges of ``engine_clk`` over
2,000 idle cycles after its traffic and requires none.

Interrupt coalescing
~~~~~~~~~~~~~~~~~~~~

Each ring counts published records since its last interrupt. The interrupt
pulse is raised when that count reaches ``IRQ_COUNT`` (0 acts as 1), or
``IRQ_TIMEOUT`` cycles after the first of those records was published. The
timeout is a down-counter that is loaded while no record is pending, so it
starts with the oldest unnotified record, and either event clears the count.

Measurement record timing
~~~~~~~~~~~~~~~~~~~~~~~~~

The record must be in memory within 4,800 cycles of the epoch at 200 cycles
of write latency. In the worst case the burst queue is full of dump bursts
when ``meas_valid`` rises. Their 64 beats are sent first, and their
responses free the queue about 200 cycles later. From then on the
measurement ring holds the queue: 8 bursts of 16 beats take 128 cycles of
data and return after 200 cycles, so the 392 beats need about 3 rounds of
216 cycles, and the last response arrives about 200 cycles after the last
beat. That gives about 900 cycles.

The unit testbench measures the time from ``meas_valid`` rising to the
response of the record's last burst, at 200 cycles of write latency, with
dump records arriving throughout and, in two of the three trials, a backlog
of dump records in the staging RAM that fills the burst queue at the epoch.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Measurement record in memory after ``meas_valid`` rises, 200-cycle
       latency, worst of 3 trials
     - 4,800 cycles
     - 900 to 930 cycles (seeds 1 to 5)
     - ``make test-dma``

Unit testbench
~~~~~~~~~~~~~~

The testbench in ``dv/unit/dma`` is a Verilator C++ bench around a wrapper
that packs the record structs by field name. It models the memory with a
programmable write latency, random ``awready`` and ``wready``, and an error
response on one chosen address. In one test the memory raises each ready
only in a cycle in which the matching valid is high, as an AXI4 subordinate
may. Memory is updated when a burst's response is
sent, so a record published too early is read stale. A firmware model reads
``WR_IDX``, checks each record against its own formatting of the fields
from the interface specification, and writes ``RD_IDX``. It checks that
records appear in order, that every record handed to the unit is either
published or counted in ``DROP_COUNT``, the fixed AXI attributes, the
4 KB rule, the 8-burst limit, address and data stability while stalled, and
that no dump burst is granted inside a measurement record. The simulation
starts from random register contents.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Contents
   * - ``regs``
     - Unmapped offsets, read-only registers, ``SIZE`` and ``RD_IDX``
       ranges, ``BASE`` and ``SIZE`` writes while enabled, drops at a
       disabled ring and at a full measurement ring
   * - ``basic``
     - Both rings with room, no drops allowed
   * - ``ready_after_valid``
     - Both rings against a memory whose ``awready`` and ``wready`` follow
       their valid, every record published, no drops and one interrupt per
       record
   * - ``coalesce``
     - Interrupts by count and by timeout
   * - ``meas_timing``
     - Measurement record time at 200 cycles of latency
   * - ``error``
     - SLVERR on a dump record, DECERR inside a measurement record, soft
       reset of each ring afterwards
   * - ``reset``
     - Soft reset of each ring in mid-traffic with bursts outstanding, a
       hardware reset in mid-traffic, and a register access in the first
       cycle after each reset
   * - ``stress``
     - Random latency up to 300 cycles, heavy backpressure, small rings and
       a slow reader, records offered back to back
   * - ``room_edge``
     - A full measurement ring freed by a ``RD_IDX`` write, with the record
       decided from 3 cycles before to 2 cycles after the cycle in which the
       write completes at the block's ports
