Narmada-DBF architecture
========================

Narmada-DBF is a sixteen-element, four-beam receive beamformer that adapts
every beam on chip. It runs on one clock of 368.64 MHz and takes two samples
per element per clock, so the full-rate path is a two-lane pipeline that never
stalls. Each beam is a space-time dot product ``y = wᴴx`` over sixteen
elements and four taps, which keeps the beam from squinting across the 600 MHz
band the way a phase-only beamformer would.

The weights come from firmware or from the adaptation engine. The engine runs
a generalized sidelobe canceller in the folded form ``w = wd − B·wa`` that
"An Optimal Digital Beamformer for mm-Wave Phased Arrays with 660MHz
Instantaneous Bandwidth in 28nm CMOS" describes (its architecture section).
The full-rate path only ever computes one dot product per beam, and the
auxiliary path ``Bᴴx`` runs on decimated snapshots inside the engine.

Data flow
---------

::

   lanes ─► ingest ─► equalizer ─┬─► combiner ─► beam out ─► 4 × AXI4-Stream
   frame      ▲          ▲       │      ▲
              │          │       ├─► snapshot former ─► engine ─► commit
              │          │       │       (pages in the constraint store)   │
   schedule ──┘ timed events     │                                         ▼
   APB ─► register file ─► every unit                  weight banks ──► combiner

The ingest deskews the lanes to the frame pulse and stamps every beat with the
64-bit sample index. Everything timed rides on that index. The schedule arms a
command shortly before its index, the ingest sets an event bit on exactly that
sample, and the unit that owns the state acts when the sample reaches it. An
action on an odd index splits its beat, because the two samples of a beat are
separate lanes all the way down the pipeline.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - What it does
   * - Element ingest
     - ``ndb_ingest``
     - Per-lane 16-word elastic FIFOs released together at the frame pulse plus
       a release delay, marker and valid checks, masking, overrange flags,
       sample index, event insertion
   * - Beam schedule
     - ``ndb_schedule``
     - 32-entry command queue, one armed slot per target, late and push checks
   * - Calibration equalizer
     - ``ndb_equalizer``
     - 8-tap complex FIR per element, shadow and active coefficient banks
   * - Space-time combiner
     - ``ndb_combiner``
     - 512 complex multipliers, pipelined adder trees, shift, round, saturate
   * - Weight banks
     - ``ndb_weight_bank``
     - Shadow and active bank per beam in flops, swaps at exact samples
   * - Beam output
     - ``ndb_beam_out``
     - AXI4-Stream holding register and drop accounting per beam
   * - Snapshot former
     - ``ndb_snapshot``
     - 64-entry space-time snapshots at a programmed interval, ping-pong
       buffers, engine events in sample order
   * - Adaptation engine
     - ``ndb_engine``
     - Constraint store (``ndb_cstore``), MAC array and pass sequencer
       (``ndb_adapt``), NLMS tail (``ndb_adapt_tail``, ``ndb_recip``) and
       commit path (``ndb_commit``)
   * - Register file
     - ``ndb_regs``
     - APB4 slave, configuration, counters, interrupt, window routing

Units are connected through SystemVerilog interfaces (``ndb_elem_if`` for the
element stream, ``ndb_beam_if``, ``ndb_weight_if``, ``ndb_event_if``,
``ndb_snap_if``, ``ndb_page_if``, ``ndb_commit_if``, ``ndb_traj_if``,
``ndb_playback_if`` and ``ndb_mem_if`` for register and window accesses). The
register file talks to each unit through packed configuration and status
structures defined in ``ndb_pkg``, and to each memory window over its own
``ndb_mem_if``.

Full-rate path
--------------

The element stream carries, per clock, a valid bit, the index of sample 0,
both samples of every element and per-sample overrange and event bits. Invalid
beats carry zeros, and every filter shifts them in like any other beat, so
the delay lines flush themselves after a realignment or a reset. We ignore
frame pulses for 16 clocks after a reset for the same reason.

The equalizer and the combiner use exact products and exact sums, and round
once at their outputs (round half up). The growth and rounding plan, and the
finite-precision study behind it, are in doc/precision.rst. The weight banks
are flops because the combiner reads all 256 complex active weights every
clock. The weight bank hands the combiner one weight set per sample lane, so a
swap on an odd index is no special case for the combiner.

The beam output never stalls the datapath. It keeps one holding register per
beam and drops, and counts, any beat that finds the register full.

Adaptation
----------

The snapshot former copies the current and three previous calibrated samples
of every element into one of two buffers at each programmed snapshot index.
The engine takes snapshots in order and, for each, runs one pass per
unfrozen beam. A pass reads the beam's page from the constraint store, one
2,048-bit word per clock (``wd`` first, then the ``L`` columns of ``B``), and the
64-lane MAC array turns each word into ``d`` or one ``u_l``. The tail forms the
error, smooths the auxiliary power, takes the reciprocal with a seed table and
two Newton steps, and updates ``wa`` one entry per clock while the next beam's
pass runs. The commit path listens to the same page words and, every ``K``
updates, forms ``w = wd − B·wa`` with the ``wa`` that the pass started with and
writes the 64 weights to the shadow bank in one clock.

The step size is a power of two. Because the power of two strong interferers
dwarfs the noise, one step cannot both clear a random starting ``wa`` quickly
and keep the misadjustment low, so each beam starts with an acquisition
setting (a larger step with leakage) and then moves to a tracking setting.

Engine-control events (page, clear-wa, freeze and thaw) travel with the
snapshots and are applied only after the engine has finished every earlier
snapshot, commit writes included. That is what makes a freeze hand the
shadow bank to firmware safely.

The page store is one single-port RAM shared by the engine and ``PAGE_CMD``,
and the engine always wins. A ``PAGE_CMD`` waits in the store, sampling the
lock of its page every clock, and decides with the sample of the clock before
its own RAM access. The lock of a page collects the unfrozen beam that uses
it, the events the engine holds and the events that the snapshot former
reports as not yet handed over. The engine keeps the former's report for one
more clock, because an event leaves the former one clock before the engine
shows it as held. The timing that firmware sees is given in doc/interface.rst
(Pages). A guard trip that the engine has counted survives a soft
reset. The beam stays busy and unfrozen, and its guard pass is asked for again
so that ``wd`` still goes live.

Timing
------

The target is 368.64 MHz (2.713 ns) at the ASAP7 slow corner, where a 32-bit
add takes about 1.1 ns and a 16 × 16 multiply about 1.5 ns. So every
multiplier output is registered, adder trees take two or three operands per
stage, and every 64-bit compare or add on the index is split over two clocks.
The latency budget from the latest lane to the beam output is 48 clocks.

Reset
-----

``rst_n`` is synchronized once at the top (``ndb_reset_sync``), and the
register file drives the soft reset. Neither net goes to the flops of a unit
directly. Each unit takes both through a reset stage (``ndb_reset_stage``), a
flop for each reset, and the stage output is the net that fans out inside the
unit. ``rst_n`` clears the stage flops at once, as it clears the synchronizer,
and they release one clock after the synchronizer. Their input is still low
when ``rst_n`` is released, so a release near a clock edge cannot upset them.

The ingest, schedule, beam output, snapshot former, capture unit and register
file get their stage at the top. The equalizer, combiner, weight bank, engine
and covariance estimator take ``rst_n``, the synchronizer output and the
register file's soft reset as ports and hold their own stages. Where a unit
has many reset flops the stage is replicated, so that no stage drives more
than 4,096 flops at full size:

* equalizer: one stage per element for its two coefficient banks (512 flops),
  and one for the sideband pipeline and window response;
* weight bank: one stage per beam for its two weight banks (4,096 flops), and
  one for the swap and window control;
* engine: one stage per beam for that beam's ``wa`` store (3,024 flops), and
  one for the sequencer, MAC array, tail, constraint store and commit path;
* combiner and covariance estimator: one stage each, because only the
  sideband pipeline or the pass control is reset (under a thousand flops).

Every stage is one clock, so all units still act on a reset in the same clock.
The soft reset would then act a clock after ``CTRL.SOFT_RESET`` is written, so
the register file raises its soft-reset output one clock early. A ``CTRL``
write always goes from its first APB clock to PREADY in two clocks, and the
register file takes the new ``SOFT_RESET`` bit in the first one. The staged
soft reset therefore acts in the clock in which ``CTRL`` changes, and the
soft-reset timing of doc/interface.rst is unchanged. The release of ``rst_n``
has no such early copy and comes one clock later than the synchronizer alone
would make it.

Each port opens and closes with the stage of the unit behind it (PREADY with
the register file's, the AXI4 handshakes with the capture unit's,
``m_axis_tvalid`` with the beam output's), so it closes as soon as ``rst_n``
is asserted. ``ndb_top_chk`` checks that every stage output follows its source
one clock later, and ``ndb_regs_chk`` that ``CTRL.SOFT_RESET`` equals the
soft-reset output of the clock before.

Memories
--------

Arrays of up to 4,096 bits are flops. Larger ones go through ``ndb_ram_sp``,
which builds them from the single-port 256 × 256 macros of the ASAP7 platform.
The constraint store is 8 pages of 64 words of 2,048 bits, 16 macros.
