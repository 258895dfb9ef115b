Release status
==============

Narmada-DBF is the 16-element, four-beam adaptive receive beamformer at
368.64 MHz for ASAP7, with every unit of the requirements in the RTL of
``rtl/ndb.f`` and the multi-chip cascade with its distributed adaptation. Each beam is a
4-tap space-time dot product on the calibrated element stream, and the
adaptation engine updates it as a generalized sidelobe canceller in the folded
form ``w = wd − B·wa``. The block is not a release yet, because some release
checks of the requirements are still open. The table below gives their state,
and the later tables give, for each feature, the tests that check it, and for
each measured figure, the make target that measured it beside the target that
the requirements set.

Release checks
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Check
     - State
     - Where it stands
   * - ``make lint``, ``make test``, ``make elab``, ``make coverage``,
       ``make formal``, ``make mutants-ci`` (CI)
     - passing
     - ``bash .ci/run`` from a clean clone, see the README for the figures
   * - ``make pnr``: every unit routed, no router DRC violation, no negative
       setup or hold slack at WC and BC
     - passing
     - under the constraints of this revision (2,712 ps clock, 100 ps setup
       and 20 ps hold uncertainty, hold repaired at both corners) all 28
       runs close at their reduced sizes, each with the RTL of this revision
       (syn/pnr_results.rst)
   * - ``make synth``: the full-size design synthesized and timed
     - passing
     - every unit and the whole block in one timing run at ``df03faf``
       (units other than the engine kept from ``a2ad004``, whose RTL they
       share), which is the RTL of this revision, with no negative setup slack at the slow
       corner (syn/results.rst)
   * - Gate-level: the synthesized netlist passes one top-level test, and
       started from X in Icarus leaves reset with every control output known
     - passing
     - both checks passed on a netlist of one element and one beam of
       ``df03faf``, whose RTL is that of this revision (``make gates``,
       doc/verification.rst)
   * - Every feature of the requirements built, no known data corruption or
       hang
     - open
     - the distributed adaptation of the cascade is built, with listed test
       failures and weaknesses (README, known issues)

A test is named here only where its code checks the feature against the
reference model, the specification or a stated limit, and makes the test fail
otherwise. Every top-level test also compares every beam beat with the model
and runs with the port and RTL assertions on, so a fault that disturbs the
stream fails whichever test meets it. The engine tests run in the engine testbench
(``dv/engine_tb``) and the others in the top-level testbench (``dv/tb``). Both
suites run in ``make test``, and so do the multi-chip tests
(``dv/tb_cascade``).

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 34 8 42 16

   * - Feature
     - Built
     - Tests
     - Make target
   * - Folded GSC ``w = wd − B·wa``, with the full-rate path as one dot
       product and the auxiliary path on decimated snapshots
     - yes
     - ``bitexact_wa`` (every update and commit bit-exact against the engine
       model), ``adapt_autoswap`` (commits on the beam outputs bit-exact)
     - ``make test``
   * - Stochastic-gradient adaptation at a programmable fraction of the
       clock, power-of-two step μ
     - yes
     - ``bitexact_wa`` (random steps), ``uc1_converge``, ``mu_sweep``, and
       snapshot intervals of 224, 256 and 1,024 clocks in the top-level
       adaptation tests
     - ``make test``
   * - Programmable blocking matrix with directional and derivative
       constraints
     - yes
     - ``uc1_converge`` and ``distortionless`` (4 look and 4 derivative
       constraints), ``mainlobe_derivative``, ``mask_reload``
     - ``make test``
   * - Dual weight stores with synchronized switching
     - yes
     - ``uc2_bitexact``, ``sched_swaps``, ``adapt_sched_swap``,
       ``shadow_readback``, and the ``ndb_weight_bank`` proof
     - ``make test``, ``make formal``
   * - Per-element calibration from captured data, ahead of adaptation
     - yes
     - ``uc4_calibration``, ``uc4_cov_calibration``. The snapshot former
       takes the calibrated stream in ``adapt_autoswap`` (random equalizer
       coefficients)
     - ``make test``
   * - Finite-precision study of null depth (doc/precision.rst)
     - yes
     - ``precision_study``, which fails when the null requirement is missed
     - ``make -C dv/model precision``
   * - C model with a bit-exact path and a double-precision path, the
       optimum cross-checked with SciPy
     - yes
     - ``ndb_scene selftest`` and ``check_optimum.py``
     - ``make test``
   * - 16 element lanes, two complex 12-bit samples per clock with valid,
       SYSREF-aligned frame pulse
     - yes
     - ``uc2_bitexact``, ``skew_realign``, ``late_lane_no_delay``
     - ``make test``
   * - Four 64-bit AXI4-Stream beam outputs, ``tready`` low counted as an
       overflow
     - yes
     - ``backpressure`` (``BEAM_DROP_CNT`` exact per beam), and the port
       checker in every top-level test
     - ``make test``
   * - APB4 32-bit control
     - yes
     - ``regs``, and the wait-state bounds of the APB master in every
       top-level test
     - ``make test``
   * - AXI4 128-bit master for the capture drain
     - yes
     - ``drain_fill``, ``capture_axi_mixed``, ``capture_stop``
     - ``make test``
   * - Ingest: per-lane elastic deskew to the frame pulse
     - yes
     - ``skew_realign`` (lane skew 0 to 8 clocks), ``late_lane_no_delay``
     - ``make test``
   * - Ingest: overrange flags
     - yes
     - ``saturate_lane`` (``tuser`` flags, ``OVR_CNT``, ``LANE_OVR``)
     - ``make test``
   * - Ingest: element masking
     - yes
     - ``saturate_lane`` (masked lane, timed mask and unmask),
       ``mask_reload``
     - ``make test``
   * - Ingest: free-running sample index
     - yes
     - ``regs`` (two samples a clock), ``reset_soft`` and ``skew_realign``
       (``FRAME_INDEX`` across soft reset and realignment)
     - ``make test``
   * - Equalizer: 8-tap complex FIR per element, double-buffered
       coefficients
     - yes
     - ``uc2_bitexact``, ``eq_swap_copy``
     - ``make test``
   * - Combiner: 512 complex multipliers, pipelined adder trees, growth and
       rounding plan in doc/precision.rst
     - yes
     - ``uc2_bitexact``, ``null_depth``, ``saturate_lane``
       (``BEAM_SAT_CNT``)
     - ``make test``
   * - Weight banks: active and shadow per beam, swapped atomically at a
       programmed sample index
     - yes
     - ``sched_swaps``, ``adapt_sched_swap``, ``shadow_readback``, and the
       ``ndb_weight_bank`` proof (unbounded)
     - ``make test``, ``make formal``
   * - Snapshot former: decimation at a programmable rate
     - yes
     - The top-level adaptation tests, whose model forms every snapshot
       from the calibrated samples at the programmed index,
       ``event_with_snapshot``, and the ``ndb_snapshot`` proof
     - ``make test``, ``make formal``
   * - Snapshot former: drop accounting
     - yes
     - ``snap_drop`` (drops while the engine is busy counted exactly, drops
       on invalid beats after a realignment, ``IRQ_STATUS.SNAP_DROP``),
       ``snap_drop_event`` (engine-control events on snapshots dropped on
       invalid beats go to the engine alone)
     - ``make test``
   * - Engine: 64-lane MAC array, blocking-matrix SRAM, 1 to 8 constraints
       and up to 63 adaptive weights per beam, four beams time-multiplexed
     - yes
     - ``bitexact_wa`` (``L`` from 1 to 63 on all four beams),
       ``update_rate`` (``L = 63``)
     - ``make test``
   * - Engine: normalized LMS with power-of-two μ, leakage, Newton-refined
       reciprocal
     - yes
     - ``model_selfcheck``, ``bitexact_wa`` (leakage on and off)
     - ``make test``
   * - Engine: weight-norm divergence guard
     - yes
     - ``guard_trip``, ``guard_soft_reset``
     - ``make test``
   * - Engine: per-beam freeze
     - yes
     - ``thaw_resume``, ``freeze_then_write``, ``freeze_write``,
       ``engine_event_alone``
     - ``make test``
   * - Commit path: ``w = wd − B·wa`` into the shadow bank every ``K``
       updates
     - yes
     - ``bitexact_wa`` (random ``K``), ``adapt_autoswap`` (``K`` from 1 to 4)
     - ``make test``
   * - Covariance estimator: 16 × 16 Hermitian, block or exponential
       averaging
     - yes
     - ``cov_block``, ``cov_exp``, ``cov_block_broken``,
       ``cov_source_switch``, ``cov_restart_block``, ``cov_restart_latch``,
       ``uc4_cov_calibration``
     - ``make test``
   * - Capture: 1 Mbit of SRAM, element, beam or weight-trajectory capture,
       drained over AXI4
     - yes
     - ``capture_sources``, ``capture_trajectory``, ``drain_fill``,
       ``capture_axi_mixed``, ``capture_stop``, ``capture_soft_reset``,
       ``capture_busy_window``, ``capture_full_buffer`` (all 256 rows
       captured, drained, filled and read back), ``capture_partial_row``
       (stops inside a row leave exactly the completed columns written),
       ``capture_window_column`` (a window write changes only its word)
     - ``make test``
   * - Playback into the ingest for self-test
     - yes
     - ``playback``
     - ``make test``
   * - Beam schedule: time-tagged command queue for steering, constraint and
       bank changes at exact sample indices
     - yes
     - ``sched_swaps``, ``sched_rules``, ``resteer_slot``, and the
       ``ndb_schedule`` proofs
     - ``make test``, ``make formal``
   * - Register file: APB4 registers, interrupts and counters
     - yes
     - ``regs``, ``staging_window``, ``backpressure``, ``skew_realign``
     - ``make test``
   * - C register header ``include/ndb_regs.h``
     - yes
     - compiled as C99 and C++11 with warnings as errors. It comes from
       ``scripts/regmap.py`` with the register package that the tests use,
       and no test reads registers through it
     - ``make lint``
   * - Use case 1: adaptive interference nulling
     - yes
     - ``uc1_converge``, ``update_rate``, ``mu_sweep`` (engine testbench),
       and ``adapt_autoswap`` at the top level
     - ``make test``
   * - Use case 2: gapless full-rate beamforming
     - yes
     - ``uc2_bitexact``, ``null_depth``, ``backpressure``
     - ``make test``
   * - Use case 3: slot-aligned beam switching, also with an engine commit
       in the same clock
     - yes
     - ``sched_swaps``, ``adapt_sched_swap`` (swaps swept across the clock
       of the commit write), ``resteer_slot``
     - ``make test``
   * - Use case 4: calibration and diagnostics
     - yes
     - ``uc4_calibration``, ``uc4_cov_calibration``
     - ``make test``
   * - Invariant: bit-exactness against the fixed-point model
     - yes
     - The scoreboard of every top-level test, ``bitexact_wa``
     - ``make test``
   * - Invariant: distortionless constraint within the stated bound
     - yes
     - ``distortionless``
     - ``make test``
   * - Invariant: sample index continuous through swaps, masking and
       realignment
     - yes
     - ``reset_soft``, ``skew_realign``, ``saturate_lane``,
       ``sched_swaps``, through the scoreboard's ``FRAME_INDEX`` check at
       every alignment
     - ``make test``
   * - Proofs: swap atomicity, queue ordering and progress, snapshot and
       commit hand-over
     - yes
     - ``ndb_weight_bank``, ``ndb_schedule``, ``ndb_snapshot``,
       ``ndb_engine`` (doc/formal.rst), with a Verilator run of each
       property's SVA copy
     - ``make formal``
   * - Corner case: interferer inside the main lobe, derivative constraints
     - yes
     - ``mainlobe_derivative``
     - ``make test``
   * - Corner case: element masked mid-stream, blocking matrix reloaded
     - yes
     - ``mask_reload``
     - ``make test``
   * - Corner case: one lane saturating
     - yes
     - ``saturate_lane``
     - ``make test``
   * - Corner case: SYSREF realignment at maximum skew
     - yes
     - ``skew_realign``
     - ``make test``
   * - Corner case: largest μ against a 30 dB interferer trips the guard
     - yes
     - ``guard_trip``
     - ``make test``
   * - Reset of each kind alone, in mid traffic, with an access in the
       first clock after it
     - yes
     - ``reset_rst``, ``reset_soft``, ``reset_midflight``,
       ``capture_soft_reset``
     - ``make test``
   * - Later feature: multi-chip cascade, partial-sum links, alignment,
       link errors and the cascaded full-rate path
     - yes
     - ``cas_bitexact``, ``cas_link_errors``, ``cas_soft_reset``,
       ``cas_reset``, ``cas_late_release``, ``cas_bank_swap``, ``cas_null``,
       ``cas_roles``, ``cas_first_access``, ``cas_records``, ``cas_early``,
       ``cas_early_short``, ``cas_early_beats``, ``cas_backpressure``,
       ``cas_soft_reset_inputs``, ``cas_first_ret_seq``, ``cas_saturation``,
       ``cas_pairing_range``, ``cas_missing_after_align``,
       ``cas_link_rst_async`` (``dv/tb_cascade``), and the chained model's
       own tests
     - ``make test``
   * - Later feature: distributed adaptation of the cascade
     - yes, with known issues
     - Record path: every test of ``dv/records_tb``. Engines and record paths
       on link models (``dv/chain_tb``): ``chain1_bitexact``,
       ``chain2_uc1``, ``chain4_snap64``, ``chain4_freeze_handover``,
       ``chain4_sched_swap``, ``chain4_leak_switch``, ``chain4_guard_trip``,
       ``chain4_soft_reset``, ``chain4_chip_rst_n``, and the listed
       ``chain4_lost_update`` and ``chain4_uc1``. Engine testbench:
       ``cascade_loop``, ``cascade_mark``, ``cascade_first``,
       ``cascade_middle``, ``cascade_trip_window``,
       ``cascade_trip_pass_start``, ``cascade_trip_update_count``,
       ``cascade_commit_at_apply``, ``cascade_guard_meets_commit``. Top
       level (``dv/tb_cascade``): ``cas_adapt``, ``cas_adapt_regs``,
       ``cas_records``, ``cas_soft_reset_inputs``,
       ``cas_ret_forward_align``, ``cas_snap_drop_first``, and the listed
       ``cas_adapt_reset``. Merge proof ``ndb_cascade_merge`` in
       ``make formal``.
       Record protocol model-checked in Murphi (``two_chips``,
       ``three_chips``, ``two_chips_word_drop``, ``three_chips_word_drop``,
       ``no_burst_rule_divergence``). Arithmetic in the chained C model
       (``standalone_equivalence``, ``guard_one_update_later``,
       ``guard_summed_norm``, ``void_updates``, ``disagreement_trip``,
       ``record_words``, ``merged_sums``, ``uc1_converge_2_chips``,
       ``uc1_converge_4_chips``)
     - ``make test``, ``make formal``, ``make model``
   * - Reset stage per unit, resets timed as ordinary paths
     - yes
     - every top-level test, with the stage latency checks of
       ``ndb_top_chk``
     - ``make test``
   * - Lint with Verilator ``-Wall`` and slang on the full and the reduced
       build, and on every layout wrapper at its size
     - yes
     - Verilator and slang, with a written reason for every waiver
       (``rtl/lint_waivers.vlt``, ``syn/pnr/lint_waivers.vlt`` for the layout
       wrappers, the slang options in the Makefile and one inline waiver in
       the equalizer)
     - ``make lint``
   * - Elaboration without latch, loop, undriven or multiply driven net
     - yes
     - Yosys on the full and the reduced build and on every layout wrapper
       at its size in ``syn/pnr/units.txt``
     - ``make elab``

Measured figures
----------------

The figures are those of the README. The requirement column quotes the
customer requirements, and where they set no figure it says so and gives the
limit of the specification, if there is one.

.. list-table::
   :header-rows: 1
   :widths: 28 22 28 22

   * - Figure
     - Requirement
     - Measured
     - Make target (test)
   * - Latency, latest lane to beam beat
     - at most 48 clocks
     - 20 clocks
     - ``make test`` (``uc2_bitexact``)
   * - Beam samples bit-exact against the model, one continuous stream
     - every sample, none lost or duplicated
     - 21,282 beats per beam, none lost or duplicated
     - ``make test`` (``uc2_bitexact``)
   * - Null depth, quantized optimum weights, on the beam outputs
     - at least 50 dB below the main lobe
     - 69.8 dB
     - ``make test`` (``null_depth``)
   * - Null depth after calibration from captured element data
     - back to the use-case-2 figure (at least 50 dB)
     - 22.5 dB before, 69.2 dB after
     - ``make test`` (``uc4_calibration``)
   * - Null depth after calibration from the covariance readout and
       captured rows
     - back to the use-case-2 figure (at least 50 dB)
     - 22.3 dB before, 31.8 dB with gain and phase only, 59.4 dB after
     - ``make test`` (``uc4_cov_calibration``)
   * - Adaptive SINR, all four beams, random start
     - within 3 dB of the double-precision optimum within 4,096 updates
     - within 3 dB from update 2,672 to 2,744, 14.1 to 14.3 dB against
       15.95 dB
     - ``make test`` (``uc1_converge``)
   * - Longest gap between updates of a beam, four beams at ``L = 63``
     - at least one update per 400 clocks
     - 262 clocks
     - ``make test`` (``update_rate``)
   * - SINR against interferer angular rate and step size
     - a sweep that prints SINR for the chosen steps
     - the table in the README and doc/verification.rst
     - ``make test`` (``mu_sweep``)
   * - Largest step against an abrupt interferer 30 dB above the user
     - the divergence guard trips
     - trips on the second snapshot
     - ``make test`` (``guard_trip``)
   * - Guard trip met by a soft reset on any clock of it
     - none (the specification requires a counted trip to complete)
     - completes at all 47 offsets of a 1- or 4-clock soft reset
     - ``make test`` (``guard_soft_reset``)
   * - Auto-swap after its snapshot
     - none (the specification allows at most 2,048 samples)
     - 140 to 488 samples (``K`` = 1 to 4)
     - ``make test`` (``adapt_autoswap``)
   * - Interferer inside the main lobe, derivative constraints
     - none
     - 1.3 dB below the constrained optimum after 383 updates
     - ``make test`` (``mainlobe_derivative``)
   * - Column commit wait while the engine runs
     - none (the specification allows at most 80 clocks)
     - 59 clocks
     - ``make test`` (``column_commit_running``)
   * - Committed weights against the distortionless constraint
     - within the stated quantization bound
     - worst 0.131 of the bound over 240 commits
     - ``make test`` (``distortionless``)
   * - Snapshots dropped at a 64-clock interval, four beams at ``L = 56``
     - none (the specification requires every drop to be counted)
     - 58 of 82 dropped and counted exactly, 24 taken, 96 pass records
       bit-exact, and 4 drops on invalid beats after a realignment
     - ``make test`` (``snap_drop``)
   * - Whole capture buffer: capture, drain and fill
     - 1 Mbit of capture SRAM
     - 256 rows bit-exact through a 512-burst drain, 256 filled rows read
       back exactly
     - ``make test`` (``capture_full_buffer``)
   * - Soft resets of 3 to 48 clocks in a running stream
     - none (the specification requires the pipelines and the covariance
       accumulation to be cleared)
     - 30 of 30 cases, no stale beat, every covariance result bit-exact
     - ``make test`` (``reset_soft_short``)
   * - Outputs under three X-initialization seeds, the tests of dv/tb/xinit_tests.txt
     - none
     - identical output digests in every listed test
     - ``make xinit``
   * - Line coverage of the shipped RTL, top-level, engine, record-path and
       small multi-chip testbenches
     - at least 90%
     - 99.8% (2,173 of 2,178)
     - ``make coverage``
   * - Branch coverage of the shipped RTL
     - at least 90%
     - 98.3% (1,120 of 1,139), a lower bound
     - ``make coverage``
   * - Test-plan cover points
     - every cover point of the test plan
     - 24 of 24 hit
     - ``make coverage``
   * - Mutants (deliberate test bugs on copies)
     - 30 one-line faults, each killed or proved equivalent, at most two
       waived
     - 41 rows: 39 killed, 2 waived (M026, M034), 0 survived
     - ``make mutants-ci``
   * - Formal proofs
     - swap atomicity, queue ordering and progress, snapshot and commit
       hand-over, a bounded proof stating its depth
     - 13 of 13 tasks (5 unbounded, the record merge's by k-induction and
       the engine's page holds by PDR, 4 bounded at 14, 20, 20 and 32 clocks,
       4 cover), and the Verilator run of every SVA copy
     - ``make formal``
   * - CI wall time, 8 cores
     - aims at half an hour
     - 1,754 s at ``f70ff1f``, from a clean clone with an empty HOME
     - ``bash .ci/run``
   * - CI wall time, pinned to 2 cores
     - none
     - 3,781 s at ``adef413``, measured with two layouts and two other
       builds on the machine beside it
     - ``bash .ci/run``
   * - Setup slack at the slow corner, whole block in one timing run,
       reduced build, before placement
     - no negative setup or hold slack at the slow and fast corners
     - +833 ps worst setup, from an earlier revision (the file names it)
     - ``make synth-reduced`` (syn/results_reduced.rst)
   * - Synthesis and timing of the full-size design, whole block in one
       timing run, before placement
     - synthesized and timed, failing paths fixed in the RTL
     - 5.76 million cells at revision ``df03faf``, +208 ps worst setup at
       the slow corner, total negative slack 0, no failing path, resets timed
       as ordinary paths, every unit positive on its own (+206 ps to
       +1,179 ps)
     - ``make synth`` (syn/results.rst)
   * - Layout of each unit at its reduced size
     - every net routed, no router DRC violation, no negative setup or hold
       slack at the slow and fast corners
     - met under this revision's constraints by all 28 runs
     - ``make pnr`` (syn/pnr_results.rst)
   * - Synthesized netlist against the model, one top-level test
     - passes
     - ``uc2_bitexact_small`` passes on the ``NumElem=1 NumBeam=1`` netlist,
       2,059 beats bit-exact (revision ``df03faf``)
     - ``make gates``
   * - Netlist started from X in Icarus, control outputs after reset
     - every control output known
     - 13 of 13 known in every clock, on the PDK's cell models (revision
       ``df03faf``)
     - ``make gates``

Not tested or not measured
--------------------------

The following features and figures of the requirements have no test, no
measurement, or only part of one at this revision.

* Hold and the fast corner are checked only in the layout runs, after
  clock tree synthesis, so only for the units laid out.
* No unit is laid out at full size, only at the reduced sizes of
  syn/pnr/units.txt (README, known issues).
* ``snap_drop`` takes which snapshots were used from the block's own
  trajectory records, because the specification does not fix when the engine
  frees a snapshot buffer. Engine-control events on dropped snapshots are
  tested by ``event_compose_dropped`` (one event, a busy drop) and
  ``snap_drop_event`` (one event per beam, drops on invalid beats).
* The requirements ask each beam to hold a user against up to three moving
  interferers. The tests use at most two interferers, of which one moves in
  ``mu_sweep``. ``uc1_multiuser``, where each beam also sees the other three
  users, is a known failure of the engine testbench.
* Calibration ahead of adaptation is tested in parts. The snapshot former
  runs on random equalizer coefficients, and the calibration tests measure
  fixed weights, but no test adapts after a calibration fit.
* Short soft resets (``reset_soft_short``) run with fixed weights. With
  adapting beams the snapshot former's side is checked only by the bound
  checkers.
* Of the same-clock cases in the specification's table of requests that
  meet, the tests provoke a bank swap against a commit write
  (``adapt_sched_swap``) and an engine page read against ``PAGE_CMD``
  (``column_commit_running``), and the weight-bank proof covers a shadow write
  or commit in the clock of a swap. The others, for example an equalizer
  shadow write meeting an equalizer swap, a counter increment meeting its
  clear or a timed mask change meeting an ``ELEM_MASK`` write, are set up by
  no test.
* How long a late command can wait behind others with the same index is
  neither proved nor tested.
* The 2,048-sample bound of ``AD_SWAP_INDEX`` is argued from the pass and
  write-back times, not proved. The tests saw at most 488 samples.
* The carry into the upper half of the sample index and the 32-bit counters
  at saturation are not reached in simulation. Only the schedule's ordering
  proof starts from a free index and so covers the carry there.
* The beam output unit has no row in the mutant table.
* The C register header is compiled in ``make lint`` but used by no test.
* The finite-precision study runs with ``make -C dv/model precision`` only,
  outside ``make test`` and CI.
