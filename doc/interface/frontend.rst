Front end
---------

Each band has its own front end. It takes the band's raw 4-bit sample of
every frame and returns one 3-bit sample (``I`` and ``Q`` each in -3 to 3)
for the channels. The stages are, in order:

#. DC removal
#. pulse blanker
#. notch section 0
#. notch section 1
#. requantization

The AGC histogram counts the raw samples, before DC removal.

All arithmetic below is on integers. ``a >> k`` is an arithmetic shift
right, which rounds towards minus infinity. ``sat(v, m)`` limits ``v`` to
``-m`` to ``m``. Samples between the stages are signed integers in units of
1/64 of an input step ("Q.6"), so a raw input of 1 becomes 64. Both
components of a complex value go through the same operations, except where
the complex products are written out.

Timing
~~~~~~

The front end processes one sample for every ``raw_valid`` pulse and
returns it with ``sample_valid`` exactly 6 cycles later. Samples are at
least 12 cycles apart.

Every sample uses the configuration held in the cycle of its
``raw_valid``. A register write whose ``pready_o`` is high no later than the
cycle after that cycle applies to the sample, because the front end takes
the write a cycle before ``pready_o`` rises. A later write applies from the
next sample. The state described below changes only with samples, so
nothing happens while no samples arrive. A register read returns the
state after the most recent sample whose update is complete.

After reset every register holds its reset value. The DC estimates, notch
states and phases, the hold-off count, ``BLANK_COUNT``, all histogram bins
and ``HIST_SEQ`` are zero, and both coefficients are ``(32767, 0)``. The
front end answers a register access from the first cycle after reset.

DC removal
~~~~~~~~~~

Each component has a DC estimate ``D``, a signed integer with 24 fractional
bits (28 bits wide). For the raw component ``X`` (-8 to 7) and the shift
``K`` (``DC_CTRL.SHIFT``, 0 to 24):

.. code-block:: text

   diff = X * 2^24 - D
   x    = (diff + 2^17) >> 18          output, Q.6
   D    = D + (diff >> K)               for the next sample

The time constant is ``2^K`` samples. While ``DC_CTRL.ENABLE`` is clear,
``x = 64 X`` and ``D`` is set to zero, so an enable starts from a zero
estimate. ``D`` stays within -8 x 2\ :sup:`24` to 7 x 2\ :sup:`24`, and
``x`` within -960 to 960.

Pulse blanker
~~~~~~~~~~~~~

The blanker measures ``m = |xI| + |xQ|`` on the DC-removed sample and keeps
a hold-off count ``h`` (reset value 0):

* if ``m >= THRESH``, the sample is blanked and ``h`` is set to
  ``HOLDOFF``;
* otherwise, if ``h > 0``, the sample is blanked and ``h`` is decremented;
* otherwise the sample passes.

A pulse therefore blanks every sample at or above the threshold and the
``HOLDOFF`` samples after the last of them. A blanked sample enters notch
section 0 as ``(0, 0)``, freezes the adaptation of both notch sections for
that sample, and leaves the front end as exactly ``I = 0``, ``Q = 0``.
Every blanked sample adds one to ``BLANK_COUNT`` (modulo 2\ :sup:`32`).
While ``BLANK_CTRL.ENABLE`` is clear nothing is blanked and ``h`` is set to
zero.

Set ``THRESH`` above the values of ``m`` that samples without a pulse
reach, because each such sample blanks ``1 + HOLDOFF`` samples of signal
along with the noise. A CW of amplitude ``A`` input steps adds up to
1.41 ``A`` steps to ``m``. Choose the lowest ``THRESH`` that fewer than 1
in 1,000 samples without a pulse reach, and a ``HOLDOFF`` that covers the
samples of a pulse that fall below it. With two CWs of 3 steps in noise of
1.5 steps per component, 1 % of the samples between pulses reach 12 steps
(768) and 0.06 % reach 14 steps (896), so ``THRESH`` is 896 for that case
(``make jammer_budget``). While the threshold is right, ``BLANK_COUNT``
advances by little more than the pulse duty times the samples.

Notch sections
~~~~~~~~~~~~~~

Each notch section is a complex one-pole, one-zero filter with its zero at
``z = exp(j phi)`` on the unit circle and its pole at ``rho z``:

.. code-block:: text

   H(z^-1) = (1 - z z^-1) / (1 - rho z z^-1),   rho = 1 - 2^-R

In real terms this is a second-order IIR section with two states. Because
the pole and zero sit at one frequency only, a CW at ``+f`` is removed and
the band at ``-f`` is left alone. ``R`` is ``RHO_SHIFT`` (1 to 8) and
``phi`` is the section's 24-bit phase ``P`` in turns times 2\ :sup:`24`.
``P`` read as a signed value is the tracked complex-baseband frequency:

.. code-block:: text

   f = P_signed x 40 MHz / 2^24 = P_signed x 2.384185791015625 Hz

A CW at +2.3 MHz is therefore notched at ``P = 964,690`` (0x0EB852).

The section keeps a complex state ``w`` (16-bit signed components, Q.9) and
the coefficient ``(c, s)`` (16-bit signed, Q.15) it will use for the next
sample. For input ``x`` and output ``y`` (Q.6) of sample ``n``:

.. code-block:: text

   kI = (c wI - s wQ + 2^17) >> 18
   kQ = (c wQ + s wI + 2^17) >> 18
   yI = sat(xI + kI, 2047)
   yQ = sat(xQ + kQ, 2047)
   g  = eQ kI - eI kQ                  e: output of section 1
   P  = P - STEP   if g > 0            (adaptation, see below)
   P  = P + STEP   if g < 0            (modulo 2^24)
   wI = 8 yI - ((8 yI) >> R) - 8 xI
   wQ = 8 yQ - ((8 yQ) >> R) - 8 xQ
   (c, s) = Z(P_n)

Here ``P_n`` is the phase held when sample ``n`` arrived, before its own
adaptation step, so the coefficient used for sample ``n + 1`` is formed from
the phase as it was at sample ``n``. The one-sample lag lets the hardware
form the coefficient while the filter runs. ``w`` always fits 16 bits
because ``|x|`` and ``|y|`` are at most 2,047. This is the direct form of
``H``: ``y(n) = x(n) - z x(n-1) + rho z y(n-1)``, with ``k = z w``.

Both sections adapt on the output of the cascade. ``e`` is the output
``y`` of section 1 for the same sample ``n``, before requantization. For
section 1 this is its own output, and for section 0 it is its output after
section 1. While section 1 is disabled it passes its input, so ``e`` is
section 0's own ``y``. A section used with the other disabled therefore
adapts on its own output. ``g`` is half the derivative of ``|e|^2`` with
respect to the section's ``phi``, with ``w`` of both sections held, so the
phase takes one sign-gradient step of ``STEP`` against it. The step is
taken only when ``ADAPT`` is set and the sample is not blanked. A tone at
``f`` draws ``P`` towards it at up to ``STEP`` per sample.

The coefficient ``Z(P)`` comes from a table of 1,025 entries
``T[k] = round(32767 sin(2 pi k / 1024))``, ``k = 0`` to 1,024, rounded to
the nearest integer, and linear interpolation:

.. code-block:: text

   S(t)  = T[t >> 10] + (((T[(t >> 10) + 1] - T[t >> 10]) x (t & 1023) + 512) >> 10)
   u     = P >> 4                        20 bits
   Z(P)  = (S((u + 2^18) mod 2^20), S(u))

so ``c`` approximates 32,767 cos(phi) and ``s`` 32,767 sin(phi).

While ``ENABLE`` is clear, the section passes its input unchanged
(``y = x``), ``w`` is set to zero and ``P`` does not adapt, but ``(c, s)``
is still formed from ``P`` for every sample. When ``ENABLE`` is set again
the section therefore starts from zero state. At reset ``P = 0``, ``w = 0``
and ``(c, s) = (32767, 0)``.

A converged section must meet the limits below. They apply to a CW of
amplitude 3 input steps at +2.3 MHz in complex Gaussian noise of 1.5 steps
per component, quantized to the 4-bit input, with ``RHO_SHIFT`` 5,
``STEP`` 64, ``ADAPT`` set, ``P`` starting at 0 and the other section
disabled, over 16 coefficients read 1,000 samples apart from sample 48,000
on:

* the median attenuation at the tone is at least 30 dB, and every one is at
  least 20 dB;
* the response at 1 MHz either side of the tone is within 1 dB of 0 dB for
  every coefficient;
* the median tracked frequency is within 5 kHz of the tone.

With two CWs, the two sections must settle on different ones. Which section
takes which tone is not specified. The limits below apply to two CWs at
+2.3 MHz and at 2.3 MHz less a spacing ``d`` of 1 MHz to 6 MHz, in complex
Gaussian noise of 1.5 steps per component, rounded to the nearest 4-bit
input code and limited to -8 to 7. The tones have amplitudes of 3 and 3
input steps (equal power), or 3 and 1.5 steps in either order (6 dB
apart). Both sections are enabled with
``RHO_SHIFT`` 5, ``STEP`` 64 and ``ADAPT`` set, section 0 starts at ``P`` =
0x066666 (+1 MHz) and section 1 at ``P`` = 0xF9999A (-1 MHz), and 16
coefficients and phases of each section are read 1,000 samples apart from
sample 320,000 on:

* the median tracked frequencies of the two sections are within 5 kHz of
  different tones;
* at each tone, the attenuation of the cascade (the sum of both sections'
  attenuations in dB, from coefficients read together) has a median of at
  least 30 dB, and every one is at least 20 dB.

Start the sections apart. From the same phase both move towards the nearer
or stronger tone, and the one that loses that race can need far longer than
320,000 samples to reach a weaker tone several megahertz away.

With no CW present, an adapting section walks at random by ``STEP`` per
sample and stays near the phase it started from for seconds (with
``STEP`` 64 it takes about 1 s to wander 1 MHz). While it sits within a few
hundred kilohertz of the signal's carrier it removes part of the signal's
main lobe. The table gives the change of the correlator SNR against the
bypassed front end, measured by ``make notch_loss`` on the model's front
end. One GPS C/A signal at 45 dB-Hz and 1,234.5 Hz goes through both paths
with the same noise, section 0 adapts with ``RHO_SHIFT`` 5 and ``STEP`` 64,
and the other registers keep their reset values. The figure is the mean over
10 blocks of 100 prompts of 1 ms, after 20 ms of settling, with its 95 %
interval, for ``SEED`` 1. ``SEED`` 2 gives 0.9 dB ± 0.1 dB and 0.0 dB ±
0.03 dB.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Start of the section
     - SNR loss
     - Notch frequency during the run
   * - ``P`` = 0 (reset value, 0 Hz)
     - 1.2 dB ± 0.1 dB
     - -0.43 MHz to +0.36 MHz
   * - ``P`` = 0x400000 (+10 MHz)
     - 0.0 dB ± 0.03 dB
     - +9.12 MHz to +10.22 MHz

With both sections adapting from the two-tone starts (+1 MHz and -1 MHz),
the sections move away from the band centre. With no CW they drift apart.
With one CW, section 0 takes it and section 1 stops near -0.3 MHz when the
tone leaves ``e``, then drifts down and passes -1 MHz after about 10 ms.
The second table gives the change of the correlator SNR in these cases,
measured by ``make notch_loss`` as above, with section 1 set as section 0.
The CW is at +2.3 MHz with twice the noise amplitude, the ratio of the
single-tone limits above. With no CW the reference is the bypassed front
end, and with the CW it is section 0 adapting alone from +1 MHz on the same
samples, so the figure is the cost of the spare section. ``SEED`` 2 gives
0.04 dB ± 0.06 dB and 0.07 dB ± 0.08 dB.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Case, both sections adapting
     - SNR loss
     - Notch frequencies during the run
   * - No CW, against the bypassed front end
     - 0.06 dB ± 0.07 dB
     - Section 0 from +1.83 MHz to +9.65 MHz, section 1 from -9.08 MHz to
       -2.13 MHz
   * - CW at +2.3 MHz, against section 0 alone
     - 0.06 dB ± 0.16 dB
     - Section 0 from +2.294 MHz to +2.307 MHz, section 1 from -12.62 MHz
       to -1.28 MHz

Set ``ADAPT`` only while a CW is present, or write ``NOTCHk_PHASE`` away
from the band centre before you set ``ENABLE``.

Requantization
~~~~~~~~~~~~~~

Each component ``v`` of the output of notch section 1 is requantized with
the three thresholds ``T1``, ``T2`` and ``T3`` of ``REQ_THRESH``:

.. code-block:: text

   m   = (|v| >= T1) + (|v| >= T2) + (|v| >= T3)       0 to 3
   out = -m if v < 0, otherwise m

The output is in -3 to 3, and -4 is never produced. The thresholds need not
be ordered. A blanked sample is ``(0, 0)`` whatever the thresholds. The
reset thresholds lie halfway between input codes, so that a DC estimate a
fraction of a step from zero does not move a code from one level to
another.

AGC histogram
~~~~~~~~~~~~~

The histogram counts the raw 4-bit components. Bin ``b`` (0 to 7) holds the
components with ``X = b`` or ``X = -1 - b``, so bin 7 counts full-scale
codes 7 and -8. ``I`` and ``Q`` have their own eight bins.

A window is 40,000 samples (1 ms). Samples taken while ``HIST_CTRL.ENABLE``
is set are counted in the live bins. With the 40,000th sample of a window
(that sample included) the live bins are copied into the read bins
``HIST_BIN0`` to ``HIST_BIN7``, the live bins clear, ``HIST_SEQ`` advances
and the front end raises its interrupt event (``IRQ_STATUS.HIST0`` for band
0, ``HIST1`` for band 1). The read bins hold their values until the next
window completes, so you have 1 ms to read them. Reading ``HIST_SEQ``
before and after the bins tells you whether they changed while you read.

A sample taken with ``ENABLE`` clear clears the live bins and the window
position, so the first window starts with the first sample after you set
``ENABLE``. The read bins and ``HIST_SEQ`` keep their values.

Front-end registers (0x00300, 0x00400)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Band 0 is at 0x300 and band 1 at 0x400, with the same layout. The offsets
below are from the band's base. A write that breaks a rule given here is
refused and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x00
     - ``DC_CTRL``
     - RW
     - bit 0 ``ENABLE`` (reset 1); bits 12:8 ``SHIFT`` (0 to 24, reset
       16). A ``SHIFT`` above 24 is refused.
   * - 0x04
     - ``DC_EST_I``
     - RO
     - ``D`` of the I component, 24 fractional bits, sign-extended
   * - 0x08
     - ``DC_EST_Q``
     - RO
     - ``D`` of the Q component
   * - 0x10
     - ``BLANK_CTRL``
     - RW
     - bit 0 ``ENABLE`` (reset 0); bits 27:16 ``THRESH`` (Q.6, reset
       0xFFF)
   * - 0x14
     - ``BLANK_HOLDOFF``
     - RW
     - bits 15:0 ``HOLDOFF`` in samples (reset 0)
   * - 0x18
     - ``BLANK_COUNT``
     - RO
     - Blanked samples, modulo 2\ :sup:`32`
   * - 0x20
     - ``NOTCH0_CTRL``
     - RW
     - bit 0 ``ENABLE`` (reset 0); bit 1 ``ADAPT`` (reset 0); bits 11:8
       ``RHO_SHIFT`` (1 to 8, reset 5). Other ``RHO_SHIFT`` values are
       refused.
   * - 0x24
     - ``NOTCH0_STEP``
     - RW
     - bits 15:0 ``STEP``, phase units per sample (reset 64)
   * - 0x28
     - ``NOTCH0_PHASE``
     - RW
     - bits 23:0 ``P`` (reset 0). A write is refused while ``ENABLE`` is
       set, and while the section still processes a sample taken with
       ``ENABLE`` set (up to 12 cycles after that sample's ``raw_valid``).
   * - 0x2C
     - ``NOTCH0_COEF``
     - RO
     - bits 15:0 ``c``, bits 31:16 ``s``: the coefficient that the next
       sample will use
   * - 0x30 to 0x3C
     - ``NOTCH1_*``
     - 
     - Notch section 1, as for section 0
   * - 0x40
     - ``REQ_THRESH``
     - RW
     - bits 9:0 ``T1`` (reset 32); bits 19:10 ``T2`` (reset 96); bits
       29:20 ``T3`` (reset 160), all Q.6
   * - 0x50
     - ``HIST_CTRL``
     - RW
     - bit 0 ``ENABLE`` (reset 0)
   * - 0x54
     - ``HIST_SEQ``
     - RO
     - Completed windows, modulo 2\ :sup:`32`
   * - 0x60 to 0x7C
     - ``HIST_BIN0`` to ``HIST_BIN7``
     - RO
     - Read bin ``b`` at 0x60 + 4 ``b``: bits 15:0 the I count, bits 31:16
       the Q count

The front end decodes only the low 8 bits of the address.
