Equalizer
=========

``wrc_equalizer`` is a 16-tap FIR filter on the four lanes of the ``al_*``
stream, followed by a decision-feedback slicer that gives a tentative decision
for every equalized sample. It advances only on valid words and never stalls.
The filter shapes the samples towards the GPR target of the sector's zone,
``32 * (a[k] + g1 * a[k-1] + g2 * a[k-2])`` (see the data path overview). The
slicer uses the same target, and its decisions leave on ``eq_dec`` in the same
word and lane as the sample they belong to.

Sample positions
----------------

Inside a sector, the samples of the ``al_*`` stream are numbered from the
sector's SOS word: lane ``i`` of the ``w``-th valid word (``w`` = 0 for the SOS
word) is input position ``n = 4w + i``. The ``eq_*`` stream has exactly one
word for every ``al_*`` word, with the same sideband, so it has the same
numbering. The filter needs eight samples after the one it equalizes, so the
output is delayed by eight positions:

* eq position ``m`` holds the equalized sample of input position ``m - 8``;
* the first two eq words of every sector (positions 0 to 7) are erased in all
  lanes;
* the last two input words of a sector are filtered as history only and never
  leave as equalized samples.

The aligner ends every sector with a flush of 12 samples taken after the read
gate fell, padded to a whole word, so the positions that are lost are flush
samples or padding.

Filter
------

Let ``x[n]`` be the input sample at position ``n`` as a signed integer (the
8-bit code of ``al_data``). An erased input sample (``al_erase`` set) enters
the filter as zero. Positions before the SOS word (``n < 0``) also count as
zero, so the filter history is cleared at every sector start and no sample of
the previous sector reaches the new one. With ``c[j]`` the signed 12-bit code
of tap ``j``, the accumulator for output position ``n`` is

``acc[n] = sum over j = 0..15 of c[j] * x[n + 8 - j]``

Tap 8 is the cursor (it multiplies ``x[n]``). Taps 0 to 7 multiply the eight
later samples and taps 9 to 15 the seven earlier ones. A tap code ``c`` stands
for the value ``c / 1024``. Every product fits in 20 bits and the sum in 24
bits, so the accumulator never overflows.

The output is rounded half up and saturated:

``y[n] = min(127, max(-127, floor((acc[n] + 512) / 1024)))``

The floor is an arithmetic shift right by 10. The code -128 is never produced
by the arithmetic. If input position ``n`` is erased (its own ``al_erase``
bit), ``y[n]`` is -128 (``8'h80``), whatever the other samples in the span.
An erased sample inside the span of a valid output only contributes zero.

Tentative decisions
-------------------

The slicer decides the bits in eq position order with two bits of decision
feedback. Here ``y[m]`` is the ``eq_data`` sample at eq position ``m``. Let ``g1`` and ``g2`` be the signed 8-bit target codes (value
``code / 64``) and ``s1 = 2 * d[m-1] - 1``, ``s2 = 2 * d[m-2] - 1`` the levels
of the two previous decisions. Then

``d[m] = 1`` if ``2 * y[m] - s1 * g1 - s2 * g2 >= 0``, otherwise ``d[m] = 0``,

which compares ``y[m]`` with the post-cursor part of the target,
``32 * (g1 * s1 + g2 * s2)``, without rounding. A tie decides 1. An erased
sample (``y[m] = -128``) decides 0. Every decision, including one of an erased
sample, feeds back into the next two. Because eq positions 0 to 7 are erased,
the feedback at position 8 is ``d[6] = d[7] = 0``, so no state carries over
from one sector to the next.

The slicer also forms twice the error against the ideal level,

``e[m] = 2 * y[m] - 64 * (2 * d[m] - 1) - s1 * g1 - s2 * g2``

as an 11-bit signed value on ``eq_error``. It is zero in an erased lane, and in
every lane of a word when ``freeze`` was high in the cycle before the word
leaves.

Coefficients and sector boundaries
----------------------------------

When an ``al_*`` word with SOS is accepted, the equalizer loads the 16 taps
and the target of the zone in that word's ZONE field from ``zone_taps``,
``zone_g1`` and ``zone_g2``. The loaded set filters every output position of
the sector and is carried with each word to the slicer, so a sector never
sees another sector's coefficients, even when two sectors follow each other
without a gap.

``eq_desc`` carries the sector's target on every word: ``g1`` in bits 7:0 and
``g2`` in bits 15:8. Bits 35:16 are zero. SOS, EOS, SEQ, ZONE and TAG of every
``al_sb`` word pass unchanged to the ``eq_sb`` of the same word. The other
sideband bits are zero.

In the cycle after an ``al_*`` word with EOS is accepted, ``wb_valid`` is high
for one cycle with the sector's SEQ on ``wb_seq`` and the working taps and
target on ``wb_taps``, ``wb_g1`` and ``wb_g2``. A sector whose single word has
both SOS and EOS loads and writes back the same set. Until the adaptation is
built, the working set is the loaded set.

Latency
-------

An ``al_*`` word accepted in cycle ``t`` leaves as the ``eq_*`` word with the
same sideband in cycle ``t + 6``. Bubbles in the input pass through as
bubbles. ``evt_saturation`` is high for one cycle, in the same cycle as the
word, when the clamp changed a lane of an ``eq_*`` word, that is, when the
rounded value ``floor((acc[n] + 512) / 1024)`` of a lane that is not erased
was above 127 or below -127.

Reset
-----

``rst_n`` clears the valid pipeline, the working coefficient set (all taps
zero, target zero) and the slicer feedback, so a word in flight at the reset
never leaves. The first ``al_*`` word after the reset is accepted in the first
cycle after it. The sample history needs no reset, because the SOS word clears
it.

Adaptation
----------

Sign-error LMS on the taps and the target is not built yet, and ``freeze`` has
no effect other than on ``eq_error``. With the loaded set held, the equalizer
equals the static filter above bit for bit. The update will be added without
changing the filter: the working tap registers already have their own next
state, and ``eq_error`` gives the error of each decision. The update will
leave the cursor (tap 8) and its earlier neighbour (tap 7) at their loaded
values. A shift of the sampling phase by a fraction of a bit, matched by an
opposite fractional delay in the taps, leaves the output unchanged, so an
unconstrained update and the timing loop would drift together. Holding two
adjacent main taps pins the filter's delay. The target stays monic, so its
leading coefficient also fixes the gain.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous active-low reset
   * - ``al_valid``
     - in
     - 1
     - input word valid
   * - ``al_data``
     - in
     - 32
     - four 8-bit samples, lane ``i`` in bits ``8i+7:8i``
   * - ``al_erase``
     - in
     - 4
     - per-lane erasure flag
   * - ``al_sb``
     - in
     - 22
     - sideband word
   * - ``eq_valid``
     - out
     - 1
     - output word valid
   * - ``eq_data``
     - out
     - 32
     - four equalized samples, -128 for an erased position
   * - ``eq_dec``
     - out
     - 4
     - tentative decision per lane, 1 for bit 1
   * - ``eq_error``
     - out
     - 44
     - twice the decision error per lane, 11-bit signed, lane ``i`` in bits
       ``11i+10:11i``
   * - ``eq_sb``
     - out
     - 22
     - sideband word of the matching input word
   * - ``eq_desc``
     - out
     - 36
     - sector target (``g1`` 7:0, ``g2`` 15:8), other bits zero
   * - ``zone_taps``
     - in
     - 768
     - taps of the four zones, tap ``j`` of zone ``z`` in bits
       ``12(16z+j)+11:12(16z+j)``
   * - ``zone_g1``, ``zone_g2``
     - in
     - 32
     - target codes of the four zones, zone ``z`` in bits ``8z+7:8z``
   * - ``freeze``
     - in
     - 1
     - adaptation freeze
   * - ``wb_valid``
     - out
     - 1
     - write-back record valid, one cycle
   * - ``wb_seq``
     - out
     - 3
     - SEQ of the written-back sector
   * - ``wb_taps``
     - out
     - 192
     - working taps, tap ``j`` in bits ``12j+11:12j``
   * - ``wb_g1``, ``wb_g2``
     - out
     - 8
     - working target codes
   * - ``evt_saturation``
     - out
     - 1
     - an output word had a saturated lane

Configuration fields
--------------------

.. list-table::
   :header-rows: 1

   * - name
     - width
     - signedness
     - scope
     - reset value
     - written back
   * - ``taps`` (16 fields, tap 0 to tap 15)
     - 12 each
     - signed, 10 fraction bits
     - per zone
     - tap 8 is 1024 (1.0), all others 0
     - yes
   * - ``g1``
     - 8
     - signed, 6 fraction bits
     - per zone
     - 64 (1.0)
     - yes
   * - ``g2``
     - 8
     - signed, 6 fraction bits
     - per zone
     - 0
     - yes

The reset values give a pass-through filter and the target ``1 + D``.
