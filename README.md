# Narmada-DBF

Narmada-DBF is a 16-element, four-beam wideband adaptive receive beamformer for
a 28 GHz radio. It takes two complex 12-bit samples per element per clock at
368.64 MHz (737.28 Msps per element), calibrates each element with an 8-tap
FIR, and forms every beam as a 4-tap space-time dot product. Each beam adapts
on chip as a generalized sidelobe canceller in the folded form
`w = wd − B·wa`, with normalized LMS on decimated snapshots.

```
 16 lanes ─► ingest ─► equalizer ─┬─► combiner ─► beam out ─► 4 × AXI4-Stream
 frame pulse  ▲  ▲         ▲      │      ▲
              │  │         │      ├─► snapshot former ─► engine ─► commit ─┐
 schedule ────┘  │ playback│      ├─► covariance        (pages)            ▼
                 └─ capture ◄─────┘   beams, weights            weight banks
 APB4 ─► register file ─► every unit        capture ─► AXI4 master (drain, fill)
```

## Features

- Per-lane 16-word elastic deskew to the SYSREF-aligned frame pulse, up to 8
  clocks of lane skew, marker and valid checks, automatic realignment, element
  masking, overrange flags, and a 64-bit sample index that nothing but the
  clock moves.
- 8-tap complex equalizer per element with shadow and active banks.
- 512 complex multipliers in the combiner, exact sums, one rounding step and
  saturation, with a programmable output shift per beam.
- Shadow and active weight banks per beam, swapped at an exact sample index.
- Beam schedule: 32 time-tagged commands, one armed slot per target, bank
  swaps, equalizer swaps, mask changes, engine control and capture start on an
  exact sample, odd indices included.
- Adaptation engine: 64-lane complex MAC array, two constraint pages per beam
  in 16 RAM macros, NLMS with power-of-two step, leakage, acquisition and
  tracking settings, Newton-refined reciprocal, divergence guard, per-beam
  freeze, commits every K updates in auto-swap or scheduled-swap mode.
- Covariance estimator (16 × 16 Hermitian, block or exponential averaging)
  and a 1 Mbit capture buffer with drain and fill over AXI4 and playback into
  the ingest.
- APB4 register file with a level interrupt and 32-bit saturating counters.
  The C register header is `include/ndb_regs.h`.

The specification is `doc/interface.rst`, with the design in
`doc/architecture.rst`, the growth and rounding plan and the finite-precision
study in `doc/precision.rst`, the test plan in `doc/verification.rst` and the
review table in `doc/design_review.rst`.

## Building and testing

The tools are those of the machine image (Verilator, slang, Yosys, gcc,
Python 3). `.ci/run` checks for them and installs NumPy and SciPy into a venv
under `build/`.

| Command | What it does |
|---|---|
| `make test` | SciPy cross-check of the double-precision model, top-level tests, engine tests |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, an undriven or multiply driven net |
| `make mutants` | runs the mutant table (deliberate faults, on copies) |
| `make -C dv/model precision` | the null-depth study tables |
| `bash .ci/run` | what CI runs |

The reduced build is `NumElem=4 NumBeam=1` of the same RTL. Every figure below
is measured at full size.

## Measured results

Every figure is from a run of the make target named beside it, at full size
(16 elements, 4 beams).

| Figure | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Latency, latest lane to beam beat | at most 48 clocks | 20 clocks | `make test` (`uc2_bitexact`) |
| Beam samples bit-exact against the model, continuous | every sample | 21,282 beats per beam, none lost or duplicated | `make test` (`uc2_bitexact`) |
| Null depth, quantized optimum weights, on the RTL outputs | at least 50 dB | 69.8 dB (worst of two interferers, 16-QAM) | `make test` (`null_depth`) |
| Null depth after calibration of injected lane mismatch | at least 50 dB | 22.5 dB before, 69.2 dB after | `make test` (`uc4_calibration`) |
| Adaptive SINR, all four beams, random start | within 3 dB of the optimum within 4,096 updates | within 3 dB from update 2,672 to 2,744, 14.1 to 14.3 dB against 15.95 dB | `make test` (`uc1_converge`) |
| Longest gap between updates of a beam, four beams at L = 63 | at most 400 clocks | 262 clocks | `make test` (`update_rate`) |
| Largest step against an abrupt interferer 30 dB above the user | guard trips | trips on the second snapshot | `make test` (`guard_trip`) |
| Interferer inside the main lobe, derivative constraints | | 1.3 dB below the constrained optimum after 383 updates | `make test` (`mainlobe_derivative`) |
| Column commit wait while the engine runs | at most 80 clocks (specification) | 59 clocks | `make test` (`column_commit_running`) |
| Committed weights against the distortionless constraint | within the stated bound | worst 0.131 of the bound over 240 commits | `make test` (`distortionless`) |
| Worst setup slack at the slow corner, 368.64 MHz, per unit before placement | no negative slack | +503 ps (engine) to +1,677 ps (beam out), every unit positive | `make synth` (syn/results.rst) |
| Cells at full size, sum of the units | | 5.57 million, 32 RAM macros | `make synth` (syn/results.rst) |

The step-size sweep (`mu_sweep`, mean SINR in dB over updates 2,048 to 3,072,
interferer angular rate in degrees per update against the tracking step
``2^-k``):

| Rate | k=3 | k=4 | k=5 | k=6 | k=7 | k=8 | k=9 |
|---|---|---|---|---|---|---|---|
| 0 | 10.23 | 12.22 | 13.67 | 14.44 | 14.13 | 11.83 | 8.77 |
| 0.001 | 10.26 | 12.27 | 13.70 | 14.11 | 12.82 | 9.84 | 6.81 |
| 0.004 | 10.24 | 12.14 | 12.96 | 11.82 | 9.24 | 6.64 | 4.86 |

The finite-precision study of null depth is in doc/precision.rst
(`make -C dv/model precision`). The formal results are in doc/formal.rst
(`make formal`).

## Known issues

Each line is a feature not yet built, a missed target, a failing test or a
weakness found, with its reason.

- `uc1_multiuser` (engine testbench) fails and is listed in
  `dv/engine_tb/known_fail.txt`. With four users at four look directions each
  beam must also null the three other users, and at the default tracking step
  (k = 7) those modes do not come within 3 dB of the optimum in 4,096 updates.
  The model alone gives the same result, so it is the step setting, not the
  RTL. The requirement's scenario (one user, all beams) passes.
- `make synth` times each unit on its own at full size, before placement and
  with 30% port budgets, because the whole block does not fit this machine's
  memory in one run. The complex multiplier and adder tree are mapped once per
  unit and timed as models (syn/results.rst says how the figures are
  composed). Paths through the top level's own glue are not timed.
- `make coverage` and `make pnr` do not exist yet, so line, branch and cover
  point coverage and the layout are not measured.
- Mutant survivors, so their units' shares are not yet in CI
  (`dv/mutants_ci.txt` lists the units whose mutants are all killed): M009
  (weight banks, a shadow read that also writes), M020, M022 and M024
  (adaptation: an event-valid value after apply, a snapshot event-drop
  condition, the page write protection), and M026 (capture packer start
  value). M020 looks equivalent but is not proved so. The beam output unit has
  no row in the table.
- CI takes far longer than the ten-minute aim, because every mutant rebuilds
  the full-size testbench (about 2.5 minutes a build on this machine).
- The formal proofs of the schedule and the snapshot former are bounded (12 and
  20 clocks). A deliberate bug in which the head arms while its slot is still
  armed needs more depth and was not caught (doc/formal.rst).
- A soft reset that lands while a guard-trip commit is pending loses the trip,
  and the beam stays unfrozen.
- Events already past the ingest when a soft reset starts still act (a swap in
  the pipeline still happens).
- The covariance unit double-buffers its readout copy in flops, about 32.5 kbit
  against the plan's 22 kbit.
- One adapting beam alone is updated at most once per about 190 clocks,
  because a beam's next pass waits for its write-back.
- Playback needs a power-of-two element count, and the capture buffer keeps its
  full 16 macros in the reduced build.
- `ndb_regs.sv` is about 720 lines, past the house limit of about 600 lines of
  logic for one file.
- Use case 4 is closed from captured element data. Calibration from the
  covariance readout is not tested.
- The auto-swap commit's exact beat is not fixed by the specification, and the
  top-level tests learn it from the `tuser` new-bank flag.
