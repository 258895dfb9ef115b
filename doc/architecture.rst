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

   lanes ─► ingest ─► equalizer ─┬─► combiner ─► cascade ─► beam out ─► 4 × AXI4-Stream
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
     - 512 complex multipliers, pipelined adder trees, shift and saturation to
       the 24-bit link format
   * - Cascade
     - ``ndb_cascade``
     - Partial-sum link receive and transmit, alignment delay, elastic buffer,
       partial-sum adder, final rounding and saturation, and the record path
       of the distributed adaptation (``ndb_cascade_records``)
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
     - Constraint store (``ndb_cstore``) and its page locks
       (``ndb_page_lock``), pass sequencer and MAC array (``ndb_adapt`` with
       ``ndb_adapt_seq`` and ``ndb_adapt_mac``), NLMS tail (``ndb_adapt_tail``
       with ``ndb_adapt_sums``, ``ndb_adapt_step``, ``ndb_recip``,
       ``ndb_adapt_update`` and ``ndb_adapt_update_mul``), commit path
       (``ndb_commit``) with its held commits (``ndb_commit_hold``),
       trajectory record select and status decode (``ndb_engine_status``),
       and in cascade roles the contribution records (``ndb_adapt_contrib``),
       held passes (``ndb_adapt_hold``), start norm (``ndb_adapt_norm``) and
       the last chip's decisions (``ndb_adapt_decide``)
   * - Capture unit
     - ``ndb_capture``
     - 1 Mbit buffer of 256-bit columns, row packer (``ndb_capture_pack``),
       AXI4 master for drain and fill (``ndb_capture_axi``), playback into the
       ingest
   * - Register file
     - ``ndb_regs``
     - APB4 slave, configuration, counters, interrupt, window routing

Units are connected through SystemVerilog interfaces (``ndb_elem_if`` for the
element stream, ``ndb_part_if`` for the combiner's partial beams, ``ndb_beam_if``, ``ndb_weight_if``, ``ndb_event_if``,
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

The target is 368.64 MHz (2,712.67 ps, constrained as 2,712 ps with clock
uncertainty, see syn/ndb.sdc) at the ASAP7 slow corner, where a 32-bit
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

The cascade unit's stage is the one exception. Its link outputs are sampled
by the next chip, which keeps running, so they must change only on clock
edges. Its stage therefore takes the assertion through two flops as well
(``SyncAssert``), and the link output flops clear synchronously from it on
the third rising edge after ``rst_n`` falls. The other units are already in
reset by then, and the cascade releases one clock after them. Because that
stage has no asynchronous clear, it holds an unknown value for its first two
edges after power-up, which the cascade checkers allow for.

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
The constraint store is 8 pages of 64 words of 2,048 bits, 16 macros. The
capture buffer goes through ``ndb_ram_cols`` instead, which gives each 256-bit
column (one macro) its own read enable, write enable and address, so the
capture unit touches only the columns it needs. The cascade's alignment RAM needs a write and a read in every clock, so it goes
through ``ndb_ram_2p``, which tiles the 128 × 64 one-read-one-write register
file (``fakeregfile_128x64``) in the same way. At full size it is six macros.

Capture
-------

The capture buffer is 256 rows of 16 columns, and a column of 8 words is one
macro. No mode holds a whole row. Each mode moves columns at the rate it
needs, and each macro sees at most one access per clock.

* Capture: the packer appends the words of each beat at the fill level of a
  window of a few columns (four at full size, where a beat of 16 lanes is 32
  words) and hands out every column that the beat completes. Column ``c``
  comes out at window place ``c`` modulo the window size, and each macro
  listens to one place, so no column needs steering. A beat can complete the
  last columns of one row and the first of the next, so each macro gets its
  own row address. A trajectory record goes straight to all 16 macros in the
  clock it arrives.
* Drain: one column read gives two AXI beats. A head register sends them and
  a second register holds the column read ahead, so the beats stay back to
  back on W even when W stalls.
* Fill: the first beat of a column waits in a 128-bit register, and the
  column is written when the second arrives.
* Playback: each clock reads the columns of the next playback beat (four at
  full size, 1,024 bits), and the beat register takes them one clock later.
* Window: a read takes one column. A write reads its column and writes it
  back one clock later with the word replaced.

The columns written before a stop follow from this. A column is written in
the clock in which the packer hands it out, two clocks after its last beat was
at the capture input, unless a stop or soft reset comes in that clock. The
unit can be built with fewer columns (``CapCols``) for its layout run, where
one element and one beam fit in one column and one macro.

Cascade
-------

The cascade unit sits between the combiner and the beam output. The combiner
no longer rounds. It floors each exact sum to four guard bits below the output
LSB and saturates it to 24 bits, which is the link sample ``L`` of
doc/interface.rst. The cascade adds the upstream partial ``U`` when the role
asks for it and then rounds half up and saturates to 16 bits, with the
saturation flag, in one final stage. In the standalone and first roles that
stage takes ``L`` straight from the combiner. The combiner's shift and its
24-bit saturation now share one stage, so the standalone path keeps its
number of stages and its latency.

::

   combiner ─┬──────────────────────────────────────────► final ─► beam out
             │                                             round
             ├─► delay (RAM, CAS_LAG + 4) ─► adder ─► sum ───┘
             │                                 ▲  └──────────► cas_out (middle)
   cas_in ─► receive ─► elastic buffer ────────┘
             └────────────────────────────────────────────────► cas_out (first)

The unit is split into ``ndb_cascade_rx`` (receive and alignment),
``ndb_cascade_elastic``, ``ndb_cascade_delay``, ``ndb_cascade_sum`` (adder,
transmit and final rounding) and ``ndb_cascade_records`` (the record path),
with ``ndb_cascade`` around them. Its types are in ``ndb_cascade_pkg``.

**Delay.** A middle or last chip writes every combiner beat into the alignment
RAM and reads it back ``CAS_LAG`` clocks later. The index runs on every
clock, so the delay is counted in clocks, and the delayed beat's index is the
current one less the delay. Two write registers, the RAM read and an output
register make the beat reach the adder exactly ``CAS_LAG + 4`` clocks after it
left the combiner, that is ``CAS_LAG + 3`` clocks after its reference point.
A lag of zero would read the word being written, so it takes a bypass
register instead of the RAM. The sideband of each beat (valid, frame, bank,
overrange and capture flags, 14 bits at full size) sits in a 128-entry flop
array beside the RAM. An entry is cleared as it is read, and a soft reset
clears the whole array. New-bank flags that a soft reset clears go with the
next valid beat, as in the combiner.

**Receive.** Link inputs are registered, and two stages follow. The first
takes the distances of the arriving index to two references, and the second
forms the lag and sorts the beat. A local counter gives the clocks since the
last local frame passed the reference point, so pairing a marked beat needs
no index arithmetic. When the pair aligns the link, a counter is loaded with
the upstream index that a beat of the same lag would carry in each later
clock, and the lag of every later beat is the aligning lag plus half its
index distance to that counter. The beat right behind the aligning one uses
the aligning beat's index plus one step instead, because the counter loads in
that clock. Every index operation is split into 32-bit halves, as elsewhere
on the index path. The hop offset for ``CAS_OFFSET`` is formed in the two
clocks after alignment, and its two halves change in the same clock.

With frames at least 128 clocks apart, the local beat of an instant carried
the frame marker exactly when the lag equals the clocks since the last local
frame, so the marker check needs no index compare either. This holds for a
lag of zero or more. A beat that arrives ahead of its reference point (only
possible with ``CAS_LAG`` below 7) is sorted in the same clock all the same.
The receiver takes the frame flag at the combiner input, which leads the
combiner output by the combiner's eight clocks, and keeps the markers of the
next eight reference points in a shift register. A soft reset clears it, as
it clears the combiner's beats in flight.

**Elastic buffer.** Eight slots of 384 bits in flops, picked by bits [3:1] of
the beat's local index, with bits [7:4] as a tag. A beat is written two
clocks after it reaches the input flops, and the delayed local beat of the
same index reads it between one and eight clocks later. Every slot is read,
and cleared, once every eight clocks, so a beat outside the window cannot
match.

**Adder and transmit.** The adder stage adds ``U`` (or zero) to the delayed
local partial. A middle chip registers the 24-bit saturated sum onto
``cas_out`` when the beat is complete and sends nothing otherwise, so it drives
beat ``n`` in clock ``r + CAS_LAG + 4`` (``M = 4``). A first chip registers its
own combiner beat onto ``cas_out``, so its reference point is the clock in
which the beat is on ``cas_out``. The 25-bit sum is registered for the final
stage, which widens it by one bit before adding the rounding half.

**Record path.** ``ndb_cascade_records`` checks the 3-bit sequence number of
every arriving word and assembles words into records (``ndb_cascade_rec_rx``,
one per link), sends records as 8 or 5 words in consecutive clocks
(``ndb_cascade_rec_tx``), and keeps the merge (``ndb_cascade_merge``) with
its own and upstream FIFOs of 16 records in flops. The merge compares the
two heads in one clock and pops in the next, with the 56-bit sums split in
28-bit halves across the two clocks. ``ndb_cascade_ret`` holds the last
chip's queue of update records, which it stamps with ``A`` in the decision
clock, and on first and middle chips it takes update records from the
return link, turns ``APPLY`` into the full 64-bit index nearest the chip's
own, and forwards the words one clock later with the hop offset added to
``SNAP_INDEX`` and ``APPLY``. The merge's order, loss, duplication and
time-out rules are proved at a small size (doc/formal.rst).

**Engine in a cascade role.** The sequencer still walks snapshots and beams
in key order, and gives each beam of a snapshot a record: a pass, or a
frozen, dropped or trip-request record without a pass. Only a pass waits for
its beam's previous write-back, so a dropped snapshot costs the sequencer a
few clocks, not a pass. Records leave through a queue of 16 at most once
every 8 clocks. Each beam has its own u buffer in a cascade role, because a
pass holds its ``u`` from its end until its update is applied, about 250
clocks later on four chips. The held commit of each beam sits in
``ndb_commit_hold``. ``ndb_adapt_hold`` matches update records to held
passes by key and acts in the clock of ``A`` (it compares ``A`` with the
index of the next clock and registers the action). On the last chip
``ndb_adapt_decide`` feeds merged records through the standalone step stage
and reciprocal, which the chip's own passes no longer use, and keeps ``p``,
the commit countdowns and the acquisition counts.

The snapshot former hands a dropped snapshot to the engine as a descriptor
without data, with the events that it leaves attached in the same way as to
a taken snapshot. The engine's queue holds two descriptors, so while it works
on a snapshot whose passes wait for their updates, the dropped ones behind
it wait in the former, in a ring of 24 entries in flops (index, events and
page masks, 92 bits each at four beams) with a count. The descriptor
register takes the head whenever the channel is free, and a capture or a
lone event goes only when the ring is empty. A lone event also waits for a
drop pushed in its own clock. This keeps the descriptors in sample order. The
former reports to the page locks every page that a waiting event of a beam
selects, in the slot, the ring or the descriptor register, and keeps a count
of queued events per beam and page for the ring. Two events of a beam that
are merged into one, in the former or in the engine's queue, keep a mask of
both pages, so the earlier event's page stays locked until the engine
applies the merged event. The depth is argued in doc/interface.rst (Record
protocol, Dropped snapshots).

A trip in the clock of ``A`` reaches every pass of its beam that has started
by then. A pass whose record is still queued, or is pushed in that clock or
the next, leaves as a frozen record, its key is never registered, and the
beam starts no pass from the next clock on until the tail has reported the
trip. The shadow banks have one commit port. The held commit of an update is
written in the clock of its ``A``, and a guard commit that meets it waits in
``ndb_commit_hold`` for the next free clock. The beam freezes in the clock in
which its guard commit is written.

**Latency.** Standalone and first chips keep the single chip's 20 clocks
from the latest lane to the beam output (``uc2_bitexact`` in ``make test``
reports it). A middle or last chip adds the delay and the sum register.
Counting the stages above, with every ``CAS_LAG`` set to its measured lag,
the last of four chips on 16-clock hops has lags of 16, 36 and 56 and drives
its beam output 61 clocks after the first chip's reference point, 81 clocks
after the latest lane. No test measures this figure yet.
