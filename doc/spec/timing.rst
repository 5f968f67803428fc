Timing recovery
===============

``wrc_timing`` resamples the free-running ADC stream at the bit instants. A
numerically controlled oscillator (NCO) decides, for every ``fe_*`` word, how
many bit instants fall inside the word's four sample periods and where they
lie, and a cubic Farrow interpolator with five lanes computes the samples at
those instants. A word therefore yields 3, 4 or 5 output samples on the
``tr_*`` stream. At the start of a sector a zero-phase start measures the
phase and frequency of the 2T preamble and loads the NCO. A known-pattern
detector on the interpolator output then closes a low-latency acquisition
loop until the end of the preamble, and a decision-directed detector on the
equalizer output tracks the rest of the sector.

All arithmetic is on integers. ``>>>`` is an arithmetic shift right, which
rounds toward minus infinity, ``round(v, n)`` is ``(v + 2^(n-1)) >>> n``,
``sat(v, lo, hi)`` clamps ``v`` to ``[lo, hi]`` and ``satN(v)`` clamps to the
``N``-bit two's complement range. Phases and positions are in ADC sample
periods with 24 fraction bits unless a unit is given.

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
   * - ``eq_valid``, ``eq_data``, ``eq_dec``, ``eq_sb``, ``eq_desc``
     - in
     - 1, 32, 4, 22, 36
     - equalizer output, used by the tracking detector
   * - ``freeze``
     - in
     - 1
     - hold the loop (asperity), see `Loop filter`_
   * - ``tr_valid``, ``tr_count``, ``tr_data``, ``tr_erase``, ``tr_sb``
     - out
     - 1, 3, 40, 5, 22
     - output stream, lane ``j`` in ``tr_data[8j+7:8j]``, lanes
       ``tr_count`` and up are zero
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
     - write-back record at the sector end
   * - ``evt_freq_sat``, ``evt_phase_sat``
     - out
     - 1, 1
     - one-cycle events, see `Status events`_

``tr_index`` and ``tr_mu`` are for measurement and leave the top level
unconnected. Lane ``j`` of the output word of ``fe_*`` word ``k`` is the
signal at sample position ``4k + b + mu/256``, where position ``4k + i`` is
lane ``i`` of word ``k``.

Steps and latency
-----------------

A step is a clock cycle with ``fe_valid`` high. The sample path and the loop
change state only in steps, so the unit behaves the same whatever the gaps in
``fe_valid``. Only the tracking detector and its accumulator run on
``eq_valid`` instead. Every ``fe_*`` word yields exactly one ``tr_*`` word,
in order.

Words are numbered in the order they are accepted, and ``T(k)`` is the step
in which word ``k`` is on the ``fe_*`` inputs. Word ``k`` is handled by the
NCO in step ``T(k + 12)``, called the NCO step of cycle ``k`` below, and its
output word is on ``tr_*`` with ``tr_valid`` high in the cycle after step
``T(k + 15)``. With ``fe_valid`` high in every cycle this is 16 cycles after
the word was on the inputs. The 12-step delay in front of the NCO gives the
zero-phase start time to finish before the NCO reaches the preamble, so the
NCO is loaded at the point that was measured.

.. list-table::
   :header-rows: 1

   * - stage
     - step
     - content
   * - delay line
     - ``T(k)`` to ``T(k + 11)``
     - word ``k`` and its markers
   * - N
     - ``T(k + 12)``
     - NCO: count, instants, next phase; Farrow coefficients
   * - F1, F2, F3
     - ``T(k + 13)`` to ``T(k + 15)``
     - interpolator, output register
   * - A
     - ``T(k + 16)``
     - acquisition detector or tracking take, loop error ``LE(k)``
   * - G
     - ``T(k + 17)``
     - loop filter: ``p`` and integrator
   * - M
     - ``T(k + 18)``
     - multiples of the NCO step from the integrator

The error of cycle ``k`` therefore moves the phase of cycle ``k + 6`` and the
frequency of cycle ``k + 7``. The acquisition loop latency is six steps,
interpolator included.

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
2T pattern and 2 and 3 the negative half. The zero-phase start sets it, and
it is used only by the acquisition detector. ``N`` numbers the instants of a
sector from 0 at the first instant of the SOS cycle.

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

Every intermediate fits 27 bits. The interpolator is exact at ``mu = 0``
(``y = t1``).

Output word
-----------

The output word of cycle ``k`` has ``tr_count = n[k]``, the samples ``y`` of
its instants in lanes 0 to ``n[k] - 1`` (lane 0 the earliest) and zero in the
other lanes. ``tr_erase`` of a lane is the OR of the ``fe_erase`` flags of its
four samples ``t0`` to ``t3``. ``tr_sb`` is ``fe_sb`` of word ``k``, so SOS,
EOS, SEQ, ZONE and TAG stay with the samples of the word they came with.
``tr_index`` and ``tr_mu`` hold ``b`` and ``mu`` of each lane, zero beyond
``tr_count``.

Sector sequence
---------------

The NCO runs without a break. A sector opens at its SOS cycle ``s`` and
closes at its EOS cycle. Each cycle ``k`` of an open sector is in one of the
following modes:

.. list-table::
   :header-rows: 1

   * - mode
     - cycles
     - loop error ``LE(k)``
   * - wait
     - ``s`` to ``r - 1``, where ``r`` is the load cycle
     - zero
   * - acquisition
     - from ``r`` while ``N[k] < cfg_acq_bits``
     - acquisition detector
   * - tracking
     - after acquisition, up to the EOS cycle (exclusive)
     - tracking detector, or zero when ``cfg_trk_en`` is 0

Cycles outside an open sector, the EOS cycle included, are idle with a zero
loop error, so the NCO coasts on its integrator between sectors and the
stream stays continuous for the aligner's flush. After the EOS cycle ``e``
the integrator changes only by the errors of cycles before ``e`` that are
still in the loop filter (up to ``I[e+6]``), and then holds until the next
commit.

In the NCO step of the SOS cycle ``s`` the unit commits the sector's zone
(the ZONE field of the SOS word): ``I[s+2] = 256 * zone_freq_init``, and the
gain fields of that zone, the global fields and the SEQ are latched for the
sector. ``N[s]`` is zero.

In the NCO step of the EOS cycle ``e`` the unit writes back: ``wb_valid`` is
high for one cycle in the next cycle with ``wb_seq`` (the latched SEQ) and
``wb_freq = I[e+1] >>> 8``. Committing ``wb_freq`` again gives back the
integrator with its eight low bits cleared. A SOS that arrives while a sector
is still open restarts the sequence without a write-back.

Zero-phase start
----------------

The zero-phase start (ZPS) looks at the ``fe_*`` words as they arrive, ahead
of the delay line. With ``a = cfg_zps_skip`` sampled with the SOS word ``s``,
window A is words ``s + a`` to ``s + a + 3`` and window B words ``s + a + 4``
to ``s + a + 7``. Over each window, with ``x0`` to ``x3`` the four lanes of a
word,

``I = sum(x0 - x2)``, ``Q = sum(x3 - x1)``

(13-bit two's complement). For a 2T preamble ``(I, Q)`` points at the phase of
the pattern relative to the window's first sample, so a preamble peak sits at
``u = -4 * atan2(Q, I) / (2 pi)`` samples after any word boundary, modulo
four, and the two positive bits of the pattern are centred half a sample
either side of it.

The angle of each window is computed by a 10-iteration CORDIC in turns of
``2^-16`` (16-bit two's complement, wrapping):

#. Pre-rotation: if ``Q >= 0``, ``X = 8*Q``, ``Y = -8*I``, ``Z = 16384``,
   otherwise ``X = -8*Q``, ``Y = 8*I``, ``Z = -16384``. ``X`` and ``Y`` are
   18-bit two's complement.
#. For ``i`` = 0 to 9, if ``Y >= 0``: ``X = X + (Y >>> i)``,
   ``Y = Y - (X_old >>> i)``, ``Z = Z + A[i]``, otherwise
   ``X = X - (Y >>> i)``, ``Y = Y + (X_old >>> i)``, ``Z = Z - A[i]``, where
   ``X_old`` is ``X`` before the iteration and ``A`` is 8192, 4836, 2555,
   1297, 651, 326, 163, 81, 41, 20.
#. The angle is ``Z`` modulo ``2^16``.

With ``ZA`` and ``ZB`` the angles of the two windows, all modulo ``2^16`` and
read as 16-bit two's complement where a sign matters:

| ``D = ZB - ZA``
| ``Zr = ZA + (D >>> 1)`` (the phase at the boundary between the windows)
| ``U = (-Zr) mod 2^16`` (``u`` in units of ``2^-14`` sample)
| ``V = U - 8192`` (the first positive bit, in ``[-8192, 57344)``)
| ``psi_load = 1024 * (V mod 16384)``
| ``q_load = (-(V >>> 14)) mod 4``
| ``I_est = sat24(1024 * E)``, with ``E = ZA - ZB`` read as 16-bit two's
  complement

The load cycle is ``r = s + a + 4``, the first word of window B. The load
sets ``phi[r] = psi_load``, ``q[r] = q_load`` and ``p[r] = 0`` in place of
the values the NCO and the loop filter would give (it is applied in the NCO
step of cycle ``r - 1``, so that the count and phase update carries no load
multiplexer), and, when ``cfg_freq_preset`` is 1, ``I[r] = I_est`` in place
of the integrator update. ``I_est`` is the frequency measured from the
phase advance between the windows, since the phase of a 2T pattern sampled at
``1 + e`` bits per sample turns by ``4 e`` turns per word. When
``cfg_freq_preset`` is 0 the integrator keeps the committed value. No load
takes place when the EOS cycle comes before ``r``.

The first estimate spans only four words, so it is refined from a third
window C, words ``s + a + 16`` to ``s + a + 19``, with angle ``ZC``. When
``cfg_freq_refine`` is 1, the integrator of cycle ``r2 = s + a + 16`` is

``I[r2] = 256 * F``, with ``F = ZA - ZC`` read as 16-bit two's complement

in place of the integrator update, unless the EOS cycle comes before ``r2``.
The window must lie inside the preamble, which takes 84 bits at the reset
value of ``zps_skip`` and 92 bits at the largest, so ``cfg_freq_refine`` must
be cleared for shorter preambles.
Both presets replace the committed frequency, which is better than the
estimate once a zone has a written-back value, so software sets
``cfg_freq_preset`` and ``cfg_freq_refine`` only for a zone without frequency
memory.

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
instants are late. The loop errors are

| ``LE_p(k) = (e * 2^17) >>> kp`` and ``LE_i(k) = (e * 2^17) >>> ki``

where ``kp`` and ``ki`` are ``acq_kp1`` and ``acq_ki1`` for cycles
``k < r + cfg_acq_gear`` and ``acq_kp2`` and ``acq_ki2`` after it. A shift of
0 gives a zero error.

Tracking detector
-----------------

Each ``eq_*`` word with ``eq_valid`` high yields a Mueller and Muller error
against the ideal levels of the overview chapter:

| ``L[i] = 64 * a[i] + g1 * a[i-1] + g2 * a[i-2]``
| ``d = sum(y[i] * L[i-1] - y[i-1] * L[i])`` over ``i`` = 0 to 3

``y[i]`` is ``eq_data`` lane ``i``, ``a[i]`` is +1 when ``eq_dec[i]`` is 1
and -1 otherwise, and ``g1`` and ``g2`` are the codes of ``eq_desc`` of the
latest ``eq_*`` SOS word, the current one included. Index -1 and -2 refer to
lanes 3 and 2 of the previous ``eq_*`` word with ``eq_valid`` high, and
``L[-1]`` is the level that word formed for its lane 3, with the target in
effect then. After reset these are zero. A term is skipped when ``y[i]`` or
``y[i-1]`` is -128 (erased). The error of a word on the inputs in cycle ``t``
is added to the accumulator ``H`` (``sat24``) at the end of cycle ``t + 3``
when its SEQ equals the SEQ latched at the last commit before that clock
edge. Every step takes ``H`` and restarts it from zero (plus any error added
at the end of that step).

For a tracking cycle ``k``, ``Hk`` is the value taken in the NCO step of
cycle ``k + 3``, and

| ``LE_p(k) = sat32((Hk * m_p * 2^12) >>> s_p)``
| ``LE_i(k) = sat32((Hk * m_i * 2^12) >>> s_i)``

where each gain field is ``{m, s}`` with a 4-bit mantissa ``m`` (0 gives a
zero error) and a 5-bit shift ``s``. The fields are ``trk_kp1`` and
``trk_ki1`` while fewer than ``cfg_trk_gear`` tracking cycles of the sector
came before cycle ``k``, and ``trk_kp2`` and ``trk_ki2`` after. The reset
second-gear gains (``{8, 11}`` and ``{8, 19}``) are set for the loop delay of
about 48 cycles that the tracking loop sees at the end of a long sector, where
the aligner backlog is largest. The first gear (``{8, 9}`` and ``{8, 15}``)
runs while the backlog is still small and pulls in the frequency error that
the zero-phase start leaves. A higher first-gear proportional gain makes the
loop unstable, and a lower first-gear integral gain leaves more of the
frequency error to the second gear.

Loop filter
-----------

The loop filter takes ``LE(k)`` in the NCO step of cycle ``k + 5`` and sets
the correction of cycle ``k + 6`` and the integrator of cycle ``k + 7``:

| ``p[k+6] = sat(LE_p(k) - C, -2^23, 2^23 - 1)``
| ``I[k+7] = sat24(I[k+6] + LE_i(k))``

In acquisition cycles the latency compensation ``C`` removes the corrections
that are already on their way to the NCO but not yet seen by the detector,
with ``c = cfg_acq_comp``:

``C = (p[k+5] >>> c) + ((p[k+4] + p[k+3] + p[k+2] + p[k+1]) >>> c)``

``C`` is zero when ``c`` is 0 or cycle ``k`` is not an acquisition cycle.
When ``freeze`` is high in that step, ``p[k+6]`` is zero and
``I[k+7] = I[k+6]``. The commit and the two ZPS presets described above
replace the integrator update of their cycle, in that order of priority.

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
   * - ``acq_kp1``, ``acq_kp2``
     - 5
     - no
     - zone
     - 3, 4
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
     - ``{8, 9}``, ``{8, 11}``
     - no
     - tracking proportional gain ``{m, s}``
   * - ``trk_ki1``, ``trk_ki2``
     - 9
     - no
     - zone
     - ``{8, 15}``, ``{8, 19}``
     - no
     - tracking integral gain ``{m, s}``
   * - ``zps_skip``
     - 2
     - no
     - global
     - 1
     - no
     - words between SOS and the first ZPS window
   * - ``freq_preset``
     - 1
     - no
     - global
     - 1
     - no
     - preset the integrator from the ZPS estimate
   * - ``freq_refine``
     - 1
     - no
     - global
     - 1
     - no
     - refine the integrator from the third ZPS window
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
     - 10
     - no
     - acquisition cycles in the first gear
   * - ``acq_comp``
     - 3
     - no
     - global
     - 2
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
At the reference preamble amplitude (64 quarter LSB) the acquisition detector
gives about 370 per sample of timing error in a four-instant cycle, so an
acquisition shift ``kp`` gives a loop gain of about ``370 * 2^(-7-kp)`` per
cycle (0.36 for 3). ``acq_bits`` of 94 leaves two bits of margin for the
instant numbering, which can be off by one bit after the load. The tracking
detector gives about 11,000 per sample of timing error in a four-sample word
with the ideal levels of a target with ``g1 = g2 = 0``, so ``{8, 9}`` is a
loop gain of about 0.04 per word.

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

Reset
-----

Reset clears the delay line to zero words that produce no output, every
valid, marker and event output, the ZPS and CORDIC state, ``H``, the previous
``eq_*`` word, ``g1`` and ``g2``, the loop history (``p`` and ``LE``) and the
NCO state listed above, and leaves no sector open. The first word accepted
after the release is the one on ``fe_*`` in the first cycle with ``rst_n``
high.

Verification
------------

The unit testbench drives ``wrc_timing`` with the ADC codes of the channel
model (``fe_data`` is four times the code, at the reference amplitude of 26 LSB
per saturation unit, without a front end) and reads the true time of every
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
     - 16 initial phases at each of -0.3 %, 0 and +0.3 %, PW50/T 1.0, 35 dB
       SNR with half the noise power as jitter, ``freq_init`` 0, reset
       settings
     - rms error over preamble bits 80 to 95 below 0.04 T in every run, no
       slip from bit 88 to the end of the preamble
   * - ``timing_slip``
     - ten sectors of 36,864 bits at each of -0.3 % and +0.3 %, 20 dB SNR,
       ``fe_valid`` low in 1 % of the cycles, ``freeze`` in bursts, 40 cycles
       from ``tr_*`` to ``eq_*``, written-back frequency kept for the next
       sector, every third sector cut by a read-gate drop at preamble bit 40,
       and one reset in mid-sector with the words still arriving
     - no slip from bit 88 to the sector end in every sector that is neither
       cut nor reset, every bound assertion

The tracking runs close the loop through a stand-in for the aligner and the
equalizer. It removes the intersymbol interference of the channel with the
true bits, scales the cursor to 32, and gives the true bits as ``eq_dec``
with ``g1 = g2 = 0``, so the tracking detector sees ideal decisions. The
bound checker asserts that ``tr_count`` is 3 to 5, that the NCO phase stays
below ``2^24 + 2^19``, that instants rise within a word, that every ``fe_*``
word leaves as one ``tr_*`` word with its sideband, that SOS and EOS
alternate, and that a frozen step applies no correction.

At 35 dB the worst acquisition run has an rms error of 0.039 T. At 30 dB the
worst run is 0.055 T (0.021 T over all runs) and at 25 dB 0.088 T, so the
acquisition target is met only above about 33 dB in this form. The limit is
the noise of the frequency estimate, which the loop must still correct in the
last steps of the preamble.
