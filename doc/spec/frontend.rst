Front end
=========

``wrc_frontend`` takes four ADC samples a cycle, marks the sector boundaries,
removes the DC and baseline wander, corrects the quadratic MR asymmetry and
closes the AGC and DC loops through the AFE. It runs at the fixed ADC rate and
never stalls. Its output is the ``fe_*`` stream to the timing unit, in which
each sample is the corrected value in quarter ADC LSB (two fraction bits),
saturated to 8-bit two's complement.

All arithmetic is on integers. In this chapter ``>>>`` is an arithmetic shift
right, which rounds toward minus infinity (floor), ``round(v, n)`` is
``(v + 2^(n-1)) >>> n`` (round half up) and ``sat(v, lo, hi)`` clamps ``v`` to
``[lo, hi]``.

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
   * - ``adc_valid``
     - in
     - 1
     - ``adc_data`` holds four samples
   * - ``adc_data``
     - in
     - 24
     - lane ``i`` in bits ``6i+5:6i``, two's complement, lane 0 the earliest
   * - ``read_gate``
     - in
     - 1
     - sector read gate
   * - ``sector_tag``, ``sector_zone``
     - in
     - 8, 2
     - sampled in the cycle ``read_gate`` is first seen high
   * - ``afe_vga_code``
     - out
     - 7
     - VGA code, unsigned
   * - ``afe_offset_code``
     - out
     - 7
     - offset code, two's complement
   * - ``fe_valid``, ``fe_data``, ``fe_erase``, ``fe_sb``
     - out
     - 1, 32, 4, 22
     - output stream, lane ``i`` in ``fe_data[8i+7:8i]``
   * - ``fe_afe_step``
     - out
     - 1
     - the word was quantized with new AFE codes, see `Code step marker`_
   * - ``dd_valid``, ``dd_seq``, ``dd_dc_error``, ``dd_agc_error``
     - in
     - 1, 3, 13, 13
     - decision-directed error record from the equalizer
   * - ``cfg_*``, ``zone_*``
     - in
     -
     - settings, see `Configuration fields`_
   * - ``sos_pulse``, ``sos_zone``, ``sos_seq``
     - out
     - 1, 2, 3
     - sector start, to ``wrc_regs``
   * - ``wb_valid``, ``wb_seq``, ``wb_vga``, ``wb_offset``, ``wb_dc_fine``
     - out
     - 1, 3, 7, 7, 16
     - write-back record at the sector end
   * - ``evt_adc_gap``, ``evt_ta``
     - out
     - 1, 1
     - one-cycle events, see `Status events`_

Pipeline
--------

A word is named after the cycle ``c`` in which its samples are on
``adc_data``. It moves through fixed stages, one per cycle, and leaves on the
``fe_*`` outputs in cycle ``c + 13``.

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - content
   * - S1
     - ``c + 1``
     - input register, sector marking, gap erasure
   * - S2 to S9
     - ``c + 2`` to ``c + 9``
     - asperity delay line (eight words)
   * - S10
     - ``c + 10``
     - DC-corrected sample ``y``
   * - S11
     - ``c + 11``
     - ``y`` and ``y^2``
   * - S12
     - ``c + 12``
     - ``y`` and ``a * y^2``
   * - S13
     - ``c + 13``
     - output register (``fe_*``)

The eight-word delay line sits between the input register and the first
correction. The thermal-asperity detector looks at S1 and marks a word before
it reaches S10, where the correction is applied, and before any loop sees it.

Sector marking
--------------

The front end samples ``read_gate`` every cycle. A word is emitted
(``fe_valid`` high in its S13 cycle) when ``adc_valid`` or ``read_gate`` is
high in its cycle ``c``, or when it carries EOS. The flags of word ``c`` are:

* SOS when ``read_gate`` is high in cycle ``c`` and was low in cycle ``c - 1``,
* EOS when ``read_gate`` is low in cycle ``c`` and was high in cycle ``c - 1``.

After reset the gate counts as low in the previous cycle, so a gate that is
already high at the release starts a sector. Words keep streaming between
sectors, because the timing unit and the aligner need samples after the fall.

The front end owns the 3-bit sequence counter. It is reset to 0, and each SOS
word takes the counter value as its SEQ and increments the counter (modulo 8),
so the first sector after reset has SEQ 0. ``sector_tag`` and
``sector_zone`` are sampled in the SOS cycle. Every word carries the SEQ, ZONE
and TAG of the latest SOS, including the EOS word and the words between
sectors. Before the first sector these fields are zero. The other sideband
bits are zero.

``sos_pulse`` is high for one cycle while the SOS word is in S1, with
``sos_zone`` and ``sos_seq`` of that sector.

A word whose ``adc_valid`` is low, or that lies in a thermal asperity, is
emitted with every lane 0 and every ``fe_erase`` bit set, provided it is
emitted at all. Every other word has ``fe_erase`` clear.

Sample correction
-----------------

Let ``x`` be the 6-bit ADC code of a lane. The DC-corrected sample is

``y = sat(4x - corr(c + 9), -256, 255)``

where ``corr`` is the fine correction register described under the DC loop.
The asymmetry correction then gives

``p = a * y * y``,
``fe_data = sat(y + round(p, 15), -128, 127)``

with ``a`` the 8-bit signed asymmetry coefficient of the sector (the value is
``a / 2^15``). ``y * y`` is at most 65,536 and ``p`` fits 25 bits, so neither
overflows. Lanes of an erased word leave as 0 and take no correction.

The coefficient ``a`` is 0 after reset. It is loaded from ``zone_asym`` of the
word's zone in the cycle the SOS word is in S11, and the SOS word and every
later word use the new value.

Thermal-asperity detection
--------------------------

A thermal asperity lifts the baseline of the read-back by more than the
signal for some hundreds of bits. The detector (``wrc_ta_detector``, inside
the front end) low-passes the raw ADC codes
over four words and compares the result with a threshold. Words are counted
in cycles, whether emitted or not, and word ``c`` is the word in S1 in cycle
``c + 1``, with all lanes 0 when ``adc_valid`` was low.

* Word sum, in cycle ``c + 1``: ``s(c) = x0 + x1 + x2 + x3``, the four 6-bit
  codes of word ``c``.
* Baseline, in cycle ``c + 2``: ``b(c) = s(c) + s(c-1) + s(c-2) + s(c-3)``,
  the sum of the last 16 samples, with ``s`` = 0 for words before the
  release of reset.
* Detection, in cycle ``c + 3``: ``D(c)`` is 1 when ``ta_en`` is set and
  ``b(c) > ta_threshold`` or ``b(c) < -ta_threshold``.
* Hangover counter, in cycle ``c + 4``: ``K(c - 4) = ta_hangover + 5`` when
  ``D(c)`` is 1, else ``max(K(c - 5) - 1, 0)``, with ``K`` = 0 after reset.

The fields are read in the cycle of the step that uses them. ``K(j)`` is the
11-bit counter register in cycle ``j + 9``, the cycle in which word ``j`` is
in S9, and word ``j`` lies in the asperity when ``K(j) > 0``. That is the case
exactly when ``D(c)`` is 1 for some ``c`` from ``j - ta_hangover`` to
``j + 4``. A detection in word ``c`` therefore erases the four words before
it, the word itself and ``ta_hangover`` words after it, and overlapping
detections extend the erasure.

The baseline of word ``c`` covers words ``c - 3`` to ``c``. When the
baseline first crosses the threshold while the word of the onset is still in
that span, the flag leads the first affected sample, and every word from the
one before the onset on is erased. The detection latency is three cycles
from S1, and the four words of lead plus that latency fit the eight-word delay
line. An asperity whose baseline takes longer than four words to cross the
threshold loses its first words to the lead.

The baseline also carries the low-frequency content of the data, so the
threshold must lie above the largest baseline that data alone produces, and
an asperity is detected only once it lifts the average of 16 ADC samples above
the threshold. The 6-bit ADC ends at 31 and -32 codes, so a baseline cannot
exceed 496 or fall below -512, and the reset threshold of 448 leaves an
asperity little room between the threshold and the ADC's limit.

The figures below were measured on the bit-exact model of the sample path over
the reference channel at 18.2 dB (the BER 1e-3 point), with the reference
equalizer, the AGC closed and 24 ADC LSB per saturation level at VGA code 64.
The AGC settles near VGA code 59, where a long run of equal bits reads about
21.5 codes. The largest baseline of data in 50 sectors of 36,864 bits
(seeds 11 and 12, 464,960 baselines) is 380. It comes from 16 bit cells of
which 15 are equal (a run of six and a run of nine around one opposite bit),
read while the AGC had raised the VGA code to 70. Baselines over a run of 13
or more equal bits reach at most 354 at the settled gain. Runs of equal bits
therefore set the threshold, and 448 lies 68 above the largest baseline of
data.

The asperities of the sweep have the shape of the channel model with a rise
of 3 bits and a decay of 150 bits, one every 2,048 codeword bits at a
position drawn from the seed, 504 of each amplitude and sign over 28 sectors.
An asperity counts as detected when the hangover counter rises between 16
cycles before the cycle of its onset and 37 cycles after it. The amplitude is
in saturation levels of the read-back (the level of a long run).

.. list-table:: detection at the reset threshold of 448 (make target-ta-threshold)
   :header-rows: 1

   * - amplitude (saturation levels)
     - positive asperities detected
     - negative asperities detected
   * - 1.0
     - 10 of 504
     - 17 of 504
   * - 1.4
     - 106 of 504
     - 148 of 504
   * - 1.6
     - 245 of 504
     - 308 of 504
   * - 1.8
     - 391 of 504
     - 434 of 504
   * - 2.0
     - 479 of 504
     - 494 of 504
   * - 2.1
     - 499 of 504
     - 503 of 504
   * - 2.15
     - 501 of 504
     - 504 of 504
   * - 2.2 to 2.6
     - 504 of 504
     - 504 of 504

The smallest asperity that is detected every time at the reset threshold is
therefore 2.2 saturation levels (2.15 for a negative one), about 47 ADC codes
at the settled gain, and half of the asperities are detected from 1.65 (1.55)
on. Between 1.6 and 2.0 levels, one or two positive asperities a run that were
missed at the onset were detected later in their decay, when a run of data
added to what was left of them. No detection came without an asperity. A
smaller asperity goes undetected, and a threshold low enough to find it would
sit within the baselines of data, erase long data runs and hold the loops
without cause. ``make target-ta-threshold`` (``dv/targets/ta_sweep.c``)
repeats the measurement.

A bound checker asserts that the counter stays below 1,029, that
``evt_ta`` comes exactly when the flag rises, and that neither loop steps
while the flag is up. ``make test-noise_unit_ta`` compares the flag of every
word, its erasure on ``fe_*``, ``evt_ta`` and the loop hold with a reference
written from this section, over 24,000 cycles with ten asperities of either
sign, ADC gaps, sector gates, settings changed in mid-stream and a reset.

An erased word leaves with every lane 0 and ``fe_erase`` set, like a gap
word, and the erasure then travels inside every later stream as the -128
sample code. The timing, equalizer, noise-statistics and detector units act
on it as their chapters state. The front end's own loops are held directly,
as stated under `Loop timing and order of updates`_. With ``ta_en`` clear and
``K`` at 0, the sample path is the same as without the detector.

DC loop
-------

The DC loop keeps one state, ``F``, the estimated DC of the ADC samples in
quarter LSB with ten fraction bits (18-bit two's complement, saturated to
``[-131072, 131071]``). The AFE offset code follows the integer part of
``F``, and the digital correction removes what the code has not yet removed:

``afe_offset_code(t) = sat(round(F(t-1), 10), -64, 63)``

``corr(t) = round(F(t-1) - 1024 * afe_offset_code(t-17), 10)``

Here ``F(t)`` and ``afe_offset_code(t)`` are the register values during cycle
``t``. Word ``c`` is quantized with the offset code of cycle ``c - 8`` (the
AFE latency) and corrected in S10 with ``corr(c + 9)``, which subtracts the
same code, so a change of the code is exactly compensated when it reaches the
samples.

The error comes from one of two sources.

* Preamble error, from a word on the ``fe_*`` outputs:
  ``e = fe_data[0] + fe_data[1] + fe_data[2] + fe_data[3]``. Four samples span
  one period of the 2T preamble, so the sum is four times the DC whatever the
  sampling phase.
* Decision-directed error, from a ``dd_*`` record of the equalizer:
  ``e = dd_dc_error``, the sum over the word's usable samples of twice the
  equalized sample minus twice its ideal level (see the equalizer chapter,
  Loop errors).

With shift ``s`` the update is ``F = sat(F + ((e * 2^10) >>> s))``, using the
preamble shift ``dc_pre_shift`` or the decision-directed shift
``dc_dd_shift``.

AGC loop
--------

The AGC state ``G`` is the VGA code with ten fraction bits (17-bit unsigned,
saturated to ``[0, 131071]``):

``afe_vga_code(t) = sat(round(G(t-1), 10), 0, 127)``

There is no digital gain. The errors are positive when the gain is too low.

* Preamble error: ``e = agc_ref - ((fe_data[0] - fe_data[2])^2 +
  (fe_data[1] - fe_data[3])^2)``. For a 2T preamble of amplitude ``A`` the
  bracket is ``4 A^2`` whatever the sampling phase and DC.
* Decision-directed error, from the same ``dd_*`` record:
  ``e = dd_agc_error``.

The update is ``G = sat(G + ((e * 2^10) >>> s))`` with ``agc_pre_shift`` or
``agc_dd_shift``.

Code step marker
----------------

The 6-bit ADC rounds the samples of a word differently at each VGA code and
at each offset code (the offset code moves the input by a quarter LSB a code,
and the digital correction removes only its DC), so the angle of the
preamble's 2T component moves by up to a few hundredths of a bit when either
code changes, even without noise. ``fe_afe_step`` tells the timing unit where
that happens. It goes with each emitted word on the ``fe_*`` outputs, and it
is high for word ``c`` when

``afe_vga_code(c - 8) != afe_vga_code(c - 9)`` or
``afe_offset_code(c - 8) != afe_offset_code(c - 9)``

that is, when the word was quantized with different codes from the word
before it (the AFE latency of the offset compensation). Codes before the
first cycle after reset count as 64 and 0, so no word is marked until a code
first changes, and a reset shorter than nine cycles leaves the change from
the codes before it unmarked. Erased words are marked by the same rule.

A sector's commit changes the codes for word ``s + 12`` and later, where
``s`` is its SOS word. The preamble errors of word ``s`` and later move the
codes from word ``s + 25`` on, after the 96-bit preamble, and the codes hold
from the previous sector's write-back to the commit, so the last errors of
the sector before reach at most word ``e + 11`` of its EOS word ``e``. The one
exception is the first sector after reset. The words emitted before its SOS
carry its SEQ and count from 0 in the word index, so when the SOS comes
within ``cfg_pre_words`` emitted words of the release, their preamble
errors can move the codes inside its preamble.

Loop timing and order of updates
--------------------------------

A word on the ``fe_*`` outputs in cycle ``t`` yields a preamble error that is
applied at the end of cycle ``t + 2`` (``F(t + 3)``, ``G(t + 3)``), and the new
AFE codes are driven from cycle ``t + 4``. A ``dd_*`` record on the inputs in
cycle ``t`` yields a decision-directed error that is applied at the end of
cycle ``t + 2``. Loop delays measured on the sample stream are therefore eight
cycles for the digital DC path (error word out to the first output word
corrected by it) and 25 cycles for the AGC (four to the code, eight in the AFE,
13 through the front end). The decision-directed loops add the latency of
the timing unit and the equalizer, about 38 cycles from the ``fe_*`` word to
the ``dd_*`` record. The aligner backlog is not inside these loops.

The loops are open from a sector's SOS to its EOS, as seen in S2. In every
cycle ``u`` the state is updated by the first rule that applies:

#. Reset: ``F = 0``, ``G = 65536`` (code 64, unity gain), loops closed.
#. The SOS word is in S2 (commit): ``F = 1024 * offset_init + dc_fine`` and
   ``G = 1024 * vga_init`` from the zone of the sector. The shifts,
   ``agc_ref`` and the sector SEQ are latched, and the loops open.
#. The EOS word is in S2 (write-back): ``F`` and ``G`` hold, the write-back
   record is formed from them and the loops close.
#. The loops are closed: ``F`` and ``G`` hold.
#. A preamble error is pending: it is applied.
#. Otherwise a decision-directed error is pending: it is applied.

A preamble error is pending in cycle ``u`` when its word (on the outputs in
``u - 2``) had ``fe_valid`` high, no erased lane, the SEQ latched at the
commit, and a sector word index below ``cfg_pre_words`` as read in cycle
``u - 2``. The index counts the
emitted words of the sector on the outputs, starting at 0 on the SOS word and
saturating at 255. A
decision-directed error is pending in cycle ``u`` when its record (on the
inputs in ``u - 2``) had ``dd_valid`` high and ``dd_seq`` equal to the latched
SEQ. A pending error that
is not applied is discarded. ``cfg_dc_freeze`` and ``cfg_agc_freeze`` in
cycle ``u`` hold ``F`` and ``G`` respectively in place of rules 5 and 6, and
do not affect commit or write-back. In the same way ``F`` and ``G`` both
hold in every cycle ``u`` in which the hangover counter is above zero, which
is from the cycle the first erased word of an asperity is in S9 to the cycle
the last one is. The erased words give no preamble error and no
decision-directed error, because their lanes are 0 with ``fe_erase`` set on
``fe_*`` and -128 on ``eq_*``.

A decision-directed error of a sector arrives long after its word left S2.
The last errors of a sector therefore come after the write-back and are
discarded, and the SEQ check keeps errors of one sector out of the next.

Write-back
----------

In the cycle ``u`` in which the EOS word is in S2, the record below is
formed, and it is presented with ``wb_valid`` high for one cycle in ``u + 1``.
The next sector commits ``n - 1`` cycles after ``wb_valid``, where ``n`` is
the number of cycles the read gate stayed low (at least 16 in the reference
format), so a sector in the same zone starts from this record when
``wrc_regs`` has stored it by then.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``wb_seq``
     - SEQ latched at the commit
   * - ``wb_vga``
     - ``sat(round(G(u), 10), 0, 127)``
   * - ``wb_offset``
     - ``o = sat(round(F(u), 10), -64, 63)``
   * - ``wb_dc_fine``
     - ``sat(F(u) - 1024 * o, -32768, 32767)``

Committing the record again gives back the same ``F`` unless ``wb_dc_fine``
saturated.

Configuration fields
--------------------

Zone fields are sampled from the zone of the sector (``sector_zone`` at the
SOS), ``asym`` when the SOS word is in S11 and the others when it is in S2.
Each ``zone_<field>`` port holds the four zones side by side, zone 0 in the
least significant bits. Global fields are read every cycle.

.. list-table::
   :header-rows: 1

   * - field
     - width
     - signed
     - scope
     - reset
     - written back
     - meaning
   * - ``vga_init``
     - 7
     - no
     - zone
     - 64
     - yes (``wb_vga``)
     - VGA code at the sector start
   * - ``offset_init``
     - 7
     - yes
     - zone
     - 0
     - yes (``wb_offset``)
     - offset code at the sector start
   * - ``dc_fine``
     - 16
     - yes
     - zone
     - 0
     - yes (``wb_dc_fine``)
     - digital DC beyond the offset code, quarter LSB with ten fraction bits
   * - ``asym``
     - 8
     - yes
     - zone
     - 0
     - no
     - asymmetry coefficient ``a / 2^15``
   * - ``agc_ref``
     - 16
     - no
     - zone
     - 16384
     - no
     - preamble power target ``4 A^2`` (``A`` = 64 quarter LSB by default)
   * - ``dc_pre_shift``
     - 5
     - no
     - zone
     - 6
     - no
     - preamble DC gain shift
   * - ``dc_dd_shift``
     - 5
     - no
     - zone
     - 9
     - no
     - decision-directed DC gain shift
   * - ``agc_pre_shift``
     - 5
     - no
     - zone
     - 14
     - no
     - preamble AGC gain shift
   * - ``agc_dd_shift``
     - 5
     - no
     - zone
     - 10
     - no
     - decision-directed AGC gain shift
   * - ``pre_words``
     - 8
     - no
     - global
     - 20
     - no
     - words from the SOS that use the preamble errors
   * - ``dc_freeze``
     - 1
     - no
     - global
     - 0
     - no
     - hold ``F``
   * - ``agc_freeze``
     - 1
     - no
     - global
     - 0
     - no
     - hold ``G``
   * - ``ta_en``
     - 1
     - no
     - global
     - 0
     - no
     - thermal-asperity detection on
   * - ``ta_threshold``
     - 9
     - no
     - global
     - 448
     - no
     - baseline threshold, sum of 16 ADC codes
   * - ``ta_hangover``
     - 10
     - no
     - global
     - 64
     - no
     - words erased after the last detection

The default preamble shifts give a loop gain of about 1/16 for the DC
(``4 * 2^-6`` per word at eight cycles of delay) and about 1/23 for the AGC at
the reference amplitude (``dP/dG`` is ``P * ln 2 / 16`` per code).

Status events
-------------

.. list-table::
   :header-rows: 1

   * - event
     - pulse
   * - ``evt_adc_gap``
     - in the cycle a word with ``adc_valid`` low and ``read_gate`` high is in
       S1
   * - ``evt_ta``
     - in the cycle the hangover counter rises from 0, so once for each
       asperity, when its first erased word is in S9

Reset
-----

Reset clears every valid, marker and event output, the sequence counter, the
sector fields, the loop states as listed above, the offset code history,
``a``, the word sums of the asperity detector and its hangover counter. The
AFE codes are 64 and 0 from the cycle after the first clock edge with
``rst_n`` low, and the offset code history counts as 0. The first word
accepted after the release is the one on ``adc_data`` in the first cycle with
``rst_n`` high, and it leaves in S13 13 cycles later.
