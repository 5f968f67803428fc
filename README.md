# Watershed-RDC

Watershed-RDC is the read-channel data path of a nearline disk controller.
It takes four 6-bit ADC samples a cycle at 575 MHz (2.3 GS/s, baud-rate
sampled) and delivers 6-bit bit LLRs on AXI4-Stream. The RTL is
Verilog-2005 with bound SystemVerilog checkers, targeting ASAP7 with a single
clock.

```
 adc ──> frontend ──> timing ──> aligner ──> equalizer ──> framer ──> detector bank ──> line FIFO ──> m_axis_llr
          │   ▲        5 lanes    4 lanes       │  tentative            4 x NP-SOVA
   vga/offset │                                 │  decisions            reassembler
        (AFE) └──── DC loop ◄───────────────────┤
                     timing tracking ◄──────────┘
 apb ──> registers, zone banks, status, interrupts (to every unit)
```

## Features

See the known-issues list below for what is not built yet.

- Front end with DC and baseline-wander restoration (AFE offset code plus a
  digital fine correction), quadratic MR-asymmetry correction and an AGC loop
  driving the 7-bit VGA code.
- Timing recovery with a five-lane cubic Farrow interpolator, an NCO that
  yields 3, 4 or 5 samples a cycle, zero-phase start on the 2T preamble,
  acquisition with a frequency preset and decision-directed tracking.
- Elastic aligner that packs the interpolated samples into 4-sample words and
  flushes each sector with padded erased lanes.
- 16-tap equalizer with 8-bit output, a monic 3-tap GPR target and a tentative
  detector whose decisions drive the loops and the framer.
- Framer with primary and alternate 32-bit sync marks and Hamming thresholds,
  codeword realignment and read-gate abort.
- Detector bank with four radix-4 16-state NP-SOVA engines on 512-bit windows,
  per-sector coefficient table sets and an in-order reassembler.
- Line LLR stream with a 1,024-beat FIFO whose overflow is flagged in band and
  in the status.
- APB4 registers with per-zone staging and live banks, write-back gated by the
  sector's sync result, status and interrupts.

## Layout

| folder | contents |
|---|---|
| rtl/ | RTL, file lists (`wrc_top.f` for synthesis, `wrc_sim.f` for checkers and macro models), shared definitions `wrc_defs.vh` |
| rtl/checkers/ | bound SystemVerilog checkers |
| rtl/macros/ | simulation models of the ASAP7 fake SRAM macros |
| sw/ | register header `wrc_regs.h` |
| dv/ | C reference model (`dv/model`), testbenches, test make fragments (`dv/mk`), mutants (`dv/mutants`) |
| doc/ | interface specification, data path specification, design review, verification plan, results |
| syn/ | elaboration script for Yosys |

## Building and testing

The tools are Verilator 5, slang, Yosys with read_slang, g++ and Python 3,
with SymbiYosys and eqy for the mutant proofs. The test command is `make test`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops and undriven or multiply driven nets |
| `make test` | every unit and top-level test, ending with a line `N passed, N failed` |
| `make mutants` | runs the planted-fault table `dv/mutants/mutants.tsv` against its tests (deliberate test bugs, each applied to a copy of the RTL) |
| `make mutant-proofs` | repeats the equivalence proofs of the mutants that no test can catch |
| `make targets` | measures the accuracy, acquisition, slip and latency targets (long) |
| `make synth` | synthesizes the whole of `wrc_top` in the OpenROAD flow on ASAP7 and times it at the slow corner, with cells per unit, macros and the worst paths (long, outside CI) |

CI runs `bash .ci/run`, which installs what is missing and runs lint, elab,
`make test` and `make mutants`.

## Measured results

Figures come from the make target named beside them. The results document
(`doc/results.rst`) gives the set-up, the sweeps and the per-run figures.

| target | specification | measured | make target |
|---|---|---|---|
| first-pass raw BER | within 0.25 dB SNR of the double-precision model at BER 1e-3 | met: BER 1e-3 at 18.18 dB against 18.17 dB for the model, 0.008 dB apart | `make target-ber` |
| LLR mutual information | within 0.01 bit/bit of the model at that point | met: 0.9953 against 0.9956 bit/bit, 0.0003 apart | `make target-ber` |
| acquisition | rms timing error below 4% of T over preamble bits 80 to 95, any phase, up to 0.3% offset | not met: 0.071 T at 18 dB (worst run 0.128 T), 0.037 T at 24 dB (worst run 0.065 T) | `make target-acquisition` |
| cycle slips | none in 200 sectors at +0.3% and -0.3%, 36,864-bit codewords | not met at the BER 1e-3 point: none at 20 dB, 12,980 and 287 slip events at 18.5 dB, 16,910 and 515 at 18 dB (+0.3% and -0.3%) | `make target-slip` |
| ADC-to-LLR latency | at most 700 cycles | met: at most 332 cycles | `make target-ber`, `make test-det_top_llr` |
| replay time | one-iteration replay within 1.8 sector times | not measured, replay is not built | |
| unit and top-level tests | all pass | 46 passed, 0 failed | `make test` |
| planted faults | each caught or proved equivalent, at most two waived | 30 rows: 21 killed, 8 proved equivalent, 1 waived (`doc/mutants.rst`) | `make mutants`, `make mutant-proofs` |

## Known issues

Features not built yet:

- The sample buffer and replays. `m_axis_rllr` never presents a beat, and
  every packet on `s_axis_ext` is accepted and dropped with the EXT_DROP
  status, because no sector is buffered.
- Sign-error LMS adaptation of the equalizer taps and target. The equalizer
  runs as a static FIR with its committed coefficients.
- Noise statistics: predictor and variance adaptation, per-pattern MSE and the
  SNR estimate. The detector uses the zone coefficients as written.
- Thermal-asperity detection. The front end already delays its sample path to
  make room for the flag, but nothing raises it.
- Coverage, formal proofs, synthesis of the full design and place and route
  are not yet run (`make synth` and `make pnr` do not exist yet).

Targets missed or not measured:

- Acquisition: the rms timing error over preamble bits 80 to 95 is 0.071 T
  at 18 dB and 0.037 T at 24 dB, with worst runs of 0.128 T and 0.065 T,
  against the specification's 0.04 T. The double-precision model misses in
  the same way, so the algorithm and not its fixed-point form is short. The
  noise of the preamble frequency estimate dominates; no setting of the
  existing registers meets the target.
- Cycle slips: none in 200 sectors at 20 dB, but thousands of slip events at
  18 and 18.5 dB, near the BER 1e-3 point, at +0.3% offset. The tracking loop
  needs a shorter delay or a detector gain normalized to the target.
- Replay time: not measured, because replays are not built.
- The unit test of the timing loop (`test-timing_slip`) runs with its own
  gains and an ideal decision stand-in, not with the reset gains, so it does
  not show the slips above.

Weaknesses found in review and by the tests:

- A standalone pre-placement timing check of one engine's register exchange
  missed 575 MHz by about 2 ps on two paths at the slow corner. One engine is
  about 160,000 generic cells, so four engines are far past the size that
  places and routes whole.
- The table pool drops a sector, with POOL_EXHAUSTED, when two codeword starts
  reach the detector less than 37 cycles apart. The sector format cannot cause
  this, but a read gate toggled faster than the format allows can.
- The frequency preset and refinement of the timing unit replace a frequency
  written back to the zone, so software must turn them off once a zone holds a
  learned frequency.
- With its reset coefficients the equalizer is a pass-through filter, and the
  decision-directed tracking loop drifts on the reference channel. Software
  must program a zone's taps and target before reading.
- The `$isunknown` assertions in the checkers cannot fire under Verilator's
  two-state simulation.
- With line traffic alone no line window ever queues behind another, so that
  path of the scheduler has not been exercised.
- `s_apb_pready` and `s_axis_ext_tready` follow `rst_n` through gates, so the
  timing constraints must budget an input-to-output path for them.
- The table pool was sized from the format's shortest spacing of codeword
  starts without the jitter that the aligner backlog adds to their arrival at
  the detector.
- The extrinsic input takes every beat and drops it. A test checks the
  acceptance after reset, but no prior reaches a detector yet.
- The framer relies on the previous sector finishing its output no later than
  the cycle in which the next sector's bit 0 arrives. An assertion checks it,
  but no test reaches the exact-same-cycle case.
