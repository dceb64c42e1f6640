Loop engine
-----------

The loop engine (``olt_loop``) turns every dump into one NCO update and one
dump record. It measures the carrier phase, frequency and code errors of the
dump, runs an FLL-assisted third-order PLL and a carrier-aided second-order
DLL, keeps the lock detectors and the C/N0 estimate, and sends the new rates
back to the channel. This section gives its arithmetic exactly, so that a
fixed-point model built from it matches the hardware bit for bit.

All quantities are integers. ``a >>> n`` is an arithmetic right shift (the
floor of ``a / 2^n``), ``a << n`` a left shift, and every intermediate result
is exact unless a width or a saturation is stated. ``sat(a, lo, hi)`` clamps
``a`` to ``[lo, hi]``. ``bitlen(v)`` of an unsigned value is the number of
bits up to and including its leading one (0 for zero). The integration time of a
dump is ``t = CODE_MS x INT_LEN`` in ms (``CODE_MS`` and ``INT_LEN`` of 0
taken as 1), from 1 to 20, and it scales the frequency discriminator and
the C/N0 estimate. The gains carry the integration time as given in
`Carrier loop`_.

Inputs and state
~~~~~~~~~~~~~~~~

A dump carries the ten 24-bit correlations, the channel, the generation
counts, the carrier rate ``CARR_RATE`` and code rate ``CODE_RATE`` the
integration ran under, ``INT_LEN``, ``DISC``, both loop modes and the first
bit. The first bit is set on the dump of the integration that begins at
the start sample, and on no other (see `First dump`_). Only the
early, prompt and late correlations (``IE, QE, IP, QP, IL, QL``) enter the
loops.

The loop configuration words ``LOOP_CFG0`` to ``LOOP_CFG6`` and
``CODE_MS`` that apply to a dump are those the integration ran under: the words taken by the channel's
start, or by the ``ARM`` whose commit began the integration. They do not
travel with the dump. Each start and ``ARM`` fetch writes them into one of
three configuration entries that the loop engine keeps for the channel, and
the dump names its entry. The engine reads the entry once, in the cycle
after it takes the dump, and keeps that copy for the whole computation, so
a later fetch into the same entry never changes a dump already taken. When
it takes the last dump before a commit it reports the channel, which lets
``ARM`` clear.

The engine keeps the following state per channel.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - State
     - Width
     - Meaning
   * - ``valid``
     - 1
     - State holds a channel. Cleared by reset and by the tracking soft
       reset.
   * - ``vel``
     - 40 signed
     - Carrier rate integrator, carrier rate units times 2\ :sup:`8`
   * - ``acc``
     - 40 signed
     - Carrier acceleration integrator, carrier rate units times
       2\ :sup:`16` per dump
   * - ``cint``
     - 40 signed
     - Code rate integrator, code rate units times 2\ :sup:`8`
   * - ``cref``
     - 32 signed
     - Carrier rate at the last code loop reseed, the reference for aiding
   * - ``hvalid``, ``hI``, ``hQ``
     - 1, 16, 16
     - FLL history: the previous normalized prompt
   * - ``pcnt``, ``fcnt``
     - 8, 8
     - Phase and frequency lock counters
   * - ``plock``, ``flock``, ``clock``
     - 1 each
     - Phase, frequency and code lock flags
   * - ``cn0``
     - 16
     - Last C/N0 estimate, unsigned 8.8 dB-Hz
   * - ``wcnt``, ``wshift``
     - 8, 4
     - Dumps in the current C/N0 window and the window's prompt shift
   * - ``SI``, ``SQ``, ``W``
     - 24, 24, 32
     - C/N0 window sums (signed, signed, unsigned)
   * - ``cgen``, ``kgen``, ``cmode``, ``kmode``, ``ilen``
     - 4, 4, 1, 1, 5
     - Carrier and code generation counts, loop modes and integration time
       ``t`` of the previous dump

Order of processing
~~~~~~~~~~~~~~~~~~~

For each dump the engine applies, in this order: the reseed rule, the
integration time rule, the first dump rule, the zero-power test, the
discriminators, the lock detectors, the C/N0 window, the carrier loop, the
code loop, and finally it stores the state and sends the update and the
record. It then stores the dump's generation counts, loop modes and ``t``
and sets ``valid``.

Reseed
~~~~~~

The carrier loop is reseeded when it is in hardware mode for this dump and
``valid`` is clear, the dump's carrier generation differs from ``cgen``, or
``cmode`` was firmware. Reseeding sets ``vel = CARR_RATE << 8`` and
``acc = 0``. The code loop is reseeded under the same rule with ``kgen`` and
``kmode``, and sets ``cint = CODE_RATE << 8`` and ``cref = CARR_RATE``. A
generation change of a loop in firmware mode reseeds nothing, because its
integrators are not used until it returns to hardware, which reseeds them.

When either loop is reseeded, or ``valid`` is clear, the engine also clears
the FLL history (``hvalid = 0``), the lock counters and flags, the C/N0
window (``wcnt = 0``, sums zero) and ``cn0``.

Integration time change
~~~~~~~~~~~~~~~~~~~~~~~

When ``valid`` is set and the dump's ``t`` differs from ``ilen``, the
engine clears the FLL history, sets ``pcnt`` and ``fcnt`` to zero and
restarts the C/N0 window (``wcnt = 0``, sums zero). The integrators, the
lock flags and ``cn0`` are kept, so the next update reports the last values
until the new windows produce their own. The dump itself is the first dump
of the new windows, unless it is a first dump.

First dump
~~~~~~~~~~

The first integration after a start begins at the start sample, which can
fall anywhere in a code period and at any epoch count (``START_EPOCH``), so
it usually spans fewer than ``INT_LEN`` code periods. Every later
integration spans exactly ``INT_LEN`` code periods, because a commit only
takes effect at a boundary, where the epoch count is zero. The first dump is
therefore left out of the lock detectors and the C/N0 window, whatever its
length.

A dump with the first bit set clears the FLL history, the lock counters and
flags, the C/N0 window (``wcnt = 0``, sums zero) and ``cn0``, as a reseed
does, whatever the loop modes. It then leaves all of them cleared:

* ``hvalid`` stays clear, so the next dump has ``FD = 0`` and leaves
  ``fcnt`` unchanged
* ``pcnt``, ``fcnt`` and the lock flags are not counted
* the dump does not add to the C/N0 window and does not choose ``wshift``

A dump with the first bit set is not used by the carrier and code loops,
whatever its length. As for a zero-power dump, both apply bits of its update
are clear and the update carries the dump's own rates, so the channel keeps
its NCO words. The integrators are not changed except by the reseed that
the dump's generation counts call for. The discriminators are computed and
reported as for any other dump. The update therefore carries the dump's
rates and zero lock flags and C/N0. Loops in firmware mode are not
affected, because firmware sees the first bit in the record. A first dump
of zero power follows the zero-power rule as well, which leaves the same
state.

Zero power
~~~~~~~~~~

A dump whose ten correlations are all zero (a fully blanked integration) has
zero power. Its three discriminators are zero, both apply bits are clear and
the update carries the dump's own rates, so the channel keeps its NCO rates.
The integrators are not changed. The FLL history is cleared, ``pcnt``,
``fcnt`` and all three lock flags are cleared, and the C/N0 window and
``cn0`` are left as they are. The zero-power bit of the record is set.

Normalization
~~~~~~~~~~~~~

The six loop correlations share one shift. With
``n = bitlen(max(|IE|, |QE|, |IP|, |QP|, |IL|, |QL|))`` each value ``v``
becomes ``v >>> (n - 15)`` when ``n >= 15`` and ``v << (15 - n)`` when
``n < 15``, a 16-bit signed value whose largest magnitude is at least
2\ :sup:`14` unless all six are zero. The normalized prompt is written ``(pI, pQ)`` and the
normalized early and late ``(eI, eQ)`` and ``(lI, lQ)``.

The same rule normalizes the FLL pair ``(dot, cross)``: with
``n = bitlen(max(|dot|, |cross|))``, the pair is shifted right by ``n - 15``
or left by ``15 - n`` in the same way. The pairs ``(pI, pQ)``, ``(eI, eQ)``
and ``(lI, lQ)`` enter circular vectoring with the shared shift. The
operands of linear vectoring keep the rules given where they are used.

CORDIC
~~~~~~

One 16-stage CORDIC serves every angle, magnitude and ratio. It has three
modes. All use 16 iterations ``i = 0 to 15`` in which ``x``, ``y`` and ``z``
are updated together from their old values. There is no gain compensation.

Circular vectoring takes a normalized pair ``(X, Y)`` of 16-bit signed
values and returns an angle and a magnitude. It starts from ``x = 4X`` and
``y = 4Y`` (two guard bits) and ``z = 0``. If ``x < 0`` it sets
``x = -x`` and ``y = -y``, and in four-quadrant mode also
``z = -2^17``. Then each iteration does

* if ``y >= 0``: ``x += y >>> i``, ``y -= x >>> i``, ``z += A[i]``
* otherwise: ``x -= y >>> i``, ``y += x >>> i``, ``z -= A[i]``

with ``A[i] = round(2^18 x atan(2^-i) / (2 pi))``, which is 32768, 19344,
10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3, 1. ``z`` is
kept modulo 2\ :sup:`18` as a signed 18-bit value. The angle is bits 17:2 of
``(z + 2) mod 2^18``, a 16-bit signed value in units of 2\ :sup:`-16`
cycle. The magnitude is ``x >>> 2``, which is the vector length times the
CORDIC gain (about 1.6468), below 2\ :sup:`17`. If ``X`` and ``Y`` are both
zero, the angle is zero.

Two-quadrant mode (Costas) gives ``atan(Y / X)`` in [-1/4, 1/4] cycle and
four-quadrant mode gives ``atan2(Y, X)`` in [-1/2, 1/2) cycle.

Linear vectoring takes ``x > 0`` and ``y`` with ``|y| <= x < 2^18`` and
returns ``z``, about ``2^16 y / x``. It starts from ``z = 0`` and each
iteration does

* if ``y >= 0``: ``y -= x >>> i``, ``z += 2^(16 - i)``
* otherwise: ``y += x >>> i``, ``z -= 2^(16 - i)``

The operands never need more than 20 bits for ``x`` and ``y``.

Discriminators
~~~~~~~~~~~~~~

The phase discriminator ``PD`` is the circular vectoring angle of
``(pI, pQ)``, in two-quadrant mode when ``DISC`` is 0 (Costas, data signal)
and in four-quadrant mode when ``DISC`` is 1 (pilot). Its unit is
2\ :sup:`-16` cycle.

The frequency discriminator ``FD`` uses the previous normalized prompt. If
``hvalid`` is clear, ``FD = 0``. Otherwise

* ``cross = hI x pQ - hQ x pI`` and ``dot = hI x pI + hQ x pQ``
* ``dtheta`` is the circular vectoring angle of the normalized pair
  ``(dot, cross)``, in the same quadrant mode as ``PD``
* ``FD = (dtheta x R[t] + 2^15) >>> 16``, with
  ``R[n] = round(65536 / n)`` (``R[1] = 65536``)

``FD`` is the phase change per ms in units of 2\ :sup:`-16` cycle, that is
1,000 / 65,536 Hz per unit, for a code whose period is ``CODE_MS`` ms.

The code discriminator ``CD`` is the normalized early-minus-late envelope.
``mE`` and ``mL`` are the circular vectoring magnitudes of ``(eI, eQ)`` and
``(lI, lQ)``. If ``mE + mL = 0``, ``CD = 0``. Otherwise ``z`` is the linear
vectoring result for ``x = mE + mL`` and ``y = mE - mL``, and
``CD = sat((z + 2) >>> 2, -16384, 16384)``, a signed value with 14
fractional bits (16,384 is 1).

The record carries ``PD``, ``FD`` and ``CD`` as 16-bit signed values. All
three are zero for a zero-power dump.

Lock detectors
~~~~~~~~~~~~~~

Each of phase and frequency lock has an up and down counter with hysteresis.
``N`` is ``LOCK_COUNT``, with 0 taken as 1. A dump is in phase when
``|PD| <= PLI_THRESH`` and in frequency when ``|FD| <= FLI_THRESH`` (both
compared as unsigned magnitudes). A first dump counts in neither. For each
counter:

* a dump that passes sets ``cnt = min(cnt + 1, N)``, and the flag is set if
  ``cnt`` is then ``N``
* a dump that fails sets ``cnt = max(cnt - 1, 0)``, and the flag is cleared
  if ``cnt`` is then 0

The frequency counter is left unchanged by a dump with ``FD`` taken as zero
because ``hvalid`` was clear. Code lock follows the C/N0 estimate: when a
window completes, ``clock`` is set if the new ``cn0 >= CN0_ON`` and cleared
if it is below ``CN0_OFF``, and kept otherwise.

C/N0 estimate
~~~~~~~~~~~~~

The estimate is the narrowband-to-wideband power ratio method over a window
of ``M`` dumps. ``M = 2^m`` is the largest power of two not above
``CN0_WINDOW``, from 2 to 128 (``CN0_WINDOW`` below 2 is taken as 2). Every
dump that is neither zero power nor a first dump adds to the window.

At the first dump of a window (``wcnt = 0``) the window shift is chosen from
that dump's prompt: ``wshift = max(0, bitlen(max(|IP|, |QP|)) - 12)``. Each
dump of the window then takes ``cI = sat(IP >>> wshift, -32767, 32767)`` and
``cQ`` likewise from ``QP``, removes the data sign when ``DISC`` is 0
(``cI = |cI|``, and ``cQ = -cQ`` when the original ``cI`` was negative), and
adds

* ``SI += cI`` and ``SQ += cQ``
* ``W = min(W + cI^2 + cQ^2, 2^32 - 1)``
* ``wcnt += 1``

When ``wcnt`` then reaches ``M`` or more, the window completes and
``wcnt``, ``SI``, ``SQ`` and ``W`` are cleared after use:

* ``aI = sat(SI >>> m, -32767, 32767)``, ``aQ`` likewise from ``SQ``,
  ``nbp = aI^2 + aQ^2`` and ``wbp = W >>> m``
* ``(x, y)`` is ``(wbp, nbp)`` shifted right together by
  ``max(0, bitlen(max(wbp, nbp)) - 18)``
* ``q = 0`` if ``x = 0``, ``q = 65536`` if ``y >= x > 0``, and otherwise
  ``q = sat(z, 0, 65536)`` for the linear vectoring result ``z`` of
  ``(x, y)``
* ``A = (q << m) - 65536`` and ``B = (1 << (m + 16)) - (q << m)``
* ``cn0 = 0`` if ``A <= 0``, ``cn0 = 65535`` if ``B <= 0``, and
  otherwise ``cn0 = sat(LOG(A) - LOG(B) + C[t], 0, 65535)``

``A / B`` is ``(mu - 1) / (M - mu)`` for the ratio ``mu = M q / 2^16``.
``LOG(v)`` of a positive value is ``10 log10(v)`` in 8.8 format from two
tables: with ``k = bitlen(v) - 1`` and ``f`` the six bits below the leading
one (``(v << 6) >> k`` taken modulo 64),
``LOG(v) = E[k] + F[f]``, where ``E[k] = round(2560 k log10(2))`` and
``F[f] = round(2560 log10(1 + f / 64))``.
``C[n] = round(256 (30 - 10 log10(n)))`` converts the ratio per dump into
dB-Hz for an integration of ``n`` ms. All tables round half
away from zero.

Carrier loop
~~~~~~~~~~~~

Every gain field ``K`` of ``LOOP_CFG0`` to ``LOOP_CFG3`` except
``AID_RATIO`` is a 12-bit mantissa ``K[11:0]`` with a 4-bit shift
``K[15:12]``. A gain applied to a discriminator ``d`` gives the term
``g(K, d) = (d x K[11:0]) >>> (K[15:12] + 4)``.

In hardware mode, for a dump that is neither zero power nor a first dump:

* ``acc = sat(acc + g(PLL_K3, PD) + g(FLL_K2, FD), -2^39, 2^39 - 1)``
* ``vel = sat(vel + (acc >>> 8) + g(PLL_K2, PD) + g(FLL_K1, FD), -2^39, 2^39 - 1)``,
  using the new ``acc``
* the carrier rate sent is
  ``sat((vel + g(PLL_K1, PD)) >>> 8, -2^31, 2^31 - 1)`` and the carrier
  apply bit is set

The terms of ``PLL_K1``, ``PLL_K2`` and ``FLL_K1`` are therefore in carrier
rate units times 2\ :sup:`8` and those of ``PLL_K3`` and ``FLL_K2`` in
carrier rate units times 2\ :sup:`16`. For a third-order PLL of natural
frequency ``w0`` with the usual coefficients ``a3`` and ``b3``, an FLL of
natural frequency ``wf`` with ``a2``, and ``T`` the integration time, the
gains are ``b3 w0`` (``PLL_K1``), ``a3 w0^2 T`` (``PLL_K2``),
``w0^3 T^2`` (``PLL_K3``), ``a2 wf T`` (``FLL_K1``) and ``wf^2 T^2``
(``FLL_K2``), converted from Hz per cycle of error into the units above.
In firmware mode, or for a zero-power or first dump, ``vel`` and ``acc``
are kept (after any reseed) and the update carries the dump's
``CARR_RATE`` with the apply bit clear.

Code loop
~~~~~~~~~

``AID_RATIO`` is the unsigned ratio of the chip rate to the carrier
frequency times 2\ :sup:`22` (2,723 for GPS L1 C/A). With ``cr`` the carrier
rate that this update carries:

* ``dc = sat((cr - cref) >>> 8, -32768, 32767)`` and
  ``aid = (dc x AID_RATIO) >>> 6``
* ``cint = sat(cint + g(DLL_K2, CD), -2^39, 2^39 - 1)``
* the code rate sent is
  ``sat((cint + g(DLL_K1, CD) + aid) >>> 8, 0, MaxCodeRate)`` and the code
  apply bit is set

The DLL terms are in code rate units times 2\ :sup:`8`. This is done in
hardware mode for a dump that is neither zero power nor a first dump. In firmware mode, or for a
zero-power or first dump, ``cint`` is kept (after any reseed) and the update
carries the dump's ``CODE_RATE`` with the apply bit clear.

Update and record
~~~~~~~~~~~~~~~~~

The update carries the channel, the two rates and apply bits above, the
dump's two generation counts, the lock flags (``plock``, ``flock``,
``clock``) after this dump and ``cn0`` after this dump. A channel in
firmware mode for both loops still gets an update, with both apply bits
clear.

The dump record (see `Dump record`_) carries the dump's sample count,
channel, saturation flag, generation counts, ``INT_LEN``, loop modes and the
ten correlations, the update's lock flags, C/N0 and rates, the zero-power
bit, the first bit and ``PD``, ``FD`` and ``CD``. So the record's rates are
the dump's rates for a loop in firmware mode or a zero-power or first dump.

Timing and flow
~~~~~~~~~~~~~~~

The engine takes a dump at most every 8 cycles and sends its update at most
150 cycles after it took it. Updates leave in the order the dumps were
taken. The record is offered for one cycle with the update; if
``rec_ready`` is low in that cycle the record is dropped,
``LOOP_DROP_COUNT`` goes up by one (saturating) and ``IRQ_STATUS.DUMP_DROP``
is set. The dumps of one channel must be at least 76 frames (912 cycles) apart,
so that the dump queue has handed every other channel's dump of the same
sample to the engine (96 dumps at one per 8 cycles) and the engine has
stored the channel's state before its next dump. Every integration of at
least 20 chips meets this at any allowed code rate, and the channel rules
refuse a shorter one (see `Start`_).
The tracking soft reset clears ``valid`` for every channel. The dumps
already in the engine are handled as the ``TRACK`` row of the soft resets
gives: a dump read early enough still produces its record, and the updates
of all of them are dropped.

Register accesses in 0x700 to 0x7FF other than a read of
``LOOP_DROP_COUNT`` are refused.
