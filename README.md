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

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Latency, latest lane to beam beat | at most 48 clocks | 20 clocks | `make test` (`uc2_bitexact`) |
| Null depth, quantized optimum weights, on the RTL outputs | at least 50 dB | 69.8 dB | `make test` (`null_depth`) |
| Beam samples bit-exact against the model | all | all, 21,282 beats per beam in one run | `make test` (`uc2_bitexact`) |

## Known issues

