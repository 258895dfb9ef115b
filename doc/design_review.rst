Design review
=============

The plan was broken against concrete cases before design work started. Each
row is one case that failed the plan, the fix that went into the
specification, and the test that covers it. A test named here runs in
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Re-steering an adaptive beam put a page select and a thaw for one beam
       on the same slot index. Both needed the beam's one engine-control slot,
       so the second went late and held up the swaps of other beams behind it.
     - high
     - Page, clear-wa and freeze or thaw are fields of one engine-control
       command. A push within one lookahead of a queued or armed command on
       the same target is rejected, so the head can always arm.
     - ``sched_rules``, ``resteer_slot``
   * - DR-2
     - A freeze reached the engine mid-round, firmware wrote new quiescent
       weights at once, and a pass on an earlier snapshot then committed over
       them.
     - high
     - Events are applied only after all work on earlier snapshots, commit
       writes included, and the frozen status changes only then.
     - ``freeze_then_write`` (engine testbench), ``freeze_write``
   * - DR-3
     - A capture window read during looping playback held PREADY low for good,
       so the write that stops playback could never be issued.
     - high
     - A window access while the capture state machine is busy completes at
       once with PSLVERR, and every PREADY wait has a stated bound.
     - ``capture_sources``, and the APB checker bounds every wait in every
       top-level test
   * - DR-4
     - On a guard trip the fallback ``w = wd`` could not be committed, since
       ``wd`` had streamed past and frozen beams take no passes.
     - medium
     - One commit-only pass over the page commits ``w = wd`` and swaps it live
       in every swap mode, then the beam freezes.
     - ``guard_trip`` (engine testbench)
   * - DR-5
     - A soft reset dropped ``tvalid`` of a held beat without a handshake.
     - medium
     - A held beat stays valid through a soft reset, no new beat is taken, and
       the first beat after it is the first of the next alignment.
     - ``reset_soft``
   * - DR-6
     - A posted column commit was overtaken by firmware refilling the staging
       register, writing a half-old column.
     - high
     - ``PAGE_CMD`` is not posted. PREADY stays low until the word is written,
       at most 80 clocks.
     - ``column_commit_running``, and page loading in the engine testbench
   * - DR-7
     - A covariance readout took longer than a block and mixed two blocks.
     - medium
     - The readout copy is held from the first access until released, and
       blocks that end meanwhile are counted.
     - ``cov_block``
   * - DR-8
     - No single power-of-two step both clears a random starting ``wa`` within
       4,096 updates and keeps the misadjustment within 3 dB.
     - high
     - Acquisition and tracking settings per beam, and ``p`` loaded with the
       first ``uᴴu``.
     - ``uc1_converge`` (engine testbench)
   * - DR-9
     - At smoothing 0 the NLMS cannot diverge, so the guard could not be
       tested.
     - medium
     - Default smoothing ``s = 4`` and an abruptly appearing interferer 30 dB
       above the user.
     - ``guard_trip`` (engine testbench)
   * - DR-10
     - The plan miscounted the weights the combiner reads per clock.
     - low
     - Text corrected to 256 complex weights, no size changed.
     - None needed
   * - R2-1
     - With the queue empty and swap A for beam 0 armed at 4,900, a push of B
       for beam 0 at 4,500 passed every check, then could neither arm nor
       wait without losing A or blocking the queue.
     - high
     - A push below the last accepted index is rejected, also when that
       command has left the queue, until a flush.
     - ``sched_rules``
   * - R2-2
     - A thaw restarted acquisition on a converged beam, and the large step
       and leakage undid its nulls.
     - high
     - Acquisition starts only after ``wa`` was cleared (reset, clear-wa or a
       guard trip). A thaw that keeps ``wa`` resumes with the tracking setting.
     - ``thaw_resume`` (engine testbench)
   * - R2-3
     - An equalizer swap read as a bank flip restored stale coefficients on
       every element but the one firmware had rewritten.
     - high
     - The swap copies shadow into active and leaves the shadow unchanged.
     - ``eq_swap_copy``
   * - R2-4
     - Firmware could not learn the index of a slot boundary, because nothing
       recorded the index at the frame pulse.
     - high
     - ``FRAME_INDEX`` holds the index of the last frame start, read
       coherently through its low word.
     - ``uc2_bitexact`` and every top-level test that aligns on it
   * - R2-5
     - A soft reset could be read as unfreezing beams and returning them to
       page 0, putting an old user's ``wd`` live.
     - medium
     - A soft reset keeps each beam's page and freeze state. ``rst_n`` leaves
       every beam frozen on page 0.
     - ``reset_midflight`` (engine testbench) and ``regs`` (reset values of
       ``AD_STATUS``)
   * - RF-1
     - The register file had grown to about 720 lines in one module, past the
       house limit of about 600 lines of logic per file.
     - low
     - The APB sequencing stays in ``ndb_regs``, and the configuration
       registers, the status and interrupt registers and the window routing
       moved into ``ndb_regs_config``, ``ndb_regs_status`` and
       ``ndb_regs_window``, with no change in behaviour.
     - ``regs``, ``uc2_bitexact``
   * - FV-1
     - The schedule proof stopped at depth 12, before a second command can
       arm on a target whose first command is still armed. A deliberate test
       bug on a copy, in which the head arms over an armed slot and so loses
       the earlier command, passed the proof. Nothing proved either that an
       accepted command fires on its index or is discarded and counted.
     - medium
     - The harness lets ``SCHED_LOOKAHEAD`` change in any clock, which brings
       the second arming within the bound, models the ingest's firing rule
       and holds reset for one clock only. Progress properties were added.
       The bug on the copy is now caught at step 9. No RTL change.
     - ``make formal``: ``ndb_schedule`` ``bmc`` at depth 14
       (``a_token_slot_index``, ``a_token_armed_in_time``,
       ``a_head_arms``, ``a_head_late_discards``,
       ``a_token_late_counted``), and their SVA copies in ``make -C formal
       sim``
   * - FV-2
     - The hand-over between snapshots and commits was proved only on the
       former's descriptor channel. No proof showed that an engine-control
       event waits for every commit write of earlier snapshots, or that a
       commit write and a scheduled swap of one beam in one clock leave the
       active bank entirely old or entirely new.
     - medium
     - New engine proof with the tail cut out, and three more weight bank
       properties on the commit interface. Both hold on the RTL as it is.
       No RTL change.
     - ``make formal``: ``ndb_engine`` ``bmc`` at depth 32
       (``a_event_after_commits``, ``a_snapshots_in_order``,
       ``a_passes_after_events``), ``ndb_weight_bank`` ``prove``
       (``a_swap_copies_old_shadow``, ``a_swap_presented_whole``,
       ``a_commit_swap_new``, ``a_owned_shadow_commit_only``), and their
       SVA copies in ``make -C formal sim``
   * - RF-2
     - A bank swap already past the ingest when a soft reset started still
       swapped, although the soft reset had cleared the schedule, so firmware
       could not tell which of its events had acted.
     - high
     - A soft reset cancels every event that has not acted by the clock
       before it starts, in all of its targets. The specification gives per
       event kind the clock in which it acts, and the equalizer and combiner
       drop the events in flight.
     - ``reset_soft``
   * - RF-3
     - A test mutant that let every accepted window write reach the weight
       shadow survived, because no test wrote the shadow of a beam the engine
       owns.
     - medium
     - ``shadow_readback`` writes the shadow of each thawed beam and checks
       that the write fails and the words stay as the model has them.
     - ``shadow_readback``
   * - RF-4
     - The equalizer and combiner checkers each carried their own copy of the
       sideband checks, and neither allowed for events dropped by a soft
       reset.
     - low
     - One checker, ``ndb_sideband_chk``, holds the sideband checks for both
       and checks that a soft reset drops exactly the events in flight.
     - RTL assertions in every top-level test
   * - AD-1
     - A soft reset that landed while a guard trip was pending cleared the
       guard request and the busy flag. The guard commit never came, and the
       beam kept adapting, unfrozen, with nothing in ``AD_STATUS`` or
       ``AD_TRIP_CNT``.
     - high
     - A pass ends in the clock it counts in ``AD_UPDATE_CNT``. A soft reset
       before that aborts it, and a trip counted by then always completes. The
       engine keeps the beam busy through the soft reset and runs the guard
       pass again after it when its commit had not been written.
     - ``guard_soft_reset`` (engine testbench, a soft reset on every clock
       from before the update report to after the trip pulse)
   * - AD-2
     - Nothing fixed the sample from which an auto-swap commit is live. The
       top-level tests learned it from the design's own ``tuser`` new-bank
       flag, so a swap on the wrong beat could not fail them.
     - medium
     - ``AD_SWAP_INDEX[b]`` holds the index of the first sample formed with
       the weights of the last commit that swapped itself, read coherently
       through its low word, and the swap comes at most 2,048 samples after the
       snapshot's index. The model puts every such commit live at the index the
       register takes and checks the bound.
     - ``adapt_autoswap``, ``adapt_sched_swap``, ``distortionless``,
       ``resteer_slot``, ``freeze_write``, ``mask_reload``,
       ``mainlobe_derivative``, ``column_commit_running``,
       ``event_with_snapshot``
   * - AD-3
     - The split-product helpers (``sat24``, ``mul_high``, ``mul_low``,
       ``combine``) stood in both the tail and its update stage, so a fix in
       one copy could miss the other.
     - low
     - They live in ``ndb_adapt_pkg`` alone, with no change in behaviour.
     - ``bitexact_wa`` and every other engine testbench test, bit-exact
       against the model
   * - CV-1
     - Use case 4 was closed from captured element data only. The covariance
       readout, which the requirement puts between capture and correction,
       was never the firmware's input.
     - medium
     - A second calibration test takes each lane's gain and phase from a
       ``WIN_COV`` block of a broadside source and the frequency-response
       shape from captured rows, and measures the nulls on the RTL's beam
       output before and after.
     - ``uc4_cov_calibration``
   * - RS-1
     - A soft reset shorter than the equalizer latency (6 clocks) let beats
       already in the equalizer leave it valid after the soft reset ended,
       where the covariance unit, the snapshot former and the capture unit
       could take them. Only the beam outputs were held closed until the old
       beats had passed.
     - high
     - On a soft reset the equalizer and the combiner clear every beat in
       flight down to its index, and a new-bank flag on a cleared beat goes
       with the next valid beat. The specification already asked for this, so
       only the RTL changed.
     - RTL assertions in every top-level test (``ndb_sideband_chk`` in both
       units, ``ndb_top_chk`` on the beam ports). No top-level test yet runs a
       soft reset shorter than 6 clocks with a stream running.

The multi-chip cascade was reviewed the same way before its design work.
Its tests run in the multi-chip testbench (``make -C dv/tb_cascade test``,
part of ``make test``). The distributed adaptation is specified (Record
protocol and Distributed adaptation arithmetic in the specification), its
record protocol is model-checked in Murphi (``make model``, formal page,
Cascade record protocol) and its arithmetic is in the chained C model
(``make -C dv/model test``, ``cascade_adapt_test``). Its RTL is not built, so
the rows that it fixes are covered by the models only, and their top-level
tests are planned in the test plan.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - Four chips, four beams at ``L = 63``, snapshots every 64 clocks. The
       first chip got each update 72 clocks after the last chip, so its
       write-backs, pass starts and buffer releases ran late, and from about
       clock 832 the two halves of the chain dropped different snapshots.
       Every merge was then void and no beam updated for over 600 clocks.
     - high
     - The engines run in lockstep. Each update record carries an apply
       index (``APPLY``, the last chip's index plus ``CAS_APPLY_LEAD``,
       translated per hop), and every chip starts the write-back there.
     - Murphi model: every chip applies the same sequence of updates, no
       deadlock, FIFOs within depth (``two_chips``, ``three_chips``). C model:
       ``uc1_converge_2_chips``, ``uc1_converge_4_chips``. RTL:
       ``chain4_snap64`` (four chips, snapshots every 64 clocks, drops equal on
       every chip, no merge void), ``chain2_uc1`` and ``chain4_uc1`` (update
       gap within 400 clocks) in ``dv/chain_tb``
   * - CR-2
     - Commits reached the shadow bank at a different time on each chip and
       swapped later at a separate index. A freeze showed before the armed
       swap, and a swap scheduled between two chips' commit writes put commit
       k live on one chip and k − 1 on another.
     - high
     - Commits are written at the apply index on every chip and swap on the
       next clock, and a frozen beam's shadow passes to firmware only after
       every earlier update is applied.
     - C model: commits written at the apply of their record on every chip
       (``standalone_equivalence``, ``void_updates``). RTL:
       ``chain4_freeze_handover`` and ``chain4_sched_swap`` (every chip
       writes each commit in the same clock, at its apply index), and
       ``cas_adapt`` at the top (every commit live on the same instant on
       every chip, last chip's beams bit-exact)
   * - CR-3
     - The link carried 16 index bits, so the hop offset was known only
       modulo 65,536 samples. After a chip's reset released 1 ms late,
       firmware programmed ``SNAP_NEXT`` 720,896 samples off, and every merge
       went void.
     - high
     - Every link beat carries the sender's full 64-bit index, and
       ``CAS_OFFSET`` is 64 bits.
     - ``cas_late_release`` (chip 2 of four released 368,640 clocks late,
       both of its offsets read back exactly), ``cas_reset`` (one chip's
       ``rst_n`` mid-stream), ``cas_bitexact`` (offsets of randomly spread
       releases)
   * - CR-4
     - A return link that dropped for a few microseconds, or a soft reset of a
       chip holding an update, left two chips without updates that the others
       applied, with no error.
     - high
     - Contribution records carry each chip's applied-update count
       (``APPLIED``), record words carry sequence numbers, and any
       disagreement at a merge trips the beam on every chip.
     - Sequence numbers: ``cas_records`` (a lost and a repeated word counted
       on every later hop of both links). Merge and trips: the Murphi model
       (every fault ends in a common void or a trip, never in silent
       divergence, with the gap rule for 8 lost words and the reset mark
       that it found), and ``disagreement_trip`` of the C model. RTL:
       ``chain4_lost_update`` (a lost update record trips the beam on every
       chip, then a lost trip record, see the known issues for its state),
       ``chain4_soft_reset`` and ``chain4_chip_rst_n``, ``cas_adapt_reset``
       at the top, and the record path's ``dv/records_tb`` tests
   * - CR-5
     - The leakage shift switched from acquisition to tracking on a count
       that only the last chip kept, so the first chip kept leaking or never
       leaked.
     - medium
     - The update record carries the leakage shift of the current setting
       (``LEAK``).
     - C model: every chip applies the record's ``LEAK``
       (``standalone_equivalence`` through the acquisition-to-tracking
       switch, ``uc1_converge_2_chips``). RTL: ``chain4_leak_switch`` (the
       same leakage on every chip across the switch)
   * - CR-6
     - A trip's commit-only pass needs a free pass slot and 65 clocks after
       the trip record, which a lead sized for ordinary commits did not
       cover, so every chip swapped late at a different sample.
     - low
     - The commit-only pass starts at the first free pass slot at or after
       the apply index, the same on every lockstep chip.
     - Murphi model (trips apply at ``A`` on every chip), C model
       ``guard_summed_norm``. RTL: ``chain4_guard_trip`` (every chip's guard
       commit written in the same clock)
   * - CR-7
     - Floor to the link then one final rounding equals one rounding only for
       round half up. Convergent rounding fails (shift 5, ``G = 4``, sum 81
       gives 3 against 2).
     - low
     - The final rounding stays half up, and the specification states the
       identity for every shift from 0 to 31.
     - ``make -C dv/model test`` (``cascade_test``: the identity for every
       shift, the counterexample, one chip against standalone),
       ``cas_bitexact``
   * - CR-8
     - Holding ``u_c`` and the formed commit per beam until the update
       arrives was missing from the memory budget, and the cascade latency on
       the last of four chips (about 100 clocks) exceeded the single-chip
       48-clock limit with no cascade figure.
     - low
     - Held commits (8 kbit of flops) are budgeted, and the cascade latency
       limit is 128 clocks on the last of four chips with 16-clock hops.
     - Latency: ``cas_link_errors`` on four reduced chips with 16-clock
       hops. Held commits: ``ndb_commit_hold`` (64 weights per beam in
       flops), checked by every commit of the chain and top-level tests
