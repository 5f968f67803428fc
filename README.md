# Watershed-RDC

Watershed-RDC is the read-channel data path of a nearline disk controller.
It takes four 6-bit ADC samples a cycle at 575 MHz (2.3 GS/s, baud-rate
sampled) and delivers 6-bit bit LLRs on AXI4-Stream. Buffered sectors are
replayed with extrinsic priors from the LDPC decoder on a second LLR stream.
The RTL is Verilog-2005 with bound SystemVerilog checkers, targeting ASAP7
with a single clock.

```
 adc ──> frontend ──> timing ──> equalizer ──> aligner ──> framer ──┬──> sample buffer (3 slots) ──┐
          │  ▲  TA     5 lanes    5 lanes,       4 lanes            │                              │
 vga/offset  │ detect  3/4/5 a   tentative,                         ├──> detector bank <───────────┘
    (AFE)    │         cycle     LMS                                │    4 x NP-SOVA, reassembler
             │           ▲         │                                │      │         ▲ priors
             └── DC/AGC ─┴─ loop errors (constant delay)            │      │   s_axis_ext (wrc_ext_in)
                                                                    │      ├──> line FIFO ──> m_axis_llr
                                                                    │      └──> replay FIFO ──> m_axis_rllr
                                                                    └──> noise statistics <── decisions
 apb ──> registers, zone banks, status, interrupts (to every unit)
```

## Features

See the known-issues list below for what is missing or limited.

- Front end with DC and baseline-wander restoration (AFE offset code plus a
  digital fine correction), quadratic MR-asymmetry correction, an AGC loop
  driving the 7-bit VGA code, and thermal-asperity detection on the
  low-passed baseline with a programmable threshold and hangover. The flag
  leads the first affected sample, the affected samples carry the erasure
  flag, and every loop holds while it lasts.
- Timing recovery with a five-lane cubic Farrow interpolator and an NCO that
  yields 3, 4 or 5 samples a cycle. The preamble estimator averages the
  complex 2T DFT values of 22 blocks before one arctangent and loads only the
  phase when the zone holds a learned frequency, or fits the frequency by
  least squares on unwrapped block angle differences on a zone's first read.
  The front end marks the word from which the ADC quantizes with new AFE
  codes, and when the estimator window holds such a step and its block
  angles lie close to a line, as they do without noise, a first read fits one
  slope with an offset on either side of the step and loads the phase of the
  blocks after it, so that a VGA or offset code committed at the sector start
  does not enter the fit.
  The learned frequency is written back after a clean sector and clamped to
  0.3% of the programmed word. Tracking runs on the equalizer's errors with a
  constant loop delay of 18 to 20 cycles and a gain normalized to the
  sector's target. On a first read the tracking loop closes at the phase
  load, beside the acquisition loop, and runs its first 128 cycles in a
  pull-in gear, so that the fit's residual frequency error is taken up
  early; a first read whose estimator window holds an erased sample loads
  without its fit.
- 16-tap equalizer ahead of the aligner, on the interpolator's 3, 4 or
  5-sample words, with 8-bit output, a monic 3-tap GPR target, a
  decision-feedback tentative detector, and sign-error LMS on 13 taps (the
  cursor and both neighbours held) and on the target, with per-zone steps and
  freeze by register and by erasure. The adapted taps leak towards zero and
  the target keeps its committed g1 + g2, so the adapted taps can be written
  back to the zone from sector to sector without drifting. With adaptation
  frozen it equals the static filter bit for bit.
- Elastic aligner that packs equalized samples and their decisions into
  4-sample words and flushes each sector with padded erased lanes.
- Framer with primary and alternate 32-bit sync marks and Hamming thresholds,
  codeword realignment and read-gate abort.
- Sample buffer of three codeword slots (head word, codeword and tail as
  8-bit equalized samples) in 14 fakeram7_256x256 macros, with a slot table of
  tag, zone, length, state and coefficient snapshot.
- Extrinsic input that reserves the slot named by a packet's first beat,
  fills a prior ring and releases the replay once samples and priors are
  loaded. Unknown or unreplayable tags are dropped with EXT_DROP, and short or
  long packets raise EXT_LENGTH.
- Detector bank with four radix-4 16-state NP-SOVA engines on 512-bit windows,
  per-sector coefficient table sets (16 sets in 13 fakeregfile_32x46, read in
  two halves within a window start, a sector kept when its codeword start
  comes 37 cycles or more after the previous one), replay windows on engines the line pass
  leaves free, and an in-order reassembler with a line and a replay context.
- Line LLR stream with a 1,024-beat FIFO whose overflow is flagged in band and
  in the status, and a replay LLR stream in the same format.
- Noise statistics that adapt the per-pattern predictors and log-variances
  from the line decisions and the equalized samples read back from the
  sector's slot in the sample buffer, report per-pattern MSE and an SNR
  estimate, and write their results back to the sector's zone. A sector
  whose SNR falls a programmable margin below its zone's running estimate
  (a sector that slipped, for example) keeps its record out of the zone.
  The predictors adapt with a coarse step for the first records after reset
  or after software rewrites the zone's noise coefficients, then a fine
  step, both per zone (NS_GEAR). A withheld record sets a sticky per-zone
  bit, counts per zone and raises an interrupt, and a rewrite starts a new
  SNR estimate for the zone.
- APB4 registers with per-zone staging and live banks, write-back gated by the
  sector's sync result, status and interrupts. `s_apb_pready`,
  `s_axis_ext_tready` and `irq` leave from flip-flops. ID reads `0x57524303`
  (register map version 3).

## Layout

| folder | contents |
|---|---|
| rtl/ | RTL, file lists (`wrc_top.f` for synthesis, `wrc_sim.f` for checkers and macro models), shared definitions `wrc_defs.vh` |
| rtl/checkers/ | bound SystemVerilog checkers and cover modules |
| rtl/macros/ | simulation models of the ASAP7 fake SRAM macros |
| sw/ | register header `wrc_regs.h` |
| dv/ | C reference model (`dv/model`), testbenches, test make fragments (`dv/mk`), test cases (`dv/tests/cases`), target harness (`dv/targets`), mutants (`dv/mutants`), coverage exclusions and report (`dv/coverage`), formal wrappers (`dv/formal`), four-state runs (`dv/xcheck`) |
| doc/ | interface specification, data path specification, design review, verification plan, results, mutant table |
| syn/ | Yosys elaboration script, OpenROAD flow config, SDC, timing and sign-off scripts and the report reader for `make synth`, `make pnr` and `make gate` |

## Building and testing

The tools are Verilator 5, Icarus Verilog, slang, Yosys with read_slang, g++
and Python 3, with SymbiYosys and eqy for the mutant proofs and the OpenROAD
flow for `make synth`. The test command is `make test`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops and undriven or multiply driven nets |
| `make test` | every unit and top-level test, ending with a line `N passed, N failed`; shared models are built once and the tests run in parallel (`TEST_JOBS`), longest first; wall and CPU seconds of every build and test go to `<build>/logs/times.tsv`; a test listed in `dv/known_issues.txt` counts as a known failure only when it prints exactly its listed failure lines, and a time-out, crash, build error or any other failure line fails it |
| `make test-xcheck` | the four-state run of `wrc_top` from X in Icarus, with every output port checked from the first reset edge, the LLR payload fields in the cycles in which their `tvalid` is high (`test-xcheck_control` checks the control outputs of the same run) |
| `make coverage` | runs `make test` in a Verilator build with line, branch and user coverage (`COVERAGE=1`), merges the data and reports lines, branches and the cover points per unit and in total (`dv/coverage/report.py`); it fails below 90%, on missing or unparsed data and on an unreached cover point that is not listed in `dv/coverage/exclusions.txt` |
| `make formal` | the SymbiYosys proofs of `dv/formal` at small sizes, one PASS, KNOWN or FAIL line each; an undecided or timed-out proof fails, and a proof listed in `dv/known_issues.txt` that ends in a counterexample is reported as known |
| `make test-xcheck_checkers` | the four-state Icarus run of `wrc_top` from X with every `$isunknown` assertion of the checkers rewritten onto hierarchical names (part of `make test`) |
| `make mutants` | runs the planted-fault table `dv/mutants/mutants.tsv` against its tests (deliberate test bugs, each applied to a copy of the RTL), rows in parallel (`MUTANT_JOBS`), with the seconds of each row in `<build>/mutants/times.tsv` |
| `make mutant-proofs` | repeats the equivalence proofs of the mutants that no test can catch |
| `make targets` | measures the accuracy, acquisition, slip and latency targets (long); the other `target-*` rows below are separate |
| `make synth` | synthesizes every unit of `wrc_top` in the OpenROAD flow on ASAP7, times each at the slow corner and times the whole design from the linked unit netlists, with cells, macros and the worst paths, and fails on a failing path (long, outside CI); `make synth-top` is the whole design in one flow run |
| `make pnr` | lays out every module of `wrc_top` in the OpenROAD flow on ASAP7 from the synthesis config and SDC, as described under Layout runs below, `PNR_JOBS` runs at a time with `PNR_CORES` threads each, times each routed database at both corners, checks that `wrc_top` holds no logic of its own (`make pnr-no-logic`) and writes the summary (`make pnr-summary`); it fails when a run fails or misses (long, outside CI) |
| `make gate` | starts the netlists of `make synth`, linked at the top, from X in Icarus with the ASAP7 cell models and checks every output port (outside CI) |

### Layout runs

`make pnr` covers every module of `wrc_top` in 31 runs (`PNR_RUNS` in
`dv/mk/pnr.mk`), each with the top-level SDC on its own ports:

- whole: the front end, aligner, framer, sample buffer, extrinsic input, the
  timing unit's submodules other than its sector logic (`wrc_timing_dd`,
  `wrc_farrow_lane`, which stands for its five instances, `wrc_timing_loop`,
  `wrc_nco`, `wrc_farrow_coef`, `wrc_timing_zps` with its fit and load submodules), the equalizer's LMS and error units,
  the register block's zone banks, the noise statistics' bit and update
  units, the engine's add-compare-select unit, and the detector bank's table
  pool, reassembler, line FIFO and replay unit;
- at a reduced size set by a parameter whose default is the shipped size:
  the engine's branch-metric unit at `BIT_LANES` 1 of 2, the equalizer's
  filter at `LANES` 2 of 5 output lanes and the survivor unit at `SPAN` 12 of
  48 exchange entries, each with every stage and width of the shipped unit;
- a parent's own logic with its laid-out units cut out (`PNR_CUT_<run>`),
  their pins made ports and the ports that only pass between two cut units
  removed: `wrc_timing` (with its sector logic), `wrc_equalizer` (with its
  tentative slicer), `wrc_regs` (with its APB and status logic),
  `wrc_noise_stats` (with its estimator and descriptor macros),
  `wrc_sova_engine`, the detector-bank lane (with its input store) and
  `wrc_detector_bank` (with its window loader, scheduler and replay output,
  which share a register-to-register path);
- `wrc_top` holds no logic of its own, which `make pnr-no-logic` checks.

CI runs `bash .ci/run`, which installs what is missing, runs lint and elab
beside `make coverage` (so the tests of `make test` run once, in the coverage
build), and then `make formal` and `make mutants`.

## Measured results

Figures come from the make target named beside them. The results document
(`doc/results.rst`) gives the set-up, the sweeps and the per-run figures.

| target | specification | measured | make target |
|---|---|---|---|
| first-pass raw BER, fixed taps | within 0.25 dB SNR of the double-precision model at BER 1e-3 | met on the previous revision: 18.182 dB against 18.174 dB; not rerun after the first-read pull-in change | `make target-ber` |
| first-pass raw BER, LMS running | as above | met on the previous revision: 18.210 dB against 18.205 dB (two points); not rerun | `make target-ber-lms` |
| first-pass raw BER, LMS from detuned taps in every sector | as above | met on the previous revision: 18.229 dB against 18.226 dB (two points); not rerun | `make target-ber-detuned SNRS="18 18.5"` |
| first-pass raw BER, noise statistics running | as above | met with the per-zone gears (before the first-read change was merged): 17.440 dB against 17.421 dB over four points, 17.247 dB against 17.237 dB with a point at 17.25 dB | `make target-ns-ber SNRS="16.5 17 17.5 18"`, `SNRS="17.25"` |
| LLR mutual information | within 0.01 bit/bit of the model at that point | met on the previous revision: 0.9954 against 0.9957; not rerun | `make target-ber`, `make target-ber-lms`, `make target-ber-detuned` |
| acquisition, first read | rms timing error below 4% of T over preamble bits 80 to 95, any phase, up to 0.3% offset; measured per condition (16 phases at -0.3%, 0 and +0.3%, rms over 20 sectors each) and met only if every condition is below 0.04 T | not met at 18.2 dB: 8 of 48 conditions at or above 0.04 T, worst condition 0.0533 T (zero offset), worst single sector 0.126 T (the double-precision model: 0.0537 T, 8 conditions); met at 24 dB (worst condition 0.0281 T) | `make target-acquisition-all` |
| acquisition, learned frequency | as above | met: worst condition 0.0305 T at 18.2 dB (model 0.0314 T), 0.0169 T at 24 dB | `make target-acquisition-all` |
| cycle slips, learned frequency | none in 200 sectors at +0.3% and -0.3%, 36,864-bit codewords | met at 18.2 dB with the LMS running: none at either offset, every sector found | `make target-slip-lms` |
| cycle slips, every sector a first read | as above | not met at -0.3%: 8 slip events in 1 sector of 200 (403 events in 1 of 100 before the pull-in change); none at +0.3%, where 1 sector of 200 found no sync | `make target-slip-first-read SECTORS=200` |
| cycle slips at 17 dB (listed, no target) | measured after the fix | first reads: 454 events in 1 sector at -0.3%, none at +0.3%; learned frequency: none at either offset | `make target-slip-17db` |
| design-review R4, equalizer write-back on | 200 sectors with the LMS and write-back on, main tap and phase bounded, no slip | met on the previous revision at +0.3% and -0.3%; not rerun | `make target-r4-wb` |
| ADC-to-LLR latency | at most 700 cycles | met on the previous revision: at most 347 cycles; not rerun | `make target-ber-lms`, `make target-slip-lms` |
| replay time | one-iteration replay within 1.8 sector times (16,718 cycles) under continuous reading | met: at most 15,948 cycles over 8 replays; 15,955 cycles in `top_replay_time` | `make target-replay`, `make test-top_replay_time` |
| noise statistics from far-off predictors | within the chapter's tolerance from the 39th sector, bit-exact with the detector model | met with the reset gears, measured before the first-read change was merged: within tolerance from the 32nd sector, 0 of 423,936 LLR and decision beats differ | `make target-ns-converge-far` |
| timing at 575 MHz, slow corner, before placement | no negative slack | met on the final revision in one plain `make synth` run (51 minutes): every unit and the linked whole design (1,275,824 cells, 72 macros) with no failing path, worst slack 162.7 ps in the detector bank's window loader and scheduler, the tightest other unit the front end (141.2 ps) | `make synth` |
| layout at 575 MHz, WC and BC | every net routed, no DRC violation, no negative setup or hold slack | not met: `make pnr` fails. Of its 31 runs, 23 pass with every net routed, no DRC violation and no negative slack at either corner on RTL equal to the final revision's, among them the front end (168.6 ps WC setup, 23.7 ps BC hold) and the timing unit's own logic (196.6 ps, 21.6 ps), laid out again after the code step marker; `wrc_timing_zps`, whose estimator changed, was started again on the final RTL and had not finished when the session ended; `wrc_sample_buffer` (four attempts; best +0.7 ps WC setup and -38.7 ps BC hold after the clock tree step, its global routing not converged) and `wrc_sova_engine_glue` (two attempts; -76.6 ps hold when the resizer reached its buffer limit) miss; 5 runs passed the clock tree step and global routing with no violation and did not finish detailed routing; `wrc_top` holds no logic of its own (`make pnr-no-logic`, not rerun) | `make pnr`, `make pnr-summary` |
| line and branch coverage | at least 90% of lines and of branches of the shipped RTL | met: 99.6% of line points (2,716 of 2,726) and 99.5% of branch points (1,222 of 1,228) over the tests of `make test`, every unit at 98.2% or above, no file under 90%; 100 lines and 4 branches excluded, each with its reason | `make coverage` |
| cover points | every point of the test plan reached | not met: 111 of 112 reached, the table pool at its most of 14 sets listed with its reason | `make coverage` |
| formal proofs | ordering, exclusive ownership, nothing lost or duplicated, progress within a bound, path-metric spread | seven proofs pass (line FIFO and replay FIFO unbounded by PDR, slot ownership unbounded, replay dispatch by 3-induction, reassembler order bounded at 14 steps, the line-window progress of rule 1 bounded at a small size, 24 and 36 steps); the path-metric spread closes as 139 one-step checks outside `make formal` (about 28 minutes on 2 cores, not yet run in one piece); not met for progress: the progress proofs cover windows at the codeword spacing only, not the windows due every 52 cycles after short reads, and the replay progress bound is not proved | `make formal` |
| unit and top-level tests | all pass | 144 passed, 0 failed in the coverage build of CI; `timing_pullin_high` and `top_replay_gate_drop` fail as listed in the known-issues list, each with the failure lines it is allowed to print | `make test` |
| planted faults | each caught or proved equivalent, at most two waived | met: 77 rows, 60 killed, 15 survived and proved equivalent, 2 waived (`doc/mutants.rst`); the proofs were not rerun on this revision | `make mutants`, `make mutant-proofs` |

## Known issues

Not built or not run:

- Layout (`make pnr`): `wrc_timing_zps`, the one run whose RTL changed
  with the estimator's split window, was started on the final RTL near the
  end of the session and did not finish; its last pass was on the estimator
  before the split (152.0 ps WC setup). Not finished: these passed the clock
  tree step and global routing with no violation, and their detailed routing
  did not end in an earlier session: `wrc_sova_bm_lane`,
  `wrc_sova_survivor_part`, `wrc_table_pool`, `wrc_noise_stats_glue`,
  `wrc_regs_zones`. `wrc_sova_bm_lane` needs about 11 GB in detailed routing
  and was ended twice for lack of memory, `wrc_regs_zones` once, and the
  others were held back or ended to give the memory to other runs (results
  document, Layout). `make pnr-no-logic` was not rerun after the new
  `fe_afe_step` wire between the front end and the timing unit.
- Synthesis (`make synth`): only the front end and the timing unit, whose
  RTL changed, were synthesized again (`make synth-wrc_frontend`, `make
  synth-wrc_timing`, no failing path); the linked whole design was not
  timed again on the final RTL.
- The double-precision model drives a new AFE code one cycle earlier than
  the front-end chapter's loop timing (its AGC loop has 24 cycles instead of
  25), so its commit step reaches block 11 - ZPS_SKIP of the estimator
  window and not 12 - ZPS_SKIP.
- The AGC and DC loops apply the preamble errors of the sector's first words,
  which were quantized with the codes held before the commit, to the state
  that the commit loaded, so a zone whose VGA_INIT is right after a sector
  that held another code is first pushed away from it (about half of the
  difference over the preamble). After reset, a first SOS within
  `PRE_WORDS` emitted words of the release lets the words before it give
  preamble errors, and a reset shorter than nine cycles leaves the change
  from the codes before it unmarked (front-end chapter, Code step marker).
- Layout weaknesses: the reduced-size runs of the branch-metric unit, the
  equalizer's filter and the survivor unit also lower the fanout of the nets
  that the dropped copies share, so their timing estimates the full unit's
  and does not bound it. The clock reaches the registers of most runs 200 to
  330 ps after the `clk` port, so every input that enters a register
  directly carries a chain of hold buffers (up to about 5,800 in one run),
  and the worst hold slack of the passing runs is 4.1 ps.
- The whole design was not synthesized in one flow run (`make synth-top` was
  stopped after 100 minutes in ABC in an earlier attempt and 88 minutes in
  the one before). `make synth` times the whole design from unit netlists
  linked at the top, with no optimization across unit boundaries.
- Gate level (`make gate`): the target exists and starts the linked netlists
  of `make synth` from X in Icarus, but it was not run. The plain `make
  synth` run of the final revision made every netlist it needs, while the
  layouts held the machine's memory. The functional gate-level test (a
  short sector and one replay against the model) is not written. The
  checkers' `$isunknown` assertions are run instead in the four-state Icarus
  run of the RTL, `make test-xcheck_checkers`.
- The BER, mutual-information, latency and R4 figures were measured on the
  previous revision and were not rerun after the first-read pull-in change,
  which also lets the equalizer adapt on a first read's preamble samples.
- The slot and reservation rules of the replay path, and the noise
  statistics' read-back from the sample buffer, were not model-checked. The
  read-back had an outside review of its chapters, whose six findings are
  rows N4 to N9 of the design review, two of them fixed in the RTL.

Targets missed:

- Layout of the sample buffer, after four attempts. The clock reaches its
  registers 240 to 870 ps after the `clk` port, while the SDC's port
  delays assume no clock latency. The best attempt (macros in three rows of
  five above a band of standard cells, `clk` at the middle of the bottom
  edge, the clock tree's delay buffers removed) had +0.7 ps of WC setup and
  -38.7 ps of BC hold slack after the clock tree step, at a macro input
  whose clock arrives about 230 ps after the registers', and its global
  routing did not converge. Its settings were not merged, and the committed
  ones are those of the second attempt, -303.1 ps setup and -290.3 ps hold
  at WC after global routing (results document, Layout).
- Layout of the engine's own logic (`wrc_sova_engine_glue`), after two
  attempts. 1,280 input bits enter its registers directly, each needing
  about 150 to 250 ps of hold buffers against the clock latency, and the
  flow's resizer stops at its limit of buffers for 20 % of the run's cells:
  -89.7 ps, then -76.6 ps of hold slack with `clk` at the middle of an
  edge. The limit was left as it is.
- Cycle slips on a zone's first read at -0.3%, the second attempt. The
  mechanism is stated in the timing chapter (Pull-in on a first read): the
  least-squares fit leaves a residual frequency error of about 0.083% rms,
  the acquisition loop has only a few cycles after the phase load and no
  integral path, and the tracking loop answers about 19 cycles later, so a
  residual beyond about 0.2% drifts the phase past the tracking detector's
  range. Closing the tracking loop at the load with a pull-in gear moves that
  limit to about 0.3% (`make timing-fit-sweep`), and the slip events fall from
  403 to 8, but the one sector whose fit is 4.2 times its rms off still
  slips. An integral path in the acquisition loop was tried in the
  double-precision model and did not save that sector. Once a first slip has
  happened the tracking integrator walks away from the true frequency and the
  sector keeps slipping, so one slip loses the sector.
- Acquisition at the BER 1e-3 point (18.2 dB) on first reads: 8 of 48
  conditions reach 0.04 T or more, worst 0.0533 T. The learned-frequency
  conditions and every condition at 24 dB are met.
- The pull-in gear has 10 degrees of phase margin at the nominal loop delay,
  6 at one cycle more, and is unstable with a loop gain 20% above the
  reference (`timing_pullin_high`, listed).
- Formal: the line-window progress of rule 1 is proved at a small size with
  the real scheduler and lanes and the timing scaled in the wrapper, because
  the loader, lane and replay unit have no size parameter. The wrapper has
  line windows at the spacing of one codeword only. For the windows due every
  52 cycles after short reads, and for the buffer room of full windows that
  wait behind a late one, the detector chapter's count leaves a case open
  (Window loading and scheduling, Line window progress), and rule 1 rests there
  on the checker assertions in simulation. The replay completion bound is not
  proved and is
  measured by `top_replay_time`; the start bound is asserted in simulation
  (`a_line_start_bound`, `a_start_bound`). The reassembler order
  proof is bounded at 14 steps. The path-metric spread proof lies outside
  `make formal` for its run time.
- Cover points: the table pool at the detector chapter's most of 14 sets
  is not reached and is listed with its reason in
  `dv/coverage/exclusions.txt`. The review rows T1 to T6 of the first-read
  change have tests but no cover points.
- CI time: a clean `bash .ci/run` (fresh clone, empty HOME) of the final
  code ended `225 passed, 0 failed` in 1,992 s on the 8-core machine, with a
  layout of four threads beside it, and a run of an earlier revision of this
  work took 1,404 s beside the same layout. It was not run on 2 cores. The tests' own times (4,562 s) and the mutant rows'
  CPU time (4,446 s) of the quieter run put a 2-core run at no less than
  about 75 minutes before lint, elab, formal and the shared model builds,
  inside the two-hour limit but past the half hour that CI aims at.

Failing tests and defects:

- `top_replay_gate_drop` fails and is listed: its case runs the reset
  equalizer (a pass-through filter), on which the tracking loop drifts, and
  its first sector slips from codeword bit 8 (from bit 112 before the
  pull-in change), so the aborted sector's output passes the test's
  word-count slack by one word.
- Silent slips in the top-level cases: run with `+max_slips=0`, 33 of the 58
  top-level cases count slips, which their checks do not look at. 25 of them
  run the reset equalizer, on which the tracking loop drifts (verification
  plan, Open points). Of the cases with a programmed equalizer,
  `top_random_mix` (76 events), `top_zone_race` (44), `top_zone_targets`
  (41), `top_ns_withheld_status` (10, a zone whose target no longer fits its
  taps on purpose), `top_ns_epoch` (2), `top_replay_priors` (2, at 15 dB),
  `top_learned_hold` (1) and `top_lms_asperity` (1, an asperity) slip. They
  were not investigated.
- `timing_pullin_high` fails and is listed (above).
- At 18.2 dB with every sector a first read, one sector of 200 at +0.3% found
  no sync after the pull-in change; which one was not recorded.
- In `top_ns_converge` the records of pattern 7 settle at exactly
  p1 = p2 = 0, where the double-precision estimate gives about 11 and -9.
  Design and bit-exact model agree, so the adaptation rule itself is
  suspected; it was not investigated.
- The register chapter does not order a result and a sector start of the
  same SEQ in one cycle. The register model then marks the new row as having
  a result, and the design is reported to clear it. No test meets the case.
- `evt_pool_exhausted` pulses once inside reset from a random initial state
  (seen in the top-level testbench, which ignores events during reset). It
  does not reach IRQ_RAW.

Weaknesses found in review and by the tests:

- Thermal-asperity detection at the reset threshold of 448 needs an asperity
  of about 2.2 saturation levels to be found every time (half of them from
  1.65); the largest baseline that data reaches is 380
  (`make target-ta-threshold`). An asperity at the end of a codeword can cost
  the next sector its sync.
- `top_ns_converge` meets the chapter's bound from the 20th sector as
  written, but with the test's own seed partly deciding the reset gears, and
  on the noise branch alone (before the first-read change) it reached it one
  sector late.
- When one zone is read back to back, a sector's noise statistics reach the
  sector two later, so the zone adapts as two interleaved chains.
- The noise statistics lose a sector whose slot words a later sector
  overwrites before its decisions arrive. The model's slot assignment takes
  its lock flags from the replay model, which releases a lock later than the
  design.
- The equalizer's tap leakage pulls the carried taps towards zero: with the
  write-back on, the zone settles about 2% higher in error power and 0.03 to
  0.05 T early in phase. A zone whose best target has a different g1 + g2
  cannot reach it by adaptation.
- The replay time has about 5% of margin, measured one replay at a time with
  consumers that never stall.
- Replays take only fully idle engines.
- The lock of a replay's slot is released when its last window reads its last
  pair, which no port shows, so the tests check the lock flag only where the
  ports decide it.
- A read gate toggled faster than the sector format allows is specified only
  as far as the tests show it (interface specification); codeword starts
  fewer than 37 cycles apart drop the later sector with POOL_EXHAUSTED.
- The bank testbench derives its model's table set from the zone fields of
  the SOS word's cycle, while the design takes those of two cycles later; a
  zone change in between would show as a mismatch (seen in a probe with a
  short zone period, not in the committed tests).
- With its reset coefficients the equalizer is a pass-through filter. Software
  must program a zone's taps and target before reading.
- The slot table tells a sector's take apart from later takes of its slot by a
  4-bit count, and about 10 takes can come before a line overflow event by
  the bank's latency figure. No check at the top level covers a wrap of the
  count. The supersede compare one cycle ahead of the take relies on SOS
  words never arriving in consecutive cycles, which only an assertion checks.
- The block of noise records after SEQ_OVERRUN covers noise records only.
  Front-end, timing and equalizer records on a reused SEQ take whatever
  result the row holds, as in any overrun.
- The read-back budget of the noise statistics (noise-statistics chapter) is
  an argument from the port's load. No test sets up its worst case, an abort
  with both replay streams starting in the same window. At the top level
  `top_replay_np_commit` changes a zone's noise fields between the SOS word
  and the take two cycles later by a copy after an aborted sector, so that
  take is checked on line packets only, never on a replayed sector or against
  a noise record.
- A listed known failure is judged by its failure lines. Unit testbenches
  that print their detailed mismatches in lower case are judged by their
  closing FAIL line and its count only, so `timing_pullin_high` would stay
  known if a different single run failed.
- `top_reset_full` checks that the line FIFO held 1,023 beats through an
  internal counter, and `top_replay_retry_overflow` places its overflow by a
  stall timed from the present pipeline latencies. Both fail rather than
  pass if those change.
- The target harness reads one internal net (`zone_freq_learned`) to split
  the acquisition figures into first reads and learned-frequency sectors, and
  the 20 noise realizations of an acquisition condition are 20 sectors of one
  run on one seed.
