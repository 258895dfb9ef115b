Narmada-DBF verification
========================

The top-level testbench drives ``ndb_top`` at full size (16 elements, 4
beams) and checks every beam beat against a C reference model of the
full-rate path, called over DPI. The model and the tests were written from
this specification (doc/interface.rst and the register map) and the
customer requirements, without reading the RTL, so where the two disagree the
specification decides which one is fixed. Expected values always come from
the model or from an independent computation in the test, never from the
design.

Testbench
---------

The testbench lives in ``dv/tb`` and the model in ``dv/model``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Part
     - What it does
   * - ``ndb_model.c``
     - Bit-exact full-rate path from the element stream on: masking and the
       lanes that took part in the alignment, overrange flags and counts,
       equalizer with shadow and active banks, combiner with weight banks,
       output shift, rounding and saturation, ``tuser`` flags, timed events
       at exact sample indices (odd indices split a beat), and the holding
       register and drop rule of each beam output
   * - ``ndb_dpi.c``
     - DPI glue, the lane stimulus (seeded random words, full-scale bursts,
       valid gaps, tones and plane waves from ``ndb_scene``) and the optimum
       weights of the null-depth test
   * - ``ndb_lane_driver.sv``
     - Per-lane skew, frame markers, frame pulses, misplaced markers
   * - ``ndb_stream_sink.sv``
     - ``tready`` per beam: always high, held low, random, single low
       clocks, or long runs
   * - ``ndb_apb_master.sv``
     - Firmware accesses returning PSLVERR, with a time-out, and a check of
       the wait-state bounds of the specification
   * - ``ndb_axi_memory.sv``
     - AXI4 memory slave with random delays and SLVERR, DECERR or EXOKAY
       injection on whole bursts or on a range of read beats, serving the
       capture unit's drains and fills
   * - ``ndb_scoreboard.sv``
     - Replays every clock of the beam ports against the model
   * - ``ndb_tb_protocol.sv``
     - Port assertions: quiet outputs in reset and for the three clocks
       after its release, a wait state in the first APB access clock, the
       AXI4-Stream hold rule, AXI4 valid and payload hold, an idle AXI4
       master, zero spare ``tuser`` bits
   * - ``ndb_env.sv``, ``ndb_tests.sv``
     - Per-clock tick, firmware helpers, the tests, and a cycle watchdog
       that fails a test that runs too long

The lane driver gives every lane word a stream position ``u = t − skew``,
where ``t`` is the clock the word is on the pins. All lanes carry their marked
word at the same ``u``, so after an alignment at frame pulse ``P`` beat ``k``
is the set of words at ``u = P + k``. Lane alignment itself is therefore not
in the model. The test states which frame pulse must align the lanes, and the
scoreboard takes the model's beats from there.

The scoreboard works one clock behind the ports. In clock ``t`` the combiner
offers beat ``k = t − base`` of the current alignment. For each beam the
model's holding register takes the beat if it is empty or if its beat is
accepted in that clock, and drops it otherwise. The port must then show
exactly the model's register, ``tvalid`` included. So a lost, duplicated,
reordered or wrongly dropped beat is an error in the clock it happens. The
base is taken from the first beat on a beam whose register could take it, and
its distance from the release clock must be the same for every alignment of
the run. The end of a stream after ``CMD.REALIGN`` or a soft reset is found
the same way on a beam with ``tready`` high. After a marker error the end is
predicted by the test from the specification and must match. The sample index
of beat 0 comes from ``FRAME_INDEX`` once after ``rst_n``. Every later
alignment must then read back ``FRAME_INDEX = 2·R + offset`` from its release
clock ``R``, which checks that the index runs on through realignment and soft
reset.

A swap in the model copies the shadow as it was when the test registered the
event, so the tests never write a shadow between a swap command and the
swap's index. The stimulus library stops the run if a test changes lane data
that has already been driven.

Running
-------

``make -C dv/tb build`` builds the testbench once with Verilator
(``--binary --timing --assert -O2``, ``--x-assign unique --x-initial unique``)
under ``build/tb``, and ``make -C dv/tb test`` runs every test of
``dv/tb/tests.txt``, two at a time, each with its own fixed seed and
``+verilator+rand+reset+2``. The root ``make test`` calls the same target. A
test passes when the simulator exits with status 0 and prints ``TEST <name>
PASSED``. Anything else fails, including a crash, a failed RTL assertion (the
simulator stops on the first), a time-out and the watchdog. The last line
reads ``N passed, M failed``. Tests listed in ``dv/tb/known_fail.txt`` with a
reason are still run and counted as failed, but do not fail the target.

The committed tests run at full size. A reduced build for quick work on the
datapath is ``make -C dv/tb build PARAMS="-GNumElem=4 -GNumBeam=1"``. Several
tests fail there because they assume four beams, 16 elements or the long
stream, and with one beam the scoreboard has no beam with ``tready`` high to
see where a stream ends.

Logs are in ``build/tb/logs``. Each ends with the cover points the test hit
(``COVER`` lines) and prints its figures as ``INFO`` lines.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Test
     - What it checks
     - Requirement
   * - ``uc2_bitexact``
     - Random weights on all 16 elements and 4 beams written to
       ``WIN_WEIGHT_SHADOW``, immediate bank swaps at the index read back from
       ``IMM_INDEX``, random equalizer coefficients and two equalizer swaps,
       more swaps on beam subsets mid-stream, full-range random input. Over
       20,000 clocks of stream every beat is bit-exact, none lost or
       duplicated, and the overrange, saturation and drop counters, both
       active banks and the latency (at most 48 clocks with
       ``RELEASE_DELAY = 0``) are checked
     - Use case 2, bit-exactness
   * - ``null_depth``
     - Optimum weights for a user at 10° and interferers at −30° and 40°,
       10 dB above the user, 30 dB SNR, distortionless at five frequencies
       across ±250 MHz, quantized to 16 bits and loaded over APB. Tones from
       −300 to 300 MHz and a wideband 16-QAM plane wave from each direction
       go through the RTL. The look direction must come out within 1 dB of
       the distortionless gain and every null at least 50 dB below it
     - Use case 2, null depth
   * - ``backpressure``
     - Random ``tready``, single low clocks, long runs and a held-low beam.
       ``BEAM_DROP_CNT`` exact per beam, ``IRQ_STATUS.BEAM_DROP`` exact,
       ``irq`` following ``IRQ_ENABLE``, a counter clear, and every delivered
       beat bit-exact
     - Use case 2 (outputs are real-time, drops counted)
   * - ``reset_rst``
     - ``rst_n`` in mid traffic. Outputs and PREADY stay low through reset
       and the three clocks after its release. An APB read of ``CTRL`` starting in
       the first clock after release completes with the reset value, and a
       frame pulse and markers in that clock do not align the lanes. Then
       registers, banks and ``INDEX`` are at reset and a new alignment is
       bit-exact
     - Reset rules, an access in the first clock after reset
   * - ``reset_rst_frame_phase``
     - One-element build, standalone, frame pulses and lane markers every 64
       clocks. ``rst_n`` falls at each of the 48 edges from the one that
       takes a frame-marked lane word, at a quarter, half and three quarters
       of a period and 1 ps before the next edge (192 cases), for 2 to 5
       clocks. After each: no bound assertion, an ``INDEX_LO`` read set up in
       the first clock after the release returns ``2(W − 1)``, the lanes
       realign on the first pulse after clock 15, and the beams are
       bit-exact at 20 clocks of latency
     - Reset rules, checkers on every legal input
   * - ``page_lock_two_events``
     - Two engine-control events of one beam with different pages, close
       enough that both wait at once. Every ``PAGE_CMD`` write to the older
       event's page that completes while it is pending must end in PSLVERR
       and leave the page as it was, and writes are taken again once both
       events are applied
     - Pages, page locks
   * - ``page_lock_random``, ``page_lock_random_2``, ``page_lock_random_3``
     - One test under three seeds. Every beam adapts at ``L = 40`` with
       snapshots 40 clocks apart, so passes are busy and snapshots drop.
       Random engine-control events (random beam, page, ``RUN`` and
       ``CLEAR_WA``, pushed or immediate, up to three of one beam with the
       pushed ones at least 20 clocks after the beam's previous event) meet
       random ``PAGE_CMD`` writes and reads. Each write is
       judged against the lock rule in clock ``W − 3``, from the events'
       clocks ``c`` and the ``AD_STATUS`` reads around it, and read back.
       Writes the reads cannot place on one side of an apply are counted as
       open. Six soft resets start while an event is pending, and writes
       in each soft reset to the page of the cleared event must be taken
       unless the beam uses that page. The run fails with fewer than 10
       judged writes of any kind (page in use, one event pending, several
       pending, frozen, other page in use, only the other page's events
       pending), fewer than 3 locked by an older event alone, fewer than 2
       at ``c + 10`` and at ``c + 11``, or fewer than 3 taken in a soft
       reset on the page of a cleared event
     - Pages, page locks
   * - ``reset_soft``
     - ``CTRL.SOFT_RESET`` in mid traffic with one beam holding a beat. The
       beat stays valid through the soft reset and is then delivered.
       Immediate events and pushes are rejected, a frame pulse is ignored,
       configuration, banks and counters are kept, the index runs on, an
       access in the first clock after the soft reset works, a frame pulse
       9 clocks after it is ignored, and the next alignment is bit-exact.
       Then 85 soft resets follow without a stream, each with one scheduled
       event of one kind (bank swap of every beam, equalizer swap, mask set,
       capture start, engine control) on the beat that leaves the ingest
       8 clocks before to 8 clocks after the soft reset starts, on sample 0
       or 1 in turn. Active banks and ``ELEM_MASK`` must match the model,
       which applies the per-kind rule of the specification, and
       ``EVENT_CNT`` must move as the model's count does. An engine-control
       event must leave ``AD_STATUS`` entirely old or entirely new, and old
       when it met the soft reset. A final alignment is bit-exact against
       the model with the banks the sweep left
     - Reset rules, DR-5, RF-2, index continuity
   * - ``skew_realign``
     - ``CMD.REALIGN``, then lanes skewed from 0 to 8 clocks. With
       ``RELEASE_DELAY = 7`` the late lane gets one marker error and nothing
       aligns, with 8 the lanes align and the index runs on. A 3-clock valid
       gap counts 3 valid errors and keeps alignment. A marker one clock late,
       with ``FRAME_PERIOD`` set, ends the stream exactly after the beat read
       in the clock of the error, and the next frame pulse realigns.
       Marker, valid and alignment counters, sticky bits and interrupts exact
     - SYSREF realignment at maximum skew, index continuity
   * - ``saturate_lane``
     - One lane at full scale for 300 beats and a masked lane at full scale.
       ``tuser`` overrange flags, ``OVR_CNT`` (600 on the hot lane, 0 on the
       masked one), ``EQ_SAT_CNT``, ``BEAM_SAT_CNT`` and ``LANE_OVR`` exact.
       A timed unmask leaves a lane that did not take part at zero, and a
       timed mask takes a lane out from its exact sample
     - One lane saturating, element masking
   * - ``eq_swap_copy``
     - Equalizer shadow written for all elements and swapped, then one
       element rewritten and swapped again. The other elements keep their
       first coefficients, the shadow is unchanged, the stream is bit-exact
     - Calibration equalizer, double-buffered coefficients
   * - ``regs``
     - Reset value of every register and window word, PSLVERR and zero data
       for unmapped addresses, PSLVERR and no change for ``pstrb`` other than
       ``4'b1111``, read-write field masks, covariance and capture registers
       reading zero with their windows answering PSLVERR, counters cleared by
       any write, write-one-to-clear bits, ``irq`` as the OR of enabled
       status bits, the index advancing two samples a clock. The record
       timing registers of the cascade must refuse a change outside soft
       reset and keep a value written in it, and ``IRQ_ENABLE.CAS_FAULT``
       must be writable. A standalone chip counts no records and never
       raises ``CAS_FAULT``, so the record counters and that bit are only
       seen at zero here
     - Register file
   * - ``staging_window``
     - Every word of ``WIN_STAGING`` written and read back, and a write with a
       partial ``pstrb`` rejected without a change
     - Register file, pages
   * - ``sched_swaps``
     - Six rounds of pushed commands: bank swaps on all beams, on one beam
       and on masks, on even and odd indices, two on one index, equalizer
       swaps on odd indices and timed mask changes. Every beat is checked
       against the model with each event at its programmed index, and
       ``EVENT_CNT`` matches the model
     - Use case 3
   * - ``sched_rules``
     - Invalid commands, a push below an armed command and below one that
       has fired, several targets on one index with one too close on its own
       target, a push exactly one lookahead later, a full queue, queue level
       and ``SCHED_NEXT``, flush, and a late command with a lookahead below
       16 (counter and interrupt)
     - Use case 3, schedule rules
   * - ``engine_event_alone``
     - With ``ENG_CTRL.SNAP_EN = 0`` and the stream aligned, an immediate
       engine-control event thaws each beam and a second one freezes it
       again, first on page 0 and then on page 1. Each event completes
       without PSLVERR, ``AD_STATUS.FROZEN`` and ``PAGE`` of the beam reach
       the commanded values within 200 clocks of the ``IMM_EVENT`` write,
       and the other beams stay frozen on their own page. The expected
       values come from the engine-control rules of the specification, not
       from the engine model
     - Engine control and freeze, lone events
   * - ``shadow_readback``
     - With every beam frozen after ``rst_n``, random 32-bit words go to all
       256 words of ``WIN_WEIGHT_SHADOW``. Each word is read back twice,
       interleaved with reads of random ``WIN_WEIGHT_ACTIVE`` words (which
       must agree between reads, as their value before the first swap is
       undefined) and of random other shadow words, and every shadow read
       returns the written value. After an immediate bank swap of all beams
       ``WIN_WEIGHT_ACTIVE`` equals the written words and the shadow is
       unchanged. Each beam is then thawed in turn, and shadow writes to it
       complete with PSLVERR and leave the words as the model has them
     - Register file, weight banks, RF-3
   * - ``late_lane_no_delay``
     - With ``RELEASE_DELAY = 0`` after ``rst_n`` and the last lane one clock
       late, the frame pulse aligns nothing. ``MARKER_ERR_CNT`` is 1 on that
       lane and 0 elsewhere, ``LANE_MARKER_ERR`` names it, ``ALIGN_CNT`` and
       ``STATUS.ALIGNED`` stay 0. With ``RELEASE_DELAY = 1`` the next pulse
       aligns all lanes and the stream is bit-exact
     - Lane alignment, release delay
   * - ``cov_block_broken``
     - Block mode with ``COV_INTERVAL = 5`` and ``N = 2`` on the raw stream,
       then ``CMD.REALIGN`` about a third into a block and a new alignment.
       The result latched after the realignment must have ended before it,
       and the first new ``COV_INDEX`` must be the last snapshot of the first
       block that starts on or after the new stream's first beat, with
       ``COV_MISSED_CNT`` at 0
     - Covariance, discarded blocks
   * - ``reset_soft_short``
     - Thirty soft resets in a running stream, each set and cleared by two
       ``CTRL`` writes from 3 clocks apart (back to back, the shortest the APB
       allows) up to 48 clocks, which is longer than the full-rate path.
       Eighteen of them start at clocks spread over the covariance block, in
       block mode (``COV_INTERVAL = 6``, ``N = 2``) or exponential mode
       (``a = 3``) on the raw or calibrated stream, and every fourth case has
       a beam holding a beat. The other twelve last 3 to 5 clocks and start 1
       to 5 clocks after a snapshot sample of the calibrated stream left the
       ingest, so that its beat is still in the equalizer. Weights are fixed
       and no beam adapts. From clock ``S + 1`` on no beam may show a new beat
       until the first beat of the next alignment, and that stream must be
       bit-exact with the model. The first block result after the soft reset
       must be the model's first complete block of the new stream
       (``COV_INDEX`` and every ``WIN_COV`` word of the build), and an
       exponential latch must equal the model's average from the first new
       snapshot on. ``STATUS`` in and after the soft reset, ``ALIGN_CNT``,
       ``IRQ_STATUS.ALIGNED`` and ``FRAME_INDEX`` are checked, and frame
       pulses in soft resets of 12 clocks or more and in the 16 clocks after
       each soft reset must be ignored. The specification does not say
       whether the beats inside the datapath at ``S`` count in ``OVR_CNT``,
       so the lanes stay off full scale from 40 clocks before ``S`` to 8
       clocks after the soft reset, and the datapath counters must then match
       the model exactly. Nineteen more cases of 24 to 32 clocks check that
       the soft reset aborts the covariance passes in flight. Sixteen are in
       block mode, raw and calibrated in turn, with ``S`` from 4 clocks
       before to 30 clocks after the ingest clock of the last snapshot of a
       block, and every fourth holds the readout copy from 150 clocks before
       ``S``. Three are in exponential mode with a ``CMD.COV_LATCH`` that
       completes 3, 6 or 12 clocks before ``S``. With ``IRQ_ENABLE`` set to
       ``COV_READY`` alone, ``irq`` must not rise from ``S + 3`` until 100
       clocks after the first beat of the next alignment. ``COV_INDEX``,
       ``COV_STATUS``, ``COV_MISSED_CNT`` and ``IRQ_STATUS.COV_READY`` read in
       the soft reset must read the same after it. The copy must then be the
       block before the one ending at ``S`` or, if that one latched before
       ``S``, the block ending at ``S`` (for a held copy the copy held, with
       ``COV_MISSED_CNT`` at most 1), and every ``WIN_COV`` word must equal
       the model's block, or its exponential average up to the latch
     - Reset rules, covariance

Cover points
------------

Each test prints the cover points it hit with their counts. The table lists
them with the tests meant to hit them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Tests
   * - ``tuser_saturated_sample0``, ``tuser_saturated_sample1``
     - ``uc2_bitexact``, ``saturate_lane``, ``backpressure``
   * - ``tuser_new_bank_sample0``, ``tuser_new_bank_sample1``
     - ``uc2_bitexact`` (sample 0), ``sched_swaps`` (both)
   * - ``tuser_overrange_sample0``, ``tuser_overrange_sample1``
     - ``uc2_bitexact``, ``saturate_lane``, ``regs``
   * - ``event_even_index``, ``event_odd_index``
     - ``sched_swaps``, ``sched_rules``, every test with immediate events
   * - ``bank_swaps_sharing_an_index``
     - ``sched_swaps``
   * - ``beat_dropped``
     - ``backpressure``, ``reset_rst``, ``reset_soft``
   * - ``beat_held_at_stream_end``, ``beat_held_through_soft_reset``
     - ``reset_soft``
   * - ``alignment_ended``
     - ``reset_soft``, ``skew_realign``
   * - ``alignment_refused_late_lane``, ``alignment_at_skew_8``,
       ``valid_gap_while_aligned``, ``auto_realign_on_marker_error``
     - ``skew_realign``
   * - ``access_and_frame_pulse_first_clock_after_rst_n``
     - ``reset_rst``
   * - ``access_first_clock_after_soft_reset``
     - ``reset_soft``
   * - ``soft_event_K_at_C``, event kind ``K`` from 0 to 4 on clock ``C`` from
       -8 to 8 of a soft reset
     - ``reset_soft``
   * - ``shadow_write_refused``
     - ``shadow_readback``
   * - ``timed_mask_set``
     - ``saturate_lane``
   * - ``eq_swap_after_one_element``
     - ``eq_swap_copy``
   * - ``push_rejected``, ``late_command``
     - ``sched_rules``

Measured figures
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 16 20 24

   * - Figure
     - Target
     - Measured
     - Make target
   * - Latency, latest lane's marked word to the beam beat, ``RELEASE_DELAY = 0``
     - at most 48 clocks
     - 20 clocks
     - ``make -C dv/tb test`` (``uc2_bitexact``)
   * - Worst null below the main lobe on the beam output, tones and wideband
     - at least 50 dB
     - 69.8 dB
     - ``make -C dv/tb test`` (``null_depth``)
   * - Null depth of the same weights in double precision, and quantized to
       16 bits, worse of the two interferers over ±330 MHz
     - none
     - 65.7 dB and 65.9 dB
     - ``make -C dv/tb test`` (``null_depth``)
   * - Beats per beam checked bit-exact in one continuous stream
     - at least 20,000
     - 21,282
     - ``make -C dv/tb test`` (``uc2_bitexact``)

Open points
-----------

* The APB shadow write meeting a bank swap in one clock, and the other
  same-clock cases of the conflict table, are not provoked by these tests.

Adaptation engine tests
-----------------------

The adaptation engine has a testbench of its own in ``dv/engine_tb``. It
instantiates ``ndb_engine`` at full size (16 elements, 4 beams) with no
snapshot former and no top level, so the testbench plays the former. It fills
the two snapshot buffers, offers descriptors with their engine-control
events, drives ``cfg`` and loads pages over the memory bus (64 staging words
at ``WIN_STAGING``, then ``PAGE_CMD`` with ``READ = 0``). Every
``update_valid`` and every commit is compared with ``ndb_engine_model``, a
bit-exact C model of the Adaptation section of the specification, written
from the specification without reading the RTL. The scenarios come from the
double-precision library ``ndb_scene``.

Model and scoreboard
~~~~~~~~~~~~~~~~~~~~

``dv/model/ndb_engine_model.c`` keeps the pages, and per beam the page in
use, the freeze and tripped state, ``wa``, ``p`` with its reload mark, the
commit countdown and the count of updates since ``wa`` was cleared. A
snapshot runs the pass arithmetic of the specification step by step in 64-bit
integers, with ``__int128`` for the Newton steps, and queues an update record
(``wa`` after the pass), a commit record when the countdown is zero (the 64
weights formed from the ``wa`` the pass started with, and the swap flag) and
the trajectory record of the commit, or of every pass with
``TRAJ_PER_UPDATE``. A guard trip clears ``wa`` and with it the countdown,
and the guard commit does not reload it, so the first pass after the thaw
commits whether or not the thaw carries clear-wa.
The ``model_selfcheck`` test compares the fixed-point path with the same
formulas in double precision. The reciprocal is within 1.06 LSB of
``2^47/M`` over the whole mantissa range, and the ``wa`` step and the commit
agree to within their rounding.

The model takes a descriptor's events and snapshot when the testbench offers
it, so the expected records are queued before the engine can produce them.
The scoreboard keeps queues of updates, commits and trajectory records per
beam, so the order between beams is free, while the order within a beam,
every ``wa`` entry up to ``L``, all 64 weights, the swap flag and the
trajectory record's snapshot index must match. The specification does not say
whether a record's update count includes its own pass, so the count must
differ from the model's pass count by one fixed offset per beam. It is 0 in
every test, and changes only where a soft reset cancels a pass that the model
has already counted. Whenever the
engine is idle the testbench also compares ``stat.frozen``, ``stat.page``,
``stat.tripped`` and ``stat.acquiring`` with the model, checks
``commit.owned`` against the freeze state, and counts the ``stat.update``,
``stat.commit`` and ``stat.trip`` pulses against the outputs. A commit while
``owned`` is low is an error. The testbench drives its inputs at the falling
clock edge and samples the engine there too, and it rewrites a snapshot
buffer from the clock after its ``release_buffer`` pulse. A test fails on any
mismatch, on an output that no record expects, on 20,000 clocks without
output while work is pending, on a ``PAGE_CMD`` longer than 80 clocks, and on
a failed RTL assertion (the engine's bound checkers are built in).

Running
~~~~~~~

``make -C dv/engine_tb build`` builds the testbench with Verilator
(``--binary --timing --assert``, ``--x-assign unique --x-initial unique``)
under ``build/engine_tb``. ``make -C dv/engine_tb test`` runs the tests of
``dv/engine_tb/tests.txt`` two at a time with ``+verilator+rand+reset+2``,
writes a log per test to ``build/engine_tb/logs`` and prints PASS or FAIL per
test and a last line ``N passed, M failed``. A test passes when its log has
``TEST RESULT: PASS`` and the simulator exited with status 0. Tests listed in
``dv/engine_tb/known_fail.txt`` with a reason are still run and counted as
failed, but do not fail the target. Verilator's own makefile links the model
library without depending on it, so the testbench makefile removes the old
simulator before every build. Until it did, a change to the model alone left
the old model linked in. Build and tests took 2 minutes 31
seconds with two jobs on the development machine, up to 5 minutes 9
seconds while other jobs loaded it two to three times over, and 5 minutes
33 seconds in the last run with 14 tests, at a load about three and a half
times the machine's cores.

Random stimulus and the repeat run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every random number of a test comes from one function of the testbench,
``draw``, seeded from the test name, so a test draws the same stimulus with
every ``+verilator+seed`` and in every build. The log ends with two digests,
one of the numbers drawn and one of the engine's outputs. The output digest
takes the status, ``snap.ready``, ``release_buffer``, ``owned`` and the
memory handshake in every clock outside reset, and every update, commit and
trajectory record with its clock.

``make test`` runs ``bitexact_wa``, ``reset_midflight`` and
``guard_soft_reset`` a second time with the next seed (``+verilator+seed+2``
by default), which gives every register without a reset other initial
values. A second run counts as one more test in the last line and passes
(``PASS bitexact_wa again with seed 2, same digests``) only when the test
passes again and both digests agree. The three second runs took 8 seconds
together in the last ``make test``. They catch what the scoreboard lets
through, for example an update count in the trajectory records that starts
from a random value, because the scoreboard accepts any fixed offset there.
With the reset of ``pass_count`` removed from a copy of ``ndb_adapt``, both
runs of ``bitexact_wa`` passed and their output digests differed. Outside
CI, all 13 engine tests were also run once with ``+verilator+seed+5``, and
each gave the same two digests as with seed 1.

A draw is never an operand of ``||`` or ``&&`` and never shares an argument
list with another draw. Verilator 5.052 calls a function on the right of
``||`` even when the left side is already true, but not in a file that
carries coverage counters, so with such a draw a build with coverage counters
in the testbench drew other numbers for the same test and took other paths
through ``ndb_adapt``. The repeat run uses one build and cannot see this.
After the change, builds with and without coverage counters in the
testbench gave the same digests for ``bitexact_wa`` (stimulus ``975dcd0d``
after 154,763 draws, outputs ``d050efb4``), and the same as runs with
``+verilator+seed+2`` and with ``+verilator+rand+reset+0``.

Scenario of use case 1
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - User
     - 16-QAM at 600 Msym/s, rolloff 0.1, at 12°, power 0 dB
   * - Interferers
     - Two band-limited noise sources of the same bandwidth at −27° and 25°,
       each 10 dB above the user
   * - Noise
     - White and independent per element, 10 dB below the user (the user is
       at 10 dB SNR per element)
   * - Samples
     - 12-bit from ``ndb_scene`` with 12 dB backoff, taken as calibrated
       samples through a unity equalizer (``z = 8x``), one snapshot per 8
       scene samples
   * - Constraints
     - Look direction and its derivative at −225, −75, 75 and 225 MHz
       (``M = 8``, ``L = 56``), so the user is protected over its band
   * - Pages
     - ``wd`` and the orthonormal ``B`` from ``ndb_scene``, scaled to peaks
       of 0.5 and 0.9 of full scale and rounded to 16 bits
   * - Engine settings
     - ``K = 8`` with auto-swap, the default acquisition setting (``k = 3``,
       ``ℓ = 6``) for 128 updates, then the default tracking setting (``k =
       7``, no leakage), ``s = 4``, ``AD_DELTA`` and ``AD_GUARD`` at reset
       values, one snapshot every 256 clocks
   * - SINR
     - Of each committed ``w`` as written to the shadow bank, in double
       precision from the exact source covariances of ``ndb_scene``
   * - Optimum
     - SINR of the double-precision GSC optimum for the same ``wd`` and
       ``B`` and the exact covariance, 15.95 dB. With these constraints it
       equals the constrained maximum SINR on the interference and noise
       alone, and the unconstrained bound is 22.83 dB

The engine can only clear ``wa``, so the random start is reached through the
engine itself. Each component of a target ``wa_t`` is drawn uniform in ±0.25
(±2^18 with 20 fraction bits), independently per beam. Page 1 holds the same
columns of ``B`` as page 0 and ``B·wa_t`` as its word 0. The beams adapt on
page 1 for 640 updates of white Gaussian snapshots (3000 LSB per component)
with ``ACQ_MU = 0`` and no leakage. On this page the error is zero at
``wa = wa_t``, so ``wa`` settles there (within 0.0006 rms of ``wa_t``, with
0.139 to 0.150 rms per component). The first scenario snapshot then carries
an engine-control event that selects page 0 and keeps ``wa``. ``AD_ACQ_LEN``
is 768 and the acquisition setting is changed to the default one at that
point, so the first 128 scenario updates run with ``k = 3, ℓ = 6``.

A beam counts as converged from the first commit after which every later
commit of the run is within 3 dB of the optimum. The run stops once every beam
has held within 3 dB for 1,024 updates, or after 4,096 updates.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - What it checks
     - Requirement
   * - ``model_selfcheck``
     - The model against double precision, as above
     - Bit-exactness
   * - ``bitexact_wa``
     - Random pages on both pages of every beam, 8 phases of 80 descriptors
       with random snapshots (full scale down to all zero), random ``L`` (1
       to 63), ``K``, auto-swap, steps and leakage (on and off), smoothing,
       short acquisition lengths, ``AD_DELTA`` including values below 2^20,
       and guard limits low enough to trip. Random freezes, thaws, page
       selections and clear-wa, lone events, random gaps, a soft reset
       between phases, and page writes whose acceptance or rejection must
       match the model's write protection. Trajectory records per commit and,
       in every other phase, per update. ``wa`` after every update, every
       commit and every trajectory record are bit-exact
     - Bit-exactness
   * - ``update_rate``
     - Four beams at ``L = 63``, one snapshot every 256 clocks for 512
       snapshots, longest gap between updates of each beam
     - Use case 1, update rate
   * - ``uc1_converge``
     - The scenario above, with the convergence and update-gap figures
     - Use case 1
   * - ``uc1_multiuser``
     - Four 16-QAM users at −40°, −14°, 12° and 38° at 0 dB, the same two
       interferers and noise, beam ``b`` looking at user ``b`` (the other
       users are interference to it). Same procedure and targets as
       ``uc1_converge``
     - Use case 1 with four look directions
   * - ``mu_sweep``
     - A user at 0°, a static interferer at −35° and one moving from 20° at
       0, 0.001 and 0.004° per update, both 10 dB above the user, tracking
       ``k`` from 3 to 9. The moving source is delayed per element with the
       scene's windowed-sinc filter, and its covariance (checked against the
       scene library for a static source) gives the SINR at each commit.
       Asserts a finite SINR in every cell and ``k = 7`` within 3 dB of the
       optimum in the static row
     - Use case 1, μ sweep
   * - ``guard_trip``
     - ``k = 0`` for acquisition and tracking, ``s = 4``, a user at 0° for
       300 snapshots, then an interferer 30 dB above it at 35° switched on
       abruptly. Guard limits 2^20 (the reset value), 2^19, 2^21 and 2^22,
       auto-swap on two beams and off on two. No trip before the step, then
       exactly one trip per beam, the tripping pass reported as an update
       with ``wa = 0``, the guard commit equal to ``wd`` with ``swap`` set,
       ``stat.trip``, ``tripped`` and ``frozen``, and a thaw with clear-wa
       that adapts again
     - Corner case, largest μ against a 30 dB interferer
   * - ``thaw_resume``
     - The single-user scenario from ``wa = 0`` with tracking ``k = 5`` for
       1,600 updates, freeze, 16 snapshots with no output, thaw without
       clear-wa: still tracking, and the lowest SINR in the next 512 updates
       at most 1 dB below the last one before the freeze. Then a thaw with
       clear-wa: acquiring again, first commit equal to ``wd``, back to
       tracking after 128 updates
     - Freeze and thaw rules
   * - ``guard_thaw_commit``
     - Random pages at ``L = 12``. Four rounds, each of 1 to 12 snapshots
       with the guard off, then ``AD_GUARD`` 0 until every beam has tripped,
       then a thaw with the guard off and 20 snapshots sent one at a time.
       ``K`` is 4 or 8 on every beam with a thaw without clear-wa in the
       first two rounds, 4 or 8 with clear-wa in the third, and 1 in the
       fourth (two beams with clear-wa, two without). For every pass after
       the thaw the engine's commits and the model's must both be one on
       the first pass and every ``K``-th after it and zero otherwise, and
       the first commit must equal ``wd``
     - Divergence guard and commits
   * - ``freeze_then_write``
     - Write protection of the page of an unfrozen beam and of a page that
       a pending event selects. Then four snapshots with ``K = 1``, a lone
       freeze of beam 0 and four more. Beam 0 commits exactly for the
       snapshots before the freeze, ``owned[0]`` drops only after its last
       commit and the other beams keep theirs, and firmware's repeated write
       to beam 0's page is rejected until the freeze has taken effect. A
       freeze attached to a snapshot, then a thaw of beam 0 on the rewritten
       page
     - Engine control and freeze, design review DR-2
   * - ``reset_midflight``
     - Three rounds of ``rst_n`` and of soft reset at a random clock while
       passes are in flight. After ``rst_n`` every beam is frozen on page 0
       and a page write in the first clock is accepted. After a soft reset
       the page and freeze state are kept, ``wa``, ``p`` and the countdowns
       are cleared, and a snapshot offered in the first clock is processed
       bit-exact. Outputs while a reset is asserted are not checked
     - Reset rules
   * - ``guard_soft_reset``
     - Beam 0 trips the guard on a snapshot (``AD_GUARD`` 0, ``k = 0``). A
       reference run gives the clocks of the update report and the trip pulse,
       then the run is repeated with a soft reset of 1 or 4 clocks starting on
       every clock from 24 before the report to 4 after the pulse, and on every
       eighth clock of the pass before that. The model is told whether the
       report came before the soft reset. Status, ownership, trip pulses and
       swapping commits must match it, a completed trip must swap ``wd``, and
       its pulse must come within 16 clocks of the soft reset's end
     - Divergence guard and soft reset, design review AD-1
   * - ``held_page_release``
     - Thirty snapshots each carrying an event for beam 0 while a
       ``PAGE_CMD`` write to page 0 of the frozen beam 1 is issued 0 to 87
       clocks after the snapshot, longest delay first. The write must be taken as the model says,
       also while the snapshot's passes run
     - Page write protection
   * - ``pending_lock_edge``
     - An event for page 1 of the frozen beam 1 becomes pending 0 to 3
       clocks after a ``PAGE_CMD`` write to that page is requested, with the
       engine idle. The write must be refused when the event is pending in
       the clock before the RAM write (doc/architecture.rst) and taken
       otherwise
     - Page write protection
   * - ``pending_lock_merged``
     - Every beam runs on page 1. Two snapshots are sent, then two lone
       events of beam 0 that freeze it on page 0 and on page 1, which the
       engine's queue merges while it runs the passes. ``PAGE_CMD`` writes
       to both pages of beam 0 alternate until the model reports no event
       pending. The model reports an event pending while a record
       of an earlier snapshot is still to come from the engine. Each write
       judged pending must be refused, each page at least once, and both
       pages must be writable once the engine is idle
     - Page write protection
   * - ``pending_lock_soft_reset``
     - Beam 0 runs on page 0 and a lone event for page 1 waits in one of four
       places when a soft reset begins: in the former (the testbench drives
       its report), behind two snapshots, with the second of two snapshots,
       or at the head while the pass before it writes back. A ``PAGE_CMD``
       write to page 1 checks its lock in ``S − 1`` to ``S + 3``. It must be
       refused through ``S + 1`` and taken from ``S + 2``
     - Page write protection, soft reset
   * - ``pending_lock_apply_edge``
     - Beam 0 runs on page 0, and a freeze on page 1 follows a snapshot,
       alone or merged with a later event for page 0. ``PAGE_CMD`` writes to
       both pages run back to back until the freeze shows in the status, and
       each is judged by the clock of its lock check. The pages stay locked
       through the clock in which the engine applies the event and are free
       from the next
     - Page write protection
   * - ``cascade_trip_pass_start``
     - First role, chip 0 of a chain of two, beams 0 to 2 at ``L = 1`` and
       beam 3 at ``L = 63``, the guard off. A stale ``TRIP`` for beam 3 (the
       key of an older snapshot) is applied from 4 clocks before a snapshot
       is taken to 70 clocks after, one trial per clock, each ended by a
       common thaw. Beam 3's pass starts 9 or more clocks after the snapshot
       is taken and 64 or more before its record, which a calibration
       snapshot places, so the sweep spans 4 clocks before the start to 8
       after it, and every ``A`` comes before the pass's last page read.
       Each trial must give beam 3 a frozen record, exactly one commit (the
       guard commit, at or after ``A``), the status, and the counts of the
       chain model. A pass record is answered with a real update with
       ``COMMIT``, as the last chip would answer it
     - Record protocol, Apply
   * - ``cascade_commit_at_apply``
     - First role, ``L = 3`` and ``K = 1`` on every beam. For one snapshot
       beam 0 takes a ``TRIP`` at ``A1`` (its pass disagrees with the
       other chip's record) and beam 1 a real update with ``COMMIT`` at
       ``A2``, ``A2 − A1`` from 2 to 40 clocks, then beams 2 and 3 at 12 and
       24 clocks after ``A2``. The sweep is repeated every other clock with
       beam 0 frozen on this chip alone, so it takes its ``TRIP`` without a
       guard pass. Every commit of an update must be written in the clock
       of its ``A`` with swap set, and the guard commit at or after ``A1``
     - Record protocol, Apply
   * - ``cascade_trip_update_count``
     - First role, beam 0 at ``L = 63``. A ``TRIP`` on a beam frozen on this
       chip, a stale ``TRIP`` 200 clocks before the next snapshot, a stale
       ``TRIP`` 40 clocks into the beam's pass and the ``TRIP`` of a held
       pass must count 0, 0, 0 and 1 in ``AD_UPDATE_CNT``, one trip each,
       and a guard commit with swap in every case but the first
     - Record protocol, Apply, update count
   * - ``cascade_trip_window``
     - First role, beam 3 at ``L = 63`` and beams 0 to 2 at ``L = 1``. A
       stale ``TRIP`` for beam 3 with ``A`` from 4 to 40 clocks after a
       snapshot, and once 200 clocks before one, applied in the chain model
       at the same point. Records, commits and counts must match the model
     - Record protocol, Apply
   * - ``cascade_guard_meets_commit``
     - First role. Beam 0 trips while beam 1's held commit applies 6 to 20
       clocks later, and the monitor checks that every held commit is
       written in the clock of its ``A``, against the chain model
     - Record protocol, Apply

Measured figures
~~~~~~~~~~~~~~~~

All figures below were measured with ``make -C dv/engine_tb test``, in the
log of the test named.

.. list-table::
   :header-rows: 1
   :widths: 40 16 20 24

   * - Figure
     - Target
     - Measured
     - Test
   * - Updates until every beam is within 3 dB of the optimum SINR and
       stays there, single user
     - at most 4,096
     - 2,672 to 2,744
     - ``uc1_converge``
   * - SINR of the last commit (after 3,768 updates), single user
     - at least 12.95 dB
     - 14.12 to 14.29 dB
     - ``uc1_converge``
   * - Longest gap between updates of one beam, ``L = 56``, one snapshot
       per 256 clocks
     - at most 400 clocks
     - 256 clocks
     - ``uc1_converge``
   * - Longest gap between updates of one beam, ``L = 63``, one snapshot
       per 256 clocks
     - at most 400 clocks
     - 262 clocks
     - ``update_rate``
   * - SINR after 4,096 updates, four users at four look directions
     - within 3 dB of 15.59 to 16.07 dB
     - 10.14 to 11.89 dB, not met
     - ``uc1_multiuser``
   * - Snapshots with the 30 dB interferer until the guard trips
     - none
     - 2 on every beam
     - ``guard_trip``
   * - Longest ``PAGE_CMD`` while the engine runs
     - at most 80 clocks
     - 66 clocks
     - ``freeze_then_write``
   * - Updates, commits and trajectory records compared bit-exact over all
       tests
     - none
     - 115,797, 16,019 and 16,498
     - all

With ``L = 63`` on four beams a round takes 262 clocks, longer than the
256-clock interval, so the engine kept 426 of 512 snapshots waiting in
``update_rate``. The snapshot former drops such snapshots, and the update gap
stays within the specification's bound.

The sweep prints the mean SINR in dB of the commits from update 2,048 to
3,072 of each run (``mu_sweep``). The optimum moves little with the angle and
is 16.22 to 16.26 dB.

.. list-table::
   :header-rows: 1

   * - Rate, °/update
     - k = 3
     - k = 4
     - k = 5
     - k = 6
     - k = 7
     - k = 8
     - k = 9
   * - 0
     - 10.23
     - 12.22
     - 13.67
     - 14.44
     - 14.13
     - 11.83
     - 8.77
   * - 0.001
     - 10.26
     - 12.27
     - 13.70
     - 14.11
     - 12.82
     - 9.84
     - 6.81
   * - 0.004
     - 10.24
     - 12.14
     - 12.96
     - 11.82
     - 9.24
     - 6.64
     - 4.86

At one update per 256 clocks, 0.001° per update is about 1,440° per second,
so the faster rows are far beyond a moving user. They show the usual trade.
Large steps lose about 6 dB to misadjustment whatever the rate, and small
steps lose more as the interferer moves.

Open points of the engine
~~~~~~~~~~~~~~~~~~~~~~~~~

* Use case 1 is met with one user (``uc1_converge``). With four users at four
  look directions (``uc1_multiuser``, a known failure) no beam reaches 3 dB of
  the optimum in 4,096 updates. Each user is only 10 dB above the noise but
  sits in a ``p`` dominated by the interferers, so at ``k = 7`` its mode
  converges in thousands of updates. The model alone shows the same, so the
  cause is the step setting, not the RTL.
* The Cascade section of the specification says that after a trip the last
  chip's countdown holds ``COMMIT_PERIOD``, "as after a standalone guard
  commit", while the Divergence guard section says that a trip clears the
  countdown. The engine model and ``guard_thaw_commit`` follow the
  Divergence guard section. ``dv/model/ndb_cascade_adapt.c`` keeps its own
  countdown and follows the Cascade section, and no test compares the two
  after a trip.
* A thaw sets the reload mark. Whether a thaw of a beam that is not frozen
  does so is not stated, and no test sends one.
* Outputs while ``soft_rst`` is high are not checked, and after a soft reset
  both snapshot buffers are taken as free, because the specification does
  not say what happens to work in flight.
* ``update_wa`` entries from ``L`` on, ``PAGE_CMD`` with ``READ = 1`` and a
  reduced build are not checked by this testbench.

Top-level calibration and capture tests
---------------------------------------

The covariance estimator, the capture unit and use case 4 are tested in the
top-level testbench, with their own test class in ``dv/tb/ndb_tests_cal.sv``
and their expected values from ``dv/model/ndb_cal_model.c``. That file adds
to the reference model the covariance arithmetic of both modes, the capture
row packing, a playback run on captured rows and the calibration firmware. It
was written from the Covariance and the Capture and playback sections of the
specification without reading the RTL.

A second class in ``dv/tb/ndb_tests_capture.sv`` adds use case 4 through the
covariance readout, the trajectory source and the corner cases of the capture
state machine (error responses, stop, soft reset and busy window). It uses
the same model, which also keeps every trajectory record of the engine model
by beam and snapshot index. These tests were written from the same sections
and the Adaptation section, also without reading the RTL.

How the expected values are formed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every beat that the scoreboard runs through the model is recorded by its
index, for the last 65,536 beats. A record holds the raw samples of every
element (from the lane stimulus, zero for a masked element), the calibrated
samples (from the model's equalizer delay line) and the beat of each beam
(from the model's output register). A covariance result is formed from the
records at the snapshot indices that ``COV_INDEX`` names, and a capture from
the records at the event index, so both are compared bit for bit with
``WIN_COV`` and ``WIN_CAPTURE``.

Two starts are not tied to an index by the specification. A capture started
by ``CAP_START`` begins at the first valid beat after the write, and an
exponential average starts from zero when ``ENABLE`` is written. For these the
test reads ``INDEX`` just before and just after the APB write and tries every
beat (or snapshot) from the first read to 64 samples past the second. The
test passes only when one of them matches every word, and the log names it.
With the current RTL a ``CAP_START`` capture begins 18 samples after the
index read before the write.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``cov_block``
     - Block mode with ``COV_INTERVAL = 5`` on the raw and the calibrated
       stream, each with ``N = 2`` and ``N = 5``. The first latched block
       must have begun after ``ENABLE`` was written and match the model
       exactly. The first ``WIN_COV`` read holds the copy (``COV_STATUS``
       reads ``HELD`` and ``VALID``), the test then waits one more block, and
       ``COV_INDEX`` and the copy must not change. ``COV_MISSED_CNT`` must be
       non-zero and within −2 and +1 of the number of block ends counted from
       ``INDEX`` reads at the hold and at the release. After
       ``CMD.COV_RELEASE`` the next block is latched and checked again
   * - ``cov_exp``
     - Exponential mode on the raw stream with ``a = 3`` and on the calibrated
       stream with ``a = 11``. Two ``CMD.COV_LATCH`` writes 2,500 clocks apart
       on one run of the average, each compared exactly with the model from
       the same first snapshot
   * - ``capture_sources``
     - Raw elements of a random lane mask started by ``CAP_START``,
       calibrated elements of all lanes from a scheduled capture event
       (opcode 5) on an odd index, and the four beams from an
       ``IMM_EVENT`` capture event, every word against the model.
       ``STATUS.CAP_BUSY`` while the capture waits for its event, a
       ``WIN_CAPTURE`` read and write while busy complete with PSLVERR within
       4 wait states (design review finding DR-3), a capture whose event
       never comes is stopped by writing 2 to ``CAP_START``, and
       ``CAP_STATUS.DONE`` and ``IRQ_STATUS.CAP_DONE`` follow each operation
   * - ``drain_fill``
     - 8 rows written through ``WIN_CAPTURE`` are drained from an address
       that is not 256-byte aligned and crosses 4 KB, into the AXI4 memory
       model with random ready and response delays. Every byte is checked,
       nothing else in memory is written, the bursts run contiguously, stay
       inside 256-byte blocks and carry size, burst type, ID, cache, lock,
       protection and QoS as specified, and at most 4 write and 4 read
       bursts are open. A fill from an aligned address must use 16-beat
       bursts and is read back through the window. A drain with SLVERR on
       every burst and a fill with DECERR on every burst must stop within 12
       bursts with ``CAP_STATUS.DONE``, ``ERROR`` and ``RESP``,
       ``CAP_ERR_ADDR`` at the first burst, ``IRQ_STATUS.CAP_AXI_ERR`` and
       ``irq``. A clean fill afterwards clears ``ERROR``
   * - ``playback``
     - 8 rows of raw elements of all lanes are captured (and checked), then
       played back in mode 4. A model of its own runs the looped rows with
       the active banks and shifts of the scoreboard's model. The 300 beats
       on all four beams from clock 400 of playback on must match the model's
       loop from one start position, bit for bit
   * - ``uc4_calibration``
     - Every lane gets a gain within ±1 dB, a phase within ±20° and a
       three-tap response with echo taps up to 0.06 (``ndb_scene``). Beam 0
       carries the optimum 16-bit weights of ``null_depth``. Wideband 16-QAM
       plane waves from 10°, −30° and 40° measure the nulls, then 32 rows of
       a broadside 16-QAM source are captured and read through the window.
       The firmware model fits an 8-tap FIR per lane by least squares against
       lane 0, quantizes it with unity at 16384, writes the equalizer shadow
       and schedules an equalizer swap at an exact index. The nulls are
       measured again on the RTL's beam 0 output and must lie at least 50 dB
       below the look direction (use case 2 figure)
   * - ``uc4_cov_calibration``
     - Use case 4 with the gain and phase from the covariance readout. The
       lanes get the mismatch of ``uc4_calibration`` and beam 0 the same
       weights. A broadside 16-QAM source runs for 36,000 clocks, in which
       one raw block of 512 snapshots (``COV_INTERVAL = 5``) is read from
       ``WIN_COV`` and checked bit for bit, and 32 rows of raw elements are
       captured. The firmware model takes lane ``e``'s gain and phase as
       ``R(0, e) / R(e, e)``, writes it as tap 0 alone, swaps at an exact
       index and measures the nulls. It then fits an 8-tap FIR per lane
       against lane 0 on the captured rows and divides it by the gain that
       the lane's own samples see through it, so only the shape is left. The
       shape times the covariance gain is written to the shadow and swapped
       at an exact index, and the nulls on beam 0 must then lie at least
       50 dB below the look direction
   * - ``capture_trajectory``
     - Four beams adapt on pages with 4 look and 4 derivative constraints,
       beam ``b`` committing every ``b + 1`` passes. 40 rows are captured per
       commit from ``CAP_START``, then with ``TRAJ_PER_UPDATE`` 40 rows from a
       capture event on an odd index 2,400 samples after the switch. Every
       row is looked up in the model by its beam and snapshot index, and the
       64 weights must match word for word. Within a beam the rows must be
       consecutive records, every record between the first and the last
       captured snapshot must be in the buffer, and after an event no record
       at or after the event may be missing before the first row. The update
       count may differ from the model's pass count by one fixed offset per
       beam, as in the engine testbench
   * - ``capture_axi_mixed``
     - A 256-row drain gets OKAY on its first five bursts and SLVERR from
       then on, and a 256-row fill the same with DECERR. Each must end with
       ``DONE``, ``ERROR``, ``RESP``, ``CAP_ERR_ADDR`` at the sixth burst,
       ``IRQ_STATUS.CAP_AXI_ERR`` and ``CAP_DONE``, and ``irq``. No burst may
       be requested more than 2 clocks after the first error response is
       taken, and every burst already requested must finish. The drained
       memory of the good bursts and the whole rows filled before the error
       are compared. A clean drain afterwards clears ``ERROR``
   * - ``capture_stop``
     - ``CAP_START = 2`` after five bursts of a 256-row drain and of a 256-row
       fill. Outstanding bursts finish, no burst is requested more than 2
       clocks after the stop write, ``DONE`` is set without ``ERROR``, the
       memory holds exactly the bursts written and the whole rows read land
       in the buffer. A raw capture stopped 12 to 20 clocks after its start
       must hold the source in its rows from the start, and every word of
       the rows after that either the source or what the buffer held before
   * - ``capture_soft_reset``
     - A soft reset during a drain, a fill, a playback and a capture (no
       capture event in flight). Bursts already requested finish, none is
       requested more than 2 clocks after the ``CTRL`` write, and no AXI
       channel shows a request for the rest of the soft reset. The unit ends
       idle without ``DONE`` or ``IRQ_STATUS.CAP_DONE``, and a ``CAP_START``
       written during the soft reset is ignored. ``CAP_STATUS`` is read in the
       first access after each soft reset ends and after a final ``rst_n``,
       and after the soft reset of the capture the stream realigns and a new
       capture matches the model
   * - ``capture_busy_window``
     - A ``WIN_CAPTURE`` read and write in each busy mode (capture waiting
       for a valid beat, drain, fill, playback) complete with PSLVERR within
       4 wait states, the read returns zero and the written word keeps its
       value. The buffer holds no defined data after ``rst_n``, so rows 0 to
       63 are filled from random memory first and rows 0 and 1 are then
       written through the window. The 64-row drain must write exactly that
       content to memory, and the fill and playback that follow use it

Results
~~~~~~~

All figures below were measured by ``make -C dv/tb test`` with the seeds of
``dv/tb/tests.txt``. The six tests together run in about 10 seconds on two
cores. With the six tests of ``ndb_tests_capture.sv`` the twelve took 1 minute 42
seconds on two cores while other jobs loaded the machine about four times
over, most of it in ``capture_trajectory``.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Test
     - Result
     - Seen
   * - ``cov_block``
     - pass
     - Four blocks bit-exact, and four more after the releases. 13 blocks
       missed while held at ``N = 2`` (12 block ends counted), 3 at ``N = 5``
   * - ``cov_exp``
     - pass
     - Both averages start at the first snapshot after the ``ENABLE`` write,
       four latches bit-exact
   * - ``capture_sources``
     - pass
     - Raw, calibrated and beam captures bit-exact, window busy rule met
   * - ``drain_fill``
     - pass
     - 17 write bursts for the unaligned drain, 16 read bursts for the fill,
       at most 4 of each open, the SLVERR drain stopped after 4 bursts
   * - ``playback``
     - pass
     - 300 beats on four beams bit-exact, from a loop of 32 beats
   * - ``uc4_calibration``
     - pass
     - Worst null on beam 0 −22.5 dB before calibration, −69.2 dB after,
       target at least 50 dB below the look direction
   * - ``uc4_cov_calibration``
     - pass
     - Worst null on beam 0 −22.3 dB before calibration, −31.8 dB with the
       covariance gain and phase alone, −59.4 dB with the fitted shape,
       target at least 50 dB below the look direction. The covariance block
       is bit-exact, and its gains agree with those of the captured rows to
       about 0.5 %
   * - ``capture_trajectory``
     - pass
     - 40 rows per commit over 19 snapshots and 40 rows per update over 10
       snapshots match the model, update count offset 0 on every beam
   * - ``capture_axi_mixed``
     - pass
     - Both transfers stop after 9 bursts with ``CAP_ERR_ADDR`` at the sixth
   * - ``capture_stop``
     - pass
     - Drain and fill stop after 5 bursts. The stopped capture holds 4 whole
       rows from its start, and the rest of the rows kept their content
   * - ``capture_soft_reset``
     - pass
     - Idle 118 clocks after the soft reset write in the drain, 95 in the
       fill and 3 in playback and capture
   * - ``capture_busy_window``
     - pass
     - Every busy access completed with PSLVERR after 2 wait states

To see that the comparisons can fail, deliberate test bugs were put into a
copy of ``ndb_cal_model.c``, never into the project's file, and the
testbench was relinked with the copy.

.. list-table:: Deliberate test bugs in a copy of the model
   :header-rows: 1
   :widths: 50 20 30

   * - Bug
     - Test
     - Outcome
   * - Block result truncated instead of rounded
     - ``cov_block``
     - caught, 60 errors
   * - Exponential update divided with truncation toward zero instead of
       floor
     - ``cov_exp``
     - not caught
   * - Calibrated capture with sample 1 packed before sample 0
     - ``capture_sources``
     - caught, 9 errors
   * - Playback model with beams 0 and 1 (2 and 3) swapped
     - ``playback`` (seed 7)
     - caught
   * - Firmware fit replaced by unity coefficients
     - ``uc4_calibration``
     - caught, null above the limit

The exponential update is exact for ``a`` up to 8, and above it the floor
changes ``A`` by a few units of ``2^−16`` over a run, which moves the
latched result only when it sits at a rounding edge. So the floor of the
update is practically unobservable at ``WIN_COV`` and is not checked.

Open points of these tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

* The start of a ``CAP_START`` capture and of an exponential average is found
  by trying the beats between two ``INDEX`` reads, as described above, so a
  start a few beats late within that range is not an error.
* ``COV_MISSED_CNT`` is compared with the number of block ends between two
  ``INDEX`` reads, within −2 and +1, because the clock of a block's end is
  not given.
* The mapping of buffer word ``w`` to byte address ``CAP_ADDR + 4w`` (word
  0 in bits ``[31:0]`` of the first beat) is assumed for drain and fill. The
  specification does not state it.
* ``CAP_ERR_ADDR`` is expected at the first burst that got an error
  response, with every burst before it OKAY or with none.
* Playback is checked from clock 400 of playback to its stop. The switch
  into and out of playback is not checked, and the scoreboard is off from
  the start of playback to the end of the test.
* The specification gives the trajectory record's fields but not the rest of
  its row (bits ``[31:2]`` and everything past the 64 weights).
  ``capture_trajectory`` reads the whole rows and only counts those bits
  (zero in every run so far).
* The specification does not say whether a record's update count includes
  its own pass, so the trajectory rows are allowed one fixed offset per beam
  against the model. It is 0 for every beam in ``capture_trajectory``.
* The clock at which ``ENG_CTRL.TRAJ_PER_UPDATE`` takes effect is not given.
  The test switches the model when it writes the bit and captures from an
  event three snapshots later.
* ``uc4_calibration`` fits the whole correction from captured data.
  ``uc4_cov_calibration`` takes the gain and phase from ``WIN_COV`` and only
  the shape from the captured data, because the covariance holds tap 0 of
  the elements and cannot give a frequency response.
* The specification does not give the time from a ``CTRL`` or ``CAP_START``
  write, or from an error response, to the capture unit acting on it. The
  tests allow 2 clocks after the write completes (or the response is taken)
  before a new burst request counts as an error.
* Capture and fill write the buffer by 256-bit column, and
  ``capture_partial_row`` checks every column of the row in progress at a
  stop, an error or a soft reset. The tests of this section compare the
  whole rows only and accept, for the rest, the source or the old content.
* A capture started by an event near a soft reset is left to the soft-reset
  rules for timed events, so ``capture_soft_reset`` starts its capture with
  ``CAP_START`` and keeps every capture event away from the soft reset.
* Whether ``CAP_STATUS.DONE`` is cleared when an operation starts is not
  checked, only that an operation ended by a soft reset does not set it.
* Mutant M026 (the packer's stage initial value in
  ``rtl/capture/ndb_capture_pack.sv``) survives ``capture_sources``,
  ``drain_fill``, ``playback`` and the five capture tests of
  ``ndb_tests_capture.sv`` other than ``uc4_cov_calibration``, run at full
  size on a copy with the mutant. From the mutated line and the sizes it
  uses, the changed value only reaches buffer positions at or above the fill
  level plus one beat of words, which is past the valid words, and no test
  saw a row that differs. A SymbiYosys comparison of the packer against a
  copy with the mutant (``NumElem`` = 2, ``NumBeam`` = 1, reset in the first
  clock, both copies powering up in the same state) shows that it is not
  equivalent at the packer's ports. When ``valid_q`` powers up set with
  ``count_q`` above one beat (for example ``fill_q`` = 3 and ``count_q`` =
  38), the reset clock still takes a chunk, and in that example the mutant
  fills words 7 to 31 of it with ones where the packer has zeros.
  ``out_data`` then differs from the clock after reset until the next chunk,
  while ``out_valid`` is low. The capture unit reads ``out_data`` only with ``out_valid``, so no
  test at its ports can see this. With ``out_data`` compared only while
  ``out_valid`` is high, the same comparison passed k-induction at depth 4
  in about 10 minutes. That run is not part of ``make formal``, so the row
  still names ``capture_sources`` and is not waived.
* The tests print the cover points ``busy_window_capture``,
  ``busy_window_drain``, ``busy_window_fill``, ``busy_window_playback``,
  ``drain_okay_then_slverr``, ``fill_okay_then_decerr``, ``drain_stopped``,
  ``fill_stopped``, ``capture_stopped_mid_row``,
  ``soft_reset_during_drain``, ``soft_reset_during_fill``,
  ``soft_reset_during_playback``, ``soft_reset_during_capture``,
  ``access_first_clock_after_soft_reset``, ``access_first_clock_after_rst_n``,
  ``capture_trajectory_per_commit`` and ``capture_trajectory_per_update``.
* The reset values of the covariance and capture registers are left to
  ``regs``.

Top-level adaptation tests
--------------------------

The adaptation tests drive the whole block, with the snapshot former, the
engine and the commit path behind the full-rate path, and check every beam
beat bit for bit as the other top-level tests do. They live in their own test
class (``dv/tb/ndb_tests_adapt.sv``) and get their expected values from
``dv/model/ndb_dpi_adapt.c``, which runs ``ndb_engine_model`` (the engine model
of the engine testbench, used here unchanged) beside the full-rate model. The
file and the tests were written from the Adaptation, Timed events, Beam
schedule, Weight banks and When requests meet sections of the specification
without reading the RTL.

How the expected values are formed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

As the scoreboard runs a beat through the full-rate model, the adaptation
model keeps the calibrated samples of the last four samples of every element.
At each snapshot index it builds ``x[4e+t] = z_e[n−t]`` from them and runs the
engine model, after applying in sample order every engine-control event whose
index has passed. The tests tell it the snapshot settings, the events and the
page words exactly as firmware writes them, and a page word only when
``PAGE_CMD`` took it. The commits the engine model makes wait in a queue per
beam until the block puts them live.

A commit that swaps itself goes live at the index ``AD_SWAP_INDEX`` of its
beam reads back, which the specification bounds to 2,048 samples after the
snapshot. The testbench hands every new value of the register to the model,
which writes the beam's next swapping commit (and any commit made before it)
to its shadow bank and swaps it in from that index, and reports a value
outside the bound, a value that is not the index of a beat, a value with no
commit waiting and a commit that never goes live. The ``tuser`` new-bank flag
is not looked at for this; it is compared with the model's like any other
bit. Every beat after the swap is compared with the model, so a committed
weight that differs from the model's in one bit, or a swap one beat early or
late, shows on the beam output. ``check_engine`` reads ``AD_SWAP_INDEX_LO``
and ``_HI`` of each beam and compares them with the last swap the model made.
The active banks are also read back during and after each run.

A scheduled swap close to a commit write takes either the shadow before the
write or after it, depending on a clock the specification does not fix. For
such a swap the scoreboard holds the next 160 beats, runs both candidates
ahead on copies of the model and compares them with every sample of that beam
on the port. Exactly one must match them all, and the model goes on with that
one.

The lanes carry plane waves from ``ndb_scene`` (16-QAM users, noise
interferers and white noise, 12 dB backoff). Pages hold look constraints at
−225, −75, 75 and 225 MHz and derivative constraints at the same frequencies,
so ``L = 56``. ``wd`` is scaled to half of full scale and ``B`` to 0.9 of it
before rounding, and firmware loads them word by word through ``WIN_STAGING``
and ``PAGE_CMD``.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Test
     - What it checks
     - Requirement
   * - ``adapt_autoswap``
     - Four beams adapt with auto swap and ``K`` of 1 to 4, on a user and two
       interferers, with random equalizer coefficients, over 120 snapshots
       started from ``FRAME_INDEX``. Every commit goes live at the index
       ``AD_SWAP_INDEX`` gives, none is lost, every beat is bit-exact, the active bank read
       between commits equals that commit, and ``AD_STATUS``, the update,
       commit and trip counters and ``SNAP_DROP_CNT`` match the model after a
       freeze
     - Use case 1 at the top level, bit-exactness
   * - ``adapt_sched_swap``
     - All beams first run with auto swap, and ``AD_SWAP_INDEX`` gives where
       each beam's commit goes live. Then beams 1 to 3 switch to scheduled swaps while beam 0
       keeps auto swap and marks where each snapshot's passes fell. One swap
       per beam and snapshot is swept from 8 samples before to 8 samples after
       the beat an auto swap would reach. Every trial must take one bank whole,
       the old one for swaps up to the clock of the commit write and the new
       commit after it
     - Use case 3, a swap in the clock of a commit
   * - ``distortionless``
     - Three scenes with different seeds and angles, ``wa`` cleared and
       adapted anew in each. For every commit, and for the active banks read
       back after a freeze, ``c_mᴴ·w`` of each constraint is within the
       distortionless bound of the specification, and no weight saturates
     - Invariant: distortionless constraint
   * - ``resteer_slot``
     - Two adaptive beams are frozen, firmware writes the ``wd`` of their new
       pages into the shadow, and at a slot index from ``FRAME_INDEX`` one
       bank swap of all four beams and one engine-control command for each of
       the two (page 1, clear-wa, thaw) act together. No push is rejected or late,
       the beats are bit-exact across the slot, the first commit after it is
       the new ``wd``, and ``AD_STATUS`` shows page 1
     - DR-1
   * - ``freeze_write``
     - With scheduled swaps only, firmware retries a shadow write from the
       freeze command on and writes the whole shadow as soon as one is taken.
       Beam 3 is frozen by a command riding on a snapshot, beam 2 by one sent
       alone just after snapshots were stopped. Writes before the hand-over are
       rejected, ``FROZEN`` is set when one is taken, the shadows read back
       unchanged several snapshots later, the commit counters include the
       last round, and a swap then puts the firmware weights live
     - DR-2
   * - ``mask_reload``
     - A timed mask set takes element 5 out mid-stream while beam 0 adapts.
       A page for the 15 remaining elements (52 columns, padded with zero
       columns to 56) goes into page 1 while the beam runs on page 0, and an
       engine-control command at an index switches to it with clear-wa. Writes
       to the page in use and to the page a pending event selects are
       rejected and change nothing, the freed page takes a write, and every
       beat is bit-exact
     - Element masked mid-stream with the blocking matrix reloaded
   * - ``mainlobe_derivative``
     - A user at 10°, a noise interferer 4° from it inside the main lobe and
       one at −30°, each 10 dB above the user, 0 dB SNR. Beam 0 adapts with 4
       look and 4 derivative constraints (acquisition ``k = 1`` without leakage
       for 128 updates, then tracking ``k = 4``) over 384 snapshots. The SINR
       of the committed weights read from the block, from the exact source
       covariances, must be within 3 dB of the optimum of the same constraints
     - Interferer inside the main lobe with derivative constraints
   * - ``column_commit_running``
     - While four beams adapt on page 0, 112 random words are written to page 1
       (all 64 of beam 0, 16 of each other beam), each staged again as soon as
       the previous ``PAGE_CMD`` completed, then read back with ``READ = 1``.
       Every word is exact and PREADY stays low at most 80 clocks
     - DR-6
   * - ``event_with_snapshot``
     - Beam 0 adapts with snapshots 2,048 samples apart. Three times an
       engine-control command switches its page with clear-wa 16 samples after
       a snapshot. 160 samples before the next snapshot ``AD_STATUS`` must
       still show the old page, and after that snapshot the new one, every
       beat bit-exact
     - Events travel with the next snapshot

Measured figures
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 44 14 20 22

   * - Figure
     - Target
     - Measured
     - Make target
   * - Samples from a snapshot to the first beat with beam ``b``'s commit
       (auto swap, ``L = 56``)
     - none
     - 140 + 116·b, or 2 more on some snapshots
     - ``make -C dv/tb test`` (``adapt_autoswap``, ``adapt_sched_swap``)
   * - Bank taken by a scheduled swap at an offset from that beat
     - old below 0, new from 0
     - old from −8 to −1, new from 0 to 8 (51 trials, 6 in the clock of the
       write)
     - ``make -C dv/tb test`` (``adapt_sched_swap``)
   * - Look-direction response of committed weights, relative error
     - within the bound
     - −76.1 dB at worst, and at most 0.131 of the bound, over 240 commits
     - ``make -C dv/tb test`` (``distortionless``)
   * - SINR after 383 updates against the constrained optimum, main-lobe
       interferer
     - within 3 dB
     - −1.30 dB against 0.04 dB (1.34 dB below), first within 3 dB at update
       109
     - ``make -C dv/tb test`` (``mainlobe_derivative``)
   * - PREADY low for ``PAGE_CMD`` while four beams adapt
     - at most 80 clocks
     - 59 clocks at most, 32.2 on average over 224 accesses
     - ``make -C dv/tb test`` (``column_commit_running``)

Open points
~~~~~~~~~~~

* The specification gives the I and Q packing for the weight and equalizer
  windows but not for ``WIN_STAGING``. The tests assume the same packing (I
  in ``[15:0]``, Q in ``[31:16]``).
* A page that a pending engine-control event will select is tested between
  the event's sample and the snapshot that applies it. Whether a command still
  in the queue also blocks the page is not stated, so it is not tested.
* The beat on which an auto swap goes live moves by one clock from snapshot to
  snapshot. ``adapt_sched_swap`` therefore takes each snapshot's beat from beam
  0 and assumes that the other beams keep their distance from it, which its
  first phase checks on eight snapshots.
* ``freeze_write`` cannot see whether the lone freeze reached the engine while
  it still worked on the last snapshot. It checks that the commits of that
  snapshot were counted and that none of them overwrote the firmware's shadow.
* The distortionless bound is a worst case, and the deviations measured stay
  below 0.14 of it. On its own the check would miss an arithmetic error
  smaller than the bound, which the bit-exact tests catch instead.
* Two full-size runs of the engine testbench with the same sources and seed
  reached different points of the event composition in ``ndb_adapt`` (a thaw
  or freeze composed with an earlier event in one run, a lone keep in the
  other). One build had line counters in the testbench files and the other
  did not. The cause was not found.

Snapshot drops and the whole capture buffer
-------------------------------------------

Two top-level tests in ``dv/tb/ndb_tests_limits.sv`` take the snapshot former
and the capture buffer to their limits. They reuse the models and helpers of
the adaptation and capture tests, and were written from the Snapshots, Pass
arithmetic, Commits and Capture and playback sections of the specification
without reading the RTL.

Which snapshot the former drops for want of a free buffer depends on the
clock at which the engine lets a buffer go, and the specification does not
fix it. So ``snap_drop`` learns from the block which snapshots were taken.
With ``ENG_CTRL.TRAJ_PER_UPDATE`` every pass offers a trajectory record that
carries its snapshot index, and a trajectory capture keeps them all. Meanwhile
the adaptation model only keeps the snapshot vector it forms at each snapshot
index. Once the records have been read, the model runs the engine on exactly
the snapshots they name, in order, and counts the others as dropped. The beams
commit without auto swap in that phase, so nothing on the beam outputs depends
on a commit before the model has made it. Snapshot indices that fall on
invalid beats are dropped by rule, and the model counts those itself.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - What it checks
     - Requirement
   * - ``snap_drop``
     - Every beam adapts (4 look and 4 derivative constraints, ``L = 56``,
       beam ``b`` committing every ``b + 1`` passes, no auto swap) with a
       snapshot every 64 clocks for 82 snapshot indices, under a trajectory
       capture per update. The first two snapshots must be taken, because
       both buffers are free at the start. Every snapshot taken must have a
       record of every beam, ``AD_UPDATE_CNT`` must equal the snapshots taken,
       and two snapshots taken may lie at most 2,848 samples apart (a pass
       ends within 1,024 clocks of its snapshot and the beam's next update
       follows within 400). ``SNAP_DROP_CNT`` must equal the snapshot indices
       passed minus those taken, every record's 64 weights must match the
       model fed the snapshots taken, and ``AD_STATUS`` and the update, commit
       and trip counters must match it. ``IRQ_STATUS.SNAP_DROP`` and ``irq``
       (only that bit enabled) must be set, and low again after the
       write-one-to-clear, and a write clears the counter. The beams then go
       on from the same ``wa`` at 256 clocks, and a ``CMD.REALIGN`` leaves at
       least 300 clocks of invalid beats. ``SNAP_DROP_CNT`` must then count
       exactly the snapshot indices on invalid beats, and the interrupt must be
       raised again. Last, an immediate swap puts each beam's last commit
       live, and the beats are bit-exact against the model and the active
       banks equal its commits
     - Snapshots, drop accounting
   * - ``snap_drop_event``
     - Every beam adapts at 256 clocks from a cleared ``wa``. After the fifth
       snapshot each beam gets one engine-control event, 16 to 40 clocks
       later (beam 0 a freeze, beam 1 a clear-wa, beam 2 a freeze with
       clear-wa, beam 3 a clear-wa), and a ``CMD.REALIGN`` 80 clocks after
       that snapshot puts the next one on an invalid beat. Every event thus
       rides with a dropped snapshot and must go to the engine alone, ahead
       of the next snapshot taken, as the engine model applies it. The frozen
       beams must show ``FROZEN`` by the rule, and ``AD_STATUS``, the update,
       commit and trip counters, ``SNAP_DROP_CNT``, the active banks and
       every beat after six more snapshots must match the model
     - Engine-control events, snapshots
   * - ``capture_full_buffer``
     - 256 rows of calibrated samples of all lanes from a scheduled capture
       event (``CAP_LENGTH`` 256), with one word of every row read through
       ``WIN_CAPTURE``. A drain with ``CAP_LENGTH`` 0 from a 256-byte aligned
       address must write exactly 8,192 memory words in 512 contiguous 16-beat
       bursts, at most 4 open, and every row must equal the model word for
       word. A fill of 256 random rows with ``CAP_LENGTH`` 300 must read 512
       such bursts, and every word of every row read back through
       ``WIN_CAPTURE`` must equal memory
     - Capture buffer, drain and fill of every row

Results
~~~~~~~

Both tests were run at full size with the seeds of ``dv/tb/tests.txt``
through the per-test rule of ``dv/tb/Makefile``, two at a time, on a build
without coverage counters (``COVERAGE=``) while other jobs loaded the machine
about twice over. Seeds 7, 8 and 9 gave the same counts.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Test
     - Result
     - Seen
   * - ``snap_drop``
     - pass
     - Of 82 snapshot indices at 64 clocks, 24 taken and 58 dropped, taken
       snapshots at most 512 samples apart, 96 trajectory rows bit-exact. Then
       4 snapshot indices on invalid beats counted. 112,000 clocks, 16 s
   * - ``snap_drop_event``
     - pass
     - Events 16 to 40 clocks after the fifth snapshot, ``CMD.REALIGN`` at
       index 124,776, the next snapshot (125,110) and three more on invalid
       beats, new stream from 126,958. 12 snapshots taken and 4 dropped as
       the model gives, beams 0 and 2 frozen. Run later than the other two,
       with seed 403, on a build without coverage counters
   * - ``capture_full_buffer``
     - pass
     - 512 write and 512 read bursts, at most 4 of each open, no row
       different. 195,000 clocks (most of them the window read-back), 22 s

To see that the checks can fail, wrong expectations were put into a copy of
``ndb_tests_limits.sv``, never into the project's file, and the copy was run
on the reduced build (``NumElem=4 NumBeam=1``), on which both tests pass.

.. list-table:: Deliberate test bugs in a copy of the tests
   :header-rows: 1
   :widths: 50 20 30

   * - Bug
     - Test
     - Outcome
   * - ``SNAP_DROP_CNT`` expected one higher than the model's count
     - ``snap_drop``
     - caught, 1 error
   * - The model also runs the first snapshot the block dropped
     - ``snap_drop``
     - caught, 762 errors (counts, records and beam beats)
   * - ``IRQ_STATUS.SNAP_DROP`` expected low after the drops
     - ``snap_drop``
     - caught, 2 errors (status bit and ``irq``)
   * - Snapshot indices on invalid beats left out of the count
     - ``snap_drop``
     - caught, 1 error
   * - Capture expected from one beat after the event
     - ``capture_full_buffer``
     - caught, 263 errors
   * - One bit of the last word of row 255 flipped in the expectation
     - ``capture_full_buffer``
     - caught, row 255 of the drain
   * - Row 255 of the fill expected inverted
     - ``capture_full_buffer``
     - caught, row 255 of the read-back

``snap_drop_event`` was also run once on copies of the RTL under ``build/``
with a row of ``dv/mutants.tsv`` applied, on the RTL before the cascade
drop queue was added (the rows then at lines 324 and 216). With M018 (the lone-event branch of the snapshot
former inverted) it stopped at the snapshot checker's ``a_desc_not_empty``
about 950 clocks before the ``CMD.REALIGN``, just after the first snapshot
that followed the lone thaws of the set-up, so that run does not show a
fault of the dropped-snapshot path itself being caught. M022, which ``event_with_snapshot`` kills, survived it.

Open points of these tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

* Which snapshots are dropped at a short interval is taken from the block's
  own trajectory records, so a block that dropped a snapshot while a buffer
  was free would pass as long as its records and counts agree. Only the two
  first snapshots and the 2,848-sample bound tie the choice to the
  specification.
* The update count of a record may differ from the model's pass count by one
  fixed offset per beam, as in ``capture_trajectory``. It was 0 on every beam.
* A dropped snapshot that carries an engine-control event (the event is then
  sent alone) is not provoked.
* While snapshots are dropped for want of a buffer the beam outputs use the
  zero banks of ``rst_n``, so that phase is checked through the trajectory
  records and the state it leaves, not through beam beats.
* The byte address ``CAP_ADDR + 4w`` of buffer word ``w`` is assumed, as in
  ``drain_fill``. The filled rows are read back through the window rather
  than by playback, because playback uses only the low 12 bits of each half.

Buffer columns, stopped rows and a guard trip at a soft reset
-------------------------------------------------------------

The capture buffer is written one 256-bit column at a time. Column ``c`` of
a row holds words ``8c`` to ``8c + 7``, so a row has 16 columns, and a
capture, a fill or a ``WIN_CAPTURE`` write changes whole columns or, for the
window, exactly one word. Two top-level tests in ``dv/tb/ndb_tests_rows.sv``
check this: ``capture_window_column`` for window writes and
``capture_partial_row`` for a capture or fill that is stopped inside a row.
A third test, ``guard_trip_soft_reset`` in ``dv/tb/ndb_tests_guard.sv``,
takes the divergence guard through a soft reset. They were written from the
Capture and playback, Divergence guard and Reset sections of the
specification without reading the RTL. The stopped cases are placed by the
clock in which the stopping APB write completes, and the tests check that
clock.

For a capture we count the beats ``k`` that reached the capture input by
clock ``T − 3`` (``S − 3`` for a soft reset), from the beat of the event on.
With ``p`` words a beat (two per lane for the element sources, two per beam
for the beams), the first ``8 · floor(k · p / 8)`` words of the capture
are new and every word after them keeps what the buffer held before the case.
For example, one lane stopped with 23 beats in gives 46 words, so columns 0
to 4 of row 0 are new and column 5 (which holds words 40 to 47) is not. For
a fill, the beats are counted in address order from ``CAP_ADDR`` up to the
first SLVERR or DECERR beat, or to the end of the last burst issued, and the
first ``8 · floor(bytes / 32)`` words are new.

A soft reset flushes the beats inside the datapath, so the scoreboard never
runs the model on the last beats the ingest took. For a capture stopped by a
soft reset, and for the covariance cases of ``reset_soft_short``, those beats
are run on a copy of the model and recorded (``ndb_cal_record_flushed`` in
``dv/model/ndb_cal_model.c``). In ``guard_trip_soft_reset`` the adaptation
model is told after the soft reset whether the trip pass counted before it
(``ndb_adapt_soft_reset`` in ``dv/model/ndb_dpi_adapt.c``), and a guard swap
that falls between two alignments goes live on the first beat of the next
one.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - What it checks
     - Requirement
   * - ``capture_window_column``
     - Rows 0 to 3 are filled from random memory, and the middle row and the
       last two rows (from ``CONFIG.CAP_ROWS``, which must match the build)
       get distinct words through ``WIN_CAPTURE``. Groups of back-to-back
       window writes then go to words 0, 7, 8, 119, 120 and 127 of row 0,
       to the column edges of the last row, to both words of every column
       edge (``8c + 7`` and ``8c + 8``) of the middle row, to all 8 words of
       one column, to the same word in neighbouring rows and to one word
       twice. After each group all 896 words of the seven rows are read and
       only the words written may have changed. Reads of the next word, of
       the next column and of the written word right after a write, and a
       drain of rows 0 to 3 that must carry the window words to memory,
       close the test
     - A window write changes exactly its word
   * - ``capture_partial_row``
     - Rows 0 to 3 are written through ``WIN_CAPTURE`` with random words
       at the start. A capture case reads back the rows up to the one after
       the row it stops in, a fill case all four, and what a case reads is
       the old content of the next one. A capture starts on a capture
       event at a known index and is stopped by ``CAP_START = 2`` once
       ``k`` beats reached the capture input, for the ``k`` that just
       completes a given number of columns and for one beat fewer. One raw
       lane (two words a beat) is stopped at all 16 column boundaries,
       spread over rows 0 to 2. All lanes (one beat carries 4 columns at
       full size), three lanes (columns straddle beats), the calibrated
       stream of all lanes and the beams are stopped at a few boundaries
       each, and one lane, all lanes and the beams are also stopped by a
       soft reset, after which the stream realigns. A fill of 4 rows is
       stopped by ``CAP_START = 2`` or a soft reset after 2 to 4 bursts,
       with ``CAP_ADDR`` 16 bytes past a column so that the last burst ends
       on the first beat of a column. Further fills get DECERR or SLVERR on
       every beat from an even or an odd beat of a column, at the start of
       a burst or inside one, on one beat only (the later OKAY beats must
       not be taken), on the first beat, and at a row boundary, and one fill
       gets EXOKAY from a beat on and must complete. Every accepted burst
       must finish, and after an error ``CAP_ERR_ADDR`` must be the burst of
       the first failing beat. Every word read must be new or old as given
       above, and the log shows the columns of each row, expected and seen,
       as ``n`` (new) and ``o`` (old)
     - Capture and fill by column
   * - ``guard_trip_soft_reset``
     - Beam 0 adapts with the largest step (``k = 0`` without leakage, auto
       swap, ``AD_GUARD`` ``2^20``) on a 4 look and 4 derivative constraint
       page for a user at 12°. For 8 snapshots the user is alone, and then a
       noise interferer 30 dB above it appears at −35° with the user's level
       unchanged. Every case starts from clear-wa and a thaw, with the same
       scene at the same snapshot indices, so every case trips on the same
       pass. A first run without a soft reset finds that pass and the clock
       at which ``AD_UPDATE_CNT`` shows it. Then 17 cases set ``SOFT_RESET``
       for 14 to 18 clocks from 40 clocks before to 64 clocks after that
       clock, with ``K`` one below the trip pass, so that the pass before
       the trip commits weights that differ from ``wd``.
       ``AD_UPDATE_CNT`` after the soft reset tells whether the trip pass
       counted before ``S``, and the model follows that. After a new
       alignment ``AD_STATUS``, ``AD_UPDATE_CNT``, ``AD_COMMIT_CNT``,
       ``AD_TRIP_CNT``, ``AD_SWAP_INDEX``, ``IRQ_STATUS.GUARD_TRIP[0]`` and
       ``WIN_WEIGHT_ACTIVE`` must match the model. A completed trip must show
       ``FROZEN`` and ``TRIPPED`` within 40 clocks of the soft reset's end,
       both banks must hold ``wd`` of the page, a guard swap after ``S`` must
       go live within 16 clocks of the end, and the first beat of the new
       stream must carry the new-bank flag in sample 0 exactly when the
       guard swap came after the last beat of the old stream. The sweep must
       give both outcomes, and the stream is bit-exact throughout
     - Guard trip through a soft reset

Results
~~~~~~~

The tests were run at full size with the seeds of ``dv/tb/tests.txt``
through the per-test rule of ``dv/tb/Makefile``, two at a time, on the build
of ``make -C dv/tb build``. The times are wall-clock seconds on a machine
shared with other jobs. The four tests, ``capture_stop``,
``capture_soft_reset``, ``capture_axi_mixed`` and ``drain_fill`` passed again
once the capture checker for whole rows was bound, and the four gave the same
digests for their three X seeds on the reduced build.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Test
     - Result
     - Seen
   * - ``capture_window_column``
     - pass
     - Full size and reduced size (``NumElem=4 NumBeam=1``), 256 rows in
       both. All 896 words of the seven rows as expected after each of the
       seven checks (62 window writes in groups), and the drain of rows 0
       to 3 carries every window word. 34,000 clocks, 9 s at full size
   * - ``capture_partial_row``
     - pass
     - On the column-access capture unit, 85 of 85 cases at full size and 94
       of 94 at the reduced size, every column of every row as the rule
       gives. On the earlier whole-row capture unit the same test failed 72
       of 85 cases at full size (47 raw, 4 calibrated, 12 beam and 9 fill)
       and 82 of 94 at the reduced size, each with the completed columns of
       the row in progress left old and nothing else different, so the test
       tells the two designs apart
   * - ``guard_trip_soft_reset``
     - pass
     - Pass 10 trips, the third with the interferer, and ``AD_UPDATE_CNT``
       shows it 190 clocks after the snapshot sample. ``S`` 40 to 5 clocks
       before that read aborted the trip (7 cases), ``S`` from 4 clocks
       before to 64 after it completed the trip (10 cases). From 4 before
       to 4 after, the guard swap went live 18 to 22 clocks after ``S``,
       4 clocks after the soft reset's end, with the new-bank flag on the
       first beat of the new stream. From 8 after, the guard commit was
       live before ``S``. 101,000 clocks, 25 s
   * - ``reset_soft_short``
     - pass
     - Of the covariance cases, raw blocks were kept with ``S`` 22 and 28
       clocks after the last snapshot and lost from 21 clocks down, and
       calibrated blocks kept at 28 (held, ``COV_MISSED_CNT`` 1) and lost
       from 27 down, as the pass timing of the specification gives. The
       latches 3, 6 and 12 clocks before ``S`` were lost. 149,000 clocks,
       34 s
   * - ``capture_busy_window``
     - pass
     - The 64 drained rows match, 10,000 clocks

The RTL before the change that aborts covariance result passes at a soft
reset failed ``reset_soft_short`` with 19 errors. In 6 block cases (raw with
``S`` 2, 5, 10 and 16 clocks after the last snapshot, calibrated 13 and 25)
and in the 3 latch cases, ``irq`` rose 5 to 22 clocks after ``S`` and ``COV_INDEX`` and
``COV_READY`` changed after the reads in the soft reset. With the copy held
and ``S`` 7 clocks after a calibrated block's last snapshot,
``COV_MISSED_CNT`` went from 0 to 1 after ``S``. That run used the first
version of the cases, without the boundary offsets and with either outcome
accepted. The earlier whole-row form of ``capture_partial_row``, without
the stops 1 and 2 clocks into a row, and ``guard_trip_soft_reset`` passed on
that RTL too.

To see that the checks can fail, wrong expectations were put into a copy of
the test files, never into the project's files, and the copy was run on the
reduced build (``NumElem=4 NumBeam=1``). ``capture_partial_row`` already
fails on the current RTL, so its row in the table checks the cases that
pass, and the whole-row form of the test had its own two rows, which no
longer apply and were dropped.

.. list-table:: Deliberate test bugs in a copy of the tests
   :header-rows: 1
   :widths: 50 20 30

   * - Bug
     - Test
     - Outcome
   * - A capture stop expected one clock later than ``T − 3``, so one
       more beat counts
     - ``capture_partial_row``
     - caught, 87 of 94 cases fail instead of 82. The five more are the
       captures stopped one beat short of a whole row (raw one lane and all
       lanes, calibrated, beam)
   * - The window write to word ``8c + 7`` of a column not recorded
     - ``capture_window_column``
     - caught, 54 errors
   * - The window write to word ``8c + 7`` expected in word ``8c + 8`` too
     - ``capture_window_column``
     - caught, 30 errors
   * - The new-bank flag on the first beat after the soft reset expected
       inverted
     - ``guard_trip_soft_reset``
     - caught, 16 errors
   * - The guard commit compared with column 1 of the page instead of ``wd``
     - ``guard_trip_soft_reset``
     - caught, 9 errors
   * - A block result kept only from one clock later than the pass timing
       gives
     - ``reset_soft_short``
     - caught, 1 error (the boundary case)

Open points of these tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``guard_trip_soft_reset`` takes from ``AD_UPDATE_CNT`` after the soft
  reset whether the trip pass counted before ``S``, so it checks that the
  rest of the block agrees with that counter, not the clock of the count.
  The sweep is placed from the clock at which a read first showed the count,
  which the APB resolves to about 3 clocks.
* ``FROZEN`` and ``TRIPPED`` after a completed trip are polled up to 40
  clocks after the stream has ended. Only the guard swap is held to the 16
  clocks after the soft reset's end.
* The trip snapshot must reach the beam outputs before ``S``, or the model
  never sees it. A case with ``S`` fewer than 52 clocks after the snapshot
  sample is skipped with a message, which happens only where passes are
  short (the reduced build).
* ``reset_soft_short`` counts a rise of ``irq`` as an error from ``S + 3`` on,
  because the specification does not say whether ``irq`` is registered after
  ``IRQ_STATUS``. A result kept at ``F = S − 1`` sets ``COV_READY`` in
  ``S + 1``.
* ``capture_partial_row`` does not stop a trajectory capture, whose rows are
  written whole. Every capture starts on an even index, so a first beat that
  carries sample 1 only is not stopped. A beat that carries several columns
  (all lanes, 32 words a beat) occurs at full size only, because four lanes
  give 8 words a beat.
* The expected columns count every clock after the event as one beat at the
  capture input, which holds because the lanes of these cases have no
  gaps.
* The beats flushed by a soft reset are run on a copy of the model as valid
  beats of the same stream. A lane that was not valid in those clocks would
  be recorded wrongly, and no test does that.

Covariance source switch and engine events across a dropped snapshot
--------------------------------------------------------------------

Two top-level tests in ``dv/tb/ndb_tests_repairs.sv`` were written from the
Covariance, Snapshots, Pages, Engine control and freeze and Beam schedule
sections of the specification, without reading the RTL. Both place their
APB writes by the clock in which the write completes, as the APB master
reports it, and check that clock.

``cov_source_switch`` runs the estimator in block mode with ``COV_INTERVAL``
5 and ``LOG2_BLOCK`` 0, so every snapshot is a whole block. For a raw snapshot
at sample ``n``, at the ingest output in clock ``c``, a ``COV_CFG`` write that
sets ``SOURCE`` to calibrated and keeps the other fields completes in clock
``c + k``. Only a soft reset aborts a result pass, so the raw block must still
give its exact result. The first ``WIN_COV`` read completes in clock ``c + 25``,
so it acts in ``F + 1`` (``F = c + 21``, and a ``WIN_COV`` read acts in clock
``W − 3``) and holds the copy. That is before ``c + 27``, the earliest clock
at which a calibrated result of the same snapshot could latch. The
test then expects ``HELD`` and ``VALID``, ``COV_INDEX = n`` and all 272 words
equal to ``ndb_cal_cov_block`` on the raw samples of snapshot ``n``. A case
whose write or read completes in another clock is tried again on a later
snapshot, at most four times, and then fails.

``event_compose_dropped`` keeps the engine busy so that one snapshot is
dropped with an engine-control event on it. Beams 0 and 1 adapt at ``L = 56``,
so the passes of one snapshot read pages for at least ``2·57`` clocks, and
beam 0 commits every third pass and leaves acquisition after four updates,
so a lost clear-wa shows in its commits and in ``AD_STATUS``. Each round
then runs as follows.

#. Snapshots every 32 clocks from ``s0``. The first two find a free buffer.
   The third (``s2``, 64 clocks after ``s0``) finds both buffers still owned,
   because the passes of ``s0`` are still reading their pages, and is
   dropped.
#. An event for beam 0, 16 clocks before ``s2``, rides with ``s2`` and so
   goes on alone.
#. Between ``s2`` and the next grid snapshot, ``SNAP_INTERVAL`` and
   ``SNAP_NEXT`` move the next snapshot 1,400 clocks past ``s0``, where the
   engine is idle again.
#. A thaw for beam 0, 1 to 40 clocks after ``s2``, and a second event 20
   clocks after it, while the lone event still waits for the engine to
   finish ``s0`` and ``s1``.
#. A ``PAGE_CMD`` write to the thaw's page when only the thaw selects it. It
   completes after ``c + 11`` of the thaw and before the thaw can be applied,
   so it must be refused.
#. After the far snapshot, a thaw without clear-wa where needed and four
   snapshots at 256 clocks, so the ``wa``, countdown and power of beam 0 show
   in its commits.

The specification settles the outcome as the three events applied one by one
in sample order, and the engine model applies them that way. After each
round and after the four snapshots, ``AD_STATUS``, ``AD_UPDATE_CNT``,
``AD_COMMIT_CNT``, ``AD_TRIP_CNT`` and ``AD_SWAP_INDEX`` of beams 0 and 1 must
match the model, and so must the active banks and every beam beat. The
test also checks the final ``FROZEN`` and ``PAGE`` against the rule directly.
``SNAP_DROP_CNT`` must be the model's count plus one per round, because the
model takes every snapshot it is given and the test leaves ``s2`` out of it.
``LATE_CMD_CNT`` and ``PUSH_REJECT_CNT`` must stay zero and ``EVENT_CNT`` must
match the model. Seven rounds are fixed (thaw then freeze with clear-wa on
each event in turn and page changes on each, thaw then keep, and freeze then
thaw) and seven are drawn from the seed.

Results
~~~~~~~

The tests were run at full size with the seeds of ``dv/tb/tests.txt``
through the per-test rule of ``dv/tb/Makefile``.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Test
     - Result
     - Seen
   * - ``cov_source_switch``
     - pass
     - Every word of the held copy equals the raw block for every ``k``
       from 1 to 16. Before the pass kept its own copy of the snapshot,
       ``k`` from 1 to 5 gave 112 wrong words of 272 (checkers off) or
       stopped on ``a_snapshot_overrun``
   * - ``event_compose_dropped``
     - pass
     - 14 rounds, one snapshot dropped in each, page lock checked in 7. In
       all 9 rounds where ``AD_STATUS`` could tell, the thaw had been applied
       alone before the far snapshot

To see that the checks can fail, wrong expectations were put into a copy of
``ndb_tests_repairs.sv`` under ``build/``, never into the project's file.

.. list-table:: Deliberate test bugs in a copy of the tests
   :header-rows: 1
   :widths: 50 20 30

   * - Bug
     - Test
     - Outcome
   * - The model is given the pair in the reverse order
     - ``event_compose_dropped``
     - caught (status, counters, commits and beam beats)
   * - The busy drop left out of the expected ``SNAP_DROP_CNT``
     - ``event_compose_dropped``
     - caught, from the first round on
   * - The refused ``PAGE_CMD`` write expected to be taken
     - ``event_compose_dropped``
     - caught, in every round with the lock check

In the same copy, ``cov_source_switch`` limited to ``k`` of 6 and more passed,
with every raw block exact in all 272 words. With the bound checkers turned
off in the copy, every case from ``k = 1`` to 5 read ``COV_INDEX = n`` but 112
of the 272 words differed, and the cases from 6 on were exact.

Open points of these tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

* The drop of ``s2`` rests on the passes of ``s0`` needing their snapshot
  while they read their pages. The specification does not say when the
  engine lets a buffer go. The counts agree with a single drop per round.
* The new ``SNAP_INTERVAL`` and ``SNAP_NEXT`` are assumed to act within the
  16 clocks between their writes and the next grid snapshot, which the
  specification does not bound.
* The specification does not say that the former combines two events for one
  beam. It says the first is sent alone when a second arrives first. Both give
  the same final state, which is what the test checks. In every round that
  could show it, the thaw was applied alone, so a snapshot that carries a
  combined pair was not reached with thaws from 1 to 40 clocks after the drop.
* The power reload mark of a thaw followed by a freeze cannot be seen at the
  ports, because only a thaw lets the beam pass again and that thaw sets the
  mark itself. The rounds that end running (thaw then keep) check the mark
  through the next commits.
* ``cov_source_switch`` reads the copy with an access that completes in
  ``c + 25``. The specification now gives the clock of a ``WIN_COV`` read as
  ``W − 3``, so that read acts in ``F + 1``, the first clock that shows the
  block. A read that completed in ``c + 22`` acted in ``F − 2``, which is why
  it still showed the previous block. ``cov_restart_block`` checks both sides
  of ``F``.

Covariance restarts
~~~~~~~~~~~~~~~~~~~

Two tests in ``dv/tb/ndb_tests_cov_kept.sv`` cover the Restarts rules of the
Covariance section. They were written with the RTL at hand, and their
expected matrices come from ``ndb_cal_cov_block`` and ``ndb_cal_cov_exp`` of
the model. Each places its APB writes by their completion clock, as
``cov_source_switch`` does, and tries a case again on a later snapshot when
an access misses its clock.

``cov_restart_block`` runs block mode with ``COV_INTERVAL`` 5. A raw block of
one snapshot ends at ``t0``, and a ``COV_CFG`` write switches to the
calibrated source (still one snapshot a block) in ``t0 + 1`` to ``t0 + 5``.
The calibrated snapshot of the same sample is taken in ``t0 + 6`` and waits
for the raw block's pass, so the specification gives ``F = t0 + 42``. In four
cases a second write in ``t0 + 9`` to ``t0 + 20`` restarts again while that
snapshot still waits, three of them to eight-snapshot blocks so that the kept
block must still round with its own ``LOG2_BLOCK = 0``. The first ``WIN_COV``
read acts in ``F + 1`` in five cases and must hold the exact calibrated block
with ``COV_MISSED_CNT`` at zero. In two cases it acts in ``F`` and must hold
the raw block and count the calibrated one as missed.

``cov_restart_latch`` runs exponential mode with ``EXP_SHIFT`` 3 from a fresh
estimate. A ``CMD.COV_LATCH`` in ``t0 + 2``, where ``t0`` is a raw snapshot,
waits for that snapshot's pass and starts in ``t0 + 19``. A ``COV_CFG`` write
that changes ``EXP_SHIFT`` then completes in ``t0 + 8`` or ``t0 + 18`` (the
latch must be dropped, with no ``COV_READY``, no change of ``COV_INDEX`` and
no missed count) or in ``t0 + 19`` (kept). A fourth case latches in
``t0 + 26`` with no pass in the way and restarts three clocks later. Two more
add a second latch in ``t0 + 29``, which waits for the first latch pass to end
in ``t0 + 47``, and restart in ``t0 + 32`` or ``t0 + 46``, so the second
request must be dropped. A kept latch must give ``COV_INDEX = n`` of ``t0``
and the exact estimate from the first snapshot after the enabling write to
``t0``, with no missed count.

Both tests pass at full size with the seeds of ``dv/tb/tests.txt``. A copy of
the repository with the covariance RTL from before the restart rules, under
``build/``, ran the same tests. There ``cov_restart_block`` failed in the three
cases with a second write and a read acting in ``F + 1`` (256 of 272 words
differ, because the copy still holds the raw block) and in the case with a
second write and a read acting in ``F`` (``COV_MISSED_CNT`` zero).
``cov_restart_latch`` failed in all four cases with a latch that must be
dropped. The lone latches still raised ``COV_READY`` after the restart, and
the second latches overwrote the first result with zeros or with a later
``COV_INDEX``.

The top level reaches a wait of 15 clocks for a block's pass. The bound of
``NumElem/2 + 11`` clocks (19 at full size) and the hold-off of new snapshots
by a kept block were reached only in a unit-level probe, which is not part of
the repository. It drove ``ndb_covariance`` with its checker for four runs of
200,000 clocks, with a ``COV_CFG`` change, latch or release every 2 to 60
clocks, window reads and soft resets, and no assertion failed.

Covariance restarts
-------------------

The tests in ``dv/tb/ndb_tests_restart.sv`` and ``cov_soft_reset_restart`` in
``dv/tb/ndb_tests_soft.sv`` check the estimator when its estimate starts over,
from the Covariance section of the specification and its Restarts subsection,
without reading the RTL. Every ``COV_CFG``, ``CMD`` and first ``WIN_COV``
access is placed by the clock in which it completes, as the APB master reports
it. A case whose access lands in another clock is tried again on a later
snapshot, at most four times, and then fails. Expected words come from
``ndb_cal_cov_block`` and ``ndb_cal_cov_exp``, and expected clocks from the
rules below, worked out in the test:

* A restart in clock ``R`` (the write's completion clock) keeps every
  snapshot that reached the estimator input by ``R − 1`` in the old setup and
  gives the new setup the snapshots from ``R + 1`` on.
* A result ends in ``F = max(t, F') + 21``, with ``F'`` the end of a result
  pass still under way at ``t``.
* A first ``WIN_COV`` read that completes in ``F + 4`` shows the result. One
  that completes in ``F + 3`` holds the copy before it, and the result is
  counted in ``COV_MISSED_CNT``.
* While the copy is held, ``COV_MISSED_CNT`` must equal the number of results
  that ended by two clocks before the read.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it does
   * - ``cov_restart_pending_raw0``, ``_raw2``, ``_cal0``, ``_cal2``
     - Block mode, ``COV_INTERVAL`` 5, ``LOG2_BLOCK`` 0 or 2. Two ``COV_CFG``
       writes complete in ``t + k1`` and ``t + k2`` after the last snapshot
       of a block (``t`` at the estimator input), the first flipping
       ``SOURCE`` and the second putting it back, for every ``1 ≤ k1 < k2 ≤
       20`` that one APB master can reach (153 pairs, since two writes
       complete at least three clocks apart). Each pair runs twice. The first
       run holds the copy in ``F + 4`` and checks all 272 words of the old
       block and the missed count. The second checks ``COV_INDEX`` after
       ``F``, then reads the first block after the second write from its
       ``F + 4`` (every ninth entry, 32 words) with the missed count. With
       the raw source and ``LOG2_BLOCK`` 0, a first write in ``t + 1`` to
       ``t + 5`` and a second from ``t + 7`` on leave the calibrated snapshot
       of the same sample as a complete block of the middle setup. It must
       end in ``t + 42``, and the second run then reads all its words
   * - ``cov_restart_pending_exp_raw``, ``_exp_cal``
     - The same pairs in exponential mode with ``COV_INTERVAL`` 7, one run
       per pair. ``COV_INDEX`` must not move without a latch, and a latch 24
       clocks after the first or third snapshot after the second write must
       give the average from the first one, read in its ``F + 4``
   * - ``cov_restart_timing``
     - Block mode, ``LOG2_BLOCK`` 0, ``COV_INTERVAL`` 5. A ``COV_CFG`` write
       switches raw to calibrated or back in ``c + 1`` to ``c + 16`` (``c``
       the snapshot at the ingest output). The first new block is read in its
       ``F + 4`` (all words, ``COV_INDEX`` and missed count) and, in a second
       case, in ``F + 3``, where the old copy must show and the new block
       count as missed
   * - ``cov_latch_restart``
     - Exponential mode, ``COV_INTERVAL`` 7. ``CMD.COV_LATCH`` in ``t + 24``
       (no pass in the way), in ``t + 2`` (the snapshot's pass in the way)
       or as a second latch right behind one in ``t + 24``, then ``COV_CFG``
       3 to 25 clocks later, changing ``SOURCE`` or ``EXP_SHIFT``. A latch
       with no pass in the way is kept and read in ``F + 4``. A latch in
       ``t + 2`` may be kept or dropped while ``R`` is less than 19 clocks
       after it, and must be kept from there. A second latch must be dropped
       when ``R`` is at most ``F`` of the first and kept from ``F + 2``,
       which ``COV_MISSED_CNT`` shows while the copy is held. A latch after
       the first new snapshot then gives the new average
   * - ``cov_soft_reset_restart``
     - Soft resets of 24 to 32 clocks with ``S`` 1 to 31 clocks after a
       block's last snapshot, or 3 to 40 clocks after a ``CMD.COV_LATCH``,
       each followed back to back by a ``COV_CFG`` write that switches
       ``SOURCE``. That write acts in the second clock after the soft reset,
       the first that an APB write can reach. The covariance state must not
       change during the soft reset, a result is kept only when its pass
       ended by ``S − 1``, and the first result on the new stream must be
       the model's first block or average of the new source

Results
~~~~~~~

The tests were run at full size with the seeds of ``dv/tb/tests.txt``, on
the RTL of revision ``9bc0eef`` (before the restart repairs of the
covariance unit).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Test
     - Result
     - Seen
   * - ``cov_restart_pending_raw2``, ``_cal0``, ``_cal2``
     - pass
     - 306 cases each, the old block exact in every word, the first new
       block and the missed counts as the rules give
   * - ``cov_restart_pending_exp_raw``, ``_exp_cal``
     - pass
     - 153 cases each, every average exact from the first snapshot after the
       second write
   * - ``cov_restart_timing``
     - pass
     - 64 cases. Raw to calibrated in ``c + 1`` to ``c + 5`` ends in
       ``c + 42``, from ``c + 6`` in ``c + 59``, calibrated to raw in
       ``c + 53``, and the old copy shows in ``F + 3`` in every case
   * - ``cov_soft_reset_restart``
     - pass
     - 29 soft resets, each with the back-to-back ``COV_CFG`` write
   * - ``cov_restart_pending_raw0``
     - fail, listed
     - The calibrated block between the two writes is never latched nor
       counted as missed. Every other case passes
   * - ``cov_latch_restart``
     - fail, listed
     - A latch in ``t + 2`` with ``R`` 3 to 16 clocks later latches 256
       wrong words (zero in every word printed) with ``COV_INDEX`` of
       the snapshot at ``t``, and a second latch with ``R`` up to ``F`` of the
       first is counted as missed. A latch with no pass in the way is exact
       for every ``R``

After the repaired covariance unit was merged (main at ``96e7e00``), the
nine tests were run again on the merged RTL through ``make -C dv/tb test``
and all passed, as did ``cov_restart_block``, ``cov_restart_latch`` and
``reset_soft_short``. They are no longer
listed in ``dv/tb/known_fail.txt``.

Before that merge, the repaired unit was not yet on the main line. The same tests,
built on that RTL without reading it, passed ``cov_restart_pending_raw0``,
``_raw2``, ``_cal0`` and ``_exp_raw``, ``cov_latch_restart``,
``cov_restart_timing`` and ``cov_soft_reset_restart`` (``_cal2`` and
``_exp_cal`` were not run there). Both listed failures are therefore
expected to clear once it was merged, which they did.

To see that the passing tests can fail, mutant M027 of ``dv/mutants.tsv``
(a deliberate test bug, the readout lane one higher) was put into a copy of
the repository under ``build/``, never into the design.

.. list-table:: Deliberate test bug in a copy of the RTL
   :header-rows: 1
   :widths: 40 30 30

   * - Bug
     - Test
     - Outcome
   * - M027, ``WIN_COV`` reads the next lane's copy for imaginary words
     - ``cov_restart_timing``
     - caught, 128 to 136 of 272 words wrong in every case
   * - M027
     - ``cov_restart_pending_exp_raw``
     - caught, 1,071 errors

The mutant shows that the word comparisons can fail. No planted fault was
made in the restart logic itself, so the timing checks of these tests
(``F + 3`` against ``F + 4``, ``t + 42``) have not been shown to catch a
fault of that logic.

Multi-chip cascade tests
------------------------

The cascade is tested in its own testbench in ``dv/tb_cascade``, which puts
two full-size chips, or four reduced chips (``NumElem = 4``, ``NumBeam =
1``), of ``ndb_top`` in a chain. It reuses the APB master, the logging and
the interfaces of the top-level testbench and the model of ``dv/model``. The
model, the link models and the tests were written from the Multi-chip
cascade section of the specification without reading the RTL.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Part
     - What it does
   * - ``ndb_cascade_model.c``
     - One chip's cascade stage and a chain of chips: the chip's own link
       samples, the middle chip's saturated sums and the rule that it sends
       only complete beats, the final half-up rounding and saturation, the
       saturation flags and the incomplete bit
   * - ``ndb_cascade_dpi.c``
     - One full-rate model per chip, lane stimulus per chip (random, or a
       plane-wave tone across the whole array), the chain's expected beam
       beat of any chip at any stream position, and the quantized LCMV
       weights of the whole array
   * - ``ndb_cascade_link.sv``
     - One hop: a fixed latency of 0 to 16 clocks, dropped beats, late beats
       (which take the slot of a later beat), corrupted indices, indices
       moved on by a fixed amount (one beat, or every beat from a given one
       on), cleared frame markers, injected record words and dropped record
       words on both links, and record words put on a chip's link inputs in
       an exact clock. It keeps the clock and index of every marked beat it
       delivers
   * - ``ndb_cascade_env.sv``
     - Power-on with each chip's ``rst_n`` released at its own clock, the
       firmware bring-up (roles, a measured lag per hop in chain order, then
       one common start), the scoreboard, and a model of each beam's holding
       register for tests with random ``tready``
   * - ``ndb_cascade_adapt_dpi.c``
     - The distributed adaptation of every chip in ``ndb_cascade_adapt.c``:
       block-diagonal pages, snapshots formed from each chip's lane stimulus
       (``z = 8x`` with the reset equalizer), engine events, planned void
       and tripping snapshots, and each chip's commits, which go live in its
       full-rate model at the index that ``AD_SWAP_INDEX`` takes. A test can
       also run single snapshots, taken or dropped, and read each chip's
       record words and the update record of the last one
   * - ``ndb_cascade_tests.sv``, ``ndb_cascade_tests_adapt.sv``,
       ``ndb_cascade_tests_hops.sv``, ``ndb_cascade_tests_reset.sv``,
       ``ndb_cascade_tests_pages.sv``
     - The tests below

``make -C dv/tb_cascade test`` (part of ``make test``) builds both sizes and
runs the tests of ``dv/tb_cascade/tests.txt``, each on the size named there.
One test runs with ``make -C dv/tb_cascade run TEST=cas_bitexact SIZE=small
SEED=1``, and ``TESTS="cas_roles.small"`` on the ``test`` line runs a subset
and builds only the sizes it needs. The full-size build takes about 17
minutes on two cores and the reduced one about 6. Every chip carries the
protocol checker of the top-level testbench, with ``tuser[6]`` allowed, as
it flags an incomplete beat.

Each chip gets its own lanes. The frame pulse and the lane markers come at
every 512th clock on all chips, as a shared SYSREF gives them. The
scoreboard gives every beam beat of every chip its stream position from the
chip's latency, which it learns at the first beat after the common start.
It checks that no position repeats or goes missing while the chip's stream
is valid, and compares data and ``tuser`` with the chain model. A beat
without ``tuser[6]`` is compared with the whole chain up to that chip, and a
beat with it with the chip's own partial alone. Which beats are incomplete
is then checked on its own, against the set that the specification gives
for each link error. The chain model uses each chip's index, which the test
learns from ``FRAME_INDEX`` after the common start. Hop offsets are checked
against twice the difference of the release clocks, which needs no DUT
reading.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``cas_bitexact``
     - Random firmware weights on every chip, swapped in at one instant, and
       random shifts (the same on every chip). Every beam beat of every chip
       must match the chain model for at least 2,000 beats, none may be
       incomplete, lost or repeated, and every cascade counter must stay
       zero. ``CAS_OFFSET`` must equal the release-clock difference, the lag
       after a first chip the link latency, and a middle chip's extra delay
       must be the same on every hop and at most 4. Hop latencies are random
       from 0 to 16 unless ``+HOP=n`` is given. The first chip must keep the
       standalone latency limit
   * - ``cas_roles``
     - Reset values of the cascade registers, PSLVERR and no change for a
       ``ROLE``, ``CAS_LAG``, ``CAS_APPLY_LEAD`` or ``CAS_TIMEOUT`` write
       outside soft reset, no error for a write of the held value or in soft
       reset, the record timing kept through the soft reset, the record
       counters reading zero after a write, the word after
       ``CAS_FAULT_CNT`` and an absent beam's counter unmapped, and zero
       link outputs for 1,536 clocks in the standalone and last roles
   * - ``cas_first_access``
     - A ``CAS_LAG`` write back to back with the ``CTRL`` write that ends a
       soft reset (rejected), and a read started in the first clock after
       ``rst_n`` is released (reset value). ``CAS_APPLY_LEAD`` and
       ``CAS_TIMEOUT``, written in the soft reset, must read their reset
       values after ``rst_n``
   * - ``cas_link_errors``
     - Hops of 16 clocks. On one hop (the first of two chips, the middle of
       four) a dropped beat, a beat 10 clocks late that takes the slot of a
       later beat, a corrupted index and a cleared frame marker, each on its
       own. Every chip from that hop on must show the exact missing, late,
       index, marker and alignment counts, the incomplete count per beam,
       ``IRQ_STATUS.CAS_LINK_ERR`` and ``irq``, and exactly the incomplete
       beats the specification names (the dropped beat; the late and the
       displaced beat; from the bad index to the next marker; one frame).
       Chips before the hop must stay clean. The link must realign with
       its old offset and lag, and with four chips the last chip's latency
       must meet 128 clocks
   * - ``cas_records``
     - Four chips with every beam frozen and no snapshots. A well-formed
       frozen record put on the first middle chip's ``cas_in_rec`` must
       leave it as one time-out void (``VOID``, ``FROZEN``, ``TIMEOUT``, its
       snapshot index less that hop's ``CAS_OFFSET``) no earlier than
       ``CAS_TIMEOUT.MERGE`` clocks after its last word, time out again at
       every later merge, and come back to the first chip as a void update
       record with its own snapshot index and an apply index at most
       ``2·CAS_APPLY_LEAD`` ahead, words in consecutive clocks and in
       sequence. Then four damaged records (a clock without a word before
       the last word, a ``START`` word before the record is complete, the
       last word out of sequence, a word outside any record) must count 4 in
       ``CAS_REC_DROP_CNT`` and 1 in ``CAS_SEQ_ERR_CNT`` of that chip and go
       no further, while the whole record that follows the second one goes
       through. A well-formed record whose key lies before that one's must
       count once in ``CAS_STALE_CNT`` and go no further. An update record put on the second middle chip's ``ret_in``
       matches no held pass and must reach the first chip with both hops'
       offsets added to its indices
   * - ``cas_soft_reset``
     - A soft reset of the first chip (two chips) or the first middle chip
       (four) for 200 clocks mid-stream. Chips before it stay clean, the
       chips after it see one run of incomplete beats that ends exactly at
       the frame marker where it rejoins, their missing and incomplete counts
       equal that run, and every offset is unchanged
   * - ``cas_late_release``
     - Four reduced chips, chip 2 released 368,640 clocks (1 ms of samples)
       after the others. Both of its hop offsets (about ±737,280) must read
       back exactly, and the chain must then run bit-exact and clean
   * - ``cas_reset``
     - ``rst_n`` of the first chip (two chips) or the first middle chip
       (four) for 100 to 140 clocks mid-stream, then its role and lag set
       again in a soft reset. The next chip must count one index error and
       one alignment, realign on the reset chip's first marker beat (its
       incomplete beats end exactly there and equal its missing count), and
       both hops must read the new offsets of the release clocks
   * - ``cas_bank_swap``
     - Two weight loads, each swapped in at one stream position on every
       chip. The new-bank flags of every chip must sit at exactly those two
       positions, and the beats around them must match the model
   * - ``cas_early``, ``cas_early_short``
     - The hop after the first chip has a latency of 10 clocks and
       ``CAS_LAG`` 16, or of 0 clocks and ``CAS_LAG`` 6, where the on-time
       window reaches below zero. Either way a beat waits 6 clocks for the
       adder. One beat's index is moved 2 beats on, which puts it at lag
       ``CAS_LAG − 8``, one below the window, and in a second case 14 beats
       on. Each must count one index error and unalign the link at once, so
       that every local beat from that one to the next marker is incomplete,
       with the counts and ``irq`` of the index error of
       ``cas_link_errors``. A check at the adder would come 6 clocks late
       and keep the beats that arrive meanwhile. Then
       the sender's index base moves 2 beats on from a marker beat. That beat
       is early, so the link unaligns and pairs it again in the same clock at
       the old lag: one index error and one alignment, no beat missing or
       incomplete, ``CAS_OFFSET`` 4 higher and ``CAS_STATUS.LAG`` unchanged,
       and the other chips clean
   * - ``cas_backpressure``
     - Random ``tready`` on every chip, high in 40% to 90% of the clocks.
       Each beam's holding register is modelled as the Beam outputs section
       gives it for a standalone chip, so ``tvalid`` must match the model in
       every clock, every accepted beat must match the chain model at the
       stream position the model gives, and ``BEAM_DROP_CNT``,
       ``IRQ_STATUS.BEAM_DROP`` and ``irq`` must be exact. The links must
       stay clean, as backpressure does not reach them
   * - ``cas_soft_reset_inputs``
     - Chip 1 in soft reset twice. Every link output bit must be zero from
       the clock after ``S`` to the last clock of the soft reset. A soft
       reset ends with the ``CTRL`` write that completes in clock ``E``, so
       its last clock is ``E − 1``, as ``S`` is its first. One ``START``
       word is put on ``cas_in_rec`` and ``ret_in`` in clock ``E − 1`` the
       first time and in ``E`` the second, and a whole record follows from
       ``E + 6`` with sequence numbers that skip three after that word, all
       before the rejoin point. The word in ``E − 1`` must leave no trace,
       while the word in ``E`` meets the sequence check, so the record
       counts one error on each link the second time only. Every ``START``
       word from ``E`` on must count one record in ``CAS_REC_DROP_CNT``, and
       nothing may be merged or sent. After the second rejoin point a frozen
       record on ``cas_in_rec`` must be taken and come back to the first
       chip as a void update, and a middle chip must send its time-out void
       numbered from 0. A middle chip must also count and drop an update
       record on ``ret_in`` about 40 clocks after the rejoin point, inside
       the 256-clock discard, and forward one that comes after the discard with
       ``CAS_OFFSET`` added to its indices. A last chip drops return words
       by its role and the specification gives no count for that, so the
       words on its ``ret_in`` carry no ``START`` and meet only the sequence
       check
   * - ``cas_first_ret_seq``
     - Return-link words with one out of sequence and the same words on
       ``cas_in_rec`` at the first chip. It must count one
       ``CAS_RET_SEQ_ERR_CNT`` with ``IRQ_STATUS.CAS_LINK_ERR`` and ``irq``,
       nothing for ``cas_in_rec``, which a first chip ignores, and keep
       ``ret_out`` zero. The rule is one constant in
       ``ndb_cascade_tb_pkg.sv`` (``FirstCountsRetSeqErr``)
   * - ``cas_saturation``
     - Full-scale weights at shifts of 0 to 4, so that link samples, the
       middle chips' ``sat24`` and the beam outputs saturate in most beats.
       Every beat of every chip must match the chain model
   * - ``cas_pairing_range``
     - The hop after the first chip at a latency of 128 clocks, then 127,
       with ``CAS_LAG`` 127. At 128 the marker beat finds no local marker
       beat in the 127 clocks before, so ``CAS_STATUS`` must stay zero and
       nothing must count. At 127 the link must align with ``LAG`` 127 and
       one ``CAS_ALIGN_CNT``
   * - ``cas_missing_after_align``
     - A cleared frame marker on the middle hop of four chips (the hop of
       two) leaves the link unaligned for one frame, and beats dropped 1 and
       40 beats after the marker beat that aligns it again must each count
       as missing, because the instant of that marker beat starts the count.
       Every chip from that hop on must show the exact missing, marker and
       alignment counts, the frame of incomplete beats and the two dropped
       ones, and ``irq``
   * - ``cas_ret_forward_align``
     - Four chips. Chip 1 loses one frame marker on its partial-sum link
       (clock ``L``), so the link stays unaligned until the next marker beat
       aligns it in clock ``X``, one frame later. An update record put on
       its ``ret_in`` with its first word in ``X − 5`` to ``X + 4``, and in
       ``L − 4``, ``L − 3``, ``L − 1``, ``L`` and ``L + 1``, must be
       forwarded word by word: every word that arrives in a clock in which
       the link is aligned (``X`` counted, as the marker beat aligns it in
       its clock of arrival) leaves on ``ret_out`` one clock later with the
       offset added to words 1 and 2, and no other word leaves. The beat
       that loses the marker is sorted on an aligned link and leaves it
       unaligned for the next beat, so ``L`` counts as aligned too: the
       record from ``L − 4`` must go up whole and the one from ``L`` with
       its first word only. Chip
       1 must count one ``CAS_REC_DROP_CNT`` for each record it could not
       forward whole and no sequence error, and chip 0 one for a broken
       record that is the head of one (at least one for a tail). Frozen
       contribution records on its ``cas_in_rec`` from ``X − 9``, ``X − 1``,
       ``X``, ``X + 2``, ``X + 4``, ``L − 3`` and ``L + 1`` follow the same
       rule: one whose words all arrive aligned must be taken and leave as a
       time-out void, and one with a word that arrives unaligned must go no
       further and count (exactly one when every word arrives unaligned)
   * - ``cas_link_rst_async``
     - ``rst_n`` of chip 1 of four asserted 1/4, 1/2 (4 ps before the falling
       edge, at which the link models sample) and 3/4 of a clock period after
       a rising edge, while a beat, a time-out void on ``cas_out_rec`` and a
       forwarded update record on ``ret_out`` are on its link outputs. Every
       link output bit must keep its value from the edge before the assertion
       to the next edge, change only at rising edges after it, and be zero
       after the third rising edge from the assertion and every edge after
       (``ResetZeroEdge`` in ``ndb_cascade_tests_hops.sv``). The next chip
       must then count and flag as ``cas_reset`` gives it, and every beat it
       takes complete must match the chain model. The three cases run again
       with the assertion in the clock in which a frame-marked beat is on
       ``cas_out``. In all six the return link of the chip before is checked
       too: chip 0 must take at most three words of the cut update record
       (the one on the edge before the assertion and two more), none from the
       third edge on until the rejoin, and count at least one discarded
       record. After the rejoin an update record put on chip 1's ``ret_in``
       must reach chip 0 whole, one clock later, with chip 1's new
       ``CAS_OFFSET`` added, and chip 0 must count no sequence error
   * - ``cas_snap_drop_first``
     - Chip 0 in the first role with every beam adapting, the other chips
       standalone. The testbench stands in for the chips after it with the
       chained model (its chip 1, offset zero), decides on every record that
       chip 0 sends and returns the update record 96 to 136 clocks after the
       decision, with ``A`` 200 clocks after it and ``CAS_TIMEOUT.HOLD``
       400, so that snapshots every 64 and then 110 clocks find both
       buffers owned. Every snapshot of the schedule must give one record per
       beam in key order, a dropped record with every field but ``BEAM``,
       ``VOID`` and ``SNAP_INDEX`` zero, or a pass record equal word for
       word to the model's, ``APPLIED`` included. The model takes or drops
       each snapshot as the records say. A ``CMD.REALIGN`` at the longer
       interval puts snapshots on invalid beats, which must be dropped.
       ``SNAP_DROP_CNT`` must equal the dropped snapshots, and the record
       counters, ``AD_*`` counters, ``AD_SWAP_INDEX`` and the active bank
       must match the model. It runs on the small build (one beam) and on
       the full build (four beams, ``L = 63``), where the records of a
       snapshot must also come in beam order and every beam of a snapshot
       must agree on taken or dropped
   * - ``cas_rst_phase``
     - Four small chips adapt as in ``cas_adapt_reset``, with the snapshots
       64 clocks after each frame start, so that every update is applied
       before the next frame start. ``rst_n`` of chip 0, chip 1 and chip 3 is
       asserted in turn 1 ps before the rising edge that ends each of the 32
       clocks from the one in which a frame-marked lane word is taken, and
       in the first 16 of them also at 1/4, 1/2 (4 ps before the falling
       edge) or 3/4 of the period. Chips 1 and 3 are swept again over the 16
       clocks from a marked beat on their ``cas_in``. Six more cases per chip
       assert ``rst_n`` with records in flight: after word 3 of a
       contribution record (on ``cas_out_rec`` of chip 0, ``cas_in_rec`` of
       the others), after word 2 of an update record on ``ret_in`` (word 1
       on ``ret_out`` of the last chip), one or two clocks after the last
       word of a contribution record reaches a merge, and on chip 0 two or
       three clocks before its own record leaves. Each case asserts ``rst_n``
       1/4 of a period or 1 ps before an edge, 194 cases in all. The chip
       then rejoins as in ``cas_adapt_reset``. Every beam must trip on every
       chip, with a new guard commit on each chip but the reset one,
       ``CAS_FAULT_CNT`` one per beam on the last chip and
       ``CAS_DISAGREE_CNT`` zero everywhere. Each chip after the reset one
       must flag one run of incomplete beats ending at the rejoin, with
       ``CAS_MISSING_CNT`` and ``CAS_INCOMPLETE_CNT`` equal to it, and the
       next chip must count one index error and one alignment. The next chip
       must count a merge time-out, and each chip before the reset one a hold
       time-out, for every snapshot that fell while it was away. Every beat
       of every chip is checked against the chain model throughout. After a
       common thaw and one snapshot the ``AD_*`` counters must match the
       model and the record counters stay zero. The engine counters of chip
       and model are cleared before each case, so a case that fails does not
       fail the ones after it. ``+RST_FIRST`` and ``+RST_LAST`` run part of the
       list, and each case is logged with its number
   * - ``cas_rst_pair``
     - The chain of ``cas_rst_phase``, with ``rst_n`` of a middle chip and
       then of the chip after it, for chips 1 and 2 and for chips 2 and 3.
       The first assertion falls in the first 24 clocks after a frame-marked
       lane word, and the second 0 to 4 clocks after it, 0 to 4 clocks after
       the first chip's last link words reach the second (hop latency plus
       three edges), 12 clocks after that, and 40 and 200 clocks after it.
       The two assertions fall at 1/4, 1/2 (4 ps before the falling edge),
       3/4 of the period or 1 ps before an edge. The releases come in
       either order 30 clocks apart or in one clock, and in five more cases
       the later chip gets a pulse of 1 to 3 clocks. One case per pair
       asserts ``rst_n`` after word 3 of a contribution record on the first
       chip's ``cas_in_rec`` and one two clocks after a record's last word
       reached its merge, 40 cases in all. Every link output bit of both
       chips must keep its value from the edge before the assertion to the
       next edge, change only at rising edges, and be zero from the third
       edge after the assertion (the fourth for an assertion 10 ps or less
       before an edge) until the chip's soft reset ends. ``START`` words put
       on the later chip's ``cas_in_rec`` every fourth clock while it is in
       ``rst_n`` and in the three clocks after its release must leave no
       trace: after the releases both chips must read ``CAS_CTRL``,
       ``CAS_LAG``, ``CAS_STATUS``, ``CAS_OFFSET`` and every cascade counter
       as zero, with no cascade interrupt. Firmware then sets both roles in
       a soft reset and the chips rejoin together or one frame apart in
       either order. Each must put out its first beam beat at its rejoin.
       The earlier chip must align once with nothing incomplete or missing.
       The later chip must align once, flag exactly the beats from its
       rejoin to the earlier chip's rejoin as incomplete with no missing
       beat, and before its ``rst_n`` one run from the first reset to its
       last beat out. The chip after the pair must count one index error,
       one alignment, and one run of missing and incomplete beats from the
       first reset to the later rejoin, with ``CAS_LINK_ERR``. The last
       chip must flag no beat from the later rejoin on, and a last chip that
       ran through must have scored every stream position once. Trips, fault
       and disagreement counts, time-outs and the thaw are checked as in
       ``cas_rst_phase``, and every chip must be clean on the links after
       the thaw. ``+PAIR_FIRST`` and ``+PAIR_LAST`` run part of the list
   * - ``cas_page_lock_queued``
     - Chip 0 in the first role with the chips after it played as in
       ``cas_snap_drop_first``, but with ``A`` 400 clocks after each decision
       (a last chip with ``CAS_APPLY_LEAD`` 400), ``CAS_TIMEOUT.HOLD`` 700 and
       ``MERGE`` 112. Pages 0 and 1 of beam 0 are written while it is frozen
       after ``rst_n``, and the beam is thawed with clear-wa on page 0.
       Snapshots come every 64 clocks, so the passes wait for their updates
       and the snapshots behind them are dropped and wait in the snapshot
       former. In each of five cases an ``IMM_EVENT`` E1 with ``PAGE = 1``
       goes with one dropped snapshot and an ``IMM_EVENT`` E2 with
       ``PAGE = 0`` with a later one, and ``c1`` and ``c2`` are the clocks in
       which their samples are at the ingest output. ``PAGE_CMD`` writes to
       one word of page 1 follow: the unchanged word planned at ``c1 + 10``,
       ``c1 + 11`` or ``c1 + 12``, a marked word (entry 0 complemented) after
       it, one planned at ``c2 + 11``, 14, 45, 200 or 400, and then one 120
       clocks after each read-back. A write waits for the engine's page reads,
       so the clock in which it completes is logged and decides the rule. Each
       is read back with ``READ = 1`` and undone when taken. Page 1 is locked
       from ``c1 + 8`` until E2 is applied, which is no earlier than the clock
       of the latest ``A`` sent for a pass of a snapshot before E2 and no
       later than the first pass record of a snapshot after it. A write
       completing from ``c1 + 11`` with ``W − 3`` up to that ``A`` must get
       PSLVERR and leave the word. One completing by ``c1 + 10``, or with
       ``W − 3`` at or after that pass record, must be taken and read back
       written. Writes between the two bounds must only agree with their
       read-back. Both snapshots must have been dropped, beam 0 must run on
       page 0 after each case, and the record counters, ``SNAP_DROP_CNT``,
       ``AD_*`` counters and the active bank must match the model
   * - ``cas_page_lock_random``
     - The set-up of ``cas_page_lock_queued`` with both pages of every beam
       written, and a random stream of engine-control events (random
       ``PAGE``, ``RUN`` 0 to 2 and ``CLEAR_WA``, for beam 0 on the small
       build and random beams on the full build) placed through
       ``IMM_EVENT`` or the schedule on random samples, so that some go with
       taken snapshots, most with dropped ones, and up to three of one beam
       are pending at once. Between them come ``PAGE_CMD`` writes and reads
       to random words, leaning towards the pages of events in flight and
       the page in use. ``AD_STATUS`` of the beam is read just before and
       after each write, so each event's apply clock ``a`` is bounded from
       both sides (a read completing in ``R`` shows every event with
       ``a ≤ R − 2``). To make that possible each event is drawn so that the
       page and freeze state it leaves differ from those of every event of
       its beam not yet seen applied, and an event that would change nothing
       visible is never placed. Each write is judged by the lock of its page
       in ``W − 3``: locked when the beam runs on that page, or an event for
       it is pending (from ``c + 8`` through ``a``), free when neither can
       hold, and open when a bound leaves it undecided. A locked write must
       get PSLVERR and leave the word, a free one must be taken. Marked
       writes (entry 0 complemented) are read back with ``READ = 1`` and
       undone, and are issued only once every event's lock has begun, so
       that no lock can start before the undo. Half the events get a plain
       write of the unchanged word to their page timed near ``c + 8`` to
       ``c + 14``, judged by PSLVERR alone. Open writes must only agree with
       their read-back, every ``PAGE_CMD`` read must return the page as
       written, and every event must show applied no earlier than
       ``c + 8``. The run fails unless it has at least 10 writes locked only
       by the page in use, 10 only by one pending event, 4 only by an event
       behind a newer pending event of its beam, 20 free writes, 3 free
       writes by ``c + 10`` and 3 locked ones from ``c + 11`` to ``c + 14``
       near an event, 8 events with a dropped snapshot, 3 with a taken one,
       and two events of one beam pending at once. The record counters,
       ``SNAP_DROP_CNT``, ``AD_*`` counters and the active bank must match
       the model at the end
   * - ``cas_protocol_window``
     - A protocol checker whose inputs only the test drives: ``tvalid``,
       ``pready``, ``awvalid`` or ``rready`` high in clock 1, 2 or 3 after
       the release of ``rst_n`` must each fail it once, and in clock 4 not
       at all. The expected failures are then taken back from the error
       count, and any other error fails the test
   * - ``cas_adapt``
     - Every chip adapts through the real links from a random start: random
       hop latencies, shifts, stimulus, look direction and bank weights.
       Firmware brings the chain up, reads ``CAS_OFFSET``, writes each chip's
       page of the block-diagonal GSC (one look constraint over the array,
       ``L = 15`` small and 31 full) and the engine settings, sets
       ``SNAP_NEXT`` of one instant and ``SNAP_INTERVAL`` 512 on every chip,
       and thaws every beam with clear-wa at one instant. The commit period
       is 2 (small) or ``b + 1`` for beam ``b`` (full). After 40 snapshots
       every beam is frozen at one instant. Every beam beat of every chip
       must match the chain model with each chip's commits live from the
       index ``AD_SWAP_INDEX`` took, the commits of one update must go live
       on the same instant on every chip, and ``AD_STATUS``, ``AD_UPDATE_CNT``,
       ``AD_COMMIT_CNT``, ``AD_TRIP_CNT``, ``AD_SWAP_INDEX`` and the active
       bank must match ``ndb_cascade_adapt`` on every chip. Every record
       counter, ``SNAP_DROP_CNT``, ``LATE_CMD_CNT`` and ``CAS_FAULT`` must
       stay zero and no beat may be incomplete
   * - ``cas_adapt_reset``
     - As ``cas_adapt``, with each later chip's ``CAS_TIMEOUT.MERGE`` 48
       clocks above the one before and ``HOLD`` covering the last. After 10
       snapshots, chip 1 (four chips) or chip 0 (two) goes into soft reset
       for 600 clocks between two snapshots. Every beam must trip on every
       chip with its guard commit live, ``GUARD_TRIP`` and ``TRIPPED`` set,
       ``CAS_FAULT`` and ``irq`` on the last chip, ``CAS_FAULT_CNT`` one per
       beam, ``CAS_MERGE_TIMEOUT_CNT`` of the next chip one per beam and void
       snapshot, ``CAS_HOLD_TIMEOUT_CNT`` of the chip before the same, and
       every other record counter zero. After a common thaw the chain must
       adapt bit-exact again. Then the same chip's ``rst_n``: firmware sets
       its role, lag, engine registers and pages again in a soft reset and
       starts its snapshots on the chain's instants. Its beams are frozen
       and marked, so its records are trip requests and no merge may count
       a disagreement (``CAS_DISAGREE_CNT`` zero). Every beam must trip on
       every chip again (``CAS_FAULT_CNT`` one per beam), with a guard commit on
       every chip but the reset one, whose frozen beams take none. The chain
       must adapt bit-exact after a second common thaw
   * - ``cas_adapt_regs``
     - Reset values of ``CAS_APPLY_LEAD`` (96) and ``CAS_TIMEOUT`` (``MERGE``
       112, ``HOLD`` 224) from the specification and ``ndb_regs.h``, the
       seven record counters and ``IRQ_STATUS.CAS_FAULT`` zero, read-back of
       random values in soft reset, and PSLVERR with no change outside it.
       A trip request put on the last chip's ``cas_in_rec`` times out alone
       at its merge and trips beam 0 on every chip, where it is frozen, so
       no guard commit may be written (``AD_COMMIT_CNT`` zero,
       ``AD_SWAP_INDEX`` all ones) while ``AD_TRIP_CNT`` counts and
       ``TRIPPED`` is set. ``CAS_FAULT_CNT`` and
       ``IRQ_STATUS.CAS_FAULT`` must then be set on the last chip only,
       ``irq`` must follow ``IRQ_ENABLE`` bit 17, a write of zero must leave
       the bit and a write of one clear it. A word outside any record must
       count in ``CAS_REC_DROP_CNT``, and a write must clear each counter
       that counted
   * - ``cas_null``
     - Two full-size chips with the quantized LCMV weights of the
       32-element array (dv/model/ndb_cascade_optimum.c) at shift 20. Tones
       at the user and the two interferer angles at −200, 0 and 200 MHz,
       measured on the last chip's beam 0 over 2,048 samples each. Every null
       must lie at least 50 dB below the main lobe

Until the record path was built, ``cas_records`` sent arbitrary words down
and up the chain and expected every middle chip to forward them unchanged,
with each lost or repeated word counted on every later hop. The record
protocol replaces that rule: a middle chip now takes only whole records,
merges them with its own and sends its own numbering on, and the last chip
decides instead of forwarding. An arbitrary word is therefore counted and
dropped at the first chip that receives it, so the old checks no longer
hold. The test keeps its name and now puts well-formed and damaged records
at a middle chip in a known state (beams frozen, no snapshots, so its own
record FIFO is empty) and checks what leaves it and what it counts.

``cas_soft_reset_inputs`` expected the same forwarding of single words from
the clock after a soft reset. Since a chip now takes whole records only, and
none before its rejoin point, its record-word half checks instead that those
words meet the sequence check and count as discarded records, and that
records are taken again after the rejoin point.

The adaptation tests learn where each commit went live as the top-level
testbench does. A probe in ``ndb_cascade_tb_top.sv`` reads each chip's
``AD_SWAP_INDEX`` flops through their hierarchical name every clock, and
each new value puts that chip's next model commit into its full-rate model
as a bank swap at that index. At the end the ``AD_SWAP_INDEX`` read
through APB must equal the last value the probe saw. The model runs each
snapshot when a swap needs it, so no commit is expected before the
snapshot that makes it. Events, void snapshots and the snapshot that a
reset chip's trip request meets are planned by the test in instants
(twice the stream position), so a chip whose index restarts after
``rst_n`` changes only its own index base.

Results
~~~~~~~

``make -C dv/tb_cascade test`` passed all 14 tests (15 runs, as the list then
had ``cas_bitexact`` twice) on the cascade RTL before its Verible formatting.
All 14 were then run again one by one on the formatted RTL and passed, with
the same figures. Figures from the logs:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Measured
     - Limit
   * - Latency, last of four chips, 16-clock hops (``cas_link_errors``, small)
     - 81 clocks
     - 128
   * - Latency, last of two chips, 16-clock hop (``cas_link_errors``, full)
     - 41 clocks
     - 
   * - Latency, first chip (standalone path)
     - 20 clocks
     - 48
   * - Lag after a first chip
     - equal to the link latency on every hop
     - 
   * - Middle chip's delay past ``CAS_LAG`` (``M``)
     - 4 clocks on every hop
     - 4
   * - Worst null, two full-size chips (``cas_null``)
     - 78.2 dB
     - 50 dB
   * - Beats checked per chip and test
     - 1,300 to 4,950
     - 

With this revision's tests, the 17 tests of the small build passed in one
run of ``make -C dv/tb_cascade test`` with the small tests selected, and
``cas_missing_after_align``, added after it, passed on its own. The nine
full-size tests passed in one run too, on a build made before
``cas_pairing_range`` and ``cas_missing_after_align`` were added, which run
on the small build only. The full-size build took 74 minutes on two cores of
the loaded machine (1,765 s of CPU time), and the nine tests 29 s.

In ``cas_backpressure`` the four small chips dropped 447 to 750 beats each
and the two full-size chips 1,333 and 1,830 on beam 0, all matching the
holding register model and ``BEAM_DROP_CNT``.
In ``cas_saturation`` 94% to 100% of the beats of every chip were saturated.
``cas_early_short`` put its early beat at lag −2 with ``CAS_LAG`` 6, and
``cas_early`` at lag 8 with ``CAS_LAG`` 16.

The nulls were measured at 3 frequencies only, against 33 in the study, so
they lie above the study's worst figures for 32 elements. Every test runs one
seed, and the reduced tests share the hop latencies that seed draws (2, 7 and
5 clocks) except ``cas_link_errors`` (16 on every hop) and
``cas_late_release`` (4, 13 and 10).

Results of the adaptation and record tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These were measured on the RTL of commit ``3576295`` (record path, engine
cascade mode, registers, and the checkers that follow the record
protocol), against the specification of the same commit.
``make -C dv/tb_cascade test JOBS=2`` gave 28 passed and 5 failed, every
failure listed in ``dv/tb_cascade/known_fail.txt``. The adaptation tests
were run again on the RTL of commit ``f710a5a``, in which a trip on a beam
that is already frozen writes no guard commit, each with ``make -C
dv/tb_cascade run`` and seed 1. The table gives the latest outcome of each.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Outcome
   * - ``cas_adapt`` (small, full)
     - Passed on ``f710a5a``
   * - ``cas_records``
     - Passed on ``3576295`` and ``515fdbf``, not run on ``f710a5a``
   * - ``cas_adapt_reset`` (small, full)
     - Passed on ``f710a5a``. After ``rst_n`` the reset chip's frozen beams
       trip with no guard commit and its merge counts no disagreement. The
       testbench used to pair the commits of the chips by their count, so
       the guard commit that only the adapting chips write put the pairs one
       commit apart after the trip. It now pairs them by the instant of the
       snapshot whose update made them. The reset chip's marked beams send
       trip requests without a pass, so the model drops that snapshot on
       the reset chip, and the ``TRIP`` counts an update only on the chips
       that held the pass. Both builds pass
   * - ``cas_adapt_regs``
     - Passed on ``f710a5a``. On ``3576295`` the trip of beam 0, frozen on
       every chip, still wrote a guard commit and swapped on every chip
       (``AD_COMMIT_CNT`` 1, ``AD_SWAP_INDEX`` 12,100)
   * - ``cas_soft_reset_inputs`` (small, full)
     - In that run its record-word half still checked the forwarding of
       single words after a soft reset, a rule that the record protocol
       replaced. Rewritten, it passed on its own on the RTL of commit
       ``515fdbf`` (``make -C dv/tb_cascade run
       TEST=cas_soft_reset_inputs`` with ``SIZE=small`` and ``SIZE=full``),
       and ``cas_records`` passed again on the same small build

On the earlier RTL of commit ``93d0825`` the weight bank checker
(``a_commit_owned``) stopped ``cas_adapt_reset`` and ``cas_adapt_regs`` at
the same guard commit, with no error before it. A local build that turned
that checker's assertions off with ``$assertoff`` from a bind file outside
the repository showed the same guard commits as above.

The figures below were measured on ``3576295``. The runs on ``f710a5a``
printed the same values.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure (seed 1)
     - Small (four chips)
     - Full (two chips)
   * - Commits live per beam in ``cas_adapt`` (40 snapshots)
     - 22 (``K = 2``)
     - 43, 22, 15, 11 (``K = 1`` to 4)
   * - Samples from a snapshot to the swap of its commit
     - 444 to 446
     - 420 to 620
   * - Beats checked per chip in ``cas_adapt``
     - 25,232 to 25,263
     - 59,445 and 59,460
   * - Clocks from the soft reset to every beam tripped (``cas_adapt_reset``)
     - 740
     - 824
   * - Void snapshots while the reset chip was away
     - 2
     - 2

The bit-exact check was tried once against a deliberate model error in a
local build on the RTL of commit ``b76f318``: with the model's acquisition
leakage shift at 7 instead of the 6 written to the chips, ``cas_adapt``
(small) failed on one LSB at the beats after the second commit. On the RTL
of commit ``2209288``, before the specification changed the trip of a
frozen beam and with the tests as they then were (a guard commit expected
on every chip), the four new tests of the small build passed with seeds 1 to
4 and ``cas_adapt`` and ``cas_adapt_reset`` of the full build with seeds 1
to 3 (hop latencies from 0 to 16), in the local build with the weight bank
checker off.

Results of the hop tests
~~~~~~~~~~~~~~~~~~~~~~~~

The three tests were run with seed 1 on the small build.
``cas_ret_forward_align`` and ``cas_link_rst_async`` pass.
``cas_snap_drop_first`` passes since dropped snapshots of a cascade role
wait for the engine in a queue: chip 0 sends 90 records, 32 pass records
equal to the model's and a dropped record for every one of the 58 dropped
snapshots, with none missing, and the counters, ``AD_SWAP_INDEX`` and the
active bank match. Before, 17 of the 58 had no record, because the
snapshot former replaced a dropped snapshot that still waited for the
engine with the next one, while the records that were sent matched the
model.

The extended ``cas_ret_forward_align`` and ``cas_link_rst_async`` and the
rejoin task that ``cas_reset`` now shares were run again with seed 1 on the
small build, and all three pass. The word that arrives with the lost
marker was forwarded in both records that put a word there, so the record
from ``L − 4`` went up whole and the one from ``L`` with one word. In each of
the six resets chip 0 took two words of the cut record and counted one
discarded record, and after the rejoin the next update record went up whole
with the new offset. ``cas_snap_drop_first`` on the full build, seed 1,
passes on the RTL with the drop queue: chip 0 sent 360 records (20
snapshots taken, 70 dropped, four beams each) in key and beam order, equal
to the model word for word, none missing, and ``SNAP_DROP_CNT`` (70), the
``AD_*`` counters, ``AD_SWAP_INDEX`` and the active banks match. On the RTL
before the queue, 31 of its 90 snapshot indices had no record on any beam,
while the 236 records that were sent matched the model.

To see that the new checks can fail, a row that ``scripts/mutants.py draw``
gave for ``ndb_cascade_ret.sv`` in a copy of the repository (the offset
subtracted instead of added when a middle chip forwards a return-link word,
a row that is not in the table) was applied to a copy of the RTL under
``build/``, before the drop queue, and the small build run with seed 1.
``cas_link_rst_async`` failed with 12 errors, all of them in the update
records forwarded after the rejoin, and ``cas_ret_forward_align`` with 18.

Before the repairs, ``cas_ret_forward_align`` saw only the words that
arrived from ``X + 3`` on forwarded (none for ``k`` = −5 to −2, word 4 for
−1, words 3 and 4 for 0, all five from 3), and ``cas_link_rst_async`` saw
every link output change at the assertion of ``rst_n``. The snapshot
checker's ``a_desc_not_empty`` stopped ``cas_snap_drop_first`` at the first
dropped snapshot.

``cas_roles``, ``cas_records``, ``cas_reset``, ``cas_adapt``,
``cas_adapt_reset``, ``cas_link_errors`` and ``cas_soft_reset_inputs`` of
the small build passed with the changed link model and adaptation glue.

Results of the reset phase test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The chain model cannot follow a reset inside a snapshot, so
``cas_rst_phase`` tells it what became of the snapshot before the reset. At
the frame phases every update has been applied. A reset during a
contribution record or a merge leaves the snapshot void on every chip, since
the reset chip's record never reaches the next merge whole. A reset of
chip 0 or 1 after word 2 of an update record on its ``ret_in`` takes no more
words, so that chip and those before it miss the update and the chips after
it apply it. For the last chip the test looks for a whole update record at
chip 2, because the specification lets its link outputs run for two more
edges. In the runs at ``362eeba`` below none arrived whole, and the
in-flight update records were real updates with ``COMMIT`` set, so the split
between the chips that applied them and those that did not was tested.

Every run was on the small build with seed 1 (hop latencies 7, 5 and 6).
``make -C dv/tb_cascade run TEST=cas_rst_phase SIZE=small`` runs the test
alone, and ``make -C dv/tb_cascade test TESTS=cas_rst_phase.small`` as in
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Run
     - Revision
     - Result
   * - default options
     - ``362eeba``
     - stops at case 32 (chip 0, ``rst_n`` 1 ps before the rising edge
       that ends clock 16 after the marked lane word), where
       ``a_early_frame`` of ``ndb_cascade_rx_chk`` fails at the second
       rising edge after the assertion
   * - the simulator run on with ``+verilator+error+limit+1000``
     - ``362eeba``
     - ``a_early_frame`` fails in cases 32, 86 (chip 1) and 156 (chip 3),
       at the same clock and offset, and in no other case. All 194 cases
       meet every testbench check. 5 minutes 17 seconds
   * - a version of the test that took the snapshot before a reset at a
       marked beat on ``cas_in`` as void
     - not recorded
     - chips 0, 2 and 3 count one ``AD_UPDATE_CNT`` more than the model
       in each of those cases, so the split is checked
   * - ``make -C dv/tb_cascade test TESTS=cas_rst_phase.small``, with
       ``a_early_frame``, ``a_first_follows`` and ``a_incomplete_role``
       held off while the block reset is asserted and
       ``a_update_received`` keyed on the role of the clock before
     - not recorded
     - passes, 194 of 194 cases, no failed assertion, 5 minutes 32 seconds
   * - the same
     - ``e74d31e``
     - passes, 194 of 194 cases, no failed assertion
   * - the same
     - ``e64ec05``
     - passes, 194 of 194 cases, no failed assertion

Results of the page lock test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows are runs of ``cas_page_lock_queued`` on the build and seeds given.
``make -C dv/tb_cascade run TEST=cas_page_lock_queued SIZE=small SEED=2``
runs one of them.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Build and seeds
     - Revision
     - Result
   * - small, seeds 1 to 6
     - ``362eeba``
     - fails with 16 to 19 errors
   * - full, seed 1
     - ``362eeba``
     - fails with 9 errors
   * - small, seeds 1 to 6
     - ``bc4113f``
     - passes
   * - full, seed 1
     - ``bc4113f``
     - passes
   * - small, seed 1
     - ``e64ec05``
     - passes, 30 snapshots taken and 132 dropped

At ``362eeba`` the write planned after E2 was taken and read back written
while page 1 was still locked, on the small build with seed 1 in every case
(at ``c2 + 45`` in case 0, clock 4203, page 1 locked through at least clock
5058) and in cases 0, 1 and 4 the next write too, and on the full build in
cases 0, 1 and 4 (in case 0 at ``c2 + 104``, clock 136391, page 1 locked
through at least clock 136840). The first marked write after E1 was refused
in every case. At ``bc4113f``, with seed 1 on the small build, the unchanged
word at ``c1 + 10`` was taken and those at ``c1 + 11`` and ``c1 + 12`` were
refused. In case 2 the unchanged word completed only at ``c1 + 21``, behind
the engine's page reads, and was refused.

Results of the reset pair test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cas_rst_pair`` was run with seed 1 on the small build of the RTL of commit
``a2ad004`` (``make -C dv/tb_cascade run TEST=cas_rst_pair SIZE=small``),
hop latencies 7, 5 and 6. All 40 cases passed with no failed assertion and
no error, in 69 seconds. The reset middle chip's link outputs were not zero
after the first edge that followed the assertion and were zero from the
second edge on in every case, the later chip's likewise when it was chip 2,
and chip 3 had nothing on its link outputs at the assertion. Between 14 and 32 ``START`` words reached
the later chip's inputs in each case.

To see that the link watch can fail, a copy of the test in which every link
output had to be zero from the first edge after the assertion was run on
cases 0 to 3. It reported each of the eight assertions, and nothing else.

The test reaches the hold-off of ``a_incomplete_role`` (``ndb_cascade_link_chk``)
through the block reset. As a deliberate test bug on a copy of ``a60e136``,
the checker's disable without ``block_rst_n`` stopped ``cas_rst_pair`` on
chip 2 at 161,159,244 ps with "incomplete beat outside a receiving role"
(``make -C dv/tb_cascade run TEST=cas_rst_pair SIZE=small``).

``cas_page_lock_random`` passed on the small build for seeds 1 to 6 (``make
-C dv/tb_cascade run TEST=cas_page_lock_random SIZE=small SEED=n``). With
seed 1 it made 365 writes: 302 locked (41 by the page in use alone, 40 by
one pending event, 99 by an event behind a newer pending event of the same
beam and 122 for several reasons), 59 free and 4 open, with 86 events, 56 of
them with a dropped snapshot and 27 with a taken one, and up to three
pending at once. The other seeds gave similar counts. On the full build it
passed for seeds 1 and 2 in about 35 seconds each. With seed 1 it made 239
writes: 161 locked (42 by the page in use alone, 81 by one pending event, 16
by an event behind a newer one and 22 for several reasons), 76 free and 2
open, with 85 events, 81 of them with a dropped snapshot and only 4 with a
taken one. To see that
the test can fail, we built it against the RTL of commit ``362eeba``, from
before every pending event locked its own page. There it failed on three
writes for seed 1 (6 errors) and three for seed 2 (4 errors), every one a
write taken while its page was locked only by an event behind a newer
pending one.

Open points of these tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

* The exact beat at which a soft reset or ``rst_n`` of one chip starts the
  incomplete run on the next is not given by the specification, so the tests
  accept any start within 64 beats before the reset.
* A sender whose index jumps while the link stays aligned, a beat on time
  at a lag below zero (which needs an index moved on by fewer than 8 beats
  with ``CAS_LAG`` below 7), and a ``CAS_LAG`` outside the window at the
  common start are not tested.
* The clock in which a soft reset ends is read from the specification as
  the clock ``E`` in which the ``CTRL`` write that clears ``SOFT_RESET``
  completes, in the same way as ``S`` for its start, so its last clock is
  ``E − 1``. The specification does not name ``E`` in so many words.
* A link input in the third clock after the release of ``rst_n`` (the
  synchronizer's two clocks take nothing from the links, the reset stage's
  clock is not named) is not tested.
* The backpressure test runs random ``tready`` only, without the long runs
  and held-low beams of the top-level ``backpressure`` test.
* ``wa`` cannot be read through APB, so the adaptation tests see it
  through the commits only. Beam 0 of the full build commits every pass,
  so there every ``wa`` that a pass starts with is checked through ``w``,
  to the rounding of the commit.
* After ``rst_n`` of one chip, ``cas_adapt_reset`` checks the disagreement
  and fault counts only. The model stands in for the reset chip's trip
  requests with frozen records, which trip the beam in the same way. The merge and hold time-outs then depend on where
  the reset chip's first snapshot falls against its rejoin, which the
  model does not follow.
* ``cas_rst_phase`` counts its clocks from the marked lane word and from
  the marked beat on ``cas_in``. Where the beat is inside the combiner is
  not visible at the ports, so the sweep runs over 32 clocks, beyond the
  20 clocks from lane to beam output of chip 0. For the merge and hold
  time-outs it checks a lower bound only (one per beam and snapshot that
  fell while the chip was away), for the reason given for
  ``cas_adapt_reset``, and it does not check the reset chip's own record
  counters after the rejoin. It runs on the small build with seed 1 only.
* ``cas_rst_pair`` can see a word that a chip takes from its links in
  ``rst_n`` or in the synchronizer's two clocks after it only where the
  word leaves a trace in a register, a count or a later record. A chip is
  standalone after ``rst_n``, so a word taken there and cleared with the
  rest of the cascade state shows at no port. Its ``START`` words go on the
  later chip's ``cas_in_rec``, and on its ``ret_in`` only when it is the
  last chip, because the running chip after a middle chip drives that port.
* When the later chip of ``cas_rst_pair`` is the last chip, its link
  outputs carried nothing at the assertion in every case, because a last
  chip drives only ``ret_out`` and no update record was leaving then. The
  zero rule is met there on an idle port. ``cas_rst_pair`` allows the
  fourth edge for an assertion 10 ps or less before an edge, as the
  specification does for the setup window of the first edge, whose width
  it does not give. The later chip's incomplete beats before its own
  ``rst_n`` are checked against the testbench's flags only, since
  ``rst_n`` clears the counters that counted them. It runs on the small
  build with seed 1 only, with one set of hop latencies.
* ``cas_adapt_regs`` clears by write only the counters that it makes count
  (``CAS_FAULT_CNT``, ``CAS_MERGE_TIMEOUT_CNT``, ``CAS_REC_DROP_CNT``), and
  ``CAS_STALE_CNT``, ``CAS_DISAGREE_CNT``, ``CAS_LATE_UPDATE_CNT`` and
  ``CAS_HOLD_TIMEOUT_CNT`` only when they read zero.
* ``AD_STATUS.ACQUIRING`` is compared on the last chip only, because the
  specification gives the acquisition count to the last chip alone.
* ``cas_ret_forward_align`` takes the clock of the lost marker as aligned,
  from the specification's rule that the beat that costs the alignment
  leaves the link unaligned for the next beat. For a broken record that a
  chip receives as a tail only it requires at least one count, because the
  specification does not say whether words of no open record count once or
  each. ``cas_link_rst_async`` expects the next chip to count as in
  ``cas_reset``, so outputs that repeated a valid beat in the clocks before
  they fall to zero would fail it as late beats. On the chip before, it
  checks only a lower bound of the discarded records and no sequence count
  for the cut record, because the specification does not say what the two
  edges before the outputs fall to zero carry.
* ``cas_snap_drop_first`` takes from the records which snapshots the chip
  dropped, because the specification does not give the clock in which a
  snapshot buffer is freed. It checks that every snapshot of the schedule
  has its record, that those on invalid beats are dropped, that at least
  one snapshot is dropped and two are taken, and that ``SNAP_DROP_CNT``
  counts every snapshot not taken. The chips after the first are played by
  the model, and the beam outputs are not scored in that test.
* A late update record, a hold time-out in fault-free operation and a
  stale record are not provoked at the top level, and a dropped snapshot
  only on a first chip (``cas_snap_drop_first``). A middle or last chip
  that drops snapshots is not tested, because its own record must meet a
  partner of the same kind and the specification does not fix which
  snapshots a chip drops for want of a buffer, so a testbench that plays
  the chips around it cannot send the matching partner. Lockstep chips
  are expected to drop the same snapshots, but no test has shown it. The
  model's ``disagreement_trip`` and ``void_updates`` cover them in the
  model alone.

* ``cas_page_lock_random`` bounds each apply clock by ``AD_STATUS`` reads,
  which take at least three clocks, so a write whose ``W − 3`` falls between
  the two reads around an apply is open and checked only against its
  read-back. For the same reason it does not decide whether the old page
  still counts as in use in the apply clock itself. Events that would leave
  ``AD_STATUS`` as it is (``RUN = 0`` on the page in use, or a state that an
  earlier unapplied event of the beam also leaves) are never placed, so the
  lock of a frozen beam's own page by such an event is not tested. Marked
  writes start only once every event's lock has begun, so writes near
  ``c + 8`` carry the unchanged word and are judged by PSLVERR alone. Only
  a first chip is tested, a soft reset that clears pending events is not,
  and a second event of a beam is placed only after the first has left its
  slot.
* ``cas_page_lock_queued`` does not know the clock in which the engine
  applies E1 or E2, because the specification gives only the order. It
  checks the writes that fall before the latest apply clock of an earlier
  pass and after the first pass behind E2, and for those in between only
  that PSLVERR and the read-back agree. Only beam 0 and page 1 are
  exercised, and a marked word differs from the page in entry 0 only.

Model of the distributed adaptation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model of the distributed adaptation is checked on its own by
``cascade_adapt_test`` in ``make -C dv/model test`` (part of ``make
test``), and drives the adaptation tests of the cascade testbench above. The model and its tests were written from the Multi-chip
cascade section of the specification, Distributed adaptation arithmetic
included. They take the record protocol's timing (apply index, time-outs,
sequence numbers) as given and inject its outcomes: a drop, a merge
time-out or a late update record on a chosen chip, and a wrong snapshot
index.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Part
     - What it does
   * - ``ndb_cascade_adapt.c``
     - One to four chips, each with its own pages, ``wa_c``, held pass,
       applied count and banks. Per snapshot and beam it forms every chip's
       contribution record, the merges down the chain, the last chip's
       decision and the write-back on every chip, and queues each chip's
       updates and commits in the format of the engine model. The pass
       steps (projection, error, power, the tail from ``p`` to ``h``, the
       ``wa`` step, the guard, the countdown and the commit) are the
       functions of ``ndb_engine_model.c``, called, not copied. A ``TRIP``
       counts an update, reported with ``wa = 0``, only on a chip whose held
       pass it discards. Record payloads pack to and from their words
   * - ``ndb_cascade_scene.c``
     - The whole array of 16 elements per chip: wideband plane waves, each
       snapshot entry sampled at its exact delay from fresh root-raised-cosine
       symbols (16-QAM or Gaussian), white noise, 12-bit samples at 12 dB
       backoff taken as calibrated (``z = 8x``). Exact covariances from the
       raised-cosine autocorrelation, look and derivative constraints of the
       whole array, the block-diagonal basis (whole-array ``wd``, and per
       chip the blocking matrix of its own rows of ``C``), the whole-array
       LCMV and block-diagonal GSC optima, SINR and the SINR bound
   * - ``check_optimum.py``
     - Also checks the whole-array optimum of two and four chips with SciPy:
       covariances by Gauss-Legendre quadrature of the source spectra, the
       LCMV weights, the block-diagonal GSC weights from SciPy's null spaces,
       both SINRs and the bound from the generalized eigenproblem

Splitting the pass steps out of ``ndb_engine_model.c`` left its results
unchanged. A one-off program outside the suite ran 14,785 records over
random pages, settings, events, soft resets and guard trips through the
model before and after the split and gave the same digest, and
``make -C dv/engine_tb test JOBS=2`` then gave 15 passed and 1 failed
(``uc1_multiuser``, listed).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``standalone_equivalence``
     - One chip in the last role against ``ndb_engine_model`` on the same
       random pages, settings, snapshots, freezes, thaws, page selections
       and clear-wa, with snapshots dropped on the chip (none on the
       engine). Every update's ``wa`` and pass values, every commit, the
       status and counts must be equal, and the guard operand must be the
       norm of the ``wa`` the engine's pass started with. The guard is off
       and every commit must swap (the two deliberate differences), and the
       test must reach drops, frozen voids, leakage and a saturated ``e``
   * - ``guard_one_update_later``
     - The engine with a low ``AD_GUARD`` trips on some update. One chip
       with the same limit must match the engine without a limit up to that
       update and trip on the next, on the same norm, with ``wa = 0``, the
       guard commit ``w = wd``, freeze and ``TRIPPED``
   * - ``guard_summed_norm``
     - Two chips, each loaded with a ``wa`` of 0.6 of the limit: the summed
       norm trips every chip, each guard commit equal to its own page's
       ``wd``. At 0.45 each, no chip trips
   * - ``void_updates``
     - Four chips. A snapshot dropped on every chip leaves each chip as a
       twin model that never saw it. A merge time-out on the third chip
       leaves beam 1 unchanged on every chip and is no fault, and a beam
       frozen on every chip sends voids, makes no records and keeps its
       state. Then no trips, and the applied counts agree
   * - ``disagreement_trip``
     - Three chips. A drop on the middle chip alone, a late update record
       on the first chip (it must trip at the next record, not at once), a
       freeze on the last chip alone and a wrong snapshot index from the
       first chip (found by the middle chip and carried in ``FAULT``) each
       trip the beam on every chip, with ``wa = 0``, applied count 0, one
       guard commit of ``wd_c`` per chip, freeze and a cascade fault on the
       last chip. A common thaw then runs every beam again
   * - ``record_words``
     - 20,000 random records packed and unpacked, merged sums against sums
       formed in the test, and both examples of Distributed adaptation
       arithmetic
   * - ``merged_sums``
     - Four chips with random pages, snapshots and ``wa``: the last chip's
       ``e`` within one half LSB per chip of the whole array's error formed
       in double precision in the test, and ``q`` and the norm exact
   * - ``uc1_converge_2_chips``, ``uc1_converge_4_chips``
     - Use case 1 over the whole array (the scenario of the engine tests,
       with the constraints taken over the whole array and ``M = 8`` per
       chip, ``L = 56`` on each chip), four beams from their own random
       starts (each ``wa`` component uniform in ±0.25, loaded into the
       model), the engine settings of that scenario. A beam counts as
       converged as in the engine tests, against the higher of the
       whole-array LCMV and the block-diagonal GSC optimum. The run stops
       when every beam has held for 1,024 updates, or after 4,096
   * - ``uc1_converge_4_chips_more_starts``
     - The four-chip test with two more draws of the random starts.
       Listed in ``dv/model/known_fail.txt``

Figures of ``make -C dv/model test``:

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - Two chips
     - Four chips
     - Limit
   * - Whole-array LCMV SINR
     - 18.85 dB
     - 21.15 dB
     - 
   * - Block-diagonal GSC SINR (the target)
     - 18.86 dB
     - 21.78 dB
     - 
   * - SINR bound
     - 25.90 dB
     - 28.95 dB
     - 
   * - Update from which every beam stayed within 3 dB
     - 1,928 to 2,224
     - 3,952 to 3,984
     - 4,096
   * - SINR of the last commit
     - 16.14 to 16.45 dB
     - 18.84 to 19.15 dB
     - 
   * - SciPy against the model, SINRs and bound
     - within 8·10^-12 dB
     - within 6·10^-12 dB
     - 0.01 dB

On four chips the beams settle 2.6 to 3.1 dB below the block-diagonal
optimum, so the 3 dB line is met late and not for every random start. In each
of the two further draws one beam ends short, by 0.13 and 0.01 dB, which is
the known issue. A double-precision NLMS of beam 0, run outside the suite
with the same pages, start, settings and snapshots, stayed within 0.13 dB of
the model at every 256th update (19.00 against 18.89 dB at update 4,096), so
the shortfall belongs to the algorithm at these settings and not to the
fixed-point or distributed arithmetic. Probes with tracking ``k = 6`` (17.8
to 18.0 dB at update 4,096), ``k = 8`` (17.3 to 18.3 dB) and a 512-update
acquisition (18.77 dB) ended lower.

To see that the tests can fail, seven deliberate test bugs were each applied
to a copy of ``ndb_cascade_adapt.c`` outside the suite, and the named test
failed on every one:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Deliberate test bug in the copy
     - Failing test
   * - Merged ``E`` saturated at 40 bits instead of 28
     - ``record_words``
   * - ``e`` taken from the merged ``E`` without ``sat24``
     - ``standalone_equivalence``
   * - Write-back without the record's leakage
     - ``standalone_equivalence``
   * - Guard on half the summed norm
     - ``guard_summed_norm``
   * - ``APPLIED`` left out of the disagreement check
     - ``disagreement_trip``
   * - A void update that counts as applied
     - ``void_updates``
   * - A time-out void taken as a disagreement
     - ``void_updates``

Open points of the model
~~~~~~~~~~~~~~~~~~~~~~~~

* The model has no soft reset or ``rst_n`` of one chip, and no time. The
  apply index, time-outs and sequence numbers are the protocol's, so their
  outcomes are injected rather than derived.
* ``APPLIED`` is the count modulo 256, so a chip that falls behind by a
  multiple of 256 updates (a soft reset after exactly 256 updates, for
  example) is not seen as disagreeing.
* ``standalone_equivalence`` reaches a saturated ``e`` on one update only.

Record protocol tests
~~~~~~~~~~~~~~~~~~~~~

The record protocol of the distributed adaptation is not in the RTL yet. The
Murphi model (see the formal page, Cascade record protocol) found the cases
below, and each is planned as a test of ``dv/tb_cascade`` with its link
models, which already drop record words on both links. Every one of them is
waiting for the RTL. Expected outcomes come from the Record protocol
subsection of the specification and from the C model of the chain.

.. list-table::
   :header-rows: 1
   :widths: 24 60 16

   * - Test
     - What it checks
     - Status
   * - ``cas_rec_joined_words``
     - Two chips, two contribution records of the first chip sent back to
       back (beams at a small ``L``, so that their passes end less than 8
       clocks apart). The link loses the last word of the first record and
       the first 7 of the second. Both records must be discarded and counted
       in ``CAS_REC_DROP_CNT`` on the second chip, and both keys must end in
       a ``VOID`` or ``TRIP`` update on both chips, never in a pass update.
       Then the same loss starting on a record's first word, which takes one
       whole record and no receiver counter sees. It must end in a trip
       (``CAS_DISAGREE_CNT``) when a later record of the same snapshot
       follows within ``CAS_TIMEOUT.MERGE``, and otherwise in a ``VOID``
       update (``CAS_MERGE_TIMEOUT_CNT``). From the model's
       ``no_burst_rule`` run
     - waiting for the RTL
   * - ``cas_rec_reset_aliased_count``
     - Two chips adapting one beam for exactly 256 updates after a common
       thaw, so that ``APPLIED`` is 0 again, then a soft reset of the first
       chip. Its first records after its rejoin point must be trip requests,
       the beam must trip on both chips with ``CAS_FAULT_CNT`` and
       ``IRQ_STATUS.CAS_FAULT`` on the last chip, and after a common thaw
       both chips must hold ``wa = 0`` and apply the same updates. From the
       model's ``no_rejoin_trip`` run
     - waiting for the RTL
   * - ``cas_rec_trip_clears_count``
     - Three chips. A guard trip whose update record is lost on the return
       hop to the first chip. The next records must disagree on ``FROZEN``,
       the beam must trip again on every chip, and after one common thaw
       ``APPLIED`` must be 0 on every chip and no further trip may follow.
       From the model's ``trip_keeps_count`` run
     - waiting for the RTL
   * - ``cas_rec_merge_timeout_rule``
     - Four reduced chips on 16-clock hops with ``CAS_TIMEOUT.MERGE`` of
       every chip one above the rule of the specification. Fault-free, no
       merge time-out may occur in 200 snapshots. Then an ``rst_n`` of the
       first chip while the others adapt: after its role is set again and it
       rejoins, the disagreement on ``FROZEN`` must trip every beam on every
       chip within three snapshots. From the model's ``short_merge_timeout``
       run, where a shorter setting hid that disagreement for ever
     - waiting for the RTL
   * - ``cas_rec_apply_lead_rule``
     - Two full-size chips on a 16-clock hop, four beams at ``L = 1`` so
       that their passes end a few clocks apart, and a soft reset of the
       first chip so that the last chip's own records pop by time-out in
       quick succession and their update records queue. With
       ``CAS_APPLY_LEAD`` and ``CAS_TIMEOUT.HOLD`` at their rules,
       ``CAS_LATE_UPDATE_CNT`` and
       ``CAS_HOLD_TIMEOUT_CNT`` must stay 0, and fault-free every chip must
       start each write-back in the clock of its ``A``. From the model's
       ``short_apply_lead`` and ``short_hold_timeout`` runs
     - waiting for the RTL
   * - ``cas_rec_trip_request_timeout``
     - Two chips, a soft reset of the last chip that ends while the first
       chip's records cannot reach it. The last chip's own trip request pops
       alone by the merge time-out and must still trip the beam on both
       chips. From the model with a bound of two snapshots
     - waiting for the RTL

Open points of the record protocol tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* No test yet joins three update records on the return link with 8 lost
  words. The model did not reach that case with one fault and two beams.
* The rejoin rule that discards return-link words for 256 clocks after an
  ``rst_n`` is not in the model, so it needs a test of its own. The reset
  mark and the clear-wa that removes it are in the model now (see the chain
  testbench below).

Chain testbench of the distributed adaptation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/chain_tb`` checks the distributed adaptation without the rest of
``ndb_top``. Each chip is an ``ndb_engine`` (16 elements, 4 beams) and an
``ndb_cascade_records``, and the testbench plays everything around them: the
snapshot former, the register bus for page writes, the sample index, the
frame pulse and the record links. One build holds four chips, and a test
uses one, two or four of them (the rest stay in ``rst_n``). Expected values
come from the chain model ``ndb_cascade_adapt.c`` over DPI, and the
tests were written from the specification and the module ports, without
reading the RTL bodies. The assertion checkers of the engine and record
units are bound as at the top level.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - What it does
   * - Chips
     - Roles first, middle and last. A chain of one is a chip in the last
       role whose engine takes its own contribution records back as its
       merged records after 1 to 40 clocks, and its decisions back in the
       next clock with ``A = I + 2·CAS_APPLY_LEAD``, the record unit being
       given neither. Each chip
       counts its own index from its own base, 2 per clock. The bases are
       far apart, one chip's low 28 bits wrap during a test and one base is
       negative. ``CAS_OFFSET`` of a chip is the upstream base minus its own,
       ``aligned`` is held high, and a frame-marked beat comes every 512
       clocks on every chip at once. ``CAS_APPLY_LEAD``, ``CAS_TIMEOUT.MERGE``
       and ``HOLD`` have their reset values 96, 112 and 224 unless the
       plusargs ``+MERGE=`` and ``+HOLD=`` say otherwise
   * - Snapshot former
     - Every chip gets its own 64 entries of one array snapshot in the same
       clock. A chip whose two buffers are still owned by its engine drops
       the snapshot and hands its engine a dropped descriptor with the
       snapshot's events. The model gets the same drops as a chip mask, so a
       drop on some chips only shows up as a disagreement there too
   * - Links
     - One record-word link each way per hop, with a latency of 0 to 16
       clocks (16 in the four-chip tests). A rule drops one chosen word of
       the first record of a given kind and beam that crosses a given hop.
       A chip in reset sends and takes nothing
   * - Model
     - The chain model with two additions for these tests: a chip can be
       absent from a snapshot (in reset or not yet rejoined), and
       ``ndb_cascade_adapt_chip_reset`` clears a chip's held passes, ``wa``
       and applied counts and marks its beams, so that each of their records
       is a trip request until a trip (also of a frozen beam) or a clear-wa
       unmarks them. The model tests in ``dv/model`` pass unchanged with
       them
   * - Checks
     - Every write-back's ``wa`` and every commit's 64 weights on every chip
       against the model, and every commit swapping. The commit of one
       model snapshot is written in the same clock on every chip, a commit
       is written in the clock whose index is the ``A`` of its update
       record, and a guard commit at or after it. The last chip's update
       record carries ``A = I + 2·CAS_APPLY_LEAD`` of its decision clock and
       reaches its own engine in the next clock. Every chip takes the same
       fields and the same instant of ``A`` for each key. No commit while
       the shadow is not owned, and ``AD_STATUS`` and the update, commit and
       trip pulses against the model. Record errors, time-outs, late
       updates and hold time-outs are counted per chip and each test says
       which it expects (none in fault-free operation)

Use case 1 is set up as in the model test ``uc1_converge_*`` (same scene
seeds, constraints over the whole array, ``L = 56`` per chip). The random
start is reached through the engines as in the engine tests: page 1 of each
chip holds ``B_c·wa_t`` as word 0, the chain adapts on white noise for 640
updates with ``ACQ_MU = 0``, and the first scenario snapshot switches every
beam to page 0. ``AD_ACQ_LEN`` is then set to the updates made so far plus
128, so the scenario starts with 128 acquisition updates whatever the drops. Snapshots then come every 256 clocks. A commit's update
number is the count of updates its beam had applied before it, so dropped
snapshots do not count, and the run stops once every beam has held within
3 dB for 1,024 updates or has had 4,096 updates (at most 12,000 snapshots).
The SINR is that of the joint beam of the chips' last commits, against the
higher of the whole-array LCMV and the block-diagonal GSC optimum.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``chain1_bitexact``
     - The chain of one (Distributed adaptation arithmetic): random pages,
       settings (guard trips included), loop delays, snapshots (some close
       enough behind to be dropped) and engine-control events, against the
       model's chain of one. A guard trip and a dropped snapshot must occur
   * - ``chain2_uc1``, ``chain4_uc1``
     - Use case 1 on two and four chips at 16-clock hops: every beam within
       3 dB of the optimum within 4,096 updates, every beam updated at least
       once per 400 clocks on every chip, every chip bit-exact
   * - ``chain4_snap64``
     - A snapshot every 64 clocks for 800 snapshots: every drop on all
       chips at once, no merge time-out, no trip, bit-exact
   * - ``chain4_freeze_handover``
     - Three common freezes sent while the beam's last pass waits for its
       update (one with clear-wa). ``AD_STATUS.FROZEN`` may show only after
       the commits of the passes before the freeze, and a common thaw hands
       the beam back
   * - ``chain4_sched_swap``
     - Every pass commits while engine-control events come with snapshots
       and alone between them (freeze, page switch while frozen, thaw,
       clear-wa and page reselect while running), all common. Each commit
       in one clock on every chip
   * - ``chain4_lost_update``
     - A word of a real update record lost on the hop to the first chip: its
       hold time-out, then a disagreement and a cascade-fault trip of the
       beam on every chip, and a common thaw. Then an update lost to the two
       first chips and the following trip record lost to the first: the
       first chip must trip at the next snapshot
   * - ``chain4_leak_switch``
     - Only the last chip's acquisition length and settings count. The
       other chips get random ones, and the switch from ``ACQ_LEAK = 6`` to
       ``TRK_LEAK = 3`` and back after a common clear-wa is bit-exact on
       every chip
   * - ``chain4_guard_trip``
     - A small ``AD_GUARD`` on the last chip (the others' guard 0, unused):
       repeated guard trips, each chip's guard commit in the same clock,
       common thaws
   * - ``chain4_soft_reset``, ``chain4_chip_rst_n``
     - A soft reset of the second chip, or ``rst_n`` of the third, spanning
       one snapshot at 2,048-clock snapshots, with the role set again after
       ``rst_n``. The reset chip takes return words again only after every
       update record of that snapshot has passed it. The merge after it times out, the chips before it give up
       their passes, the reset chip trips every beam on every chip once it
       rejoins, and the chain runs again after a common thaw

``make -C dv/chain_tb test`` builds once, runs each test of ``tests.txt`` by
``+TEST=`` with a watchdog of 5,000,000 clocks (``MAX_CYCLES``), and lists
failures of ``known_fail.txt`` as known issues. ``+DEBUG`` with
``+DEBUG_FROM=`` and ``+DEBUG_TO=`` traces records, ``+DEBUG_WORDS`` the
link words, and ``+MERGE=`` and ``+HOLD=`` change the two time-outs.

Figures of ``make -C dv/chain_tb test``, measured on the engine RTL at
``f710a5a`` and the record path RTL at ``76436c8``, merged as ``6a42794``:

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Figure
     - Two chips
     - Four chips
     - Limit
   * - Target SINR (block-diagonal GSC)
     - 18.86 dB
     - 21.78 dB
     -
   * - Update from which every beam stayed within 3 dB
     - 2,021
     - not reached
     - 4,096
   * - Worst beam's last commit below the target
     - 2.54 dB
     - 4.01 dB
     - 3 dB
   * - Longest gap between updates of a beam
     - 309 clocks
     - 363 clocks
     - 400 clocks
   * - Scenario snapshots offered
     - 3,678
     - 5,810
     -
   * - Snapshots dropped on every chip at once (settling included)
     - 762
     - 1,978
     -
   * - Snapshots dropped on some chips only
     - 0
     - 0
     - 0

Results on the same RTL: ``chain2_uc1``, ``chain4_snap64`` (657 of 800
snapshots dropped, on every chip alike), ``chain4_freeze_handover``,
``chain4_sched_swap``, ``chain4_leak_switch``, ``chain4_guard_trip``,
``chain4_soft_reset`` and ``chain4_chip_rst_n`` pass. ``chain1_bitexact``
was rebuilt later as the chain of one and passes at seed 1 (981 updates and
584 commits against the model, 25 of 360 snapshots dropped, one guard trip).
The other two fail and are listed in ``dv/chain_tb/known_fail.txt``:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What is seen
   * - ``chain4_uc1``
     - Every chip is bit-exact with the model and the update gap is within
       its limit, but from this random start the beams end 3.8 to 4.0 dB
       below the target after 4,096 updates. The model's own four-chip runs
       end 2.6 to 3.1 dB below at these settings (see the model's known
       issue), so the shortfall belongs to the algorithm at the use-case-1
       settings and not to the RTL
   * - ``chain4_lost_update``
     - The first half passes. After the lost trip record the first chip
       runs the beam that the others have frozen, so their frozen records
       come a pass before its pass record and time out alone at the last
       chip, the trip request is stale, and the beam takes only voids. The
       Timing part of Record protocol describes this for a beam frozen on
       some chips, while its Apply part says that the beam trips on every
       chip. The test keeps the trip and passed with ``+MERGE=400
       +HOLD=600`` on the engine at ``17fe334``

The chain model counts an update for a ``TRIP`` only where it discards a
held pass, and ``chain4_soft_reset``, ``chain4_chip_rst_n``,
``chain4_guard_trip``, ``chain4_freeze_handover`` and ``chain4_snap64`` pass
with the repaired engine, whose reset chip counts none for the trips of its
marked or frozen beams.

Earlier RTL failed more of them. Up to the engine at ``8b5c3f5`` a dropped
snapshot's records waited for the beam's pending update and then left one
pass slot apart, so a drop held the engine as long as a pass. The update
gap grew to 486 and 735 clocks, ``chain4_snap64`` dropped 789 of 800
snapshots and never finished, and a frozen chip's records after ``rst_n``
were frozen records instead of trip requests, so ``chain4_chip_rst_n`` saw
no trip. Before that, on the engine at ``1d78b40`` with the record path at
``adadf13``, void records left in bursts and timed out at the last chip in
``chain4_freeze_handover``, ``chain4_sched_swap`` and ``chain4_guard_trip``,
bursts of 21 records in 22 clocks overflowed the first chip in
``chain4_snap64``, and a repeated ``TRIP`` wrote a guard commit into the
shadow of a beam already frozen, which the specification now rules out.
Those runs counted a commit's update number by snapshot and settled for 640
snapshots, and gave update gaps of 309 and 363 clocks.

Open points of the chain testbench:

* On the record path at ``adadf13`` the last chip counted record drops
  together with stale records when a merge timed out (2 and 2, but 11 and
  26 in ``chain4_guard_trip``). This was not checked again on the current
  record path, where those time-outs no longer occur.
* The model's absent chip gives up every held pass of the chips before it.
  That holds only while the reset chip discards the snapshot's update
  records, so the reset tests place the reset to make it so.
* The snapshot former, weight banks and schedule are not in this testbench,
  so a swap is checked as the commit write clock and a commit's swap flag,
  firmware writes to the shadow are not made, and a dropped descriptor
  waits in the testbench for as long as the engine leaves it.
* Chips with different ``AD_CFG.NUM_AUX`` are not tested. Their passes end
  at different times, so the records of one key reach a merge further
  apart.
* ``AD_STATUS.ACQUIRING`` of chips other than the last is not checked.
* The uc1 tests run one random start per chain size.

Record path tests
-----------------

The record unit of the cascade, ``ndb_cascade_records``, has a testbench of
its own in ``dv/records_tb``. It instantiates the unit alone, with the bound
checker ``ndb_cascade_records_chk`` and the checkers of the units it
instantiates, and plays both neighbours and the engine. It drives record
words on ``in_rec`` and ``ret_in_rec``, hands over contribution records,
answers ``merged_valid`` with ``merged_ready`` and, on a last chip, returns a
decision for every merged record it takes. Every stimulus is placed at an
absolute clock, so a test can put a word exactly one clock before or after a
boundary. Inputs change a quarter clock after the falling edge and outputs
are sampled a quarter clock later.

The expected records come from ``dv/model/ndb_cascade_adapt.c`` over DPI:
``ndb_cascade_merge`` for a pair, ``ndb_cascade_timeout`` for a record that
leaves alone, and the pack and unpack functions for every word. The rest is
written in the testbench from the Record words, Record protocol and Reset
and soft reset sections of the interface: the receive rules, the key order,
the hop arithmetic, the nearest apply index and its late flag, the trip
request of a head popped for a partner with another key, and the rejoin
windows. No expected value is read from the unit.

Monitors run in every clock of every test. The words on ``out_rec`` and on a
first or last chip's ``ret_out_rec`` must keep the sender rules (``SEQ`` from
0 after each reset, ``START`` on the first word only, the words of a record in
consecutive clocks). A waiting merged record must stay unchanged until it is
taken. No record word may leave before the rejoin point, and in reset and in
the standalone role every output must be zero. A test then compares the
records seen, in order and field by field, and the number of pulses of each
of the seven counts, which must be zero where the test expects none. A test
fails on any mismatch, on a failed assertion of the bound checkers and at its
cycle limit (``+MAX_CYCLES``, 200,000 clocks by default).

``make -C dv/records_tb test`` builds the unit at ``NumBeam = 4`` with
coverage under ``build/records_tb`` and at ``NumBeam = 2`` without it under
``build/records_tb_nb2``, runs every test of ``dv/records_tb/tests.txt`` on
both and prints PASS or FAIL per test. ``dv/records_tb/known_fail.txt`` works
as for the engine testbench. ``make test`` runs it, and ``make coverage``
merges its data files as the suite ``dv/records_tb``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``first_words``
     - A first chip sends each kind of record as 8 words with the payload of
       the model's packing, its first word 4 clocks after the hand-over, and a
       burst of one record per beam back to back. Words on its partial-sum
       link in are ignored and counted nowhere
   * - ``rx_gap``
     - A clock without a word inside a record discards it, and each later
       word of it counts once more. The own record then times out
   * - ``rx_seq_error``
     - A skipped ``SEQ`` inside a record, a ``START`` out of sequence (the
       record is still taken) and a repeated word, with one ``seq_err`` each
   * - ``rx_early_start``
     - A ``START`` before a record is complete, in and out of sequence. The
       cut record's own partner leaves alone as a trip request
   * - ``rx_stray_words``
     - Words outside any record, one count each, also one that is out of
       sequence (one count in each counter)
   * - ``rx_eight_lost``
     - The 8 lost words of the Record protocol example: the words that arrive
       follow on in ``SEQ``, the gap discards them (4 counts), and both own
       records time out instead of merging into a mixed record
   * - ``rx_return_rules``
     - The same rules on a first chip's return link, with ``ret_seq_err``
   * - ``hop_translate``
     - A last chip subtracts the low 28 bits of the offset from
       ``SNAP_INDEX`` and adds them to ``SNAP_INDEX`` and ``APPLY`` of its
       update records, with keys and apply indices across the 28-bit wrap
   * - ``merge_sums``
     - 16 pass pairs against ``ndb_cascade_merge``, saturation of ``E`` at
       both ends and the three-chip example of the arithmetic (4,217,727)
   * - ``merge_table``
     - Every row of the merge table with all pairs of kinds. The model's
       result is checked against the table first, ``disagree`` counts only
       where the pair itself disagrees, ``fault`` for every trip request
       handed to the engine
   * - ``merge_order``
     - Heads with different keys, upstream or own head earlier, also across
       the 28-bit wrap: the earlier leaves alone as a trip request
   * - ``merge_depth``
     - Both FIFOs filled to 16 records before the partners come, pops at
       most every other clock, and one record more than a FIFO holds (the
       last is discarded and counted)
   * - ``stale_heads``
     - An upstream record alone after reset is not stale. After a time-out,
       its partner and earlier keys are stale, also an own head behind an
       upstream time-out
   * - ``timeout_exact``
     - A record alone leaves in clock ``t + CAS_TIMEOUT.MERGE`` and is offered
       in the next clock, at 50 and at the reset value 512. A partner
       complete 49 clocks after the own record merges, one complete 50 or 51
       clocks after is stale. An upstream record alone times out as well
   * - ``timeout_trip``
     - A waiting trip request, own or upstream, keeps ``FAULT`` and gets
       ``TIMEOUT``. Frozen and dropped records become time-out voids
   * - ``last_decision``
     - Merged records under random ``merged_ready``, ``A = I +
       2·CAS_APPLY_LEAD`` stamped in the decision clock and handed back in the
       next, ``NumBeam`` decisions in consecutive clocks sent back to back,
       leads of 7 and 65,535
   * - ``last_unaligned``
     - While unaligned a last chip counts each upstream record and each own
       update record once, still hands the updates back and still checks
       ``SEQ``
   * - ``last_queue_full``
     - ``NumBeam + 3`` decisions in a row: every one is handed back, at least
       ``NumBeam`` are sent in order and the others are counted
   * - ``last_return_words``
     - A last chip checks the sequence of return words and drops them
   * - ``return_apply``
     - A first chip gives each update record to the engine in the clock
       after its last word, with ``A`` nearest the index of the clock of the
       ``APPLY`` word (cases 2 samples either side of half the 28-bit range
       and across its wrap) and ``update_late`` from ``A − 2`` (on time) to
       ``A`` (late)
   * - ``middle_merge``
     - A middle chip sends merged records, time-out voids and trip requests
       on ``out_rec`` with its own ``SEQ``, the first word 4 clocks after the
       later part
   * - ``middle_return``
     - A middle chip forwards update records word by word one clock later,
       ``SEQ`` and ``START`` unchanged and the offset added to words 1 and 2.
       While unaligned it gives them to the engine, forwards nothing and
       counts each record once
   * - ``middle_seq``
     - Sequence errors on both links of a middle chip in one clock
   * - ``middle_forward_broken``
     - Broken return records are forwarded too, with the counts of the
       receive rules. Discards on both links in one clock count twice
   * - ``random_last``, ``random_middle``
     - 200 keys on a last and on a middle chip, each pair of random kinds
       (every row of the merge table), arrival clocks and damage on the link
       (a gap, a skipped ``SEQ``, a record lost whole or in part, strays
       before it, the own record missing). Slots are longer than a time-out,
       so each key's outcome and counts follow from the rules alone
   * - ``standalone``
     - Every output zero in every clock while records, words, decisions and
       frame marks are driven
   * - ``rejoin_reset``
     - ``rst_n`` in the middle of a record on ``out_rec`` and on ``ret_in``,
       nothing sent before the first frame mark after it, return records discarded up to 255
       clocks after it and taken 257 clocks after it, one count per
       ``START`` word discarded
   * - ``rejoin_soft``
     - The same after a soft reset, and the next record starts at ``SEQ`` 0
   * - ``rejoin_middle``
     - A middle chip's soft reset empties its FIFOs (no time-out follows). A
       frame mark during the soft reset does not count as the rejoin point, a
       record whose ``START`` comes in the rejoin clock is taken and one
       before it is not
   * - ``rejoin_last``
     - A last chip's soft reset drops its queued update records and the key
       of the last pop. After the rejoin the first word is taken as given and
       an earlier key merges
   * - ``rst_role_decision``
     - ``rst_n`` on a last chip around the clock of a decision. In
       ``ndb_top`` the register file resets the role at the first edge and
       the cascade two edges later (doc/architecture.rst, Reset), so the
       test turns the role standalone at an edge and lowers ``rst_n`` after
       the next, one clock before, at and after the decision's edge. The
       update record leaves in the clock after the decision exactly when that
       edge still saw the last role, and no bound checker fires
   * - ``rst_merged_held``
     - ``rst_n`` on a last chip while a merged record waits for the engine.
       As in ``ndb_top``, the test lowers the block reset, turns the role
       standalone at the next edge and lowers the unit's ``rst_n`` after the
       one after. Nothing is taken, no bound checker fires, and a pair after
       the rejoin merges as the model gives

Results
~~~~~~~

On the RTL of commit ``fe0a0b4`` (``ndb_cascade_records`` and its units as of
that commit) ``make -C dv/records_tb test`` passes 30 of the 31 tests at
``NumBeam = 4`` and the same 30 at ``NumBeam = 2``. ``middle_return`` fails
and is listed in ``known_fail.txt``: a middle chip whose partial-sum link is
unaligned gives the two update records it receives to the engine and
forwards nothing, as it should, but counts neither in ``rec_drop``, while the
Hops rule counts every record that cannot cross a hop. Both builds and both
runs of ``make -C dv/records_tb test`` took 18 to 39 seconds with two jobs on
the development machine.

At commit ``8b956f5``, whose RTL and record path testbench are those of
``a2ad004``, ``make -C dv/records_tb test`` passes all 33 tests at
``NumBeam = 4`` and at ``NumBeam = 2``, and ``known_fail.txt`` lists none.

Open points of the record path tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The ``merge_timeout`` pulse is accepted in the clock of the pop or the
  clock after, because the interface gives the clock of the pop and not of
  the count. ``rec_drop`` is compared as a total, since discards in one clock
  may be counted in the clocks that follow.
* ``rec_drop`` is not checked for the return words that a last chip drops,
  nor for ``last_queue_full`` beyond the sum of records sent and counted,
  because the interface does not say when a queued record frees its place.
* The burst of ``first_words`` is checked to leave back to back, which the
  interface states for update records only.
* The random tests keep their keys apart, so they do not mix time-outs with
  pops of other keys. There is no role change in a soft reset and no apply
  index near the wrap of the 64-bit index.

Coverage
--------

The top-level and engine testbenches and the small build of the multi-chip
testbench are built with Verilator line and cover-property counters
(``--coverage-line --coverage-user``, with ``dv/coverage/coverage.vlt``
turning the counters off in the testbench files). In Verilator 5 the line
counters include the branch points, an ``if`` and its ``else`` and both arms
of a ``?:`` in procedural code, while every ``case`` item is a line point.
Each test writes its own data file beside its log (``logs/<test>.dat``), so
parallel runs never share one. ``make coverage`` runs the three suites (each
exactly once when called as ``make test coverage``), merges the data files of
every listed test with ``verilator_coverage`` into ``build/coverage/merged.dat``
and computes the figures with ``dv/coverage/coverage.py``. Of the multi-chip
tests it takes those of the small build (``--suite
dv/tb_cascade:small=build/tb_cascade_small/logs``), so the cascade unit is
counted in its first, middle and last roles, and not only as a standalone
chip. The full-size multi-chip build has no counters, because they would
lengthen its compile, already the longest of the suite, and add little that
the small build does not reach.

Only the shipped RTL counts. Checkers (``rtl/assert``), interfaces
(``rtl/if``), packages (``rtl/pkg`` and every ``*_pkg.sv``), the RAM model and
the testbench files are left out. A source line counts as covered when every
line point that spans it ran at least once. The branch figure counts branch
points. The target is at least 90% of each.

Points that can never be reached are listed with their reasons in
``dv/coverage/exclusions.txt``. An entry names the file and a fragment of code
that must appear on exactly one line, so that entries survive edits that move
lines and a stale entry fails the run. Targets not met and cover points not
hit fail ``make coverage`` unless ``dv/coverage/known_issues.txt`` gives the
reason. The script also fails on a line of a data file that it cannot parse,
on a missing data file (tests listed as known failures are reported and
skipped) and on a cover point of the table above that has no cover property.
It writes ``build/coverage/report.txt``, the unreached points per file in
``missed.txt`` and annotated sources in ``annotate/``.

The cover points of the table above are SVA ``cover property`` statements in
``rtl/assert/ndb_cover.sv``, bound into ``ndb_top`` and named ``c_<point>``.
``make coverage`` reports each one as hit or missed from the counts in the
data files, because ``get_coverage()`` reads 0 under Verilator. They watch the
nets of ``ndb_top`` as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Condition
   * - ``tuser_*_sample0``, ``tuser_*_sample1``
     - An accepted beat on any beam with that ``tuser`` bit set
   * - ``event_even_index``, ``event_odd_index``
     - Any timed event on sample 0 or sample 1 of a beat of the raw stream
   * - ``bank_swaps_sharing_an_index``
     - Two accepted bank-swap pushes with one index, then bank swaps of more
       than one beam on one beat
   * - ``beat_dropped``
     - A drop pulse on any beam
   * - ``beat_held_at_stream_end``
     - The alignment ends while a beam holds a beat that is not accepted
   * - ``beat_held_through_soft_reset``
     - A beat held in the first clock of a soft reset is accepted 16 clocks
       or more later, still unchanged
   * - ``alignment_ended``
     - ``STATUS.ALIGNED`` falls
   * - ``alignment_refused_late_lane``
     - A marker error while the lanes were not aligned in this clock or the
       one before, which is the late lane at the release clock
   * - ``alignment_at_skew_8``
     - An alignment whose taking-part lanes had their last markers 8 clocks
       apart
   * - ``valid_gap_while_aligned``
     - A valid error while aligned
   * - ``auto_realign_on_marker_error``
     - The alignment lost on a marker error
   * - ``access_and_frame_pulse_first_clock_after_rst_n``
     - ``psel`` in the first clock after the synchronized reset is released,
       with a frame pulse in that clock or the four before
   * - ``access_first_clock_after_soft_reset``
     - ``psel`` in the first clock after a soft reset ends
   * - ``timed_mask_set``
     - A timed mask change on the raw stream
   * - ``eq_swap_after_one_element``
     - An equalizer swap after shadow writes to exactly one element since the
       previous swap
   * - ``push_rejected``, ``late_command``
     - The schedule rejects a push, or reports a late command

Verilator 5.052 never counts the ``if`` point of an ``if`` whose body is a
``return``, however often it is taken (a small module with such a function
shows it). The saturating clamps of the adaptation units (``sat24`` and
``sat16`` style functions in ``ndb_adapt_mac``, ``ndb_adapt_step``,
``ndb_adapt_update`` and ``ndb_commit``), ``clz16`` and the zero clamp of
``NUM_AUX`` are written that way. Their points stay in the count and read as
missed, so the branch figure is a lower bound. They are not excluded, because
whether the tests reach them is not known.

.. list-table::
   :header-rows: 1
   :widths: 40 16 20 24

   * - Figure
     - Target
     - Measured
     - Make target
   * - Lines of the shipped RTL reached
     - at least 90%
     - 99.6% (1,721 of 1,728)
     - ``make coverage``
   * - Branch points of the shipped RTL reached
     - at least 90%
     - 98.3% (821 of 835)
     - ``make coverage``
   * - Cover points of the test plan hit
     - all
     - 24 of 24
     - ``make coverage``

These figures come from the steps of ``make coverage`` run one by one on a
machine loaded several times over: ``make test-tb`` (eight long tests ran
out of the 300 s limit and were run again with ``TIMEOUT=5400``, all 43
pass), ``make -C dv/engine_tb test`` (15 pass, and ``uc1_multiuser`` fails
as its known issue but leaves its data file), the 18 small-build tests of
``dv/tb_cascade`` (``cas_missing_after_align`` run on its own after the
other 17) and then ``dv/coverage/coverage.py`` with the arguments of the
make target. With the top-level and engine suites alone the same RTL
gives 97.6% of the lines (1,686 of 1,728) and 95.8% of the branch points (798
of 833). The small multi-chip build reaches every line and branch point of
``rtl/cascade`` and all but one line and one branch point of
``ndb_regs_cascade``.

The small build runs the schedule's loop over beam mask bits past
``NumBeam``, which the full size lacks, so that loop is no longer excluded.
Its ``if`` arm, a bank swap naming a beam that the build lacks, counts as
missed, because no test pushes one on a reduced build.

The counters cost the small multi-chip build 508 s of CPU time against
397 s without them (measured before the new tests were added, which change
little), and its tests about twice their CPU time: the nine tests that
existed before took 100 s without counters and 210 s with them, most of it
``cas_late_release``. The 17 small tests of the first run took 197 s of CPU
time with counters.

The counters are not free. At full size the top-level testbench took 664 s of
CPU time to build with them and 367 s without, and five tests (``uc2_bitexact``,
``sched_swaps``, ``backpressure``, ``cov_block``, ``reset_soft``) ran 1.6 to
3.1 times as long. Both were measured while other jobs loaded the machine
several times over, so the ratios are rough. ``COVERAGE=`` on the make command
line of either testbench builds without counters.

Points that can be reached but that no test reaches, and so count as missed,
are the counters at saturation (``ndb_sat_counter``, 2^32 events), the carry
into the upper half of the sample index (2^31 clocks), a snapshot descriptor
held while the engine is not ready, the acquisition count at saturation, two
engine-control events for one beam composed before the engine applies them
(reached in some runs of the engine testbench and not in others, see the open
points).

Mutants
-------

The mutant table ``dv/mutants.tsv`` holds deliberate test bugs. Each row is a
one-line fault in an RTL file, drawn at random by ``scripts/mutants.py draw``
over the lines of a unit's always blocks and assignments, half of them control
lines. The runner applies a row to a copy of the repository under
``build/mutants/<id>`` and never to the design itself. Each row names the test
that should catch it, as ``DIR:TEST``.

A unit is a folder of ``rtl/``, except for two units that are named lists of
files in the script (``FILE_SETS``), because their files share a folder with a
unit that already had rows:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Files
   * - ``records``
     - the record path in ``rtl/cascade``: ``ndb_cascade_records.sv``,
       ``ndb_cascade_rec_rx.sv``, ``ndb_cascade_rec_tx.sv``,
       ``ndb_cascade_rec_fifo.sv``, ``ndb_cascade_merge.sv`` and
       ``ndb_cascade_ret.sv``
   * - ``adapt_cascade``
     - the engine's cascade mode in ``rtl/adapt``: ``ndb_adapt_contrib.sv``,
       ``ndb_adapt_hold.sv``, ``ndb_adapt_decide.sv`` and
       ``ndb_commit_hold.sv``

The rows of the folder units ``cascade`` and ``adapt`` were drawn before these
two units existed, and a line already in the table is never drawn again.

A row is killed when its test fails on the mutated copy. This includes the
testbench's own cycle watchdog and a failed RTL assertion. A copy that does
not build, or a test that outruns the runner's wall-clock limit (900 s), is
no kill and fails the run. Before any mutant runs, each test must pass on
its unmutated build, otherwise its rows are reported as ``baseline fails``.

Each row also names its build. We run a row on the reduced build
(``NumElem=4 NumBeam=1``) when its test passes unmutated there and kills the
mutant there, and at full size otherwise. Many top-level tests assume four
beams or 16 elements and fail on the reduced build. Some pass there but check
less, so a mutant can survive the reduced build and still be killed at full
size (M015 survives ``saturate_lane`` on the reduced build). The column is
set by hand. To try a row on the reduced build, we set its build to
``reduced``, run it with ``--id``, and set it back to ``full`` if the mutant
survives there. The engine testbench has only its own size, so its rows are
full. In the multi-chip testbench the column picks the line of its
``tests.txt``: ``reduced`` runs the test on the small build (four chips of
``NumElem=4 NumBeam=1``) and ``full`` on the two full-size chips, and the
copy builds only that size.
Every figure in this document is measured at full size, and mutant runs give
no figures.

Every copy builds with ccache. The runner gives Verilator ``--output-groups
0``, so that each generated file is compiled on its own, and takes the
testbench sources from the repository rather than from the copy, because
Verilator writes their absolute paths into the generated code. A mutant then
recompiles only the generated files that its change touched. The multi-chip
copies still take their testbench sources from the copy, so ccache shares
less between them, and each of their builds took about 7 minutes here on two
cores of a machine loaded several times over.

A row whose text is no longer at its line is looked for in the same file. If
it is found exactly once, the row runs there and the table printed at the end
says where it moved, so that the line column can be updated by hand.
Otherwise the row is reported as ``line not found``, which fails the run.
Rows leave the table only when they do not build or their line is gone, and
later draws only add rows.

The last column may waive a surviving row with its reason (at most two rows),
or name the proof under ``formal/`` that shows the mutant equivalent. An
equivalent row is not run, and its proof runs in ``make formal``.

.. list-table::
   :header-rows: 1

   * - Command
     - Rows run
   * - ``make mutants``
     - every row
   * - ``make mutants-ci``
     - the rows of the units listed in ``dv/mutants_ci.txt``, which CI runs
   * - ``python3 scripts/mutants.py run --id M003``
     - one row

The runner prints one line per row (id, unit, test, build, result, time and a
note) and the count of rows with each result. It exits non-zero on a survivor
that is not waived, a build error, a time-out, a line not found, a failing
baseline, a missing proof, or a row of a CI unit without a test.

The four rows first drawn in the cascade unit were run with ``python3
scripts/mutants.py run --id M031 --id M032 --id M033 --id M034 --jobs 2`` on
the small build, which gave 3 killed and 1 survived in 713 s. M032 (the
record sequence check held in reset while running, killed by
``cas_records``) left the table when the record path replaced its file,
``ndb_cascade_rec.sv``, because its line is gone.

.. list-table::
   :header-rows: 1
   :widths: 10 30 18 42

   * - Row
     - Fault
     - Result
     - Test
   * - M031
     - Middle chip's ``sat24`` compares the wrong part
     - killed
     - ``cas_saturation``
   * - M033
     - ``arm_wait_q`` in the receive unit counts up
     - killed
     - ``cas_missing_after_align``
   * - M034
     - Overrange flags of the cascade sum set in soft reset
     - survived
     - ``cas_soft_reset``

M033 survived ``cas_bitexact`` and then ``cas_pairing_range``, and on a
copy run by hand every other small test that finished. It is killed by
``cas_missing_after_align``, whose beat dropped one beat after the
realignment is not counted as missing on the mutant. M034 survived
``cas_soft_reset`` and, on a copy run by hand, every other small test that
finished (``cas_late_release`` ran out of its 1,200 s limit on the
unoptimized build under load, which is no kill). It changes the overrange
flags only while the chip is in soft reset, when the specification lets no
new beat into a beam output, so we expect it to be invisible at the ports
unless ``tuser`` is read with ``tvalid`` low, which the specification does
not define. No proof of that exists, so the row is waived with that argument,
the second of the two waivers the table allows, and the cascade unit is in
``dv/mutants_ci.txt``.

Four rows each were then drawn in the record path and in the engine's cascade
mode, with ``python3 scripts/mutants.py draw 4 records`` and ``draw 4
adapt_cascade`` (M035 to M042), and the table was committed before any of them
ran. The record-path and engine testbenches have one size, so these rows run
at full size. A copy of the record-path testbench runs its test at 4 and at 2
beams, and the row is killed when either run fails. We ran each unit's four
rows with ``python3 scripts/mutants.py run --id M035 --id M036 --id M037 --id
M038 --jobs 2`` (and the same for M039 to M042) beside two layouts and other
builds, at a load of about 17 on 8 cores. Every row was killed by the first
test we named for it. The time is the runner's for the row (copy, build and
test), without the baseline build of its testbench.

.. list-table::
   :header-rows: 1
   :widths: 8 44 22 8 18

   * - Row
     - Fault
     - Test
     - Time
     - Seen as
   * - M035
     - The record transmitter loads on ``load || ready``, so an idle link
       sends START words
     - ``first_words``
     - 52 s
     - words before the rejoin point, a START inside a record
   * - M036
     - The merge voids a first chip's own records and leaves the single
       records of a middle or last chip unvoided
     - ``first_words``
     - 54 s
     - record 0 sent void with zero sums
   * - M037
     - The record receiver counts a stray word in every clock without an
       open record
     - ``first_words``
     - 56 s
     - 133 drop pulses, none expected
   * - M038
     - The return unit forwards on ``send`` alone, so a last chip sends
       words outside a record
     - ``last_return_words``
     - 50 s
     - ``a_ret_no_stray`` and the monitor
   * - M039
     - The abandon flags of the contribution queue are cleared in every clock
       out of reset, so a trip abandons no waiting pass
     - ``cascade_trip_window``
     - 40 s
     - a pass record where the model gives a frozen one,
       ``a_trip_abandons``
   * - M040
     - The last chip's decision queue keeps its result after a pass leaves,
       so the next pass can leave with the same gain
     - ``cascade_loop``
     - 60 s
     - ``wa`` against the model
   * - M041
     - The write-back takes the leak of the next beam's action
     - ``cascade_loop``
     - 75 s
     - ``wa`` and commits of beam 3 against the model
   * - M042
     - The last chip sets COMMIT in a pass decision only when its guard trips,
       which then sends no COMMIT
     - ``cascade_loop``
     - 65 s
     - testbench watchdog, no engine output for 20,000 clocks with 2 to 8
       commits per beam outstanding

M042 is caught by the engine testbench's cycle watchdog rather than by a
compare, because the commits the model expects never come. The fault changes
only the COMMIT bit, which the testbench sees as commit writes, so the 182
updates compared before the watchdog all matched the model. No row fell in
``ndb_cascade_records.sv``, ``ndb_cascade_rec_fifo.sv`` or
``ndb_commit_hold.sv``.

With both units in ``dv/mutants_ci.txt``, ``make mutants-ci JOBS=2`` ran all
41 rows in 1,944 s at a load of 18 to 24, 39 killed and 2 waived. The record
path adds one baseline build of its testbench, and the engine rows share the
engine testbench's baseline with M019 to M029. The copies' object files were
then in ccache from the runs above, so the new rows took 16 to 18 s each for
the record path and 30 to 63 s for the engine's cascade mode.

X-initialization check
----------------------

The testbench builds with ``--x-initial unique``, so every flop and RAM word
starts at a value drawn from the X seed (``+verilator+seed``). A flop without
reset whose value reaches an output would change the results with that seed,
and one seed per test can hide it. ``make xinit`` builds the reduced
testbench (``NumElem=4 NumBeam=1``, without coverage, under
``build/tb_xinit``) and runs every test of ``dv/tb/xinit_tests.txt`` three
times, always with the stimulus seed of ``tests.txt`` and with X seeds equal to
that seed, that seed plus 1000 and that seed plus 2000. The list holds the
tests that pass on the reduced build.

With ``+DIGEST`` the testbench prints two 64-bit digests at the end of a run.
The output digest takes, from the release of the first reset on and with the
clock number, every clock in which an ``m_axis_tvalid`` is high (beam,
``tready``, data and ``tuser``), every change of ``irq``, every APB access as
it completes (address, read data, PSLVERR and wait states) and every AXI
handshake on the AW, W, B, AR and R channels with its payload. The stimulus
digest takes every input the testbench drives in every clock, including the
AXI read data it returns. A test passes when all three runs pass and print the
same two digests. Anything else fails it, including a run that does not pass
or prints no digest. Two more checks keep the digests honest. The outputs
sampled before the first clock edge must differ between the three runs,
which shows that the seed took effect, and the first test of the list is run
once more with the next stimulus seed and must change its output digest. For
a test that differs, ``scripts/xinit.py`` reruns the two runs with
``+DIGEST_TRACE=<prefix>``, which writes every digested line to
``<prefix>.out`` and ``<prefix>.stim``, and prints the first line that
differs in each. ``dv/tb/xinit_known.txt`` lists accepted failures with
their reasons, as ``known_fail.txt`` does for the tests.

``capture_busy_window`` used to drain 64 rows of the capture buffer after
writing only rows 0 and 1, so from row 2 on the AXI write data was the
buffer's initial content, which the Reset section of the specification
leaves undefined. It now fills every row it drains or plays back first.

The 16 tests that fail on the reduced build are not in the list. They were
run there once with the same three X seeds, and all but ``mask_reload`` gave
the same digests. The stimulus digests of ``mask_reload`` agreed and its
output digests did not. The difference is the read-back of page 1 word 10
through ``WIN_STAGING``, and on the reduced build the test loads only words 0
to 8 of that page, so the word read is one that was never written. The
specification does not clear pages at reset.

The 64 runs of ``make xinit`` took 40 s with ``JOBS=2``, after a build of one
to two minutes when ccache holds nothing. Every test of ``tests.txt`` was also
run this way once at full size, with ``scripts/xinit.py`` on the build of
``make -C dv/tb build`` and all 37 tests in the list. All but
``capture_busy_window`` gave the same digests for the three X seeds, and it
differed at the same clock and for the same reason.

After ``capture_busy_window`` was changed to fill its rows first, the 21
tests of the list then gave the same digests for their three X seeds on the
reduced build (``scripts/xinit.py`` on the build of ``make xinit``, 64 runs in
94 s on a loaded machine). ``reset_soft_short``, ``capture_partial_row`` and
``guard_trip_soft_reset`` pass on the reduced build too, gave the same
digests in the same way, and were added to the list, so ``make xinit`` now
makes 73 runs. ``capture_partial_row`` later left the list when it was
changed to the column rule, because it fails on the current RTL and a
failing run has no digest to compare, and ``capture_window_column`` took its
place. ``scripts/xinit.py`` with only that test in the list, on the reduced
and on the full-size build, gave the same digests for its three X seeds and a different output digest with the next
stimulus seed. It then ended with an error because the runs of that list
digested no beam beats, which the whole list does.

Continuous integration
----------------------

``bash .ci/run`` is the CI entry point. It installs the system packages it
uses when they are missing, stops when an EDA tool of the machine image is
not on the path, and then runs the make targets in three chains that start
together. Each step is one ``make -k`` call with its log in ``build/ci``. The
run fails when any step fails or leaves no result line.

.. list-table::
   :header-rows: 1

   * - Chain
     - Steps, in order
     - Make jobs
   * - tests
     - ``make test coverage``, then ``make xinit`` on the full-size build of
       ``make test``, then ``make mutants-ci``
     - one per core
   * - lint
     - ``make lint``, then ``make elab``
     - two, or one on a machine with two cores
   * - formal
     - ``make formal``
     - two, or one on a machine with two cores

The mutants follow the X-initialization check rather than every chain. Their
copies build without coverage and with C++ optimization off, so they take no
object from the test builds and have no reason to wait for lint, elaboration
or the proofs. On two cores the chains only share the CPU, so the run takes
close to the process time of all its steps divided by two. The proofs no
longer set the length of the run since the record merge is proved by
k-induction (doc/formal.rst).

Gate-level checks
-----------------

``make gates`` (``dv/gates/Makefile``) maps the smallest build of ``ndb_top``
(``NumElem=1 NumBeam=1``, 256 capture rows) to the ASAP7 RVT cells and runs
two checks on that netlist. Like ``make synth``, it runs outside CI.

The netlist is built by Yosys with ``syn/gates.tcl``. The front end writes a
module for every instance, so we first merge the modules whose RTLIL is the
same (``build/gates/netlist/modules.txt`` lists the modules and their
instance counts). The hierarchy is kept and ABC maps one module at a time,
without a delay target. The netlist is therefore mapped to the RVT cells but
is not timing-driven, and the timing of the design is the business of
``make synth`` and ``make synth-reduced``.

We use one element and one beam because both simulators pay for every cell
instance, and the adaptation engine, the schedule and the capture unit do not
shrink with the element count. The netlist of ``NumElem=4 NumBeam=1`` has
904,727 cells. Verilator ran out of memory building it, and the Icarus reset
run did not finish. The netlist of this page was built before the capture
unit took its columns one at a time (``CapCols``), so it still holds the
16-macro buffer and its row register.

.. list-table::
   :header-rows: 1
   :widths: 22 14 12 14 14 12 12

   * - Build
     - Cells
     - Flops
     - RAM macros
     - Modules
     - Wall time
     - Peak memory
   * - ``NumElem=4 NumBeam=1``
     - 904,727
     - 84,098
     - 18
     - 78
     - 1,739 s
     - 3.1 GB
   * - ``NumElem=2 NumBeam=1``
     - 531,075
     - 53,957
     - 17
     - 61
     - 2,298 s
     - 2.5 GB
   * - ``NumElem=1 NumBeam=1``
     - 343,637
     - 39,174
     - 17
     - 54
     - 916 s
     - 2.1 GB

The figures are those of ``make -C dv/gates netlist`` (``stat.txt`` and
``gates.time`` in the netlist folder), with ``NUM_ELEM`` set on the command
line for the larger builds. The ``NumElem=1`` row is from revision
``5dcc164``, the ``NumElem=2`` row from the RTL of ``001fcb3`` and the
``NumElem=4`` row from an earlier revision. Wall times are on the loaded
machine.

The RAM macro ``fakeram7_256x256`` stays a black box from its Liberty view,
and both simulations use the behavioural model
``dv/models/fakeram7_256x256.sv`` in its place, which is the usual practice
for a hard macro. RAM contents and read timing therefore come from the model.
The bound checkers of ``rtl/assert`` are not in the netlist.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Check
     - How it runs
     - Passes when
   * - ``gates-reset``
     - ``dv/gates/ndb_gates_reset_tb.sv`` under Icarus, four-state, on the
       platform's own cell models (``*RVT*.v`` and ``empty.v`` of
       ``platforms/asap7/verilog/stdcell``). Every flop starts at X, as its
       UDP has no initial value. The inputs are idle and known, and
       ``rst_n`` is low for 16 clocks.
     - Every control output is 0 or 1 at each of the last 4 clocks of reset
       and the 64 clocks after its release, and the valid and ready outputs
       and ``pready`` are also low up to the synchronizer's second clock, as
       in ``ndb_tb_protocol.sv``. The test prints each output with its value.
   * - ``gates-tb``
     - The top testbench, built with ``-DNDB_GATES``, drives the netlist
       through ``dv/gates/ndb_top_wrapper.sv`` under Verilator. The flops
       start at random values (``+verilator+rand+reset+2``).
     - ``uc2_bitexact_small`` with ``+UC2_CLOCKS=600`` prints ``TEST
       uc2_bitexact_small PASSED`` and exits with 0.

The control outputs are the one-bit outputs that a system acts on without a
qualifier:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Low in reset and the synchronizer's two clocks
   * - ``m_axis_tvalid`` (every beam), ``pready``
     - yes
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
       ``m_axi_arvalid``, ``m_axi_rready``
     - yes
   * - ``pslverr``, ``irq``, ``m_axi_wlast``
     - no, known only

``uc2_bitexact_small`` (``dv/tb/ndb_tests_small.sv``) is ``uc2_bitexact``
written for any element and beam count of the build. It loads random
equalizer coefficients and weights, aligns once and streams with ``tready``
held high through three phases. The first swaps the banks of every beam and
the equalizer, the second the odd beams and the equalizer again, the third
the even beams (a one-beam build swaps its beam in every phase). Random
weights add up incoherently, so each beam's shift is drawn half a bit lower
for every halving of the element count. Every beam clock is compared with the
C model bit for bit. The test also counts the handshakes at each beam port
and compares them with the beats the model delivered, so a lost or
duplicated beat fails even where the data would agree. ``+UC2_CLOCKS=n``
cuts each phase to ``n`` clocks.

Verilator runs the platform's cell models, including their flop UDPs, and a
probe of one flop and one ``AO21`` on them gave the same values as Icarus.
It spends tens of kB on every cell instance, though. A probe of 8,000
instances of one cell took 0.4 GB (``XOR2xp5``) to 0.5 GB (``DFFHQNx1``) in
a lint run, and the ``gates-tb`` build of the ``NumElem=2`` netlist on the
models reached 4.2 GB and was stopped by us after 24 minutes, before it had
written any C++. For ``gates-tb`` only, ``scripts/gates_compact.py``
therefore writes every cell as its Liberty function, one statement a cell,
and Yosys first proves each combinational function it writes equal to the
Liberty view (one miter per cell type). The two flop types are written from their ``ff``
groups and are not in that proof. ``gates-reset`` does not use it.

Each check writes one ``PASS`` or ``FAIL`` line with the revision, and the
target fails unless both pass. A check that does not finish, including a
missing netlist or cell model, a build error, a crash or the one-hour
time-out of a run, is a ``FAIL``.

Results
~~~~~~~

Both checks pass on the ``NumElem=1 NumBeam=1`` netlist. Eight revisions
were run, the last ``df03faf``, whose RTL is that of this revision, with the
sequencer's page hold through a soft reset. ``a2ad004`` had the snapshot
former's drop queue and page masks and the engine's page holds.
``5510632`` had the engine's update stage, page locks and status decode in
submodules, and ``1e5dbe2`` the capture unit's column access, the cascade
receive that sorts at arrival and the engine's sequencer and tail in
submodules. The first runs took the pieces of ``make gates`` one at a time on
the RTL of ``001fcb3``, with ``NUM_ELEM`` and the build folder set on the
command line. Then ``make gates`` ran whole on ``4eb2935`` (the RTL of
``8185c45``, and ``-dirty`` only for this page) and on ``5dcc164``, whose RTL
is that of ``a33e91b`` with the registered reset stages of every unit.

.. list-table::
   :header-rows: 1
   :widths: 26 44 15 15

   * - Revision and step
     - Result
     - Wall time
     - Peak memory
   * - ``df03faf``, netlist
     - 405,240 cells in the design hierarchy, in 100 modules. ``check
       -assert`` found no problem.
     - 507 s
     - 1.3 GB
   * - ``df03faf``, ``gates-reset``
     - ``PASS``, 13 control outputs known in every clock, 4 clocks in reset
       and 64 after. Icarus build 44 s at 4.3 GB, then the run.
     - 34 s
     - 1.7 GB
   * - ``df03faf``, ``gates-tb``
     - ``PASS``, 2,059 beats checked with ``+UC2_CLOCKS=600`` in 3,102
       clocks. 42 cell types written as functions, and the 40 combinational
       ones each proved equal to their Liberty view. The Verilator build, C++
       included, took 461 s at 3.3 GB.
     - 2 s
     - 42 MB
   * - ``df03faf``, whole ``make gates``
     - Both ``PASS``
     - 1,059 s
     - 4.3 GB
   * - ``a2ad004``, netlist
     - 405,262 cells in the design hierarchy, in 100 modules. ``check
       -assert`` found no problem.
     - 836 s
     - 1.3 GB
   * - ``a2ad004``, ``gates-reset``
     - ``PASS``, 13 control outputs known in every clock, 4 clocks in reset
       and 64 after. Icarus build 50 s at 4.3 GB, then the run.
     - 39 s
     - 1.7 GB
   * - ``a2ad004``, ``gates-tb``
     - ``PASS``, 2,059 beats checked with ``+UC2_CLOCKS=600`` in 3,102
       clocks. 42 cell types written as functions, and the 40 combinational
       ones each proved equal to their Liberty view. The Verilator build, C++ included,
       took 1,287 s at 3.3 GB beside a full-size synthesis and two layouts.
     - 35 s
     - 42 MB
   * - ``a2ad004``, whole ``make gates``
     - Both ``PASS``
     - 2,256 s
     - 4.3 GB
   * - ``5510632``, netlist
     - 341,884 cells in the design hierarchy. ``check -assert`` found no
       problem.
     - 506 s
     - 1.2 GB
   * - ``5510632``, ``gates-reset``
     - ``PASS``, 13 control outputs known in every clock, 4 clocks in reset
       and 64 after. Icarus build 159 s at 3.7 GB, then the run.
     - 169 s
     - 1.4 GB
   * - ``5510632``, ``gates-tb``
     - ``PASS``, 2,059 beats checked with ``+UC2_CLOCKS=600`` in 3,102
       clocks. 42 cell types written as functions, the combinational ones
       each proved equal to their Liberty view. The Verilator build, C++
       included, took 1,247 s at 2.8 GB beside two layouts.
     - 15 s
     - 36 MB
   * - ``1e5dbe2``, netlist
     - 340,769 cells, of which 38,192 flops, 17 RAM macros and 2
       register-file macros, in 75 modules. ``check -assert`` found no
       problem.
     - 803 s
     - 1.2 GB
   * - ``1e5dbe2``, ``gates-reset``
     - ``PASS``, 13 control outputs known in every clock. Icarus build 68 s
       at 3.7 GB, then the run.
     - 64 s
     - 1.4 GB
   * - ``1e5dbe2``, ``gates-tb``
     - ``PASS``, 2,059 beats checked with ``+UC2_CLOCKS=600`` in 3,102
       clocks. The Verilator build, C++ included, took 1,468 s at 2.8 GB on a
       machine loaded with two layouts and several other builds.
     - 24 s
     - 36 MB
   * - ``102c199``, netlist
     - 360,961 cells, with the cascade unit and its six register-file
       macros
     - 1,096 s
     - 2.2 GB
   * - ``102c199``, ``gates-reset``
     - ``PASS``, 13 control outputs (with ``cas_out_valid``,
       ``cas_out_rec_valid`` and ``ret_out_valid``) known in every clock, and
       quiet for the three clocks of the reset release
     - 69 s
     - 1.5 GB
   * - ``102c199``, ``gates-tb``
     - ``PASS``, 2,059 beats checked with ``+UC2_CLOCKS=600``. The
       Verilator build took 764 s at 3.0 GB
     - 
     - 
   * - ``5dcc164``, netlist
     - 343,637 cells, of which 39,174 flops and 17 RAM macros, in 54
       modules. ``check -assert`` found no problem.
     - 916 s
     - 2.1 GB
   * - ``5dcc164``, ``gates-reset``
     - ``PASS``. Icarus build 40 s at 3.7 GB, then the run.
     - 36 s
     - 1.4 GB
   * - ``5dcc164``, ``gates-tb``
     - ``PASS``, 2,059 beats checked with ``+UC2_CLOCKS=600`` in 3,102
       clocks. The 40 combinational cell functions were each proved equal to
       their Liberty view. The Verilator build, C++ included, took 571 s at
       2.8 GB.
     - 15 s
     - 36 MB
   * - ``5dcc164``, whole ``make gates``
     - Both ``PASS``
     - 1,590 s
     - 3.7 GB
   * - ``4eb2935``, netlist
     - 344,154 cells, of which 39,146 flops and 17 RAM macros, in 53
       modules. ``check -assert`` found no problem.
     - 997 s
     - 2.1 GB
   * - ``4eb2935``, ``gates-reset``
     - ``PASS``. Icarus build 56 s at 3.7 GB, then the run.
     - 52 s
     - 1.5 GB
   * - ``4eb2935``, ``gates-tb``
     - ``PASS``, 2,059 beats checked with ``+UC2_CLOCKS=600`` in 3,102
       clocks. The 40 combinational cell functions were each proved equal to
       their Liberty view. The Verilator build, C++ included, took 790 s at
       2.8 GB.
     - 18 s
     - 36 MB
   * - ``4eb2935``, whole ``make gates``
     - Both ``PASS``
     - 1,931 s
     - 3.7 GB
   * - ``001fcb3``, ``gates-reset``
     - ``PASS``. Icarus build 67 s at 3.7 GB, then the run.
     - 79 s
     - 1.4 GB
   * - ``001fcb3``, ``gates-tb``
     - ``PASS``, 2,059 beats checked with ``+UC2_CLOCKS=600``. With the full
       phases (no ``+UC2_CLOCKS``) it also passes, 18,259 beats in 149 s.
     - 18 s
     - 36 MB
   * - ``001fcb3``, ``gates-tb`` build
     - Verilator about 7 minutes at 2.7 GB, then the C++ at ``-O0``
       (``-Os`` had not finished the testbench classes after several minutes
       and was stopped)
     - 345 s
     - 2.7 GB
   * - ``001fcb3``, ``gates-reset`` at ``NumElem=2``
     - ``PASS``. Icarus build 257 s at 5.7 GB, then the run.
     - 194 s
     - 2.2 GB
   * - ``001fcb3``, ``gates-tb`` build on the cell models at ``NumElem=2``
     - Stopped by us, see above. Not run.
     - 24 min
     - over 4.2 GB

``m_axi_wlast``, which an earlier netlist left unknown after reset, is known
in every run above. Wall times are on the loaded machine. As a check of the
check, the reset
testbench was also run once with ``rst_n`` held high (a copy outside the
project) on the ``001fcb3`` netlist. It failed with all 10 outputs unknown
in all 68 clocks, so the flops do start at X in the cell models.

``uc2_bitexact_small`` passes on the RTL of ``001fcb3`` at full size (seeds
1, 2, 3 and 148), at ``NumElem=2 NumBeam=1`` (the same seeds) and at
``NumElem=1 NumBeam=1`` (seed 148). On the RTL of ``8185c45`` it passes at
full size (seeds 1 and 148) and at ``NumElem=1 NumBeam=1`` (seeds 1, 2, 3
and 148), and on the RTL of ``a33e91b`` at ``NumElem=1 NumBeam=1`` (seeds 1
and 148). It was not run at full size on ``a33e91b``. These builds were made
with ``make -C dv/tb build`` and ``COVERAGE=``, that is without coverage.
``uc2_bitexact`` itself fails at ``NumElem=1`` (18,232 beats against its
fixed minimum of 20,000), which is why the netlist runs the size-generic
test.

Open points
~~~~~~~~~~~

* ``gates-tb`` reads the Liberty-function netlist of
  ``scripts/gates_compact.py``, not the platform's cell models, because of
  the memory Verilator needs per cell instance (see above). Its two flop
  functions are written from the Liberty ``ff`` groups and are not proved.
  ``gates-reset`` runs on the platform's models and does not depend on it.
* The checks run at ``NumElem=1 NumBeam=1`` only. A one-element build has no
  cross terms in the covariance unit and a one-beam build no second beam in
  the output stage, so those parts of the full netlist are not simulated at
  gate level. The ``NumElem=2`` netlist of ``001fcb3`` passes
  ``gates-reset`` but has not run ``gates-tb``.
* ``uc2_bitexact_small`` is the only test run on the netlist, and it runs no
  adaptation, capture or covariance traffic.
* The platform ships only the typical-corner (TT) cell models. Their delays
  are zero, so the corner does not change the function.
* The last netlist is of ``1e5dbe2``. The split of the update stage and the
  page locks into submodules came after it and has not been through
  ``make gates``.
* The netlist is built at the specification's 256 capture rows and 16
  columns (``CAP_ROWS`` in ``dv/gates/Makefile``), so a reduced capture
  buffer is not simulated at gate level. The wrapper takes the row count and
  stops when it differs from the netlist's.
