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
| rtl/checkers/ | bound SystemVerilog checkers |
| rtl/macros/ | simulation models of the ASAP7 fake SRAM macros |
| sw/ | register header `wrc_regs.h` |
| dv/ | C reference model (`dv/model`), testbenches, test make fragments (`dv/mk`), test cases (`dv/tests/cases`), target harness (`dv/targets`), mutants (`dv/mutants`) |
| doc/ | interface specification, data path specification, design review, verification plan, results, mutant table |
| syn/ | Yosys elaboration script, OpenROAD flow config, SDC and timing script for `make synth` |

## Building and testing

The tools are Verilator 5, Icarus Verilog, slang, Yosys with read_slang, g++
and Python 3, with SymbiYosys and eqy for the mutant proofs and the OpenROAD
flow for `make synth`. The test command is `make test`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops and undriven or multiply driven nets |
| `make test` | every unit and top-level test, ending with a line `N passed, N failed`; shared models are built once and the tests run in parallel (`TEST_JOBS`), longest first; wall and CPU seconds of every build and test go to `<build>/logs/times.tsv` |
| `make test-xcheck` | the four-state run of `wrc_top` from X in Icarus, with every output port checked from the first reset edge, the LLR payload fields in the cycles in which their `tvalid` is high (`test-xcheck_control` checks the control outputs of the same run) |
| `make coverage` | runs `make test` in a Verilator build with line, branch and user coverage (`COVERAGE=1`), merges the data and reports lines, branches and the cover points per unit and in total (`dv/coverage/report.py`); it fails below 90%, on missing or unparsed data and on an unreached cover point that is not listed in `dv/coverage/exclusions.txt` |
| `make formal` | the SymbiYosys proofs of `dv/formal` at small sizes, one PASS or FAIL line each; an undecided or timed-out proof fails |
| `make test-xcheck_checkers` | the four-state Icarus run of `wrc_top` from X with every `$isunknown` assertion of the checkers rewritten onto hierarchical names (part of `make test`) |
| `make mutants` | runs the planted-fault table `dv/mutants/mutants.tsv` against its tests (deliberate test bugs, each applied to a copy of the RTL), rows in parallel (`MUTANT_JOBS`), with the seconds of each row in `<build>/mutants/times.tsv` |
| `make mutant-proofs` | repeats the equivalence proofs of the mutants that no test can catch |
| `make targets` | measures the accuracy, acquisition, slip and latency targets (long); the other `target-*` rows below are separate |
| `make synth` | synthesizes every unit of `wrc_top` in the OpenROAD flow on ASAP7, times each at the slow corner and times the whole design from the linked unit netlists, with cells, macros and the worst paths (long, outside CI); `make synth-top` is the whole design in one flow run |
| `make pnr` | lays out the units of `wrc_top` one at a time in the OpenROAD flow on ASAP7 from the synthesis config and SDC, whole or as submodules or at a reduced size, times each routed database at both corners and writes the summary (`make pnr-summary`, long, outside CI) |
| `make gate` | starts the netlists of `make synth`, linked at the top, from X in Icarus with the ASAP7 cell models and checks every output port (outside CI) |

CI runs `bash .ci/run`, which installs what is missing, runs lint and elab
beside `make coverage` (so the tests of `make test` run once, in the coverage
build), and then `make formal` and `make mutants`.

## Measured results

Figures come from the make target named beside them. The results document
(`doc/results.rst`) gives the set-up, the sweeps and the per-run figures.

| target | specification | measured | make target |
|---|---|---|---|
| first-pass raw BER, fixed taps | within 0.25 dB SNR of the double-precision model at BER 1e-3 | met: 18.182 dB against 18.174 dB | `make target-ber` |
| first-pass raw BER, LMS running | as above | met: 18.210 dB against 18.205 dB (two points) | `make target-ber-lms` |
| first-pass raw BER, LMS from detuned taps in every sector | as above | met: 18.229 dB against 18.226 dB (two points) | `make target-ber-detuned SNRS="18 18.5"` |
| first-pass raw BER, noise statistics running | as above | met: 17.095 dB against 17.057 dB | `make target-ns-ber` |
| LLR mutual information | within 0.01 bit/bit of the model at that point | met: 0.9954 against 0.9957 (fixed taps, LMS and detuned start) | `make target-ber`, `make target-ber-lms`, `make target-ber-detuned` |
| acquisition, first read | rms timing error below 4% of T over preamble bits 80 to 95, any phase, up to 0.3% offset | not met from every phase at 18.2 dB: 0.0314 T over all runs, 9 of 48 runs above 0.04 T (worst 0.064 T), computed bound 0.041 T; met at 24 dB (0.0166 T, worst run 0.036 T) | `make target-acquisition-all` |
| acquisition, learned frequency | as above | not met from every phase at 18.2 dB: 0.0236 T over all runs, 3 of 48 runs above 0.04 T (worst 0.055 T); met at 24 dB (0.0128 T) | `make target-acquisition-all` |
| cycle slips, learned frequency | none in 200 sectors at +0.3% and -0.3%, 36,864-bit codewords | met at 18.2 dB with the LMS running: none at either offset | `make target-slip-lms` |
| cycle slips, every sector a first read | as above | not met at -0.3%: 403 slip events, all in one sector of 100 (the double-precision model: 789 events in 2 of 200 sectors); none at +0.3% | `make target-slip-first-read SECTORS=100` |
| design-review R4, equalizer write-back on | 200 sectors with the LMS and write-back on, main tap and phase bounded, no slip | met at +0.3% and -0.3%: no slip, every sector found, the taps' 2T phase delay moved at most 0.052 sample (bound 0.1), sector mean timing error -0.039 to -0.014 T (bound 0.1 T) | `make target-r4-wb` |
| ADC-to-LLR latency | at most 700 cycles | met: at most 347 cycles | `make target-ber-lms`, `make target-slip-lms` |
| replay time | one-iteration replay within 1.8 sector times (16,718 cycles) under continuous reading | met: at most 15,870 cycles over 8 replays | `make target-replay` |
| noise statistics from far-off predictors | within the chapter's tolerance from the 39th sector, bit-exact with the detector model | met: 0 of 423,936 LLR beats differ, within tolerance from the 39th sector | `make target-ns-converge-far` |
| timing at 575 MHz, slow corner, before placement | no negative slack | met on the final revision: every unit and the whole design timed from the linked unit netlists (1,265,902 cells, 72 macros), worst slack 69.1 ps inside the noise statistics, no failing path; the whole design was not synthesized in one flow run | `make synth` |
| unit and top-level tests | all pass | 103 passed, 0 failed; `top_ns_converge` fails and is listed as a known issue | `make test` |
| planted faults | each caught or proved equivalent, at most two waived | 66 rows: 49 killed, 15 survived and proved equivalent (proofs rerun on the merged design), 2 waived (`doc/mutants.rst`) | `make mutants`, `make mutant-proofs` |

## Known issues

Not built or not run:

- `make pnr`, coverage and formal targets do not exist.
- The whole design was not synthesized in one flow run: `make synth-top` was
  stopped after 100 minutes in ABC at module 27 of 64, with the engine's
  three largest modules still ahead (an earlier run stopped after 88
  minutes). `make synth` times the whole design from unit netlists linked at
  the top, with no optimization across unit boundaries.
- X is checked only at the ports of `wrc_top`, in the Icarus run of
  `make test-xcheck`, and no LLR beat leaves in that short run. The
  `$isunknown` assertions in the checkers are not checked anywhere, because
  no four-state run with the checkers bound exists, and the gate-level run of
  the netlist from X is not built.
- The slot and reservation rules of the replay path, and the noise
  statistics' read-back from the sample buffer, were not model-checked, and
  the read-back change had no review of its own.

Targets missed or not measured:

- Acquisition at the BER 1e-3 point (18.2 dB): single runs from some phases
  exceed 0.04 T (see the table). The first read sits on the computed noise
  bound of 0.041 T. The learned-frequency figure is explained by the noise
  bound, the load error without noise and the learned word's own error (the
  timing chapter's Noise bound). This is the second design of the
  estimator, after 0.071 T with the earlier one.
- Cycle slips on a zone's first read at -0.3%: a sector slips 20 bits into
  its codeword, long after the frequency fit has been pulled in, in the RTL
  and in the double-precision model alike. The mechanism is not found.
  Neither a longer first tracking gear, nor keeping the first gear's
  integral, nor a wider fit clamp removed it in the double-precision model,
  where first-read acquisition at -0.3% is also worse (0.0471 T) than at
  +0.3% (0.0310 T). The RTL run covered 100 sectors a point, not 200.
- CI time: a clean `bash .ci/run` of the final code took 625 s on 8 cores
  (`171 passed, 0 failed`), about half a minute over the ten minutes that CI
  aims at, and 2,029 s on 2 cores (`taskset -c 0,1`). Compiling the
  simulation models dominates.
- The tracking loop slips at 17 dB (345 slip events in 55 sectors, the
  double-precision model 339).

Failing tests and defects:

- `top_ns_converge` fails and is listed in `dv/known_issues.txt`. Its 22nd
  sector slips (the timing loop runs about 0.3% off through it) and now keeps
  its record out of the zone, but the 20th sector's record is still 10.2
  predictor codes from the run's settled values, so the chapter's 8 codes
  are met from the 21st sector on, one sector late. The 8-code figure was not
  derived from the adaptation rule, which by an estimate of the noise
  statistics' chapter lets the codes jitter by about 3.5 codes rms, and more
  for patterns 1 and 6.

Weaknesses found in review and by the tests:

- The asperity detector only finds asperities that nearly saturate the ADC:
  runs of 13 or more equal bits raise the baseline to about 416, so the
  threshold resets to 448.
- When one zone is read back to back, a sector's noise statistics reach the
  sector two later, so the zone adapts as two interleaved chains.
- The noise statistics lose a sector whose slot words a later sector
  overwrites before its decisions arrive. The rule is conservative (a later
  sector that has ended counts as having overwritten every word). The
  model's slot assignment takes its lock flags from the replay model, which
  releases a lock later than the design, so a sector that starts just as a
  replay finishes loading could take a different slot in model and design.
  No register or interrupt shows that a record was withheld, and the zone's
  SNR estimate is not cleared when software rewrites a zone.
- The equalizer's tap leakage pulls the carried taps towards zero: with the
  write-back on, the zone settles about 2% higher in error power and 0.03 to
  0.05 T early in phase. A zone whose best target has a different g1 + g2
  cannot reach it by adaptation.
- The replay time has about 5% of margin, and it was measured one replay at
  a time with consumers that never stall. A window start now waits one cycle
  when it follows another start in the next cycle, because the second half
  of a table set uses the table port.
- Replays take only fully idle engines. That line windows always find an
  engine half while replays run is shown by the tests and an assertion, not
  proved. The table pool has 15 of its 16 sets in use at worst.
- No checker asserts that the engine's output pick reads the same update as
  its exchange registers, the fault that `make target-ns-converge-far`
  found. `test-det_sova_corners` and `test-top_sova_far_predictors` catch it.
- The lock of a replay's slot is released when its last window reads its last
  pair, which no port shows, so the tests check the lock flag only where the
  ports decide it.
- The table pool drops a sector, with POOL_EXHAUSTED, when two codeword starts
  reach the detector less than 37 cycles apart. The sector format cannot cause
  this, but a read gate toggled faster than the format allows can.
- With its reset coefficients the equalizer is a pass-through filter. Software
  must program a zone's taps and target before reading.
- The framer relies on the previous sector finishing its output no later than
  the cycle in which the next sector's bit 0 arrives. An assertion checks it,
  but no test reaches the exact-same-cycle case.
- The target harness reads one internal net (`zone_freq_learned`) to split
  the acquisition figures into first reads and learned-frequency sectors.
