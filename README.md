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
  sector's target.
- 16-tap equalizer ahead of the aligner, on the interpolator's 3, 4 or
  5-sample words, with 8-bit output, a monic 3-tap GPR target, a
  decision-feedback tentative detector, and sign-error LMS on 13 taps (the
  cursor and both neighbours held) and on the target, with per-zone steps and
  freeze by register and by erasure. With adaptation frozen it equals the
  static filter bit for bit.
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
  per-sector coefficient table sets, replay windows on engines the line pass
  leaves free, and an in-order reassembler with a line and a replay context.
- Line LLR stream with a 1,024-beat FIFO whose overflow is flagged in band and
  in the status, and a replay LLR stream in the same format.
- Noise statistics that adapt the per-pattern predictors and log-variances
  from the line decisions, report per-pattern MSE and an SNR estimate, and
  write their results back to the sector's zone.
- APB4 registers with per-zone staging and live banks, write-back gated by the
  sector's sync result, status and interrupts. `s_apb_pready` and `irq` leave
  from flip-flops.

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
| `make test-xcheck` | the four-state run of `wrc_top` from X in Icarus, with every output port checked in every cycle from the first reset edge (`test-xcheck_control` checks the control outputs of the same run) |
| `make mutants` | runs the planted-fault table `dv/mutants/mutants.tsv` against its tests (deliberate test bugs, each applied to a copy of the RTL), rows in parallel (`MUTANT_JOBS`), with the seconds of each row in `<build>/mutants/times.tsv` |
| `make mutant-proofs` | repeats the equivalence proofs of the mutants that no test can catch |
| `make targets` | measures the accuracy, acquisition, slip and latency targets (long); the other `target-*` rows below are separate |
| `make synth` | synthesizes the units of `wrc_top` in the OpenROAD flow on ASAP7 and times them at the slow corner, with cells, macros and the worst paths (long, outside CI) |

CI runs `bash .ci/run`, which installs what is missing, runs lint and elab
beside `make test`, and then `make mutants`.

## Measured results

Figures come from the make target named beside them. The results document
(`doc/results.rst`) gives the set-up, the sweeps and the per-run figures.

| target | specification | measured | make target |
|---|---|---|---|
| first-pass raw BER, fixed taps | within 0.25 dB SNR of the double-precision model at BER 1e-3 | met: 18.182 dB against 18.174 dB | `make target-ber` |
| first-pass raw BER, LMS running | as above | met: 18.164 dB against 18.186 dB (two points) | `make target-ber-lms` |
| first-pass raw BER, noise statistics running | as above | met: 17.095 dB against 17.057 dB | `make target-ns-ber` |
| LLR mutual information | within 0.01 bit/bit of the model at that point | met: 0.9954 against 0.9957 (fixed taps), 0.9956 against 0.9956 (LMS) | `make target-ber`, `make target-ber-lms` |
| acquisition, first read | rms timing error below 4% of T over preamble bits 80 to 95, any phase, up to 0.3% offset | not met from every phase at 18.2 dB: 0.0306 T over all runs, 8 of 48 runs above 0.04 T (worst 0.070 T), computed bound 0.041 T; met at 24 dB (0.0158 T, worst run 0.033 T) | `make target-acquisition-all` |
| acquisition, learned frequency | as above | not met from every phase at 18.2 dB: 0.0268 T over all runs, 5 of 48 runs above 0.04 T (worst 0.049 T); met at 24 dB (0.0145 T, worst run 0.026 T) | `make target-acquisition-all` |
| cycle slips | none in 200 sectors at +0.3% and -0.3%, 36,864-bit codewords | met at 18.2 dB with the LMS running: none at either offset | `make target-slip-lms` |
| ADC-to-LLR latency | at most 700 cycles | met: at most 378 cycles | `make target-slip-lms`, `make target-ber` |
| replay time | one-iteration replay within 1.8 sector times (16,718 cycles) under continuous reading | met: at most 15,869 cycles over 8 replays | `make target-replay` |
| timing at 575 MHz, slow corner, before placement | no negative slack | not measured on this revision: on the RTL before the reworked sample path, replay and noise statistics were merged, the front end, timing, equalizer, aligner, framer, registers and the engine's survivor unit met it (worst 2.0 ps, a port path of the front end); the whole engine and the detector bank did not finish | `make synth` |
| unit and top-level tests | all pass | 89 passed, 0 failed; `top_ns_converge` fails and is listed as a known issue | `make test` |
| planted faults | each caught or proved equivalent, at most two waived | 53 rows: 38 killed, 13 survived and listed as proved equivalent (proofs not yet rerun on this revision), 2 waived (`doc/mutants.rst`) | `make mutants`, `make mutant-proofs` |

## Known issues

Not built or not run:

- `make pnr`, coverage and formal targets do not exist. `make synth` runs unit
  by unit, because the whole design did not finish synthesis within 88
  minutes. The run of the detector bank stops at the netlist read (the
  black-boxed engine keeps its parameters), and the whole engine has not
  finished. Of the engine only the survivor unit is measured: 114,547 cells,
  with 894 ps of slack between registers. Every synthesis figure was taken on
  the RTL before the reworked sample path, the replay path and the noise
  statistics were merged, so none of the new or reworked units has been
  synthesized.
- X is checked only at the ports of `wrc_top`, in the Icarus run of
  `make test-xcheck`. The `$isunknown` assertions in the checkers are not
  checked anywhere, because no four-state run with the checkers bound exists,
  and the gate-level run of the netlist from X is not built.
- The noise statistics keep their own ring of samples (1,024 x 32 bits)
  instead of reading them back from the sample buffer, whose read-back port
  is tied idle.
- The slot and reservation rules of the replay path were not model-checked.

Targets missed or not measured:

- Acquisition at the BER 1e-3 point (18.2 dB): single runs from some phases
  exceed 0.04 T (see the table). The first read sits on the computed noise
  bound, and the learned-frequency figure is above its computed bound of
  0.021 T for a reason not found. This is the second design of the
  estimator, after 0.071 T with the earlier one.
- The BER from a detuned equalizer start was measured over three sectors
  (9.8e-4 at 18.2 dB), not over 2 x 10^6 bits a point.
- CI time: a clean `bash .ci/run` took 23 minutes on 8 idle cores before the
  models were compiled at `-O1` and `-O0`, the shared models were built two
  at a time and lint and elab were moved beside the tests. With those
  changes, a clean run on the shared 8-core machine (load average 9 to 54)
  took 2,460 s and 4,208 s of CPU time: 2,484 s for `make test` and 1,450 s
  for the mutant rows. The same run held to two cores (`taskset -c 0,1`),
  beside it and under the same load, took 2,865 s and 4,130 s of CPU time.
  The CPU time alone puts CI at no less than 9 minutes on 8 idle cores and
  34 minutes on 2, against the ten minutes that CI aims at. Compiling the simulation models dominates. A mutant whose change alters
  the generated root header recompiles nearly its whole model, because every
  C++ file includes that header.
- The tracking loop slips at 17 dB (345 slip events in 55 sectors, the
  double-precision model 339).

Failing tests and defects:

- `xcheck` fails and is listed in `dv/known_issues.txt`: from X, the data
  fields (`tdata`, `tkeep`, `tlast`, `tuser`) of the replay LLR stream are X
  from the first reset edge and those of the line LLR stream from the first
  cycle after the release, while `tvalid` is low. Every control output is
  known (`xcheck_control` passes).

- `top_ns_converge` fails and is listed in `dv/known_issues.txt`: two
  sectors at 18.2 dB report an SNR of 8.9 dB instead of 12.4 dB, and their
  write-back records move the zone outside the chapter's convergence bound.
  Records of disturbed sectors are written back like any other.
- `make target-ns-converge-far`, started from predictors far from their
  settled values, shows two LLR beats and one decision that differ from the
  detector model. The cause, in the detector bank or its model, is not found.
- With the equalizer write-back (CTRL.WB_EQ) on, the LMS carries tap drift
  from sector to sector and sectors lose sync after tens of sectors. The
  equalizer chapter tells software to leave WB_EQ at 0, its reset value, so
  design-review finding R4 holds only with that write-back off.

Weaknesses found in review and by the tests:

- The asperity detector only finds asperities that nearly saturate the ADC:
  runs of 13 or more equal bits raise the baseline to about 416, so the
  threshold resets to 448.
- When one zone is read back to back, a sector's noise statistics reach the
  sector two later, so the zone adapts as two interleaved chains.
- The replay time has about 5% of margin, and it was measured one replay at
  a time with consumers that never stall.
- Replays take only fully idle engines. That line windows always find an
  engine half while replays run is shown by the tests and an assertion, not
  proved. The table pool has 15 of its 16 sets in use at worst.
- The lock of a replay's slot is released when its last window reads its last
  pair, which no port shows, so the tests check the lock flag only where the
  ports decide it.
- `s_axis_ext_tready` is a register ANDed with `rst_n`, so the timing
  constraints must budget an input-to-output path for it.
- The table pool drops a sector, with POOL_EXHAUSTED, when two codeword starts
  reach the detector less than 37 cycles apart. The sector format cannot cause
  this, but a read gate toggled faster than the format allows can.
- With its reset coefficients the equalizer is a pass-through filter. Software
  must program a zone's taps and target before reading.
- The framer relies on the previous sector finishing its output no later than
  the cycle in which the next sector's bit 0 arrives. An assertion checks it,
  but no test reaches the exact-same-cycle case.
