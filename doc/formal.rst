Narmada-DBF formal proofs
=========================

Three units carry rules that a simulation only samples, so we prove them with
SymbiYosys on small builds: swap atomicity in the weight banks, the fate of
every command in the beam schedule, and the descriptor channel of the snapshot
former. Each proof has a harness in ``formal/ndb_<unit>_prop.sv`` that
instantiates the unit with its interfaces, drives every input the unit reads
from a free top-level port and constrains those ports only where the specification gives
the environment a rule. ``make formal`` runs every ``.sby`` file in
``formal/`` and writes its results under ``build/formal``. A task passes only
when sby reports PASS, so a failure, an error or an undecided proof stops the
target.

Yosys reads the harnesses with ``read_slang -D FORMAL``. Its proofs take
immediate assertions, so each property is written as one expression per
``assert`` over registers that the harness keeps one clock back. Without
``FORMAL`` the same files hold each property again as concurrent SVA for
Verilator. The harness also reads a few internal signals of the unit through
hierarchical names (the banks, the queue and its level), because the rules are
about that state.

Builds and environment
----------------------

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Unit
     - Build
     - Environment rules assumed
   * - ``ndb_weight_bank``
     - 1 element (4 weights a beam), 2 beams
     - Reset in the first clock. Commit, window requests and swap events are
       otherwise free, including a commit and a window write to the same beam
       in one clock.
   * - ``ndb_schedule``
     - 1 element, 2 beams (7 targets), queue of 32 as built
     - The index of the ingest output starts at zero after ``rst_n`` and
       steps by 2 each clock. Pushes and immediate events come at least three
       clocks apart and not in the same clock as a flush, ``CMD_INDEX`` holds
       in the clock before a push, and no request comes in the first three
       clocks after reset. ``SCHED_LOOKAHEAD`` is held constant. The ingest
       fires only armed slots, at any time.
   * - ``ndb_snapshot``
     - 1 element, 2 beams
     - The index starts at zero after ``rst_n`` and steps by 2 each clock.
       At most one engine event per beam and beat. The engine releases only
       a buffer whose descriptor it has taken, and a soft reset frees both
       buffers on the engine side too.

The ordering proof of the schedule lets the index start at any even value
instead, so the carry between the 32-bit halves of the index compares is
reached. The other schedule and snapshot properties start at zero because the
solver slows down sharply with a free 64-bit start (see Gaps below).

To follow one command or one event we use a tracked token. The harness picks
one accepted push (schedule) or one engine event of beam 0 (snapshot) through
a free ``pick`` input and follows it to its end. For the snapshot token the
pick is made only when beam 0 has no event in flight, no further beam 0 event
and no soft reset arrive while it is tracked, so any second delivery that
carries beam 0 is a duplicate.

Properties and results
----------------------

Results are those of ``make formal`` (Yosys 0.69 with SymbiYosys, smtbmc with
yices for the weight bank and bitwuzla for the others). With the default of
two sby processes it takes about two and a half minutes. A bounded result means no
counterexample exists up to that many clocks from reset, counting the reset
clocks.

.. list-table::
   :header-rows: 1
   :widths: 30 16 14 16 24

   * - Property (harness assertion)
     - Unit
     - Engine
     - Depth
     - Result
   * - After a swap the active bank equals the shadow of the clock before,
       every weight, with a commit or window write in the same clock
       (``a_swap_copies_old_shadow``)
     - weight bank
     - smtbmc yices
     - unbounded (induction, k = 4)
     - pass
   * - Without a swap the active bank holds, whatever is committed
       (``a_active_held_without_swap``)
     - weight bank
     - smtbmc yices
     - unbounded (induction, k = 4)
     - pass
   * - A commit fills the whole shadow (``a_commit_fills_shadow``)
     - weight bank
     - smtbmc yices
     - unbounded (induction, k = 4)
     - pass
   * - Queued indices never decrease, and the tail is at most the last
       accepted index (``a_index_order``, ``a_tail_below_last``)
     - schedule
     - smtbmc bitwuzla
     - unbounded (induction, k = 6)
     - pass
   * - An accepted command stays at its place in the queue until it leaves
       the head, then stays armed in every target slot until that slot fires,
       unless a flush or soft reset ends it (``a_token_in_queue``,
       ``a_token_armed``, ``a_token_slot_index``)
     - schedule
     - smtbmc bitwuzla
     - 12
     - pass, bounded
   * - The head is discarded only when its index is below ``I + 16`` and
       arms only when it lies between ``I + 16`` and ``I + SCHED_LOOKAHEAD``
       (``a_token_discard_late``, ``a_token_arm_window``)
     - schedule
     - smtbmc bitwuzla
     - 12
     - pass, bounded
   * - A head within the lookahead, not late and with free slots arms in the
       same clock, so the bound is zero clocks (``a_head_arms``)
     - schedule
     - smtbmc bitwuzla
     - 12
     - pass, bounded
   * - A fired slot is no longer armed in the next clock unless a command
       was loaded into it (``a_fire_once``)
     - schedule
     - smtbmc bitwuzla
     - 12
     - pass, bounded
   * - A descriptor stays valid and unchanged while not ready
       (``a_desc_held``, ``a_desc_stable``)
     - snapshot
     - smtbmc bitwuzla
     - 20
     - pass, bounded
   * - A buffer offered to or held by the engine is never written
       (``a_owned_buffer_0``, ``a_owned_buffer_1``)
     - snapshot
     - smtbmc bitwuzla
     - 20
     - pass, bounded
   * - Descriptors are taken in non-decreasing index order
       (``a_sample_order``)
     - snapshot
     - smtbmc bitwuzla
     - 20
     - pass, bounded
   * - The tracked event is delivered at most once, with its own operand,
       with no later snapshot ahead of it, only with a snapshot at or after
       its sample, is reported pending until then, and goes alone within 4
       ready clocks when snapshots are off (``a_event_once``, ``a_event_op``,
       ``a_no_snapshot_overtakes``, ``a_event_with_later_snapshot``,
       ``a_event_pending``, ``a_lone_event_sent``)
     - snapshot
     - smtbmc bitwuzla
     - 20
     - pass, bounded

Every harness also has cover statements, run as a ``cover`` task, so that a
vacuous environment shows up as an unreached cover. All of them are reached:
a swap together with a commit and together with a window write, a tracked
command armed, fired and discarded as late, two queued commands, a tracked
event sent alone and attached to a snapshot, and both snapshot buffers owned.

Deliberate test bugs
--------------------

To see that the harnesses can fail, we applied deliberate test bugs to copies
of the RTL outside the repository and ran the matching task by hand. They are
not part of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - Deliberate test bug (on a copy)
     - Task
     - Outcome
   * - A swap copies the incoming commit instead of the old shadow
     - weight bank ``prove``
     - caught, ``a_swap_copies_old_shadow`` fails at step 2
   * - The push check against the last accepted index removed
     - schedule ``order``
     - caught, induction fails on ``a_index_order`` (result UNKNOWN, which
       fails the target)
   * - Buffer 1 always seen as free by the capture
     - snapshot ``prove`` at depth 12
     - caught, ``a_owned_buffer_1`` fails at step 9
   * - The head arms while a slot of its target is still armed
     - schedule ``bmc``
     - not caught at depth 12

The last one needs a second command to arm on a target whose first command
is still armed. The first command arms at least 16 samples ahead of the
ingest, so the second can only arm 8 or more clocks later, past depth 12.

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
   * - ``a_commit_fills_shadow``
     - none (``a_shadow_writers`` checks only that nothing else writes)
   * - ``a_index_order``
     - ``ndb_schedule_chk.a_index_order``
   * - ``a_fire_once``
     - ``ndb_schedule_chk.a_fire_once`` and ``a_load_free``
   * - token, window and arming checks of the schedule
     - none (``a_pending_count`` checks the per-target counts)
   * - ``a_desc_held``, ``a_desc_stable``
     - ``ndb_snapshot_chk.a_valid_held``, ``a_desc_stable``
   * - ``a_owned_buffer_0``, ``a_owned_buffer_1``
     - ``ndb_snapshot_chk.a_buffer_stable``, which takes ownership from the
       former's own busy flags rather than from the engine side
   * - ``a_sample_order`` and the event token checks
     - none

Gaps
----

* The schedule and snapshot token properties are bounded. Depth 12 lets the
  schedule see a few pushes only, so neither a full queue nor two commands
  armed in turn on one target is reached (see the deliberate test bugs). The
  ordering proof is unbounded and covers every level. A schedule run to depth
  16 by hand also found no counterexample but took 16 minutes, too long for
  ``make formal``.
* With a free 64-bit start index, earlier revisions of the harnesses found no
  counterexample in clocks 0 to 10 (snapshot) and 0 to 5 (schedule) before we
  stopped them, so only the ordering proof covers the carry between the index
  halves.
* The schedule thresholds come from the ingest index of earlier clocks, and
  that index holds at zero in reset. A push in the first clock after
  ``rst_n`` therefore arms one beat early (``a_token_arm_window`` failed at
  step 4 before we added the assumption). The register file cannot push that
  early, so the proof assumes no request in the first three clocks.
* The snapshot token is picked only when beam 0 is quiet and no later beam 0
  event follows it, so events that the former combines are not checked for
  exactly-once delivery.
* ``SCHED_LOOKAHEAD`` is constant in the schedule proof. A change while a head
  waits is not covered.
* A soft reset drops an engine event in flight in the former. The proof
  excludes it while an event is tracked, and the specification does not say
  whether such an event must survive.
* The concurrent SVA copies are compiled by Verilator lint only. No testbench
  binds the harnesses, so they have not run in simulation.
