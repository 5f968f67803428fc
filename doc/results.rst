Measured results
================

The targets of the requirements are measured on ``wrc_top`` in Verilator and
on a double-precision C model of the same algorithms. Both run on the same
channel: tanh transitions at PW50/T = 1.0, half of the noise power from
transition jitter and half white, with the SNR defined in the verification
document (Verification, Signal to noise ratio). Every figure below names the
make target that measured it. The targets are not part of ``make test``.

Set-up
------

The double-precision model (``dv/model/double_*.c``) follows the chapters of
the front end, timing recovery, equalizer, aligner, framer, detector bank and
NP-SOVA engine step by step and cycle by cycle, with every rounding,
truncation, saturation and lookup table removed. The preamble angles come
from ``atan2`` instead of the CORDIC, the interpolation phase is not
truncated to 1/256 sample, the tracking error is divided by the target's
``Sg`` instead of the table, the LMS keeps its taps and target as real
numbers and the SOVA metrics and reliabilities are real numbers. The AFE
interface stays as it is: both sides quantize to 6-bit ADC codes and drive
7-bit VGA and offset codes, each through its own loops.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - equalizer taps (tap 0 to 15)
     - 0 1 -1 5 -7 6 35 -222 540 305 24 -32 9 -2 1 -1
   * - GPR target
     - g1 = 54, g2 = 18 (six fraction bits)
   * - timing, front end and framer fields
     - reset values (first-read fit on, learned frequency clear, tracking
       gains of the timing chapter)
   * - adaptation
     - as stated for each run: fixed taps, or the LMS on taps and target
       (EQ_CTRL 3) without the equalizer write-back, from the designed taps or
       from adapted taps detuned by 30 % (taps 7, 8 and 9 keep their designed
       values)
   * - AFE scale
     - 24 ADC LSB per saturation level, so that VGA code 64 is close to the
       AGC target
   * - codewords
     - 36,864 bits unless stated, 64-bit gaps, tags 0 up, all in zone 0
   * - seeds
     - channel 11 (accuracy), 1000 to 1231 (acquisition, one a condition), 31
       (slips) and 41 to 56 (noise-free acquisition), Verilator initial
       state 7

The taps and target are a least-squares fit to the channel sampled at the
bit centres with the noise of 18 dB (``dv/model/double_design.c``), scaled to
the 64-quarter-LSB preamble amplitude that the AGC keeps. They are written to
staging bank 0 and copied with ZONE_UPDATE before the first sector, and the
same values are used by the model at every SNR.

Results
-------

.. list-table::
   :header-rows: 1

   * - target
     - specification
     - measured
     - make target
     - status
   * - first-pass raw BER, fixed taps
     - within 0.25 dB SNR of the double model at BER 1e-3
     - BER 1e-3 at 18.182 dB, model at 18.174 dB, gap 0.008 dB (2.03 x 10^6 bits a point)
     - ``target-ber``
     - met
   * - first-pass raw BER, LMS from the zone's taps
     - within 0.25 dB SNR of the double model at BER 1e-3
     - BER 1e-3 at 18.210 dB, model at 18.205 dB, gap 0.005 dB
       (two points, 18 and 18.5 dB, 2.03 x 10^6 bits each)
     - ``target-ber-lms``
     - met
   * - first-pass raw BER, LMS from taps detuned by 30 % in every sector
     - within 0.25 dB SNR of the double model at BER 1e-3
     - BER 1e-3 at 18.229 dB, model at 18.226 dB, gap 0.003 dB
       (two points, 18 and 18.5 dB, 2.03 x 10^6 bits each)
     - ``target-ber-detuned SNRS="18 18.5"``
     - met
   * - LLR mutual information
     - within 0.01 bit/bit of the double model at that point
     - fixed taps: 0.9954 against 0.9957 at 18.174 dB; LMS: 0.9954 against
       0.9957; detuned start: 0.9954 against 0.9957
     - ``target-ber``, ``target-ber-lms``, ``target-ber-detuned``
     - met
   * - acquisition, first read
     - rms timing error below 4% of T over preamble bits 80 to 95, any phase,
       up to 0.3% offset, every one of 48 conditions over 20 sectors
     - worst condition 0.0533 T at 18.2 dB (zero offset, phase 0/16), 8 of
       48 conditions at or above 0.04 T, model 0.0537 T and 8; worst
       condition 0.0281 T at 24 dB
     - ``target-acquisition-all``
     - not met at 18.2 dB; met at 24 dB
   * - acquisition, learned frequency
     - as above
     - worst condition 0.0305 T at 18.2 dB (-0.3%, phase 8/16), model
       0.0314 T; 0.0169 T at 24 dB
     - ``target-acquisition-all``
     - met at 18.2 dB and 24 dB
   * - cycle slips, learned frequency
     - none in 200 sectors at +0.3% and -0.3% with 36,864-bit codewords
     - none at +0.3% and none at -0.3% in 200 sectors at 18.2 dB with the
       LMS running, every sector found
     - ``target-slip-lms``
     - met
   * - cycle slips, every sector a first read
     - as above
     - 8 slip events in one of 200 sectors at -0.3%, none at +0.3% (one
       sector of 200 without sync) on the merged timing change; before it
       403 events in one of 100 sectors at -0.3%
     - ``target-slip-first-read SECTORS=200``
     - not met at -0.3%
   * - design-review R4, equalizer write-back on
     - 200 sectors with the LMS and write-back on, main tap and sampling
       phase within the equalizer chapter's bounds, no slip
     - no slip and every sector found at +0.3% and -0.3%; the taps' 2T phase
       delay moved at most 0.052 sample (bound 0.1), sector mean timing
       error -0.039 to -0.014 T (bound 0.1 T)
     - ``target-r4-wb``
     - met
   * - ADC-to-LLR latency
     - at most 700 cycles
     - at most 373 cycles (fixed taps), 347 cycles (LMS runs of the final
       revision)
     - ``target-ber``, ``target-ber-lms``, ``test-det_top_llr``
     - met
   * - first-pass raw BER with noise statistics
     - within 0.25 dB SNR of the double model at BER 1e-3
     - BER 1e-3 at 17.247 dB, model at 17.237 dB, gap 0.010 dB, over five
       points (17.440 and 17.421 dB over the four points of one run);
       2.03 x 10^6 bits a point after 12 codewords of adaptation, design
       with the per-zone gears
     - ``target-ns-ber``, ``target-ns-ber SNRS="17.25"``
     - met
   * - noise statistics from far-off predictors
     - within the noise-statistics chapter's tolerance from the 39th sector,
       every beat equal to the detector model
     - within from the 39th sector with the reset gears, 0 of 423,936 LLR
       and decision beats differ
     - ``target-ns-converge-far``
     - met
   * - replay within 1.8 sector times
     - one-iteration replay under continuous reading, at most 16,718 cycles
       in the reference format
     - at most 15,948 cycles (mean 15,709) over 8 replays
     - ``target-replay``, ``test-top_replay_time``
     - met

BER sweep
---------

The raw BER counts the sign of every LLR of every complete packet against the
written bits (a negative LLR decides bit 1). The SNR at BER 1e-3 is found by
linear interpolation of log10(BER) between the two sweep points that bracket
it. The mutual information is the plug-in estimate from the joint histogram of
bit and LLR: the 63 integer LLR values for the RTL, 2,048 bins over plus or
minus 40 nats for the model. With that many bins the estimate of the model
reads up to about 0.001 bit/bit high (measured on Gaussian LLRs in
``test-det_metrics``), which works against the RTL in the comparison. Every
LLR beat of these runs equals the detector model fed with the design's own
``fr_*`` stream.

.. list-table:: target-ber, fixed taps, seed 11, 55 codewords a point
   :header-rows: 1

   * - SNR (dB)
     - RTL raw BER
     - model raw BER
     - RTL MI (bit/bit)
     - model MI (bit/bit)
   * - 17
     - 3.01e-2
     - 2.13e-2
     - 0.8163
     - 0.8648
   * - 18
     - 1.25e-3
     - 1.24e-3
     - 0.9945
     - 0.9948
   * - 18.5
     - 6.73e-4
     - 6.64e-4
     - 0.9970
     - 0.9973
   * - 19
     - 3.53e-4
     - 3.48e-4
     - 0.9984
     - 0.9987
   * - 20
     - 7.99e-5
     - 7.30e-5
     - 0.9997
     - 0.9998

The sweep runs without frequency offset, and every sector is a first read
because the timing write-back is off. At 17 dB the tracking loop loses lock:
the RTL counts 345 slip events in the 55 sectors and the model 339, so the
BER there is set by the slips. From 18 dB on no sector slips, and the BER is
set by the detector.

.. list-table:: target-ber-lms, LMS on taps and target from the programmed taps in every sector, seed 11, 55 codewords a point, final revision
   :header-rows: 1

   * - SNR (dB)
     - RTL raw BER
     - model raw BER
     - RTL MI (bit/bit)
     - model MI (bit/bit)
   * - 18
     - 1.22e-3
     - 1.27e-3
     - 0.9947
     - 0.9947
   * - 18.5
     - 6.67e-4
     - 6.65e-4
     - 0.9970
     - 0.9972

The LMS runs cover only the two points that bracket BER 1e-3, because the
full sweep did not fit the time left; no sector lost sync or slipped. The
BER 1e-3 point is at 18.164 dB for the RTL and 18.186 dB for the model,
against 18.182 dB and 18.174 dB with fixed taps, so the adaptation from the
designed taps neither gains nor loses measurably at this point.


Acquisition
-----------

The interpolation instants are read from ``tr_index`` and ``tr_mu`` inside
``wrc_top``, and the true time of each instant is the channel's time of the
sample position it names. The timing error of an instant is its time minus
the nearest bit centre. A condition is an offset, an initial phase at
preamble bit 0 and a kind of read, and its figure is the rms over the
instants nearest preamble bits 80 to 95 of at least 20 sectors of 512 bits,
each starting at the condition's phase, with the LMS on taps and target
(Verification, Acquisition and slip targets). The target is met when every
condition is below 0.04 T. The worst single sector is the largest rms of one
sector over its 16 instants, for information.

.. list-table:: target-acquisition-all on the merged timing change, 96 conditions a point, RTL (double-precision model)
   :header-rows: 1

   * - SNR
     - worst condition, first read
     - worst condition, learned frequency
     - conditions at or above 0.04 T
     - rms of all first reads
     - rms of all learned
     - worst single sector
   * - 18.2 dB
     - 0.0533 (0.0537), zero offset, phase 0/16
     - 0.0305 (0.0314), -0.3%, phase 8/16
     - 8 (8), all first reads, seven of them at zero offset
     - 0.0331 (0.0331)
     - 0.0216 (0.0215)
     - 0.126 (0.128), first read at +0.3%, phase 15/16
   * - 24 dB
     - 0.0281 (0.0284), zero offset, phase 7/16
     - 0.0169 (0.0166), +0.3%, phase 10/16 (model -0.3%, phase 8/16)
     - 0 (0)
     - 0.0176 (0.0175)
     - 0.0121 (0.0118)
     - 0.061 (0.063), first read at +0.3%, phase 15/16

The RTL and the model agree condition by condition to within a few
thousandths of ``T``. The target is met from a learned frequency at both
points, and on first reads only at 24 dB. At 18.2 dB the first reads miss it
in 8 of the 48 first-read conditions (zero offset at phases 0, 6, 7, 11, 12,
13 and 15 of 16, and +0.3% at phase 15, from 0.0406 T to 0.0533 T), so the
zero-offset fit is the weakest case. Before the timing change the same 8
conditions missed, and every condition's figure was within 0.0025 T of the
one above (worst 0.0532 T at 18.2 dB). The first-read conditions moved by at
most 0.0007 T, as the timing chapter expects, because the first tracking correction of a first
read lands after preamble bit 95. The learned-frequency conditions move a
little, because the first sector of each run, a first read, now writes back
a slightly different word.
The 384 runs took 245 s with two jobs on a loaded machine, and the whole make
target 262 s.

Without noise (``make test-spath_r14_noise_free``, 16 phases at -0.3 %, 0
and +0.3 %, three 512-bit sectors each, first read and learned frequency) the
timing error at preamble bit 80 is at most 0.0195 T, against the timing
chapter's bound of 0.04 T.

Slips
-----

A cycle slip is counted when an instant after preamble bit 96 lands on any
bit other than the one after the previous instant's bit. The slip runs read
200 sectors of 36,864 bits with the LMS on taps and target, seed 31, both
offsets at once. With the timing write-back on (``target-slip-lms``) every
sector after the first starts from a learned frequency. With it off
(``target-slip-first-read``) every sector is a first read and fits its
frequency from the preamble. ``target-slip-17db`` repeats both at 17 dB.

.. list-table:: slip runs on the merged timing change, seed 31
   :header-rows: 1

   * - run
     - SNR
     - offset
     - sectors
     - slip events (sectors)
     - sectors found
     - raw BER
   * - ``target-slip-lms``
     - 18.2 dB
     - +0.3%
     - 200
     - 0
     - 200
     - 3.03e-3
   * - ``target-slip-lms``
     - 18.2 dB
     - -0.3%
     - 200
     - 0
     - 200
     - 2.93e-3
   * - ``target-slip-first-read SECTORS=200``
     - 18.2 dB
     - +0.3%
     - 200
     - 0
     - 199
     - 3.03e-3
   * - ``target-slip-first-read SECTORS=200``
     - 18.2 dB
     - -0.3%
     - 200
     - 8 (1)
     - 200
     - 2.95e-3
   * - ``target-slip-17db``, first reads
     - 17 dB
     - +0.3%
     - 200
     - 0
     - 199
     - 8.19e-3
   * - ``target-slip-17db``, first reads
     - 17 dB
     - -0.3%
     - 200
     - 454 (1)
     - 198
     - 1.06e-2
   * - ``target-slip-17db``, learned frequency
     - 17 dB
     - +0.3%
     - 200
     - 0
     - 199
     - 8.15e-3
   * - ``target-slip-17db``, learned frequency
     - 17 dB
     - -0.3%
     - 200
     - 0
     - 198
     - 8.09e-3

Before the timing change the first-read run at 18.2 dB was made over 100
sectors a point and counted 403 slip events in sector 40 at -0.3 % and none
at +0.3 %, and the double-precision model 789 events in 2 of 200 sectors at
-0.3 %. On the merged change one sector still slips at -0.3 %, with 8 events
instead of 403, so it falls back into step after a short slip. At +0.3 % no
sector slips, but one sector of 200 did not find its sync mark, which the
first-read run had not shown before over 100 sectors. The run was made with
``+verbose=0``, so the slipping and the missed sector are not named in its
log. The requirement of no cycle slip in 200 sectors is met from a learned
frequency at both offsets and still missed on first reads at -0.3 %, as the
timing chapter expects for this seed (Pull-in on a first read).

At 17 dB, below the BER 1e-3 point, the first reads slip in one sector at
-0.3 % (454 events) and in none at +0.3 %, with two and one sectors without
sync. Before the timing change the same run counted 860 events in 3 sectors
at -0.3 % and 9 events in one sector at +0.3 %, with two and one sectors
without sync (raw BER 1.55e-2 and 1.06e-2).
From a learned frequency no sector slips at 17 dB at either offset. The
whole ``make target-slip-17db`` took 1,087 s with two jobs.
At plus or minus 0.3 % the raw BER is about three times that at zero offset.
The BER target is measured at zero offset only.

Adaptation
----------

The LMS adapts 13 taps (taps 7, 8 and 9 held) and the target with the reset
step shifts. The adapted taps leak towards zero by ``W >>> tap_shift`` in
every applied update, and the target adapts only along ``g1 - g2``, keeping
``g1 + g2`` at its committed sum (equalizer chapter, Adaptation). Every LLR
beat of the adapted runs with ``+e2e=1`` equals the bit-exact model run from
the channel alone.

Without those two constraints, with the equalizer write-back on, the automatic
gain control and the LMS disagreed on the output gain: with the cursor held,
the LMS shrank the output through the other taps, the AGC raised the VGA code
in answer, and both walked off together. Over 200 sectors at +0.3 % in the
bit-exact model, tap 10 went from 24 to -338, the VGA code from 72 to 83 and
the sector mean sampling phase to -0.14 T, and 38 sectors lost sync. The
target walked too. A constraint that held the signed sum of the adapted taps
through one dependent tap was tried first and withdrawn, because its sum
ratcheted whenever a tap changed sign and the double model still drifted.

``make target-r4-wb`` reads 200 sectors of one zone at each of +0.3 % and
-0.3 % at 18.2 dB with the LMS, the equalizer write-back and the timing
write-back on, reads the live taps and target over APB after every sector,
and fails on any slip, any sector without sync, a move of the taps' phase
delay at the 2T frequency of more than 0.1 sample, or a sector mean timing
error beyond 0.1 T (the equalizer chapter's bounds).

.. list-table:: target-r4-wb, 200 sectors of 36,864 bits a point at 18.2 dB
   :header-rows: 1

   * - offset
     - slips
     - sectors without sync
     - raw BER
     - largest move of the 2T phase delay
     - sector mean timing error
   * - +0.3%
     - 0
     - 0
     - 3.07e-3
     - 0.052 sample
     - -0.039 to -0.014 T
   * - -0.3%
     - 0
     - 0
     - 2.99e-3
     - 0.050 sample
     - -0.038 to -0.019 T

A run with ``E2E=1`` compared 3,400 live-bank reads and 1,843,200 LLR beats
an offset with the models and found them equal. The double model over the
same sectors moves the phase delay by 0.053 sample and keeps the sector mean
timing error within -0.042 to -0.013 T. The leakage costs about 0.05 dB at
the BER 1e-3 point without write-back (18.210 dB against 18.164 dB before),
and with the write-back on the zone settles about 2 % higher in error power.
``target-ber-detuned`` starts every sector from taps detuned by 30 %, and the
LMS reaches the fixed-tap BER within each sector.

Latency
-------

The latency of a bit runs from the first ADC cycle that delivers a sample
inside the bit's cell to the cycle in which its LLR beat is first presented on
``m_axis_llr``, with a sink that is always ready. The detector bank's share,
from the ``fr_*`` word to the beat, is at most 209 cycles in every run, which
is the figure of its chapter. The equalizer now sits ahead of the aligner and
the timing unit's delay line grew from 12 to 24 words, so the front of the
path is longer than before.

Noise statistics and asperities
-------------------------------

``make target-ns-ber`` runs ``wrc_top`` with noise write-back on (CTRL.WB_NS,
reset NS_CTRL) and off, and the double-precision model with and without its
noise statistics, at each SNR of the sweep. Each point has 67 codewords of
36,864 bits on seed 11, and the first 12 are left out of the BER so that the
zone has adapted. The double-precision model estimates the predictors and
variances of each pattern by least squares from the decisions of every
earlier codeword (``dv/model/noise_double.c``) and uses them as real numbers.
The accuracy target of the requirements is applied to the adapted pair. The
figures below come from ``make target-ns-ber SNRS="16.5 17 17.5 18"`` and
``make target-ns-ber SNRS="17.25"``, both run with the processes held to two
cores.

.. list-table:: target-ns-ber, seed 11, 55 codewords a point after 12, design with the per-zone gears
   :header-rows: 1

   * - SNR (dB)
     - RTL raw BER, noise statistics on
     - RTL raw BER, off
     - model raw BER, noise statistics on
     - model raw BER, off
   * - 16.5
     - 2.89e-2
     - 3.21e-2
     - 2.89e-2
     - 3.20e-2
   * - 17
     - 2.80e-2
     - 3.02e-2
     - 1.90e-2
     - 2.13e-2
   * - 17.25
     - 9.67e-4
     - 2.94e-3
     - 8.45e-4
     - 2.85e-3
   * - 17.5
     - 6.34e-4
     - 2.21e-3
     - 5.77e-4
     - 2.15e-3
   * - 18
     - 2.91e-4
     - 1.25e-3
     - 3.08e-4
     - 1.22e-3

``make target-ns-ber SNRS="16.5 17 17.5 18"`` puts BER 1e-3 at 17.440 dB for
the RTL with the noise statistics and at 17.421 dB for the double-precision
model, 0.019 dB apart. At 16.5 dB and 17 dB the tracking loop slips on both
sides (352 slip events at 17 dB in the RTL runs, 341 in three sectors in the
model), and the slips set the BER of those points, so that crossing is
interpolated between a point set by slips and one set by the detector. The
point at 17.25 dB was then run alone (``make target-ns-ber SNRS="17.25"``,
which by itself brackets nothing and so ends with FAIL), and the script's
interpolation over all five points gives 17.247 dB for the RTL and 17.237 dB
for the model, 0.010 dB apart. The accuracy target is met with adaptation
either way. At 17.25 dB the RTL counted 10 slip events and the model none.
Without the noise statistics neither side reaches 1e-3 within the sweep.
``target-ber`` puts that point at 18.18 dB, so the adaptation gains about
0.9 dB. The double model, which has no gears, slips 341 times at 17 dB with
and without its noise estimate, and the RTL slips 352 times with the noise
write-back off, so the slips do not come from the gears. An earlier revision
measured 17.095 dB against 17.057 dB with no slip at 17 dB. Which change
since then moved the slips to 17 dB was not investigated.

``make target-ta-ber`` runs ``wrc_top`` on 55 codewords of 36,864 bits at
18.5 dB (seed 13), with one asperity in every codeword from the second on
(2.5 saturation levels, rise 3 bits, decay 150 bits, at a codeword bit drawn
from the seed), once with detection off and once with it on (TA_CTRL reset
fields with EN set), and once without asperities. The first codeword is left
out.

.. list-table:: target-ta-ber, seed 13, codewords 2 to 55
   :header-rows: 1

   * - channel and setting
     - raw BER
     - LLR mutual information (bit/bit)
   * - no asperities
     - 6.34e-4
     - 0.9972
   * - asperities, detection off
     - 1.28e-2
     - 0.9069
   * - asperities, detection on
     - 5.79e-3
     - 0.9867

Detection lowers the BER of the channel with asperities from 1.28e-2 to
5.79e-3 and raises the mutual information from 0.9069 to 0.9867 bit/bit,
against 6.34e-4 and 0.9972 without asperities. The requirements set no
target for this loss. With detection on, sector 48 found no sync mark, so
that BER counts 53 codewords. The asperity of sector 47 starts at codeword
bit 36,732, 132 bits before the codeword ends and about 260 bits before the
preamble of sector 48, so the detection and its hangover of 64 words reach
that preamble. The cause was read from a verbose rerun of the same command
and not traced further in the design. Every sector was found in the other two runs,
and the timing loop counted 3 cycle slips with detection off and none in the
other two runs. The runs leave the noise write-back off, so the noise statistics
do not change their LLRs. They were made on the design before the per-zone
noise gears, whose front end, timing unit, equalizer and detector are those
of the final revision. An earlier revision, before the noise statistics read
their samples back and before the engine's output pick was corrected,
measured 6.46e-4, 2.15e-2 and 5.81e-3 (0.9972, 0.8585 and 0.9867 bit/bit).
The cause of the lower BER with detection off was not investigated. The LLR
mutual information with the noise statistics was not compared with the
model.

``make target-ta-threshold`` measures on the bit-exact sample-path model,
without the design, which asperities the detector finds at its reset
threshold of 448 on the reference channel at 18.2 dB. The front-end chapter
(Thermal-asperity detection) gives the sweep.

.. list-table:: target-ta-threshold, seeds 11 and 12, 504 asperities of each amplitude and sign
   :header-rows: 1

   * - figure
     - value
   * - largest baseline of data (50 sectors of 36,864 bits)
     - 380, a window with 15 equal bits of 16 while the VGA code was 70
   * - largest baseline over a run of 13 or more equal bits
     - 354
   * - smallest amplitude with every asperity detected
     - 2.2 saturation levels positive, 2.15 negative
   * - amplitude with half of the asperities detected
     - 1.65 positive, 1.55 negative
   * - detections without an asperity
     - none

``make target-ns-converge-far`` starts zone 1 from predictors far from
where they settle and reads 46 sectors of 36,864 bits at 18.2 dB with the
reset gears (5 coarse records at step 4, then step 2). On the design with
the per-zone gears every record from the 39th sector on is within 8
predictor and 2 variance codes of the run's settled values, as the
noise-statistics chapter states (the worst from the 39th on is 7.0
predictor codes), the 22nd sector slips and its record is withheld, and all
423,936 LLR beats and decision beats and all 431,891 noise-statistics
fields equal the models. Before the engine's correction three LLR beats
differed.

``make test-top_ns_converge`` runs the start from ``p1 = p2 = 0`` of the
same chapter and still misses its figure by one sector on that design: the
record of the 20th sector is 13.6 predictor codes from the settled values
and every record from the 21st on is within the tolerance, while the design
and the model agree on every record. It stays in the known-issues list.

Synthesis and timing
--------------------

``make synth`` runs the synthesis of the OpenROAD flow on ASAP7 (Yosys with
the slang front end, RVT cells, the fake SRAM and register-file macros from
the platform) and then OpenSTA on the synthesized netlist with the
slow-corner libraries (``syn/config.mk``, ``syn/wrc_top.sdc``,
``syn/timing.tcl``). The SDC sets the 1,739 ps clock and separate maximum
and minimum input and output delays on every port (520 ps and 50 ps on
inputs, 520 ps and -20 ps on outputs). It holds no exception. Before
placement the reset is one unbuffered net with a fanout in the tens of
thousands, so the timing script leaves the paths from ``rst_n`` out and
times every data pin. ``syn/report.py`` turns the netlists and reports into
the summary in ``<build>/syn/summary.txt`` and fails when a netlist or a
report is missing or cannot be parsed.

The slang front end gives every instance its own copy of its module, so a
run of the whole design maps the four engines four times. ``make synth``
therefore synthesizes the units of ``wrc_top`` separately from the same
config and SDC, one flow run at a time: ``wrc_sova_engine`` once,
``wrc_detector_bank`` with its engines as black boxes, and every other unit.
``syn/black_boxes.tcl`` drops the parameters that a black-box instance keeps
from its RTL module, because the netlist readers of OpenROAD and OpenSTA
reject them. The timing script links each black box from the netlist of its
own run, so the bank is timed with its four engines. OpenROAD has no master
for a black box, so a run with black boxes stops at the netlist and leaves
out the flow's database step. A last run
(``wrc_top_linked``) synthesizes ``wrc_top`` with every unit as a black box
and times the whole design from the linked unit netlists, which includes the
paths between units. No logic is optimized across a unit boundary in this
method. The unit ports carry the delays of the top-level SDC, which budgets a
path between units more tightly than the design needs, so the table also
gives the worst path between registers inside each unit. Every flow run is
limited to 14 GB of virtual memory and 150 minutes (``SYN_MEMORY_LIMIT``,
``SYN_TIME_LIMIT``), and a run that reaches either limit fails.

``make synth-top`` synthesizes the whole of ``wrc_top`` in one flow run. The
engine enters it as a black box, and ``syn/black_boxes.tcl`` reads the engine
once for the four lanes, so the run maps one engine module that the four
lanes share.

.. list-table:: make synth on the final revision, slow corner, slack in ps
   :header-rows: 1

   * - run
     - standard cells
     - macros
     - worst slack
     - worst slack between registers
     - failing endpoints
     - worst hold slack
   * - ``wrc_frontend``
     - 10,745
     - 0
     - 141.2
     - 498.0
     - 0
     - 35.9
   * - ``wrc_timing``
     - 74,523
     - 0
     - 175.3
     - 251.2
     - 0
     - 71.9
   * - ``wrc_equalizer``
     - 98,790
     - 0
     - 364.5
     - 364.5
     - 0
     - 65.5
   * - ``wrc_aligner``
     - 21,296
     - 0
     - 626.8
     - 1,042.1
     - 0
     - 35.9
   * - ``wrc_framer``
     - 8,341
     - 0
     - 612.4
     - 713.7
     - 0
     - 71.9
   * - ``wrc_sample_buffer``
     - 10,818
     - 14
     - 228.3
     - 817.2
     - 0
     - 62.2
   * - ``wrc_ext_in``
     - 2,076
     - 3
     - 416.6
     - 1,016.3
     - 0
     - 40.1
   * - ``wrc_regs``
     - 45,256
     - 0
     - 453.8
     - 931.7
     - 0
     - 65.7
   * - ``wrc_noise_stats``
     - 76,530
     - 6
     - 69.1
     - 69.1
     - 0
     - 35.9
   * - ``wrc_sova_engine``
     - 216,555
     - 0
     - 332.8
     - 332.8
     - 0
     - 35.9
   * - ``wrc_detector_bank`` (four engines linked)
     - 922,469
     - 49
     - 162.7
     - 162.7
     - 0
     - 55.7
   * - ``wrc_top_linked`` (whole design)
     - 1,265,902
     - 72
     - 69.1
     - 69.1
     - 0
     - 47.9

Every unit and the linked whole design meet 1,739 ps before placement, and
no path fails. The tightest unit is the noise statistics, whose worst path
(69.1 ps of slack) runs inside the bit-noise unit ``u_bits``, from
``used_reg`` to ``term_sum_reg``. The same path had 90.8 ps in the run on the
revision before the read-back. Next come the timing
unit (175.3 ps overall, from the ``fe_valid`` port into the tracking
accumulator, and 251.2 ps between registers, from ``tr_count_reg`` into the
acquisition loop error) and the engine's
branch-metric unit (332.8 ps, ``u_bm`` between its product and prediction
registers). The worst path of the front end (141.2 ps) starts at the
``zone_asym`` port, which carries the 520 ps input delay of the SDC and is
driven from a register of the live zone bank in ``wrc_top``.

.. list-table:: cells of the larger submodules
   :header-rows: 1

   * - unit
     - submodule
     - standard cells
   * - ``wrc_sova_engine``
     - ``u_survivor`` (register exchange)
     - 114,840
   * - ``wrc_sova_engine``
     - ``u_bm`` (branch metrics)
     - 71,780
   * - ``wrc_sova_engine``
     - ``u_acs``
     - 24,852
   * - ``wrc_equalizer``
     - ``u_fir``
     - 63,627
   * - ``wrc_equalizer``
     - ``u_lms``
     - 22,619
   * - ``wrc_noise_stats``
     - ``u_bits``
     - 40,794
   * - ``wrc_noise_stats``
     - ``u_update``
     - 18,873
   * - ``wrc_regs``
     - ``u_zones``
     - 39,278
   * - ``wrc_timing``
     - each of five ``wrc_farrow_lane``
     - 6,248

The macros of the whole design are 14 ``fakeram7_256x256`` for the sample
buffer, 36 ``fakeregfile_128x64`` (three for each engine's input store, 16
for the reassembler's buffers and 8 for the 1,024-beat line FIFO), 13
``fakeregfile_32x46`` for the table pool, 6 ``fakeregfile_32x46`` for the
noise statistics' sector descriptors and 3 ``fakeregfile_64x64`` for the
prior ring, 72 in all. The table pool holds its 16 sets as 32 words of 576 bits
and reads a set in two halves within a window start, which halved it from
26 to 13 macros (``make synth-wrc_table_pool SYN_UNITS=wrc_table_pool``:
3,330.8 instead of 4,071.3 square microns, 16,417 instead of 14,450 cells,
312.0 ps of slack). A deeper, narrower array (three ``fakeregfile_128x64``)
would need the next set fetched before the grant into a copy in every
engine, 4,608 flip-flops that cost more area than the macros save. The noise
statistics read their samples back from the sample buffer and no longer keep
a ring of 32,768 bits (eight ``fakeregfile_128x64``).

The units above were synthesized on the final revision, except the front
end, aligner, framer and sample buffer, whose RTL did not change after their
runs on the revision before this one. The timing unit was synthesized again
(``make synth-wrc_timing``) after its estimator gave the sums their own
arctangent and its loop filter took the compensation shift carried with each
cycle. The iteration of that arctangent, a variable shift of the 18-bit
``X`` and ``Y`` and an add in one step, meets 1,739 ps. Its slowest
endpoint, ``centre_x_reg``, has 296.2 ps of slack, on a path that starts at
``centre_iteration_reg``. Yosys took 7.5 minutes of the run under a load
average of about 14. The engine took 17 minutes on a quiet machine. An
earlier run of it under a load of 40 to 50 took 66 minutes, and one before
that was stopped after 88 minutes. ``make synth-top`` was stopped after 100
minutes in ABC at module 27 of 64, with the engine's three largest modules
still ahead, so the whole design has not been synthesized in one flow run.
Its memory stayed at 2.1 GB.

The extrinsic input, the sample buffer, the register block and the noise
statistics changed after that run (a sector start that wins in its own cycle,
line overflows named by the sector's take, noise records dropped when their
SEQ is taken again and a commit two cycles after the SOS word) and were
synthesized again on the final revision, one flow run each, while a layout
ran beside them. The detector bank was synthesized again after its scheduling
change (``make synth-wrc_detector_bank``, its engines linked from the
engine's netlist of the run above). Every one meets 1,739 ps before
placement.

.. list-table:: make synth of the changed units on the final revision, slow corner, slack in ps
   :header-rows: 1

   * - run
     - standard cells
     - macros
     - worst slack
     - worst slack between registers
     - failing endpoints
     - worst hold slack
   * - ``wrc_ext_in``
     - 2,057
     - 3
     - 383.3
     - 955.6
     - 0
     - 40.1
   * - ``wrc_sample_buffer``
     - 10,900
     - 14
     - 179.6
     - 690.4
     - 0
     - 62.2
   * - ``wrc_regs``
     - 48,183
     - 0
     - 424.7
     - 915.5
     - 0
     - 63.4
   * - ``wrc_noise_stats``
     - 78,520
     - 6
     - 209.0
     - 209.0
     - 0
     - 35.9
   * - ``wrc_detector_bank`` (four engines linked)
     - 922,469
     - 49
     - 162.7
     - 162.7
     - 0
     - 55.7

The worst path of the noise statistics now runs inside ``u_bits`` from
``pattern_reg`` to ``product1_reg`` (209.0 ps), because the path from
``used_reg`` to ``term_sum_reg`` that had 69.1 ps is cut. The worst path of
the sample buffer runs from its ``rb_slot`` input to the macro inputs
(179.6 ps, against 228.3 ps before), and that of the extrinsic input from
``slot_state`` to ``lock_valid`` (383.3 ps).

The detector bank was synthesized again after its scheduling changed for
rule 1 (Detector bank, Window loading and scheduling), with the engine
synthesized again from its unchanged RTL for the link (216,555 cells, 332.8
ps, as before). The worst path of the detector bank runs inside the window loader, from ``next_data_end_reg`` through the
window's beat count, the scheduler's room check and target into the loader's
``slot_commit`` register (162.7 ps, 34 levels). The first run of the bank
after its scheduling change failed with -551.5 ps and 347 failing endpoints
(total -110,682 ps). Its worst path ran from the pairs-left subtraction of a
lane through the scheduler's choice of the queued target and the loader's
placement into the replay unit's dispatch and stream registers, and two
smaller groups ended in the loader's slot registers (about -220 ps) and the
scheduler's queued flags (-90 ps). Each lane now registers its pairs left,
the scheduler compares the lanes' counts pairwise, and the replay unit holds
its dispatch in a cycle in which a line window is due instead of waiting for
the placement target.

The figures come from the targets that ``make synth`` runs, started one by
one (``make synth-<unit>``, then ``make synth-wrc_detector_bank``, ``make
synth-wrc_top_linked`` and ``make synth-summary``), five units at a time.

A plain ``make synth`` was then run on the final revision from a clean
clone, every unit and the linked whole design in one command, while layouts
shared the machine. It passed in 51 minutes, with no failing path, and its
summary now fails on one. The linked whole design met with 162.7 ps of
worst slack, on the detector bank's path through its window loader and
scheduler.

.. list-table:: plain make synth on the final revision, slow corner, slack in ps
   :header-rows: 1

   * - run
     - standard cells
     - macros
     - worst slack
     - worst slack between registers
     - failing endpoints
     - worst hold slack
   * - ``wrc_frontend``
     - 10,745
     - 0
     - 141.2
     - 498.0
     - 0
     - 35.9
   * - ``wrc_timing``
     - 74,523
     - 0
     - 175.3
     - 251.2
     - 0
     - 71.9
   * - ``wrc_equalizer``
     - 98,790
     - 0
     - 364.5
     - 364.5
     - 0
     - 65.5
   * - ``wrc_aligner``
     - 21,296
     - 0
     - 626.8
     - 1042.1
     - 0
     - 35.9
   * - ``wrc_framer``
     - 8,341
     - 0
     - 612.4
     - 713.7
     - 0
     - 71.9
   * - ``wrc_sample_buffer``
     - 10,900
     - 14
     - 179.6
     - 690.4
     - 0
     - 62.2
   * - ``wrc_ext_in``
     - 2,057
     - 3
     - 383.3
     - 955.6
     - 0
     - 40.1
   * - ``wrc_regs``
     - 48,183
     - 0
     - 424.7
     - 915.5
     - 0
     - 63.4
   * - ``wrc_noise_stats``
     - 78,520
     - 6
     - 209.0
     - 209.0
     - 0
     - 35.9
   * - ``wrc_sova_engine``
     - 216,555
     - 0
     - 332.8
     - 332.8
     - 0
     - 35.9
   * - ``wrc_detector_bank``
     - 922,469
     - 49
     - 162.7
     - 162.7
     - 0
     - 55.7
   * - ``wrc_top_linked``
     - 1,275,824
     - 72
     - 162.7
     - 162.7
     - 0
     - 47.8

The size parameters that the layout added to the equalizer's filter and the
survivor unit default to the shipped sizes, and Yosys elaborates both
modules at their defaults to the same netlist as before the change.

Layout
------

``make pnr`` lays out every module of ``wrc_top`` in the stock OpenROAD flow
on ASAP7, from the ``syn/config.mk`` and ``syn/wrc_top.sdc`` that ``make
synth`` uses, through floorplan (45 % utilization unless a run sets its
own), macro placement (2 um halo), placement (density 0.60), clock tree,
global and detailed routing and the final report with extracted parasitics.
``syn/pnr_signoff.tcl`` then times each routed database at the WC and BC
corners, and ``syn/report.py --layout`` writes ``<build>/pnr/summary.txt``.
The pass criteria, the handling of the reset and the way the runs cover the
design are given in the verification document (Layout and gate-level
checks).

A unit of up to about 40,000 cells is laid out whole. The larger units
(``wrc_timing``, ``wrc_equalizer``, ``wrc_regs``, ``wrc_noise_stats``,
``wrc_sova_engine``, ``wrc_detector_bank`` and its lanes, and ``wrc_top``)
are laid out unit by unit: each submodule in a run of its own, and the
parent's own logic in a run that cuts those submodules out. The
branch-metric unit (``BIT_LANES`` 1), the equalizer's filter (``LANES`` 2 of
5 output lanes) and the survivor unit (``SPAN`` 12 of 48 exchange entries)
have no submodules and are laid out at a reduced size set by a parameter of
their RTL whose default is the shipped size. The reduced sizes keep every
stage and width and drop repeated copies, which also lowers the fanout of the
nets that the copies share (the filter's taps drive two lanes instead of
five, the survivor's selects eight entries instead of 44), so their timing
is an estimate of the full unit's, not a bound. The detector bank's window
loader, scheduler and replay output unit are laid out with the bank's own
logic, because the loader's placement runs through the scheduler and back
into the loader within one cycle, and two port budgets of 520 ps on that
path do not fit the period (the scheduler laid out alone failed with
-51.2 ps at WC from ``place_beats`` to ``target_half``). In the bank's run
the path is timed from register to register and has 51.3 ps of slack at WC.

``wrc_top`` has no logic of its own: with its ten units cut out and the
ports that only pass a signal from one unit to another removed, its
synthesis holds no cell (``make pnr-no-logic``, part of ``make pnr``). The
cut runs remove such pass-through ports for the same reason. Before that
change the bank's run had 10,756 pins, of which 9,934 only passed between
its lanes, table pool, reassembler, line FIFO and replay unit, and its
detailed routing still had four violations in the pin rows after 28 iterations, when the run was ended by the machine running out of memory.

The table gives every run of ``make pnr`` on the final revision. The runs
were started with ``make pnr-<run>`` from copies of the final layout scripts,
several at a time with one to four threads each, beside CI and a plain ``make
synth``, and the summary was read with ``make pnr-summary`` over their work
folder. The reassembler's run was made stage by stage with its committed
settings, and its sign-off with ``make pnr-signoff-wrc_reassembler``. Runs
whose state reads "not run" were not run on this revision, for lack of
machine time, and the state of an unfinished run is the last stage it
completed.

.. list-table:: make pnr, slack in ps from the sign-off, on RTL equal to the final revision's unless the row says otherwise
   :header-rows: 1

   * - run
     - size
     - cells after synthesis
     - cells after layout
     - macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - result
   * - ``wrc_noise_stats_bits``
     - whole
     - 40,892
     - 46,685
     - 0
     - 16.0
     - 52.0
     - 671.2
     - 23.1
     - passed, every net routed, no DRC violation
   * - ``wrc_timing_dd``
     - whole
     - 5,853
     - 5,664
     - 0
     - 158.4
     - 8.7
     - 740.9
     - 21.6
     - passed, every net routed, no DRC violation
   * - ``wrc_sova_bm_lane``
     - BIT_LANES=1
     - 37,989
     - -
     - -
     - -
     - -
     - -
     - -
     - clock tree and global routing passed with no violation; detailed routing ended twice for lack of memory
   * - ``wrc_sample_buffer``
     - whole
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - missed after four attempts, see below; not run with the committed settings on this revision
   * - ``wrc_farrow_lane``
     - whole
     - 6,248
     - 6,685
     - 0
     - 100.8
     - 22.8
     - 700.5
     - 33.4
     - passed, every net routed, no DRC violation
   * - ``wrc_timing_loop``
     - whole
     - 5,092
     - 5,271
     - 0
     - 58.1
     - 12.6
     - 684.7
     - 24.4
     - passed, every net routed, no DRC violation
   * - ``wrc_nco``
     - whole
     - 2,857
     - 2,794
     - 0
     - 320.2
     - 13.5
     - 595.1
     - 29.3
     - passed, every net routed, no DRC violation
   * - ``wrc_farrow_coef``
     - whole
     - 8,350
     - 8,133
     - 0
     - 294.6
     - 24.4
     - 815.2
     - 25.4
     - passed, every net routed, no DRC violation
   * - ``wrc_timing_zps``
     - whole
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - started on the RTL with the split window near the end of the session and not finished; passed on the estimator before it with 152.0 ps WC setup
   * - ``wrc_frontend``
     - whole
     - 10,964
     - 11,410
     - 0
     - 168.6
     - 24.2
     - 739.7
     - 23.7
     - passed, every net routed, no DRC violation, on the RTL with the code step marker
   * - ``wrc_framer``
     - whole
     - 8,341
     - 8,296
     - 0
     - 443.0
     - 21.8
     - 864.8
     - 22.2
     - passed, every net routed, no DRC violation
   * - ``wrc_aligner``
     - whole
     - 21,296
     - 21,035
     - 0
     - 579.3
     - 65.8
     - 992.1
     - 37.0
     - passed, every net routed, no DRC violation
   * - ``wrc_ext_in``
     - whole
     - 2,057
     - 2,746
     - 3
     - 288.6
     - 12.2
     - 514.5
     - 2.5
     - passed, every net routed, no DRC violation
   * - ``wrc_regs_zones``
     - whole
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - clock tree and global routing passed; detailed routing ended for lack of memory
   * - ``wrc_noise_stats_update``
     - whole
     - 19,085
     - 20,676
     - 0
     - 155.9
     - 29.8
     - 706.0
     - 22.4
     - passed, every net routed, no DRC violation
   * - ``wrc_sova_acs``
     - whole
     - 24,998
     - 28,545
     - 0
     - 378.6
     - 63.7
     - 938.8
     - 30.6
     - passed, every net routed, no DRC violation
   * - ``wrc_equalizer_lms``
     - whole
     - 22,692
     - 25,023
     - 0
     - 154.3
     - 48.7
     - 733.4
     - 27.5
     - passed, every net routed, no DRC violation
   * - ``wrc_equalizer_error``
     - whole
     - 7,679
     - 7,528
     - 0
     - 131.5
     - 16.9
     - 715.5
     - 24.5
     - passed, every net routed, no DRC violation
   * - ``wrc_table_pool``
     - whole
     - 16,356
     - -
     - -
     - -
     - -
     - -
     - -
     - third attempt: clock tree and global routing passed with no violation; detailed routing not finished
   * - ``wrc_reassembler``
     - ORDER_DEPTH=16
     - 9,452
     - 12,040
     - 16
     - 272.1
     - 48.1
     - 754.2
     - 5.2
     - passed, every net routed, no DRC violation
   * - ``wrc_llr_out``
     - whole
     - 1,447
     - 2,694
     - 8
     - 478.7
     - 76.3
     - 595.2
     - 30.4
     - passed, every net routed, no DRC violation
   * - ``wrc_detector_bank_replay``
     - whole
     - 13,398
     - 15,957
     - 0
     - 320.0
     - 21.3
     - 814.0
     - 16.8
     - passed, every net routed, no DRC violation
   * - ``wrc_equalizer_fir_part``
     - LANES=2 SIDE_W=62
     - 26,346
     - 26,651
     - 0
     - 149.4
     - 27.8
     - 742.5
     - 22.6
     - passed, every net routed, no DRC violation
   * - ``wrc_sova_survivor_part``
     - SPAN=12
     - 29,149
     - -
     - -
     - -
     - -
     - -
     - -
     - clock tree and global routing passed with no violation; detailed routing not finished
   * - ``wrc_detector_bank_control``
     - whole
     - 8,467
     - 9,112
     - 0
     - 51.3
     - 15.1
     - 484.4
     - 22.0
     - passed, every net routed, no DRC violation
   * - ``wrc_detector_bank_lane_glue``
     - whole
     - 1,768
     - 2,705
     - 3
     - 368.8
     - 11.1
     - 547.2
     - 4.1
     - passed, every net routed, no DRC violation
   * - ``wrc_sova_engine_glue``
     - whole
     - 5,073
     - -
     - -
     - -
     - -
     - -
     - -
     - missed after two attempts: hold repair stopped at the resizer's buffer limit in the clock tree step
   * - ``wrc_equalizer_glue``
     - whole
     - 4,860
     - 6,357
     - 0
     - 141.6
     - 9.5
     - 429.1
     - 19.7
     - passed, every net routed, no DRC violation
   * - ``wrc_timing_glue``
     - whole
     - 10,535
     - 11,927
     - 0
     - 196.6
     - 21.6
     - 446.3
     - 21.8
     - passed, every net routed, no DRC violation, on the RTL with the code step marker
   * - ``wrc_noise_stats_glue``
     - whole
     - 18,247
     - -
     - -
     - -
     - -
     - -
     - -
     - second attempt: clock tree and global routing passed with no violation; detailed routing not finished
   * - ``wrc_regs_glue``
     - whole
     - 6,889
     - 7,730
     - 0
     - 258.7
     - 8.6
     - 489.5
     - 18.1
     - passed, every net routed, no DRC violation

The worst setup path of the bank's own run is the loader's placement path
(``u_loader/next_data_end_reg`` to ``u_loader/slot_release_beats``, 51.3 ps
at WC), which the separate loader and scheduler runs had cut in two. The
worst hold slack of a passing run is 4.1 ps (the lane's own logic at BC), and
the reassembler's is 5.2 ps at BC. ``wrc_noise_stats_bits``, whose RTL and
settings did not change, gave the same figures as in its run on the previous
revision.

The front end (171.8 ps of WC setup and 21.2 ps of BC hold slack), the
framer (443.0 and 21.8 ps) and the aligner (579.3 and 37.0 ps) passed on an
earlier revision with the same RTL and settings and were not run on this
one, nor were the noise statistics' update unit and the equalizer's LMS and
error units, which have never been laid out. The runs that read "global
routing done" passed the clock tree step and global routing with no setup or
hold violation and did not finish detailed routing in the session: the
machine's 24 GB held about three detailed routers of this size at once, and
``wrc_sova_bm_lane`` (about 11 GB, twice), ``wrc_regs_zones`` (12.4 GB) and
the bank's first run were ended for lack of memory, while the others were
held back or ended to let the rest finish.

The clock tree is the limit of most runs. The SDC gives the inputs a
minimum delay of 50 ps with no clock latency, while the flow's clock tree
reaches the registers of a unit of 10,000 to 40,000 cells 200 to 330 ps
after the ``clk`` port at WC (five levels of ``BUFx24`` at about 45 ps each,
and a first stage of about 100 ps when the pin placer puts ``clk`` in a
corner). Every input bit that enters a register or a macro directly must
therefore carry about 150 to 280 ps of hold buffers. The flow's hold repair
inserts them in the clock-tree step, and stops with ``RSZ-0060`` when it has
added buffers for 20 % of the design's instances, a limit of the resizer that
was left as it is. The runs whose inputs feed registers directly have their
``clk`` pin placed at the middle of an edge (``syn/io_clock_pin.tcl`` or, for
the branch-metric unit, ``syn/pins_wrc_sova_bm_lane.tcl``), which cuts about
50 ps from the latency.

Runs that did not pass
~~~~~~~~~~~~~~~~~~~~~~

``wrc_sample_buffer`` (14 ``fakeram7_256x256``, 10,900 cells) did not pass
in four attempts. The first failed in the clock tree step, because the macro
placer had put a row of macros on the core edge (DPL-0036). The second
placed the macros by hand in two rows of seven (the committed
``syn/macro_place_sample_buffer.tcl``) and passed the clock tree step, but
the clock reached the slot registers 550 to 870 ps after the port in the
302 um die, and after global routing the worst setup slack was -303.1 ps at
WC (``u_slots/state_reg`` to ``unpin_mask``) and the worst hold slack
-290.3 ps (``snap_ok`` to ``u_slots/has_set_reg``). The latency came from
a trunk of about 130 um from the pin to the tree's root (about 240 ps), from
registers spread over every channel between the macros, and from the delay
buffers that the clock tree step puts ahead of the registers' tree to match
the far macro clock pins. The third and fourth attempts, on a branch that
was not merged, placed the macros in three rows of five above a 45 um band
of standard cells at the bottom edge, kept the registers in the band with a
soft blockage, put ``clk`` at the middle of the bottom edge and removed the
delay buffers. The registers' latency fell to 238 to 241 ps at WC, and after
the clock tree step, with placement parasitics, WC setup was +0.7 ps and WC
hold +3.5 ps, but BC hold was -38.7 ps at a macro's ``ce_in``, whose clock
arrives about 230 ps after the registers'. Global routing of that layout
did not converge (16 of 30 overflow iterations in 76 minutes, with about
4,000 long-wire buffers added for the macros' outputs), and a clean run of
the same settings failed detailed placement in the crowded band (DPL-0036).
The run's committed settings are those of the second attempt.

``wrc_sova_bm_lane`` (37,989 cells at ``BIT_LANES`` 1) failed in the clock
tree step of its first run: 1,322 input bits of the table and priors enter
registers directly, the worst hold slack was -243.5 ps, and the repair
stopped at the buffer limit after 8,081 hold buffers with -88.1 ps left.
The second run put ``clk`` at the middle of the left edge, built the tree of
``BUFx16f`` with clusters of 30 sinks within 15 um and repaired hold to a
10 ps margin (``PNR_VARS_wrc_sova_bm_lane``). The latency fell from 263 to
313 ps to 194 to 245 ps at WC, 5,838 hold buffers met hold, and after global
routing the run had +62.5 ps of setup and +24.8 ps of hold slack with no
violation. Its detailed routing needs about 11 GB and was ended twice for lack of
memory while other runs and CI shared the machine (after its second pass,
with 1,105 violations left, and again after 17 minutes), so the run has no
sign-off.

``wrc_sova_engine_glue``, the engine's own logic (5,073 cells: the data
pipe and the table registers that feed the branch-metric unit), has 1,280
input bits that enter registers directly and too few cells for their hold
buffers under the resizer's limit of 20 %. Both attempts stopped in the
clock tree step with ``RSZ-0060``, the first at -89.7 ps and the second,
with ``clk`` at the middle of an edge, at -76.6 ps of hold slack.

``wrc_regs_zones`` (40,390 cells) passed the clock tree step and global
routing, and its detailed routing was ended by the machine running out of
memory at 12.4 GB, 70 % through its first pass. It was not run again.

``wrc_table_pool`` (16,356 cells, 13 ``fakeregfile_32x46``) was run three
times. The first passed every check but one: after detailed routing the BC
hold slack was -2.7 ps at a macro's data input, after 3,754 hold buffers in
the clock-tree step. A hold margin of 25 ps in the second run needed more
buffers than the resizer's limit (``RSZ-0060`` at -32.8 ps). The third, with
``clk`` at the middle of an edge, needed 1,947 hold buffers and passed the
clock tree step and global routing with no setup or hold violation, and its
detailed routing had not finished when this revision was closed, because the
machine's memory was held by other runs. ``wrc_noise_stats_glue``, the noise
statistics' own logic with its estimator and six descriptor macros, stopped
at the resizer's limit in the clock-tree step of its first run (-152.6 ps of
hold slack at the bit unit's inputs), and with ``clk`` at the middle of an
edge its second run needed 3,387 hold buffers and passed the clock tree step
and global routing with no violation, and likewise did not finish detailed
routing in time.

Gate level
----------

``make gate`` was not run. It needs the netlists of ``make synth``, and none
were on the machine. The full ``make synth`` takes well over an hour of the
machine's heavy-job slot, which the layout held for the whole session. The
gate-level functional test with a short sector and a replay checked against
the model is not written, so only the four-state run from X exists as a
make target.

Test and CI run time
--------------------

``make test`` builds each shared simulation model once, at most two at a
time, and runs the tests in parallel, longest first. Verilated models are
compiled at ``-O1``, and the unit tests named in ``QUICK_BUILD_TESTS`` in the
Makefile at ``-O0``, because their simulation is short and their compile
long. Lint and elab run beside the tests. ``make mutants`` runs the rows in
parallel and starts first the rows that rebuild a shared model
(Verification, Running the tests).

.. list-table:: clean bash .ci/run on a fresh clone with an empty HOME, final code revision
   :header-rows: 1

   * - cores
     - wall time
     - make test (with lint and elab beside it)
     - make mutants
     - result
   * - 8
     - 625 s
     - 377 s, 2,504 s of CPU time in tests and models; 103 passed, 0 failed,
       1 listed known failure
     - 246 s; 66 rows: 49 killed, 15 equivalent, 2 waived
     - ``171 passed, 0 failed``
   * - 2 (``taskset -c 0,1``)
     - 2,029 s
     - 1,217 s, 2,298 s of CPU time in tests and models; 103 passed, 0 failed,
       1 listed known failure
     - about 810 s; the same verdicts
     - ``171 passed, 0 failed``

The 8-core run had the machine to itself apart from a synthesis run at
``nice 10`` on one to five cores (load average 1.2 at the start and 5.4 at
the end). The 2-core run was held to cores 0 and 1, and for its first three
minutes a synthesis run at ``nice 10`` was held to the other six. The ten minutes that CI aims at
are met on 8 cores within about half a minute and missed on 2. Compiling the
simulation models still dominates: ``tb_top``, the detector's top-level
model and the bank model take about 300 s of CPU time each, and a mutant
whose change alters the generated root header recompiles nearly its whole
model, because every C++ file includes that header.

Before the compile changes, a clean run of the previous revision took 1,396
s on 8 idle cores, and on this machine shared with seven other jobs (load
average 9 to 54) 2,460 s on 8 cores and 2,865 s on 2.

Replay time
-----------

The replay time runs from the cycle in which the first beat of an extrinsic
packet is transferred on ``s_axis_ext`` to the cycle in which the last beat
of its replay packet is transferred on ``m_axis_rllr``. ``make
target-replay`` reads 16 sectors of 36,864 bits back to back (64-bit gaps,
zone 0, reference equalizer, 22 dB) and replays every other one once, as
soon as its line packet has left, with priors derived from its line LLRs.
The decoder model sends one beat a cycle and both LLR sinks are always
ready, which is the condition of the figure in the detector chapter (Replay
windows, Replay time). Every replay beat is compared with the model.

.. list-table::
   :header-rows: 1

   * - replays
     - worst
     - mean
     - limit
   * - 8, of which the first 7 ran while the line pass read without a pause
     - 15,948 cycles (1.72 sector times)
     - 15,709 cycles
     - 16,718 cycles (1.8 sector times)

The last replay ends after the last sector has been read and takes 14,276
cycles. The figures above are from the current scheduler, which queues a line
window behind the running window that ends first, grants the table port to
queued line windows first and dispatches a replay window only while another
engine stays a line candidate. The same figures, and 15,955 cycles in
``test-top_replay_time``, were measured again after the replay dispatch was
held in every cycle in which a line window is due. The revision before it
measured 15,870 cycles (mean 15,531, last replay 14,165), and the one before
that, in which a start
that followed another start in the next cycle did not yet wait one cycle for
the table port, 15,869 cycles (mean 15,556). ``test-top_replay_time`` repeats the measurement for one replay among
three sectors in ``make test`` and measured 15,955 cycles on the current
scheduler and 15,923 before. The packet's first
beat waits two cycles for its lookup, which the time from the first
presentation includes (at most 15,873 cycles). Replays were run one at a
time; a decoder that asks for the next replay before the previous one has
loaded adds the wait to its own figure.

What was not run
----------------

The fixed-tap BER sweep was made on the revision before the tracking error
moved one step later (a loop delay of 17 to 19 cycles instead of 18 to 20)
and before the equalizer's third held tap, which does not take part in runs
with fixed taps, and it was not repeated on the final revision. The RTL runs
with the LMS and from a detuned start cover only the two SNR points that
bracket BER 1e-3. ``target-ber-lms``, ``target-slip-lms`` and the first
``target-r4-wb`` run were made on the revision before the last change to the
equalizer, which moves only the event of the ``g2`` clamp onto a registered
path. ``target-r4-wb`` was repeated on the final revision with the same
figures. The detuned-start points were run with the target harness directly
(``SNRS="18 18.5"``), not through make. The first-read slip run covers 100
sectors a point, not 200. The requirements give no SNR for the acquisition
and slip targets, so both were run at 18.2 dB, the BER 1e-3 point of the
fixed-tap design, and the acquisition also at 24 dB. The BER, mutual
information and slip figures use one seed each. The runs of this list leave
the noise statistics off, and the noise-statistics figures have their own
section above.

The detector bank's scheduling changed after the synthesis and layout runs
above (placement behind the window that ends first, line space in beats, a
line order queue of 16 windows, the port order of queued windows and the
replay dispatch that keeps a line candidate). It adds about 370 flip-flops to
``wrc_detector_bank`` (line counts of 9 instead of 2 bits, the queued flags
and their order, the loader's beat counts and an order queue of 16 entries
instead of 8 for each context) and no macro. ``wrc_detector_bank`` was
synthesized again on it and meets (Synthesis and timing), and its layout
runs of the final revision are given under Layout.
