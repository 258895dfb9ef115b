Narmada-DBF formal proofs
=========================

Five units carry rules that a simulation only samples, so we prove them with
SymbiYosys on small builds: swap atomicity in the weight banks, the fate of
every command in the beam schedule, the descriptor channel of the snapshot
former, the order of engine-control events against commit writes in the
adaptation engine and the pages it holds for those events, and the merge of cascade contribution records. Each proof has a harness in ``formal/ndb_<unit>_prop.sv``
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
     - 1 element, 2 beams, a drop queue of 3
     - The index starts at zero after ``rst_n`` and steps by 2 each clock.
       At most one engine event per beam and beat. The engine releases only
       a buffer whose descriptor it has taken, and a soft reset frees both
       buffers on the engine side too. The role (standalone or cascade) is
       free and changes only in ``rst_n``.
   * - ``ndb_engine``
     - 1 element, 2 beams, NLMS tail cut out
     - Reset in the first clock. A descriptor stays valid and unchanged until
       the engine takes it, which the snapshot proof shows of the former.
       An event's page mask (``event_pages``) holds at least the page of its
       op, so masks of merged events occur. Configuration, events, page-lock
       reports and the register window are otherwise free. The cut tail obeys
       the contract given below.

The ordering proof of the schedule lets the index start at any even value
instead, so the carry between the 32-bit halves of the index compares is
reached, and lets the ingest fire any armed slot at any time. The other
schedule and snapshot properties start at zero because the solver slows down
sharply with a free 64-bit start (see Gaps below).

To follow one command or one event we use a tracked token. The harness picks
one accepted push (schedule), one engine event of beam 0 (snapshot) or one
applied engine-control event (engine) through a free ``pick`` input and
follows it to its end. The engine's ``pages`` task picks one event as the
engine takes it in the same way (see Engine page holds). For the snapshot token the pick is made only when beam
0 has no event in flight, and no soft reset arrives while it is tracked.
Later beam 0 events may arrive and may be merged into the tracked one, which
then travels in the page mask of the merged event (doc/architecture.rst,
Cascade). The page lock of the tracked event is checked in every run, merges
included, and the checks of a single delivery only in runs without a later
event (see Gaps). The ``order`` task adds one check to the ``prove`` model,
that the first beam 0 descriptor after the tracked event has the tracked page
in its mask.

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

Engine page holds
-----------------

A ``PAGE_CMD`` write is refused while an engine-control event that selects its
page is pending, and the engine's share of that lock is ``page_held`` of the
sequencer. It must hold the page of every event the engine has taken from
the former, from the clock after the take through the clock in which the
event is applied, and nothing else. In the clock of the take the event is
still the former's, and ``pending_pages`` (held one clock more in
``ndb_page_lock``) covers it. A soft reset flushes the sequencer's queue at
the end of its first clock, so the hold lasts through that clock and not
after it.

The ``pages`` task checks this in two ways. First, the harness picks one
event as the engine takes it, through the free inputs ``pick_event`` and
``pick_beam``, and follows it by the sequencer's own steps: lone, in one of
the two queued snapshots or in the current one. A lone event goes into the
next snapshot the engine takes, or becomes the current one when the
sequencer takes it alone, and a queued snapshot moves up when the head is
taken. The tracked event ends when the current snapshot's events are applied,
or at the end of the first clock of a reset or soft reset. In every clock in
between,
including the clock of the apply and the first clock of a soft reset,
``page_held`` of its beam must contain its whole page mask
(``a_tracked_held``), and the apply must carry that mask for the beam
(``a_tracked_applied``). The mask of a descriptor that the former merged has
both pages, and a lone event that later events of its beam meet in the
engine keeps its own page, so merges on either side are covered.

Second, the harness keeps the page masks of every event taken and not yet
applied, sorted by the same places, and asserts that ``page_held`` holds no
page outside them (``a_held_pending``). The only exception is the clock
after the first clock of a soft reset, in which the pages of the events that
the soft reset cleared are still held (Pages in doc/interface.rst). So a
hold may not outlast the apply by a single clock, nor appear for a beam with
no event pending.

The task runs ``abc pdr`` and proves its assertions for every depth,
with the tail cut out under the contract above. We tried ``abc bmc3`` first.
It needed 36 seconds to reach 22 clocks with each clock slower than the one
before, and we stopped it there. An earlier harness that numbered the
descriptors, as the checker below does, took 25 minutes to reach 24 clocks
in the ``bmc`` task.

The bound checker ``ndb_adapt_chk`` has the same rule for every simulation of
the engine testbench and the top testbench (``a_page_held_pending``,
``a_page_held_only_pending``). It numbers every accepted descriptor and
notes, when the sequencer takes a snapshot or the lone events, the number
below which its apply will cover every descriptor. The pages it expects held
are those of events whose descriptor number is not yet covered, in both
directions, so it is a second formulation of the harness's model rather
than a copy of it. A dropped snapshot of a cascade role is queued like one
with data there.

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
     - 342 s
     - 286 s
   * - ``ndb_snapshot`` ``order``
     - bmc
     - smtbmc bitwuzla
     - 20
     - 553 s
     - 348 s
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
     - 21 s
     - 35 s
   * - ``ndb_engine`` ``pages``
     - prove
     - abc pdr
     - unbounded (PDR)
     - 12 s
     - 25 s
   * - ``ndb_engine`` ``cover``
     - cover
     - smtbmc bitwuzla
     - 22
     - 123 s
     - 147 s
   * - ``ndb_cascade_merge`` ``prove``
     - prove
     - smtbmc yices
     - unbounded (induction, k = 12)
     - 59 s
     - 46 s
   * - ``ndb_cascade_merge`` ``cover``
     - cover
     - smtbmc bitwuzla
     - 16
     - 62 s
     - 50 s

The two ``ndb_cascade_merge`` rows come from a later ``make -j2 formal``
pinned to two cores (``taskset -c 6,7``) beside two layouts and other builds,
at a load average of 20 to 23 on 8 cores, and are not part of the total
above. That whole run took 307 s of wall time and 438 s of user CPU time.
The invariants of the merge's harness are in its cover task's model too,
and that task took 50 s of process time. The ``ndb_snapshot``
``prove`` and ``cover`` rows come from ``make -C formal ndb_snapshot`` at
``52b7189`` (load average 13 to 15, beside two layouts). The ``order`` row comes from
that task of ``make -C formal ndb_snapshot`` run alone (``sby -f
ndb_snapshot.sby order`` in ``formal``) at ``a2ad004``, at a load average
of 10 to 18 beside other builds. None of these rows is part of the total.
The three ``ndb_engine`` rows come from ``make -C formal ndb_engine`` at
``10ab6f4``, beside a
full-size synthesis and a layout. The cover task took 73 s before its three
new covers.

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
   * - A dropped snapshot goes to the engine only in a cascade role, only
       for a drop that happened, and every drop is taken by the engine or
       counted as lost within the queue depth plus two
       (``a_dropped_cascade``, ``a_drop_owed``, ``a_drop_bound``)
     - snapshot ``prove``
     - pass, bounded
   * - The tracked event is delivered at most once, with its own operand,
       with no later snapshot (taken or dropped) ahead of it, only with a
       snapshot at or after its sample, keeps its own page locked
       (``pending_pages``) until then whatever later beam 0 events do, and
       goes alone within 4 ready clocks when snapshots are off, 8 in a
       cascade role, where it waits behind the queued drops
       (``a_event_once``, ``a_event_op``, ``a_no_snapshot_overtakes``,
       ``a_event_with_later_snapshot``, ``a_event_pending``,
       ``a_lone_event_sent``)
     - snapshot ``prove``
     - pass, bounded
   * - The first beam 0 descriptor taken after the tracked event has the
       tracked event's page in ``event_pages`` (``a_event_pages``)
     - snapshot ``order``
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
   * - The tracked engine-control event's pages are held from the clock after
       the engine takes it through the clock of its apply, also in the first
       clock of a soft reset, and the apply carries them
       (``a_tracked_held``, ``a_tracked_applied``)
     - engine ``pages``
     - pass
   * - No page is held that no event taken and not yet applied selects,
       but for one clock after a soft reset clears them (``a_held_pending``)
     - engine ``pages``
     - pass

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
tracked command holds it, a tracked event sent alone, attached to a
snapshot, carried by a dropped snapshot, delivered after a later beam 0 event,
merged with one, delivered with both pages in its mask, and taken while a
later one holds the other page, both pages of beam 0 pending, both snapshot
buffers owned, a drop lost to a full queue, an applied event with a snapshot,
a commit write of a new pass after the tracked event, a guard commit, an
event applied after a guard pass of an old trip, and a held event that a
newer event of its beam met while lone, one applied after it waited behind a
running pass, and one discarded by a soft reset.

Simulation of the SVA copies
----------------------------

The simulations run at the proof builds, with the same harness and the same
environment rules kept by the stimulus. The engine simulation has the whole
datapath, loads pages through the staging window and ``PAGE_CMD``, and sets
small guard values so that beams trip. Figures are those of the ``make
formal`` run above, each the number of times an antecedent was reached,
except the snapshot and engine rows, which are from ``make -C formal sim``
at ``52b7189``.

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
     - tracked event with a snapshot 339, alone 293, with a dropped
       snapshot 40, after a later beam 0 event that was not merged 146,
       merged with one 6, descriptor held 302,006, both buffers owned
       94,254, drops lost to a full queue 2,385 (both roles, the engine
       stalling now and then), both pages of beam 0 pending in 105,440
       clocks
   * - ``ndb_engine_sim``
     - 1,000,000
     - tracked events applied 455, later commit writes 9,382, guard writes
       1,245, trips 1,247, events waiting on a pass 40,224, held events
       applied 1,529, of which 77 met a newer event of their beam while lone
       and 840 waited behind a pass, held events discarded by a soft reset
       47. From ``make -C formal sim`` after the ``pages`` task was added.
   * - ``ndb_cascade_merge_sim``
     - 1,000,000
     - merged pairs 5,806, tracked own and upstream records out 390 and
       319, tracked records discarded as stale 195, clocks with a lone head
       at its time-out 64,332 (own) and 54,212 (upstream), records refused
       by a full FIFO 144,468. From ``make -C formal sim``, run after the
       figures above.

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
   * - The former reports one pending page per beam, that of the slot's
       event, else of the newest queued event, else of the descriptor's
     - snapshot ``prove``
     - caught, ``a_event_pending`` fails at step 4, with the tracked event
       in the descriptor and a later one for the other page in the slot
   * - Two events merged in the former's slot keep only the later page in
       the slot's mask
     - snapshot ``prove``
     - caught, ``a_event_pending`` fails at step 5
   * - A lone event goes out in the clock in which a drop is pushed
       (``!drop_push`` left out of ``lone_free`` in ``ndb_snapshot.sv``)
     - snapshot ``order``
     - caught, ``a_event_pages`` fails at step 5
   * - A snapshot queued in the engine keeps only its own events' pages
       when it takes lone events of the same beam (``loose_now_pages`` left
       out of the merged ``ev_pages`` in ``ndb_adapt_seq.sv``)
     - engine ``pages``
     - caught, ``a_tracked_held`` fails at step 4
   * - The lone events' pages are no longer held in the clock in which the
       sequencer takes them (``page_held`` drops ``loose_pages`` when
       ``take_loose`` is high)
     - engine ``pages``
     - caught, ``a_tracked_held`` fails at step 2, and
       ``ndb_adapt_chk.a_page_held_pending`` stops ``pending_lock_merged``
       of the engine testbench
   * - The current snapshot's events are no longer held in the clock of
       their apply (``page_held`` drops ``cur_ev_pages`` when
       ``apply_events`` is high)
     - engine ``pages``
     - caught, ``a_tracked_held`` fails at step 3, and
       ``ndb_adapt_chk.a_page_held_pending`` stops ``pending_lock_merged``
       and ``held_page_release``
   * - ``page_held`` also reads the queue entry just past the queued ones
       (``<=`` for ``<`` against ``item_count``)
     - engine ``pages``
     - caught, ``a_held_pending`` fails at step 1, and
       ``ndb_adapt_chk.a_page_held_only_pending`` stops
       ``pending_lock_merged`` and ``held_page_release`` in their first
       clocks after reset

The four engine ``pages`` rows were run on copies of the tree under
``build/`` with ``sby -f ndb_engine.sby pages``. For the checker, the engine
testbench was built from each copy and ran ``pending_lock_merged`` and
``held_page_release``. With the first of the four, every test of the engine
testbench gave the same result as on the product tree (all pass but the
known failure ``uc1_multiuser``), so no test there reaches a lone event that
a queued snapshot takes with an event of the same beam. Run through ``make -C
formal sim`` on its copy, it stops the engine simulation on
``a_tracked_held_sva`` within 16,000 clocks.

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

The buffer 1 row and the row of the single reported page were run on
earlier revisions of the snapshot harness and not repeated. Every other row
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
     - ``ndb_snapshot_chk.a_snapshot_order`` for taken and dropped
       snapshots, the event token checks none
   * - ``a_event_pending``
     - ``ndb_snapshot_chk.a_event_locks_page`` and ``a_lock_has_event``,
       which compare ``pending_pages`` with the events in the slot, the
       queue entries and the descriptor by their page masks,
       ``a_queued_events`` for the queue's per-page counts, and
       ``a_slot_pages``, ``a_entry_pages`` and ``a_desc_pages``, which ask
       every waiting event's mask to hold its own page
   * - ``a_dropped_cascade``, ``a_drop_owed``, ``a_drop_bound``
     - ``ndb_snapshot_chk.a_dropped_cascade``, ``a_drop_queued``,
       ``a_drop_lost_counted`` and the index shadow of ``a_dropped_in_order``
   * - ``a_event_after_commits``, ``a_snapshots_in_order``,
       ``a_passes_after_events``
     - none
   * - ``a_tracked_held``, ``a_held_pending``
     - ``ndb_adapt_chk.a_page_held_pending`` and
       ``a_page_held_only_pending``, for every event at once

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
* The snapshot token is picked only when beam 0 is quiet, and delivery at
  most once with its own operand is checked only in runs without a later beam
  0 event, so events that the former combines are not checked for it.
* The first beam 0 descriptor ends the tracking, so ``a_event_pending``
  checks nothing after it, and the ``order`` task checks only that this
  descriptor carries the tracked event's page.
* The ``pages`` task checks ``page_held`` of the sequencer only. That
  ``ndb_page_lock`` ORs it with the in-use pages and ``pending_pages``, and
  that the page store refuses a write by the lock of clock ``W − 3``, is left
  to the engine testbench (``pending_lock_edge``, ``pending_lock_merged``,
  ``held_page_release``). Like the ``bmc`` task it is proved for the
  standalone role with one element and two beams, so a dropped snapshot
  queued in a cascade role is checked only by ``ndb_adapt_chk``.
* A soft reset drops an engine event in flight in the former. The proof
  excludes it while an event is tracked, and the specification does not say
  whether such an event must survive.
* The engine proof tracks one applied event per reset and checks nothing
  across a soft reset, which flushes every pass in flight. The values of the
  committed weights are left to the engine testbench. Its bound of 32 clocks
  holds a few snapshots with their passes.
* The harnesses name internal signals of the sequencer ``ndb_adapt_seq``
  (the apply strobe, the issue and word registers, the queue head), the
  tail ports in ``ndb_adapt`` and, for the merge cover, the former's
  slot, input register, capture and queue count. A change
  to those names stops the proof and the simulation build, and the engine
  proof's file list must follow any new file that the adaptation RTL reads.

Cascade record merge
--------------------

The merge of ``ndb_cascade_records`` decides which contribution records leave
a middle or last chip, so a lost, repeated or reordered record there turns
into a wrong decision on every chip. The harness ``ndb_cascade_merge_prop``
instantiates ``ndb_cascade_merge`` with FIFOs of 2 records (the ``Depth``
parameter, 16 in the product) and drives both FIFO inputs, the output ready,
the role flag ``alone`` of a first chip and the time-out from free ports. The
environment follows the record protocol: the records of each side come in key
order, only two beams are used, an own record never carries ``TIMEOUT``, and
``alone`` and the time-out (at most 4) change only in a reset. To keep the
proof small it also holds the snapshot indices below 16, ``APPLIED`` to one
bit, and ``E``, ``Q`` and ``NORM`` at zero, because the merge decisions read
keys and kinds only. The sums are checked by the simulation copy, which
drives them with random values, and the sums and word packing of whole chains
of record units were compared with the C model (``ndb_cascade_merge``) in a
separate simulation that is not part of the repository.

One own record and one upstream record are tracked from the push that accepts
them to the pop that takes them out, by counting the records in front of
them.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Property (harness assertion)
     - Task
     - Result
   * - Neither FIFO holds more than its depth (``a_own_fill``,
       ``a_up_fill``)
     - ``prove``
     - pass, unbounded (k-induction)
   * - Every record that leaves comes after the one before in key order, so
       none leaves twice, except a trip request popped alone, which does not
       move the key the next record is compared with (``a_out_order``)
     - ``prove``
     - pass, unbounded (k-induction)
   * - A tracked trip request is never discarded as stale, and it leaves as a
       trip request (``a_own_trip_kept``, ``a_up_trip_kept``,
       ``a_own_trip_out``, ``a_up_trip_out``)
     - ``prove``
     - pass, unbounded (k-induction)
   * - A tracked record stays in its FIFO until it is the head that is
       popped, that head is exactly the record pushed, and it then leaves as
       the output record with its key or as a counted stale discard
       (``a_own_token_inside``, ``a_up_token_inside``, ``a_own_token_head``,
       ``a_up_token_head``, ``a_own_token_out``, ``a_up_token_out``,
       ``a_own_token_stale``, ``a_up_token_stale``)
     - ``prove``
     - pass, unbounded (k-induction)
   * - A head alone is popped in the first clock in which it has waited
       ``CAS_TIMEOUT.MERGE`` clocks, once the other FIFO was empty in the
       clock before and the output is free (``a_own_timeout``,
       ``a_up_timeout``)
     - ``prove``
     - pass, unbounded (k-induction)
   * - A merged pair carries the sums of Distributed adaptation arithmetic
       (``a_pair_sums_sva``)
     - simulation only
     - pass

The ``prove`` task is a k-induction proof with smtbmc and Yices at a depth
of 12 clocks, so the properties hold in every state the harness can reach,
with both FIFOs full, any wait count up to its saturation and any mix of
stale discards, time-outs and tracked records. The properties alone are not
inductive. A state that no run reaches, such as a FIFO holding its keys out
of order or an output waiting behind the last key taken, breaks them at any
depth. The harness therefore adds 21 invariants (``i_*``), which the same
task proves:

* each FIFO's write pointer is its read pointer plus its fill,
* the keys in each FIFO lie in the window, in order, and not after the last
  key pushed on that side,
* the merge's last key lies in the window, and on a first chip it comes
  before the head of the own FIFO and not after the last own push,
* a waiting output is not after the merge's last key, equals it unless it is
  a trip request popped alone, and comes after the last record taken,
* the last record taken is not after the merge's last key,
* each tracked record is still in the slot its count points at.

Induction closes at 4 clocks. The base case goes to 12 so that a fault shows
up as a trace from reset rather than as a failed induction step. Until this
revision the properties alone ran as a bounded proof of 24 clocks with
smtbmc and Bitwuzla, which took 649 s alone, was still at step 22 after an
hour beside the CI builds, and reached step 16 after 1,058 s when we reran it
on one core at a load of 16 to 20. ABC's PDR also closes the properties
without the invariants, but it took 642 s and 1,308 s of process time in two
runs on the loaded machine, because its time slices per property depend on
the load. To check that the proof still finds faults, we ran the task on a
copy of the merge whose last key is never updated on a pop, a deliberate
test bug made outside the repository. The base case gave a trace from reset
that breaks ``i_out_key`` and ``i_out_valid`` at step 4, in seconds. A second
such copy, with the stale discard of upstream heads taken out, breaks
``i_out_last`` at step 6. The
simulation copy checks all the invariants in one assertion
(``i_invariants_sva``), without the key window, because its stimulus draws
keys anywhere. The cover task
reaches a merged pair, a stale discard, a disagreement, a time-out, a refused
push and a tracked record leaving as output. It also holds ``c_stale_trip``, a
stale trip request leaving before the last key. The simulation copy (``make
-C formal sim``) counts such records and fails without them, and it saw 10,600
in its 1,000,000 clocks. A copy of the merge with the stale discard of
upstream heads taken out fails ``a_out_order_sva`` in the simulation copy in
its first 20 clocks. That copy is a deliberate test bug, made outside the
repository.

The gaps are these. The proof runs at a FIFO depth of 2, not 16, with keys
in a window of 16 snapshot indices and one bit of ``APPLIED``. The rules of
the record words on the links, the rejoin after a reset and the return path
are checked by ``ndb_cascade_records_chk`` in simulation only.

Cascade record protocol
-----------------------

The record protocol of the distributed adaptation (interface specification,
Multi-chip cascade, Record protocol) is model-checked in Murphi before its RTL
exists. The model is ``formal/murphi/cascade_records.m``, checked by rumur, an
explicit-state checker that visits every reachable state. One firing of its
only rule is one clock of every chip, so the model keeps the clock-level order
of words, pops, apply indices and time-outs that the specification fixes.

``make model`` runs it. The target is not part of CI and ``.ci/run`` does not
call it. It needs ``rumur`` on the path (Debian package ``rumur``) and stops
with a message when it is missing. Each run is a copy of the model under
``build/model`` with a few constants changed by ``formal/murphi/run_model.sh``,
translated by rumur, compiled with ``-O2 -mcx16`` and run with four threads
and a limit of 300 seconds. A run passes only when rumur reports no error,
which includes every cover statement reached and the liveness property
proved. A run that hits the limit fails.

What the model holds
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Modelled as
   * - Engine, per chip and beam
     - Frozen state, ``APPLIED``, the reset mark, one held pass with its age,
       and one update record waiting for its ``A``. A pass takes no time: its
       record is ready in the clock of the snapshot
   * - Links
     - A delay line of words per hop on both links. Each word has its ``SEQ``,
       ``START`` and, as a ghost, its place in its record and the whole record
       it belongs to
   * - Receivers
     - The assembly rules of the specification, including the gap rule, the
       sequence check and the hop rules
   * - Merge
     - Own and upstream FIFOs with the age of each record, the key of the
       last pop, and the pop rules and merge table of the specification
   * - Last chip
     - The decision table, with a free choice of guard trip on every pass
       decision, and a queue of update records
   * - Environment
     - A snapshot every 40 clocks on every chip. At a snapshot the
       environment may drop it on every chip and may thaw every beam that is
       frozen on every chip. Frame markers come every 20 clocks
   * - Faults
     - At most one per run, at any clock: a run of ``DROP_RUN`` lost words on
       any one link starting at any word, a soft reset or ``rst_n`` of any
       chip for 12 clocks, or one chip dropping a snapshot alone. After the
       fault there are no guard trips and no common drops, and firmware thaws
       at the first snapshot at which a beam is frozen on every chip

Values are deliberately small. Records keep their lengths of 8 and 5 words
and ``SEQ`` its 3 bits.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constant
     - Value
     - Specification
   * - Chips, beams
     - 2 or 3, 2
     - up to 4, 4
   * - Hop latency ``d``, merge delay ``m``, forward delay ``f``
     - 1, 0, 0
     - up to 16, up to 4, up to 4
   * - Snapshot interval
     - 40 clocks
     - at least 64
   * - ``CAS_APPLY_LEAD``
     - 12 (rule: above 11)
     - 96
   * - ``CAS_TIMEOUT.MERGE``
     - 28 (rule: above 24 on the last of three chips)
     - 112
   * - ``CAS_TIMEOUT.HOLD``
     - 40 (rule: at least 40)
     - 224
   * - Record FIFOs, update queue
     - 2 records each (``NumBeam``)
     - 16, 4
   * - ``APPLIED``
     - modulo 2
     - modulo 256
   * - Snapshot numbers, clocks
     - modulo 4, modulo 160
     - modulo ``2^28``

``APPLIED`` modulo 2 makes the aliasing of a modulo-256 count reachable
within two updates, so a rule that relies on the count never wrapping fails
quickly in the model. The model asserts that every snapshot number and apply
index it compares lies well within its ring, so the small rings cannot hide
a case.

To compare ``wa`` across chips without its numbers, the model keeps a ghost
flag per beam and pair of chips that says whether the two hold the same
history of updates. It stays set when both chips apply the same update in the
same clock or both do nothing, is set again when both have been cleared and
applied nothing since, and is cleared by anything else. An update whose ``g``
words came from another record counts as a different update.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Property
     - Model statement
   * - Without a fault there is no time-out, late or unmatched update record,
       sequence error, discarded word or record, stale record, trip request
       or busy beam, and every chip holds the same frozen state, ``APPLIED``
       and ``wa`` history of every beam in every clock. So every chip applies
       the same updates
     - assertions ending in ``without a fault``
   * - After a fault, chips that disagree on a beam agree again within three
       snapshots with passes, by a common trip or because nothing diverged.
       A disagreement that outlives them is silent divergence
     - ``silent divergence: chips disagree and no trip resolves it``
   * - No update is applied that was formed from the numbers of two
       contribution records
     - ``update formed from the numbers of two contribution records``
   * - Record FIFOs, send queues and the one waiting update per beam stay
       within their depths
     - ``merge FIFO overflow``, ``contribution send FIFO overflow``,
       ``update send FIFO overflow``, ``second update of a beam before the
       first was applied``
   * - From every state the cascade can get back to every beam adapting on
       every chip, no chip in reset and all chips agreeing, so no state is a
       dead end. Every wait in the protocol also has its own bound (merge and
       hold time-outs)
     - liveness ``adaptation resumes``
   * - Model guards: no record completes with a header word out of place,
       an apply names a held pass, snapshot numbers and indices stay within
       their rings
     - assertions

A message that its receiver does not expect (a word outside a record, a
stale record, an update record for no held pass or after its ``A``) is an
error when no fault has happened. After a fault the specification gives each
such message a rule, discard and count, and the model follows that rule and
checks where it leads. An update record arriving while one of the same beam
still waits for its ``A`` is an error in every case.

Three snapshots are the bound the protocol needs in the model. With two, the
model finds a soft reset of the first chip that ends between two snapshots:
the passes of the first snapshot cannot leave the chip before its rejoin
point, their void updates come back after the next snapshot, which both chips
then drop as busy, and only the third snapshot carries the trip requests.

Covers make a vacuous run fail. Every run must reach an applied update, a
guard trip, a common thaw, a common snapshot drop, a disagreement trip, a
merge time-out and a held pass given up, and, where its faults can cause
them, a record discarded at a gap, a sequence error, a word outside a record,
a rejoin at a frame marker, a trip request after a reset, a stale record and
a beam busy at a snapshot. A cover that does not apply to a run's faults is
written so that the run reaches it trivially. In ``three_chips`` every cover
was reached between 1,000 times (guard trip) and 42,831 times (word outside a
record).

Runs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 34 14 12 12

   * - Run
     - Copy
     - Outcome
     - States
     - Wall time
   * - ``two_chips``
     - 2 chips, every fault, 8 words lost in a row
     - pass
     - 382,320
     - 37 s
   * - ``three_chips``
     - 3 chips, every fault, 8 words lost in a row
     - pass
     - 752,820
     - 115 s
   * - ``two_chips_word_drop``
     - 2 chips, one lost word, no resets
     - pass
     - 31,079
     - 3 s
   * - ``three_chips_word_drop``
     - 3 chips, one lost word, no resets
     - pass
     - 55,376
     - 8 s
   * - ``no_burst_rule``
     - 2 chips, gap rule off
     - stops on the number check
     - 5,712
     - 1 s
   * - ``no_burst_rule_divergence``
     - 3 chips, gap rule and number check off, link faults only
     - pass
     - 186,750
     - 43 s
   * - ``no_rejoin_trip``
     - 2 chips, no reset mark
     - stops on silent divergence
     - 335,795
     - 23 s
   * - ``trip_keeps_count``
     - 2 chips, a trip counts as an update
     - stops on silent divergence
     - 355,718
     - 27 s
   * - ``short_apply_lead``
     - 2 chips, ``CAS_APPLY_LEAD`` 4
     - stops on a fault-free disagreement
     - 901
     - 1 s
   * - ``short_merge_timeout``
     - 2 chips, ``CAS_TIMEOUT.MERGE`` 14
     - stops on a fault-free merge time-out
     - 1,218
     - 0 s
   * - ``short_merge_timeout_divergence``
     - The same, fault-free checks off
     - stops on silent divergence
     - 83,722
     - 6 s
   * - ``short_hold_timeout``
     - 2 chips, ``CAS_TIMEOUT.HOLD`` 16
     - stops on a fault-free hold time-out
     - 1,766
     - 0 s

States are the distinct states visited, 925 bits each at three chips. Wall
time is that of the verifier alone, and translating and compiling each copy
takes about 35 seconds more. The times are those of one ``make model`` run
while the machine was shared with synthesis, layout and simulation builds
(load average between 15 and 27 on 8 cores), so they vary by a factor of two
or more. An earlier run of ``three_chips`` at a load average of 40 took 187
seconds, within the limit of 300. The whole target took 12 minutes 53 seconds
of wall time and 9 minutes 43 seconds of user CPU time, most of it in
compiling the verifiers.

The weakened copies are deliberate protocol bugs, each one rule of the
specification taken out of a copy of the model. They run with one thread so
that the first error found is always the same, and each must stop on its
message, or the target fails. A short ``CAS_TIMEOUT.MERGE`` first fails the
fault-free checks, so its second copy turns those checks off
(``FAULT_FREE_CHECKS``) to reach the silent divergence behind them.

Counterexamples and what changed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some of these rules we wrote into the model from the start, because the
case was plain on paper, and then took each out again to see the model find
the case. The others the model found by itself. Each counterexample below
changed the specification, and each has a weakened copy that finds it again
and a test case waiting for the RTL in the verification plan.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Counterexample
     - Change in the specification
     - Weakened copy
   * - 8 words lost on the partial-sum link across two records sent back to
       back (the last word of one and the first 7 of the next). The sequence
       numbers follow on, the receiver forms one record from the first's
       header and the second's numbers, it merges, and both chips apply the
       wrong update. The second record is missing and its beam times out.
       No chip diverges, but nothing counts an error. Seen on paper first
     - Words of a record come in consecutive clocks, and a record with a gap
       is discarded
     - ``no_burst_rule``
   * - A soft reset of one chip when the others' ``APPLIED`` is a multiple of
       the modulus. The reset chip's first records agree with the others', so
       no trip follows, and its ``wa`` stays cleared while theirs does not.
       Seen on paper first, then found with ``APPLIED`` modulo 4 after four
       updates (1,006,443 states) and modulo 2
     - A reset marks every beam, and a marked beam sends trip requests until
       a trip clears the mark
     - ``no_rejoin_trip``
   * - A trip counted as an update, as a standalone trip does. A chip that
       was reset or missed a trip keeps a different ``APPLIED`` through every
       later trip, so the beam trips again after every thaw. Seen on paper
       first
     - A trip clears ``APPLIED``
     - ``trip_keeps_count``
   * - ``CAS_TIMEOUT.MERGE`` below the fault-free wait. After an ``rst_n`` of
       one chip a beam is frozen there and adapting on the other, every merge
       of that beam times out before the frozen record arrives, and the
       disagreement is never seen. Found by the model
     - The timing rule for ``CAS_TIMEOUT.MERGE``
     - ``short_merge_timeout``, ``short_merge_timeout_divergence``
   * - ``CAS_APPLY_LEAD`` or ``CAS_TIMEOUT.HOLD`` below the fault-free path.
       Updates arrive after ``A`` or after the pass was given up with no fault.
       The rules were worked out on paper, and the model fails below them
     - The timing rules for both
     - ``short_apply_lead``, ``short_hold_timeout``
   * - A trip request popped alone by a merge time-out became a time-out
       void and was lost, so a reset took a snapshot longer to trip. Found by
       the model with a bound of two snapshots
     - A trip request popped alone stays a trip request
     - none

The first error the model reported was one of the model, not of the
protocol. A common snapshot drop at every snapshot after a lost update kept
two chips apart for ever, because no pass ever compared them. The bound on a
disagreement therefore counts snapshots with passes, not clocks.

Exactly 8 lost words in a row were run on every link of two and three chips,
starting at every word. On the partial-sum link a contribution record is
exactly 8 words long, so a loss that starts on a record's first word takes
that record and nothing else, and the sequence numbers see nothing. The merge
then decides by its pop rules. When a later record of the same snapshot
arrives before ``CAS_TIMEOUT.MERGE`` runs out, the heads differ and the beam
trips on every chip. When the lost record was the last of its snapshot, the
own record times out and the update is a common void. A loss that starts
inside a record joined two records, as in the first row above, until the gap
rule discarded them. On the return link 8 words take one update record of 5
and the start of the next, and the remainder of the second is discarded as
words outside a record. The chips after the loss miss both updates, give the
passes up, and their next records disagree on ``APPLIED``, so the beam trips
on every chip, or nothing changes when both updates were voids. A joined
update record needs three update records back to back. With one fault and two
beams the model never completes one before its ``A``
(``no_burst_rule_divergence`` passes with the gap rule and the number check
both off), because three back-to-back update records come only from
decisions in consecutive clocks, and those are voids and trips. With more
beams or a second fault a joined record could carry one record's key and ``A``
with another's ``g``, applied only by the chips after the loss, which is
silent divergence. The model does not show that case, and the gap rule
covers the return link as well.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Two beams, up to three chips and a hop latency of 1 clock. The timing rules
  of the specification are the model's rules written for any size, and only
  their instances at these sizes are checked.
* The snapshot interval is longer than a beam's whole cycle, so the engine
  never waits for a snapshot buffer. A beam still holding a pass at the next
  snapshot drops it instead, and the buffers, the drops they cause when
  snapshots come every 64 clocks, and FIFO fills above one snapshot's records
  are not checked. The FIFO depth of 16 in the specification rests on its own
  argument, not on the model.
* Passes take no time and end in the same clock on every chip.
* At most one fault per run, and no repeated words. A lost trip record
  after a guard trip is covered, because guard trips are free before the
  fault.
* Resets last 12 clocks. The rejoin point is the first frame marker after
  the reset. The hop offsets are not modelled: a reset chip's hops carry no
  records until its rejoin point, which stands for the hop rules, and the
  256 clocks in which a chip discards return-link words after an ``rst_n``
  are not modelled.
* Firmware freeze and clear-wa events are not modelled, so neither the rule
  that a frozen beam shows ``FROZEN`` only after its earlier updates nor the
  clear-wa that removes the reset mark is checked.
* The numbers of the records are not modelled, only whether they belong to
  one record. The guard trip is a free choice.
* The engine pipeline that holds a pass until ``A`` is not modelled clock by
  clock, so neither a pass abandoned because a trip's ``A`` came while it ran
  nor the order of passes behind a beam that waits for its update is checked.
  No second model of that pipeline has been written yet.
