# Narmada-DBF

Narmada-DBF is a 16-element, four-beam wideband adaptive receive beamformer for
a 28 GHz radio. It takes two complex 12-bit samples per element per clock at
368.64 MHz (737.28 Msps per element), calibrates each element with an 8-tap
FIR, and forms every beam as a 4-tap space-time dot product. Each beam adapts
on chip as a generalized sidelobe canceller in the folded form
`w = wd − B·wa`, with normalized LMS on decimated snapshots.

Every unit of the requirements is built and tested at the top level, and so
is the multi-chip cascade, the first of the later features: partial-sum links
and the distributed adaptation, in which every chip's engine sends its share
of the error and power down the chain, the last chip decides the joint
update, and every chip applies it at one common sample. The block is not yet
a release, because one release check is still open: the known issues below
include listed test failures of the distributed adaptation. Layout of every
unit, the full-size synthesis and the gate-level checks have been run on the
RTL of this revision.
`doc/release.rst` lists every release check with its state, every feature
with the tests that check it, and every measured figure with the make target
that measured it.

```
                                             link in ─┐        ┌─► link out
 16 lanes ─► ingest ─► equalizer ─┬─► combiner ─► cascade ─► beam out ─► 4 × AXI4-Stream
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
  an engine commit is live. Every engine-control event that waits, merged
  or not, locks its page until the engine applies it (`bitexact_wa`,
  `uc1_converge`, `update_rate`, `guard_trip`, `guard_soft_reset`,
  `thaw_resume`, `adapt_autoswap`, `distortionless`, `snap_drop`,
  `snap_drop_event`, `page_lock_two_events`, `cas_page_lock_queued`, engine
  testbench `pending_lock_merged`, and `make formal`).
- Covariance estimator (16 × 16 Hermitian, block or exponential averaging)
  and a 1 Mbit capture buffer (elements, beams or weight trajectories) with
  drain and fill over AXI4 and playback into the ingest (`cov_block`,
  `cov_exp`, `capture_sources`, `capture_trajectory`, `capture_full_buffer`,
  `drain_fill`, `playback`, `uc4_calibration`, `uc4_cov_calibration`).
- APB4 register file with a level interrupt and 32-bit saturating counters.
  The C register header is `include/ndb_regs.h` (`regs`, `backpressure`,
  `staging_window`; the header is compiled as C and C++ in `make lint`).
- Reset tree: every unit takes `rst_n` and the soft reset through one
  registered stage, replicated per element or beam where a unit has many reset
  flops, and resets are timed as ordinary paths. The soft reset still acts in
  the clock in which `CTRL.SOFT_RESET` is set (every test, and the stage
  latency checks of `ndb_top_chk`). The cascade unit takes the assertion of
  `rst_n` on clock edges, so its link outputs change only on clock edges
  and are zero from the third edge after it (`cas_link_rst_async`,
  `ndb_cascade_reset_chk`, and `reset_rst_frame_phase` and `cas_rst_phase`,
  which assert `rst_n` at every clock of a frame-marked beat's path).
- Multi-chip cascade, full-rate half: roles (standalone, first, middle, last),
  partial-sum links of 24-bit samples with 4 guard bits and the full 64-bit
  index on every beat, alignment to the frame marker with a learned
  `CAS_OFFSET`, a `CAS_LAG` delay in six 128 × 64 register-file macros, an
  elastic buffer, link-error counters, and a cascade-incomplete `tuser` bit and
  interrupt. Standalone
  output is bit-identical to a single chip (`make test`: every `dv/tb` test,
  and in `dv/tb_cascade` `cas_bitexact`, `cas_link_errors`, `cas_soft_reset`,
  `cas_late_release`, `cas_reset`, `cas_bank_swap`, `cas_null`, `cas_roles`,
  `cas_first_access`, `cas_records`, `cas_early`, `cas_early_short`,
  `cas_early_beats`, `cas_backpressure`, `cas_soft_reset_inputs`,
  `cas_first_ret_seq`, `cas_saturation`, `cas_pairing_range`,
  `cas_missing_after_align`). Every arriving link beat is sorted at arrival
  for every `CAS_LAG` from 0 to 127.
- Multi-chip cascade, distributed adaptation: contribution records from
  every chip's passes, merged down the chain in two 16-record FIFOs per chip,
  the last chip's decision through the standalone NLMS arithmetic, update
  records with an apply index `A` back up the return link, and on every chip
  the write-back and the commit at `A` with the swap on the next clock, so
  the engines run in lockstep. Disagreements between chips trip the beam on
  every chip with the `CAS_FAULT` interrupt, and a reset chip rejoins through
  trips and a common thaw. New registers `CAS_APPLY_LEAD`, `CAS_TIMEOUT` and
  seven record counters. Record protocol model-checked in Murphi
  (`make model`), arithmetic in the chained C model (`make -C dv/model
  test`), the record path in its own testbench (`dv/records_tb`, 34 tests),
  the chain of one and two and four engines with their record paths on link
  models in `dv/chain_tb`, and two full-size and four reduced chips at the top
  (`cas_adapt`, `cas_adapt_reset`, `cas_adapt_regs`, `cas_records`), all in
  `make test`, with the merge's order, loss and time-out rules proved in
  `make formal`.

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
| `make test` | SciPy cross-check of the double-precision model, model tests of the cascade chain, top-level tests, engine tests, record-path tests (`dv/records_tb`), chained engines on link models (`dv/chain_tb`), multi-chip tests (`dv/tb_cascade`, four reduced chips and two full-size chips) |
| `make coverage` | line, branch and cover-point coverage of the RTL over the top-level, engine, record-path and small multi-chip testbenches, from the data files that `make test` leaves |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build and on every layout wrapper at its size in `syn/pnr/units.txt`, and the register header compiled as C and C++ |
| `make xinit` | tests of `dv/tb/xinit_tests.txt` with three X-initialization seeds each, output and stimulus digests compared (CI runs it at full size on the test build) |
| `make elab` | Yosys reads the same builds as `make lint` and fails on a latch, a loop, an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at small sizes, and a Verilator run of every property's SVA copy |
| `make mutants-ci` | the mutant table (deliberate test bugs, each applied to a copy) of the units in `dv/mutants_ci.txt`, which lists every unit with rows |
| `make synth`, `make synth-reduced` | synthesis and slow-corner timing, outside CI |
| `make model` | the Murphi models of the cascade record protocol (Debian package rumur), outside CI |
| `make pnr` | layout of each unit at a reduced size, outside CI |
| `make gates` | gate-level checks on a netlist of `NumElem=1 NumBeam=1`, outside CI |
| `make -C dv/model precision` | the null-depth study tables |

The reduced build is `NumElem=4 NumBeam=1` of the same RTL. It serves lint,
elaboration and the mutants whose tests support it. Every figure below is
measured at full size unless the row says otherwise. Layout and synthesis rows
that do not say "under this revision's constraints" were measured under the
earlier ones (2,713 ps clock, no clock uncertainty).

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
| Covariance result across a soft reset, S from 4 clocks before to 28 after the last snapshot of a block, and latches 3 to 12 clocks before S | no result from before S after it (specification) | 19 of 19 cases; the design before the fix updated the readout up to 22 clocks after S | `make test` (`reset_soft_short`) |
| Capture and fill stopped inside a row (stop command, SLVERR, DECERR, soft reset) | every completed 256-bit column written, the rest kept (specification) | 85 of 85 cases, every column of every row as the rule gives | `make test` (`capture_partial_row`) |
| Window write beside neighbouring columns | only the written word changes (specification) | 896 words of 7 rows as expected after every group of writes, column edges, first and last row | `make test` (`capture_window_column`) |
| Guard trip met by a soft reset, read at the top level | a counted trip completes (specification) | 17 offsets from 40 clocks before to 64 after the trip count, 7 trips aborted and 10 completed, banks, `AD_STATUS`, counters and `AD_SWAP_INDEX` as the model gives | `make test` (`guard_trip_soft_reset`) |
| Cascade latency, last of four reduced chips, 16-clock hops | at most 128 clocks | 81 clocks (41 clocks on the last of two full-size chips; 20 clocks standalone, unchanged) | `make test` (`cas_link_errors`) |
| Cascade output bit-exact against the chained model, two full-size and four reduced chips, random weights | every sample | every beat of every chip, none lost or duplicated while the links are up | `make test` (`cas_bitexact`) |
| Null depth at the last chip, two full-size chips (32 elements), quantized optimum weights | at least 50 dB | 78.2 dB at 3 frequencies | `make test` (`cas_null`) |
| Distributed adaptation, two chips of 16 elements (engine and record path on 16-clock links), use case 1 over 32 elements from a random start | every beam within 3 dB of the optimum within 4,096 updates, each updated at least once per 400 clocks | every beam within 3 dB from update 2,021, worst beam 2.54 dB below the 18.86 dB optimum, longest gap 309 clocks, every chip's `wa` and commits bit-exact | `make test` (`dv/chain_tb` `chain2_uc1`) |
| Distributed adaptation, four chips of 16 elements on 16-clock hops, use case 1 over 64 elements | as above | longest gap 363 clocks and every chip bit-exact, but the beams end 3.8 to 4.0 dB below the 21.78 dB optimum after 4,096 updates (missed, known issues) | `make test` (`chain4_uc1`) |
| Four chips, snapshots every 64 clocks (review finding CR-1) | drops the same on every chip, no merge void | 657 of 800 snapshots dropped, each on every chip at once, no merge time-out, no trip, bit-exact | `make test` (`chain4_snap64`) |
| Two full-size chips adapting through the real links, last chip's beam output | every beat bit-exact, every commit live on the same instant on both chips | 59,445 and 59,460 beats bit-exact, 43, 22, 15 and 11 commits on beams 0 to 3 (K = 1 to 4), each live on the same instant on both chips | `make test` (`dv/tb_cascade` `cas_adapt`, full) |
| Record path of one chip against the specification and the model's record arithmetic | every test passes | 34 of 34 at 4 and at 2 beams | `make test` (`dv/records_tb`) |
| Null depth of the cascade in the finite-precision study, W = 24, G = 4 | at least 50 dB | 74.6 dB at 2 chips, 81.5 dB at 4 chips | `make -C dv/model precision` |
| Line coverage of the shipped RTL, top-level, engine, record-path and small multi-chip testbenches | at least 90% | 99.8% (2,173 of 2,178) | `make coverage` |
| Branch coverage of the shipped RTL | at least 90% | 98.3% (1,120 of 1,139) | `make coverage` |
| Test-plan cover points | every point hit | 24 of 24 hit | `make coverage` |
| Mutants (deliberate test bugs on copies) | 30 rows, at most two waived | 41 rows: 39 killed, 2 waived (M026, M034), 0 survived, in 519 s on 8 cores in the CI run below | `make mutants-ci` |
| Formal proofs | every task passes | 13 of 13 tasks: 5 unbounded (the record merge's by k-induction with 21 invariants of its harness, the engine's page holds by PDR), 4 bounded at 14, 20, 20 and 32 clocks, 4 cover, and the Verilator run of every SVA copy | `make formal` |
| CI wall time, 8 cores | under 30 minutes | 1,754 s (29 minutes) from a clean clone of `f70ff1f` with an empty HOME: lint 33 s, elab 147 s, test and coverage 1,139 s, X-initialization 96 s, formal 695 s (beside the tests), mutants 519 s | `bash .ci/run` |
| CI wall time, pinned to 2 cores (`taskset -c 0,1`) | well inside two hours | 3,781 s (63 minutes) from a clean clone of `adef413` with an empty HOME, two layouts and two other builds running on the machine beside it: every step of the 8-core row, 34 mutant rows in 1,523 s | `bash .ci/run` |
| Worst setup slack at the slow corner, whole block in one timing run (units, paths between them, top-level glue), reduced build, before placement | no negative slack | +833 ps (synchronized reset to `m_axi_wvalid`) | `make synth-reduced` (syn/results_reduced.rst) |
| Worst setup slack at the slow corner, whole block at full size in one timing run (12 units with the cascade, 5.76 million cells, paths between units, top-level glue, resets timed as ordinary paths), before placement, revision `df03faf` (the engine and the top run there, the other units kept from the run of `a2ad004`, whose RTL outside the engine is the same) | no negative slack | +208 ps (cascade receive's expected index to the record path's drop count), total negative slack 0. Hold −22 ps with ideal clocks and the synthesis SDC's 70 ps hold margin, on flops into the write data of the cascade's alignment RAM macro; synthesis inserts no hold buffers, and the layout runs repair hold | `make synth` (syn/results.rst) |
| Worst setup slack at the slow corner, per unit at full size with 30% port budgets, revisions as in the row above | no negative slack | +206 ps (cascade) to +1,179 ps (combiner), every unit positive | `make synth` (syn/results.rst) |
| Covariance result of a raw block when `COV_CFG` switches to the calibrated source 1 to 16 clocks after its last snapshot | the exact raw block (specification) | all 272 words exact for every case | `make test` (`cov_source_switch`) |
| Complete calibrated block kept over a second restart while it waits for its pass, second write 9 to 20 clocks after the raw block's last snapshot `t0`, and its end `F = t0 + 42` after a switch 1 to 5 clocks after `t0` | the exact block, from `F + 1` on (specification) | 7 of 7 cases: a read acting in `F + 1` holds the exact calibrated block, one acting in `F` holds the raw block and misses it | `make test` (`cov_restart_block`) |
| Exponential latch request at a restart | dropped unless its pass has started by the restart clock, kept ones exact (specification) | 6 of 6 cases, among them restarts 1 clock before and in the latch pass's start clock, and a second latch behind a running one | `make test` (`cov_restart_latch`) |
| First covariance block after `COV_CFG` switches the source 1 to 16 clocks after a snapshot, raw to calibrated and back | ends in `max(t, F') + 21`, first read in `F + 4`, old copy in `F + 3` (specification) | as specified in all 64 cases, every word exact | `make test` (`cov_restart_timing`) |
| Complete block when two `COV_CFG` writes follow its last snapshot by 1 to 20 clocks, block mode, raw and calibrated, `LOG2_BLOCK` 0 and 2 | the exact block at `t + 21`, a block between the writes at `t + 42`, the new estimate from the second write (specification) | as specified in all 1,224 cases (153 pairs twice in each of the four tests), among them the 69 raw pairs with a calibrated block between the writes | `make test` (`cov_restart_pending_*`) |
| Stale trip whose `A` falls from 4 clocks before to 70 after a snapshot of a beam at L = 63 | a frozen record and no commit but the guard commit (specification) | 75 of 75 trials as the chained model gives | `make test` (`dv/engine_tb` `cascade_trip_pass_start`) |
| Held commit at `A` beside a guard commit, `A2 − A1` from 2 to 40 clocks, beam 0 running or frozen | every commit written in the clock of its `A` (specification) | every commit in its clock | `make test` (`dv/engine_tb` `cascade_commit_at_apply`) |
| Return-link words around a change of alignment of a middle chip, first word `X − 5` to `X + 4` and `L − 4` to `L + 1` around the lost marker | every word that arrives aligned forwarded one clock later (specification) | as specified in every case | `make test` (`dv/tb_cascade` `cas_ret_forward_align`) |
| Link outputs at `rst_n` asserted at 1/4, 1/2 and 3/4 of a period, on a beat without and with the frame marker | change only on clock edges, zero from the third edge (specification) | as specified in all six cases, and the chip before took two words of the cut update record from the edge before the assertion on and none from the third edge | `make test` (`dv/tb_cascade` `cas_link_rst_async`) |
| Layout of beam_out (4 beams, 1,740 cells) under this revision's constraints (2,712 ps, 100 ps setup and 20 ps hold uncertainty) | routed, no DRC, no negative slack at WC and BC | 0 DRC, 0 unrouted, WC setup +828 ps, hold +36 ps, BC setup +911 ps, hold +25 ps, 20 minutes, 1.7 GB | `make pnr` (syn/pnr_results.rst) |
| Layout of equalizer (1 element, 1 beam, 2 taps, 26,943 cells) under this revision's constraints | routed, no DRC, no negative slack at WC and BC | 0 DRC, 0 unrouted, WC setup +551 ps, hold +61 ps, BC setup +1,359 ps, hold +20 ps, 109 minutes, 8.3 GB | `make pnr` (syn/pnr_results.rst) |
| Layout of engine_recip (side width 55 bits, 23,288 cells) under this revision's constraints | routed, no DRC, no negative slack at WC and BC | 0 DRC, 0 unrouted, WC setup +928 ps, hold +53 ps, BC setup +1,611 ps, hold +19 ps, 58 minutes, 7.1 GB | `make pnr` (syn/pnr_results.rst) |
| Layout of cascade (link path at 1 beam, 20,624 cells, 2 register-file macros) under this revision's constraints, revision `9bc0eef`, whose link-path RTL is that of this revision | routed, no DRC, no negative slack at WC and BC | 0 DRC, 0 unrouted, WC setup +84 ps (the lag setting through the receive's same-clock sort to `aligned_now`, a port-to-port path of this run whose port delays take part of the period), hold +55 ps, BC setup +573 ps, hold +9 ps, 170 minutes, 7.2 GB | `make pnr` (syn/pnr_results.rst) |
| Layout of cascade_records (the record path's receive, transmit and return at 1 beam, 8,084 cells) under this revision's constraints | routed, no DRC, no negative slack at WC and BC | 0 DRC, 0 unrouted, WC setup +323 ps, hold +31 ps, BC setup +684 ps, hold +23 ps, 27 minutes, 3.8 GB | `make pnr` (syn/pnr_results.rst) |
| Layout under this revision's constraints of every unit whose RTL changed since its last closed run or that had none: covariance (2 elements, 38,057 cells, 25% utilization), snapshot (4 elements, 1 beam, 21,823 cells with the 24-entry drop queue, 20%), engine_seq (5,337 cells, 10%), engine_mac (2 lanes, 17,236 cells), engine_sums (20,915 cells), engine_norm (8,999 cells), engine_step (29,274 cells), engine_update (14,167 cells), engine_update_mul (22,461 cells), engine_commit (1 lane, 14,679 cells), engine_lock (4 beams, 1,504 cells, 20%), cascade_merge (8 records, 25,813 cells, 30%), combiner (1 tap, 21,182 cells), schedule (4 elements, 24,165 cells), regs (4 elements, 19,631 cells), ingest (2 elements, 13,350 cells) and capture (16 rows, 1 column and RAM macro, 16,785 cells), at 1 element and 1 beam where the size allows | routed, no DRC, no negative slack at WC and BC | 0 DRC and 0 unrouted in all 17; worst WC setup +139 ps (engine_sums) and +158 ps (engine_step), worst WC hold +11 ps and BC hold +9 ps (capture); 3 to 45 minutes each, at most 12.8 GB (covariance). Each unit's revision is in the results file, and the RTL of every unit is that of this revision | `make pnr` (syn/pnr_results.rst) |
| Layout of engine_contrib (1 beam, 5,535 cells), engine_hold (1 beam, 2,496 cells) and engine_commit_hold (1 element, 1 beam, 1,101 cells) under this revision's constraints | routed, no DRC, no negative slack at WC and BC | 0 DRC and 0 unrouted in all three; WC setup/hold +818/+37, +814/+26 and +600/+31 ps; BC +909/+31, +905/+28 and +791/+38 ps; 26, 13 and 5 minutes, at most 2.7 GB | `make pnr` (syn/pnr_results.rst) |
| Layout of engine_decide (1 beam, 3,824 cells, 20% utilization for its port bits), weight_bank (4 elements, 1 beam, 10,674 cells, 20%) and engine_cstore (the constraint store at 1 element and 1 beam, 2,655 cells, one RAM macro, 30%) under this revision's constraints, revision `a2ad004` | routed, no DRC, no negative slack at WC and BC | 0 DRC and 0 unrouted in all three; WC setup/hold +192/+43, +385/+38 and +1,217/+31 ps; BC +624/+27, +661/+38 and +1,461/+9 ps; 17, 47 and 25 minutes, at most 4.6 GB | `make pnr` (syn/pnr_results.rst) |
| Gate-level reset from X, netlist of `NumElem=1 NumBeam=1` (405,240 cells) in Icarus on the PDK's cell models | every control output known | 13 of 13 control outputs known in every clock, 4 clocks in reset and 64 after (revision `df03faf`, whose RTL is that of this revision) | `make gates` (doc/verification.rst) |
| Gate-level `uc2_bitexact_small`, the same netlist against the model | passes | 2,059 beats bit-exact, none lost or duplicated (revision `df03faf`) | `make gates` (doc/verification.rst) |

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
snapshot and weight_bank at 4 elements and 1 beam; ingest at 2 elements;
covariance at 1 element; the whole capture unit at 1 element, 1 beam, 16 rows
and 1 column (one macro, `CapCols` being a layout-only parameter whose
default is the specification's 16 columns); equalizer and combiner at 1 element, 1 beam and 2 and 1 taps
(a layout-only parameter whose default is the specification's tap count); the
cascade in three runs at 1 beam (link path, record merge, and record receive,
transmit and return); the engine as one run per module: sequencer, MAC array
at 2 of its 4 lanes, the tail's sums and step stages, reciprocal, update
stage, constraint store, commit path at 1 of its 4 lanes (`Lanes`, another
layout-only parameter), contribution records, held passes, decisions and held
commits. A few gates in `ndb_cascade`, `ndb_cascade_records`, `ndb_adapt`,
`ndb_adapt_tail` and `ndb_engine` between these submodules are in no run.

## Known issues

Each line is a feature not yet built, a missed target, a failing test or a
weakness found, with its reason.

- Layout under the constraints of this revision (`syn/pnr/ndb_pnr.sdc`:
  2,712 ps clock, 100 ps setup and 20 ps hold uncertainty, hold repaired at
  both corners) closes for all 28 runs, but only at the reduced sizes of
  `syn/pnr/units.txt`, so no unit is laid out at full size. The link path
  closes with +84 ps of setup slack at WC, on a port-to-port path of its run
  through the receive's same-clock sort. cascade_merge is laid out at 8 of its 16
  records, because at full depth detailed routing ran out of memory. No
  layout needed an ECO or a metal change, so the tree has no such scripts.
- Full-size `make synth` (`syn/results.rst`, revision `df03faf`) times
  ideal clocks and inserts no hold buffers, so its worst hold slack of
  −22 ps (flops into the write data of the cascade's alignment RAM macro,
  against the synthesis SDC's 70 ps hold margin) is left to the layout's hold
  repair. The cascade link path, which holds these flops and the macro,
  closes hold at both corners in its layout run.
- Distributed adaptation, listed test failures: `chain4_uc1` (four chips,
  use case 1) is bit-exact and keeps the update gap at 363 clocks, but from
  its random start the beams end 3.8 to 4.0 dB below the whole-array optimum
  after 4,096 updates, against 3 dB, as the model's own four-chip runs end
  2.6 to 3.1 dB below at the tracking step k = 7 (see the next item).
  `chain4_lost_update` (review finding CR-4): a lost update record trips
  the beam on every chip and the chain recovers after a common thaw, and
  after a lost trip record the beam now trips on the chip that missed it (a
  stale trip request at a merge is popped as a trip request), but that
  chip's running pass delays its record of the next beam by about 57
  clocks, the last chip's own record times out at
  `CAS_TIMEOUT.MERGE` = 112, and that beam takes a void where the untimed
  model expects an update. The time-out is only required to cover
  fault-free operation, so what a fault may cost here is for the test and
  its model to settle. It passes with `MERGE` 400 and `HOLD` 600.
- `chain1_bitexact` is now the specification's chain of one (the engine's
  record ports looped in the testbench, the record unit idle) and passes
  against the chained model, but its seed-1 run gives only one guard trip
  (beam 3, in the last phase) beside 981 updates and 25 dropped snapshots,
  so in this testbench the guard of a chain of one is checked on that one
  trip.
- Distributed adaptation, weaknesses found: the C model is not timed, so
  where one chip alone drops or freezes a snapshot the engine can send its
  next record before the trip comes back, and the engine tests
  `cascade_first` and `cascade_middle` wait for outstanding update records in
  those cases, which are therefore not compared with the model. A beam frozen by firmware
  on one chip only takes voids on every chip, counted as merge time-outs and
  stale records with their interrupt, rather than tripping. Late update
  records, rst_n or a soft reset with passes in flight on a chip in a
  cascade role, chips with different `AD_CFG.NUM_AUX` and trajectory records
  in cascade roles are not tested. The record path and the engine's cascade
  mode have four mutant rows each (M035 to M042, units `records` and
  `adapt_cascade`), all killed by existing tests, but no row fell in
  `ndb_cascade_records.sv`, `ndb_cascade_rec_fifo.sv` or `ndb_commit_hold.sv`,
  and M042 (no COMMIT in the last chip's decisions) is caught only by the
  engine testbench's cycle watchdog, which finds the expected commits missing
  after 20,000 clocks.
- In the C model, four chips at the use-case-1 settings (tracking k = 7)
  settle 2.6 to 3.1 dB below the whole-array optimum, as a double-precision
  NLMS does too. `uc1_converge_4_chips` passes, and
  `uc1_converge_4_chips_more_starts` (two more random starts) fails by 0.13
  and 0.01 dB on one beam each and is listed in `dv/model/known_fail.txt`.
- The Murphi model of the record protocol runs at compressed timing (snapshots
  slower than a beam cycle, no snapshot buffers, passes without duration), so
  the 16-record FIFO depth and the 64-clock snapshot regime are argued in the
  specification, not checked. It leaves out clear-wa, firmware freezes, the
  256-clock return-link discard after `rst_n` and more than one fault per
  run, and it did not reach the case of 8 lost words joining three update
  records on the return link. `make model` took 12 min 53 s on a loaded
  machine, and `three_chips` alone up to 187 s of its 300 s limit.
  `APPLIED` is a count modulo 256, so a chip that falls behind by a multiple
  of 256 updates other than through a reset (which the reset mark covers) is
  not seen.
- Cascade receive: a frame-marked beat whose index is wrong by k beats but
  still on time is paired again with the true local frame, so the link
  learns an offset k beats off. If that pushes later beats past `CAS_LAG`,
  every beat counts late and the link stays aligned until a soft reset
  (`cas_early_beats` shows it), which the specification's same-clock pairing
  rule allows. A soft reset between an early beat's sort and the clock its
  local beat passes sorts against a local beat that the soft reset then
  clears. The receive relies on the combiner's 8-clock latency for its early
  frame flag, which the checker `ndb_cascade_rx_chk` asserts in every run
  outside the two edges by which `rst_n` reaches the cascade after the
  combiner.
  `cas_null` measures 3 frequencies against 33 in the study, and the tests
  accept any start of the incomplete run within 64 beats of one chip's reset,
  which the specification leaves open. The tests take the last clock of a
  soft reset as the one before the clock in which the clearing `CTRL` write
  completes.
- Capture: the unit's `CapCols` below 16 is simulated only by a bench outside
  the project, because `ndb_top` does not pass it down, so only lint and
  elaboration of the layout configuration cover it in CI. Three new
  single-clock paths (trajectory record and its index compare to the macros,
  a window write's read data back to its macro, and a stop or soft reset into
  the macro write enables) are not yet timed. `ndb_capture.sv` has 617 lines
  of logic, a little over the split size. `capture_partial_row` does not stop
  trajectory captures or a capture whose first beat carries only sample 1.
- Mutants M026 (capture packer) and M034 (cascade overrange in a soft reset)
  are waived, the two that the table allows. Both reasons are argued from the
  RTL of the readers, not proved. The k-induction proof that once backed M026
  was of the earlier row packer and was not rerun. The beam output unit has
  no row.
- CI took 1,754 s on 8 cores, just inside the half-hour aim, and on two
  cores it stays far over it.
  `make formal` pinned to two cores (`taskset -c 6,7 make -j2 formal`) took
  307 s of wall time and 438 s of user CPU time at a load of 20 to 23 on 8
  cores, with the merge proved by k-induction in 46 s of process time. The
  24-clock bounded run it replaces was still at step 22 after 61 minutes in
  the 8-core CI run of `1643e0e` (load up to 23), and reached step 16 in
  1,058 s alone on one core at a load of 16 to 20. Most of the remaining
  work is in the tests. In that 8-core run the simulations whose logs remain
  (chain, engine, record-path, multi-chip and X-initialization runs) add up
  to about 4,400 s, and the builds of `make test` took 3 to 19 minutes each,
  so on two cores `make test coverage` alone is far over half an hour. `make
  lint`, `make elab`, `make test`, `make coverage`, `make xinit` and `make
  mutants-ci` were not timed on two cores at this revision. The last whole
  run on two cores took 3,781 s (`adef413`, before the merge proof). The
  snapshot former's proof grew from 34 s to about 500 s when its harness took
  the cascade role and the drop queue.
- On a clean clone the mutant copies take almost nothing from ccache. In a
  run of one row on an empty cache (`python3 scripts/mutants.py run --id
  M031 --jobs 1`, one core, load about 25, 753 s, with a trial change that
  took the multi-chip testbench's sources from the repository and was not
  kept), 4 of 241 compiles of the baseline and the row hit the cache. Every
  generated C++ file includes the class header of the flattened design,
  which changes with any mutant, and the precompiled header differs from
  build to build, so each row costs a full build of its testbench. Only a
  row built before is served from the cache, as in the 1,944 s run of `make
  mutants-ci` above.
- The equalizer and combiner `Taps` parameters serve layout only. No
  project simulation runs with fewer taps. The equalizer checker now takes
  the unit's tap count, and every layout configuration is linted and
  elaborated in CI. Window words of capture rows past `CapRows` complete with
  PSLVERR, which no test reads.
- The gate-level checks run on a netlist
  of one element and one beam only, so no second beam and no covariance cross
  terms are simulated at gate level, and `uc2_bitexact_small` is the only test
  run on it. The Verilator run uses the project's Liberty-function converter
  (`scripts/gates_compact.py`), because Verilator did not finish building the
  PDK models at two elements. Its combinational functions (40 of the 42
  cell types of the netlist) are proved against Liberty, its two flop types
  are not. The platform ships only
  typical-corner cell models.
- At BC, OpenSTA cannot match some XOR, XNOR and half-adder arcs of the fast
  library to the slow library (STA-1111), so BC hold slack through these cells
  may be optimistic.
- The reset stage flops take an asynchronous clear from `rst_n`, as the
  synchronizer does, so that no stage starts from a random value. They are the
  only exception to synchronous reset. The cascade's stage is the exception to
  the exception: it takes the assertion through two flops, so that the link
  outputs change only on clock edges, and it holds random state for its first
  two clock edges after power-up. Its checkers wait four clocks from the
  start of simulation for that reason.
- `uc1_multiuser` (engine testbench) fails and is listed in
  `dv/engine_tb/known_fail.txt`. With four users at four look directions each
  beam must also null the three other users, and at the default tracking step
  (k = 7) those modes do not come within 3 dB of the optimum in 4,096 updates.
  The model alone gives the same result, so it is the step setting, not the
  RTL. The requirement's scenario (one user, all beams) passes.
- Engine cascade mode, weaknesses found: a guard commit that meets a held
  commit at its `A` waits for the next free clock of the commit port, so on
  that chip it goes live a clock or more later than on a chip where it met
  none (guard commits were already timed per chip). Its trajectory record
  takes the beam's latest pass count and index, which after a trip can be a
  pass that the trip abandoned. Two trips of one beam before the tail takes
  the first give one update report, counted if either discarded a held
  pass. Engine-control events wait the few clocks between a trip's `A` and
  its report, on frozen beams too. The chain model is untimed, so
  `cascade_trip_window` and `cascade_trip_pass_start` cover a stale trip only
  while its `A` comes before the pass's record leaves, and a stale trip that
  discards a held pass is covered only by the checkers. The engine testbench
  does not see the swap index at the engine's ports, so "live from `A − 10`"
  is checked there as the clock of each commit write.
- The formal proofs of the schedule, the snapshot former and the engine's
  event ordering are bounded (14, 20 and 32 clocks). The engine proof cuts out
  the NLMS tail under a contract that only the formal simulation checks
  against the real tail. How long a late command can wait behind others with
  the same index is not proved. The snapshot proof takes both roles with a
  drop queue of 3, and its bounded proof took 342 s under load (`make -C formal ndb_snapshot`). The engine's page
  holds are proved unbounded (`pages` task) for the standalone role with one
  element and two beams only, and the OR with the in-use pages and the
  former's report in `ndb_page_lock` is left to the engine tests. No engine
  testbench test takes a lone engine-control event into a queued snapshot
  with another event of its beam. The `pages` task and the formal harness
  simulation cover that case.
- Page lock tests: `page_lock_random` (top level, three seeds) leaves about a
  fifth of its `PAGE_CMD` writes undecided, because a `PAGE_CMD` waits for
  the same gaps between passes in which the engine applies events, so the
  `AD_STATUS` reads around a write cannot always place an application
  against clock `W − 3`. It runs with the adaptation model and auto-swap off,
  and with one APB master no write can check its lock in clock `S` or
  `S + 1` of a soft reset, which only the engine test
  `pending_lock_soft_reset` checks. `cas_page_lock_random` (first chip,
  small and full build) places no event that leaves `AD_STATUS` unchanged,
  runs no soft reset and no middle chip, and checks writes near `c + 8` by
  PSLVERR only.
- `guard_trip_soft_reset` tells an aborted trip from a completed one by
  `AD_UPDATE_CNT`, not by the clock of the count, and polls `FROZEN` for up to
  40 clocks.
- The 2,048-sample bound of `AD_SWAP_INDEX` is argued from the pass and
  write-back times, not proved. The tests measured at most 488 samples.
- `snap_drop` learns which snapshots were taken from the block's own
  trajectory records, because the specification does not fix when the engine
  frees a snapshot buffer. A drop while a buffer was free would only be caught
  by the first-two-snapshots rule and the 2,848-sample bound. An
  engine-control event on a snapshot dropped for want of a buffer is
  tested by `event_compose_dropped`, and on one dropped for an invalid beat
  by `snap_drop_event`. Neither drops a snapshot carrying events of two
  beams for want of a buffer.
- Whether a capture start acted before a soft reset is not visible at the top
  level, so `reset_soft` checks its capture-start cases only through
  `CAP_STATUS`, `EVENT_CNT` and the bound checkers.
- Coverage counters are always built into the top-level and small multi-chip
  testbenches, so `make test` pays for them too. Measured on a loaded machine
  they added 60 to 80% to the top testbench build and 1.6 to 3.1 times to the
  run time of a test, and about 110 s of CPU to the small multi-chip build.
- Verilator does not count an `if` whose body is `return`, so some branch
  points read as missed and the branch figure is a lower bound. Reachable
  logic that no test reaches: the 32-bit counters at saturation, the carry
  into the upper half of the sample index, a snapshot descriptor held while
  the engine is not ready, the acquisition count at saturation, and two
  engine-control events for one beam combined before the engine applies them.
- `regs`, `uc2_bitexact`, `reset_soft`, `shadow_readback` and several other
  top-level tests assume 16 elements and four beams and fail at the reduced
  size, so their mutants run at full size. `uc2_bitexact_small` is the
  size-generic form of `uc2_bitexact`.
- The covariance unit double-buffers its readout copy in flops, about 32.5 kbit
  against the plan's 22 kbit.
- One adapting beam alone is updated at most once per about 190 clocks,
  because a beam's next pass waits for its write-back.
- Playback needs a power-of-two element count.
- Dropped snapshots in a cascade role now wait for the engine in a queue of
  24 in the snapshot former, each with its own index and events. Its depth
  rests on the argument in `doc/interface.rst` (Record protocol, Dropped
  snapshots) for fault-free operation at snapshots 64 clocks apart, four
  beams at `L = 63` and the reset value of `CAS_TIMEOUT.HOLD`.
  `cas_snap_drop_first` on the full build runs that load (with `HOLD` 400
  and `A` 200 clocks after each decision) and lost no drop, but no test
  measures the fill. A drop that finds the queue full
  gets no records and counts in `CAS_REC_DROP_CNT`, which only the formal
  proof reaches (with a queue of 3). While a drop waits, the next snapshot is
  dropped too, even with a buffer free, so a chip that starts dropping keeps
  dropping until the queue has drained. The queue and the page masks take
  the snapshot unit's layout at 4 elements and 1 beam to 21,823 cells, and
  no full-size synthesis has seen them yet.
- Multi-chip tests, weaknesses: before the edge at which the link outputs
  go to zero a chip in `rst_n` can still send a cut record or an odd beat
  (on a clock edge), which the next chip counts as a link error, so
  `cas_link_rst_async` checks only a lower bound of the records that the
  chip before discards and no sequence count for the cut record.
  `cas_ret_forward_align` takes the clock of the lost marker as aligned,
  which the specification gives only through the rule that the beat that
  costs the alignment leaves the link unaligned for the next beat.
  Dropped snapshots are tested on a first chip only (`cas_snap_drop_first`,
  one and four beams): a middle or last chip's dropped record must meet a
  partner of its own kind, and the specification does not fix which
  snapshots a chip drops for want of a buffer, so a testbench that plays
  the chips around it cannot send that partner. No test runs two chips
  that drop. Each new multi-chip test runs with one seed. `cas_rst_pair`
  resets a middle chip and then the chip after it, on the small build only
  and with one set of hop latencies, and resets no chip while an update
  record is in flight on its `ret_in`. A word taken in reset that the reset
  then clears shows at no port, so no test can see it.
- Cascade checkers in the two edges by which `rst_n` reaches the cascade
  after the other units: the delay, record time-out, merged-record,
  pairing and quiet-link checks are held off through the block reset, but
  only `a_merged_held` has a legal input that fired it before (the record
  path testbench's `rst_merged_held`). The others are held off on an
  argument, and `a_pairs_again` has no case that reaches the skew at all.
  The cascade checks of `ndb_adapt_chk` were not audited for the skew.
- Covariance at a restart: a block's result pass can end up to
  `NumElem/2 + 11` clocks later than `t + NumElem/2 + 13` after a restart,
  as the specification allows. The top-level tests reach 15 clocks of
  that (the switch to the calibrated source in `cov_restart_block`). The
  bound itself (19 clocks at full size) and the hold-off of new snapshots by
  a kept block were reached only in a unit-level probe of random restarts,
  latches and reads run outside the suite, where the checker's bounds held.
  A latch request in the clock of the restart itself cannot be placed from
  one APB master and is not tested.
- Covariance restart tests of the verifier (`cov_restart_pending_*`,
  `cov_restart_timing`, `cov_latch_restart`, `cov_soft_reset_restart`):
  pairs of `COV_CFG` writes closer than three clocks cannot be made with one
  APB master and are left out, and the second read of each pending pair
  checks 32 of the 272 words of the first new block. No planted fault in
  the restart logic was run against them, only a readout fault (M027).
- The default arm of `compose` in the engine sequencer (a thaw and freeze
  pair that the snapshot former composed, meeting a lone event of a dropped
  snapshot) is reachable but not reached by any test, and stays excluded
  from coverage with that reason. `event_compose_dropped` aims at it, but in
  every round the lone event was applied before the next snapshot.
