# Narmada-DBF

Narmada-DBF is a 16-element, four-beam wideband adaptive receive beamformer for
a 28 GHz radio. It takes two complex 12-bit samples per element per clock at
368.64 MHz (737.28 Msps per element), calibrates each element with an 8-tap
FIR, and forms every beam as a 4-tap space-time dot product. Each beam adapts
on chip as a generalized sidelobe canceller in the folded form
`w = wd − B·wa`, with normalized LMS on decimated snapshots.

This is release 1.0. `doc/release.rst` lists every feature with the tests that
check it and every measured figure with the make target that measured it.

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
  clock moves (`make test`: `skew_realign`, `late_lane_no_delay`,
  `saturate_lane`, `regs`).
- 8-tap complex equalizer per element with shadow and active banks
  (`uc2_bitexact`, `eq_swap_copy`).
- 512 complex multipliers in the combiner, exact sums, one rounding step and
  saturation, with a programmable output shift per beam (`uc2_bitexact`,
  `null_depth`, `saturate_lane`).
- Shadow and active weight banks per beam, swapped at an exact sample index
  (`sched_swaps`, `adapt_sched_swap`, `shadow_readback`, and `make formal`).
- Beam schedule: 32 time-tagged commands, one armed slot per target, bank
  swaps, equalizer swaps, mask changes, engine control and capture start on an
  exact sample, odd indices included. A soft reset cancels every timed event
  that has not yet acted, on all of its targets, and clears every beat in
  flight (`sched_swaps`, `sched_rules`, `resteer_slot`, `reset_soft`,
  `reset_soft_short`, and `make formal`).
- Adaptation engine: 64-lane complex MAC array, two constraint pages per beam
  in 16 RAM macros, NLMS with power-of-two step, leakage, acquisition and
  tracking settings, Newton-refined reciprocal, divergence guard that
  completes through a soft reset, per-beam freeze, commits every K updates in
  auto-swap or scheduled-swap mode, and `AD_SWAP_INDEX`, the sample from which
  an engine commit is live (`bitexact_wa`, `uc1_converge`, `update_rate`,
  `guard_trip`, `guard_soft_reset`, `thaw_resume`, `adapt_autoswap`,
  `distortionless`, `snap_drop`, and `make formal`).
- Covariance estimator (16 × 16 Hermitian, block or exponential averaging)
  and a 1 Mbit capture buffer (elements, beams or weight trajectories) with
  drain and fill over AXI4 and playback into the ingest (`cov_block`,
  `cov_exp`, `capture_sources`, `capture_trajectory`, `capture_full_buffer`,
  `drain_fill`, `playback`, `uc4_calibration`, `uc4_cov_calibration`).
- APB4 register file with a level interrupt and 32-bit saturating counters.
  The C register header is `include/ndb_regs.h` (`regs`, `backpressure`,
  `staging_window`; the header is compiled as C and C++ in `make lint`).

The specification is `doc/interface.rst`, with the design in
`doc/architecture.rst`, the growth and rounding plan and the finite-precision
study in `doc/precision.rst`, the test plan in `doc/verification.rst`, the
proofs in `doc/formal.rst`, the review table in `doc/design_review.rst` and
the release note in `doc/release.rst`. The tests named above run in
`make test`.

## Building and testing

The tools are those of the machine image (Verilator, slang, Yosys with
read_slang, SymbiYosys, gcc, Python 3, and the OpenROAD flow scripts with the
ASAP7 platform in `$FLOW_HOME`). `bash .ci/run` is the test command. It checks
for the tools, installs what is missing, and runs the make targets below.

| Command | What it does |
|---|---|
| `make test` | SciPy cross-check of the double-precision model, top-level tests, engine tests |
| `make coverage` | line, branch and cover-point coverage of the RTL over both testbenches, from the data files that `make test` leaves |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, and the register header compiled as C and C++ |
| `make xinit` | tests of `dv/tb/xinit_tests.txt` with three X-initialization seeds each, output and stimulus digests compared (CI runs it at full size on the test build) |
| `make elab` | Yosys reads the whole design and fails on a latch, a loop, an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at small sizes, and a Verilator run of every property's SVA copy |
| `make mutants-ci` | the mutant table (deliberate test bugs, each applied to a copy) of the units in `dv/mutants_ci.txt`, which now lists every unit with rows |
| `make synth`, `make synth-reduced` | synthesis and slow-corner timing, outside CI |
| `make pnr` | layout of each unit at a reduced size, outside CI |
| `make gates` | gate-level checks on a netlist of the reduced build, outside CI |
| `make -C dv/model precision` | the null-depth study tables |

The reduced build is `NumElem=4 NumBeam=1` of the same RTL. It serves lint,
elaboration and the mutants whose tests support it. Every figure below is
measured at full size unless the row says otherwise.

## Measured results

| Figure | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Latency, latest lane to beam beat | at most 48 clocks | 20 clocks | `make test` (`uc2_bitexact`) |
| Beam samples bit-exact against the model, continuous | every sample | 21,282 beats per beam, none lost or duplicated | `make test` (`uc2_bitexact`) |
| Null depth, quantized optimum weights, on the RTL outputs | at least 50 dB | 69.8 dB (worst of two interferers, 16-QAM) | `make test` (`null_depth`) |
| Null depth after calibration from captured element data | at least 50 dB | 22.5 dB before, 69.2 dB after | `make test` (`uc4_calibration`) |
| Null depth after calibration from the covariance readout (gain and phase from `WIN_COV`, shape from captured rows) | at least 50 dB | 22.3 dB before, 31.8 dB with gain and phase only, 59.4 dB after | `make test` (`uc4_cov_calibration`) |
| Adaptive SINR, all four beams, random start | within 3 dB of the optimum within 4,096 updates | within 3 dB from update 2,672 to 2,744, 14.1 to 14.3 dB against 15.95 dB | `make test` (`uc1_converge`) |
| Longest gap between updates of a beam, four beams at L = 63 | at most 400 clocks | 262 clocks | `make test` (`update_rate`) |
| Largest step against an abrupt interferer 30 dB above the user | guard trips | trips on the second snapshot | `make test` (`guard_trip`) |
| Guard trip met by a soft reset on any clock of it | a counted trip completes (specification) | completes at all 47 offsets of a 1- or 4-clock soft reset, `wd` swapped, beam frozen, one trip pulse | `make test` (`guard_soft_reset`) |
| Auto-swap after its snapshot | at most 2,048 samples (specification) | 140 to 488 samples (K = 1 to 4) | `make test` (`adapt_autoswap`) |
| Interferer inside the main lobe, derivative constraints | | 1.3 dB below the constrained optimum after 383 updates | `make test` (`mainlobe_derivative`) |
| Column commit wait while the engine runs | at most 80 clocks (specification) | 59 clocks | `make test` (`column_commit_running`) |
| Committed weights against the distortionless constraint | within the stated bound | worst 0.131 of the bound over 240 commits | `make test` (`distortionless`) |
| Snapshots dropped at a 64-clock interval, four beams at L = 56 | every drop counted (specification) | 58 of 82 dropped and counted exactly, 24 taken, 96 pass records bit-exact; 4 snapshots on invalid beats counted after a realignment | `make test` (`snap_drop`) |
| Whole capture buffer: capture, drain and fill | all 256 rows (1 Mbit) | 256 rows bit-exact through a 512-burst drain, 256 filled rows read back exactly through `WIN_CAPTURE` | `make test` (`capture_full_buffer`) |
| Soft resets of 3 to 48 clocks in a running stream | no beat or covariance term from before the soft reset (specification) | 30 of 30 cases, beam beats and `WIN_COV` bit-exact against the model | `make test` (`reset_soft_short`) |
| Line coverage of the shipped RTL, both testbenches | at least 90% | 99.6% (1,511 of 1,517) | `make coverage` |
| Branch coverage of the shipped RTL | at least 90% | 98.2% (717 of 730) | `make coverage` |
| Test-plan cover points | every point hit | 24 of 24 hit | `make coverage` |
| Mutants (deliberate test bugs on copies) | 30 rows, at most two waived | 29 killed, 1 waived (M026), 0 survived | `make mutants-ci` |
| Formal proofs | every task passes | 9 of 9 tasks (3 unbounded, 3 bounded at 14, 20 and 32 clocks, 3 cover), and the Verilator run of every SVA copy | `make formal` |
| CI wall time, 8 cores | under 30 minutes | 1,293 s (21.6 minutes from a clean clone, empty HOME, beside two layout runs and a gate netlist build); 801 s without other load at an earlier revision with fewer tests and no X-initialization step | `bash .ci/run` |
| CI wall time, pinned to 2 cores (`taskset -c 0,1`) | well inside two hours | 1,915 s (32 minutes from a clean clone, empty HOME), at an earlier revision with fewer tests and no X-initialization step | `bash .ci/run` |
| Worst setup slack at the slow corner, whole block in one timing run (units, paths between them, top-level glue), reduced build, before placement | no negative slack | +833 ps (synchronized reset to `m_axi_wvalid`) | `make synth-reduced` (syn/results_reduced.rst) |
| Worst setup slack at the slow corner, whole block at full size in one timing run (11 units, 5.58 million cells, paths between units, top-level glue), before placement | no negative slack | +233 ps (synchronized reset to `m_axi_wvalid`), total negative slack 0 | `make synth` (syn/results.rst) |
| Worst setup slack at the slow corner, per unit at full size with 30% port budgets | no negative slack | +505 ps (covariance) to +1,677 ps (beam out), every unit positive | `make synth` (syn/results.rst) |
| Layout of beam_out (4 beams, 1,680 cells) | routed, no DRC, no negative slack at WC and BC | 0 DRC, 0 unrouted, WC setup +955 ps, hold +51 ps, BC setup +1,024 ps, hold +50 ps | `make pnr` (syn/pnr_results.rst) |
| Layout of regs (4 elements, 1 beam, 15,038 cells) | routed, no DRC, no negative slack at WC and BC | 0 DRC, 0 unrouted, WC setup +953 ps, hold +28 ps, BC setup +1,028 ps, hold +50 ps | `make pnr` (syn/pnr_results.rst) |
| Layout of ingest (2 elements, 1 beam, 12,977 cells) | routed, no DRC, no negative slack at WC and BC | 0 DRC, 0 unrouted, WC setup +713 ps, hold +23 ps, BC setup +917 ps, hold +42 ps | `make pnr` (syn/pnr_results.rst) |
| Gate-level reset from X, reduced netlist in Icarus | every control output known | 9 of 10 outputs known in all 68 clocks, `m_axi_wlast` unknown (netlist of `59f43d6`, before `WLAST` was given a reset) | `make gates` (doc/verification.rst) |
| Gate-level `uc2_bitexact`, reduced netlist against the model | passes | not run, the Verilator build of the netlist ran out of memory | `make gates` (doc/verification.rst) |

The step-size sweep (`mu_sweep`, mean SINR in dB over updates 2,048 to 3,072,
interferer angular rate in degrees per update against the tracking step
``2^-k``):

| Rate | k=3 | k=4 | k=5 | k=6 | k=7 | k=8 | k=9 |
|---|---|---|---|---|---|---|---|
| 0 | 10.23 | 12.22 | 13.67 | 14.44 | 14.13 | 11.83 | 8.77 |
| 0.001 | 10.26 | 12.27 | 13.70 | 14.11 | 12.82 | 9.84 | 6.81 |
| 0.004 | 10.24 | 12.14 | 12.96 | 11.82 | 9.24 | 6.64 | 4.86 |

The finite-precision study of null depth is in doc/precision.rst
(`make -C dv/model precision`).

Layout runs unit by unit at the reduced sizes of `syn/pnr/units.txt`, from one
flow configuration (`syn/pnr/config.mk`) and one SDC (`syn/pnr/ndb_pnr.sdc`,
separate minimum and maximum delays on every port), because the whole block is
about 5.6 million cells. The sizes are beam_out at 4 beams; schedule, regs,
snapshot and weight_bank at 4 elements and 1 beam; ingest, covariance and
capture at 2 elements and 1 beam; engine, equalizer and combiner at 1 element
and 1 beam.

## Known issues

Each line is a feature not yet built, a missed target, a failing test or a
weakness found, with its reason.

- Layout closes for beam_out, regs and ingest only. Each unit is laid out through a
  thin wrapper with ports at the reduced widths, at the sizes of
  `syn/pnr/units.txt`, and every other run was stopped at the end
  of the session or by the machine: schedule (4 elements, second attempt) in
  detailed routing, the first attempt killed there by the out-of-memory
  handler; covariance (2 elements,
  33,081 cells) in global routing; combiner (1 element, 1 beam, 67,537 cells)
  after global routing at +642 ps estimated WC setup; equalizer (1 element,
  1 beam, 95,994 cells) after global routing, +331 ps after clock tree
  synthesis; capture (2 elements, 79,450 cells and 16 macros) in detailed
  placement, +307 ps after resizing; the engine (1 element, 1 beam) still in
  synthesis after more than an hour. snapshot had just started and
  weight_bank was not reached. The combiner and the equalizer cannot be made smaller than one
  element and one beam, so they stay above the 60,000-cell aim, and the
  engine's smallest size is larger still (333,568 cells at 4 elements).
  `syn/pnr_results.rst` gives the step each run reached.
- `make gates` builds its netlist (904,727 cells, each distinct module mapped
  once by ABC without a delay target, not timing-driven), but neither check
  passes yet. The reset check from X ran in Icarus on the netlist of
  `59f43d6` and failed only on `m_axi_wlast`, whose flop had no reset; the RTL
  now resets it, and the rerun on the current netlist did not finish in the
  session. `uc2_bitexact` has not run on the netlist, because its Verilator
  build was killed out of memory (9.4 GB with the flattened cell functions,
  6.8 GB with the one-statement netlist, on the shared machine).
- `syn/results.rst` (`make synth`) comes from revision `36a8978`, with the
  units other than the equalizer, the combiner and the top glue mapped at
  `bba9b1c`, whose RTL of those units is the same. The later reset of the
  capture unit's `WLAST` flop is not in it. The multipliers and adder trees
  are timed as models extracted from their own netlists, so the whole-block
  run does not see their internal paths (they are in the unit tables). The
  false path on the synchronized reset in `syn/ndb.sdc` does not take effect
  in the whole-block run, so its worst paths are the unbuffered synchronized
  reset, still positive. Clocks are ideal and there is no wire load before
  placement.
- At BC, OpenSTA cannot match some XOR, XNOR and half-adder arcs of the fast
  library to the slow library (STA-1111), so BC hold slack through these cells
  may be optimistic.
- `uc1_multiuser` (engine testbench) fails and is listed in
  `dv/engine_tb/known_fail.txt`. With four users at four look directions each
  beam must also null the three other users, and at the default tracking step
  (k = 7) those modes do not come within 3 dB of the optimum in 4,096 updates.
  The model alone gives the same result, so it is the step setting, not the
  RTL. The requirement's scenario (one user, all beams) passes.
- Mutant M026 (capture packer) is waived. Its ones reach only buffer words
  above the fill level and `out_data` while `out_valid` is low, which the
  capture unit never reads. A k-induction proof of that passed once but takes
  10 minutes, so it is not in `make formal`. The beam output unit has no row.
  M016's text was rewritten to the same fault on its line after the equalizer
  edit renamed the signal.
- The formal proofs of the schedule, the snapshot former and the engine's
  event ordering are bounded (14, 20 and 32 clocks). The engine proof cuts out
  the NLMS tail under a contract that only the formal simulation checks
  against the real tail. How long a late command can wait behind others with
  the same index is not proved.
- The guard-trip soft-reset sweep runs in the engine testbench only. The
  active bank after such a trip is not read back at the top level.
- `pending_lock_edge` takes its expected outcome from the `PAGE_CMD` timing in
  doc/architecture.rst, which the specification does not fix.
- The 2,048-sample bound of `AD_SWAP_INDEX` is argued from the pass and
  write-back times, not proved. The tests measured at most 488 samples.
- `reset_soft_short` checks short soft resets on the beam outputs and the
  covariance unit with fixed weights. With adapting beams the snapshot
  former's side is checked only by the bound checkers. A covariance result
  pass started before a soft reset can still update the readout copy about 20
  clocks later, which the specification neither allows nor forbids (found by
  reading the RTL, not tested).
- `snap_drop` learns which snapshots were taken from the block's own
  trajectory records, because the specification does not fix when the engine
  frees a snapshot buffer. A drop while a buffer was free would only be caught
  by the first-two-snapshots rule and the 2,848-sample bound. A dropped
  snapshot carrying an engine-control event is not tested.
- `make xinit` lists `capture_busy_window` as a known failure: the test drains
  capture rows it never wrote, and the buffer is not cleared at reset, so the
  AXI write data of those rows follows the initial values. The check compares
  runs of one build, so a random draw that depends on the build options is
  kept out only by the testbench rule that no draw is an operand of `||` or
  `&&` (checked once across two builds for the engine testbench).
- The element-stream section of the specification counts beat 0 from the
  first clock after `rst_n` is released, but the index reaches the ingest
  output one clock later. The alignment timing (index 2R + 8 in clock R + 4)
  agrees with the design, and `reset_soft` ties index to clock through
  `FRAME_INDEX`.
- Whether a capture start acted before a soft reset is not visible at the top
  level, so `reset_soft` checks its capture-start cases only through
  `CAP_STATUS`, `EVENT_CNT` and the bound checkers.
- The specification does not say whether a fill stopped or failed partway
  through a row puts that half row in the buffer, or what a capture stopped
  partway through a row leaves there. The RTL writes whole rows only.
- Coverage counters are always built in, so `make test` pays for them too.
  Measured on a loaded machine they added 60 to 80% to the top testbench build
  and 1.6 to 3.1 times to the run time of a test.
- Verilator does not count an `if` whose body is `return`, so 13 branch points
  read as missed and the branch figure is a lower bound. Reachable logic that
  no test reaches: the 32-bit counters at saturation, the carry into the upper
  half of the sample index, a snapshot descriptor held while the engine is not
  ready, the acquisition count at saturation, and two engine-control events
  for one beam combined before the engine applies them.
- `regs`, `uc2_bitexact`, `reset_soft`, `shadow_readback` and several other
  top-level tests assume 16 elements and four beams and fail at the reduced
  size, so their mutants run at full size.
- The covariance unit double-buffers its readout copy in flops, about 32.5 kbit
  against the plan's 22 kbit.
- One adapting beam alone is updated at most once per about 190 clocks,
  because a beam's next pass waits for its write-back.
- Playback needs a power-of-two element count, and the capture buffer keeps its
  full 16 macros in the reduced build.
