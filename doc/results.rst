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
     - channel 11 (accuracy), 21 to 36 (acquisition), 31 (slips) and 41 to
       56 (noise-free acquisition), Verilator initial state 7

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
     - BER 1e-3 at 18.164 dB, model at 18.186 dB, the RTL 0.022 dB better
       (two points, 18 and 18.5 dB, 2.03 x 10^6 bits each)
     - ``target-ber-lms``
     - met
   * - first-pass raw BER, LMS from detuned taps in every sector
     - within 0.25 dB SNR of the double model at BER 1e-3
     - not measured over 55 sectors; 9.8e-4 over three sectors at 18.2 dB
     - ``test-spath_lms_detuned``
     - not measured at the 2 x 10^6 bits a point
   * - LLR mutual information
     - within 0.01 bit/bit of the double model at that point
     - fixed taps: 0.9954 against 0.9957 at 18.174 dB, gap 0.0003 bit/bit;
       LMS: 0.9956 against 0.9956 at 18.186 dB, gap 0.0001 bit/bit
     - ``target-ber``, ``target-ber-lms``
     - met
   * - acquisition, first read
     - rms timing error below 4% of T over preamble bits 80 to 95, any phase,
       up to 0.3% offset
     - 0.0306 T at 18.2 dB (worst run 0.070 T), 0.0158 T at 24 dB (worst
       run 0.033 T); computed bound 0.041 T and 0.021 T
     - ``target-acquisition-all``
     - not met at 18.2 dB, where 8 of 48 single runs are above 0.04 T
       although the rms over all runs is below it; met at 24 dB
   * - acquisition, learned frequency
     - as above
     - 0.0268 T at 18.2 dB (worst run 0.049 T), 0.0145 T at 24 dB (worst
       run 0.026 T); computed bound 0.021 T and 0.011 T
     - ``target-acquisition-all``
     - not met at 18.2 dB, where 5 of 48 single runs are above 0.04 T
       although the rms over all runs is below it; met at 24 dB
   * - cycle slips
     - none in 200 sectors at +0.3% and -0.3% with 36,864-bit codewords
     - none at +0.3% and none at -0.3% in 200 sectors at 18.2 dB with the
       LMS running, every sector found
     - ``target-slip-lms``
     - met
   * - ADC-to-LLR latency
     - at most 700 cycles
     - at most 373 cycles (fixed taps), 378 cycles (slip runs of the final
       revision)
     - ``target-ber``, ``target-slip-lms``, ``test-det_top_llr``
     - met
   * - first-pass raw BER with noise statistics
     - within 0.25 dB SNR of the double model at BER 1e-3
     - BER 1e-3 at 17.095 dB, model at 17.057 dB, gap 0.038 dB (2.03 x 10^6
       bits a point after 12 codewords of adaptation)
     - ``target-ns-ber``
     - met
   * - replay within 1.8 sector times
     - one-iteration replay under continuous reading, at most 16,718 cycles
       in the reference format
     - at most 15,869 cycles (mean 15,556) over 8 replays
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
the nearest bit centre. The acquisition figure is the rms over the instants
nearest preamble bits 80 to 95. Each run reads four 512-bit sectors from one
of 16 initial phases at -0.3 %, 0 or +0.3 % with the timing write-back on
(CTRL.WB_TR). The first sector is a first read, which fits the frequency from
the preamble, and the other three start from the frequency that the previous
sector wrote back. The worst run is the largest rms of a single run over its
16 (first read) or 48 (learned frequency) instants. The 18.2 dB point is the
SNR at which the fixed-tap design reaches BER 1e-3.

.. list-table:: target-acquisition-all, rms timing error in T (worst single run)
   :header-rows: 1

   * - SNR
     - offset
     - first read, RTL
     - first read, model
     - learned frequency, RTL
     - learned frequency, model
   * - 18.2 dB
     - -0.3%
     - 0.0326 (0.070)
     - 0.0318
     - 0.0222 (0.034)
     - 0.0219
   * - 18.2 dB
     - 0
     - 0.0278 (0.065)
     - 0.0278
     - 0.0298 (0.048)
     - 0.0218
   * - 18.2 dB
     - +0.3%
     - 0.0311 (0.064)
     - 0.0315
     - 0.0277 (0.049)
     - 0.0257
   * - 24 dB
     - -0.3%
     - 0.0152 (0.033)
     - 0.0146
     - 0.0126 (0.016)
     - 0.0120
   * - 24 dB
     - 0
     - 0.0160 (0.033)
     - 0.0157
     - 0.0162 (0.025)
     - 0.0114
   * - 24 dB
     - +0.3%
     - 0.0163 (0.027)
     - 0.0166
     - 0.0144 (0.026)
     - 0.0137

The first reads agree with the model and stay below the timing chapter's
bound (0.041 T at 18.17 dB, 0.021 T at 24 dB). With a learned frequency both
the RTL and the model are above the chapter's bound (0.021 T and 0.011 T),
and the RTL is above the model at zero offset at 18.2 dB. The runs do not
show why. The figures over all runs meet the target at both points, but
single runs at 18.2 dB reach 0.070 T (first read) and 0.049 T (learned
frequency), so the target is not met from every initial phase at the BER
1e-3 point.

Without noise (``make test-spath_r14_noise_free``, 16 phases at -0.3 %, 0
and +0.3 %, three 512-bit sectors each, first read and learned frequency) the
timing error at preamble bit 80 is at most 0.0195 T, against the timing
chapter's bound of 0.04 T.

Slips
-----

A cycle slip is counted when an instant after preamble bit 96 lands on any
bit other than the one after the previous instant's bit. The slip runs read
200 sectors of 36,864 bits at 18.2 dB with the LMS on taps and target and the
timing write-back on (CTRL 2).

.. list-table:: target-slip-lms, 200 sectors of 36,864 bits at 18.2 dB, seed 31, final revision
   :header-rows: 1

   * - offset
     - slip events
     - sectors found
     - raw BER
     - tracking error, mean (T)
     - tracking error, rms (T)
   * - +0.3%
     - 0
     - 200
     - 2.99e-3
     - -0.016
     - 0.030
   * - -0.3%
     - 0
     - 200
     - 2.92e-3
     - -0.016
     - 0.030

At plus or minus 0.3 % the raw BER is about three times that at zero offset
(9.8e-4 in the three-sector runs of the same SNR). The BER target is measured
at zero offset only.

Adaptation
----------

The LMS adapts the taps (taps 7, 8 and 9 held) and the target with the reset
step shifts (14 and 13). As the equalizer chapter advises, the equalizer
write-back is off, so every sector starts from the zone's programmed taps.
Every LLR beat of the adapted runs with ``+e2e=1`` equals the bit-exact model
run from the channel alone.

.. list-table:: three sectors of 36,864 bits at 18.2 dB with the LMS on, current revision
   :header-rows: 1

   * - run
     - raw BER
     - tracking error, mean (T)
     - tracking error, rms (T)
     - slips
   * - every sector from taps detuned by 30 %, zero offset
       (``test-spath_lms_detuned``)
     - 9.8e-4
     - -0.009
     - 0.028
     - 0
   * - from the designed taps, +0.3 %, timing write-back on
       (``test-spath_slip_plus``)
     - 3.0e-3
     - -0.018
     - 0.031
     - 0

From taps detuned by 30 % the LMS reaches the fixed-tap BER within each
sector, which is what the detuned start asks for.

An earlier revision of the equalizer held only taps 7 and 8 with larger
steps. In the runs on it the instants settled about 0.10 T late once the taps
adapted (-0.025 T with the target alone), the BER at 18.2 dB doubled within a
sector, and with the equalizer write-back on the drift built up from sector
to sector until the loop slipped (8,404 slip events and 72 sectors without sync
in 200 sectors at +0.3 %). That led to the third held tap, the smaller steps
and the advice to leave the write-back off.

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
figures below come from ``make target-ns-ber SNRS="16.5 17 17.5 18"``.

.. list-table:: target-ns-ber, seed 11, 55 codewords a point after 12
   :header-rows: 1

   * - SNR (dB)
     - RTL raw BER, noise statistics on
     - RTL raw BER, off
     - model raw BER, noise statistics on
     - model raw BER, off
   * - 16.5
     - 1.96e-2
     - 2.30e-2
     - 1.96e-2
     - 2.30e-2
   * - 17
     - 1.13e-3
     - 3.61e-3
     - 1.08e-3
     - 3.55e-3
   * - 17.5
     - 5.89e-4
     - 2.17e-3
     - 5.69e-4
     - 2.16e-3
   * - 18
     - 2.96e-4
     - 1.26e-3
     - 2.91e-4
     - 1.23e-3


The RTL reaches BER 1e-3 at 17.095 dB with the noise statistics and the
double-precision model at 17.057 dB, 0.038 dB apart, so the accuracy target
is met with adaptation. Without the noise statistics neither side reaches
1e-3 within this sweep. ``target-ber`` puts that point at 18.18 dB, so the
adaptation gains about 1.1 dB. At 16.5 dB both sides slip (345 cycle slips
in the RTL run with adaptation), which sets that point.

``make target-ta-ber`` runs ``wrc_top`` on 55 codewords of 36,864 bits at
18.5 dB (seed 13), with one asperity in every codeword from the second on
(2.5 saturation levels, rise 3 bits, decay 150 bits, at a codeword bit drawn
from the seed), once with detection off and once with it on (TA_CTRL reset
fields with EN set), and once without asperities. The first codeword is left
out.

.. list-table:: target-ta-ber, seed 13, 54 codewords
   :header-rows: 1

   * - channel and setting
     - raw BER
     - LLR mutual information (bit/bit)
   * - no asperities
     - 6.46e-4
     - 0.9972
   * - asperities, detection off
     - 2.15e-2
     - 0.8585
   * - asperities, detection on
     - 5.81e-3
     - 0.9867

Detection lowers the BER of the channel with asperities from 2.15e-2 to
5.81e-3 and raises the mutual information from 0.8585 to 0.9867 bit/bit,
against 6.46e-4 and 0.9972 without asperities. The requirements set no
target for this loss. The LLR mutual information with the noise statistics
was not compared with the model, and ``make target-ns-converge-far`` is
described in the verification plan.

Synthesis and timing
--------------------

The synthesis runs below were made on the RTL before the reworked sample path
(equalizer ahead of the aligner, new timing loop), the replay path and the
noise statistics were merged. They were not repeated on the merged design, so
the figures of the front end, timing unit, equalizer, aligner, register block
and extrinsic input describe the earlier versions of those units, and the
sample buffer, the replay windows and the noise statistics have no figures.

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

.. list-table:: make synth, slow corner, slack in ps
   :header-rows: 1

   * - unit
     - standard cells
     - macros
     - worst slack
     - worst slack between registers
     - failing endpoints
     - worst hold slack
   * - ``wrc_frontend``
     - 11,797
     - 0
     - 2.0
     - 297.5
     - 0
     - 35.9
   * - ``wrc_aligner``
     - 20,419
     - 0
     - 646.6
     - 1,075.9
     - 0
     - 35.9
   * - ``wrc_framer``
     - 8,341
     - 0
     - 612.4
     - 713.7
     - 0
     - 71.9
   * - ``wrc_regs``
     - 41,941
     - 0
     - 508.4
     - 894.0
     - 0
     - 63.9
   * - ``wrc_ext_in``
     - 8
     - 0
     - 1,109.4
     - 1,557.6
     - 0
     - 61.6
   * - ``wrc_timing``
     - 66,632
     - 0
     - 237.1
     - 237.1
     - 0
     - 62.2
   * - ``wrc_equalizer``
     - 54,396
     - 0
     - 476.9
     - 476.9
     - 0
     - 64.2
   * - ``wrc_sova_survivor`` (one engine's register exchange, alone)
     - 114,547
     - 0
     - 395.9
     - 893.9
     - 0
     - 35.9
   * - ``wrc_detector_bank``, ``wrc_sova_engine``
     - not finished
     -
     -
     -
     -
     -

Every finished unit meets 1,739 ps before placement, and no path of them
fails. The worst slack of the front end (2.0 ps) is a path from the
``zone_agc_ref`` port, which carries the 520 ps input delay of the SDC. In
``wrc_top`` that port is driven straight from a register of the live zone
bank, and the worst path between registers of the front end has 297.5 ps of
slack. ``wrc_regs_zones`` holds 39,107 of the 41,941 cells of ``wrc_regs``.
``s_apb_pready``, ``s_apb_pslverr`` and ``irq`` leave ``wrc_regs`` straight
from flip-flops. The equalizer's FIR holds 51,003 of its 54,396 cells, and
the five Farrow lanes hold 6,248 cells each. The tightest unit is the timing
unit, whose worst path (237.1 ps of slack) runs from ``tr_count`` to the
proportional path of its loop.

The survivor unit of the engine, which holds the register exchange, was
synthesized alone from the same config and SDC (``DESIGN_NAME`` set to
``wrc_sova_survivor``). Every path of it meets the clock: the worst path
between its registers has 893.9 ps of slack, and the worst path overall
(395.9 ps) starts at the ``delta`` port, which in the engine is driven
straight from a register of the ACS. The earlier pre-placement miss of about
2 ps on two paths of the register exchange does not appear in this flow, so
no pipeline change was made to the engine, and its latency stays 37 cycles.
With 114,547 cells the survivor unit alone is large, and four engines hold
four of them.

An earlier run of the whole engine was stopped after 88 minutes in ABC, on
its last module. The engine holds no memory that the flow refuses and is not
flattened into the bank. Its run spends most of its time in ABC with the
flow's speed script on the branch-metric and survivor units, and with the
machine shared by other jobs the wall-clock time is several times the CPU
time.

The register-file macros are unchanged by this work. The coefficient table
pool stores 16 table sets of 1,152 bits in one ``wrc_ram_1r1w``, which maps
to 26 ``fakeregfile_32x46`` macros (2,143 square microns of macro area).
Read over several cycles from a narrower array, the same 18,432 bits fit 13
of the same macros as 32 words of 576 bits (two reads a set, 1,071 square
microns), five ``fakeregfile_64x64`` as 64 words of 288 bits (four reads,
1,147 square microns) or three ``fakeregfile_128x64`` as 128 words of 144
bits (eight reads, 826 square microns). The figures are the macro areas of
the platform's liberty files, the tiling that ``wrc_ram_1r1w`` chooses and no
synthesis run. The narrowing is not done, because the table pool, the window
loader and the scheduler that must fetch a set ahead of the window start
belong to the replay work, which is rewriting them.

Test and CI run time
--------------------

``make test`` builds each shared simulation model once and runs the tests in
parallel, and ``make mutants`` runs the rows in parallel with one compile job
each (Verification, Running the tests). A clean ``bash .ci/run`` with the
earlier serial runner took 24 minutes on an 8-core machine.

A clean ``bash .ci/run`` of the merged design, on a fresh clone with an empty
``HOME`` on an otherwise idle 8-core machine, took 1,396 s (23 minutes): lint
and elab, 90 tests in ``make test`` (89 passed and the listed known failure)
in about 15 minutes, and the 53 mutant rows in about 9. The ten minutes that
CI aims at are not met, and compiling the simulation models dominates. The
time on 2 cores is not measured. The command that measures it is ``taskset -c
0,1 /usr/bin/time -v bash .ci/run`` on a clean clone. The runs described next
were made before the merge, with the test runner alone, on a machine shared
with other jobs at a load average of 20 to 44 on 8 cores. There,
``make test TEST_JOBS=2 JOBS=2`` took about 75 minutes for its first 17 tests, and
two tests (``bank_detector`` and ``regs_unit``) reached the 1,800 s time-out
while still compiling. Both pass when run alone, and the top-level tests pass
on the shared model. That run ended with ``46 passed, 0 failed`` after 1 hour
47 minutes and used 2,647 s of CPU time (``/usr/bin/time -v``). The runner
script was edited while it ran, so bash ran its test list a second time for
16 tests whose models were already built, and the CPU figure is somewhat
high. It still puts the test run on an idle machine at no less than about 22
minutes on 2 cores and 5.5 minutes on 8, against the ten minutes that CI aims
at for the whole of ``.ci/run``. The whole mutant table was not run with the new
runner. Of the two rows tried, M14 reached its 1,200 s limit while compiling,
and M22 was killed by ``test-unit_aligner`` within three minutes. In that run ccache served 5 of the 19 compiles that it reached, because a change in
one module also changes the generated root header that most C++ files
include.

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
     - 15,869 cycles (1.71 sector times)
     - 15,556 cycles
     - 16,718 cycles (1.8 sector times)

The last replay ends after the last sector has been read and takes 14,165
cycles. ``test-top_replay_time`` repeats the measurement for one replay among
three sectors in ``make test`` and measured 15,923 cycles. The packet's first
beat waits two cycles for its lookup, which the time from the first
presentation includes (at most 15,872 cycles). Replays were run one at a
time; a decoder that asks for the next replay before the previous one has
loaded adds the wait to its own figure.

What was not run
----------------

The fixed-tap BER sweep was made on the revision before the tracking error
moved one step later (a loop delay of 17 to 19 cycles instead of 18 to 20)
and before the equalizer's third held tap, which does not take part in runs
with fixed taps, and it was not repeated on the final revision. The
acquisition and noise-free runs were repeated on it, and the figures above
are those, which differ from the earlier revision's by at most 0.001 T. The
RTL sweep with the LMS covers only the two SNR points that bracket BER 1e-3,
and the detuned start was measured over three sectors, not over 2 x 10^6
bits a point. The
requirements give no SNR for the acquisition and slip targets, so both were
run at 18.2 dB, the BER 1e-3 point of the fixed-tap design, and the
acquisition also at 24 dB. The BER, mutual information and slip figures use
one seed each. The runs of this list leave the noise statistics off, and
the noise-statistics figures have their own section above.
