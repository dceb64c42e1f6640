Olot-GNSS interface specification
=================================

Olot-GNSS is a dual-band GNSS baseband with 96 tracking channels, an
acquisition engine with automatic hand-off, hardware tracking loops and
measurement latching. You configure it over APB, it takes two 4-bit complex
sample streams, and it writes correlator dumps and measurement records into
rings in memory through an AXI4 write manager. This document specifies what
is seen at the ports and in the registers, in enough detail to build a
reference model from it. Numbers used by the RTL and the tests are also
defined as constants in ``rtl/olt_pkg.sv`` and ``sw/olt_regs.h``.

Ports
-----

Every signal is synchronous to ``clk_i`` except ``rst_ni`` and
``time_mark_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Core clock, 480 MHz, twelve times the sample rate
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset, released inside the block by a
       two-stage reset synchronizer
   * - ``band0_valid_i``, ``band1_valid_i``
     - in
     - 1
     - Sample strobe of each band, one cycle high per sample (40 Msps)
   * - ``band0_i_i``, ``band0_q_i``, ``band1_i_i``, ``band1_q_i``
     - in
     - 4
     - Two's complement I and Q, sampled in the strobe cycle
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 20
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes; a write with any strobe low is refused
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 completion and error
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``m_axi_aw*``
     - out/in
     -
     - AXI4 write address channel: ``awid`` (4), ``awaddr`` (40), ``awlen``
       (8), ``awsize`` (3), ``awburst`` (2), ``awlock``, ``awcache`` (4),
       ``awprot`` (3), ``awqos`` (4), ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     -
     - AXI4 write data channel: ``wdata`` (64), ``wstrb`` (8), ``wlast``,
       ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     -
     - AXI4 write response channel: ``bid`` (4), ``bresp`` (2), ``bvalid``,
       ``bready``
   * - ``m_axi_ar*``, ``m_axi_r*``
     - out/in
     -
     - AXI4 read channels, held idle: ``arvalid`` and ``rready`` are low and
       the other read outputs are zero
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set
   * - ``pps_o``
     - out
     - 1
     - Pulse per second, registered
   * - ``time_mark_i``
     - in
     - 1
     - Asynchronous time-mark input

AXI writes always use ID 0, ``awsize`` 3 (8 bytes), ``awburst`` INCR,
``awcache`` 4'b0011, ``awprot`` 3'b000, ``awlock`` 0, ``awqos`` 0 and
``wstrb`` all ones. A burst has 1 to 16 beats and never crosses a 4 KB
boundary. At most 8 bursts are outstanding (address sent, response not yet
received). Write data of a burst is sent in order and never ahead of its
address.

Reset
-----

While ``rst_ni`` is low and for the two cycles after it rises, ``pready_o``
is low, ``awvalid`` and ``wvalid`` are low, ``bready`` is low and
``irq_o`` and ``pps_o`` are low. Every register then holds its reset value,
every channel is idle, both rings are empty with their indices at zero and
the time base is disabled. The code SRAM contents are not reset.

``rst_ni`` is also the reset of the AXI port (``ARESETn`` in AXI terms).
You must assert it only together with the reset of the interconnect port
that the block drives, because a write response to a burst issued before
the reset answers nothing after it.

APB access
----------

Every access takes at least one wait state: ``pready_o`` is low in the first
access cycle. Register accesses complete in the second cycle. Accesses to
the code SRAM window and to the channel descriptors may take more cycles,
and the stall is bounded by 64 cycles. A code SRAM window access has at
most 10 wait states, so ``pready_o`` rises at the latest in its eleventh
access cycle and the transfer takes at most 12 cycles with its setup
cycle, whatever the lanes and acquisition request. A transfer is refused with ``pslverr_o``
and changes no state when it hits an unmapped address, writes a read-only
register, writes with a strobe low, or breaks a rule of the register it
targets (listed with the register). A refused read returns zero. While a
soft reset of a unit is in progress, accesses to that unit's registers are
stalled until it ends. A write that the register file refuses by itself (a
strobe low or an unmapped address) completes at once with ``pslverr_o``,
because nothing behind it is touched.

Time base and the frame
-----------------------

Setting ``CTRL.ENABLE`` starts the time base. The first cycle in which
``band0_valid_i`` is high, from the cycle in which the write completes on,
starts frame 0, and every 12 cycles from there start the next frame. The
slot of a cycle is its position in the frame, 0 to 11. A frame holds one
sample of each band: the first strobe of
that band inside the frame's 12 cycles. A band with no strobe in a frame
contributes a zero sample, and a second strobe in one frame is dropped. Both
cases add one to that band's slip counter and set ``IRQ_STATUS.SLIP``. The
sample count of a frame is its frame number, 64 bits, starting at zero when
the time base is enabled. Clearing ``CTRL.ENABLE`` stops the frames; setting
it again restarts the count at zero. ``CTRL.ENABLE`` may be cleared in any
cycle. A frame whose window has not ended when the write takes effect is
dropped whole, together with any sample of it that is still in the front
end, so no frame reaches the channels or the acquisition capture while the
time base is stopped. A frame whose read stages have begun when the write
takes effect reaches only the slots read before that cycle. The channels
of the later slots never see it, and a channel that is tracking across the
stop should be restarted.

The frame whose band-0 strobe arrives in cycle ``t`` reaches the front
ends in cycle ``t + 12`` (its ``raw_valid`` cycle) and is processed by the
tracking channel in slot ``s`` in cycle ``t + 24 + s`` (``FrameLatency`` is
24). That cycle is the channel's read stage for that sample.

Each band passes through its front end (``olt_dfe``) before the channels see
it. The front end's arithmetic is given in `Front end`_.

Verification parameters
~~~~~~~~~~~~~~~~~~~~~~~

``olt_top`` has one parameter that exists only for verification. A product
build leaves it at its default of 0, which the rest of this document
assumes where it says that the count starts at zero.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Parameter
     - Default
     - Effect
   * - ``CountStart``
     - 0
     - 64-bit sample count of frame 0. Every enable of the time base starts
       the count at this value instead of zero, and the count reads this
       value while the time base is stopped. Frame ``k`` of a run has the
       count ``CountStart + k`` (modulo 2\ :sup:`64`), and every rule of
       this document that names a sample count applies to that count.
       It lets a test reach the carry of ``COUNT_LO`` into ``COUNT_HI``,
       which otherwise takes 2\ :sup:`32` frames (about 107 s). An epoch or
       PPS sequence enabled before frame 0 must then have its ``START`` at
       or above ``CountStart``, because the block looks for that term
       first.

Tracking channels
-----------------

The 96 channels are numbered 0 to 95. Channel ``c`` runs in lane ``c / 12``
and slot ``c % 12``. A channel is idle, waiting (started, before its start
sample) or active. An active channel correlates every frame's sample of its
band, from its start sample on, with five replicas.

Carrier wipe-off
~~~~~~~~~~~~~~~~

The carrier NCO has a 32-bit phase ``theta`` and a signed 32-bit rate
``omega`` in cycles per sample times 2\ :sup:`32`. For sample ``n`` of the
channel the correlator uses ``theta(n)`` and then sets
``theta(n+1) = theta(n) + omega`` modulo 2\ :sup:`32`. The signed 32-bit
carrier cycle count goes up by one when that addition wraps upwards and down
by one when it wraps downwards (negative rate). At the start sample
``theta`` is the descriptor's ``START_PHASE`` and the cycle count is zero.

The top three bits ``p = theta[31:29]`` select a cosine and sine pair, which
approximate twice the cosine and sine of ``(p + 0.5) x 45`` degrees:

.. list-table::
   :header-rows: 1

   * - ``p``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cos
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1
     - 1
     - 2
   * - sin
     - 1
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1

With the front end's sample ``(I, Q)``, each in -3 to 3, the mixer forms
``yI = I cos + Q sin`` and ``yQ = Q cos - I sin``. Because the table never
has two entries of magnitude 2 in one row, ``|yI|`` and ``|yQ|`` are at most
9, so 800,000 samples (20 ms) stay below 2\ :sup:`23`. The quantization loss
of these widths is stated in the design guide.

Code generator and replica
~~~~~~~~~~~~~~~~~~~~~~~~~~

The code NCO runs at the prompt's phase: a chip index ``chip`` (14 bits,
below the code length ``L``), a 32-bit fraction ``frac`` and an unsigned
32-bit rate ``r`` in chips per sample times 2\ :sup:`32`. For sample ``n``
the replicas are formed from ``(chip, frac)``, and then ``frac + r`` is
formed. Its carry advances ``chip``. When ``chip`` reaches ``L`` it becomes
0 and a code epoch occurs, which advances the epoch count and the 10-bit
secondary index. The secondary index wraps to zero when it would reach
``SEC_LEN``, and at 1,024 (so it keeps counting when there is no secondary
code, and a ``START_SEC`` at or above ``SEC_LEN`` counts up to 1,023 before
it wraps). The rate must satisfy ``r <= MaxCodeRate`` (0x428F5C28, 0.26 chip
per sample); a larger ``CODE_RATE`` write is refused.

Chip ``k`` of the code period is the primary chip XOR the secondary bit of
the current code period. For an LFSR code the primary chip is the XOR of the
two LFSR outputs. An LFSR with ``N`` stages (1 to 14) has a state ``s`` of
``N`` bits (an LFSR whose stage count is 0 or above 14 outputs 0). Its
output is ``s[N-1]``. One step computes the feedback
``f = ^(s & taps)`` and sets ``s = {s[N-2:0], f}``. The state used for chip
0 of every code period is the LFSR's initial state ``INIT``. The state used
for chip ``RESET_CHIP`` is also ``INIT`` when ``RESET_CHIP`` is not zero
(this short-cycles the L5 and B2a codes). Every other chip uses the state
one step after the previous chip's state. For GPS C/A, for example, G1 has 10
stages, taps 0x204 and initial state 0x3FF.

For a memory code, chip ``k`` is bit ``k % 32`` of code SRAM word
``320 x MEM_SLOT + k / 32``, bit 0 first. A secondary code of length
``SEC_LEN`` (1 to 1,024; 0 means none) takes bit ``j`` from word
``15,360 + 32 x SEC_SLOT + j / 32``, bit ``j % 32``. Secondary bit ``j``
applies to the code period whose secondary index is ``j``.

The five taps are very early, early, prompt, late and very late, numbered 0
to 4. With the spacing ``d`` (1 to 40 samples), tap ``t`` sits at a code
offset ``o(t) = (2 - t) x d x r``, so very early is ``2 d r`` ahead of the
prompt. For each tap, form ``s = frac + o(t)`` as a signed value with 32
fractional bits. Its integer part ``floor(s / 2^32)`` selects the chip that
many chips after (or before, if negative) the prompt's chip in code order,
across code epochs and secondary periods. Its bit 31 is the BOC(1,1)
subcarrier phase. The replica bit of the tap is that chip, XORed with bit 31
of ``s`` when BOC is enabled. A replica bit of 0 stands for +1 and 1 for -1.
A spacing change or a rate change therefore moves the outer taps only, and
the prompt's code phase stays continuous.

Correlation and dump
~~~~~~~~~~~~~~~~~~~~

For every correlated sample and every tap, the tap's replica value times
``yI`` is added to the tap's I accumulator and times ``yQ`` to its Q
accumulator. The ten accumulators are 24-bit signed and saturate at
-2\ :sup:`23` and 2\ :sup:`23` - 1. A saturation in any of them during an
integration sets the dump's saturation flag.

The epoch count runs from 0 to ``INT_LEN - 1``. When a sample's code advance
produces a code epoch and the epoch count would reach ``INT_LEN`` or more
(a ``START_EPOCH`` at or above ``INT_LEN`` ends the first integration at its
first code epoch), that
sample is the last of the integration: the channel dumps the accumulators
(including that sample), clears them, sets the epoch count to zero, and the
next sample starts the next integration. Every sample of an active channel
is correlated exactly once and belongs to exactly one integration. The first
integration starts at the start sample with the epoch count
``START_EPOCH``.

Start
~~~~~

Setting ``GO`` on an idle channel starts it. The channel's first read stage
at least ``CtrlLatency`` (2) cycles after the write completes takes the
start (the take), and the sample count of the frame it processes plus 128
is ``S0``. The channel then loads the descriptor at a later read stage (the
load), at most 200 cycles after the take. The start sample ``S`` is
``START_COUNT`` when ``START_AT_COUNT`` is set, and ``S0`` otherwise. In the
second case the block writes ``S`` into ``START_COUNT``, where it reads back
at most 200 cycles after the take. A start with ``START_AT_COUNT`` set and
``START_COUNT`` below ``S0`` is refused at the load: the channel returns to
idle, its ``CH_LATE`` bit is set and ``IRQ_STATUS.LATE_START`` is set, at
most 200 cycles after the take.

An integration must span at least 20 chips (``INT_LEN x L >= 20``, with
``INT_LEN`` of 0 taken as 1), because the dumps of one channel must be at
least 76 frames apart (see `Loop engine`_), and 20 chips take 76.9 frames
at ``MaxCodeRate``. A start whose loaded ``CODE_LEN`` and ``INT_LEN`` break
this rule, or whose pending ``ARM`` carries an ``INT_LEN`` that breaks it
with the loaded ``CODE_LEN``, is refused at the load: the channel returns to
idle, its ``CH_REFUSED`` bit is set and ``IRQ_STATUS.REFUSED`` is set, at
most 200 cycles after the take. A start that is both late and short sets
both status bits. Every refused start, late or short, clears ``ARM`` and
discards the armed update group. A start without ``START_AT_COUNT`` writes
``S`` into ``START_COUNT`` even when it is refused as short.

``GO`` reads 1 from the cycle after the write completes, while the start is
still pending, and until the channel is stopped or its start is refused. The
state field reads waiting from the take (a read that follows the ``GO``
write already sees it) until the channel becomes active, or until a refused
start returns it to idle. Writing ``GO`` as zero before the take cancels
the start without a late check, and writing it between the take and the
load stops the channel without a load. A write to the start group or the
update group that completes after ``GO`` and before the load may or may not
be taken by that start; the order is free. ``ARM`` written while a start is
pending is accepted and commits at the first integration boundary after the
start sample.

At the start sample the prompt's code phase is ``(START_CHIP, START_FRAC)``,
the secondary index is ``START_SEC``, the epoch count is ``START_EPOCH``,
the carrier phase is ``START_PHASE`` and the NCO rates are ``CARR_RATE`` and
``CODE_RATE`` of the update group. Before the start sample the channel fills
its chip history from the generator, so the LFSR state fields
``LFSR1_STATE`` and ``LFSR2_STATE`` give the states of chip
``(START_CHIP - 21) mod L``, 21 chips before the prompt's start chip. That
first chip always uses the state fields, even where it is chip 0 or
``RESET_CHIP``. When ``START_CHIP`` is below 21 the chips before it belong
to earlier code periods, and each period takes the secondary bit of its own
index, ``START_SEC - 1`` for the previous period, ``START_SEC - 2`` for the
one before it and so on (wrapping as the index does). For a memory code the
hardware fetches the words it needs after the load. A start advances both
generation counts of the channel at its load, unless the load refuses it,
and takes every field of the update group, ignoring the load bits. The lock
flags and C/N0 of the channel are zero until its first update merges.

A ``GO``, ``ARM`` or stop write takes effect at the first read stage of the
channel that starts at least ``CtrlLatency`` cycles after the cycle in which
the write completes (``pready_o`` high). Every reference below to "the frame
the channel processes after the write" means that read stage's frame.

Commit
~~~~~~

Setting ``ARM`` on a waiting or active channel commits its update group at
the channel's next integration boundary. The commit is sampled in the read
stage of the integration's last sample: an arm whose write completes at
least ``CtrlLatency`` cycles before that read stage commits at that
boundary, otherwise at the following one. From the first sample of the next
integration the channel uses the new ``INT_LEN``, ``SPACING``, loop modes and
loop configuration. Each rate whose load bit is set replaces the old one
for the advance after that first sample, and the taps of that first sample
already take their offsets from it; the advance from the last sample of the
old integration, which produced the boundary, used the old rate. A loaded rate
advances that loop's generation count. NCO phases are never reloaded. The
loop engine works on every dump with the loop configuration that its
integration ran under, so the dump that ends the old integration still uses
the old gains.

The fields that a commit applies are read from the update group by the
``ARM`` write itself, before that write completes, and the commit never
reads the descriptor again. While ``ARM`` is set, writes to the channel's
update group are refused, so a descriptor write that lands in the boundary
cycle never reaches the commit. ``ARM`` stays set after the boundary until
the loop engine has taken the dump that ends the old integration, and reads
zero from then on, at most 800 cycles after the read stage of that
integration's last sample. Writing ``ARM`` while it is set changes nothing.
``ARM`` on an idle channel is refused. An ``ARM`` write to a channel that
has loaded its start is refused when the armed ``INT_LEN`` times the
channel's running ``L`` is below 20 (see `Start`_). An ``ARM`` written
between ``GO`` and the load is checked exactly once, either at the load or
at its own write; which of the two is free.

Stop
~~~~

Writing ``GO`` as zero on a waiting or active channel stops it at its next
slot. Its partial integration is discarded without a dump, ``ARM`` is
cleared, and the armed update group is discarded (the shadow keeps what was
written). The tracking soft reset stops every channel the same way.

NCO updates and loop ownership
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every dump goes to the loop engine, which sends one update per dump back to
the channel. The update carries both rates, an apply bit for each (clear
when that loop is in firmware mode), the two generation counts of the dump,
the lock state and the C/N0 estimate. The channel merges it in its next slot
after it arrives, and only while it is active: lock and C/N0 are taken, and
each rate is taken only if its apply bit is set and its generation count
equals the channel's current count for that loop. An update that meets an
idle or waiting channel is dropped whole. The loop engine sends updates at
least 8 cycles apart. The sample of the merge's slot is correlated
at the phases already held, with tap offsets from the code rate held before
the merge, and the advance from it to the next sample uses the merged rates,
so the next sample is the first one processed with the new rates. The frame
in which an update merges depends on the loop engine's queue and is free
within the latency bound below. The dump-to-update latency is the
number of cycles from the read stage of an integration's last sample to the
read stage of the first sample processed with the update's rates. With all
96 channels dumping on one sample it is at most 1,200 cycles.

The loop engine's arithmetic, lock detectors and C/N0 estimate are given in
`Loop engine`_.

Measurements
~~~~~~~~~~~~

The measurement epoch occurs on frames ``EPOCH_START + m x EPOCH_PERIOD``
for ``m = 0, 1, ...`` while ``EPOCH_CTRL.ENABLE`` is set. On the epoch frame
every channel writes its entry of the measurement latch from the values it
uses for that frame's sample: chip, fraction, epoch count and secondary index
of the prompt, carrier cycle count and phase, lock state, C/N0, generation
counts and rates. Every field of a record therefore comes from one sample. A
channel that does not correlate the epoch sample (idle, waiting, or stopping
in that frame) writes an invalid entry, whose fields are all zero except the
channel number. In a slot where an update merges, the entry's rates are those
that drive the advance from the epoch sample (the merged ones), and its lock
and C/N0 are the merged ones. In a slot where a commit applies, the entry
carries the rates and generation counts from before the commit.

The latch is held from the epoch frame until the DMA has read it. The
decision is taken once, on the epoch frame: if the latch is still held, the
whole epoch is dropped, the drop counter advances and
``IRQ_STATUS.EPOCH_DROP`` is set. Every epoch, taken or dropped, advances the
sequence number. The decision is taken in the read stage of slot 0 of the
epoch frame, and a release in that cycle frees the latch in time. The
sequence number and the dropped count start at zero after reset and keep
their values through the tracking soft reset.

Register map
------------

Addresses are byte offsets on ``paddr_i``. RW registers read back what was
written unless stated. W1C bits clear where a one is written. Reserved bits
read as zero and are ignored on write. Any address not listed is unmapped.

Global registers (0x00000)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4F4C5401
   * - 0x004
     - ``CTRL``
     - RW
     - bit 0 ``ENABLE`` (time base)
   * - 0x008
     - ``SOFT_RESET``
     - RW
     - bit 0 ``TRACK``, bit 1 ``ACQ``, bit 2 ``DUMP_RING``, bit 3
       ``MEAS_RING``. Writing 1 starts that soft reset. A bit reads 1 until
       its reset has ended.
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - bit 0 ``SLIP``, 1 ``LATE_START``, 2 ``DUMP_RING``, 3 ``MEAS_RING``,
       4 ``DUMP_ERROR``, 5 ``MEAS_ERROR``, 6 ``EPOCH_DROP``, 7
       ``ACQ_DONE``, 8 ``HANDOFF_FAIL``, 9 ``HIST0``, 10 ``HIST1``, 11
       ``TIME_MARK``, 12 ``DUMP_DROP``, 13 ``REFUSED``
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``

An event that occurs in the same cycle as a write of one to its status bit
leaves the bit set. ``irq_o`` is registered: it is high in the cycle after
each cycle in which ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

Time base registers (0x00100)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x100
     - ``COUNT_LO``
     - RO
     - Sample count of the current frame, bits 31:0. Reading it captures
       bits 63:32 into ``COUNT_HI``.
   * - 0x104
     - ``COUNT_HI``
     - RO
     - Bits 63:32 captured by the last ``COUNT_LO`` read
   * - 0x108
     - ``SLIP_COUNT``
     - RO
     - bits 15:0 band 0, bits 31:16 band 1, saturating
   * - 0x110
     - ``EPOCH_START_LO``
     - RW
     - Sample count of the first epoch, bits 31:0
   * - 0x114
     - ``EPOCH_START_HI``
     - RW
     - Bits 63:32
   * - 0x118
     - ``EPOCH_PERIOD``
     - RW
     - Epoch period in frames, 400,000 to 40,000,000. Other values are
       refused. Reset value 40,000,000.
   * - 0x11C
     - ``EPOCH_CTRL``
     - RW
     - bit 0 ``ENABLE``. Writes to ``EPOCH_START`` and ``EPOCH_PERIOD``
       are refused while it is set.

The PPS and time-mark registers (0x120 to 0x13F) are given in
`PPS and time mark`_.

Channel control registers (0x00600)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each vector holds channels 0 to 31 in its first word, 32 to 63 in the
second and 64 to 95 in the third.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x600 to 0x608
     - ``CH_ACTIVE``
     - RO
     - Bit set while the channel is waiting or active
   * - 0x610 to 0x618
     - ``CH_POOL``
     - RW
     - Hand-off pool. A set bit gives the channel to acquisition hand-off;
       APB writes to that channel's descriptor are refused.
   * - 0x620 to 0x628
     - ``CH_LATE``
     - W1C
     - Late-start status
   * - 0x640 to 0x648
     - ``CH_REFUSED``
     - W1C
     - Set when the channel's start is refused for an integration of fewer
       than 20 chips
   * - 0x630
     - ``LATENCY_MAX``
     - RO
     - Largest dump-to-update latency seen since the last read, in frames
       (the cycle figure divided by 12); reading clears it. Only the first
       merge after each dump of the channel is measured. A latency measured
       in the cycle of a read starts the new maximum.

Loop engine registers (0x00700)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x700
     - ``LOOP_DROP_COUNT``
     - RO
     - Dump records dropped because the DMA staging buffer was full,
       saturating at 2\ :sup:`32` - 1. Each drop sets
       ``IRQ_STATUS.DUMP_DROP``.

Channel descriptors (0x01000)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Channel ``c`` has 32 words at ``0x1000 + 0x80 x c``. Words 0x04 to 0x38
are the start group, taken at the load of a start. Words 0x40 to 0x64 are
the update group, taken at the load of a start and read by each ``ARM``
write for its commit. Words 0x3C and 0x68 to 0x7C are unmapped. All
descriptor words are RW unless stated and reset to zero. The start and
update groups are cleared in the 48 cycles after the reset ends, and
descriptor accesses and hand-offs wait until then.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``CH_CTRL``
     - bit 0 ``GO`` (write 1 starts an idle channel, write 0 stops a waiting
       or active one, reads 1 while waiting or active); bit 1 ``ARM``
       (write 1 arms, reads 1 while armed; writing 0 has no effect); bits
       5:4 state (read only: 0 idle, 1 waiting, 2 active). A write with
       ``ARM`` set to an idle channel, or with ``GO`` set and ``ARM`` set
       to an idle channel, is refused.
   * - 0x04
     - ``SIGNAL``
     - bit 0 ``BAND``; bit 1 ``CODE_SRC`` (0 LFSR, 1 memory); bit 2 ``BOC``;
       bit 3 ``DISC`` (0 Costas for a data signal, 1 four-quadrant for a
       pilot); bit 4 ``START_AT_COUNT``; bits 13:8 ``MEM_SLOT`` (0 to 47);
       bits 20:16 ``SEC_SLOT`` (0 to 31)
   * - 0x08
     - ``CODE_LEN``
     - bits 13:0 ``L`` (1 to 16,383; at most 10,230 for a memory code);
       bits 26:16 ``SEC_LEN`` (0 to 1,024)
   * - 0x0C
     - ``LFSR1_TAPS``
     - bits 13:0 taps; bits 19:16 stages (1 to 14)
   * - 0x10
     - ``LFSR1_INIT``
     - bits 13:0 ``INIT``; bits 29:16 ``RESET_CHIP``
   * - 0x14
     - ``LFSR1_STATE``
     - bits 13:0 state at chip ``(START_CHIP - 21) mod L``
   * - 0x18, 0x1C, 0x20
     - ``LFSR2_*``
     - As for LFSR 1
   * - 0x24
     - ``START_CHIP``
     - bits 13:0 prompt chip at the start sample; bits 20:16
       ``START_EPOCH``
   * - 0x28
     - ``START_SEC``
     - bits 9:0 secondary index at the start sample
   * - 0x2C
     - ``START_FRAC``
     - Prompt code fraction at the start sample
   * - 0x30
     - ``START_PHASE``
     - Carrier phase at the start sample
   * - 0x34
     - ``START_COUNT_LO``
     - Start sample, bits 31:0
   * - 0x38
     - ``START_COUNT_HI``
     - Start sample, bits 63:32
   * - 0x40
     - ``CARR_RATE``
     - Signed carrier rate, cycles per sample times 2\ :sup:`32`
   * - 0x44
     - ``CODE_RATE``
     - Code rate, chips per sample times 2\ :sup:`32`
   * - 0x48
     - ``UPD_CTRL``
     - bit 0 ``LOAD_CARR``; bit 1 ``LOAD_CODE``; bits 12:8 ``INT_LEN`` (1 to
       20 code epochs); bits 21:16 ``SPACING`` (1 to 40); bit 24
       ``CARR_MODE``; bit 25 ``CODE_MODE`` (0 hardware, 1 firmware); bits
       31:27 ``CODE_MS`` (code period in ms, 0 taken as 1)
   * - 0x4C
     - ``LOOP_CFG0``
     - bits 15:0 ``PLL_K1``; bits 31:16 ``PLL_K2``
   * - 0x50
     - ``LOOP_CFG1``
     - bits 15:0 ``PLL_K3``; bits 31:16 ``FLL_K1``
   * - 0x54
     - ``LOOP_CFG2``
     - bits 15:0 ``FLL_K2``; bits 31:16 ``DLL_K1``
   * - 0x58
     - ``LOOP_CFG3``
     - bits 15:0 ``DLL_K2``; bits 31:16 ``AID_RATIO``
   * - 0x5C
     - ``LOOP_CFG4``
     - bits 15:0 ``PLI_THRESH``; bits 31:16 ``CN0_ON``
   * - 0x60
     - ``LOOP_CFG5``
     - bits 15:0 ``CN0_OFF``; bits 23:16 ``CN0_WINDOW``; bits 31:24
       ``LOCK_COUNT``
   * - 0x64
     - ``LOOP_CFG6``
     - bits 15:0 ``FLI_THRESH``

The meaning of the loop fields is given in `Loop engine`_. Writes to the
update group while ``ARM`` is set, and any write to a channel whose
``CH_POOL`` bit is set, are refused. ``INT_LEN`` of 0 or above 20 and
``SPACING`` of 0 or above 40 are refused, and so is a ``UPD_CTRL`` write
whose integration time ``CODE_MS x INT_LEN`` (``CODE_MS`` of 0 taken as 1)
is above 20 ms. Start-group writes to a waiting
or active channel are accepted and take effect at the next start.

Code SRAM window (0x10000)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The 16,384 words of the code SRAM are at ``0x10000 + 4 x word``. Reads and
writes wait for the SRAM's arbiter (bounded stall). Words 0 to 15,359 hold
48 primary codes of 320 words; words 15,360 to 16,383 hold 32 secondary
codes of 32 words. A write to a word that an active channel is using takes
effect for chips fetched after it; the order is free.

Other units
~~~~~~~~~~~

The DMA registers (0x00200) are given in `DMA rings`_, the front-end
registers (0x00300 for band 0, 0x00400 for band 1) in `Front end`_, and the
acquisition registers (0x00500) in `Acquisition`_.

DMA rings
---------

The block writes two rings in memory: dump records of 64 bytes and
measurement records of 3,136 bytes (a 64-byte header and 96 entries of 32
bytes). A ring is ``SIZE`` records from a 64-byte aligned ``BASE``. Record
``k`` is at ``BASE + k x record size``. The block owns the write index and
you own the read index. The ring is full when ``(WR_IDX + 1) mod SIZE``
equals ``RD_IDX``, so it holds at most ``SIZE - 1`` unread records. A record
that arrives at a full ring is dropped, never written, and counted in
``DROP_COUNT``.

A record is written with bursts of up to 16 beats, split at 4 KB
boundaries. ``WR_IDX`` advances only after every write response of the
record has returned OKAY. The measurement ring has strict priority over the
dump ring at burst granularity. Up to 8 bursts are outstanding across both
rings.

Each ring raises its interrupt (``IRQ_STATUS.DUMP_RING`` or ``MEAS_RING``)
when ``IRQ_COUNT`` records have been published since the last interrupt, or
when the oldest published record not yet notified has waited ``IRQ_TIMEOUT``
cycles (0 disables the timeout).

An error response (SLVERR or DECERR) on any beat of a record halts that
ring: the record is not published, ``STATUS.ERROR`` and ``STATUS.HALTED``
are set, the error interrupt is raised, and later records for that ring are
dropped and counted until you reset the ring. The other ring keeps running.

Writing the ring's soft reset bit waits for that ring's outstanding
responses, then empties it: ``WR_IDX`` and ``RD_IDX`` go to zero, the
error and halt clear, records staged for it are discarded and the counters
other than ``DROP_COUNT`` clear. The register accesses to that ring stall
until then.

The dump records come from the loop engine through a staging RAM of 128
records. When the staging RAM is full, the loop engine drops the record and
counts it in ``LOOP_DROP_COUNT``; tracking never waits. The measurement
record is read from the measurement latch, which is released as soon as the
last entry has been read into the write path.

Ring registers
~~~~~~~~~~~~~~

The dump ring's registers are at 0x200 and the measurement ring's at 0x240,
with the same layout.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Type
     - Fields
   * - +0x00
     - ``BASE_LO``
     - RW
     - Ring base bits 31:6 (bits 5:0 read zero)
   * - +0x04
     - ``BASE_HI``
     - RW
     - Ring base bits 39:32
   * - +0x08
     - ``SIZE``
     - RW
     - Records in the ring, 2 to 65,535. Other values are refused.
   * - +0x0C
     - ``WR_IDX``
     - RO
     - Next record the block will write
   * - +0x10
     - ``RD_IDX``
     - RW
     - Next record you will read. Writing a value of ``SIZE`` or more is
       refused.
   * - +0x14
     - ``CTRL``
     - RW
     - bit 0 ``ENABLE``; bits 15:8 ``IRQ_COUNT`` (1 to 255, 0 acts as 1).
       ``BASE`` and ``SIZE`` writes are refused while ``ENABLE`` is set or
       while records of the ring are in flight. A ``SIZE`` write also sets
       ``WR_IDX``, ``RD_IDX`` and the allocation index to zero.
   * - +0x18
     - ``IRQ_TIMEOUT``
     - RW
     - Cycles, 0 disables
   * - +0x1C
     - ``STATUS``
     - RO
     - bit 0 ``ERROR``; bit 1 ``HALTED``; bits 3:2 the failing ``BRESP``
   * - +0x20
     - ``DROP_COUNT``
     - RO
     - Records dropped at a full or halted ring, saturating

A disabled ring drops (and counts) every record that arrives for it, and so
does a ring whose ``SIZE`` is below 2 (``SIZE`` resets to zero). Records
that have been allocated but not yet published count as unread: the full
check compares ``RD_IDX`` with the next index to be allocated, not with
``WR_IDX``. The timeout of the interrupt coalescing counts from the
cycle in which ``WR_IDX`` advanced for the oldest unnotified record.

Every record is placed or dropped in one cycle, its decision cycle. A
``RD_IDX`` write frees room for the records decided in the cycle in which
the write completes (``pready_o`` high) and in every later cycle. A record
decided in an earlier cycle is checked against the old ``RD_IDX``, so at a
full ring it is dropped and counted. A measurement record is decided 38
cycles after the band-0 strobe that starts its epoch frame, which is 14
cycles after the read stage of slot 0 of that frame, provided the latch
takes the epoch, the measurement ring is not in soft reset and every beat
of the ring's previous record has been sent. If the
ring's soft reset ended, or a ``BASE`` or ``SIZE`` write of the ring
completed, within 4 cycles of that cycle, the record can be decided up to 3
cycles later. A dump record is decided when it
reaches the head of the staging RAM, behind the records staged before it,
so its decision cycle depends on the traffic.

When a ring halts on an error, its records that were already in flight
complete on the bus and are counted in ``DROP_COUNT``; the failed record
itself is not counted. Responses that return during a ring's soft reset
neither publish, count nor halt. While the dump ring's soft reset is in
progress, the staging RAM refuses dump records, which the loop engine
counts in ``LOOP_DROP_COUNT``. While the measurement ring's soft reset is in
progress, a measurement record in progress is abandoned and the latch
released, and a new epoch waits in the latch until the reset has ended.

Records
-------

Records are little-endian 64-bit words. Reserved bits are zero.

Dump record
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Fields
   * - 0
     - Sample count of the integration's last sample
   * - 1
     - bits 6:0 channel; 7 saturated; 8 phase lock; 9 frequency lock; 10
       code lock; 11 zero power; 15:12 carrier generation; 19:16 code
       generation; 24:20 ``INT_LEN``; 25 carrier loop mode; 26 code loop
       mode; 27 first dump after the start; 47:32 C/N0
   * - 2 to 5
     - Ten 24-bit correlations packed from bit 0 of word 2: very early I,
       very early Q, early I, early Q, prompt I, prompt Q, late I, late Q,
       very late I, very late Q. Bits 240 to 255 are zero.
   * - 6
     - bits 15:0 phase discriminator; 31:16 frequency discriminator; 47:32
       code discriminator (signed, scaled as in `Loop engine`_)
   * - 7
     - bits 31:0 carrier rate; 63:32 code rate, as sent in the update (the
       dump's rate for a loop in firmware mode and for a zero-power or first dump)

The lock bits, C/N0 and discriminators are the loop engine's results for
this dump. The generation counts, ``INT_LEN`` and loop modes are those the
integration ran under. The first bit is set in the record of the integration
that began at the channel's start sample, which is usually short and is left
out of the loop filters, the lock detectors and the C/N0 estimate. The rates of a dump are those that drive the advance
from the integration's last sample: the merged ones if an update merged in
that slot, and never those loaded by a commit at that boundary.

Measurement record
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Fields
   * - 0
     - Sample count of the epoch frame
   * - 1
     - bits 31:0 sequence number of the epoch; 63:32 epochs dropped before
       this one, saturating
   * - 2
     - Valid bits of channels 0 to 63
   * - 3
     - bits 31:0 valid bits of channels 64 to 95
   * - 4 to 7
     - Reserved

Entry ``c`` (channel ``c``) follows at byte ``64 + 32 x c``:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Fields
   * - 0
     - bits 31:0 code fraction; 45:32 chip; 52:48 epoch count
   * - 1
     - bits 31:0 carrier phase; 63:32 carrier cycle count (signed)
   * - 2
     - bits 9:0 secondary index; 22:16 channel; 23 valid; 24 phase lock;
       25 frequency lock; 26 code lock; 47:32 C/N0; 51:48 carrier
       generation; 55:52 code generation
   * - 3
     - bits 31:0 carrier rate; 63:32 code rate

Soft resets
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Effect
   * - ``TRACK``
     - Every channel goes to idle, every ``ARM`` clears, starts not yet
       loaded are dropped as given below, and the measurement latch is
       released. A dump whose last sample's read stage is at or before cycle
       ``W - 5`` produces its dump record, where ``W`` is the cycle in which
       the reset's write completes. A later one does not. The updates of
       these dumps meet idle channels and are dropped, as are updates
       waiting in the channels. A start whose load has its read stage at or
       before cycle ``W - 6`` completes its load, and a later one is dropped
       at that load. A completed load that refuses its start sets
       ``CH_LATE``, ``CH_REFUSED`` or both, and ``IRQ_STATUS.LATE_START``,
       ``IRQ_STATUS.REFUSED`` or both, as in `Start`_. A completed load of a
       start without ``START_AT_COUNT``, refused or not, writes ``S`` into
       ``START_COUNT``. These bits and ``S`` read back from the end of the
       reset. A dropped load sets no status or interrupt bit and writes
       nothing back, so ``START_COUNT`` keeps its value. The channel ends
       idle in both cases. Otherwise descriptors, ``CH_POOL``, ``CH_LATE``,
       ``CH_REFUSED``, ``LATENCY_MAX``, the code SRAM, and the measurement
       sequence number and dropped count keep their values. The generation
       counts after the reset are free. The reset lasts 12 cycles. A
       hand-off that meets it answers with ``ok`` low. Accesses to
       descriptors and channel registers stall until the reset ends.
   * - ``ACQ``
     - The search in progress is abandoned and acquisition returns to idle
       without a hand-off. Its configuration registers keep their values.
   * - ``DUMP_RING``, ``MEAS_RING``
     - As given in `DMA rings`_

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - ``ARM`` write and the integration boundary
     - Commits at that boundary if the write completes at least
       ``CtrlLatency`` cycles before the read stage of the integration's
       last sample, otherwise at the next boundary
   * - ``GO`` written as zero while armed
     - Stops the channel and clears ``ARM``. No commit happens at a later
       boundary, but a boundary whose read stage comes before the stop's
       still commits.
   * - Stop and the integration boundary in one slot
     - The stop wins; no dump is written for that integration
   * - Stop and ``GO`` written in consecutive accesses
     - The channel stops at the stop's read stage and starts again at the
       first read stage after the stop's that the ``GO`` reaches. From the
       ``GO`` write to the stop's read stage the state field reads the state
       the channel had before the stop (active or waiting), and from the
       stop's read stage it reads waiting.
   * - Hand-off and an APB write to the same channel
     - The hand-off wins. The channel's pool bit is set while hand-off may
       pick it, so the APB write is refused.
   * - Hand-off and a ``CH_POOL`` write clearing the chosen channel's bit
     - The hand-off wins and owns the channel; the pool bit ends clear. The
       hand-off writes the start and update groups of the chosen channel,
       clears its pool bit and starts it; the start reaches the channel's
       read stage ``CtrlLatency`` cycles after the hand-off completes.
   * - Hand-off and APB writes to the chosen channel after its pool bit
       was cleared
     - The channel belongs to the hand-off from the cycle in which the
       hand-off takes the set of free channels until the hand-off has
       written the channel's descriptor and ``GO``, which is before
       ``STATUS.HO_DONE`` reads 1. In that time every descriptor write and
       every ``CH_CTRL`` write to the channel is refused with ``PSLVERR``,
       whatever its ``CH_POOL`` bit holds. Such a write may instead wait,
       within the 64-cycle stall bound of a descriptor access, until the
       hand-off has written ``GO``, and then completes as a later write. The
       channel therefore starts once, with the hand-off's descriptor. A
       later write meets a channel whose start is pending, as any write
       after ``GO`` does.
   * - Loop update and commit in one slot
     - The update merges first, checked against the counts held before the
       commit, and its rates drive the advance from this slot's sample. The
       commit then applies: a rate that it loads replaces the merged one
       from the next advance on and advances that loop's count.
   * - Update arriving for a stopped or restarted channel
     - The whole update is dropped, lock and C/N0 included, because the
       channel is idle or waiting when it arrives. A restarted channel waits
       at least 128 frames (1,536 cycles) after its take, longer than any
       update of its previous run takes to arrive, so the new run's lock
       flags and C/N0 stay zero until its own first update.
   * - Update-group write and the integration boundary in one cycle
     - A write to an armed channel is refused, and the commit applies the
       fields read by the ``ARM`` write. A write to an unarmed channel
       changes only the descriptor and waits for its own ``ARM``.
   * - ``START_COUNT`` write and the start's write-back of ``S``
     - Both complete, in the order in which they reach the descriptor. A
       write that completes after the take and before the load can be
       overwritten by ``S``; a write that completes more than 200 cycles
       after the take stays.
   * - Front-end register write and a sample
     - A write whose ``pready_o`` is high no later than the cycle after the
       sample's ``raw_valid`` cycle applies to that sample; a later write
       applies from the next sample (see `Front end`_)
   * - ``CMD.START`` and an open acquisition output sample
     - The capture starts with the first output sample of index 0 whose
       first frame reaches the front end in the completion cycle or later,
       so an open output sample is never captured (see `Capture`_)
   * - W1C write and a new event on the same bit
     - The bit stays set
   * - Code SRAM: lanes, acquisition and APB in one cycle
     - Three cycles in four go to the lanes in round robin. The fourth goes
       to acquisition or APB. When both wait, it goes to the one of the two
       that did not have the last fourth cycle either of them used, so
       acquisition is granted at least one cycle in eight while it
       requests. A lane cycle that no lane requests goes to APB, then to
       acquisition.
   * - ``RD_IDX`` write and a record's decision
     - A record decided in the write's completion cycle or later sees the
       new value, and one decided earlier sees the old value (see `Ring
       registers`_)
   * - Epoch while the latch is held
     - The epoch is dropped and counted
   * - Ring soft reset during traffic
     - Outstanding bursts complete, their responses are absorbed, and
       nothing of that ring is published after the reset starts
   * - Tracking soft reset during traffic
     - Dumps up to the rule in `Soft resets`_ produce their records; no
       update from before the reset is merged afterwards

.. include:: interface/frontend.rst

.. include:: interface/loop.rst

.. include:: interface/acquisition.rst

.. include:: interface/time.rst
