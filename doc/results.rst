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
the front end, timing recovery, aligner, equalizer, framer, detector bank and
NP-SOVA engine step by step and cycle by cycle, with every rounding,
truncation, saturation and lookup table removed. The ZPS angles come from
``atan2`` instead of the CORDIC, the interpolation phase is not truncated to
1/256 sample and the SOVA metrics and reliabilities are real numbers. The AFE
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
   * - other fields
     - reset values, adaptation and write-back off
   * - AFE scale
     - 24 ADC LSB per saturation level, so that VGA code 64 is close to the
       AGC target
   * - codewords
     - 36,864 bits unless stated, 64-bit gaps, tags 0 up
   * - seeds
     - channel 11 (accuracy), 21 to 36 (acquisition) and 31 (slips),
       Verilator initial state 7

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
   * - first-pass raw BER
     - within 0.25 dB SNR of the double model at BER 1e-3
     - BER 1e-3 at 18.438 dB, model at 18.435 dB, gap 0.002 dB (2.03 x 10^6 bits a point)
     - ``target-ber``
     - met
   * - LLR mutual information
     - within 0.01 bit/bit of the double model at that point
     - 0.9809 against 0.9817 at 18.435 dB, gap 0.0007 bit/bit
     - ``target-ber``
     - met
   * - acquisition
     - rms timing error below 4% of T over preamble bits 80 to 95, any phase,
       up to 0.3% offset
     - 0.071 T at 18 dB (worst run 0.129 T), 0.037 T at 24 dB (worst run 0.067 T)
     - ``target-acquisition``
     - not met
   * - cycle slips
     - none in 200 sectors at +0.3% and -0.3% with 36,864-bit codewords
     - 3,518 and 1,689 slip events at 18 dB, 398 and 217 at 20 dB (+0.3% and -0.3%)
     - ``target-slip``
     - not met
   * - ADC-to-LLR latency
     - at most 700 cycles
     - at most 352 cycles
     - ``target-ber``, ``test-det_top_llr``
     - met
   * - replay within 1.8 sector times
     - one-iteration replay under continuous reading
     - not measured, replay is not built
     -
     - not measured

BER sweep
---------

The raw BER counts the sign of every LLR of every complete packet against the
written bits (a negative LLR decides bit 1). The SNR at BER 1e-3 is found by
linear interpolation of log10(BER) between the two sweep points that bracket
it. The mutual information is the plug-in estimate from the joint histogram of
bit and LLR: the 63 integer LLR values for the RTL, 2,048 bins over plus or
minus 40 nats for the model. With that many bins the estimate of the model
reads up to about 0.001 bit/bit high (measured on Gaussian LLRs in
``test-det_metrics``), which works against the RTL in the comparison.

.. list-table:: target-ber, seed 11, 55 codewords a point
   :header-rows: 1

   * - SNR (dB)
     - RTL raw BER
     - model raw BER
     - RTL MI (bit/bit)
     - model MI (bit/bit)
   * - 17
     - 4.82e-2
     - 3.94e-2
     - 0.7347
     - 0.7768
   * - 18
     - 1.92e-2
     - 1.91e-2
     - 0.8728
     - 0.8763
   * - 18.5
     - 6.57e-4
     - 6.45e-4
     - 0.9970
     - 0.9973
   * - 19
     - 3.53e-4
     - 3.45e-4
     - 0.9985
     - 0.9986
   * - 20
     - 7.50e-5
     - 7.25e-5
     - 0.9997
     - 0.9998

At 18 dB and below the BER of both is set by cycle slips of the tracking loop
rather than by the detector. A slipped codeword loses about half of its bits
from the slip on. Because the model slips in the same way, the 0.25 dB
comparison still holds, but the BER curve of the data path as specified is
steep between 18 and 18.5 dB, and the crossing at 1e-3 depends on where the
slips begin.

Acquisition and slips
---------------------

The interpolation instants are read from ``tr_index`` and ``tr_mu`` inside
``wrc_top``, and the true time of each instant is the channel's time of the
sample position it names. The timing error of an instant is its time minus
the nearest bit centre. The acquisition figure is the rms over the instants
nearest preamble bits 80 to 95, from 16 initial phases at -0.3%, 0 and +0.3%
offset, four sectors each. A cycle slip is counted when an instant after
preamble bit 96 lands on any bit other than the one after the previous
instant's bit.

.. list-table:: target-acquisition, 16 phases and four sectors for each offset
   :header-rows: 1

   * - offset
     - rms at 18 dB (T)
     - worst run at 18 dB (T)
     - rms at 24 dB (T)
     - worst run at 24 dB (T)
   * - -0.3%
     - 0.075
     - 0.129
     - 0.040
     - 0.067
   * - 0
     - 0.069
     - 0.104
     - 0.036
     - 0.053
   * - +0.3%
     - 0.068
     - 0.098
     - 0.036
     - 0.053

The double-precision model gives 0.092 T at 18 dB over twelve of the same
conditions and 0.041 to 0.071 T at 24 dB and -0.3% for phases 0.5 to 0.625,
so the acquisition loop of the timing chapter with its default gains, and not
its fixed-point form, misses the target. The 24 dB runs used
``SNR=24 OUT=build/det/targets_24``.

.. list-table:: target-slip, 200 sectors of 36,864 bits, seed 31
   :header-rows: 1

   * - SNR (dB)
     - offset
     - slip events
     - raw BER
     - tracking rms error (T)
   * - 18
     - +0.3%
     - 3,518
     - 6.5e-2
     - 0.100
   * - 18
     - -0.3%
     - 1,689
     - 5.8e-2
     - 0.070
   * - 20
     - +0.3%
     - 398
     - 1.0e-2
     - 0.038
   * - 20
     - -0.3%
     - 217
     - 7.9e-3
     - 0.033

The 20 dB runs used ``SNR=20 OUT=build/det/targets_20``. No sector missed its
sync mark in any slip run.

Latency
-------

The latency of a bit runs from the first ADC cycle that delivers a sample
inside the bit's cell to the cycle in which its LLR beat is first presented on
``m_axis_llr``, with a sink that is always ready. The detector bank's share,
from the ``fr_*`` word to the beat, is at most 209 cycles in every run, which
is the figure of its chapter.

What was not run
----------------

The replay target needs the replay path, which is not built. The
requirements give no SNR for the acquisition and slip targets, so they were
run at 18 dB, next to the BER 1e-3 point, and again at 24 dB and 20 dB. The
BER, mutual information and slip figures use one seed each, and no run used
the adaptation of the equalizer or the noise statistics, which are not built
either.
