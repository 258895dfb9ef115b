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
     - AXI4 memory slave with random delays and SLVERR or DECERR injection.
       It answers any request, but the AXI4 master is idle in this release
   * - ``ndb_scoreboard.sv``
     - Replays every clock of the beam ports against the model
   * - ``ndb_tb_protocol.sv``
     - Port assertions: quiet outputs in reset and for the synchronizer's
       two clocks, a wait state in the first APB access clock, the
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
       and the synchronizer's two clocks. An APB read of ``CTRL`` starting in
       the first clock after release completes with the reset value, and a
       frame pulse and markers in that clock do not align the lanes. Then
       registers, banks and ``INDEX`` are at reset and a new alignment is
       bit-exact
     - Reset rules, an access in the first clock after reset
   * - ``reset_soft``
     - ``CTRL.SOFT_RESET`` in mid traffic with one beam holding a beat. The
       beat stays valid through the soft reset and is then delivered.
       Immediate events and pushes are rejected, a frame pulse is ignored,
       configuration, banks and counters are kept, the index runs on, an
       access in the first clock after the soft reset works, a frame pulse
       9 clocks after it is ignored, and the next alignment is bit-exact
     - Reset rules, DR-5, index continuity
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
       status bits, the index advancing two samples a clock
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

* An invalid beat enters the equalizer as zeros. Whether the combiner then
  shifts in the equalizer's output for that beat or zeros is not stated. The
  model does the former, and the two differ only when an invalid gap is
  shorter than 8 beats, which no test creates.
* A write to ``FRAME_PERIOD`` while the lanes are aligned has no stated
  effective clock, so the marker check is only tested with ``FRAME_PERIOD``
  written before the alignment.
* Whether ``SCHED_STATUS.LEVEL`` counts a command once it is armed is not
  stated, so it is checked only with no command armed.
* The reset table gives ``SCHED_NEXT_LO`` and ``SCHED_NEXT_HI`` as zero, while
  the schedule text says all ones with the queue empty. The test expects all
  ones. Likewise ``COV_INTERVAL`` and ``CAP_LANES`` are expected to read zero,
  as covariance and capture are not built in this release.
* The APB shadow write meeting a bank swap in one clock, and the other
  same-clock cases of the conflict table, are not provoked by these tests.
