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
     - BER 1e-3 at 18.178 dB, model at 18.169 dB, gap 0.008 dB (2.03 x 10^6 bits a point)
     - ``target-ber``
     - met
   * - LLR mutual information
     - within 0.01 bit/bit of the double model at that point
     - 0.9953 against 0.9956 at 18.169 dB, gap 0.0003 bit/bit
     - ``target-ber``
     - met
   * - acquisition
     - rms timing error below 4% of T over preamble bits 80 to 95, any phase,
       up to 0.3% offset
     - 0.071 T at 18 dB (worst run 0.128 T), 0.037 T at 24 dB (worst run 0.065 T)
     - ``target-acquisition``
     - not met
   * - cycle slips
     - none in 200 sectors at +0.3% and -0.3% with 36,864-bit codewords
     - none at 20 dB, 12,980 and 287 slip events at 18.5 dB, 16,910 and 515
       at 18 dB (+0.3% and -0.3%)
     - ``target-slip``
     - met at 20 dB, not met at 18.5 dB
   * - ADC-to-LLR latency
     - at most 700 cycles
     - at most 332 cycles
     - ``target-ber``, ``test-det_top_llr``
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
``test-det_metrics``), which works against the RTL in the comparison.

.. list-table:: target-ber, seed 11, 55 codewords a point
   :header-rows: 1

   * - SNR (dB)
     - RTL raw BER
     - model raw BER
     - RTL MI (bit/bit)
     - model MI (bit/bit)
   * - 17
     - 3.63e-3
     - 3.55e-3
     - 0.9844
     - 0.9851
   * - 18
     - 1.26e-3
     - 1.25e-3
     - 0.9945
     - 0.9948
   * - 18.5
     - 6.55e-4
     - 6.50e-4
     - 0.9970
     - 0.9973
   * - 19
     - 3.45e-4
     - 3.52e-4
     - 0.9985
     - 0.9986
   * - 20
     - 7.64e-5
     - 7.64e-5
     - 0.9997
     - 0.9998

The sweep runs without frequency offset. With the tracking gains at their
reset values no codeword of the sweep slips, so the BER is set by the
detector at every point. A slip costs about half of the codeword's bits from
the slip on, so at offsets where slips remain (see below) the BER of a single
run depends mostly on where the slips fall.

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
     - 0.128
     - 0.040
     - 0.065
   * - 0
     - 0.069
     - 0.103
     - 0.036
     - 0.052
   * - +0.3%
     - 0.068
     - 0.097
     - 0.037
     - 0.056

The double-precision model (``double_main`` on the same 48 conditions) gives
0.071 T at 18 dB (worst run 0.130 T) and 0.037 T at 24 dB (worst run
0.065 T), so the acquisition loop of the timing chapter, and not its
fixed-point form, misses the target. No setting of the acquisition fields
meets it in the model. A search over 768 combinations of ``freq_preset``,
``freq_refine``, ``zps_skip``, ``acq_comp``, ``acq_kp1``, ``acq_kp2``,
``acq_ki2`` and ``acq_gear`` at 18 dB found at best 0.062 T (worst run
0.106 T), and the same settings give 0.043 T (worst run 0.070 T) at 24 dB,
which is worse than the reset values there. The acquisition fields therefore
keep their reset values. The error falls with the noise (0.021 T at 30 dB and
0.014 T at 40 dB in the model) and is set mainly by the noise of the
frequency estimate of the zero-phase start, which the loop must still correct
in the last steps of the preamble. The 24 dB runs used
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
     - 16,910
     - 3.0e-1
     - 0.218
   * - 18
     - -0.3%
     - 515
     - 1.1e-2
     - 0.043
   * - 18.5
     - +0.3%
     - 12,980
     - 2.4e-1
     - 0.192
   * - 18.5
     - -0.3%
     - 287
     - 7.2e-3
     - 0.035
   * - 20
     - +0.3%
     - 0
     - 4.5e-4
     - 0.026
   * - 20
     - -0.3%
     - 0
     - 4.3e-4
     - 0.024

The runs used ``SNR=20 OUT=build/det/targets_20``,
``SNR=18.5 OUT=build/det/targets_185`` and ``SNR=18 OUT=build/det/targets_18``.
No sector missed its sync mark in any slip run. At 18.5 dB and 18 dB and
+0.3% the loop lost lock in a large share of the sectors, and the aligner
overflow and abort status bits were raised.

The tracking gains were chosen on the double-precision model at 18, 18.5 and
20 dB. With the earlier reset values (``{8, 10}``, ``{8, 12}``, ``{8, 16}``,
``{8, 19}``) the RTL counted 398 and 217 slip events at 20 dB and 3,518 and
1,689 at 18 dB, so the new values are worse at 18 dB and +0.3% and better in
the other three measured cases. Over both offsets the model counts no slip
event at 20 dB with the new values (1,372 with the earlier ones), and 300 at
18.5 dB (5,004 with the earlier ones). Raising both first-gear gains removes
the slips at 20 dB, but raising only the integral gain does not (``{8, 10}``
with ``{8, 15}`` gives 2,000 to 4,000 slip events in the model at 20 dB), and
with a first-gear proportional gain of ``{8, 8}`` the loop loses lock in
almost every sector at 18 dB.
``trk_gear`` values of 128, 1,024, 2,048 and 4,095 all slip more at 18.5 dB
than the reset value of 512, and none of the combinations tried slipped less
than the reset values at 18.5 dB, so the slip target is met only from about
20 dB on with the loop as specified.

The margin to oscillation is small. The timing unit testbench, whose tracking
stand-in has a fixed 40-cycle delay from ``tr_*`` to ``eq_*`` and a target
with ``g1 = g2 = 0``, slips at 20 dB with the reset first-gear gain
``{8, 9}`` and with every first-gear proportional gain tried above
``{12, 10}``. Its ``timing_slip`` run still sets the earlier gains itself.

Latency
-------

The latency of a bit runs from the first ADC cycle that delivers a sample
inside the bit's cell to the cycle in which its LLR beat is first presented on
``m_axis_llr``, with a sink that is always ready. The detector bank's share,
from the ``fr_*`` word to the beat, is at most 209 cycles in every run, which
is the figure of its chapter.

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

The whole of ``wrc_top`` could not be synthesized at once here. The flow
gives every instance its own copy of its module, so the four engines are
mapped four times, and a run of the whole design was stopped after 88
minutes, still in technology mapping before ABC, on a machine shared with
other jobs (load average about 20 on 8 cores). ``make synth`` therefore
synthesizes the units separately from the same config and SDC:
``wrc_sova_engine`` once, ``wrc_detector_bank`` with the engine as a black
box, and every other unit of ``wrc_top``, which itself holds only wiring.
The unit ports carry the delays of the top-level SDC, which budgets a path
between units more tightly than the design needs, so the table also gives the
worst path between registers inside each unit.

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

The detector bank and the whole engine did not finish in this run, because
of the machine load. A run of the whole
engine reached ABC for the last of its modules after 88 minutes and was then
stopped, so the cells of each engine and of its branch-metric and ACS units
are not measured yet. The run of the bank stops when the flow reads its
netlist, because the black-box instance of the engine keeps its parameters,
which the netlist reader of OpenROAD and OpenSTA rejects, so ``make synth``
fails at that step until the bank is synthesized with its engines.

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

The new runners have not been timed on an idle machine, so the CI time on 8
and on 2 cores is not measured yet. The commands that measure it are
``/usr/bin/time -v bash .ci/run`` and ``taskset -c 0,1 /usr/bin/time -v bash
.ci/run`` on a clean clone. The only runs so far were made on a machine shared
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

The requirements give no SNR for the acquisition and slip targets, so the
acquisition was run at 18 dB, next to the BER 1e-3 point, and at 24 dB, and
the slips at 18.5 dB and 20 dB. The BER, mutual information and slip figures
use one seed each, and no run used the adaptation of the equalizer, which is
not built either.
