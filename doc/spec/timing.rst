Timing recovery
===============

``wrc_timing`` resamples the free-running ADC stream at the bit instants. A
numerically controlled oscillator (NCO) decides, for every ``fe_*`` word, how
many bit instants fall inside the word's four sample periods and where they
lie, and a cubic Farrow interpolator with five lanes computes the samples at
those instants. A word therefore yields 3, 4 or 5 output samples on the
``tr_*`` stream.

At the start of a sector a preamble estimator averages the 2T preamble over 22
words while they wait in a 24-word delay line, and loads the NCO phase before
the NCO reaches the preamble. A zone whose frequency has been learned starts
from that frequency and the estimator measures the phase only. On a zone's
first read the estimator also fits the frequency. A known-pattern detector on
the interpolator output keeps a low-gain acquisition loop closed to the end of
the preamble, and the Mueller and Muller errors that the equalizer forms from
its tentative decisions close the tracking loop for the rest of the sector,
with a constant delay and a gain normalized to the sector's target. On a first
read the tracking loop closes already at the load, beside the acquisition
loop, and starts in a pull-in gear that takes up the residual error of the
frequency fit (see `Pull-in on a first read`_).

All arithmetic is on integers. ``>>>`` is an arithmetic shift right, which
rounds toward minus infinity, ``sat(v, lo, hi)`` clamps ``v`` to ``[lo, hi]``
and ``satN(v)`` clamps to the ``N``-bit two's complement range. Phases and
positions are in ADC sample periods with 24 fraction bits, and angles in
``2^-16`` turn, unless a unit is given.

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
   * - ``fe_valid``, ``fe_data``, ``fe_erase``, ``fe_sb``
     - in
     - 1, 32, 4, 22
     - front-end stream, lane ``i`` in ``fe_data[8i+7:8i]``
   * - ``fe_afe_step``
     - in
     - 1
     - the word was quantized with new AFE codes, see `Window and block
       values`_
   * - ``te_valid``, ``te_error``, ``te_seq``
     - in
     - 1, 24, 3
     - tracking error records of the equalizer, see `Tracking loop`_
   * - ``tr_valid``, ``tr_count``, ``tr_data``, ``tr_erase``, ``tr_sb``
     - out
     - 1, 3, 40, 5, 22
     - output stream, lane ``j`` in ``tr_data[8j+7:8j]``, lanes
       ``tr_count`` and up are zero
   * - ``tr_track``
     - out
     - 5
     - the lane holds a tracking sample, see `Output word`_
   * - ``tr_index``
     - out
     - 15
     - interpolation instant of lane ``j``: sample index ``b`` in
       ``tr_index[3j+2:3j]``, two's complement, -1 to 3
   * - ``tr_mu``
     - out
     - 40
     - interpolation instant of lane ``j``: fractional phase ``mu`` in
       ``tr_mu[8j+7:8j]``, unsigned, in 1/256 sample
   * - ``cfg_*``, ``zone_*``
     - in
     -
     - settings, see `Configuration fields`_
   * - ``wb_valid``, ``wb_seq``, ``wb_freq``
     - out
     - 1, 3, 16
     - learned-frequency record at the sector end
   * - ``st_fit_valid``, ``st_fit_freq``
     - out
     - 1, 16
     - frequency of a first-read fit, one cycle
   * - ``evt_freq_sat``, ``evt_phase_sat``, ``evt_fit_clamp``,
       ``evt_wb_clamp``
     - out
     - 1, 1, 1, 1
     - one-cycle events, see `Status events`_

``tr_index`` and ``tr_mu`` are for measurement and leave the top level
unconnected. Lane ``j`` of the output word of ``fe_*`` word ``k`` is the
signal at sample position ``4k + b + mu/256``, where position ``4k + i`` is
lane ``i`` of word ``k``.

Steps and latency
-----------------

A step is a clock cycle with ``fe_valid`` high. The sample path, the
estimator and the loop change state only in steps, so the unit behaves the
same whatever the gaps in ``fe_valid``. Only the tracking accumulator runs on
``te_valid`` instead. Every ``fe_*`` word yields exactly one ``tr_*`` word, in
order.

Words are numbered in the order they are accepted, and ``T(k)`` is the step
in which word ``k`` is on the ``fe_*`` inputs. Word ``k`` is handled by the
NCO in step ``T(k + 24)``, called the NCO step of cycle ``k`` below, and its
output word is on ``tr_*`` with ``tr_valid`` high in the cycle after step
``T(k + 27)``. With ``fe_valid`` high in every cycle this is 28 cycles after
the word was on the inputs. The 24-step delay line in front of the NCO lets the
estimator see 22 preamble words before the NCO reaches the preamble.

.. list-table::
   :header-rows: 1

   * - stage
     - step
     - content
   * - delay line
     - ``T(k)`` to ``T(k + 23)``
     - word ``k`` and its markers
   * - N
     - ``T(k + 24)``
     - NCO: count, instants, next phase; Farrow coefficients
   * - F1, F2, F3
     - ``T(k + 25)`` to ``T(k + 27)``
     - interpolator, output register
   * - A
     - ``T(k + 28)``
     - acquisition detector, acquisition loop error
   * - G
     - ``T(k + 29)``
     - loop filter: ``p`` and integrator
   * - M
     - ``T(k + 30)``
     - multiples of the NCO step from the integrator

The acquisition error of cycle ``k`` therefore moves the phase of cycle
``k + 6`` and the frequency of cycle ``k + 7``. The acquisition loop latency
is six steps, interpolator included. The tracking loop delay is derived in
`Tracking loop`_.

Numerically controlled oscillator
---------------------------------

The NCO state for cycle ``k`` is the phase ``phi[k]`` of its first instant
before correction (26-bit unsigned, below ``w[k-1]``), the pattern
counter ``q[k]`` (2 bits), the instant counter ``N[k]`` (8 bits, saturating
at 255) and the integrator ``I[k]`` (24-bit two's complement, unit ``2^-28``
sample per bit). The step between instants is

``w[k] = 2^24 + (I[k] >>> 4)``

so ``I`` is the deviation of the samples-per-bit ratio from one, within
plus or minus 3.125 %. With the correction ``p[k]`` of the loop filter, the
instants of cycle ``k`` are

| ``psi[k] = phi[k] + p[k]``
| ``x[k][j] = psi[k] + j * w[k]`` for ``j`` = 0 to 5
| ``n[k] = 3 + (x[k][3] < 2^26) + (x[k][4] < 2^26)``
| ``phi[k+1] = x[k][n[k]] - 2^26``
| ``q[k+1] = (q[k] + n[k]) mod 4``
| ``N[k+1] = min(N[k] + n[k], 255)``

The positions ``x`` are 28-bit two's complement, and ``x[k][3]`` to
``x[k][5]`` are always positive. Instant ``j`` of cycle ``k`` exists for
``j < n[k]``. Its sample index is
``b = x[k][j] >>> 24`` and its fractional phase is
``mu = (x[k][j] >>> 16) mod 256``, so the phase is truncated to 1/256
sample. ``p`` stays within plus or minus half a sample and ``w`` within
``[0.96875, 1.03125]``, so ``psi`` is in ``[-0.5, 1.54)``, ``b`` is in
``[-1, 3]`` and ``n`` is 3, 4 or 5. After reset ``phi``, ``q`` and ``I`` are
zero and ``N`` is 255.

The counter ``q`` labels instant ``j`` of cycle ``k`` with the preamble bit
phase ``(q[k] + j) mod 4``, where phases 0 and 1 are the positive half of the
2T pattern and 2 and 3 the negative half. The load sets it, and it is used
only by the acquisition detector. ``N`` numbers the instants of a sector from
0 at the first instant of the SOS cycle.

Interpolator
------------

Instant ``j`` of cycle ``k`` is interpolated from the eight samples
``s[-2]`` to ``s[5]``: lanes 2 and 3 of word ``k - 1``, lanes 0 to 3 of word
``k`` and lanes 0 and 1 of word ``k + 1``, all as received on ``fe_data``
(words before the first word after reset count as zero). With ``t0`` to ``t3``
equal to ``s[b-1]`` to ``s[b+2]``, the cubic Lagrange interpolator in Farrow
form is evaluated as follows.

.. list-table::
   :header-rows: 1

   * - value
     - definition
     - unit
   * - ``C1``
     - ``-2*t0 - 3*t1 + 6*t2 - t3``
     - sample LSB
   * - ``C2``
     - ``t0 - 2*t1 + t2``
     - sample LSB
   * - ``C3``
     - ``-t0 + 3*t1 - 3*t2 + t3``
     - sample LSB
   * - ``c1``, ``c3``
     - ``round(683 * C1, 6)``, ``round(683 * C3, 6)``
     - ``2^-6`` (``683/4096`` stands for 1/6)
   * - ``c2``
     - ``32 * C2``
     - ``2^-6``
   * - ``m2``
     - ``(mu * mu) >>> 6``
     - ``2^-10``
   * - ``Q3``
     - ``(c3 * mu) >>> 4``
     - ``2^-10``
   * - ``T1``
     - ``4 * c1 * mu``
     - ``2^-16``
   * - ``T2``
     - ``c2 * m2``
     - ``2^-16``
   * - ``T3``
     - ``(Q3 * m2) >>> 4``
     - ``2^-16``
   * - ``y``
     - ``sat(round(65536 * t1 + T1 + T2 + T3, 16), -128, 127)``
     - sample LSB

Here ``round(v, n)`` is ``(v + 2^(n-1)) >>> n``. Every intermediate fits 27
bits. The interpolator is exact at ``mu = 0`` (``y = t1``).

Output word
-----------

The output word of cycle ``k`` has ``tr_count = n[k]``, the samples ``y`` of
its instants in lanes 0 to ``n[k] - 1`` (lane 0 the earliest) and zero in the
other lanes. ``tr_erase`` of a lane is the OR of the ``fe_erase`` flags of its
four samples ``t0`` to ``t3``. ``tr_sb`` is ``fe_sb`` of word ``k``, so SOS,
EOS, SEQ, ZONE and TAG stay with the samples of the word they came with.
``tr_index`` and ``tr_mu`` hold ``b`` and ``mu`` of each lane, zero beyond
``tr_count``.

``tr_track`` marks the tracking samples in band. Bit ``j`` is 1 when
``j < n[k]``, cycle ``k`` is an acquisition or tracking mode cycle (see
`Sector sequence`_), the sector's ``trk_en`` is 1, and either
``N[k] + j >= cfg_acq_bits`` or the sector is a first read. The equalizer
takes only these samples into the tracking error, its LMS update and its
decision-directed DC and gain errors. With a learned frequency no sample is
therefore used by both detectors, while on a first read the preamble samples
from the load on are used by both.

Sector sequence
---------------

The NCO runs without a break. A sector opens at its SOS cycle ``s`` and
closes at its EOS cycle. Each cycle ``k`` of an open sector is in one of the
following modes:

.. list-table::
   :header-rows: 1

   * - mode
     - cycles
     - loop error
   * - wait
     - ``s`` to ``r - 1``, where ``r`` is the load cycle, or up to the EOS
       cycle (exclusive) in a sector without a load
     - zero
   * - acquisition
     - from ``r`` while ``N[k] < cfg_acq_bits``
     - acquisition detector
   * - tracking
     - after acquisition, up to the EOS cycle (exclusive), when the
       sector's ``trk_en`` is 1
     - tracking accumulator

Cycles outside an open sector, the EOS cycle included, and cycles after
acquisition with ``trk_en`` 0 are idle with a zero loop error, so the NCO
coasts on its integrator between sectors and the stream stays continuous for
the equalizer's look-ahead and the aligner's flush.

A tracking cycle is a cycle in tracking mode and, on a first read with
``trk_en`` 1, also a cycle in acquisition mode. The tracking loop error belongs
to the tracking cycles, so an acquisition cycle of a first read has both loop
errors, and the first read's tracking loop is closed from the load cycle
``r`` on.

In the NCO step of the SOS cycle ``s`` the unit commits the sector's zone
(the ZONE field of the SOS word): ``I[s+2] = 256 * zone_freq_init``, and the
other zone fields (``freq_learned``, ``freq_prog``, ``g1``, ``g2`` and the
gains), the global fields and the SEQ are latched for the sector. ``N[s]`` is
zero. A sector is a first read when the latched ``fit_en`` is 1 and
``freq_learned`` is 0. A first read fits its frequency unless its estimator
window holds an erased lane (see `Frequency fit`_).

In the NCO step of the EOS cycle ``e`` the unit forms the learned-frequency
record ``F = I[e+1] >>> 8`` and clamps it to the window around the
programmed word:

| ``lo = prog - clamp``, ``hi = prog + clamp`` (18-bit two's complement)
| ``wb_freq = sat16(sat(F, lo, hi))``

where ``prog`` is the latched ``freq_prog`` and ``clamp`` the latched
``freq_clamp``. ``wb_valid`` is high for one cycle in the next cycle with
``wb_seq`` (the latched SEQ) and ``wb_freq``, unless any ``fe_*`` word from
the SOS word to the EOS word, both included, had a bit of ``fe_erase`` set
when it reached the NCO. A sector with an erased sample (an asperity or an
ADC gap) therefore presents no record. The register block applies a record
only after a sector that found sync without abort, sets the zone's LEARNED
bit with it, and discards it when CTRL.WB_TR is 0. Committing ``wb_freq``
again gives back the integrator with its eight low bits cleared. A SOS that
arrives while a sector is still open restarts the sequence without a record.

Preamble estimator
------------------

The estimator looks at the ``fe_*`` words as they arrive, ahead of the delay
line, and its results are ready before the NCO reaches the load cycle.

Window and block values
~~~~~~~~~~~~~~~~~~~~~~~

With ``a = cfg_zps_skip`` sampled with the SOS word ``s``, the window is
the 22 words ``s + a`` to ``s + a + 21``, numbered ``i`` = 0 to 21. With
``x0`` to ``x3`` the four lanes of a word as signed 8-bit codes (zero for a
lane with ``fe_erase`` set), the 2T bin of its four-point DFT is

``X(i) = I(i) + jQ(i)``, ``I(i) = x0 - x2``, ``Q(i) = x3 - x1``

(10-bit two's complement each). For a 2T preamble the angle of ``X(i)`` is
the phase of the pattern at lane 0 of the word, in turns of the four-bit
pattern period. The sums over the window are

``SI = sum of I(i)``, ``SQ = sum of Q(i)``

(15-bit two's complement).

A change of the AFE codes moves the angle of the blocks quantized with the
new codes (the Code step marker section of the front-end chapter), and a fit
would read that step as a frequency. The window can therefore be split at
the last block ``m_s``, from 1 to 21, whose word had ``fe_afe_step`` set (a
marked block 0 changes nothing, because the step lies before the window).
Apart from the first sector after reset, a sector whose gate stayed low for
at least 12 cycles before the SOS has one step in its window at most, that
of the commit at block ``12 - a``, and only when the zone's codes differ from
the codes held since the sector before.

With noise the step hardly matters. Noise of more than a few tenths of an LSB
dithers the ADC's rounding, so the angles of the blocks on either side of the
step agree on average, while a split would double the rms error of the fit
(see `Noise bound`_). The split is therefore taken only in a quiet window,
one whose block angles lie close to a straight line:

``N = sum of |Delta(i) - Delta(i-1)|``

over the ``i`` from 2 to 21 for which neither block ``i`` nor block ``i - 1``
was marked, with ``Delta`` the angle differences of `Frequency fit`_ and
each difference of two of them formed in 17 bits (``N`` fits 21 bits). The
window is split at ``m = m_s`` when a block from 1 to 21 was marked and
``N < 16384`` (a quarter turn), and otherwise taken whole, ``m = 0``.
Without noise the ADC's rounding keeps ``N`` below 0.13 turn on the reference
channel from every phase at -0.3 %, 0 and +0.3 % and at codes 32 below the
settled one, while 4 % of the windows at 24 dB and none of 800 at 18.2 dB come
below a quarter turn (the double-precision model's block log, 400 sectors of
512 bits at 0 and at +0.3 % with seed 5). The
blocks before ``m`` form the first segment and the blocks from ``m`` on the
second one, whose sums are

``SIb = sum of I(i)``, ``SQb = sum of Q(i)`` for ``i`` = ``m`` to 21

so that ``SIb = SI`` and ``SQb = SQ`` when ``m = 0``. The
window must lie inside the preamble, so
``cfg_zps_skip`` must be 0 or 1 with the 96-bit preamble. No load takes
place when the EOS word of the sector arrives before the last window word.
Only the words of the sector decide this and the erasure rule of the fit, so
the SOS of the next sector changes neither, even when it arrives while the
window's results are still in the estimator. The load of a sector is likewise
formed from its own window alone, also when the next sector's window starts in
the word right after the last window word. That happens when the EOS word is
the last window word, the next SOS word follows it directly (the ADC paused
while the gate was low) and the next sector's ``cfg_zps_skip`` is 0.

Arctangent
~~~~~~~~~~

The angle of a value ``(I, Q)`` with the scale ``c`` is computed by a
10-iteration CORDIC in 16-bit two's complement turns, wrapping:

#. Pre-rotation: if ``Q >= 0``, ``X = c*Q``, ``Y = -c*I``, ``Z = 16384``,
   otherwise ``X = -c*Q``, ``Y = c*I``, ``Z = -16384``. ``X`` and ``Y`` are
   18-bit two's complement.
#. For ``i`` = 0 to 9, if ``Y >= 0``: ``X = X + (Y >>> i)``,
   ``Y = Y - (X_old >>> i)``, ``Z = Z + A[i]``, otherwise
   ``X = X - (Y >>> i)``, ``Y = Y + (X_old >>> i)``, ``Z = Z - A[i]``, where
   ``X_old`` is ``X`` before the iteration and ``A`` is 8192, 4836, 2555,
   1297, 651, 326, 163, 81, 41, 20.
#. The angle is ``Z`` modulo ``2^16``.

``Z(i)`` is the angle of block ``i`` with ``c = 32``, ``Zc`` the angle of
the sums ``(SI, SQ)``, ``Za`` the angle of the first segment's sums
``(SI - SIb, SQ - SQb)`` and ``Zb`` the angle of ``(SIb, SQb)``, each with
``c = 2``. No intermediate leaves 18 bits.
Averaging the complex values before the one arctangent keeps the phase
estimate free of the arctangent's wrap and of its bias at low SNR. With a
constant frequency the phases of the blocks rise linearly, so ``Zc`` is the
phase at the window centre, block 10.5, and ``Za`` and ``Zb`` the phases at
the centres of the segments, blocks ``(m - 1) / 2`` and ``(m + 21) / 2``.

Frequency fit
~~~~~~~~~~~~~

A first read fits the frequency by least squares from the angle differences
of successive blocks. Taken modulo ``2^16`` and read as 16-bit two's
complement, each difference

``Delta(i) = Z(i) - Z(i-1)`` for ``i`` = 1 to 21

equals the angle of ``X(i)`` times the conjugate of ``X(i-1)``, up to the
rounding of the arctangent, so a block
that crosses the wrap of the arctangent does not disturb the slope. The fit
is the least-squares slope of the unwrapped angles with one slope for the
whole window and an offset of its own for each segment, so a gain step
enters neither the slope nor its weights. It is a fixed weighting of the
differences, ``6 * S / D(m)`` turns per word with

| ``S = sum of w(i) * Delta(i)`` for ``i`` = 1 to 21
| ``w(i) = i * (m - i)`` for ``i < m``, ``w(m) = 0`` and
  ``w(i) = (i - m) * (22 - i)`` for ``i > m``
| ``D(m) = m * (m^2 - 1) + (22 - m) * ((22 - m)^2 - 1)``

(``S`` 28-bit two's complement, exact). The difference that spans the step
has no weight, and each segment weights its own differences as a window of
its length would. With ``m = 0`` the weights are ``i * (22 - i)`` and
``D(0) = 10,626``. A phase that turns by ``e`` per word
belongs to a ratio of samples per bit of ``1 / (1 + e)``, so to first order
the integrator is ``-e`` in ``2^-28``. The fit and its clamp are

| ``Ifit0 = (-S * K(m)) >>> 12``
| ``Ilo = 256 * (prog - clamp)``, ``Ihi = 256 * (prog + clamp)``
| ``Ifit = sat24(sat(Ifit0, Ilo, Ihi))``

where ``K(m) = floor(6 * 2^24 / D(m) + 1/2)`` and ``prog`` and ``clamp`` are
the sector's latched ``freq_prog`` and ``freq_clamp``. ``K`` is symmetric,
``K(m) = K(22 - m)``, and ``Ifit0`` fits 29 bits.

.. list-table::
   :header-rows: 1

   * - ``m``
     - 0
     - 1, 21
     - 2, 20
     - 3, 19
     - 4, 18
     - 5, 17
     - 6, 16
     - 7, 15
     - 8, 14
     - 9, 13
     - 10, 12
     - 11
   * - ``K(m)``
     - 9,473
     - 10,894
     - 12,605
     - 14,665
     - 17,137
     - 20,068
     - 23,465
     - 27,236
     - 31,127
     - 34,664
     - 37,200
     - 38,130
 ``evt_fit_clamp`` pulses
when ``Ifit0`` was outside ``[Ilo, Ihi]``.

An erased lane enters its block as zero, and an all-zero block has the fixed
CORDIC angle 34,546 whatever the preamble phase, so one erased edge block can
move the fit by more than 0.5 %. A first read therefore uses its fit only when
no word of the window had any ``fe_erase`` bit set. Otherwise the sector is
still a first read for the loop (see `Sector sequence`_), but it loads like a
sector with a learned frequency, from ``256 * freq_init``, and reports no fit.
The phase of the sums is used in both cases, because one erased lane moves it
by about 1/44 rad.

Phase load
~~~~~~~~~~

The load cycle is ``r = s + a + 14``. The frequency of the load is
``Fl = Ifit`` on a first read that uses its fit and ``Fl = 256 * freq_init``
(the committed word) otherwise. The phase at the window centre is ``Zl = Zc``
in a window taken whole and, in a split window (``m > 0``),

| ``d = Zb - Za``, modulo ``2^16`` and read as 16-bit two's complement
| ``Zl = (Za + ((d * G(m) + 2048) >>> 12)) mod 2^16``, with
  ``G(m) = floor(4096 * (22 - m) / 22 + 1/2)``

whatever the kind of sector. It is advanced by the 3.5 words from block 10.5
to the load cycle:

| ``adv = (7 * -Fl) >>> 13`` (3.5 words of ``-Fl``, from ``2^-28`` to ``2^-16``)
| ``Zr = (Zl + adv) mod 2^16``
| ``U = (-Zr) mod 2^16`` (the pattern peak after lane 0 of word ``r``, in
  ``2^-14`` bit)
| ``V = U - 8192`` (the first positive bit, in ``[-8192, 57344)``)
| ``f = V mod 16384``, ``q_load = (-(V >>> 14)) mod 4``
| ``phi_load = (f * (2^24 + (Fl >>> 4))) >>> 14``

``f`` is the distance from lane 0 to the first bit instant in ``2^-14`` bit,
and the multiply by the step turns it into samples, so ``phi_load`` is below
the step. The load sets ``phi[r] = phi_load``, ``q[r] = q_load`` and
``p[r] = 0`` in place of the values the NCO and the loop filter would give. It
is applied in the NCO step of cycle ``r - 1``, so that the count and phase
update carries no load multiplexer. On a first read that uses its fit the
integrator update of the NCO step of cycle ``r - 2``, which forms ``I[r]``, is
replaced by
``I[r] = Ifit``, and the update of the next step forms
``I[r+1] = sat24(Ifit + LE_i)`` from it as usual. No load takes place when the EOS cycle comes
before ``r``. In the cycle after the load of a first read that uses its fit
``st_fit_valid`` is high with ``st_fit_freq = Ifit >>> 8``, and
``evt_fit_clamp`` goes with it.

``Zl`` of a split window is the mean of the two segments' phases with one
weight per block. The segment centres lie 11 words apart whatever ``m`` is,
and their mean with the weights ``m`` and ``22 - m`` is block 10.5, so ``Zl``
is the phase at the window centre as ``Zc`` is, and the advance stays 3.5
words. Unlike ``Zc`` it gives every block the same weight. The blocks on the
two sides of a step can differ in magnitude, and the vector sum would move
its centre towards the larger ones, by up to two words when the codes differ
by 32 (0.02 T at 0.3 %). Each segment's angle also carries the rounding error
of its own codes, and the mean keeps the code with the smaller samples, whose
rounding error is the larger, from setting the phase alone.

Noise bound
~~~~~~~~~~~

On the reference channel (PW50/T 1.0, half of the noise power as jitter) the
angle of one block scatters by ``sigma_b`` = 0.025 turn (0.100 T) at
18.17 dB, the SNR of the accuracy target's BER 1e-3 point in the results
document, and by 0.0129 turn (0.052 T) at 24 dB. For a pattern period of four
bits an angle error of ``d`` turns is ``4 d`` in T. With a learned frequency
the estimate averages 22 blocks, so its phase error is
``4 * sigma_b / sqrt(22)``: 0.021 T at 18.17 dB and 0.011 T at 24 dB. A
first read predicts the phase at the scored bits 80 to 95 (blocks 19 to 22.8
of the window) from the fitted line, which multiplies the variance by
``22 * (1/22 + mean((x - 10.5)^2) / 885.5)`` = 3.7 for the scored positions
``x``, so the bound is 0.041 T at 18.17 dB and 0.021 T at 24 dB. A first read
at the BER 1e-3 point therefore sits at the 0.04 T target with no margin.

A learned frequency adds its residual error ``de``, which moves the phase by
``4 de`` T per word from the window centre, that is ``41.5 de`` T at the
centre of the scored bits (0.004 T per 0.01 %). The learned word is the
integrator at the end of the zone's previous sector. After a long sector its
error is far below 0.01 %, but a short sector that itself started from a
frequency fit can end with the integrator still settling, and its word then
carries a few hundredths of a percent into the next sector. The load error
without noise (below) adds in quadrature to both bounds. At exactly -0.3 % the
ratio of samples per bit is 0.3009 % away from one, so the learned word stops
at the clamp, 9 LSB short, and the tracking integrator makes up the rest in
every sector.

A sector loads a learned frequency only when the zone's word is learned at its
SOS. The timing record of a sector reaches the register block after the
sector's sync result, so with short codewords and short gaps the next sector
of the zone can open before it and is then a first read as well.

Without noise the estimate is still not exact. Baud-rate sampling folds the
third harmonic of the 2T pattern onto its fundamental with a phase that
depends on the sampling phase, and the 6-bit ADC adds its own error, so the
load is off by a few hundredths of T depending on the initial phase. From every
initial phase at -0.3 %, 0 and +0.3 %, with a learned frequency or a first read,
the timing error at preamble bit 80 without noise is below 0.04 T (the unit
testbench measures at most 0.028 T rms over bits 80 to 95). A phase that wraps
in the fit or a load that is not advanced gives 0.10 T and more there.

A first read whose zone's codes differ from the codes held since the sector
before sees the commit's code step in its window. Without noise the window is
quiet, so it is split, and the fit and the load see no step. Over 96 such
first reads on a channel whose AGC holds code 80 (16 phases at -0.3 %, 0 and
+0.3 %, VGA_INIT at the held code and 32 codes below it), the rms error over
bits 80 to 95 is at most 0.0228 T from the held code and 0.0195 T from 32
codes below it, and TR_LAST_FIT equals the model's fit (``make
test-top_acq_vga_step``). A split window costs noise: the slope of two
segments has four times the variance of the slope of one, so with the step
at block 11 the first-read bound would be 0.074 T at 18.17 dB and 0.038 T
at 24 dB (a factor 11.9 instead of 3.7) and the rms of the fit would double,
which is why a noisy window is taken whole.

Acquisition detector
--------------------

For an acquisition cycle ``k`` with samples ``y[j]`` and labels
``P[j] = +1`` for preamble bit phase ``(q[k] + j) mod 4`` of 0 or 1 and -1
otherwise, the Mueller and Muller error against the known pattern is

``e = sum(y[j] * P[j-1] - y[j-1] * P[j])``

over the lanes ``j < n[k]`` with ``N[k] + j < cfg_acq_bits``. ``y[-1]`` and
``P[-1]`` are the last sample and label of cycle ``k - 1``, and lane 0 takes
part only if cycle ``k - 1`` is also an acquisition cycle. A term is skipped
when either of its samples has ``tr_erase`` set. ``e`` is negative when the
instants are late. The acquisition loop errors, used by the loop filter in the
NCO step of cycle ``k + 5``, are

| ``LEa_p(k) = (e * 2^17) >>> kp`` and ``LEa_i(k) = (e * 2^17) >>> ki``

where ``kp`` and ``ki`` are ``acq_kp1`` and ``acq_ki1`` for cycles
``k < r + cfg_acq_gear`` and ``acq_kp2`` and ``acq_ki2`` after it. A shift of
0 gives a zero error. At the reference preamble amplitude (64 quarter LSB) the
detector gives about 370 per sample of timing error in a four-instant cycle,
so a shift ``kp`` is a loop gain of about ``370 * 2^(-7-kp)`` per cycle.

The estimate is already better than the loop can make it within the preamble,
so the loop runs in low gears: 0.045 per cycle for four cycles (``kp`` 6) and
0.023 per cycle to the end of the preamble (``kp`` 7), with no integral gain.
The low last gear keeps the loop noise out of the scored bits, and the loop
still removes a slow drift of the load. ``acq_bits`` of 94 leaves two bits of
margin for the instant numbering, which can be off by one bit after the load.

Tracking loop
-------------

Error records
~~~~~~~~~~~~~

The equalizer forms one tracking record for every ``eq_*`` word from the
tracking samples marked by ``tr_track`` (the Loop errors section of the
equalizer chapter). Erased samples contribute no term there, so an asperity
neither moves the phase nor changes the integrator. A record on the inputs in
cycle ``t`` is added to the accumulator ``H`` (``sat24``) at the end of cycle
``t`` when ``te_valid`` is high and ``te_seq`` equals the SEQ latched at the
last commit before that clock edge. Every step takes ``H`` and restarts it
from zero plus the record of that cycle. ``H`` is zero after reset.

Normalization
~~~~~~~~~~~~~

With random data and the equalized response close to the target, a Mueller
and Muller term with the target's ideal levels has the slope
``kappa * Sg / 2`` per sample of timing error, with

``Sg = 4096 + 2 * g1^2 + (64 - g2)^2 + g2^2``

in ``2^-12``, ``g1`` and ``g2`` the sector's committed target codes and
``kappa`` about 0.57 on the reference channel. The unit divides by ``Sg``
with a table, once per sector at the commit:

| ``E`` = the position of the leading one of ``Sg`` (12 to 16, since
  ``Sg`` is 6,144 to 90,112)
| ``m = (Sg >>> (E - 5)) mod 32`` (the five bits below the leading one)
| ``RT[m] = floor(2^16 / (2 * m + 65) + 1/2)`` for ``m`` = 0 to 31 (1,008
  down to 516)

``RT[m] >>> (E - 6)`` stands for ``2^16 / Sg`` within 1.6 %, so the
normalized error ``H * 2^16 / Sg`` has a slope of about ``kappa * 32768`` per
sample of timing error and term in every zone. The normalization and the gain
share one multiply and one rounding.

Loop errors and delay
~~~~~~~~~~~~~~~~~~~~~

Each take of ``H`` in the NCO step of cycle ``j`` gives the loop errors

| ``LEt_p(j) = sat32((H * RT[m] * m_p * 2^12) >>> (E - 6 + s_p))``
| ``LEt_i(j) = sat32((H * RT[m] * m_i * 2^12) >>> (E - 6 + s_i))``

where each gain field is ``{m, s}`` with a 4-bit mantissa ``m`` (0 gives a
zero error) and a 5-bit shift ``s``. The product fits 50 bits. The errors are
formed in the second step after the take (the product with ``RT[m]`` in the
step of the take, the mantissa in the next), and they are zero unless cycle
``j`` is a tracking cycle. With ``c`` the number of tracking cycles of the
sector before cycle ``j`` (counted from zero at the SOS cycle and saturating
at 4,095, so the pull-in gear never returns), the gains are:

.. list-table::
   :header-rows: 1

   * - gear
     - cycles
     - ``{m_p, s_p}``
     - ``{m_i, s_i}``
   * - pull-in
     - first read and ``c < 128``
     - ``trk_kp1`` with ``s_p = max(s - 1, 0)``
     - ``trk_ki1`` with ``s_i = max(s - 2, 0)``
   * - first
     - otherwise, ``c < cfg_trk_gear``
     - ``trk_kp1``
     - ``trk_ki1``
   * - second
     - otherwise
     - ``trk_kp2``
     - ``trk_ki2``

The pull-in gear takes the mantissas of the first gear and shifts one and two
less than its fields, whatever ``cfg_trk_gear`` is. The loop filter uses the
errors in the NCO step of cycle ``j + 3``.

With ``fe_valid`` high in every cycle the ``tr_*`` word of cycle ``k`` leaves
in the cycle after ``T(k + 27)``, the equalizer's record of the matching
``eq_*`` word arrives eight cycles later and is taken in the NCO step of cycle
``k + 13``, and its correction reaches ``p[k + 17]`` and ``I[k + 18]``. The
record of a word holds the samples of the word two words earlier at four
samples a word (the equalizer's eight-sample look-ahead), so the delay from
the NCO step that places an instant to the first instant that its correction
moves is 19 cycles, 18 to 20 with 3 or 5 samples a word. It does not depend on
the aligner backlog. A gap in ``fe_valid`` shortens it in steps, because the
record waits in ``H`` for the next step.

Gains and phase margin
~~~~~~~~~~~~~~~~~~~~~~

Per word of four samples, a gain ``{m, s}`` gives a proportional loop gain of
``Kp = 4 * 0.57 * 32768 * m * 2^(12-s) / 2^24`` per sample of timing error and
an integral gain ``Ki = 4 * 4 * 0.57 * 32768 * m * 2^(12-s) / 2^28``
per word squared. The loop is of type two with the open-loop gain

``G(z) = z^-D * (Kp + Ki * z^-1 / (1 - z^-1)) / (1 - z^-1)``

per cycle, with ``D`` the delay of the previous section.

.. list-table::
   :header-rows: 1

   * - gear
     - proportional
     - integral
     - ``Kp``
     - ``Ki``
     - crossover (rad/cycle)
     - phase margin at ``D`` = 19
     - phase margin at ``D`` = 24
   * - first (``cfg_trk_gear`` = 512 cycles)
     - ``{15, 13}``
     - ``{10, 18}``
     - 0.033
     - 1.7e-4
     - 0.034
     - 46 degrees
     - 36 degrees
   * - second
     - ``{10, 13}``
     - ``{10, 20}``
     - 0.022
     - 4.4e-5
     - 0.022
     - 61 degrees
     - 55 degrees
   * - pull-in (first read, 128 cycles)
     - ``{15, 12}``
     - ``{10, 16}``
     - 0.067
     - 7.0e-4
     - 0.067
     - 10 degrees
     - unstable

The pull-in and first gears take up the residual frequency error of a first
read, which is about 0.09 % rms at 18.17 dB, and the second keeps the
sector's loop noise low. The pull-in gear trades its margin for hold range
over 512 bits only, for the reason given in the next section. Its phase
margin at ``D`` = 17 to 22 is 17.6, 13.7, 9.9, 6.0, 2.1 and -1.7 degrees and
its gain margin 1.16 at ``D`` = 19 and 1.09 at 20. A loop gain 10 % above
the reference (a ``kappa`` above 0.57, the normalization's 1.6 %, or an
equalized amplitude off the target in a zone whose taps have not adapted)
leaves 3.7 degrees at ``D`` = 19, and 20 % makes the pull-in gear unstable for
its 128 cycles. On the preamble, where the detector's slope is 0.72 of its
slope on data, the margin is 26 degrees at ``D`` = 19. An integral shift of
``s - 1`` instead of ``s - 2`` would give 14.7 degrees at ``D`` = 19 with the
same peak error, but half the integrator's pace, and leave about twice the
frequency error at the end of the gear. It was not swept. The margins are computed from ``G(z)`` with the slope ``kappa`` of the
reference channel. The normalization keeps them the same for every target.

Pull-in on a first read
~~~~~~~~~~~~~~~~~~~~~~~

The frequency fit of a first read leaves a residual ``delta`` (the loaded
word minus the true ratio of samples per bit minus one, in %). Before the
clamp (``Ifit0``) its spread at 18.2 dB is 0.086 % rms at -0.3 % and
0.079 % at +0.3 % over 300 sectors each, with a mean below 0.006 %, and
0.01 % without noise, in line with the 0.084 % that the noise bound gives.
Over 3,766 first reads of 512 bits at each offset (``make
timing-fit-tail``) the unclamped residual has an rms of 0.082 % at -0.3 % and
0.083 % at +0.3 %. Beyond three times the rms lie 12 and 7 fits against 10.2
for a normal distribution, beyond 3.5 times 3 and 2 against 1.8, and the
largest are at -4.4 and +3.6 times, so the tail is close to normal, with one
fit at -0.3 % well beyond it. The load
places the phase right at the window centre, block 10.5 (or at the centre of
the second segment of a split window), and from there the
phase error grows by ``4 * delta`` T a word. The acquisition loop is
proportional only and too weak to hold that drift, so the error grows almost
freely to the end of the preamble. With tracking starting after the preamble,
the first tracking correction arrives about 30 words after the window centre,
12 cycles after the last acquisition correction, and the first gear, which is
proportional in effect until its integrator answers some 200 cycles later,
holds a drift of ``4 * delta`` T a word only where the detector's S-curve has
already flattened. A sector slips once ``delta`` passes about 0.2 %.

In the double-precision model, sector 40 of the first-read run at -0.3 %
(seed 31, 200 sectors of 36,864 bits at 18.2 dB with the LMS) has a fit of
-0.061 % against a true word of +0.301 %, so ``delta`` is -0.362 %, 4.2 times
the spread. Its phase error is -0.07 T at the load, -0.19 T at preamble
bit 95 and -0.45 T when the first tracking correction arrives, 17 cycles into
tracking, and it crosses -0.5 T two cycles later, near the start of the
codeword (the cycles count from the SOS cycle, the preamble starts in the SOS
word, and the codeword starts 160 bits after the preamble's first bit, behind
the primary and the alternate mark). The other slipping sector, 123, has
``delta`` of -0.253 %. Both come from the cycle trace of the model
(``WRC_DM_TRACE`` below). The 22 block angles of both sectors show no erased,
zero or edge block: their scatter about the fitted line is 0.031 and
0.027 turn against 0.025 turn over all sectors, and no block lies more than
0.052 turn from it, so both fits come from the block noise that every sector
has. Two sectors beyond 2.9 times the spread in 200 have a probability of
about 4 % under a normal residual, so the run is unlikely but not excluded.

Nothing else found depends on the sign of the offset. The clamp of the fit
cuts the residual on the far side of the programmed word at either offset (at
-0.3 % the true word is 9 LSB beyond the clamp), no 3-sample cycle falls
between the load and the slip, and the tracking detector on the preamble
samples has 0.72 of its slope on data and its zero within 0.011 T. The loop
tolerates a negative residual better than a positive one (table below), and
the clamp leaves the negative residuals at -0.3 % and the positive ones at
+0.3 %.

The cure follows from the figures. A first read therefore differs from a
sector with a learned frequency in two ways:

* The tracking loop closes at the load cycle ``r`` (see `Sector sequence`_),
  beside the acquisition loop, so its first correction reaches ``p[r + 19]``,
  eight cycles earlier. The scored preamble bits 80 to 95 still come before
  any tracking correction, so acquisition is unchanged (0.0356 T at -0.3 %
  and 0.0300 T at +0.3 % over bits 80 to 95 of the seed-31 runs, before and
  after).
* The first 128 tracking cycles run in the pull-in gear (see `Loop errors and
  delay`_), which doubles ``Kp`` and quadruples ``Ki`` of the first gear and
  so raises the drift that the loop holds and shortens the integrator's
  answer. Its phase margin is 10 degrees at ``D`` = 19 (see `Gains and phase
  margin`_), which was accepted for 512 bits and would not be for a sector.

Neither change is enough alone. With every fit replaced by the true word
plus a fixed residual (``WRC_DM_FIT_ERROR``), 200 sectors of 4,096 bits at
18.2 dB slip as follows (``make timing-fit-sweep``, and the same script on
the model before the change). At -0.3 % and a residual of -0.3 %, the pull-in
gear alone slips in 12 sectors and the early close alone in 191.

.. list-table::
   :header-rows: 1

   * - offset
     - residual
     - sectors that slip, before
     - sectors that slip, now
   * - -0.3 %
     - -0.4 %, -0.3 %, -0.25 %, -0.2 %, -0.15 %
     - 200, 196, 130, 16, 0
     - 37, 2, 0, 0, 0
   * - -0.3 %
     - +0.2 %, +0.25 %, +0.3 %, +0.4 %
     - 25, 156, 199, 200
     - 0, 0, 7, 75
   * - +0.3 %
     - -0.4 %, -0.3 %, -0.25 %, -0.2 %, -0.15 %
     - 200, 198, 124, 13, 0
     - 39, 1, 0, 0, 0
   * - +0.3 %
     - +0.15 %, +0.2 %, +0.25 %, +0.3 %, +0.36 %, +0.4 %
     - 0, 28, 151, 197, 200, 200
     - 0, 0, 0, 5, 34, 69
   * - 0
     - -0.4 %, -0.3 %, -0.25 %, -0.2 %
     - 200, 195, 91, 3
     - 31, 1, 1, 0
   * - 0
     - +0.2 %, +0.25 %, +0.3 %, +0.4 %
     - 21, 148, 197, 200
     - 0, 0, 2, 63

At -0.3 % a residual of -0.36 % slips in 14 sectors after the change. At
+-0.3 % the clamp leaves only the residuals towards the programmed word
(negative at -0.3 %, positive at +0.3 %), so the rows of the other sign apply
at zero offset and when the programmed word is off the true one.

The table moves the residual at which sectors begin to slip from about 0.2 %
to about 0.3 %, 2.4 and 3.7 times the rms of the fit. No rate of slipping
sectors is claimed from it, because the tail of the residual is only close
to normal. Sector 40 of the seed-31 run lies where the table still gives
about 7 %, and it still slips (``make timing-first-read-double``): 432 slip
events at -0.3 % against 789 in two sectors before, none at +0.3 %, and none
at either offset with a learned frequency. The requirement of no slip in 200
sectors is therefore still missed on first reads at -0.3 % in that run, and a
fit residual beyond about 0.3 % remains the limit of this architecture at
18.2 dB. A shorter tracking delay or a longer preamble would move it. A
stronger pull-in gear would not, because it loses margin faster than it
gains hold range.

With the noise of the loop left out, the phase error after the preamble for a
residual ``delta`` follows from ``G(z)`` with the pull-in gear, the drift
starting at the window centre, ``D`` from 18 to 20 and the detector's slope on
the preamble at 0.72 of its slope on data. Without the acquisition loop's
help it peaks at 0.27 to 0.29 T for ``delta`` of 0.25 %, against 0.35 to
0.37 T before the change. The unit test ``timing_pullin`` holds the peak to
0.30 T at 30 dB.

The double-precision model reads four diagnostic settings from the
environment. ``WRC_DM_TRACE`` (a list of sector tags) prints every NCO cycle
of those sectors from the SOS for ``WRC_DM_TRACE_CYCLES`` cycles with the
mode, gear, integrator, true word, fit, clamp, ``p``, the loop errors, and
``mu``, timing error and slip offset of every instant. ``WRC_DM_FIT_LOG``
prints every first-read fit against the true word, and ``WRC_DM_BLOCK_LOG``
the angle and magnitude of the 22 blocks of every window.
``WRC_DM_FIT_ERROR`` (in %) replaces every fit by the true word plus that
residual. The 300-sector spreads above come from ``WRC_DM_FIT_LOG`` over
4,096-bit sectors with seed 5, and the block angles from
``WRC_DM_BLOCK_LOG`` in the seed-31 run.

Loop filter
-----------

In the NCO step of cycle ``m`` the loop filter takes

| ``LE_p = sat26(LEa_p(m - 5)) + sat26(LEt_p(m - 3))``
| ``LE_i = sat26(LEa_i(m - 5)) + sat26(LEt_i(m - 3))``

where each term is zero unless its cycle was an acquisition or a tracking
cycle respectively, and sets the correction
of cycle ``m + 1`` and the integrator of cycle ``m + 2``:

| ``p[m+1] = sat(LE_p - C, -2^23, 2^23 - 1)``
| ``I[m+2] = sat24(I[m+1] + LE_i)``

For an acquisition error the latency compensation ``C`` removes the
corrections that are already on their way to the NCO but not yet seen by the
detector, with ``c`` the ``acq_comp`` of the sector of cycle ``m - 5``:

``C = (p[m] >>> c) + ((p[m-1] + p[m-2] + p[m-3] + p[m-4]) >>> c)``

``C`` is zero when ``c`` is 0 or cycle ``m - 5`` is not an acquisition cycle.
``LE_p``, ``LE_i`` and ``LE_p - C`` are exact (27 and 28 bits). Each term is
clamped to 26 bits before the sum. With one term nonzero this changes no
result, because ``p`` saturates at 24 bits and the integrator at 24 bits.
Both terms can be nonzero on a first read only when gaps in ``fe_valid``
shorten the tracking delay, since with a step in every cycle the last
acquisition error reaches the filter at ``m = r + 13`` or ``r + 14`` and the
first tracking error of cycle ``r`` at ``m = r + 18``.
The commit and the first-read load replace the integrator update of their
cycle, in that order of priority.

Every error is formed and scaled with the values of the sector whose sample
gave it, which travel with its cycle: an acquisition error with the shifts of
its gear and the ``acq_comp`` of cycle ``m - 5``, and a tracking error with
the gear, gains and normalization of cycle ``m - 3``. This matters when the
next sector's SOS cycle is committed while errors of the sector before are
still on their way to the filter. That happens when a SOS word restarts an
open sector, and when at most two words lie between a sector's EOS word and
the next SOS word, which needs a pause of the ADC words in the gap. Those
errors still move ``p`` and the integrator after the commit.

Configuration fields
--------------------

Zone fields are taken from the zone of the sector in the NCO step of its SOS
cycle, and the global fields are latched in the same step, so a sector runs
with one set of values. ``zps_skip`` is the exception and is sampled with the
SOS word on the ``fe_*`` inputs. Each ``zone_<field>`` port holds the four
zones side by side, zone 0 in the least significant bits.

.. list-table::
   :header-rows: 1

   * - field
     - width
     - signed
     - scope
     - reset
     - written back
     - meaning
   * - ``freq_init``
     - 16
     - yes
     - zone
     - 0
     - yes (``wb_freq``)
     - samples per bit minus one at the sector start, unit ``2^-20``
   * - ``freq_learned``
     - 1
     - no
     - zone
     - 0
     - set by an applied record
     - ``freq_init`` holds a learned frequency
   * - ``freq_prog``
     - 16
     - yes
     - zone
     - 0
     - no
     - programmed frequency word, centre of the clamp window
   * - ``g1``, ``g2``
     - 8
     - yes
     - zone
     - 64, 0
     - by the equalizer
     - target codes, for the normalization
   * - ``acq_kp1``, ``acq_kp2``
     - 5
     - no
     - zone
     - 6, 7
     - no
     - acquisition proportional shift, first and second gear
   * - ``acq_ki1``, ``acq_ki2``
     - 5
     - no
     - zone
     - 0, 0
     - no
     - acquisition integral shift
   * - ``trk_kp1``, ``trk_kp2``
     - 9
     - no
     - zone
     - ``{15, 13}``, ``{10, 13}``
     - no
     - tracking proportional gain ``{m, s}``
   * - ``trk_ki1``, ``trk_ki2``
     - 9
     - no
     - zone
     - ``{10, 18}``, ``{10, 20}``
     - no
     - tracking integral gain ``{m, s}``
   * - ``zps_skip``
     - 2
     - no
     - global
     - 1
     - no
     - words between SOS and the first estimator word
   * - ``fit_en``
     - 1
     - no
     - global
     - 1
     - no
     - fit the frequency on a zone's first read
   * - ``freq_clamp``
     - 16
     - no
     - global
     - 3,146 (0.3 %)
     - no
     - half-width of the window around ``freq_prog``
   * - ``acq_bits``
     - 8
     - no
     - global
     - 94
     - no
     - instants from the SOS that the acquisition detector uses
   * - ``acq_gear``
     - 5
     - no
     - global
     - 4
     - no
     - acquisition cycles in the first gear
   * - ``acq_comp``
     - 3
     - no
     - global
     - 0
     - no
     - latency compensation shift, 0 for none
   * - ``trk_en``
     - 1
     - no
     - global
     - 1
     - no
     - close the tracking loop after acquisition
   * - ``trk_gear``
     - 12
     - no
     - global
     - 512
     - no
     - tracking cycles in the first gear

A gain field ``{m, s}`` is packed as ``m`` in bits 8:5 and ``s`` in bits 4:0.
Software that programs a zone writes the same word to ``freq_init`` and
``freq_prog`` and clears ``freq_learned``, so the first sector fits the
frequency and the later ones start from the learned word.

Status events
-------------

.. list-table::
   :header-rows: 1

   * - event
     - pulse
   * - ``evt_freq_sat``
     - in the cycle after a step in which an integrator update saturated
   * - ``evt_phase_sat``
     - in the cycle after a step in which ``p`` saturated
   * - ``evt_fit_clamp``
     - with ``st_fit_valid``, when the fit was clamped
   * - ``evt_wb_clamp``
     - with ``wb_valid``, when ``wb_freq`` differs from ``F``

Reset
-----

Reset clears the delay line to zero words that produce no output, every
valid, marker and event output, the estimator and CORDIC state, ``H``, the
loop history (``p`` and the loop errors) and the NCO state listed above, and
leaves no sector open. The first word accepted after the release is the one
on ``fe_*`` in the first cycle with ``rst_n`` high.

Verification
------------

The unit testbench drives ``wrc_timing`` with the ADC codes of the channel
model (``fe_data`` is four times the code, at 24 LSB per saturation unit,
without a front end) and reads the true time of every
sample from the model. The timing error of an output sample is the time of its
interpolation instant (from ``tr_index`` and ``tr_mu``) minus the nearest bit
instant. A cycle slip is a change of the offset between the output sample
count and the bit index after preamble bit 88.

.. list-table::
   :header-rows: 1

   * - test
     - conditions
     - checks
   * - ``timing_acq``
     - 16 initial phases at each of -0.3 %, 0 and +0.3 %, PW50/T 1.0, 30 dB
       SNR with half the noise power as jitter, once with the exact
       frequency word learned and once as a first read, reset settings
     - rms error over preamble bits 80 to 95 below 0.04 T over the runs of
       each case, a fit reported for every first read, no slip from bit 88 to
       the end of the preamble
   * - ``timing_acq_clean``
     - the same without noise
     - every run below 0.04 T
   * - ``timing_slip``
     - ten sectors of 36,864 bits at each of -0.3 % and +0.3 %, 18.17 dB,
       reset gains, the first sector a first read and the written-back
       frequency kept for the next ones, ``fe_valid`` low in 1 % of the
       cycles, every third sector cut by a read-gate drop at preamble bit 40,
       and one reset in mid-sector with the words still arriving
     - no slip from bit 88 to the sector end in every sector that is neither
       cut nor reset, every bound assertion
   * - ``timing_pullin``
     - first reads at -0.3 % and +0.3 %, 30 dB, four phases each, with the
       fit held at a residual of -0.25 % and of +0.25 % by a zero
       ``freq_clamp`` around a ``freq_prog`` that far from the true word
     - peak timing error from preamble bit 96 to bit 1,119 below 0.30 T (see
       `Pull-in on a first read`_), no slip, a fit reported in every run
   * - ``timing_pullin_high``
     - as ``timing_pullin`` with ``trk_kp1`` ``{9, 12}`` and ``trk_ki1``
       ``{12, 18}``, a loop gain 20 % above the reference
     - as ``timing_pullin``
   * - ``timing_fit_erase``
     - first reads at -0.3 %, 0 and +0.3 %, 30 dB, four phases each, with
       ``fe_erase`` on window word 0, on word 21, on lane 0 of word 21 and on
       words 17 to 21
     - no fit reported, no slip over 4,096 bits
   * - ``timing_learn``
     - four sectors of 4,096 bits at +0.2 %, 30 dB, the second with eight
       erased words in its codeword, the clamp narrowed to 1,000 from the
       third
     - one fit, within 300 of the true word, the first record within 100 of
       it, no record from the erased sector, the last two records at -1,000
       with ``evt_wb_clamp``

The tracking runs close the loop through ``wrc_equalizer`` with the taps and
target of the results document and adaptation off, so the loop runs on the
design's own decisions and tracking errors. The testbench stands in for the
register block by keeping every record it sees, without the framer's result.

The bound checker asserts that ``tr_count`` is 3 to 5, that the NCO phase
stays below ``2^24 + 2^19``, that instants rise within a word, that every
``fe_*`` word leaves as one ``tr_*`` word with its sideband, that SOS and EOS
alternate, that ``tr_track`` is set only in lanes below ``tr_count``, that
the loop filter compensates an acquisition error with the ``acq_comp`` of its
own sector, and that write-back and fit records are single pulses.
