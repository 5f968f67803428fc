Equalizer
=========

``wrc_equalizer`` filters the interpolated samples of the ``tr_*`` stream with
a 16-tap FIR, slices them with a decision-feedback tentative detector and
forms the errors that close the tracking timing loop, the decision-directed DC
and AGC loops and its own sign-error LMS adaptation. It sits between the timing
unit and the aligner, so every loop that uses its output sees a constant delay
that does not depend on the aligner backlog. It takes the 3, 4 or 5 samples of
each ``tr_*`` word and gives one equalized sample and one decision for each of
them on the ``eq_*`` stream, in a word with the same count. It never stalls.

The filter shapes the samples towards the GPR target ``32 * (a[k] + g1 *
a[k-1] + g2 * a[k-2])`` of the overview chapter, with ``a[k]`` = +1 for bit 1
and -1 for bit 0. The tentative detector, the loop errors and the LMS use the
same target.

All arithmetic is on integers. ``>>>`` is an arithmetic shift right (floor),
``satN(v)`` clamps ``v`` to the ``N``-bit two's complement range and
``sgn(v)`` is -1, 0 or +1.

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
     - 1, 1
     - clock and synchronous active-low reset
   * - ``tr_valid``, ``tr_count``
     - in
     - 1, 3
     - interpolated word valid, 3 to 5 samples in lanes 0 up
   * - ``tr_data``
     - in
     - 40
     - lane ``i`` in bits ``8i+7:8i``, lane 0 the earliest
   * - ``tr_erase``
     - in
     - 5
     - erasure flag of each lane
   * - ``tr_track``
     - in
     - 5
     - the lane holds a tracking sample: after the end of acquisition of an
       open sector, and on a zone's first read also from the phase load on
       (timing chapter, Pull-in on a first read), so the LMS and the DC and
       gain errors take those preamble samples too
   * - ``tr_sb``
     - in
     - 22
     - sideband word
   * - ``eq_valid``, ``eq_count``
     - out
     - 1, 3
     - equalized word valid and its sample count, equal to ``tr_count`` of the
       matching input word
   * - ``eq_data``
     - out
     - 40
     - equalized samples, lane ``i`` in bits ``8i+7:8i``, -127 to 127, -128
       for an erased sample, 0 in lanes ``eq_count`` and up
   * - ``eq_dec``
     - out
     - 5
     - tentative decision of each lane, 1 for bit 1, 0 in lanes ``eq_count``
       and up
   * - ``eq_sb``
     - out
     - 22
     - sideband word of the matching input word (SOS, EOS, SEQ, ZONE, TAG)
   * - ``eq_desc``
     - out
     - 36
     - committed target of the sector (``g1`` in 7:0, ``g2`` in 15:8), other
       bits zero
   * - ``te_valid``, ``te_seq``
     - out
     - 1, 3
     - tracking timing error record, one for every ``eq_*`` word, with its SEQ
   * - ``te_error``
     - out
     - 24
     - Mueller and Muller timing error of the word, two's complement
   * - ``te_count``
     - out
     - 3
     - number of terms in ``te_error``, 0 to 5
   * - ``dd_valid``, ``dd_seq``
     - out
     - 1, 3
     - decision-directed DC and AGC error record for the front end, one for
       every ``eq_*`` word, with its SEQ
   * - ``dd_dc_error``, ``dd_agc_error``
     - out
     - 13, 13
     - DC and AGC errors of the word, two's complement
   * - ``zone_taps``
     - in
     - 768
     - taps of the four zones, tap ``j`` of zone ``z`` in bits
       ``12(16z+j)+11:12(16z+j)``
   * - ``zone_g1``, ``zone_g2``
     - in
     - 32, 32
     - target codes of the four zones, zone ``z`` in bits ``8z+7:8z``
   * - ``zone_eq_tap_shift``, ``zone_eq_target_shift``
     - in
     - 20, 20
     - LMS step shifts of the four zones, zone ``z`` in bits ``5z+4:5z``
   * - ``cfg_eq_adapt_taps``, ``cfg_eq_adapt_target``
     - in
     - 1, 1
     - enable the adaptation of the taps and of the target, latched at the
       commit
   * - ``cfg_eq_freeze``
     - in
     - 1
     - hold the working set, read every cycle
   * - ``wb_valid``, ``wb_seq``
     - out
     - 1, 3
     - write-back record valid for one cycle, with the sector's SEQ
   * - ``wb_taps``
     - out
     - 192
     - working taps rounded to codes, tap ``j`` in bits ``12j+11:12j``
   * - ``wb_g1``, ``wb_g2``
     - out
     - 8, 8
     - working target rounded to codes
   * - ``evt_saturation``
     - out
     - 1
     - an ``eq_*`` word had a lane clamped by the output saturation
   * - ``evt_adapt_limit``
     - out
     - 1
     - an LMS update was clamped at the range of a working value

The ``eq_*`` stream has one word for every ``tr_*`` word, in order, so it has
bubbles exactly where ``tr_*`` has them. ``te_*`` and ``dd_*`` have one record
for every ``eq_*`` word.

Sample positions
----------------

The samples of the ``tr_*`` stream are numbered in arrival order over every
valid word since reset. If the first sample of a word is number ``P``, lane
``i`` (``i < tr_count``) is sample ``P + i``. For sample ``n``, ``x[n]`` is the
signed 8-bit code of its lane, or 0 when its ``tr_erase`` bit is set, ``E[n]``
is its ``tr_erase`` bit and ``K[n]`` its ``tr_track`` bit. Samples before the
first word after reset count as ``x = 0``, ``E = 1`` and ``K = 0``. Lanes at and
above ``tr_count`` are ignored.

The filter needs eight samples after the one it equalizes, so every sample
leaves eight positions late. Lane ``i`` of the ``eq_*`` word that matches the
``tr_*`` word starting at ``P`` carries output position ``m = P + i - 8``, that
is, the equalized sample ``y[m]`` and the decision ``d[m]`` of input sample
``m``. Every sample therefore leaves exactly once and in order. With four
samples a word, a sample leaves in lane ``i`` of the word two words after its
own. The sideband stays with the word, so the first eight positions of the
``eq_*`` SOS word and the words after it belong to the samples before the
read-gate rise, and the eight samples before the gate fall leave in and after
the EOS word.

Filter
------

Each word is filtered with one coefficient set, the working tap codes ``c[j]``
and target codes ``g1``, ``g2`` as held in the cycle after the word is on the
``tr_*`` inputs (see `Adaptation`_). With ``c[j]`` the signed 12-bit code of
tap ``j`` (value ``c / 1024``),

``acc[m] = sum over j = 0..15 of c[j] * x[m + 8 - j]``

Tap 8 is the cursor and multiplies ``x[m]``. Taps 0 to 7 multiply the eight
later samples and taps 9 to 15 the seven earlier ones. Every product fits 20
bits and the sum 24 bits. The output is

``y[m] = -128`` when ``E[m]`` is set, otherwise
``y[m] = min(127, max(-127, (acc[m] + 512) >>> 10))``

so the arithmetic never produces -128. An erased sample inside the span of
another output only contributes zero. A lane below ``tr_count`` is saturated
when it is not erased and ``(acc[m] + 512) >>> 10`` is above 127 or below -127.

Tentative detector
------------------

The tentative detector is a decision-feedback slicer with two feedback taps.
It decides the positions in order, across words and sectors without a
restart. With ``s1 = 2 * d[m-1] - 1`` and ``s2 = 2 * d[m-2] - 1``,

``d[m] = 1`` if ``2 * y[m] - s1 * g1 - s2 * g2 >= 0``, otherwise ``d[m] = 0``

where ``g1`` and ``g2`` are the target codes of the word that holds ``m``. A tie
decides 1, and an erased sample (``y[m] = -128``) decides 0. Every decision
feeds back into the next two. Positions before the first word after reset have
``d = 0``. A decision is final in the cycle it is made, so the detector adds no
decision depth to the flush that the aligner takes after a gate fall.

Loop errors
-----------

The errors use the ideal levels on the scale of twice the equalized sample,
with ``a[m] = 2 * d[m] - 1``:

``L[m] = 64 * a[m] + g1 * a[m-1] + g2 * a[m-2]``

with the target codes of the word that holds ``m``. ``L`` fits 10 bits. The
difference ``D[m] = 2 * y[m] - L[m]`` fits 11 bits. A position takes part in
the loop errors and in the LMS only when it is usable:

``ok[m]`` = ``K[m]`` and ``E[n]`` is clear for every ``n`` from ``m - 7`` to
``m + 8``

so a sample whose filter span holds an erased sample is left out of every
loop, and so is every sample of the preamble, of the gate-low gap and of the
flush.

For each ``eq_*`` word, over its lanes ``i < eq_count`` with positions ``m``:

| ``dd_dc_error = sum of D[m]`` over the lanes with ``ok[m]``
| ``dd_agc_error = sum of -sgn(L[m]) * D[m]`` over the lanes with ``ok[m]``
| ``te_error = sum of y[m] * L[m-1] - y[m-1] * L[m]`` over the lanes with
  ``ok[m]`` and ``ok[m-1]``
| ``te_count`` = the number of lanes in the ``te_error`` sum

For lane 0, position ``m - 1`` is the last lane of the previous ``eq_*`` word,
and ``L[m-1]`` is the level formed there with that word's target. Each term of
``te_error`` fits 18 bits and the sum 21 bits, so ``te_error`` is exact and
sign-extended to 24 bits. The DC and AGC sums fit 13 bits. ``dd_seq`` and ``te_seq`` are the SEQ field of the word's
``eq_sb``. The front end applies the DC and AGC errors as described in its
chapter, and the timing unit the timing error as described in its chapter.

Adaptation
----------

The working set is 16 taps ``W[j]`` (24-bit two's complement, the tap code
times 4096 plus twelve fraction bits) and the target value ``G1`` (20-bit two's
complement, the code times 4096). Taps 7, 8 and 9 (the cursor and both its
neighbours) are held, and the other 13 taps are the adapted taps. The codes
that the filter, the detector and the loop errors use are ``c[j] = W[j] >>>
12``, ``g1 = G1 >>> 12`` and ``g2 = sat8(h - g1)``, where ``h`` is the sum of
the two committed target codes.

For each word, over its lanes ``i < eq_count`` with positions ``m``, the sign of
the error of a usable position is ``u[m] = sgn(D[m])`` when ``ok[m]``, and 0
otherwise. The word gives

| ``S[j] = sum of u[m] * x[m + 8 - j]`` for ``j`` = 0 to 15
| ``T1 = sum of u[m] * a[m-1]``, ``T2 = sum of u[m] * a[m-2]``

where ``x`` are the same input values the filter used. ``S[j]`` fits 11 bits
and ``T1 - T2`` fits 5 bits. The update of the word is

| ``W[j] = sat24(W[j] - ((S[j] * 4096) >>> tap_shift) - V[j])`` for every
  adapted tap, when the taps adapt
| ``G1 = sat20(G1 + (((T1 - T2) * 4096) >>> (target_shift + 1)))``, when the
  target adapts

with the shifts and enables latched at the commit. ``V[j] = W[j] >>>
tap_shift`` is the leakage of tap ``j``, formed from ``W[j]`` as held in
the cycle before the update. A shift of 24 or more gives 0 for a positive
``W[j]`` and -1 for a negative one. For a word on the ``tr_*`` inputs in cycle
``t`` the update is applied at the end of cycle ``t + 9``. It is skipped when,
in that cycle, ``cfg_eq_freeze`` is high, a commit takes place, or the word's
SEQ differs from the SEQ latched at the last commit. A word therefore uses
every update of the words that were on the ``tr_*`` inputs at least nine
cycles before it. ``evt_adapt_limit`` is high in cycle ``t + 10`` when an
applied update was clamped by ``sat24`` or ``sat20``, or left ``g2`` clamped
by ``sat8``.

Constraints
~~~~~~~~~~~

A shift of the sampling phase by a fraction of a bit, matched by an opposite
fractional delay of the taps, leaves the output unchanged, so an unconstrained
update and the timing loop would share a direction that neither restores. The
held taps fix the filter's delay and, with the monic target, its gain at the
cursor.

They leave a second shared direction open. The front end's AGC scales the
equalizer input so that the output matches the ideal levels, while the LMS,
which minimizes the error, prefers a smaller output. With the cursor held, the
LMS shrinks the output through the adapted taps and through the target, the
AGC raises the VGA code in answer, and the two walk away together. The adapted
taps next to the held ones grow, the filter boosts the noise above a quarter
of the bit rate, ``g1`` grows, and the sampling phase settles away from the
phase that acquisition finds. Within a sector the walk is slow, but the
write-back carries it from sector to sector until sectors lose sync. Two
constraints close it:

* The leakage pulls every adapted tap towards zero by ``2^-tap_shift`` of its
  value in each applied update. Zero does not move from sector to sector,
  so the taps that a zone carries forward settle where the gradient balances
  the leakage, whatever the history. Because the leakage scales with the step,
  that point does not depend on ``tap_shift``.
* The target adapts only along ``g1 - g2`` and keeps ``g1 + g2`` at its
  committed sum ``h``, which fixes the largest ideal level ``64 + g1 + g2``
  that the AGC matches.

With the constraints, a zone read sector after sector with the LMS and the
equalizer write-back on stays within these bounds, which the long write-back
run of design-review finding R4 checks over 200 sectors at the BER 1e-3 point
and 0.3 % frequency offset:

* The phase delay of the written-back taps at the preamble frequency,
  ``-arg(C) / (pi / 2)`` samples with ``C = sum of c[j] * exp(-i * pi / 2 *
  (j - 8))``, stays within 0.1 sample of that of the programmed taps.
* The mean timing error of the tracking instants of every sector stays within
  0.1 T of zero, and no cycle slips.

Because every usable position needs ``tr_track``, the erasure of any sample
in its span, or an asperity flagged by the front end, stops the adaptation for
that position.

The detector bank uses the target committed at the sector start (``eq_desc``),
so target adaptation within a sector leaves a small mismatch between the two
that the write-back removes for the next sector of the zone.

Commit and write-back
---------------------

When a word with SOS is on the ``tr_*`` inputs in cycle ``t`` (``tr_valid``
high), the unit commits the zone in the word's ZONE field at the end of cycle
``t``: ``W[j] = 4096 * taps[j]`` and ``G1 = 4096 * g1`` from ``zone_taps`` and
``zone_g1``, and ``h = g1 + g2`` from ``zone_g1`` and ``zone_g2``. The shifts of
that zone, the two enables and the word's SEQ are latched in the same cycle.
The SOS word is the first to be filtered with the new set, and ``eq_desc``
carries the committed target from the SOS word to the next commit.

When the EOS word reaches its update cycle ``t + 9`` and its SEQ equals the
latched SEQ, the record is formed from the working set at the end of that
cycle, after the EOS word's own update, and ``wb_valid`` is high in cycle
``t + 11``. The record rounds to the nearest code, so the fraction bits do not
bias the zone from one sector to the next:

| ``wb_taps[j] = sat12((W[j] + 2048) >>> 12)``
| ``wb_g1 = sat8((G1 + 2048) >>> 12)`` and ``wb_g2 = sat8(h - wb_g1)``

and ``wb_seq`` is the EOS word's SEQ. The usable positions in the two words
after the EOS word still update the working set, but not the record, and the
next commit replaces the set. When the next sector's SOS word is on the
``tr_*`` inputs before or in the EOS word's update cycle, the earlier sector
writes back nothing. The register block applies the record only after a
sector that found sync without abort, and only when CTRL.WB_EQ is set. With
the constraints, the equalizer write-back can stay on with the LMS running.

With adaptation off or frozen the working set holds the committed codes, so
the filter equals the static FIR of the committed taps bit for bit, and a
record gives back the committed codes.

Latency
-------

.. list-table::
   :header-rows: 1

   * - cycle
     - content
   * - ``t``
     - word on ``tr_*``, sample history shifted by ``tr_count``, commit at
       the end of the cycle
   * - ``t + 1``
     - 80 products with the working set of this cycle
   * - ``t + 2``, ``t + 3``
     - partial sums, lane sums and rounding
   * - ``t + 4``
     - saturation and erasure, ``y``
   * - ``t + 5``
     - tentative detector over the word's lanes
   * - ``t + 6``
     - ``eq_*`` word and ``evt_saturation``, levels and differences
   * - ``t + 7``
     - error sums and LMS sums
   * - ``t + 8``
     - ``te_*`` and ``dd_*`` records, LMS step scaling, leakage
   * - ``t + 9``
     - update of the working set at the end of the cycle
   * - ``t + 10``
     - ``evt_adapt_limit``, rounding of the record
   * - ``t + 11``
     - ``wb_*`` record

A sample therefore reaches ``te_*`` and ``dd_*`` about ten cycles after the
``tr_*`` word that carried it (eight cycles plus the two words of look-ahead
at four samples a word), whatever the aligner backlog.

Configuration fields
--------------------

.. list-table::
   :header-rows: 1

   * - name
     - width
     - signed
     - scope
     - reset
     - written back
     - meaning
   * - ``taps`` (tap 0 to tap 15)
     - 12 each
     - yes
     - zone
     - tap 8 is 1024 (1.0), all others 0
     - yes
     - tap code, ten fraction bits
   * - ``g1``
     - 8
     - yes
     - zone
     - 64 (1.0)
     - yes
     - target code, six fraction bits
   * - ``g2``
     - 8
     - yes
     - zone
     - 0
     - yes
     - target code, six fraction bits
   * - ``eq_tap_shift``
     - 5
     - no
     - zone
     - 14
     - no
     - tap step, ``2^-shift`` code per unit of ``S[j]``, and leakage
       ``2^-shift`` of each adapted tap per update
   * - ``eq_target_shift``
     - 5
     - no
     - zone
     - 13
     - no
     - target step, ``2^-(shift + 1)`` code per unit of ``T1 - T2``
   * - ``eq_adapt_taps``
     - 1
     - no
     - global
     - 0
     - no
     - adapt the taps
   * - ``eq_adapt_target``
     - 1
     - no
     - global
     - 0
     - no
     - adapt the target
   * - ``eq_freeze``
     - 1
     - no
     - global
     - 0
     - no
     - hold the working set

The reset values give a pass-through filter and the target ``1 + D``, with the
adaptation off.

Status events
-------------

.. list-table::
   :header-rows: 1

   * - event
     - pulse
   * - ``evt_saturation``
     - with the ``eq_*`` word that has a saturated lane
   * - ``evt_adapt_limit``
     - in the cycle after an update clamped a working value

Reset
-----

``rst_n`` clears the valid pipeline and the record outputs, the sample history
(``x = 0``, ``E = 1``, ``K = 0``), the detector feedback (``d = 0``), the state
that the next word takes from the previous one (``y``, ``L`` and ``ok`` of the
last position, all zero), the working set (every tap and the target zero),
the latched SEQ, shifts and enables, the committed target sum ``h`` and the
committed target that ``eq_desc`` carries (zero), so a word in flight at the reset
never leaves. The first word after the release is taken in the first cycle
with ``rst_n`` high.

Checks
------

The bound checker asserts that ``tr_count`` is 3 to 5 on every valid word,
that every ``tr_*`` word leaves as one ``eq_*`` word six cycles later with the
same count and sideband, and that lanes at and above the count are zero. It
keeps its own copy of the committed taps and of the last 15 input samples, and
while the adaptation of the sector is off (both enables latched at 0) or
``cfg_eq_freeze`` has been high since the commit, it asserts that every lane of
every ``eq_*`` word equals the static FIR of the committed taps. It also
asserts that taps 7, 8 and 9 of the working set never differ from their
committed codes, and that ``g1 + g2`` of every write-back record equals the
committed sum unless ``sat8`` acted.
