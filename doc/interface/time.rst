PPS and time mark
-----------------

The pulse-per-second output and the time-mark capture both work on the frame
grid of the time base, so you program and read them as a sample count and a
slot. The grid is the one at the sample inputs: if frame 0 starts in cycle
``t0`` (the band-0 strobe that locked the time base), cycle ``t`` lies in
frame ``(t - t0) div 12`` at slot ``(t - t0) mod 12``. This position is 24
cycles (``FrameLatency``) ahead of the frame that the channels process in
that cycle.

Register timing
~~~~~~~~~~~~~~~

A read of a time base register (0x100 to 0x13F) returns the value in the
first access cycle, the cycle after the setup cycle. A write takes effect at
the end of the first access cycle, so the new value acts from the cycle in
which ``pready_o`` is high. ``COUNT_LO`` therefore returns the frame that
holds the first access cycle, and ``COUNT_HI`` the upper half captured with
it.

The measurement epoch and the PPS each follow a sequence of frames, ``START
+ m x PERIOD`` for ``m = 0, 1, ...``. When you set the sequence's ``ENABLE``
before frame 0 exists (the time base is disabled or waiting for its first
band-0 strobe), every term from ``START`` on is used. When you set it while
frames run, with ``c`` the frame of the write's first access cycle, the
first term used is the first one at or after frame ``c + 8``. The block needs
those frames to find the term, so closer terms are skipped. Starting the time
base again restarts both sequences from ``START``.

An epoch is flagged on frame ``n`` when ``n`` is a term and
``EPOCH_CTRL.ENABLE`` is set in the first cycle of that frame's window. The
channels see the flag 24 cycles later with the frame.

PPS
~~~

A PPS edge belongs to every frame ``N`` of the sequence ``PPS_START + m x
PPS_PERIOD``, at slot ``PPS_CTRL.SLOT``. For the edge of frame ``N``,
``pps_o`` is high from cycle ``t0 + 12 N + SLOT + 1`` for ``PPS_WIDTH``
cycles. The extra cycle is the output register. An edge that comes while the
output is still high restarts the width, so with ``PPS_WIDTH`` of ``12 x
PPS_PERIOD`` or more the output stays high.

``pps_o`` is low from the cycle after the completion of a write that clears
``PPS_CTRL.ENABLE`` or ``CTRL.ENABLE``. Setting ``PPS_CTRL.ENABLE`` again
starts a new sequence as described above.

For a one-second pulse at a 40 Msps sample rate, set ``PPS_PERIOD`` to
40,000,000 frames and ``PPS_START`` to the frame of the first second.
``PPS_WIDTH`` is counted in core cycles (480,000 cycles is 1 ms).

Time mark
~~~~~~~~~

``time_mark_i`` passes a two-flop synchronizer, and each rising edge is
captured with the position of the cycle in which the first flop first saw it
high. In other words, if ``time_mark_i`` is high at the clock edge that ends
cycle ``k`` and was low at the edge that ends cycle ``k - 1``, the capture
holds the frame and slot of cycle ``k``. An edge that falls within the flop's
setup and hold window can be taken one cycle later. Keep the input high and
then low for at least two cycles each, so that every edge is seen.

The edge is detected in cycle ``k + 2``. The capture registers hold it from
cycle ``k + 3``, and ``IRQ_STATUS.TIME_MARK`` is set from cycle ``k + 4``. No
capture is made when cycle ``k`` lies before frame 0, or when the time base
does not run in every cycle from ``k`` to ``k + 2``.

A capture is held until you read ``TM_COUNT_HI``, so read ``TM_STATUS`` and
``TM_COUNT_LO`` first. An edge that would be captured by the rules above
but is detected while a capture is held is not captured and sets
``TM_STATUS.OVERRUN``, and it does not raise the interrupt. An edge whose
cycles ``k`` to ``k + 2`` are not all run by the time base leaves
``OVERRUN`` as it is.
The read of ``TM_COUNT_HI`` releases the capture and clears ``OVERRUN`` at
the end of its first access cycle. An edge detected in that cycle is
captured as a new mark.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 64

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x120
     - ``PPS_START_LO``
     - RW
     - Frame of the first PPS edge, bits 31:0. Reset value 0.
   * - 0x124
     - ``PPS_START_HI``
     - RW
     - Bits 63:32. Reset value 0.
   * - 0x128
     - ``PPS_PERIOD``
     - RW
     - Frames between edges, 1 to 2\ :sup:`32` - 1. Zero is refused. Reset
       value 40,000,000.
   * - 0x12C
     - ``PPS_WIDTH``
     - RW
     - High time in cycles, 1 to 2\ :sup:`32` - 1. Zero is refused. Reset
       value 480,000.
   * - 0x130
     - ``PPS_CTRL``
     - RW
     - bit 0 ``ENABLE``; bits 11:8 ``SLOT`` (0 to 11). A ``SLOT`` above 11 is
       refused, and so is a write with ``ENABLE`` set that changes ``SLOT``
       while ``ENABLE`` is set. Reset value 0.
   * - 0x134
     - ``TM_STATUS``
     - RO
     - bit 0 ``VALID`` (a capture is held); bit 1 ``OVERRUN``; bits 11:8 slot
       of the last capture
   * - 0x138
     - ``TM_COUNT_LO``
     - RO
     - Frame of the last capture, bits 31:0
   * - 0x13C
     - ``TM_COUNT_HI``
     - RO
     - Bits 63:32. Reading it releases the capture.

Writes to ``PPS_START_LO``, ``PPS_START_HI``, ``PPS_PERIOD`` and
``PPS_WIDTH`` are refused while ``PPS_CTRL.ENABLE`` is set. Writes to the
read-only registers are refused.
