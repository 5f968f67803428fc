Verification
============

The sample path is verified against a C reference model written from the
specification. The model generates the read-back signal of a perpendicular
recording channel, converts it in a model of the AFE and ADC, and runs a
bit-exact, cycle-by-cycle model of every sample-path unit. The SystemVerilog
testbench calls it over DPI. Expected values come from the model or from the
channel itself, never from the design.

Channel model
-------------

Time is counted in bit periods ``T``. Bit ``k`` is centred at time ``k`` and
has the NRZ level ``a[k] = +1`` for bit 1 and ``-1`` for bit 0. The
transition between bits ``k-1`` and ``k`` sits at ``k - 1/2 + j[k]``, where
the jitter ``j[k]`` is Gaussian with standard deviation ``sigma_j`` (in ``T``).
The noiseless read-back is

``r(t) = sum over k of a[k] * h(t - k)``, with
``h(t) = (s(t + 1/2) - s(t - 1/2)) / 2`` and
``s(t) = tanh(ln(3) * t / PW50)``,

so a long run reads as plus or minus 1 and the transition response ``s``
passes half its swing at ``t = PW50 / 2``. The reference channel has
``PW50 / T = 1.0``. The sum is formed over the transitions within 12 PW50 of
``t``, where the tanh tails are below ``10^-9``.

The signal that the AFE sees is

``x(t) = HP(r(t) + alpha * r(t)^2 + TA(t)) + W(t) + D + n(t)``

with the MR asymmetry ``alpha``, the thermal asperities ``TA``, an optional
one-pole AC coupling ``HP``, a sinusoidal baseline wander ``W``, the DC offset
``D`` and white Gaussian noise ``n`` of standard deviation ``sigma_w``. An
asperity with onset at bit ``b`` adds
``A * exp(-(t - b) / tau_d) * (1 - exp(-(t - b) / tau_r))`` for ``t >= b``.

Signal to noise ratio
~~~~~~~~~~~~~~~~~~~~~

The signal power is 1 (the saturation level squared). The noise power is the
white noise power plus the jitter noise power, the latter to first order for
random data:

``SNR = -10 * log10(sigma_w^2 + G * sigma_j^2)``, with
``G = 2 * ln(3) / (3 * PW50)``

``G`` is half the energy of ``s'(t)`` per bit period, because a transition
occurs with probability one half. A share ``p`` of the noise power is jitter
(the default mixed channel has ``p = 0.5``):
``sigma_w^2 = (1 - p) * 10^(-SNR/10)`` and
``sigma_j^2 = p * 10^(-SNR/10) / G``. The accuracy and LLR-quality targets use
this definition.

Sampling and frequency offset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ADC sample ``n`` is taken at time ``phase + n * (1 + offset)``. A positive
offset means more bits than samples, so the aligner backlog grows, and the
specification's +0.3 % case is ``offset = 0.003``. The model reports the true
time of every sample and keeps the true bits with their positions.

Sector format
~~~~~~~~~~~~~

Sectors are laid out on the medium in order: a 96-bit 2T preamble (``1100``
repeated), the 32-bit primary and alternate marks (bit 31 first), the
codeword, a 64-bit postamble and a gap with the gate low (64 bits or more).
Bits outside sectors, the codeword and the postamble are random from the seed.
The read gate is high in every cycle whose first sample falls between the
start of the first preamble bit and the end of the last postamble bit. A
sector can carry a chosen number of bit errors in each mark and a gate drop
at a chosen codeword bit (the gate falls at the start of that bit). The tag
and zone are driven for the whole gate and can be randomized outside the
rising cycle.

AFE and ADC
~~~~~~~~~~~

A code driven in cycle ``t`` applies from cycle ``t + 8`` on, as the
interface specification states. The ADC input in LSB is
``2^((g - 64) / 32) * 26 * x - o / 4`` for VGA code ``g`` and offset code
``o``, rounded to the nearest code (halves up) and saturated to the 6-bit
range. The factor of 26 LSB per unit brings a 2T preamble to the front end's
reset AGC target at code 64.

Reference model
---------------

Each unit model follows its chapter of the specification literally and is
stepped once per clock with the inputs of that cycle, returning the outputs
of the same cycle. Configuration comes from a model of the register settings.
The testbench compares the design in two ways.

.. list-table::
   :header-rows: 1

   * - mode
     - model input
     - purpose
   * - unit
     - each unit model takes the design's own input stream of that unit
       (the ADC ports and ``dd_*``, ``fe_*`` and ``te_*``, ``tr_*``,
       ``eq_*``, ``al_*``)
     - localizes a mismatch to one unit
   * - loop
     - the closed-loop model runs from the channel alone, with its own AFE
       and its own feedback from the equalizer
     - end-to-end check of every stream and the AFE codes

Both modes compare every valid word of ``fe_*``, ``tr_*``, ``eq_*``,
``al_*`` and ``fr_*`` field by field (``tr_track``, ``eq_count`` and the
decisions included), every ``te_*`` and ``dd_*`` record of the equalizer, and
the AFE codes in every cycle, from the first cycle after the first reset. Sector outcomes are also checked
against the channel: a sector with an intact mark must leave the framer as
``9 + floor((L + 63) / 4)`` words and as a packet of ``ceil(L / 4)`` beats on
``m_axis_llr``, a sector whose gate fell early must end with the abort flag
near the bit where it fell, and a sector with both marks beyond their
thresholds must leave nothing.

Testbench
---------

The top-level testbench instantiates ``wrc_top`` and drives the ADC from the
channel and AFE models every cycle, with the reset held for the first 16
cycles so that the first word after the release was quantized with reset
codes. AXI4-Stream sinks on both LLR streams stall at random in 2 % of the
cycles by default. The line rate fills one beat a cycle during a codeword, so
a higher stall rate only measures the overflow path, which the detector tests
cover. The extrinsic source stays idle except in the reset test.

An APB host runs a queue of transfers, each either as soon as the bus is free
or in a given cycle. A case file lists settings written after the reset,
registers polled while the run lasts, and writes tied to a sector start
(``race sector=n at=k`` puts the access phase ``k`` cycles after the front
end's sector-start pulse for sector ``n``). A ``sectors`` line adds random
sectors from its own seed. A register model written from the
interface specification, section Registers, and the chapter Register banks and
write-back, checks every transfer: ``pready`` in the first access cycle,
``pslverr``, and the read data of every bit it can predict. It also follows
the bank copies and the write-back records of the closed-loop model, and it
supplies the settings of both comparison modes, so a register write reaches
the model in the same cycle as the design. The interrupt line is compared
whenever the unmasked status holds only bits that the model predicts (the
detector and extrinsic sources are outside the sample path).

A case can also hold an ADC gap at a codeword bit of a sector (``gap``, the
words are delivered with ``adc_valid`` low, which raises the erasure as an
asperity would) and a register that must read one value from 600 cycles
after a sector's gate rise to 600 cycles after the next sector's (``hold``,
at least two reads in the window). With ``+fir_check`` the testbench also
convolves the design's own ``tr_*`` samples with the taps committed at each
SOS and compares every ``eq_*`` lane with the result, independent of the
model's equalizer.

Bound checkers watch the ports.

.. list-table::
   :header-rows: 1

   * - checker
     - asserts
   * - stream checker (``m_axis_llr``, ``m_axis_rllr``, ``s_axis_ext``)
     - no valid on the LLR streams and no ready on the extrinsic stream while
       ``rst_n`` is low; payload held while stalled; ``tkeep`` full except on
       the last beat and contiguous there; every valid lane a sign-extended
       6-bit LLR other than -32; flags only on the last beat; length error
       only on the replay stream; tag constant within a packet
   * - APB checker
     - ``pready`` and ``irq`` low in reset; AFE codes 64 and 0 from the
       second reset cycle; setup and access phases in order; response known
       and ``pslverr`` only with ``pready``

Unit harnesses run one unit against its model in unit mode with random
stimulus, resets in mid-traffic and every marker case of its chapter.

The target harness (``dv/targets``) runs ``wrc_top`` on the channel with the
detector bank and the line LLR stream. It compares every LLR beat with the
detector model fed by the design's own ``fr_*`` stream and, with ``+e2e=1``,
with the whole closed-loop model run from the channel alone, including its
register model, so that write-back between sectors is modelled. It measures
the timing error of every interpolation instant from ``tr_index`` and
``tr_mu`` against the channel's true sample times, counts cycle slips after
preamble bit 96, splits the acquisition error into the first sector of a run
(a first read, with the frequency fit) and the later ones (a learned
frequency, through the timing write-back), and checks that an aborted packet
holds at least every bit whose cell ended before the gate fell.

Tests
-----

Every test is a make target (``make test-<name>``) on a fixed seed, from
random initial state, with assertions on. A top-level test fails on any
assertion of any bound checker of the design, so it also depends on the
units outside the sample path.

.. list-table::
   :header-rows: 1

   * - test
     - checks
     - covers
     - status
   * - ``channel_model``
     - read-back against an independent sum of bit responses, sample times,
       noise power for the SNR definition, impairments, sector layout, mark
       errors, gate drop, AFE gain, offset, rounding, saturation and the
       eight-cycle code latency
     - channel and AFE models
     - passes
   * - ``sample_path_model``
     - interpolator and CORDIC against closed forms, static equalizer
       against a direct convolution, closed-loop model from the channel at
       -0.3 %, 0 and +0.3 %: every sector found, alternate fallback, framer
       output aligned to the true codeword
     - reference model, alternate-mark fallback
     - passes
   * - ``unit_frontend``
     - front end: marking, SEQ, gap erasure, DC and asymmetry correction,
       AGC and DC loops on preamble errors and on random ``dd_*`` records,
       commit and write-back, freezes, random zone settings, resets
     - Front end chapter
     - passes
   * - ``unit_timing``
     - timing unit on channel samples at random offset: estimator, first-read
       fit with its clamp, phase load, NCO, interpolator, acquisition loop,
       normalized tracking on random error records, gears, ``tr_track``,
       learned-frequency record with its clamp and the erasure rule, latched
       globals, early gate falls, resets
     - Timing recovery chapter
     - passes
   * - ``timing_acq``
     - timing unit and equalizer on the channel at 30 dB, 16 phases at
       -0.3 %, 0 and +0.3 %, learned frequency and first read: rms error over
       preamble bits 80 to 95 below 0.04 T over the runs, a fit reported for
       every first read, no slip to the end of the preamble
     - Timing recovery chapter (Preamble estimator), design review R7, R13
     - passes
   * - ``timing_acq_clean``
     - the same without noise: every run below 0.04 T, the chapter's
       noise-free bound at preamble bit 80
     - design review R14
     - passes
   * - ``timing_slip``
     - timing unit closed through the equalizer's own decisions and errors,
       reset gains, ten sectors of 36,864 bits at each of -0.3 % and +0.3 %,
       18.17 dB, a first read and then the written-back frequency, 1 % gaps
       in ``fe_valid``, gate drops in the preamble and a reset in mid-sector:
       no slip from preamble bit 88 to the sector end
     - Timing recovery chapter (Tracking loop), design review R11
     - passes
   * - ``timing_learn``
     - four sectors at +0.2 %: the first-read fit and the learned word near
       the true word, no record from a sector with an ADC gap, records
       clamped to the window with the event
     - Timing recovery chapter (Sector sequence, Frequency fit), design
       review R13
     - passes
   * - ``eqfr_equalizer``
     - equalizer against an independent reference of its chapter written in
       the testbench: filter, rounding, saturation, erasures, tentative
       detector, ``te_*`` and ``dd_*`` sums, LMS with its update nine cycles
       later, clamps, freeze, commit, write-back with the same-cycle commit
       rule, a reset in mid-traffic; random and full-range taps, words of 3,
       4 and 5 samples, erasure bursts, bubbles
     - Equalizer chapter, static-FIR invariant (checker), design review R4
       (held taps in every write-back)
     - passes
   * - ``fe_aligner_smoke``, ``eqfr_framer``
     - aligner against a behavioural model of its chapter on the ``eq_*``
       input (decisions, erased padding, descriptor by sector), and the framer
       on the ``al_*`` input
     - Aligner and Framer chapters
     - passes
   * - ``regs_unit``, ``regs_map``
     - the new register fields, TR_LAST_FIT, LEARNED set by the timing
       record, interrupts 23 to 25
     - Registers
     - passes
   * - ``unit_aligner``
     - skip, flush, padding, decisions and descriptor, short gates, overflow
       and drop, sectors without samples, resets
     - Aligner chapter, design review R1
     - passes
   * - ``unit_equalizer``
     - words of 3, 4 and 5 samples, filter, rounding, saturation, erasures,
       tentative detector, usable positions, ``te_*`` and ``dd_*`` records,
       LMS with held taps, small step shifts that reach the limits, enables
       and freeze toggled, commit and write-back, two-word sectors, resets
     - Equalizer chapter, design review R4
     - passes
   * - ``unit_framer``
     - both marks at and around their thresholds, window limits, all four
       outcomes, aborts, head and tail words, descriptor, results and events
       with their cycles, settings changed at sector starts, resets
     - Framer chapter, sync-threshold and alternate-mark cases
     - passes
   * - ``top_offset_minus``, ``top_offset_zero``, ``top_offset_plus``
     - three 36,864-bit sectors each at -0.3 %, 0 and +0.3 %, every internal
       stream in both modes, sector outcomes and packets
     - frequency-offset requirement, design review R3 (sector boundaries)
     - passes
   * - ``top_sync_threshold``
     - primary mark at its threshold, one above it with the alternate found,
       the alternate at its threshold, both marks past them
     - sync-threshold and alternate-mark cases
     - passes
   * - ``top_gate_drop``
     - gate dropped before bit 0, inside a window overlap, inside the tail
       and on the last codeword bit, then a normal sector
     - read-gate abort case, design review R5
     - passes
   * - ``top_idle_flush``
     - one sector followed by a long idle: complete ``fr_*`` sector and
       packet
     - design review R1
     - passes
   * - ``top_boundary_five``, ``top_boundary_three``
     - a sector at +0.3 % (reset settings) and one at -0.3 % (reference
       equalizer written through the registers) whose last codeword bit is
       in a 5-sample and a 3-sample group on ``eq_*``, where the aligner
       packs it, measured on the design's own streams
     - 3- and 5-sample cycles at a codeword boundary, design review R1
     - passes
   * - ``top_reset``
     - reset in the middle of a sector, an APB read and an extrinsic beat
       offered in the first cycle after the release, later sectors read
       normally
     - interface specification, Reset
     - passes
   * - ``top_registers``
     - every listed register read, written with all ones under a random
       strobe, with zeros and with a pattern, and read back; undefined and
       unaligned addresses; then status, counters and interrupt through
       three sectors with a clear and a counter clear
     - interface specification, Registers
     - passes
   * - ``top_zone_race``
     - an update request in the sector-start cycle of its zone, a staging
       write in the copy cycle, a staging write ending one cycle before a
       copy; generations and live banks polled, the units' use of the new
       set compared in both modes
     - Register banks and write-back, Collisions
     - passes
   * - ``top_random_mix``
     - 24 random sectors over all zones at +0.25 %: codeword lengths around
       the programmed 2,048 bits (shorter ones end in an abort), marks intact
       or well past their thresholds, a quarter with gate drops, 0.3 % of
       ADC words missing, write-back on, reference equalizer in every zone,
       freezes, thresholds and acquisition settings written in the middle of
       sectors; every stream, polled registers and every sector outcome
     - directed cases mixed at random, design review R3 and R5
     - passes
   * - ``top_impairments``
     - DC offset, MR asymmetry with the correction coefficient set,
       baseline wander and a thermal asperity in the middle of a sector;
       every stream and the sector outcomes
     - front-end loops on real errors, asperity case (without the detector
       of the asperity, which the front-end chapter does not yet specify)
     - passes
   * - ``top_wb_discard``
     - write-back on for the front end, timing and equalizer: a sector
       without sync and an aborted sector leave the live bank unchanged,
       complete sectors write back, the next sector starts from the record
     - Register banks and write-back, Write-back; design review R3
     - passes
   * - ``top_static_fir``
     - adaptation of taps and target enabled and frozen over a 36,864-bit
       sector: every equalized sample equals the static filter of the
       committed taps on the design's own ``tr_*`` samples
     - static-FIR invariant
     - see Status
   * - ``top_lms_asperity``
     - LMS and write-back on, a six-word ADC gap in the middle of a sector
       and an analog asperity in the next, every stream and record compared
     - asperity case with the LMS running
     - see Status
   * - ``top_zone_targets``
     - five sectors alternating between a zone with the target
       1 + 0.875 D + 0.25 D^2 and one with 1 + D, LMS and equalizer
       write-back on, live banks polled
     - zone change between sectors with different targets, design review R3
     - see Status
   * - ``top_learned_hold``
     - timing write-back on: a sector that learns the frequency, an aborted
       sector and a sector with an ADC gap, whose learned word must not change
       (``hold``), then a normal sector
     - design review R13
     - see Status
   * - ``spath_slip_plus``, ``spath_slip_minus``
     - three 36,864-bit sectors at +0.3 % and -0.3 % at 18.2 dB with the LMS
       on taps and target and the timing write-back on, LLR beats against the
       detector model, any cycle slip fails
     - tracking loop, design review R4 and R11
     - see Status
   * - ``spath_lms_detuned``
     - three 36,864-bit sectors at 18.2 dB, each starting from the designed
       taps with every adapted tap 30 % smaller (taps 7 to 9 are held), the
       LMS on taps and target: raw BER over the three sectors at most 1.3e-3,
       every beat against the closed-loop model
     - detuned start corrected within one sector
     - see Status
   * - ``spath_r15_last_sector``, ``spath_r15_abort``
     - a read of one sector with nothing after it, and a read whose last
       sector's gate falls at codeword bit 2,222: the packet closes, holds
       every bit received before the fall and matches the model
     - design review R15
     - see Status
   * - ``spath_r13_acquisition``
     - acquisition at 24 dB from four phases at -0.3 %, 0 and +0.3 %, first
       read and learned frequency, rms over preamble bits 80 to 95 below
       0.04 T
     - design review R13
     - see Status
   * - ``spath_r14_noise_free``
     - noise-free acquisition from 16 phases at -0.3 %, 0 and +0.3 %, error
       at preamble bit 80 below the timing chapter's bound
     - design review R14
     - see Status

Status
------

All tests above were run on the design with the equalizer ahead of the
aligner. Every internal stream, every loop-error record and every register
transfer matches the model in both modes in every top-level test, and every
LLR beat of the target-harness tests matches the detector model and, where
``+e2e=1`` is set, the closed-loop model. All pass. Every unit harness,
every top-level test and every target-harness test was run on the final
revision. There
``top_boundary_five`` first ended its codeword in a 4-sample group, because
the later tracking error moves the group boundaries, and its lead was
re-aimed with the closed-loop model.
The unit harnesses were also run for 300,000 cycles on seeds 101 and 102.
``unit_timing`` on seed 102 found a sector whose EOS word was the last word
of the estimator window and lost its phase load, which the RTL now handles as
the chapter states. The held-register check was shown to fail when the ADC gap of
``top_learned_hold`` is removed, because the sector then writes its
frequency back. The extrinsic input drains and drops every packet, because no
sector is buffered for replay yet, so ``top_reset`` checks the acceptance of
the first beat after the release but not its use.

Open points
-----------

With the reset equalizer (a pass-through filter and the target ``1 + D``)
the decision-directed tracking loop drifts on the reference channel, so the
tests that need a locked loop over a long sector or a meaningful learned
frequency program the reference equalizer. The stream comparison does not
depend on it. The acquisition split of the target harness takes the first
sector of a run as the first read and the later ones as starting from a
learned frequency, which holds only with the timing write-back on, as in
every acquisition run. The register model
does not predict the detector and extrinsic status sources, the
LLR-overflow counter or the drop tags, and it does not model noise-statistics
write-back, so the tests leave that write-back off.
