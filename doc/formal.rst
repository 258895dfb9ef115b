Narmada-DBF formal proofs
=========================

Four units carry rules that a simulation only samples, so we prove them with
SymbiYosys on small builds: swap atomicity in the weight banks, the fate of
every command in the beam schedule, the descriptor channel of the snapshot
former, and the order of engine-control events against commit writes in the
adaptation engine. Each proof has a harness in ``formal/ndb_<unit>_prop.sv``
that instantiates the unit with its interfaces, drives every input the unit
reads from a free top-level port and constrains those ports only where the
specification gives the environment a rule. ``make formal`` runs every
``.sby`` file in ``formal/`` and then the simulations described below, and
writes its results under ``build/formal``. A task passes only when sby reports
PASS, so a failure, an error or an undecided proof stops the target.

Yosys reads the harnesses with ``read_slang -D FORMAL``. Its proofs take
immediate assertions, so each property is written as one expression per
``assert`` over registers that the harness keeps one clock back. The harness
also reads internal signals of the unit through hierarchical names (the banks,
the queue and its level, the sequencer's apply strobe), because the rules are
about that state.

Without ``FORMAL`` the same files hold each property again as concurrent SVA,
and these copies run in Verilator. Each harness has a stimulus module,
``formal/ndb_<unit>_sim.sv``, that drives its ports with random values obeying
the environment rules below. ``make formal`` builds all of them into one
Verilator model (``formal/ndb_formal_sim.sv``) and runs it after the proofs,
and ``make -C formal sim`` runs it alone. The run stops with an error on the
first failing assertion. It also fails when a stimulus never reached one of
the antecedents it counts, so a quiet run cannot pass.

Builds and environment
----------------------

.. list-table::
   :header-rows: 1
   :widths: 18 24 58

   * - Unit
     - Build
     - Environment rules assumed
   * - ``ndb_weight_bank``
     - 1 element (4 weights a beam), 2 beams
     - Reset in the first clock. Commit, window requests and swap events are
       otherwise free, including a commit and a window write to the same beam
       in one clock, and a commit with swap in the clock of a scheduled swap.
   * - ``ndb_schedule``
     - 1 element, 2 beams (7 targets), queue of 32 as built
     - Reset in the first clock. The index of the ingest output is zero in
       the first clock after ``rst_n`` and steps by 2 each clock. Pushes and
       immediate events come at least three clocks apart and not in the same
       clock as a flush, ``CMD_INDEX`` holds in the clock before a push, and
       no request comes in the first three clocks after ``rst_n``.
       ``SCHED_LOOKAHEAD`` may change in any clock. The ingest fires a slot
       by its own rule with every beat valid: a slot armed in this clock and
       the one before fires when, one clock earlier, its index fell in the
       beat 4 samples ahead of the output, and never in soft reset.
   * - ``ndb_snapshot``
     - 1 element, 2 beams
     - The index starts at zero after ``rst_n`` and steps by 2 each clock.
       At most one engine event per beam and beat. The engine releases only
       a buffer whose descriptor it has taken, and a soft reset frees both
       buffers on the engine side too.
   * - ``ndb_engine``
     - 1 element, 2 beams, NLMS tail cut out
     - Reset in the first clock. A descriptor stays valid and unchanged until
       the engine takes it, which the snapshot proof shows of the former.
       Configuration, events, page-lock reports and the register window are
       otherwise free. The cut tail obeys the contract given below.

The ordering proof of the schedule lets the index start at any even value
instead, so the carry between the 32-bit halves of the index compares is
reached, and lets the ingest fire any armed slot at any time. The other
schedule and snapshot properties start at zero because the solver slows down
sharply with a free 64-bit start (see Gaps below).

To follow one command or one event we use a tracked token. The harness picks
one accepted push (schedule), one engine event of beam 0 (snapshot) or one
applied engine-control event (engine) through a free ``pick`` input and
follows it to its end. For the snapshot token the pick is made only when beam
0 has no event in flight, no further beam 0 event and no soft reset arrive
while it is tracked, so any second delivery that carries beam 0 is a
duplicate.

What the engine proof cuts
--------------------------

The engine property is about timing, namely which commit writes can still
happen once an event has changed a beam's state, and none of it depends on
sample or weight values. We therefore cut the NLMS tail out of the proof
model. The sby script replaces the five tail outputs that the sequencer reads
(``tail_slot_release``, ``tail_done_valid``, ``tail_done_beam``,
``tail_done_trip`` and ``tail_rd_wa``) with free values through Yosys
``cutpoint``, and checks with ``select -assert-count`` that all five exist, so
a renamed signal stops the proof instead of silently keeping the tail. With the
tail gone nothing reads the MAC array, the page data or the commit arithmetic,
and Yosys removes them as unused logic. What is left is the pass sequencer,
the descriptor queue, the word and commit pipelines with their tags and valid
bits, and the per-beam state.

The free tail outputs are held to this contract, which the engine simulation
asserts against the real tail (``a_tail_done_owed``, ``a_tail_release``):

* a report (``tail_done_valid``) names a beam of the build and comes only for
  a pass of that beam whose last word has already left the word stage, once
  per such pass;
* a slot is handed back only after the pass written into it has streamed;
* a trip flag is free on every report, so any pass may trip.

Within the contract the report can come at any time, early or never, which
covers every latency and every trip pattern of the real datapath. The
property still means what it says because the commit writes themselves are
formed by the uncut control of ``ndb_commit``, and an early report only lets
the sequencer move on sooner, which is the harder case for the property. The
engine simulation keeps the whole datapath, with trips provoked by small
guard settings.

The order of snapshots is checked with notes the harness keeps of each
accepted descriptor with data (its buffer and the low four bits of its index,
which suffice because the solver may give every descriptor its own). When the
sequencer takes a snapshot from its queue, the head of the queue must match
the oldest note not yet taken.

To name the commit writes of earlier snapshots, the harness gives every pass
an age when its first word is issued to the page RAM: old when it starts
before the tracked event is applied, and also old when it is the guard pass
of a trip in an old pass. The age travels with the words along a copy of the
issue-to-write delay (2 clocks to the page bus, 6 through the commit
pipeline), and two harness assertions tie that copy to the unit's own valid
bits.

Proof tasks
-----------

Times are those of one ``make formal`` run on this machine, with the default
of two sby processes, while it was shared with other work (load average
between 24 and 28 on 8 cores). Process time is the CPU time of the task. The
whole target took 5 minutes 52 seconds of wall time and 5 minutes 7 seconds
of user CPU time, of which the simulation build and run took about a minute.
A bounded result means no counterexample exists up to that many clocks from
reset, counting the reset clock.

.. list-table::
   :header-rows: 1
   :widths: 26 12 18 20 12 12

   * - Task
     - Mode
     - Engine
     - Depth
     - Wall time
     - Process time
   * - ``ndb_weight_bank`` ``prove``
     - prove
     - smtbmc yices
     - unbounded (induction, k = 4)
     - 4 s
     - 4 s
   * - ``ndb_weight_bank`` ``cover``
     - cover
     - smtbmc yices
     - 6
     - 3 s
     - 2 s
   * - ``ndb_schedule`` ``order``
     - prove
     - smtbmc bitwuzla
     - unbounded (induction, k = 6)
     - 61 s
     - 44 s
   * - ``ndb_schedule`` ``bmc``
     - bmc
     - abc bmc3
     - 14
     - 163 s
     - 142 s
   * - ``ndb_schedule`` ``cover``
     - cover
     - smtbmc bitwuzla
     - 13
     - 142 s
     - 83 s
   * - ``ndb_snapshot`` ``prove``
     - bmc
     - smtbmc bitwuzla
     - 20
     - 34 s
     - 33 s
   * - ``ndb_snapshot`` ``cover``
     - cover
     - smtbmc bitwuzla
     - 16
     - 4 s
     - 3 s
   * - ``ndb_engine`` ``bmc``
     - bmc
     - abc bmc3
     - 32
     - 73 s
     - 35 s
   * - ``ndb_engine`` ``cover``
     - cover
     - smtbmc bitwuzla
     - 22
     - 82 s
     - 69 s

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Property (harness assertion)
     - Task
     - Result
   * - After a swap the active bank equals the shadow of the clock before,
       every weight, with a commit or window write in the same clock
       (``a_swap_copies_old_shadow``)
     - weight bank ``prove``
     - pass
   * - Without a swap the active bank holds, whatever is committed
       (``a_active_held_without_swap``)
     - weight bank ``prove``
     - pass
   * - A commit fills the whole shadow (``a_commit_fills_shadow``)
     - weight bank ``prove``
     - pass
   * - After a swap the combiner has seen exactly the bank that becomes
       active, so a commit in the clock of a swap reaches it neither in part
       nor in the active bank (``a_swap_presented_whole``)
     - weight bank ``prove``
     - pass
   * - A commit with swap is the whole active bank two clocks later, also
       when a scheduled swap of the beam comes in the commit's clock
       (``a_commit_swap_new``, with ``a_auto_swap_timing`` tying the
       harness's view of the auto-swap to the bank's)
     - weight bank ``prove``
     - pass
   * - While the engine owns a beam only a commit changes its shadow
       (``a_owned_shadow_commit_only``)
     - weight bank ``prove``
     - pass
   * - Queued indices never decrease, and the tail is at most the last
       accepted index (``a_index_order``, ``a_tail_below_last``)
     - schedule ``order``
     - pass
   * - An accepted command stays at its place in the queue until it leaves
       the head, then stays armed in every target slot on its own index until
       that slot fires, unless a flush or soft reset ends it
       (``a_token_in_queue``, ``a_token_pushed``, ``a_token_armed``,
       ``a_token_slot_index``)
     - schedule ``bmc``
     - pass, bounded
   * - The head is discarded only when its index is below ``I + 16`` and
       arms only when it lies between ``I + 16`` and ``I + SCHED_LOOKAHEAD``,
       with the lookahead of four clocks before, which is when the threshold
       registers took it (``a_token_discard_late``, ``a_token_arm_window``)
     - schedule ``bmc``
     - pass, bounded
   * - Progress, clock by clock: a head within the lookahead, not late and
       with free slots arms in the same clock (``a_head_arms``), a late head
       is discarded in the same clock (``a_head_late_discards``), a late
       discard of the tracked command counts in ``stat.late`` in the next
       clock (``a_token_late_counted``), and while the tracked command is armed
       its index is at least ``I + 2``, so its targets have fired on it
       before its sample reaches the output (``a_token_armed_in_time``)
     - schedule ``bmc``
     - pass, bounded
   * - A fired slot is no longer armed in the next clock unless a command
       was loaded into it (``a_fire_once``)
     - schedule ``bmc``
     - pass, bounded
   * - A descriptor stays valid and unchanged while not ready
       (``a_desc_held``, ``a_desc_stable``)
     - snapshot ``prove``
     - pass, bounded
   * - A buffer offered to or held by the engine is never written
       (``a_owned_buffer_0``, ``a_owned_buffer_1``)
     - snapshot ``prove``
     - pass, bounded
   * - Descriptors are taken in non-decreasing index order
       (``a_sample_order``)
     - snapshot ``prove``
     - pass, bounded
   * - The tracked event is delivered at most once, with its own operand,
       with no later snapshot ahead of it, only with a snapshot at or after
       its sample, is reported pending until then, and goes alone within 4
       ready clocks when snapshots are off (``a_event_once``, ``a_event_op``,
       ``a_no_snapshot_overtakes``, ``a_event_with_later_snapshot``,
       ``a_event_pending``, ``a_lone_event_sent``)
     - snapshot ``prove``
     - pass, bounded
   * - No commit write of a pass that started before an engine-control event
       was applied, nor of the guard pass of a trip in such a pass, comes in
       the clock of the event or after it (``a_event_after_commits``)
     - engine ``bmc``
     - pass, bounded
   * - Snapshots are taken in the order the former delivered them, at most
       two wait, and no pass of a snapshot starts before the events that
       came with it are applied (``a_snapshots_in_order``,
       ``a_queue_bound``, ``a_passes_after_events``). With the row above,
       an event is applied only after every commit write of earlier
       snapshots.
     - engine ``bmc``
     - pass, bounded
   * - The harness copy of the issue-to-write delay matches the unit's page
       bus and commit writes, and a beam has at most one pass in the tail
       (``a_page_tracked``, ``a_write_tracked``, ``a_one_pass_per_beam``)
     - engine ``bmc``
     - pass, bounded

The progress bound is thus exact to the clock for every step a command takes
once it is due, and the firing itself lands in the beat that holds its index.
Commands behind the head are decided one per clock as they reach it. In
the bounded run the first tracked command fires at step 12, inside the depth
of 14.

Every harness also has cover statements, run as a ``cover`` task, so that a
vacuous environment shows up as an unreached cover. All of them are reached:
a swap together with a commit, with a window write and with a commit that
asks for its own swap, a tracked command armed, fired and discarded as late,
two queued commands, a head waiting on an armed slot of its target while the
tracked command holds it, a tracked event sent alone and attached to a
snapshot, both snapshot buffers owned, an applied event with a snapshot, a
commit write of a new pass after the tracked event, a guard commit, and an
event applied after a guard pass of an old trip.

Simulation of the SVA copies
----------------------------

The simulations run at the proof builds, with the same harness and the same
environment rules kept by the stimulus. The engine simulation has the whole
datapath, loads pages through the staging window and ``PAGE_CMD``, and sets
small guard values so that beams trip. Figures are those of the ``make
formal`` run above, each the number of times an antecedent was reached.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Simulation
     - Clocks
     - Antecedents reached
   * - ``ndb_weight_bank_sim``
     - 1,000,000
     - 75,954 swaps with a commit, 110,955 commits with swap, 29,428 window
       writes
   * - ``ndb_schedule_sim``
     - 2,000,000
     - tracked command armed 745, fired 674, discarded late 219, head
       waiting on a slot 20,514, four or more commands queued in 245,149
       clocks
   * - ``ndb_snapshot_sim``
     - 2,000,000
     - tracked event with a snapshot 461, alone 184, descriptor held 63,395,
       both buffers owned 107,686
   * - ``ndb_engine_sim``
     - 1,000,000
     - tracked events applied 469, later commit writes 9,547, guard writes
       1,307, trips 1,314, events waiting on a pass 38,706

Deliberate test bugs
--------------------

To see that the harnesses can fail, we applied deliberate test bugs to copies
of the RTL under ``build/`` and ran the matching task by hand. They are not
part of ``make formal``, and the product RTL was not changed.

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - Deliberate test bug (on a copy)
     - Task
     - Outcome
   * - A swap copies the incoming commit instead of the old shadow
     - weight bank ``prove``
     - caught, ``a_swap_copies_old_shadow`` and ``a_swap_presented_whole``
       fail at step 2
   * - A commit with swap loses its auto-swap when a scheduled swap of the
       beam comes in the same clock
     - weight bank ``prove``
     - caught, ``a_auto_swap_timing`` (the harness's copy of the auto-swap
       timing) fails at step 2
   * - The push check against the last accepted index removed
     - schedule ``order``
     - caught, ``a_index_order`` fails at step 5 of the base case
   * - Buffer 1 always seen as free by the capture
     - snapshot ``prove`` at depth 12
     - caught, ``a_owned_buffer_1`` fails at step 9
   * - The head arms while a slot of its target is still armed
       (``slots_free`` tied to 1 in ``ndb_schedule.sv``)
     - schedule ``bmc``
     - caught, ``a_token_slot_index`` fails at step 9, and the simulation
       stops on ``a_token_slot_index_sva`` at its 93,730th clock
   * - An event is applied without waiting for the commit pipeline to
       drain (``commit_idle`` left out of ``all_idle`` in ``ndb_adapt_seq.sv``)
     - engine ``bmc``
     - caught, ``a_event_after_commits`` fails at step 14
   * - An event is applied while a pass of the beam is still in the tail
       (``busy`` left out of ``all_idle``)
     - engine ``bmc``
     - caught, ``a_event_after_commits`` fails at step 22, by the guard
       commit of a pass that trips after the event
   * - Every accepted snapshot is written to the head of the engine's queue
       (``items[0]`` instead of ``items[count[0]]``)
     - engine ``bmc``
     - caught, ``a_snapshots_in_order`` fails at step 4

The head-arming bug needs a second command on a target whose first command is
still armed. The push rule keeps a command at least one lookahead after the
last one on its targets, so the second command can only arm that early when
``SCHED_LOOKAHEAD`` is raised between its push and its arming. The counter
example does exactly that: the first command arms with a large lookahead, the
second is pushed one lookahead later while the register holds a smaller value,
and the lookahead is raised again before the second reaches the head. With a
constant lookahead and the ingest firing on time, the second command cannot
arm before the first has fired, so the wait on an armed slot guards against a
change of ``SCHED_LOOKAHEAD`` in practice. The earlier harness held the
lookahead constant and let the ingest fire late, which put the second arming
past its depth of 12.

The snapshot row was run on the earlier revision of its harness and not
repeated. The proof part of that harness is unchanged since. Every other row
was run on the harnesses as they are now.

Existing checkers
-----------------

Several rules are also checked in simulation by the bound checkers. The
proofs do not replace them, and the checkers do not replace the proofs.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Harness assertion
     - Checker assertion on the same rule
   * - ``a_swap_copies_old_shadow``
     - ``ndb_weight_bank_chk.a_swap_copies_shadow``
   * - ``a_active_held_without_swap``
     - ``ndb_weight_bank_chk.a_active_only_on_swap``
   * - ``a_commit_fills_shadow``, ``a_swap_presented_whole``,
       ``a_commit_swap_new``
     - none (``a_shadow_writers`` checks only that nothing else writes)
   * - ``a_owned_shadow_commit_only``
     - ``ndb_weight_bank_chk.a_shadow_writers``
   * - ``a_index_order``
     - ``ndb_schedule_chk.a_index_order``
   * - ``a_fire_once``
     - ``ndb_schedule_chk.a_fire_once`` and ``a_load_free``
   * - token, window, arming and progress checks of the schedule
     - none (``a_pending_count`` checks the per-target counts)
   * - ``a_desc_held``, ``a_desc_stable``
     - ``ndb_snapshot_chk.a_valid_held``, ``a_desc_stable``
   * - ``a_owned_buffer_0``, ``a_owned_buffer_1``
     - ``ndb_snapshot_chk.a_buffer_stable``, which takes ownership from the
       former's own busy flags rather than from the engine side
   * - ``a_sample_order`` and the event token checks
     - none
   * - ``a_event_after_commits``, ``a_snapshots_in_order``,
       ``a_passes_after_events``
     - none

Gaps
----

* The schedule, snapshot and engine token properties are bounded. Depth 14
  lets the schedule see a few pushes only, so a full queue is not reached.
  The ordering proof is unbounded and covers every level. A deeper schedule
  run costs about half again as much time per extra clock.
* The schedule proof models the ingest by its firing rule with every beat
  valid, so a slot firing across a gap in the valid stream is not covered
  there. The ordering proof keeps the looser rule (any armed slot at any
  time).
* By our reading of the RTL, in the full build with 11 targets several
  commands with one index can leave the last of them to be discarded as late
  a few clocks after its index has passed, because one head is decided per
  clock. No property bounds how long a late command can wait behind others,
  so this case is not checked.
* With a free 64-bit start index, earlier revisions of the harnesses found no
  counterexample in clocks 0 to 10 (snapshot) and 0 to 5 (schedule) before we
  stopped them, so only the ordering proof covers the carry between the index
  halves.
* The schedule thresholds come from the ingest index of earlier clocks, and
  that index holds at zero in reset. A push in the first clock after
  ``rst_n`` therefore arms one beat early. The register file cannot push that
  early, so the proof assumes no request in the first three clocks.
* The snapshot token is picked only when beam 0 is quiet and no later beam 0
  event follows it, so events that the former combines are not checked for
  exactly-once delivery.
* A soft reset drops an engine event in flight in the former. The proof
  excludes it while an event is tracked, and the specification does not say
  whether such an event must survive.
* The engine proof tracks one applied event per reset and checks nothing
  across a soft reset, which flushes every pass in flight. The values of the
  committed weights are left to the engine testbench. Its bound of 32 clocks
  holds a few snapshots with their passes.
* The harnesses name internal signals of the sequencer ``ndb_adapt_seq``
  (the apply strobe, the issue and word registers, the queue head) and the
  tail ports in ``ndb_adapt``. A change
  to those names stops the proof and the simulation build, and the engine
  proof's file list must follow any new file that the adaptation RTL reads.
