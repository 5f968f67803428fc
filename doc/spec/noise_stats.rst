Noise statistics
================

``wrc_noise_stats`` adapts the noise predictors and the variances of the
eight conditioning patterns from the line-rate decisions of the detector bank
and the equalized samples of the same bits. It reads the samples of every
sector back from the sector's slot in the sample buffer, a little ahead of the
decisions of that sector on ``ns_*``. At the end of each complete sector it writes
the adapted ``np_p1``, ``np_p2`` and ``np_var`` back to the sector's zone
through the write-back of ``wrc_regs``, and it reports the per-pattern mean
square error and an SNR estimate in the status registers. The unit never
stalls either input.

Bits, samples, decisions and patterns are numbered as in the NP-SOVA engine
chapter. ``y[k]`` is the equalized sample of codeword bit ``k`` (-128 when
erased), ``a[k]`` its decision from ``ns_dec`` and ``A[k] = 2 a[k] - 1``. All
arithmetic is on integers. ``>>>`` is an arithmetic shift right (floor),
``sat(v, lo, hi)`` clamps ``v`` to ``[lo, hi]`` and ``sgn(v)`` is -1, 0 or +1.

The unit is split into ``wrc_noise_stats`` (sector capture, queue, read-back,
staging and beat sequencing), ``wrc_noise_stats_bits`` (the per-bit pipeline and
the block sums), ``wrc_noise_stats_update`` (block updates, results and
report), ``wrc_noise_stats_estimate`` (the zone SNR estimates and record
withholding) and ``wrc_noise_stats_log`` (the logarithm below).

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
   * - ``fr_valid``, ``fr_data``, ``fr_sb``, ``fr_desc``
     - in
     - 1, 32, 22, 36
     - framer stream, as on the detector bank
   * - ``ns_valid``, ``ns_dec``, ``ns_keep``, ``ns_first``, ``ns_last``
     - in
     - 1, 4, 4, 1, 1
     - line-rate decisions from the detector bank
   * - ``ns_tag``
     - in
     - 8
     - not used
   * - ``evt_pool_exhausted``
     - in
     - 1
     - the detector bank dropped the sector whose SOS word it took last
   * - ``sos_pulse``, ``sos_seq``
     - in
     - 1, 3
     - sector start from the front end, as on ``wrc_regs``
   * - ``rb_valid``, ``rb_slot``, ``rb_word``
     - out
     - 1, 2, 11
     - read-back request to the sample buffer, held until ``rb_ready``
   * - ``rb_ready``
     - in
     - 1
     - the request is granted in this cycle
   * - ``rb_data_valid``, ``rb_data``
     - in
     - 1, 256
     - the requested word, two cycles after the grant
   * - ``wr_slot``
     - in
     - 2
     - slot that the sample buffer gave the sector whose SOS word it took
       last
   * - ``zone_np_p1``, ``zone_np_p2``, ``zone_np_var``
     - in
     - 320, 320, 224
     - live noise-predictor fields of the four zones, as on the detector bank
   * - ``zone_ns_fine_step``, ``zone_ns_coarse_step``
     - in
     - 12, 12
     - live step fields of the four zones, zone ``z`` in bits ``3z+2:3z``
   * - ``zone_ns_coarse``
     - in
     - 4
     - bit ``z`` high while zone ``z`` is in its coarse gear, see `Gear shifting`_
   * - ``zone_ns_epoch``
     - in
     - 12
     - noise epoch of each zone, zone ``z`` in bits ``3z+2:3z``
   * - ``cfg_ns_freeze``, ``cfg_ns_var_shift``, ``cfg_ns_snr_margin``
     - in
     - 1, 4, 4
     - settings, see `Configuration fields`_
   * - ``wb_valid``, ``wb_seq``, ``wb_p1``, ``wb_p2``, ``wb_var``
     - out
     - 1, 3, 80, 80, 56
     - write-back record, connected to ``wb_ns_*`` of ``wrc_regs``, pattern
       ``c`` in bits ``10c+9:10c`` of ``wb_p1`` and ``wb_p2`` and
       ``7c+6:7c`` of ``wb_var``
   * - ``stat_valid``, ``stat_seq``, ``stat_zone``, ``stat_snr``,
       ``stat_bits``, ``stat_mse``
     - out
     - 1, 3, 2, 16, 17, 192
     - status of a reported sector, ``stat_mse`` holding ``MSE(c)`` in bits
       ``24c+23:24c``
   * - ``evt_done``, ``evt_discard``, ``evt_withheld``, ``evt_reused``
     - out
     - 1, 1, 1, 1
     - one-cycle events, see `Status and events`_, ``evt_reused`` connected
       to ``wb_ns_reused`` of ``wrc_regs``

Sectors
-------

A sector of the ``fr_*`` stream is taken by the unit at its CWS word, unless
``evt_pool_exhausted`` was high in a cycle from its SOS word to the cycle
before its CWS word. The detector bank raises that event two cycles after the
SOS word, well before the CWS word eight words later, so a sector that the
bank drops is never taken and sends no decisions. Every taken sector gets
exactly one run of ``ns_*`` beats, and the runs arrive in the order in which
the sectors were taken. Beat ``n`` of a run (``ns_first`` on beat 0,
``ns_last`` on the last) holds bits ``4n`` to ``4n + 3``, bit ``4n + i`` in
lane ``i`` when ``ns_keep[i]`` is set.

Let ``s`` be the cycle in which a sector's SOS word is on ``fr_*``. In cycle
``s`` the unit latches the fields of the word: the SEQ, the ZONE field, the
target ``g1`` and ``g2`` from ``fr_desc[15:0]`` and the start state
``fr_desc[35:32]``. In cycle ``s + 2`` it commits the register fields of that
zone: ``np_p1``, ``np_p2`` and ``np_var`` from ``zone_np_*``, the predictor
step that the zone's gear selects (see `Gear shifting`_), the zone's epoch
from ``zone_ns_epoch`` and the three settings. The detector bank takes its
``zone_np_*`` fields for the sector's table set in the same cycle (detector
chapter, Table pool), so both units work with the same coefficients even
when a noise record of the zone lands in ``s`` or ``s + 1``. The committed
values of a taken sector are used when its decisions arrive, however many
sectors are in flight.

The unit reads the samples of the words from CWS to CWE back from the sample
buffer (see `Sample read-back`_). CWE is on the word of bit ``L - 1``, or on
the last word when the gate fell before that bit (framer chapter, Output
words) and keeps lanes 2 and 3 of the word before
CWS from ``fr_*`` as ``y[-2]`` and ``y[-1]``. Decisions
``a[-1]`` to ``a[-4]`` are bits 0 to 3 of the start state (the alternate
mark's last four bits). The tail words are not stored. A sector aborts when
its last word carries ABORT, and its statistics are then discarded.

Noise of one bit
----------------

For each bit ``k`` of the run, with ``g1``, ``g2`` of the sector:

* ideal level in half sample units,
  ``I(k) = 64 A[k] + g1 A[k-1] + g2 A[k-2]``;
* error in half sample units, ``E(k) = 2 y[k] - I(k)``;
* pattern ``c(k) = a[k] + 2 a[k-1] + 4 a[k-2]``, the conditioning pattern of
  the NP-SOVA engine chapter.

Bit ``k`` is used when its lane has ``ns_keep`` set and none of ``y[k]``,
``y[k-1]`` and ``y[k-2]`` is -128, which is the rule by which the detector
leaves the bit's channel term out. A bit that is not used adds nothing to any
sum or count below. ``y[-1]`` and ``y[-2]`` take part in this rule for bits 0
and 1.

With the 10-bit predictor codes ``P1`` and ``P2`` in use for pattern
``c(k)`` (see `Blocks`_), the whitened error is

``W(k) = 256 E(k) - P1 E(k-1) - P2 E(k-2)``

in units of 1/512 sample, and the rounded whitened error in half samples is

``R(k) = sat((W(k) + 128) >>> 8, -1023, 1023)``.

``|E|`` is at most 574 and ``|W|`` at most 734,720, so nothing else
saturates.

Blocks
------

The bits of a run are grouped in blocks of 64: block ``b`` holds bits
``64b`` to ``64b + 63``, which are beats ``16b`` to ``16b + 15``. The last
block of a run ends with the ``ns_last`` beat and can be shorter. For each
pattern ``c`` a block gives, over its used bits with ``c(k) = c``,

* ``n(c)``, the number of bits (0 to 64);
* ``S1(c) = sum sgn(W(k)) sgn(E(k-1))`` and
  ``S2(c) = sum sgn(W(k)) sgn(E(k-2))``;
* ``X(c) = sum R(k)^2``.

The unit keeps for each pattern a predictor state ``Q1(c)``, ``Q2(c)``
(18-bit two's complement, ``p = Q / 65536``) and a variance state ``V(c)``
(24-bit unsigned, in units of 2^-8 squared sample). Their values after the
update of block ``b`` are written with the index ``b``, and index -1 and -2
both stand for the committed values:

``Q1_-1(c) = Q1_-2(c) = 256 np_p1(c)``, likewise ``Q2`` from ``np_p2``,

``V_-1(c) = V_-2(c) = M[v mod 8] * 2^(v div 8)`` with ``v = np_var(c)`` and
``M = {256, 279, 304, 332, 362, 395, 431, 470}``.

Every input of block ``b`` that depends on the state is taken from the state
after block ``b - 2``, so each update has a whole block of time to complete.
The predictor codes of block ``b`` are

``P1(c) = code(Q1_b-2(c))``, ``P2(c) = code(Q2_b-2(c))``,
``code(Q) = sat((Q + 128) >>> 8, -512, 511)``.

At the end of block ``b`` every pattern is updated at once, with the step
``t`` and the shift ``s = max(7, cfg_ns_var_shift)`` latched at the commit:

``Q1_b(c) = sat(Q1_b-1(c) + S1(c) * 2^t, -131072, 131071)``

``Q2_b(c) = sat(Q2_b-1(c) + S2(c) * 2^t, -131072, 131071)``

``V_b(c) = sat(V_b-1(c) + ((64 X(c) - n(c) V_b-2(c)) >>> s), 0, 16777215)``

A pattern without used bits in the block keeps its state. The predictor
update is a sign-sign LMS on ``W``, whose fixed point for Gaussian noise is
the minimum mean square error predictor, with a step of ``2^(t-16)`` per bit.
The variance update is an exponential average of ``R^2`` with a weight of
``2^-s`` per bit, in which the decay term lags by one block. With ``n(c)``
at most 64 and ``s`` at least 7 the loop gain stays at or below one half, so
the lag cannot make it oscillate.

A sector that committed with ``cfg_ns_freeze`` set makes no update: every
``Q`` and ``V`` keeps its committed value through the run.

Gear shifting
-------------

Each zone adapts its predictors in two gears. The zone bank holds a coarse
step ``ns_coarse_step``, a fine step ``ns_fine_step`` and the number of
records ``ns_coarse_records`` that are made with the coarse step. The register
block counts the noise-statistics records applied to each zone since the
zone's last restart, and ``zone_ns_coarse[z]`` is high while that count is
below ``ns_coarse_records`` of the live bank (register chapter, Noise gear
and epoch). A restart is made by reset and by every copy of a staging bank
into which software has written a noise-predictor or variance register
since the previous copy. At its commit a sector latches

``t = ns_coarse_step`` of its zone when ``zone_ns_coarse[z]`` is high, else
``t = ns_fine_step`` of its zone,

so the gear of a sector is decided by the records that have landed before its
commit in cycle ``s + 2``. In back-to-back reading of one zone with every
record applied, sector ``n`` after a restart commits with ``max(0, n - 1)``
records counted, because the record of sector ``n`` is first used by sector
``n + 2`` (see `Write-back and timing`_). With ``K = ns_coarse_records``,
sectors 0 to ``K`` therefore run in the coarse gear and sector ``K + 1`` is
the first in the fine gear. A frozen, withheld, aborted or discarded record
is not counted, so the zone stays in the coarse gear until ``K`` records have
landed. ``K = 0`` runs every sector in the fine gear. The variance weight has
no gear, because the variance states settle within a few hundred bits in
either case.

Results
-------

After the update of a run's last block ``B`` the unit forms, for every
pattern,

``p1(c) = code(Q1_B(c))``, ``p2(c) = code(Q2_B(c))``,
``v(c) = vcode(V_B(c))``, ``MSE(c) = V_B(c)``,

where ``vcode(V) = sat((LOG(V) - 254) >>> 2, 0, 127)`` is the variance code
of ``V / 256`` rounded to the nearest eighth of an octave. ``LOG`` is the
base-2 logarithm in 1/32 octave, taken from the leading-one position and a
32-entry table:

* ``LOG(0) = 0``;
* otherwise, with ``m`` the position of the leading one of ``x`` and ``f``
  the five bits of ``x`` below it (zero-filled when ``m < 5``),
  ``LOG(x) = 32 m + T[f]``;
* ``T[f] = round(32 log2(1 + (2f + 1) / 64))``, which is
  1, 2, 3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22,
  23, 24, 25, 25, 26, 27, 28, 29, 29, 30, 31, 32 for ``f`` = 0 to 31.

No entry of ``T`` lies within 0.02 of a rounding tie. A variance code that is
committed and not adapted comes back unchanged, because
``vcode(M[v mod 8] * 2^(v div 8)) = v`` for every ``v`` from 0 to 127, and a
predictor code comes back unchanged because ``code(256 p) = p``.

The SNR estimate of the run is formed from its used bits, with
``SE = sum E(k)^2`` and ``SI = sum I(k)^2`` over every used bit of the run
(36-bit sums, both in quarter squared samples):

``SNR = (1541 (LOG(SI) - LOG(SE)) + 512) >>> 10``

in units of 1/16 dB (``1541 / 1024`` is ``10 log10(2) / 2`` to four digits).
``BITS`` is the number of used bits of the run. A run without used bits gives
an SNR and a BITS of 0.

Write-back and timing
---------------------

Let ``t`` be the cycle in which the run's ``ns_last`` beat is on the
``ns_*`` inputs. In cycle ``t + 12``:

* a sector that did not abort, did not commit with ``cfg_ns_freeze`` set, is
  not withheld (see `Record withholding`_) and whose SEQ was not taken again
  (see `Reuse of SEQ`_) presents its record, ``wb_valid`` high with
  ``wb_seq`` the committed SEQ and ``wb_p1``, ``wb_p2`` and ``wb_var`` the
  results above;
* a sector that did not abort presents its status, ``stat_valid`` and
  ``evt_done`` high with ``stat_seq``, ``stat_zone`` (the ZONE field of its
  SOS word), ``stat_snr``, ``stat_bits`` and ``stat_mse``, whether frozen or
  not, and a withheld sector raises ``evt_withheld`` with it;
* a sector that aborted or lost its slot (see `Sample read-back`_) presents
  nothing but ``evt_discard``.

``wrc_regs`` applies the record to the zone under the write-back rules of the
register chapter, so CTRL.WB_NS, the sector's result and the zone generation
decide whether it lands. With the framer's result long known, the record is
decided in cycle ``t + 13`` and the live bank carries it from ``t + 14``. A
sector of the same zone whose SOS word is on ``fr_*`` from ``t + 12`` on
commits in ``t + 14`` or later, so the detector bank and this unit both take
the new values. The next sector is usually already
committed by then, so in back-to-back reading of one zone the results of
sector ``n`` are first used by sector ``n + 2``, and the zone adapts as two
interleaved chains of sectors.

Reuse of SEQ
------------

SEQ has eight values, and the front end gives each sector start the next
one. A noise record leaves long after its sector's gate has fallen, and short
read-gate pulses that fall before codeword bit 0 take SEQ values without
reaching this unit, so a later sector can take the SEQ of a sector whose
record has not left yet. The register block then keeps the later sector's
zone and generation for that SEQ, and the record must not reach it.

The unit therefore watches ``sos_pulse``. Each queued sector has a flag that
is cleared when the sector is taken and set by every ``sos_pulse`` with its
SEQ from the cycle of the take on. A sector whose flag is set by cycle
``t + 11`` (a pulse in ``t + 11`` itself counts) and that would present a
record presents its status and ``evt_done`` as usual, keeps ``wb_valid`` low
and raises ``evt_reused`` in cycle ``t + 12``. The register block counts the
event as a discarded record (WB_OVERRUN). A pulse in ``t + 12`` or later is
resolved by the register block, which discards a record that arrives with the
SEQ of a start in the same cycle and a record still waiting when its SEQ
starts again (register chapter, Write-back). A withheld, frozen, aborted or
lost sector has no record and raises no ``evt_reused``.

A start that takes the SEQ between the sector's own start and its take is
not seen here. A sector that can have a record did not abort, so its framer
result comes after its CWS word, and such a start finds the SEQ without a
result. The register block raises SEQ_OVERRUN for it and applies no noise
record of that SEQ until the SEQ's next start.

Record withholding
------------------

A sector whose decisions are much worse than those of its zone's recent
sectors would pull the zone's predictors and variances away from where they
settle. This happens when the timing loop slips inside a sector, because
every decision after the slip is then off by a bit and the detector decides
on samples it was not tuned for. Such a sector still reports its status, but
its record is withheld.

The unit keeps for each zone ``z`` a running SNR estimate ``EST(z)`` (16-bit
two's complement, 1/16 dB), the epoch ``EE(z)`` (3 bits) of the sectors that
formed it, and a flag ``KNOWN(z)``. Let ``m`` be the ``cfg_ns_snr_margin``
committed with the sector, ``z`` the ZONE field of its SOS word and ``e``
the epoch it committed from ``zone_ns_epoch``. The estimate holds for the
sector when ``KNOWN(z)`` is set and ``EE(z) = e``. The record of a sector that
would otherwise be presented is withheld when

``m != 0``, the estimate holds and ``SNR < EST(z) - 8 m``,

so ``m`` is the margin in half decibels. A withheld sector presents its status
and ``evt_done`` in cycle ``t + 12`` as usual, raises ``evt_withheld`` in
the same cycle and keeps ``wb_valid`` low.

Every presented status with ``BITS > 0`` then updates the estimate of its
zone at the end of cycle ``t + 12``:

``EST(z) = EST(z) + ((SNR - EST(z)) >>> 2)`` when the estimate held,
otherwise ``EST(z) = SNR``, and in both cases ``EE(z) = e`` and
``KNOWN(z)`` is set.

Withheld and frozen sectors update the estimate too, and aborted sectors do
not. A later sector is judged against the estimate after every earlier
status, because the runs of two reported sectors end at least 128 beats
apart (``L`` is at least 512). A zone whose channel really does get worse
therefore has its records withheld only until the estimate has followed,
which takes two sectors for a drop of 3.5 dB with the reset margin of 2 dB.
Sectors that improve on the estimate are never withheld, so a zone started
from poor coefficients converges as before.

The register block steps a zone's epoch at every restart (see `Gear
shifting`_), so software that rewrites a zone's noise coefficients also
discards its estimate. The first sector that commits with the new epoch is
never withheld and starts a new estimate from its own SNR. Sectors of the old
epoch that are still in flight are judged and update the estimate as before,
and because statuses come in commit order they can do so only before the
first sector of the new epoch. Their records are discarded by the register
block in any case, because the copy came after their sector start. The epoch
wraps after eight restarts, so a zone that is restarted eight times without
a status with ``BITS > 0`` in between can compare against an estimate of an
earlier epoch. Only reset clears the ``KNOWN`` flags. The estimates and their
epochs have no reset value because they are not read while their flag is
clear.

Convergence
-----------

The variance states settle within a few hundred bits of each pattern with
the reset weight of ``2^-8`` a bit, in either gear. What converges slowly
are the predictors, and this section derives their convergence and their
jitter from the update rule of `Blocks`_.

Take one pattern and let ``d1`` and ``d2`` be the distances of its codes
``P1`` and ``P2`` from those of the minimum mean square error predictor, in
codes. Let ``kappa`` be the ratio of the rms of ``E(k-1)`` to the rms of the
optimal whitened error ``W / 256``, and ``rho`` the correlation of ``E(k-1)``
and ``E(k-2)``, both over the bits of the pattern (the two rms values are
taken as equal). Then ``W`` differs from the optimal whitened error by
``-d1 E(k-1) - d2 E(k-2)`` and has the correlation ``-kappa (d1 + rho d2) /
256`` with ``E(k-1)``. For Gaussian noise ``E[sgn(a) sgn(b)] = (2 / pi)
arcsin(r)`` for a correlation ``r``, so with ``mu = 2^(t-8)``, the step in
codes a bit, the mean change of ``P1`` over one used bit of the pattern is

``-(2 mu / pi) arctan(kappa (d1 + rho d2) / 256)``,

and likewise for ``P2`` with ``d1`` and ``d2`` exchanged. Far from the
optimum a code therefore moves by almost ``mu`` a bit, and by at least
``mu / 2`` while ``kappa |d| > 256``. Near it the rule is linear, and the sum
``d1 + d2`` and the difference ``d1 - d2`` decay independently with the time
constants

``tau = 128 pi / (mu kappa (1 + rho))`` and ``128 pi / (mu kappa (1 - rho))``
bits of the pattern.

Every used bit moves each code by exactly ``mu``, and the signs of the two
moves agree with the probability that gives them the correlation ``s = (2 /
pi) arcsin(rho)``. The codes therefore wander around the optimum as a
first-order loop driven by steps of ``mu``, whose variance for one code is

``sigma^2 = (32 pi mu / kappa) ((1 + s) / (1 + rho) + (1 - s) / (1 - rho))``,

which is ``64 pi mu / kappa`` for ``rho = 0``. A record is the state of this
loop at the end of a sector, about ``n = 4,608`` used bits of each pattern
for a codeword of 36,864 bits. Because the record of sector ``n`` is first
used by sector ``n + 2``, the records of one zone form two chains, each of
which moves by one sector of adaptation every second sector and wanders
independently of the other.

On the reference channel at 18.2 dB the double-precision estimate gives
``kappa`` from 0.80 (patterns 1 and 6) to 1.24 and ``rho`` from -0.23 to
0.44, so the slowest direction has ``kappa (1 - |rho|) = 0.55``. The two
gears then behave as follows.

.. list-table::
   :header-rows: 1

   * - step ``t``
     - ``mu`` (codes a bit)
     - jitter, ``kappa = 1``
     - jitter, ``kappa = 0.8``
     - slowest time constant
     - largest move a sector
   * - 2 (fine, reset)
     - 1/64
     - 1.8 codes rms
     - 2.0 codes rms
     - 46,800 bits (10.2 sectors)
     - 72 codes
   * - 3
     - 1/32
     - 2.5 codes rms
     - 2.8 codes rms
     - 23,400 bits (5.1 sectors)
     - 144 codes
   * - 4 (coarse, reset)
     - 1/16
     - 3.5 codes rms
     - 4.0 codes rms
     - 11,700 bits (2.5 sectors)
     - 288 codes
   * - 5
     - 1/8
     - 5.0 codes rms
     - 5.6 codes rms
     - 5,850 bits (1.3 sectors)
     - 576 codes

With one step of ``t = 4`` for the whole run, two records of different
chains differ by about ``sqrt(2)`` times 4.0 codes rms for patterns 1 and 6,
and the 8-code tolerance below is two standard deviations. It is then missed
in most runs, which is why the unit has two gears.

The settled values of a run are the mean of its records over later sectors.
The convergence test starts zone 1 from ``p1 = p2 = 0`` and variance codes
that do not fit the channel, up to about 150 codes from where a pattern's
predictors settle. With those coefficients the detector decides poorly, and
the records of the first sectors bring the predictors little closer (the
first four sectors of that test report SNR estimates of -0.1, -0.1, 5.3 and
5.3 dB, against 12.5 dB once settled, in ``make test-top_ns_converge``). The
coarse gear therefore has to outlast them. With the reset gears (``K = 11``
coarse records at ``t = 4``, then ``t = 2``) sectors 0 to 11 are coarse, so
each chain makes four coarse sectors with good decisions (sectors 4 to 11),
over which the slowest distance falls by at least ``exp(-4 n / 11,700) =
0.21``. In the fine gear the jitter of a record is at most 2.0 codes rms, and
consecutive records of one chain are strongly correlated because the fine
time constant spans several sectors.

Evaluating the linear model above for each of the 16 codes, with the second
moments of the eight patterns, the two chains and no progress in the first
four sectors, the difference between the record of any sector from the 19th
on and the mean of the records after it has a mean of at most 1.6 codes and a
random part of at most 2.2 codes rms. From predictor codes 128 to 384 away
from the optimum, where the coarse gear first moves each code by about ``mu /
2`` to ``mu`` a bit, and with no progress in the first six sectors, the same
difference from the 39th sector on has a mean of at most 2.7 codes and a
random part of at most 1.7 codes rms. The union bound over the 112 codes
judged in each run gives a probability below 0.6 % that any of them leaves
the tolerance, against more than one expected violation a run with the
single step of ``t = 4``. The linear model leaves out the slew limit far
from the optimum and the lag of the block updates, so these figures are
estimates, and the convergence test is what shows them on the design.

On the design the estimate is not yet borne out. In ``make
test-top_ns_converge`` with the reset gears, the records of the odd-numbered
sectors stay 10 to 14 codes from those of the even-numbered ones from the gear
change on, and the 20th sector's record is 10.2 codes from the settled values
(13.6 codes with five coarse records). The two chains part during the coarse
sectors and the fine gear does not draw them together within the run, which
the linear model does not predict. The bound below is therefore the target of
the design, met from the 21st sector in that run.

The bound that follows, and that the convergence test checks, is: from
``p1 = p2 = 0`` and any variance code, complete sectors of 36,864 bits in one
zone with write-back on and the reset gears bring every ``v`` within 2 codes
and every ``p1`` and ``p2`` within 8 codes of the settled values in at most
20 sectors, ten in each chain, on the reference channel at the BER 1e-3
point. From predictor codes 128 or more away from them the same holds after
at most 40 sectors. For a pattern whose ``E(k-1)`` and ``E(k-2)`` are nearly
equal only ``p1 + p2`` is determined, so the pair at which it settles depends
on where it started. Shorter codewords have fewer bits a sector, and take
proportionally more sectors or larger steps.

Sample read-back
----------------

The samples come from the slot that the sample buffer gives the sector at its
SOS word (``wr_slot``, see Sample buffer). Word ``j`` of a slot holds the
samples of ``fr_*`` words ``8j`` to ``8j + 7`` of the sector, so beat ``n`` of
a run takes lanes ``4 (n mod 8)`` to ``4 (n mod 8) + 3`` of word
``1 + floor(n / 8)``. For every taken sector, in the order in which the
sectors were taken, the unit requests words 1 to ``floor(c / 8)`` of its
slot in ascending order, where ``c`` is the index of the sector's CWE word
(the SOS word has index 0). These are exactly the words that its run needs,
also for a sector that aborted inside its codeword, whose CWE word is its
last word. The words arrive into a staging buffer of four words, in request order, and a
word leaves it with the last beat that uses it. A request is made only while
fewer than four words are staged or requested, and only once the word is in
the buffer: the second cycle after the ``fr_*`` word that completes it
(word ``8j + 7`` of the sector, or its EOS word), because the buffer writes it
then and a write wins the port. At most one request is presented at a time,
and a new one can follow in the cycle after a grant.

The read-back shares the buffer's port with its writes and the two replay
streams and comes last (Sample buffer, Port arbitration). It is granted in
every cycle in which neither a write nor a replay read takes the port, and its
next request is presented in the cycle after a grant, so while words are
ready to be requested it takes every free cycle of the port. A granted word
is staged 3 cycles after the grant. A beat needs its word staged when it
arrives, and the decisions of a bit must come at least 24 cycles after the
``fr_*`` word that completes the bit's slot word.

The budget rests on the load of the port over a span of cycles, not on the
longest single wait. A slot word is completed by every eighth ``fr_*`` word,
and the EOS word completes a last, partial word, which can follow a full one
in the next cycle. The next sector completes its first slot word eight words
after its SOS word, so in any 24 cycles the writes take at most four cycles.
Each replay stream takes at most three reads in any 12 cycles, one in 16 once
running and two at once when it starts (Sample buffer, Port arbitration), at
most five in 24. At least 10 of any 24 cycles, and 5 of any 19, are therefore
free for the read-back. Each word is then granted within 19 cycles from the
second cycle after its completing word. At that cycle at most three earlier
words can still wait, because a word completed 24 or more cycles earlier has
been granted, and four grants fit in the five free cycles. The word is staged
3 cycles after its grant, by the 24th cycle after its completing word. When
the beats run behind, the staging limit holds a request back until a beat
frees an entry, and the requested word is needed no earlier than eight beats
later. The checker asserts that a request waits fewer than 12 cycles and that
every beat finds its word staged. At the top level the detector bank's
decisions come later than the 24 cycles, which every top-level test checks
through the same assertion. The results keep their cycle ``t + 12``.

A sector's slot can be taken by a later sector before its decisions have all
arrived, when the sectors are short or the replays hold the other two slots.
The sector is then lost, and presents only ``evt_discard`` in cycle
``t + 12`` like an aborted sector, when a beat of its run that needs word
``j`` is on ``ns_*`` in cycle ``t_b`` and, in a cycle before ``t_b``, a later
sector that was given the same slot has had on ``fr_*`` either the word that
completes its own word ``j`` or its EOS word. A later sector that has ended
therefore counts as having written every word, whatever its length. The rule
is kept this simple on purpose, because it is reached only by sectors that are
still being decided when the slot comes round again. A lock or reservation of
the slot by a replay plays no part. A lost sector can have framer result 0,
for example a complete sector whose slot is taken by a sector that aborts
just after its codeword bit 0 while replays hold the other two slots. Its
loss then raises NS_DISCARD with no ABORT for it, and it adds no status and
no record.

The read-back replaces a ring of 1,024 words of four samples that the unit
kept of its own (32,768 bits in eight fakeregfile_128x64). In its place the
unit holds the staging buffer (1,024 flip-flops), a slot, a take count and a
last word index for each of the 32 queue entries (17 bits each, instead of
the 10-bit ring base of each entry) and a take count and a written-word count
for each of the three slots. The coefficients of up to 32 taken
sectors are kept in a ``wrc_ram_1r1w`` of 32 by 252 bits (8,064 bits, six
fakeregfile_32x46): ``np_p1``, ``np_p2`` and ``np_var`` (216 bits), ``g1``
and ``g2`` (16), the start state (4) and ``y[-2]`` and ``y[-1]`` (16). The
rest of a queue entry is in flip-flops: SEQ (3), ZONE (2), the three settings
(9), epoch (3), step (3) and the abort, loss and reuse flags. The detector
bank holds at most 16 table sets, so at most 17 sectors can be taken and not
yet reported.

Status and events
-----------------

.. list-table::
   :header-rows: 1

   * - output
     - value
   * - ``stat_snr``
     - ``SNR``, 16-bit two's complement
   * - ``stat_bits``
     - ``BITS``
   * - ``stat_mse``
     - ``MSE(c)`` for ``c`` = 0 to 7, unsigned, 2^-8 squared sample
   * - ``evt_done``
     - the status of a sector was presented
   * - ``stat_zone``
     - zone of the reported sector
   * - ``evt_discard``
     - the statistics of a sector that aborted or lost its slot were
       discarded
   * - ``evt_withheld``
     - the record of the reported sector was withheld
   * - ``evt_reused``
     - the record of the reported sector was dropped because a later sector
       start took its SEQ

Configuration fields
--------------------

.. list-table::
   :header-rows: 1

   * - field
     - width
     - scope
     - reset
     - meaning
   * - ``ns_freeze``
     - 1
     - global
     - 0
     - sectors committed while set make no update and send no record
   * - ``ns_fine_step``
     - 3
     - zone
     - 2
     - predictor step ``2^(t-16)`` a bit in the fine gear
   * - ``ns_coarse_step``
     - 3
     - zone
     - 4
     - predictor step ``2^(t-16)`` a bit in the coarse gear
   * - ``ns_coarse_records``
     - 8
     - zone
     - 11
     - records of the zone made with the coarse step after a restart
   * - ``ns_var_shift``
     - 4
     - global
     - 8
     - variance weight ``2^-s`` a bit; values below 7 run as 7
   * - ``ns_snr_margin``
     - 4
     - global
     - 4
     - margin below the zone's SNR estimate at which a record is withheld,
       in 1/2 dB; 0 sends every record

The settings and the step are latched at the commit, so a change takes effect
with the next sector whose SOS word is on ``fr_*``. The zone fields are copied
from the staging bank like every other zone field. The zone fields ``np_p1``,
``np_p2`` and ``np_var`` are listed in the NP-SOVA engine chapter.

Reset
-----

``rst_n`` clears the queue of taken sectors, the pending commit, the
read-back request, the staging buffer, the slot counts, the pipeline, the ``KNOWN`` flags of the
zone SNR estimates and every output. The register block's reset restarts the
gear of every zone and sets every epoch to 0. A sector whose SOS word or decisions
are in flight at the reset is not reported. The first ``fr_*`` word after the release is taken as
a sector start only if it carries SOS, and the first ``ns_*`` beat is
expected to carry ``ns_first``. Both ports have no backpressure, and nothing
is accepted while ``rst_n`` is low.

Pipeline
--------

A beat on ``ns_*`` in cycle ``t`` takes its samples from the staging buffer in
the same cycle and moves through eight stages: errors and patterns (``t + 1``),
predictor products (``t + 2``), whitened error (``t + 3``), rounding, signs and
squares (``t + 4``), the square of ``R`` and the sums of the beat
(``t + 5``), the variance terms (``t + 6``), the pattern sums (``t + 7``) and
the block accumulators (``t + 8``). A block is updated in ``t + 9``, its codes
are ready for the beat pipeline in ``t + 11``, and the report leaves in
``t + 12``. The variance term of every bit is ``64 R^2 - V_b-2(c)``, so the
block sum needs no multiplier and the only loop is the accumulate of ``V``
and ``Q``. A block of 16 beats takes at least 16 cycles, which leaves every
state of block ``b - 2`` in place before block ``b`` uses it. The last block
of a run can be a single beat, and it still needs only the state of the
block two back, because the block before it is full.

The committed values of a run are held in one set of registers, which the
first beat of the next run replaces. The statistics of a run that ends within
its first two blocks are therefore exact only when the next run starts at
least 9 cycles after its ``ns_last`` beat. Only aborted runs are that short,
because ``L`` is at least 512, and their statistics are discarded.

Checkers
--------

The bound checker asserts that a read-back request is held with its slot and
word until it is granted, names one of the three slots and waits fewer than
12 cycles, that no word arrives while four are staged, that every beat finds
a staged word, that no sector is taken while 32 are queued, that every
``ns_*`` run opens with ``ns_first`` on a taken sector and closes with
``ns_last``, that the last ``fr_*`` word of a sector arrives before its
``ns_last`` beat, that ``wb_valid``, ``stat_valid``, ``evt_done`` and
``evt_discard`` come exactly 12 cycles after an ``ns_last`` beat, that a
record is never sent for an aborted or frozen sector, and that
``evt_withheld`` and ``evt_reused`` come only with ``stat_valid`` and never
with ``wb_valid``. It counts the ``sos_pulse`` of every SEQ apart from the
unit's flags and asserts that no record leaves for a SEQ that a start has
taken since the sector was taken.

Verification
------------

``make test-noise_unit_stats`` drives the unit with framer words and decision
runs and compares every record and report, and its cycle, with a reference
written from this chapter inside the testbench. The unit reads its samples
from a ``wrc_sample_buffer`` whose two replay streams request random words
(up to two back to back, then one in 16 cycles), so the read-back waits for
the port. The 66 sectors mix codeword lengths from 512 to 4,000 bits, aborts
at any bit (down to a single beat), sectors dropped by the pool event, erased
samples (up to a quarter of them), full-scale samples, extreme targets,
random predictor and variance codes that change after every commit, frozen
sectors, every step and shift setting, random gear states and epochs at
the commit (changed between the SOS word and the commit two cycles later, so
that a commit in the wrong cycle is seen), and random SNR margins, so that records are withheld, each with
``evt_withheld`` and its zone compared. A group of sectors in one zone
changes the epoch between them, so that an estimate of an old epoch must not
withhold a record. Each beat comes at least 24 cycles after the word that
completes its slot word, with random further delays, so runs of one sector
overlap the words of the next. In one group of sectors the decisions of one
sector wait 1,500 cycles, so that later sectors take its slot and the next
one's, which are then lost. In a group of 16 sectors each is followed by
six or seven one-cycle sector starts that never reach the unit, so that the
next sector takes the SEQ of one whose record has not left, and those records
must be dropped with ``evt_reused``. A reset in the middle of a sector is
followed by more sectors. The top-level
tests of the noise statistics use the C model and are listed in the
verification plan.
