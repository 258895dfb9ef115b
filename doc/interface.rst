Narmada-DBF interface specification
===================================

Narmada-DBF forms four beams from sixteen antenna elements. Every clock it
takes two complex samples per element, passes them through a per-element
calibration equalizer and forms each beam as a space-time dot product
``y = wᴴx`` over sixteen elements and four taps. The weights ``w`` come from
firmware or from the on-chip adaptation engine. This page says what is seen at
the ports and in the registers, exactly enough to build the reference model
and the tests from it. Sizes are given for the full build (16 elements, 4
beams). A reduced build (parameters ``NumElem``, ``NumBeam`` and ``CapRows``
of ``ndb_top``) has the same behaviour with fewer lanes and beams, and may have
fewer capture rows.

All ports are synchronous to ``clk`` (368.64 MHz). Sample index ``n`` counts
samples at 737.28 Msps. In this page ``rnd(v, s)`` is ``floor((v + 2^(s-1)) /
2^s)`` for ``s > 0`` and ``v`` for ``s = 0`` (round half up, arithmetic shift),
and ``satN(v)`` clamps ``v`` to the ``N``-bit two's complement range. Complex
values are processed as separate real and imaginary integers, and a complex
product is always the exact four-multiplier result.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 368.64 MHz
   * - ``rst_n``
     - in
     - 1
     - Block reset, active low, asynchronous assertion, synchronized release
   * - ``lane_data``
     - in
     - 16 × 48
     - Lane ``l`` at bits ``[48l+47:48l]``: sample 0 I ``[11:0]``, sample 0 Q
       ``[23:12]``, sample 1 I ``[35:24]``, sample 1 Q ``[47:36]``, two's
       complement. Sample 0 is the earlier one
   * - ``lane_valid``
     - in
     - 16
     - Lane word valid
   * - ``lane_marker``
     - in
     - 16
     - Sample 0 of this word starts a frame
   * - ``frame_pulse``
     - in
     - 1
     - SYSREF-aligned frame pulse, one clock
   * - ``m_axis_tdata``
     - out
     - 4 × 64
     - Beam ``b`` at bits ``[64b+63:64b]``: sample 0 I ``[15:0]``, sample 0 Q
       ``[31:16]``, sample 1 I ``[47:32]``, sample 1 Q ``[63:48]``
   * - ``m_axis_tvalid``
     - out
     - 4
     - Beat valid per beam
   * - ``m_axis_tready``
     - in
     - 4
     - Sink ready per beam
   * - ``m_axis_tuser``
     - out
     - 4 × 8
     - Beam ``b`` at ``[8b+7:8b]``, see Beam outputs
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot``, ``prdata``, ``pready``, ``pslverr``
     - 
     - 18, 1, 1, 1, 32, 4, 3, 32, 1, 1
     - APB4 slave. ``pprot`` is ignored
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - 
     - data 128, address 64, ID 4
     - AXI4 master for capture drain and fill
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero
   * - ``cas_*``, ``ret_*``
     - 
     - 
     - Cascade links, see Multi-chip cascade


The top module and its port names are:

.. code-block:: systemverilog

   module ndb_top #(
       parameter int unsigned NumElem = 16,
       parameter int unsigned NumBeam = 4
   ) (
       input  logic                      clk,
       input  logic                      rst_n,
       input  logic [NumElem*48-1:0]     lane_data,
       input  logic [NumElem-1:0]        lane_valid,
       input  logic [NumElem-1:0]        lane_marker,
       input  logic                      frame_pulse,
       output logic [NumBeam*64-1:0]     m_axis_tdata,
       output logic [NumBeam-1:0]        m_axis_tvalid,
       input  logic [NumBeam-1:0]        m_axis_tready,
       output logic [NumBeam*8-1:0]      m_axis_tuser,
       input  logic [17:0]               paddr,
       input  logic                      psel,
       input  logic                      penable,
       input  logic                      pwrite,
       input  logic [31:0]               pwdata,
       input  logic [3:0]                pstrb,
       input  logic [2:0]                pprot,
       output logic [31:0]               prdata,
       output logic                      pready,
       output logic                      pslverr,
       output logic [3:0]                m_axi_awid,
       output logic [63:0]               m_axi_awaddr,
       output logic [7:0]                m_axi_awlen,
       output logic [2:0]                m_axi_awsize,
       output logic [1:0]                m_axi_awburst,
       output logic                      m_axi_awlock,
       output logic [3:0]                m_axi_awcache,
       output logic [2:0]                m_axi_awprot,
       output logic [3:0]                m_axi_awqos,
       output logic                      m_axi_awvalid,
       input  logic                      m_axi_awready,
       output logic [127:0]              m_axi_wdata,
       output logic [15:0]               m_axi_wstrb,
       output logic                      m_axi_wlast,
       output logic                      m_axi_wvalid,
       input  logic                      m_axi_wready,
       input  logic [3:0]                m_axi_bid,
       input  logic [1:0]                m_axi_bresp,
       input  logic                      m_axi_bvalid,
       output logic                      m_axi_bready,
       output logic [3:0]                m_axi_arid,
       output logic [63:0]               m_axi_araddr,
       output logic [7:0]                m_axi_arlen,
       output logic [2:0]                m_axi_arsize,
       output logic [1:0]                m_axi_arburst,
       output logic                      m_axi_arlock,
       output logic [3:0]                m_axi_arcache,
       output logic [2:0]                m_axi_arprot,
       output logic [3:0]                m_axi_arqos,
       output logic                      m_axi_arvalid,
       input  logic                      m_axi_arready,
       input  logic [3:0]                m_axi_rid,
       input  logic [127:0]              m_axi_rdata,
       input  logic [1:0]                m_axi_rresp,
       input  logic                      m_axi_rlast,
       input  logic                      m_axi_rvalid,
       output logic                      m_axi_rready,
       output logic                      irq,
       input  logic                      cas_in_valid,
       input  logic                      cas_in_marker,
       input  logic [63:0]               cas_in_index,
       input  logic [NumBeam*96-1:0]     cas_in_data,
       input  logic                      cas_in_rec_valid,
       input  logic [31:0]               cas_in_rec,
       output logic                      cas_out_valid,
       output logic                      cas_out_marker,
       output logic [63:0]               cas_out_index,
       output logic [NumBeam*96-1:0]     cas_out_data,
       output logic                      cas_out_rec_valid,
       output logic [31:0]               cas_out_rec,
       input  logic                      ret_in_valid,
       input  logic [31:0]               ret_in_rec,
       output logic                      ret_out_valid,
       output logic [31:0]               ret_out_rec
   );

Every output is driven by a flop or by a fixed value. No output depends
combinationally on an input.

Lane input and alignment
------------------------

A lane word is taken in every clock whether ``lane_valid`` is high or not. The
ingest aligns the lanes to the frame pulse as follows.

1. After ``rst_n`` is released, after a soft reset ends, after a ``CMD.REALIGN``
   write and after a loss of alignment with ``CTRL.AUTO_REALIGN`` set, the
   ingest is unaligned. Its lane FIFOs are empty and the element stream is
   invalid.
2. Frame pulses in clocks 0 to 15 after ``rst_n``, and in the 16 clocks from
   the one in which the ``CTRL`` write that ends a soft reset completes, are
   ignored. The first frame pulse after that, in clock ``P``, starts an
   alignment with the ``ING_CFG.RELEASE_DELAY`` and ``FRAME_PERIOD`` of that
   clock. The lanes unmasked in clock ``P`` take part, and the others stay
   at zero until the next alignment even if they are unmasked meanwhile.
3. Each taking part lane ``l`` starts writing its FIFO in the first clock
   ``m_l ≥ P`` in which both ``lane_valid`` and ``lane_marker`` are high, and
   writes one word every clock from then on, a word with ``lane_valid`` low as
   zero.
4. In clock ``R = P + ING_CFG.RELEASE_DELAY`` the ingest checks that every taking
   part lane has started (``m_l ≤ R``). If so, the lanes are released together.
   The reads start in clock ``R + 1`` with the words written in clock ``m_l``,
   so the first valid beat carries the marked word of every lane, and the
   stream stays valid, one beat per clock, until alignment is lost.
   ``ALIGN_CNT`` counts, ``STATUS.ALIGNED`` is set and ``IRQ_STATUS.ALIGNED``
   is raised.
5. If a lane has not started by ``R``, a marker error is counted for it, and the
   ingest waits for the next frame pulse after ``R``.

With a release delay ``D`` the lanes' markers may lie anywhere in clocks ``P``
to ``P + D``, so ``D = 8`` tolerates 8 clocks of lane-to-lane skew. A FIFO
holds ``R + 1 - m_l`` words, at most 16. Counting clocks as for the sample
index, the first valid beat is at the ingest output in clock ``R + 4``, so its
sample 0 has index ``2R + 8``. The latency from the latest lane's
marked word to the beam output is fixed and is measured by the top-level test
(limit 48 clocks with ``D = 0``).

``FRAME_PERIOD`` and ``RELEASE_DELAY`` are taken at the start of an alignment, so a change applies from
the next alignment on.

While aligned, from clock ``R + 1`` on, each taking part lane that is not
masked is checked in every clock (a lane masked later is no longer checked, so
a failed element can be masked without disturbing the others):

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
   * - ``lane_valid`` low
     - The word is written as zero. ``VALID_ERR_CNT[l]`` and
       ``LANE_VALID_ERR[l]`` are set, ``IRQ_STATUS.LANE_ERROR`` is raised.
       Alignment is kept
   * - ``FRAME_PERIOD`` not zero and ``lane_marker`` differs from the expected
       marker (high exactly in clocks ``m_l + k·FRAME_PERIOD``), in a clock
       with ``lane_valid`` high
     - ``MARKER_ERR_CNT[l]`` counts, ``LANE_MARKER_ERR[l]`` is set,
       ``IRQ_STATUS.LANE_ERROR`` is raised. With ``CTRL.AUTO_REALIGN`` the
       alignment is lost, ``IRQ_STATUS.ALIGN_LOST`` is raised and the beat read
       in the clock of the error is the last valid one

A realignment, by command or on loss, discards the FIFO contents, so the
stream is invalid until the next release. The sample index runs on through all
of this.

Element stream and sample index
-------------------------------

The ingest output carries one beat per clock. The beat in clock ``c`` has
index ``n = 2c`` for sample 0 and ``2c + 1`` for sample 1, whether it is valid
or not. Clock ``c = 0`` is the third clock after ``rst_n`` is released, where
the first one begins with the first rising edge of ``clk`` at which ``rst_n``
is high. Every clock named in this page is counted this way, so the sample
with index ``n`` is at the ingest output in clock ``floor(n / 2)``. Nothing
else moves the index. ``INDEX_LO`` and ``INDEX_HI`` read it.

Every downstream unit sees the beat with its index, so a sample keeps its
index through the equalizer, combiner and beam outputs. The beam outputs carry
no index, and firmware finds slot boundaries through ``FRAME_INDEX``, the index
of the last valid beat whose sample 0 carried the frame marker of a lane
taking part.

Per sample the ingest sets an overrange flag when the I or Q value of any
unmasked element is at full scale (``-2048`` or ``2047``). ``OVR_CNT[l]`` counts
those samples per lane (0 to 2 per clock, valid beats only) and
``LANE_OVR[l]`` is set. A masked lane outputs zero and raises no flag. The
effective mask is ``ELEM_MASK``. An APB write to it applies from the beat at
the ingest output in clock ``W + 2`` (``W`` as in Registers). A timed mask
change writes ``ELEM_MASK`` from its sample on, and when both meet in one
clock the timed change wins.

Invalid beats carry zero samples into the equalizer, which shifts them into
its delay line like any other beat. Its output for an invalid beat is the FIR
result on that zero input, and the combiner shifts that in. So the first valid
outputs after an alignment are formed with zero history once 16 invalid beats
have passed.

Equalizer
---------

Each element ``e`` has an 8-tap complex FIR. With raw sample ``x_e[n]``
(12-bit) and active coefficients ``c_e[t]`` (16-bit, ``t = 0`` to 7)

``z_e[n] = sat16(rnd(Σ_t c_e[t]·x_e[n-t], 11))``

so a coefficient of 16384 is unity gain and gives ``z = 8x``. In every clock in
which any calibrated sample of a valid beat saturates, ``EQ_SAT_CNT`` counts
one. After reset both banks hold ``c_e[0] = 16384`` and zero elsewhere.

The coefficients used for output ``z_e[n]`` are those active at sample ``n``.
An equalizer swap event at sample ``s`` copies every shadow coefficient into
the active bank, for all elements, from output sample ``s`` on (an odd ``s``
splits its beat). The shadow is left as it was, so firmware can change one
element and swap again. The shadow bank is the window ``WIN_EQ_SHADOW`` (word
``8e + t``, I in ``[15:0]``, Q in ``[31:16]``) and the active bank is read
through ``WIN_EQ_ACTIVE``.

Combiner
--------

Beam ``b`` at sample ``n`` is

``Y_b[n] = Σ_e Σ_{t=0..3} conj(w_b[4e+t])·z_e[n-t]``

``y_b[n] = sat16(rnd(Y_b[n], BEAM_CFG[b].SHIFT))``

with the weights active at sample ``n`` (entry ``k = 4e + t``). The sum is exact
(at most 39 bits). A sample that saturates sets its ``tuser`` flag and counts
in ``BEAM_SAT_CNT[b]`` (0 to 2 per clock). A write to ``BEAM_CFG[b].SHIFT``
takes effect between two beats (see Registers), so no beat mixes the old and
the new shift.
The growth and rounding plan is in doc/precision.rst. In a cascade the
final rounding moves behind the link adder and gives the same ``y`` in
standalone (see Multi-chip cascade). The reset shift of 15
gives unity gain for weights whose look-direction response is ``2^15``.
Weights scaled so that their largest component is near full scale need a
shift of 17 to keep the headroom that the null-depth study assumes.

Weight banks
------------

Each beam has an active and a shadow bank of 64 complex 16-bit weights in
flops. Both banks are zero after ``rst_n``. Firmware writes the shadow through
``WIN_WEIGHT_SHADOW`` (word ``64b + k``, I in ``[15:0]``, Q in ``[31:16]``) and
reads the active bank through ``WIN_WEIGHT_ACTIVE``. A write to the shadow of a
beam that is not frozen (``AD_STATUS.FROZEN`` low) completes with PSLVERR and
changes nothing, because the engine owns it.

A bank swap copies the shadow into the active bank. A scheduled or immediate
swap acts from its sample on, so an odd index uses the old bank for sample 0 and
the new one for sample 1 of that beat. An engine commit in auto-swap mode swaps
on the clock after the commit write, from the next beat on. The first output
sample formed with a new active bank carries the ``tuser`` new-bank flag, also
when the swap fell on an invalid beat (the flag then goes with the next valid
sample).

Beam outputs
------------

Each beam is an AXI4-Stream master. Each valid beat of the combiner output is
offered to a holding register per beam:

* if the register is empty, or its beat is accepted in this clock
  (``tvalid && tready``), the new beat is loaded;
* otherwise the new beat is dropped, ``BEAM_DROP_CNT[b]`` counts one and
  ``IRQ_STATUS.BEAM_DROP[b]`` is raised.

So with a continuous stream, ``N`` clocks of ``tready`` low cost exactly ``N``
beats, and the beat after the held one is the one that arrived in the clock it
was accepted. A held beat never changes or drops ``tvalid`` before it is
accepted.

.. list-table:: ``tuser`` of beam ``b``
   :header-rows: 1

   * - Bits
     - Meaning
   * - ``[1:0]``
     - Sample 0, sample 1 saturated in the combiner output
   * - ``[3:2]``
     - Sample 0, sample 1 is the first formed with a new active bank
   * - ``[5:4]``
     - Sample 0, sample 1 has an overrange flag on any element at tap 0
   * - ``[6]``
     - The beat is cascade incomplete, formed without the upstream partial
       (middle and last roles, see Multi-chip cascade)
   * - ``[7]``
     - Zero

Timed events
------------

Bank swaps, equalizer swaps, mask changes, engine control and capture start act
on an exact sample. Each comes from a command pushed into the schedule, or from
an immediate event. The ingest puts the event on the sample with the command's
index, and the owning unit acts when that sample reaches it.

.. list-table::
   :header-rows: 1

   * - Opcode (``CMD_OP.OPCODE``)
     - Operands
     - Effect from the tagged sample on
   * - 1 bank swap
     - ``MASK[19:16]`` beams
     - active ← shadow for each beam in the mask
   * - 2 equalizer swap
     -
     - active ← shadow for all elements
   * - 3 mask set
     - ``MASK[31:16]`` elements
     - ``ELEM_MASK`` ← mask
   * - 4 engine control
     - ``BEAM``, ``PAGE``, ``CLEAR_WA``, ``RUN``
     - snapshots at or after the index see the new page and run state
   * - 5 capture start
     -
     - first captured sample

Opcodes 0 and 6 to 15, ``RUN = 3``, a bank swap with an empty mask and a beam
that the build lacks are invalid.

Beam schedule
-------------

Firmware writes the index to ``CMD_INDEX_LO`` and ``CMD_INDEX_HI`` and pushes
the command by writing ``CMD_OP``. The queue holds 32 commands in index order.
Each target (each beam's bank, each beam's engine control, the equalizer, the
mask and capture) has one armed slot. A bank swap with several beams has one
target per beam.

A push completes with PSLVERR, counts in ``PUSH_REJECT_CNT`` and changes
nothing when any of these holds:

* the opcode or its operands are invalid, or the datapath is in soft reset;
* the queue is full;
* its index is below the index of the last accepted command, including one
  that has since left the queue, until a flush;
* one of its targets has a queued or armed command whose index plus
  ``SCHED_LOOKAHEAD`` is greater than the new index.

So commands may share an index when their targets differ, and the head can
always arm. Let ``I`` be the index of the beat at the ingest output. The head
arms when its index is at most ``I + SCHED_LOOKAHEAD``, and fires on the sample
with its index. The head is examined once per clock and waits while a slot of
one of its targets is still armed. A target's slot is free again from the
clock after the one in which it fires. A head whose index is below ``I + 16``
is late, is discarded, counts in ``LATE_CMD_CNT`` and raises
``IRQ_STATUS.LATE_CMD``. A lookahead below 16 is treated as 16. With 16 a head
arms only in the clock in which ``I + 16`` equals its index, so a command on an
odd index is late. ``EVENT_CNT`` counts fired targets. ``CMD.SCHED_FLUSH``
empties the queue and the armed slots and forgets the last accepted index.
``SCHED_STATUS`` gives the queue level (commands still queued, not those
already armed) and the armed slots, and
``SCHED_NEXT`` the head's index (all ones when the queue is empty).

A write to ``IMM_EVENT`` (``CMD_OP`` format) places the event on sample 0 of
the first beat whose index is at least ``I + 16`` and records that index in
``IMM_INDEX``. It is rejected with PSLVERR when the command is invalid, the
datapath is in soft reset, or one of its targets has a queued or armed command.
A queued command therefore never waits behind an immediate event.
``CMD.SCHED_FLUSH`` also cancels an immediate event whose slot has not yet
left, in the clock before its sample.

Adaptation
----------

Each beam adapts as a generalized sidelobe canceller in folded form,
``w = wd − B·wa``. Firmware writes a page per constraint set. The engine
updates ``wa`` on decimated snapshots with normalized LMS and commits ``w``
into the beam's shadow bank every ``K`` updates.

Snapshots
~~~~~~~~~

With ``ENG_CTRL.SNAP_EN`` set, the snapshot former takes a snapshot at sample
``SNAP_NEXT`` of the calibrated stream. Each snapshot lies ``2·SNAP_INTERVAL``
samples after the previous one, with the interval in force at that previous
snapshot (an interval below 8 is treated as 8). A snapshot at sample ``n``
holds ``x[4e+t] = z_e[n-t]``. Writing ``SNAP_NEXT_HI`` loads the 64-bit next
index, and ``SNAP_NEXT`` reads the value last written. If the next index has
already passed, the former steps it forward by ``2·SNAP_INTERVAL`` every three
clocks without snapshots until it lies ahead, so firmware should always write
a future index. A snapshot is dropped, counted in ``SNAP_DROP_CNT`` and raises
``IRQ_STATUS.SNAP_DROP`` when its beat is invalid or when both snapshot
buffers are still owned by the engine.

Engine-control events travel with the snapshots. An event at sample ``m`` is
attached to the next accepted snapshot at or after ``m``. It is sent alone
instead when that snapshot is dropped, when snapshots are disabled, or when a
second event for the same beam arrives first. The engine takes snapshots and
lone events in sample order. In a cascade role a dropped snapshot also goes
to the engine, carrying the events that it leaves (see Record protocol,
Dropped snapshots).

Pages
~~~~~

Each beam has two pages of 64 words, each word 64 complex 16-bit entries
(entry ``k = 4e + t``). Word 0 is ``wd`` and words 1 to ``L`` are the columns of
``B``, where ``L = AD_CFG.NUM_AUX`` (1 to 63, ``64 − M`` for ``M`` constraints,
clamped to ``4·NumElem − 1``, and 0 is taken as 1). Firmware fills the
staging window ``WIN_STAGING`` and writes ``PAGE_CMD`` with ``READ = 0`` to
copy it into one word, or with ``READ = 1`` to load the staging window from a
word. Bits outside ``WORD``, ``PAGE``, ``BEAM`` and ``READ`` are ignored. A
``BEAM`` that the build lacks completes with PSLVERR and does nothing. PREADY
stays low until the copy is done. The page store serves the
engine first, so a ``PAGE_CMD`` waits for a clock in which the engine does not
read a page. The engine leaves such a clock between passes, so the wait ends
within 80 clocks.

Let ``W`` be the clock in which a ``PAGE_CMD`` completes (PREADY high). A
command with ``READ = 0`` writes its word in clock ``W − 2``. It completes
with PSLVERR and writes nothing when its page is locked in clock ``W − 3``.
A command with ``READ = 1`` reads its word in clock ``W − 3`` and is never
refused for a lock. With the engine idle, a write takes six clocks and a read
seven, counting the APB setup clock as the first. Page ``p`` of beam ``b`` is
locked in a clock when either of these holds:

* beam ``b`` is not frozen and uses page ``p``;
* an engine-control event for beam ``b`` with ``PAGE = p`` is pending. It is
  pending from clock ``c + 8``, where ``c`` is the clock in which its sample
  is at the ingest output, through the clock in which the engine applies it
  (``AD_STATUS`` shows the change from the next clock on). A soft reset
  clears the event, and the lock then ends after clock ``S + 1``. An event
  with ``c + 8`` later than ``S`` is cleared before it becomes pending and
  locks nothing.

In the clock in which the engine applies an event, the beam still uses the
page and freeze state that it had before, so for an unfrozen beam both its
old page and the event's page are locked in that clock.

A command that is still in the schedule queue or in an armed slot locks
nothing. So a ``PAGE_CMD`` write to the page of an event that is not yet
applied is refused when it completes in clock ``c + 11`` or later, and one
that completes in clock ``c + 10`` or earlier is not refused on that event's
account. Firmware should therefore fill a page before it pushes the event that
selects it.

Pass arithmetic
~~~~~~~~~~~~~~~

Each snapshot gives one pass to every beam that is not frozen, in beam order.
A pass of beam ``b`` on its page ``c_j`` (word ``j``) computes, exactly in
integers unless ``rnd`` or ``sat`` says otherwise:

#. ``d = sat24(rnd(Σ_k conj(c_0[k])·x[k], 15))`` and, for ``l = 1..L``,
   ``u_l = sat24(rnd(Σ_k conj(c_l[k])·x[k], 15))``.
#. ``e = sat24(d − rnd(Σ_l conj(wa_l)·u_l, 20))``, where ``wa_l`` are 24-bit
   complex with 20 fraction bits.
#. ``q = Σ_l (Re(u_l)² + Im(u_l)²)``. If the power is marked for reload,
   ``p ← q``, otherwise ``p ← p + floor((q − p) / 2^s)`` with ``s =
   AD_STEP.SMOOTH``. The reload mark is set by ``rst_n``, soft reset,
   clear-wa and thaw.
#. ``D = p + AD_DELTA``, and ``D = 1`` if that is zero. ``n_z`` is the number of
   leading zeros of ``D`` as a 64-bit value and ``M = floor(D·2^n_z / 2^40)``,
   so ``2^23 ≤ M < 2^24``.
#. The reciprocal ``R ≈ 2^47 / M``: the seed is ``R_0 = floor(2^47 / ((129 +
   2i)·2^16))`` with ``i = floor(M / 2^17) mod 64``, then two Newton steps
   ``R_{j+1} = floor(R_j·(2^48 − M·R_j) / 2^47)``, and ``R = R_2``.
#. ``g = sat24(rnd(conj(e)·R, 24))``.
#. With step shift ``k`` and leakage shift ``ℓ`` of the current setting, and
   ``h = max(0, 43 + k − n_z)``, each weight becomes
   ``wa_l ← sat24(wa_l − rnd(wa_l, ℓ) + rnd(u_l·g, h))``, with the leakage term
   left out when ``ℓ = 0``.
#. ``N = Σ_l (Re(wa_l)² + Im(wa_l)²)`` of the new weights. If ``floor(N /
   2^24) > AD_GUARD`` the beam trips.

This is ``wa ← (1 − 2^−ℓ)·wa + 2^−k·u·e*/(δ + p)``. ``AD_DELTA`` must be at least
``2^20`` for the normalization to be exact. The current setting is the
acquisition one (``ACQ_MU``, ``ACQ_LEAK``) for the first ``AD_ACQ_LEN`` updates
after ``wa`` was cleared (by ``rst_n``, soft reset, clear-wa or a guard trip),
and the tracking one (``TRK_MU``, ``TRK_LEAK``) after that. Updates count only
while the beam runs. A thaw keeps ``wa`` and the count of acquisition updates
left, so a converged beam resumes with the tracking setting, and only a
cleared ``wa`` starts a new acquisition. The ``wa_l`` above ``L`` keep their
values, and take part again when ``L`` grows, until ``wa`` is cleared.

Commits
~~~~~~~

A pass commits when the beam's commit countdown is zero. The countdown is zero
after ``wa`` was cleared and reloads with ``AD_CFG.COMMIT_PERIOD`` (``K − 1``) at
each commit, so the first pass after a clear and then every ``K``-th pass
commit. A commit uses the ``wa`` that the pass started with:

``w[k] = sat16(c_0[k] − rnd(Σ_{l=1..L} c_l[k]·wa_l, 20))``

and writes all 64 weights into the beam's shadow bank in one clock, counts in
``AD_COMMIT_CNT`` and, with ``AD_CFG.AUTO_SWAP``, swaps on the next clock.
Otherwise a scheduled bank swap puts the weights live.

A commit that swaps itself (every commit in auto-swap mode, and every guard
commit) is live from sample 0 of the beat that enters the combiner in the
clock after the write. That is index ``2w − 10`` for a write in clock ``w``,
and ``A − 10`` for a commit applied at ``A`` in a cascade role (see Record
protocol). ``AD_SWAP_INDEX`` of the beam holds that index, the first sample
formed with the new weights, and is read coherently through its low word like
``FRAME_INDEX``. It reads all ones until the first such swap after
``rst_n`` and keeps its value through soft reset. The swap comes at most 2,048
samples after the index of the snapshot whose pass made the commit. A snapshot
waits behind at most one earlier snapshot, and each needs at most 280 clocks
of passes and 200 clocks of write-back and commit, so 1,024 clocks cover both
with margin. A guard pass repeated after a soft reset is the exception, and
goes live within 16 clocks of the soft reset's end instead. For example, with
``SNAP_INTERVAL`` 256 and a snapshot at sample 40,000, the auto-swap of its
commit reads back somewhere in 40,001 to 42,048, and the samples from that
index on are formed with the new weights.

A commit holds the constraints of its page to within rounding. Let firmware
make the page by rounding ``g_d·wd`` and ``g_b·B`` to 16 bits, where the exact
``wd`` and ``B`` meet ``c_mᴴ·wd = f_m`` and ``c_mᴴ·B = 0`` for every constraint
vector ``c_m``. Then every commit in which no weight saturates meets the
distortionless bound

``|c_mᴴ·w − g_d·f_m| ≤ (√2/2)·‖c_m‖₁·(2 + Σ_l |wa_l| / 2^20)``

where ``‖c_m‖₁ = Σ_k |c_m[k]|`` and ``wa`` is the one the commit used. The
terms are the rounding of ``wd``, the rounding of the commit and the rounding
of ``B`` as ``wa`` weighs it, each at most half an LSB in I and in Q. The bound
holds for derivative constraints (``f_m = 0``) as well.

Every commit also offers a trajectory record of the beam, its update count
(passes since ``rst_n``), the snapshot index and the 64 weights. With
``ENG_CTRL.TRAJ_PER_UPDATE`` a record is offered for every pass instead, with
the ``w`` formed from the ``wa`` that the pass started with, whether the pass
commits or not. The guard commit below is recorded only per commit, with the
count and index of the pass that tripped.

Engine control and freeze
~~~~~~~~~~~~~~~~~~~~~~~~~

The engine applies an engine-control event only after all work on earlier
snapshots is finished, commit writes included. Then the beam's page becomes
``PAGE``, ``CLEAR_WA`` clears ``wa`` and the commit countdown (so the next pass
commits ``w = wd`` of the new page), ``RUN = 1`` freezes and ``RUN = 2`` thaws
the beam. A thaw also sets the power reload mark, whether or not the beam was
frozen. ``AD_STATUS`` changes at that moment. A frozen beam takes no passes
and no commits, and its shadow bank belongs to firmware. ``rst_n`` leaves every
beam frozen on page 0 with ``wa = 0``. A soft reset keeps each beam's page and
freeze state and clears ``wa``, ``p`` and the countdowns as clear-wa does.

Divergence guard
~~~~~~~~~~~~~~~~

When a beam trips, its new ``wa`` is discarded and ``wa`` is cleared. The engine
then runs one pass that commits ``w = wd`` of the beam's page without a
snapshot and swaps it live on the next clock in either swap mode, with the
new-bank flag. The beam is then frozen, ``AD_STATUS.TRIPPED`` is set until the
next thaw, ``AD_TRIP_CNT`` counts and ``IRQ_STATUS.GUARD_TRIP[b]`` is raised.
The pass that tripped counts as an update with ``wa = 0``, and the guard commit
counts in ``AD_COMMIT_CNT``. A pass that trips still writes its own commit
first when its countdown is zero, and that commit counts in ``AD_COMMIT_CNT``
too and swaps in auto-swap mode like any other. A trip clears ``wa``, so it
also clears the commit countdown and restarts the acquisition count, and the
first pass after the thaw commits.

A pass ends in the clock in which it counts in ``AD_UPDATE_CNT``, and that is
when its trip is decided. A soft reset that begins before that clock aborts
the pass, which then neither updates nor trips, and the beam keeps running.
A pass that a soft reset aborts may already have written its commit, which
stays and counts. A trip that has been counted always completes, whatever
clock of its sequence a soft reset meets:

* the beam stays unfrozen and owned by the engine until the guard commit has
  been written, also through the soft reset;
* if the guard commit had not reached the shadow bank when the soft reset
  began, the engine runs the guard pass again once the soft reset ends, as
  the first thing it does;
* the commit, the swap on the next clock, the freeze, ``AD_STATUS.TRIPPED``,
  ``AD_TRIP_CNT`` and ``IRQ_STATUS.GUARD_TRIP[b]`` then follow as above, at
  most 16 clocks after the soft reset ends.

A guard commit written in the first clock of a soft reset is not repeated.

So from 16 clocks after the soft reset ends, a beam whose trip was counted
before the soft reset reads exactly as after a trip without one:

* its active and shadow banks (``WIN_WEIGHT_ACTIVE``, ``WIN_WEIGHT_SHADOW``)
  hold the guard commit ``w[k] = c_0[k]`` of its page, because ``wa = 0``;
* ``AD_STATUS`` has ``FROZEN`` and ``TRIPPED`` set, and ``PAGE`` is unchanged;
* the pass that tripped has counted once in ``AD_UPDATE_CNT``, the guard
  commit once in ``AD_COMMIT_CNT`` and the trip once in ``AD_TRIP_CNT``, also
  when the guard pass was repeated;
* ``IRQ_STATUS.GUARD_TRIP[b]`` is set and ``AD_SWAP_INDEX`` holds the index of
  the guard swap;
* the new-bank flag of the guard swap goes with the first valid beat formed
  with the new bank. When the swap came too late for that beat to reach the
  beam output before the soft reset, that is sample 0 of the first valid beat
  after it (see Reset).

Update rate
~~~~~~~~~~~

A pass takes ``L + 1`` clocks of page reads plus one idle clock, so a snapshot
with four beams at ``L = 63`` is processed in at most 280 clocks, and with a
snapshot interval of at most 256 clocks every beam is updated at least once per
400 clocks. The next pass of a beam waits until the write-back of its previous
pass is done, about 190 clocks after that pass started at ``L = 63``.

Covariance
----------

The covariance estimator takes spatial snapshots (tap 0, all elements) of the
raw stream (``COV_CFG.SOURCE = 0``, 12-bit values) or of the calibrated stream
(``SOURCE = 1``). With ``v = COV_INTERVAL`` (5 to 15, a value below 5 is
treated as 5) a snapshot is taken at every sample whose index is a multiple of
``2^(v+1)``, on valid beats only. For ``i ≤ j`` it accumulates the 136 entries

``P_ij = x_i·conj(x_j)``

exactly. In block mode (``MODE = 0``) a block is the ``2^N`` snapshots (``N =
LOG2_BLOCK``, 0 to 10) whose indices share ``floor(n / 2^(v+1+N))``, so blocks
are aligned to the index. A block is complete only when all its snapshots were
taken, so the block under way when ``ENABLE`` is set and a block with an
invalid beat at a snapshot sample are discarded. A complete block gives
``R_ij = sat32(rnd(Σ P_ij, N))``. In exponential mode (``MODE = 1``) each
snapshot updates ``A_ij ← A_ij + floor((P_ij·2^16 − A_ij) / 2^a)`` with ``a =
EXP_SHIFT``, starting from zero when enabled, and a ``CMD.COV_LATCH`` latches
``R_ij = sat32(rnd(A_ij, 16))``. With ``ENABLE`` clear it latches the estimate
of the last snapshot. ``CMD.COV_LATCH`` is ignored in block mode. A change of
``COV_CFG`` or ``COV_INTERVAL`` while enabled starts the estimate over as
setting ``ENABLE`` does.

A latched result sets ``COV_STATUS.VALID``, raises ``IRQ_STATUS.COV_READY`` and
records in ``COV_INDEX`` the index of its last snapshot. ``WIN_COV`` reads entry
``q`` (upper triangle in row order, ``q = 0`` for ``(0, 0)``, ``q = 1`` for
``(0, 1)`` and so on, numbered for 16 elements in every build) at words ``2q``
(real) and ``2q + 1`` (imaginary). The first read of ``WIN_COV`` holds the
readout copy (``COV_STATUS.HELD``) until ``CMD.COV_RELEASE``. While it is held,
blocks that complete and latch requests are counted in ``COV_MISSED_CNT`` and
not latched.

Each snapshot starts a pass over the accumulators, and a block's last snapshot
or a latch request starts a result pass that also writes the readout copy. A
result pass ends in clock ``F``. Unless the copy is held, the result is
latched then. ``WIN_COV``, ``COV_STATUS.VALID`` and ``COV_INDEX`` show it from
clock ``F + 1`` on, and ``IRQ_STATUS.COV_READY`` is set from clock ``F + 2``
on. While the copy is held, ``COV_MISSED_CNT`` has counted the result from
clock ``F + 2`` on instead. The passes end as follows.

.. list-table::
   :header-rows: 1

   * - Result
     - Its pass ends in clock ``F``
   * - Block
     - ``t + NumElem/2 + 13`` (``t + 21`` at full size), where ``t`` is the
       clock in which the block's last snapshot is at the estimator input:
       ``c`` for the raw source and ``c + 6`` for the calibrated source, with
       ``c`` the clock in which the sample is at the ingest output. A pass
       of the previous setup can delay it after a restart (see Restarts)
   * - Latch
     - ``W + NumElem/2 + 13``, where ``W`` is the clock in which the ``CMD``
       write completes (PREADY high). A snapshot pass under way delays it by
       at most ``NumElem/2 + 10`` clocks, and an earlier latch pass under way
       until that one has ended. After a restart, a block of the previous
       setup that still waits for its pass or is under way delays it in the
       same way until that block's pass has ended. A latch request while the
       copy is held starts no pass and has counted in ``COV_MISSED_CNT`` from
       clock ``W + 2`` on

A soft reset aborts every covariance pass that has not ended by clock
``S − 1``, snapshot passes and result passes alike. A block or latch whose
result pass is aborted is not produced. It changes neither the readout copy
nor ``COV_STATUS.VALID``, ``COV_INDEX``, ``IRQ_STATUS.COV_READY`` or
``COV_MISSED_CNT``, and it is not counted as missed. A result whose pass ended
in clock ``S − 1`` or earlier is kept, and its ``COV_READY`` or missed count
follows as usual. With ``I = 2S`` at full size, a complete block is therefore
kept when the index of its last snapshot is at most ``I − 44`` for the raw
source (``I − 56`` for the calibrated source) and lost when it is higher. A
``CMD.COV_LATCH`` written during a soft reset is ignored and not counted as
missed. After the soft reset the estimate starts over as it does when
``ENABLE`` is set.

Restarts
~~~~~~~~

Setting ``ENABLE``, or changing ``COV_CFG`` or ``COV_INTERVAL`` while enabled,
restarts the estimate in clock ``R``, the clock in which the write completes.
No snapshot is taken in clock ``R``, and the new setup takes its first snapshot
in clock ``R + 1`` at the earliest. The block under way is discarded, but a
complete block of the previous setup still gives its result, rounded with its
own ``LOG2_BLOCK`` and with its own ``COV_INDEX``. Only a soft reset aborts it.

A restart drops a latch request whose pass has not started by clock ``R``,
including a request made in clock ``R``. The dropped request gives no result,
changes nothing and is not counted in ``COV_MISSED_CNT``, as at a soft reset.
A latch pass that has started by clock ``R`` completes with the estimate of
the previous setup. Without a pass in the way a latch pass starts in clock
``W + 1``, so a latch whose ``CMD`` write completes in clock ``R − 1`` or
earlier is kept, and one in clock ``R`` is dropped. Firmware that needs the
latched estimate of the old setup should wait for ``COV_READY`` before it
writes ``COV_CFG``.

The passes share the MAC lanes and the accumulators. A pass issues one row
per clock for ``NumElem/2 + 1`` clocks, and each row takes another 11 clocks
to write back its accumulator and the readout copy, so a second pass could
only overlap the first with a second set of lanes and accumulators. Away from
a restart the snapshots are far enough apart for every block's pass to start
in clock ``t + 1``. After a restart, however, a pass begun earlier can still
be under way at the last snapshot ``t`` of a block of the new setup. It can be
a pass of the previous setup, because the calibrated stream offers a sample
six clocks after the raw stream, a latch pass that started shortly before
``R``, or a snapshot pass of the new setup that one of these has delayed. The
block's pass then waits for it, and its result ends later than the table
above gives:

* When the pass in the way is a result pass (a block of the previous setup or
  a latch) that ends in clock ``F'``, the block's pass ends in clock
  ``F = max(t, F') + NumElem/2 + 13``.
* In every case ``F ≤ t + NumElem + 24`` (``t + 40`` at full size).

For example, take a raw block whose last snapshot is at the estimator input in
clock ``t0``, so that its result ends in ``t0 + 21``, and a ``COV_CFG`` write
that switches to the calibrated source with ``LOG2_BLOCK = 0`` and completes
in clock ``t0 + 1`` to ``t0 + 5``. The calibrated snapshot of the same sample
is taken in clock ``t0 + 6`` and is a complete block of the new setup, and its
result ends in clock ``t0 + 42`` instead of ``t0 + 27``.

A block of the previous setup whose pass still waits in clock ``R`` holds off
the new setup. A snapshot sample of the new setup in a clock up to and
including the one in which that pass starts (``F_b − NumElem/2 − 12``, where
``F_b`` is the end of the block's pass) is not taken. The block of the new
setup that contains such a sample is therefore incomplete and discarded, and
in exponential mode the estimate starts from the next snapshot.

Capture and playback
--------------------

The capture buffer holds 256 rows of 4,096 bits (1 Mbit). Each row is 16
columns of 256 bits, and column ``c`` holds words ``8c`` to ``8c + 7`` of the
row (bits ``256c`` upward). A reduced build may have fewer rows, a power of
two given by ``CapRows``, and ``CONFIG.CAP_ROWS`` reads the row count of the
build. Samples are stored as 32 bits (I in the low half, Q in the high half,
raw values sign-extended to 16 bits).
One state machine runs one mode at a time, selected by ``CAP_CTRL.MODE`` and
started by writing 1 to ``CAP_START``. A ``CAP_START`` write that starts no
defined operation (``MODE`` 0 or 5 to 7, a value other than 1 or 2, a stop
while idle, a start while busy) is ignored, without PSLVERR. A write to
``CAP_CTRL``, ``CAP_LANES``, ``CAP_LENGTH`` or ``CAP_ADDR`` while busy applies
from the next start.

.. list-table::
   :header-rows: 1

   * - Mode
     - What it does
   * - 1 capture
     - Writes ``CAP_LENGTH`` rows from the source, starting at the first valid
       beat after the start, or at the capture event with ``ON_EVENT``, and
       skips invalid beats. Element sources pack, per beat, sample 0 of the
       lanes of ``CAP_LANES`` in ascending order and then sample 1 of the same
       lanes, and the words run on from row to row. An event on sample 1
       starts an element capture with that sample. The beam source packs the
       64-bit beat of beam 0 to ``NumBeam − 1`` per valid beat, from the beat
       that carries the event. The trajectory source writes one row per record,
       from the first record after the start or, with ``ON_EVENT``, the first
       whose snapshot index is at or after the event: bits ``[1:0]`` beam,
       ``[63:32]`` update count, ``[127:64]`` snapshot index, and the 64
       weights from bit 128
   * - 2 drain
     - Writes rows 0 to ``CAP_LENGTH − 1`` to system memory from ``CAP_ADDR``
   * - 3 fill
     - Reads system memory from ``CAP_ADDR`` into rows 0 to ``CAP_LENGTH − 1``
   * - 4 playback
     - Replaces the lane data at the ingest with rows 0 to ``CAP_LENGTH − 1``
       (raw all-lane element capture format, the low 12 bits of I and Q),
       looping until stopped

A ``CAP_LENGTH`` of 0 or above the row count means the row count (256 rows in
the full build). Writing 2 to ``CAP_START`` stops capture and playback at once,
and drain and fill after their outstanding transactions. Drain and fill use
INCR bursts of up to 16 beats of 128 bits, at most 4 outstanding write bursts
and 4 outstanding read bursts, with ID 0, cache type ``0011`` and zero lock,
protection and QoS. A burst ends at the next 256-byte boundary at the latest,
so no burst crosses a 4 KB boundary and every burst has 16 beats when
``CAP_ADDR`` is 256-byte aligned. ``CAP_ADDR`` must be 16-byte aligned, and its
low four bits are ignored. A SLVERR or DECERR response stops the transfer once
the outstanding responses are in, sets ``CAP_STATUS.ERROR`` and ``RESP``,
records the burst address in ``CAP_ERR_ADDR`` and raises
``IRQ_STATUS.CAP_AXI_ERR``. Every finished operation, also one ended by a stop,
sets ``CAP_STATUS.DONE`` and raises ``IRQ_STATUS.CAP_DONE``. ``WIN_CAPTURE``
reads and writes the buffer while the state machine is idle (word ``w`` holds
row ``floor(w / 128)``, bits ``32·(w mod 128)`` upward). Words of rows past the
row count are unmapped. An access while it is busy completes at once with
PSLVERR. A soft reset waits for outstanding AXI transactions, then returns the
state machine to idle without setting ``DONE``, and a start written during a
soft reset is ignored.

Capture and fill write the buffer in whole columns, so a stop never leaves a
column partly written, but it can leave a row partly written. A capture
stopped by ``CAP_START = 2`` or by a soft reset writes the columns completed
before the stop and leaves every later column of the row in progress, and
every later row, as they were. Let ``T`` be the clock in which the stopping
``CAP_START`` write completes, or ``S`` for a soft reset. An element or beam
capture writes every column whose last word was carried by a beat that was at
the capture input in clock ``T − 3`` (or ``S − 3``) or earlier. The capture
input sees the beat of sample index ``n`` in clock ``c`` for the raw source,
``c + 6`` for the calibrated source and ``c + 15`` for the beams. For example,
a raw capture of three lanes packs six words per beat, so its second beat
completes column 0 of row 0. If that beat was at the capture input in clock
``T − 3`` and the next one in ``T − 2``, the stop leaves row 0 with column 0
written and columns 1 to 15 as they were. A trajectory row is written whole,
and it is written when its record was offered in clock ``T − 1`` (or
``S − 1``) or earlier.

A fill writes a column once both of its 128-bit beats have arrived with an
OKAY or EXOKAY response. A stop by ``CAP_START = 2`` or a soft reset issues no
further burst, but the beats of the bursts already issued are still taken, so
every column whose two beats arrive is written. After the first SLVERR or
DECERR response no beat is taken. A column that received only one beat keeps
its old content, and so does every later column. A ``WIN_CAPTURE`` write
changes exactly its own 32-bit word.

No register counts the columns written, and ``CAP_LENGTH`` keeps the value
that firmware wrote. Firmware that needs to know how far a stopped capture or
fill got can write a known pattern into the rows first and read them back
through ``WIN_CAPTURE``.

Fewer columns
~~~~~~~~~~~~~

The capture unit can be built on its own with fewer columns per row
(``CapCols``, a power of two from 1 to 16) for a layout run at a reduced size.
The block always has 16. A row then holds ``8·CapCols`` words
(``256·CapCols`` bits) and otherwise follows the rules above, with these
changes.

.. list-table::
   :header-rows: 1

   * - Function
     - Rule with ``CapCols`` columns
   * - Element and beam capture
     - Words run on from row to row at the row width of the build
   * - Trajectory capture
     - The record keeps its bit positions, so the row must hold
       ``128 + 128·NumElem`` bits
   * - Playback
     - A row holds ``8·CapCols / (2·NumElem)`` beats, so ``2·NumElem`` must
       not exceed ``8·CapCols``
   * - Drain and fill
     - ``2·CapCols`` beats per row, and rows follow each other in system
       memory every ``32·CapCols`` bytes
   * - ``WIN_CAPTURE``
     - Word ``w`` still holds row ``floor(w / 128)``, bits
       ``32·(w mod 128)`` upward, and words with ``w mod 128`` of
       ``8·CapCols`` or more are unmapped

The build also needs at least as many columns as the widest beat that the
packer takes in one clock fills (``2·NumElem`` or ``2·NumBeam`` words, in
columns of 8 words, rounded up to a power of two). One element and one beam
fit in one column.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. ``pstrb`` must be
``4'b1111`` for a write to a register or window, or the write completes with
PSLVERR and does nothing. A read of a write-only register returns zero, and a
write to a read-only register or window completes with PSLVERR and changes
nothing. An access to an unmapped address completes with PSLVERR, reads zero
and changes nothing. In a reduced build the registers, counters and window
words of lanes and beams that the build lacks are unmapped. ``ELEM_MASK`` then
holds only the bits of the build's lanes, and the others read zero.
``CAP_LANES`` keeps all 16 bits as written, and only the bits of the build's
lanes select lanes. Counters are 32-bit, saturate at ``2^32 − 1``, and any
write clears one. An APB access takes at least one wait state (PREADY low in
the first access clock). The wait is bounded: ``PAGE_CMD`` at most 80 clocks,
every other access at most 4 clocks.

Let ``W`` be the clock in which an access completes (PREADY high). A read of a
register or counter returns the state of clock ``W − 1``. A write to a
register acts in clock ``W − 1``, so the register holds the new value from
clock ``W`` on, and a counter clear and a write-one-to-clear act in the same
clock. The accesses below act in other clocks. Window accesses are timed only
where this page says so (see Pages and When requests meet).

.. list-table::
   :header-rows: 1

   * - Access
     - Acts
   * - ``CMD_OP`` push, ``IMM_EVENT``
     - In clock ``W − 2``
   * - ``PAGE_CMD``
     - In clock ``W − 2`` for a write of a page word, ``W − 3`` for a read
       (see Pages)
   * - ``CMD.SCHED_FLUSH``, ``CMD.COV_LATCH``, ``CMD.COV_RELEASE``,
       ``CAP_START``, ``ELEM_MASK`` and the load of ``SNAP_NEXT`` by a
       ``SNAP_NEXT_HI`` write
     - In clock ``W``
   * - ``WIN_COV`` read
     - In clock ``W − 3``. The read returns the readout copy of that clock,
       and the first read holds the copy from that clock on, so a result
       whose pass ends in that clock is missed. A result that ends in clock
       ``F`` is therefore first read by an access that completes in clock
       ``F + 4``
   * - ``CMD.REALIGN``
     - In clock ``W − 1``. A frame pulse in clock ``W − 1`` is then ignored,
       and an attempt whose ``R`` is ``W − 1`` or later is abandoned without
       a marker error
   * - ``CTRL.SOFT_RESET``
     - The soft reset holds from clock ``S`` (see Timed events at a soft
       reset) through clock ``W − 1`` of the write that clears it
   * - ``SCHED_LOOKAHEAD``
     - The head uses the new value from clock ``W + 4``
   * - ``BEAM_CFG[b].SHIFT``
     - From the beat whose sample 0 has index ``2W − 12``, which is at the
       combiner input in clock ``W``
   * - ``ENG_CTRL.TRAJ_PER_UPDATE``
     - For the passes whose weights are formed in clock ``W`` or later. In
       standalone a pass that commits writes its commit in the clock in which
       its weights are formed. In a cascade role a held commit offers its record under the setting of the
       clock in which it is written, so a change between a pass and its apply
       can give that pass two records or none

.. include:: registers.rst

Reset
-----

``rst_n`` resets the whole block. While it is low, and for three clocks after
its release (two in the synchronizer and one in the units' reset stages),
PREADY is low, every ``m_axis_tvalid`` and every AXI valid and ready output is
low, and lane words are not taken. The last of these three clocks is clock
``c = 0`` of the element stream, whose beat has index 0. After it, registers hold
their reset values, both weight banks are zero, both equalizer banks are
unity, and every beam is frozen on page 0. The pages and the capture buffer
are not cleared, so their content after ``rst_n`` is unspecified. Firmware
must write every page word that a beam will use, and a capture buffer row (by
a capture, a fill or through ``WIN_CAPTURE``) before it drains, plays back or
reads that row.

``rst_n`` is also the reset of the AXI4 and AXI4-Stream ports (``ARESETn``)
and of the APB port (``PRESETn``), so the AXI4 slave, the beam sinks and the
APB master must be reset with it. A drain or fill that ``rst_n`` cuts can
leave write bursts without their data and read bursts outstanding, and a slave
that is not reset would take the next transfers as those of the old bursts.

``CTRL.SOFT_RESET`` holds the datapath in soft reset while it is 1. It clears
the lane FIFOs and alignment, the equalizer and combiner pipelines, the
snapshot former (except its next snapshot index), the engine-control events not
yet applied, the engine's ``wa``, ``p`` and countdowns, the schedule queue,
slots and last index, the covariance accumulation and passes in flight (see
Covariance) and the capture state. It
keeps configuration, both weight and equalizer banks, pages, counters, each
beam's page and freeze state, the covariance readout copy and the sample
index. APB accesses work as usual during soft reset, except that pushes and
immediate events are rejected. A beat held in a beam output stays
valid until it is accepted. A beat that the soft reset clears in flight may or
may not have counted in ``OVR_CNT``, ``EQ_SAT_CNT``, ``BEAM_SAT_CNT`` and
``CAS_INCOMPLETE_CNT``. No new beat is taken until the soft reset ends, and
the first beat after it is the first valid beat of the next alignment.

A soft reset loses no new-bank flag. A flag whose beat has not reached its
beam output by clock ``S − 1`` (defined below), and the flag of a swap during
the soft reset, go with sample 0 of the first valid beat after the soft reset.

Timed events at a soft reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A soft reset starts in clock ``S``, the clock in which the ``CTRL`` write that
sets ``SOFT_RESET`` completes (PREADY high). Every timed event acts in one
clock for all of its targets, so a bank swap changes all beams of its mask
together and an event on sample 1 acts in the same clock as one on sample 0.
A soft reset cancels every event that has not acted by clock ``S − 1``. A
cancelled event has no effect on any of its targets, also after the soft reset
ends, and an event that acted keeps its effect.

The clock in which an event acts is counted from clock ``c``, the clock in
which its tagged sample (index ``n``, ``c = floor(n / 2)``) is at the ingest
output. With ``I = 2S``, the index at the ingest output in clock ``S``, this
gives the following outcome.

.. list-table::
   :header-rows: 1

   * - Event
     - Acts in clock
     - Completes for ``n`` below
   * - Mask set
     - ``c − 1``, on the tagged beat as it leaves the ingest
     - ``I + 2``
   * - Equalizer swap
     - ``c + 1``, at the equalizer input
     - ``I − 2``
   * - Bank swap
     - ``c + 6``, at the combiner input
     - ``I − 12``
   * - Capture start
     - ``c`` for the raw and trajectory sources, ``c + 6`` for the
       calibrated source, ``c + 15`` for the beams
     - ``I``, ``I − 12``, ``I − 30``
   * - Engine control
     - When the engine applies it, ``c + 7`` at the earliest
     - ``I − 14`` at most, and only if the engine applied it before clock
       ``S``, which ``AD_STATUS`` shows

A capture start that acted still leaves the capture idle, because the soft
reset returns the capture state machine to idle without setting ``DONE``.
``EVENT_CNT`` counts an event when it leaves its slot, in clock ``c − 1``, so it
also counts cancelled events whose ``n`` is below ``I + 2``. Firmware that
needs an event to complete should therefore let ``INDEX`` pass its index by
at least 64 before it sets ``SOFT_RESET``, and then read ``AD_STATUS`` for
engine control.

A soft reset aborts the engine's passes in flight, but a guard trip that has
already been counted still completes (see the divergence guard). It also
aborts every covariance pass that has not ended by clock ``S − 1`` (see
Covariance).

When requests meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one clock
     - Outcome
   * - Counter increment and APB clear
     - The counter reads zero afterwards, the increment is lost
   * - ``IRQ_STATUS`` write-one-to-clear and a new event on the same bit
     - The bit stays set
   * - Timed mask change and APB write of ``ELEM_MASK``
     - The timed change wins
   * - Bank swap and commit write for one beam
     - The swap copies the shadow as it was before the write, so the active
       bank is entirely old or entirely new, and the commit goes live at the
       next swap
   * - APB shadow write and bank swap for one beam
     - The swap copies the shadow as it was before the write
   * - APB equalizer shadow write and equalizer swap
     - The swap copies the shadow as it was before the write
   * - APB shadow write and commit write for one beam
     - Cannot meet, the APB write is rejected while the engine owns the shadow
   * - APB read of an active window and a swap of that bank
     - Order free, the read returns the bank from before or after the swap
   * - Push and the head firing or being discarded
     - Both take effect, the push sees the queue after the head left
   * - ``CMD.SCHED_FLUSH`` and a slot firing
     - The slot fires, then the flush empties the queue and slots
   * - ``CMD.SCHED_FLUSH`` and a late head
     - The flush empties the queue, and the head is not counted as late
   * - Engine page read and ``PAGE_CMD`` on one page macro
     - The engine goes first and ``PAGE_CMD`` waits, at most 80 clocks. The
       write then takes place in clock ``W − 2`` and checks the page locks
       of clock ``W − 3`` (see Pages)
   * - ``PAGE_CMD`` write and an engine-control event for its page
     - The write is refused when the event is pending in clock ``W − 3``, so
       an event that becomes pending in the clock before the write still
       blocks it

Multi-chip cascade
------------------

A cascade joins up to four chips in a chain so that their elements form the
beams of the whole array. Each chip forms the partial beams of its own
elements, adds the partial beams that arrive from the chip before it and sends
the sum on. The last chip rounds the total and drives the beam outputs. All
chips share ``clk``, the frame pulse and the lane frame markers, so one
instant reaches the ingest of every chip in the same clock, but each chip
counts its own sample index from its own ``rst_n`` release.

The block carries the full-rate half of the cascade (the partial-sum links,
their alignment, the cascaded beam path and the link errors) and the record
path of the distributed adaptation, which carries contribution records down
the chain and update records back up it (see Record words and Record
protocol).

Roles
~~~~~

``CAS_CTRL.ROLE`` selects what a chip does with its links.

.. list-table::
   :header-rows: 1

   * - ``ROLE``
     - Chip
     - Partial-sum link in
     - Partial-sum link out
     - Return link in
     - Return link out
   * - 0
     - Standalone (reset value)
     - Ignored
     - Zero
     - Ignored
     - Zero
   * - 1
     - First
     - Ignored
     - Own partial beams and own contribution records
     - Update records taken
     - Zero
   * - 2
     - Middle
     - Aligned and added, contribution records merged
     - Sum of own and upstream partials, merged records
     - Update records taken and forwarded
     - Forwarded update records
   * - 3
     - Last
     - Aligned and added, contribution records merged
     - Zero
     - Checked, then dropped
     - Own update records

Standalone is the single chip of the rest of this page, and every result
given for it holds unchanged. ``ROLE`` and ``CAS_LAG`` can be changed only
while ``CTRL.SOFT_RESET`` is set. A write to ``CAS_CTRL`` or ``CAS_LAG`` that
would change its value while ``SOFT_RESET`` is clear completes with PSLVERR
and changes nothing. A write of the value already held completes normally.

Firmware programs the same ``BEAM_CFG[b].SHIFT`` on every chip of a cascade.
A shift change through APB takes effect at a different beat on each chip, so
it belongs in a soft reset too.

Link ports
~~~~~~~~~~

The links are flat ports of ``ndb_top``, synchronous to ``clk``. They have no
backpressure and no handshake. Serializers and board lie outside the block and
add a fixed latency of up to 16 clocks per hop with no loss while the link is
up. Every output is driven by a flop, and changes only on a rising edge of
``clk``, also when ``rst_n`` is asserted between two edges. In the standalone
role, during ``rst_n`` (from the edge given in Reset and soft reset below) and
during a soft reset every link output is zero.

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port
     - Dir
     - Width
     - Description
   * - ``cas_in_valid``
     - in
     - 1
     - A partial-sum beat is present
   * - ``cas_in_marker``
     - in
     - 1
     - Sample 0 of the beat is frame-aligned (the beat carried a lane frame
       marker at the sender's ingest)
   * - ``cas_in_index``
     - in
     - 64
     - The sender's index of sample 0 of the beat
   * - ``cas_in_data``
     - in
     - ``NumBeam`` × 96
     - Beam ``b``, sample ``s`` (0 or 1): I at ``[(4b+2s)·24 +: 24]``, Q at
       ``[(4b+2s+1)·24 +: 24]``, link format
   * - ``cas_in_rec_valid``
     - in
     - 1
     - A record word is present
   * - ``cas_in_rec``
     - in
     - 32
     - Record word from the chip before
   * - ``cas_out_valid``, ``cas_out_marker``, ``cas_out_index``,
       ``cas_out_data``, ``cas_out_rec_valid``, ``cas_out_rec``
     - out
     - as the inputs
     - The same, towards the next chip
   * - ``ret_in_valid``, ``ret_in_rec``
     - in
     - 1, 32
     - Record word from the next chip
   * - ``ret_out_valid``, ``ret_out_rec``
     - out
     - 1, 32
     - Record word towards the chip before

Record words travel beside the beats with their own valid and are not tied to
any beat.

Link samples
~~~~~~~~~~~~

The partial beams travel as link samples of ``W = 24`` bits with ``G = 4``
guard bits below the output LSB. With ``Y`` the combiner's exact sum of a beam
sample (see Combiner) and ``s = BEAM_CFG[b].SHIFT``, the chip's own link
sample is

``L = sat24(floor(Y / 2^(s−4)))``

For ``s < 4`` the division is an exact left shift, ``L = sat24(Y·2^(4−s))``.
I and Q are treated alike and separately.

.. list-table::
   :header-rows: 1

   * - Role
     - Sends on ``cas_out_data``
     - Beam output ``y``
   * - Standalone
     - Nothing
     - ``sat16(floor((L + 8) / 16))``
   * - First
     - ``L``
     - ``sat16(floor((L + 8) / 16))``
   * - Middle
     - ``sat24(L + U)``
     - ``sat16(floor((L + U + 8) / 16))``
   * - Last
     - Nothing
     - ``sat16(floor((L + U + 8) / 16))``

``U`` is the upstream link sample of the same instant, or zero when the beat is
incomplete (see Link errors). ``L + U`` is the exact 25-bit sum. The
saturation flag in ``tuser`` and ``BEAM_SAT_CNT`` follow the final ``sat16``
of the chip's own beam output. The ``sat24`` of a middle chip's sum is not
flagged or counted, because it saturates only sums that lie at least 16 times
above the output range.

The final rounding is half up. Because its offset of 8 sits above the four
bits that the floor dropped, ``floor((floor(Y / 2^(s−4)) + 8) / 16)`` equals
``rnd(Y, s)`` for every ``s`` from 0 to 31, and a link sample saturates only
where the output saturates as well. So a standalone or first chip gives
exactly the ``sat16(rnd(Y, s))`` of the Combiner section, flag included. The
identity does not hold for convergent rounding (shift 5, ``Y = 81``:
``floor(81 / 2) = 40``, and 40/16 = 2.5 rounds to 2, where 81/32 = 2.53
rounds to 3), so the final rounding must stay half up.

A beam output of a middle chip is the beam of the array up to and including
that chip, and that of a first chip is its own partial beam. Firmware that
wants only the last chip's beams can leave the others' ``tready`` high and
ignore them.

Link timing and lag
~~~~~~~~~~~~~~~~~~~

Every valid local beat passes a reference point, the clock in which a first
chip drives it on ``cas_out``. The lag ``λ`` of an arriving upstream beat is
the number of clocks from the reference point of the local beat of the same
instant to the clock in which the upstream beat is at ``cas_in``. Two chips
wired directly have ``λ = 0`` on the hop after a first chip, and a link of
``d`` clocks gives ``λ = d``.

A first chip sends every valid local beat, with its own index and frame
marker. A middle or last chip delays its own partial stream by ``CAS_LAG``
beats in the alignment RAM before the adder. An arriving beat waits in an
elastic buffer of 8 beats until the delayed local beat of the same instant
reaches the adder, so it is on time when

``CAS_LAG − 7 ≤ λ ≤ CAS_LAG``

A middle chip drives the sum of local beat ``n`` on ``cas_out`` in clock
``r + CAS_LAG + M``, where ``r`` is the clock of the beat's reference point
and ``M`` is a fixed number of clocks, at most 4 and the same on every middle
chip. Its beam
outputs and those of a last chip follow the adder with the same fixed delay
as a standalone chip's follow its combiner, so the output timing never
depends on the link.

Firmware sets ``CAS_LAG`` to the lag that ``CAS_STATUS.LAG`` shows (see
Alignment). On the last of four chips with hops of 16 clocks and every
``CAS_LAG`` set to its measured lag, the latency from the latest lane's marked
word at the last chip to its beam output is at most 128 clocks. A standalone
or first chip keeps the 48-clock limit.

Alignment
~~~~~~~~~

A middle or last chip aligns its partial-sum link to the frame marker, as the
ingest aligns a lane. The link is unaligned after ``rst_n``, after a soft
reset and after a loss of alignment. While it is unaligned, an arriving beat
with ``cas_in_marker`` high is paired with the latest local beat that carried
the frame marker and passed the reference point in the same clock or in the
127 clocks before. If there is none, the marker is ignored. Otherwise, with
``λ`` the clocks between the two:

* ``CAS_STATUS.LAG`` takes ``λ`` and ``LAG_VALID`` is set;
* if ``CAS_LAG − 7 ≤ λ ≤ CAS_LAG``, the link aligns. ``CAS_OFFSET`` takes the
  upstream index minus the local index of the pair (64 bits, modulo
  ``2^64``), ``CAS_STATUS.ALIGNED`` is set, ``CAS_ALIGN_CNT`` counts and the
  marker beat is used as an on-time beat;
* otherwise the link stays unaligned and tries again at the next marker, so
  firmware can read the lag and program ``CAS_LAG`` in a soft reset.

``CAS_OFFSET`` is read coherently like ``FRAME_INDEX``. Reading
``CAS_OFFSET_LO`` captures the high word into ``CAS_OFFSET_HI``. The frame
period must be at least 128 clocks in a cascade, so the pairing is never in
doubt.

While aligned, each arriving beat with upstream index ``i`` belongs to the
local instant ``n = i − CAS_OFFSET``, and its lag is ``λ = (N − n) / 2``,
where ``N`` is the index of the local beat at the reference point in the
clock of arrival, valid or not. The index check sorts the beat:

.. list-table::
   :header-rows: 1

   * - Lag of the arriving beat
     - Outcome
   * - ``CAS_LAG − 7 ≤ λ ≤ CAS_LAG``, marker equal to the local beat's marker
     - On time. Stored and added to local beat ``n``
   * - ``CAS_LAG − 7 ≤ λ ≤ CAS_LAG``, marker different
     - Marker lost. Discarded, ``CAS_MARKER_LOST_CNT`` counts, the link is
       unaligned
   * - ``CAS_LAG < λ ≤ CAS_LAG + 128``
     - Late. Discarded, ``CAS_LATE_CNT`` counts, the link stays aligned
   * - Any other ``λ``, or ``N − n`` odd
     - Index error. Discarded, ``CAS_INDEX_ERR_CNT`` counts, the link is
       unaligned

Every beat is sorted in its clock of arrival, whatever its lag, and a beat
that costs the alignment leaves the link unaligned for the next beat that
arrives. With ``CAS_LAG`` below 7 the on-time window reaches below zero, so a
beat can be on time with ``λ < 0``, before its local beat has passed the
reference point. Its marker is then compared with the marker that the local
beat carries when it passes. A link never aligns at a negative lag, because
the pairing looks only at local beats that have already passed.

A beat that costs the alignment (marker lost or index error) and carries the
frame marker is then paired as above in the same clock, so an upstream chip
that restarted with a new index base is taken back at its first marker beat.
A realignment never moves any chip's sample index.

Link errors
~~~~~~~~~~~

A valid local beat of a middle or last chip is complete when an on-time
upstream beat of its instant was stored. Beats stored before a loss of
alignment are still added. Every other valid local beat is incomplete: its
upstream partial ``U`` is zero, every beam's beat carries ``tuser[6]``,
``CAS_INCOMPLETE_CNT[b]`` counts one beat for every beam and
``IRQ_STATUS.CAS_LINK_ERR`` is raised. This holds also before the first
alignment.

A middle chip sends only complete beats. For an incomplete beat it leaves
``cas_out_valid`` low, so the next chip sees a missing beat, and the last
chip flags every beam sample that lacks any chip's partial.

.. list-table::
   :header-rows: 1

   * - Link error
     - Counted in
     - Effect
   * - Missing beat: a valid local beat reaches the adder while the link is
       aligned, at or after the instant of the marker beat that aligned it,
       and no upstream beat of its instant was stored
     - ``CAS_MISSING_CNT``
     - Beat incomplete, alignment kept
   * - Late beat (see the table above)
     - ``CAS_LATE_CNT``
     - Its local beat has passed and counted as missing. Alignment kept
   * - Index error
     - ``CAS_INDEX_ERR_CNT``
     - Unaligned until the next marker beat
   * - Marker lost, also a marker on a beat whose local beat has none
     - ``CAS_MARKER_LOST_CNT``
     - Unaligned until the next marker beat
   * - Record word out of sequence on the partial-sum link
     - ``CAS_SEQ_ERR_CNT``
     - The record it belongs to is discarded (see Record protocol)
   * - Record word out of sequence on the return link
     - ``CAS_RET_SEQ_ERR_CNT``
     - As on the partial-sum link. A middle chip still forwards the word

Every count in these counters and in ``CAS_INCOMPLETE_CNT`` raises
``IRQ_STATUS.CAS_LINK_ERR``. For example, one beat dropped on the first hop
of a three-chip chain counts one missing beat on the middle chip, one
incomplete beat per beam there, and, because the middle chip does not send
that beat, the same again on the last chip. A lost marker on that hop leaves
the middle chip unaligned for one frame, so the last chip counts one frame of
missing beats while the middle chip counts one marker lost and one frame of
incomplete beats.

Because each arriving beat is sorted once, ``CAS_MARKER_LOST_CNT`` counts one
for every beat sorted as marker lost, and two marker losses never fall in one
clock. A standalone chip counts none of the link errors. A first chip counts
only ``CAS_RET_SEQ_ERR_CNT``, because it is the only receiver of the return
hop from the second chip.

Record words
~~~~~~~~~~~~

Record words carry the records of the distributed adaptation. Contribution
records go down the chain on ``cas_*_rec`` and update records come back on
``ret_*_rec``. Every word has this form:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - ``[31:29]``
     - ``SEQ``, sequence number of the word on its link
   * - ``[28]``
     - ``START``, first word of a record
   * - ``[27:0]``
     - Payload

A sender numbers its words 0, 1, 2 and so on modulo 8, from its ``rst_n`` or
the end of its soft reset. A receiver takes the first word after its own
``rst_n``, soft reset or role change as given, and from then on expects each
word to carry the previous word's ``SEQ`` plus one, modulo 8. A word that
does not counts one error and sets the expectation from its own ``SEQ``, so a
lost or repeated word counts exactly once on that hop. A sender that restarts
its numbering counts once too, unless its new numbers happen to follow on.
Because ``SEQ`` has 3 bits, a run of exactly 8 lost words, or of any multiple
of 8, leaves the next word in sequence, and the check does not see it.

The sequence check runs on every word that arrives in a cascade role that
receives on the link (middle and last on the partial-sum link, every cascade
role on the return link), whether or not the word is then taken into a
record. A middle chip sends merged records with its own numbers, so a word
lost on the partial-sum link is counted on that hop only. It forwards
return-link words with their numbers, so a word lost there is counted on that
hop and again on every later one.

The records of the distributed adaptation have these payloads. A record's indices are
the low 28 bits of a sample index in the receiving chip's own index, so each
hop subtracts the low 28 bits of its ``CAS_OFFSET`` (for update records going up,
adds them) modulo ``2^28``. Records are outstanding for far fewer than
``2^27`` samples, so the low bits identify them. A chip turns an apply index
into the full index nearest its own current index.

.. list-table:: Contribution record, partial-sum link, 8 words
   :header-rows: 1

   * - Word
     - Payload bits
     - Field
   * - 0
     - ``[1:0]``, ``[2]``, ``[3]``, ``[4]``, ``[5]``, ``[15:8]``,
       ``[7:6]`` and ``[27:16]``
     - ``BEAM``, ``VOID``, ``FROZEN``, ``TIMEOUT`` (made void by a merge
       time-out), ``FAULT`` (trip request), ``APPLIED`` (the chip's count of
       applied updates of the beam, modulo 256), zero
   * - 1
     - ``[27:0]``
     - ``SNAP_INDEX``, snapshot index
   * - 2, 3
     - ``[27:0]``
     - ``E_RE``, ``E_IM``: ``sat28(d_c − rnd(Σ_l conj(wa_l)·u_l, 20))``
   * - 4, 5
     - ``[27:0]`` each
     - ``Q`` bits ``[27:0]`` and ``[55:28]``: ``q_c = Σ_l (Re(u_l)² +
       Im(u_l)²)``
   * - 6, 7
     - ``[27:0]`` each
     - ``NORM`` bits ``[27:0]`` and ``[55:28]``: ``Σ_l (Re(wa_l)² +
       Im(wa_l)²)`` of the weights the pass started with

.. list-table:: Update record, return link, 5 words
   :header-rows: 1

   * - Word
     - Payload bits
     - Field
   * - 0
     - ``[1:0]``, ``[2]``, ``[3]``, ``[4]``, ``[9:5]``, ``[15:10]``,
       ``[27:16]``
     - ``BEAM``, ``VOID``, ``TRIP``, ``COMMIT``, ``LEAK`` (leakage shift of
       the current setting, 0 off), ``H`` (step shift ``h``), zero
   * - 1
     - ``[27:0]``
     - ``SNAP_INDEX``, snapshot index of the pass
   * - 2
     - ``[27:0]``
     - ``APPLY``, the apply index ``A``
   * - 3, 4
     - ``[27:0]``
     - ``G_RE``, ``G_IM``: ``g`` sign-extended from 24 bits

The sums of four chips fit: ``q_c`` and the norm are each below ``2^53``, so
their sum is below ``2^55``, and ``E_RE`` and ``E_IM`` of a standalone chip
saturate to 24 bits exactly as the Pass arithmetic's ``e``. Every field that
is zero in this table is sent as zero and ignored on receipt. Four records of
8 words per 64 clocks, the most that snapshots every 64 clocks can give, fill
half of a link's word slots.

Record protocol
~~~~~~~~~~~~~~~

In a cascade role a pass no longer updates ``wa`` at its end. It sends a
contribution record and holds its ``u_c`` and the commit it formed. The first
chip sends its records on ``cas_out_rec``. A middle chip merges each of its own
records with the arriving record of the same beam and snapshot and sends the
merged record on. The last chip merges too, decides the update exactly as a
standalone engine would, and sends one update record back for every merged
record. Each chip applies the update at the apply index ``A`` that the record
carries, in the same clock on every chip, and the last chip applies its own
update at ``A`` as well. In standalone ``A`` is the current index and nothing
of this section applies.

The record unit of ``ndb_cascade`` receives, merges, sends and forwards the
records, and the engine forms the contribution records, decides on the last
chip and applies the updates. The rules were model-checked in Murphi first
(see the formal page, section Cascade record protocol), and several of them
are there because the model, run without them, ends with two chips holding
different weights and no error. The numbers that the records carry are
defined in Distributed adaptation arithmetic.

**Record kinds.** Each chip in a cascade role sends exactly one contribution
record per snapshot and beam, in snapshot order and within a snapshot in beam
order. Passes keep that order too, so a pass that waits for the previous
update of its beam holds back the passes behind it, and the records of a
dropped snapshot wait behind those of earlier snapshots. The kind of a record
is given by word 0:

.. list-table::
   :header-rows: 1

   * - Kind
     - ``FAULT``
     - ``VOID``
     - ``FROZEN``
     - ``TIMEOUT``
     - Sent for
   * - Pass
     - 0
     - 0
     - 0
     - 0
     - A pass of the beam, with ``APPLIED`` and the numbers
   * - Frozen
     - 0
     - 1
     - 1
     - 0
     - A snapshot taken by the chip that the beam skips because it is
       frozen
   * - Dropped
     - 0
     - 1
     - 0
     - 0
     - A dropped snapshot, whether or not the beam is frozen
   * - Time-out void
     - 0
     - 1
     - any
     - 1
     - Formed only by a merge, see below
   * - Trip request
     - 1
     - 1
     - any
     - any
     - A disagreement found at a merge, or a snapshot of a beam marked by
       a reset (see Reset of one chip)

``FAULT`` decides first, so a record with ``FAULT`` set is a trip request
whatever its other bits. A pass, frozen or trip-request record carries the
sender's own ``FROZEN`` and ``APPLIED``. A dropped record carries both as
zero, whatever the beam's state, so it can leave as soon as the records of
earlier snapshots have left, without waiting for the beam's pending update.
The sums of every kind but a pass are zero, and every other field that the
kind does not use is sent as zero. A record's key is its
beam and snapshot index. Key ``(s1, b1)`` comes before ``(s2, b2)`` when
``s1 − s2`` modulo ``2^28``, read as a signed 28-bit number, is negative, or
when it is zero and ``b1 < b2``.

``APPLIED`` counts the updates that the chip has applied to the beam since its
``wa`` was last cleared, by ``rst_n``, a soft reset, clear-wa or a trip,
modulo 256.

**Words on the link.** A sender puts the words of one record on its link in
consecutive clocks, with no gap, and a middle chip forwards return-link words
with their clocks unchanged. A receiver takes a record when its ``START`` word
and the words after it arrive in consecutive clocks, each with the sequence
number that follows the one before (see Record words), until the record has
its 8 or 5 words. It discards the record, and counts it in
``CAS_REC_DROP_CNT``, when a clock inside it has no word, when a word is out
of sequence, or when a ``START`` word comes before it is complete. A word that
belongs to no open record is discarded and counted the same way. A ``START``
word with a sequence error still opens a new record.

The rule on gaps is needed because sequence numbers of 3 bits cannot see 8
lost words. Suppose the first chip sends two records back to back and the link
loses the last 3 words of the first and the first 5 of the second. Without the
rule, words 0 to 4 of the first record and words 5 to 7 of the second arrive
with sequence numbers that follow on, and form one well-formed record with the
first record's beam, snapshot and count and the second record's power and
norm. It merges like any other record, and every chip applies the wrong
update. On the return link the same loss across three update records can join
the header and ``A`` of one record to the ``g`` of another, and only the chips
after the loss apply that ``g``, while their counts stay equal to the
others'.

**Hops.** A middle or last chip takes contribution records only while its
partial-sum link is aligned, and subtracts the low 28 bits of ``CAS_OFFSET``
from ``SNAP_INDEX``. A middle or last chip sends update records, its own or
forwarded, only while its partial-sum link is aligned, and adds the low 28
bits of ``CAS_OFFSET`` to ``SNAP_INDEX`` and ``APPLY`` before it sends them. A
record that cannot cross a hop is discarded and counted in
``CAS_REC_DROP_CNT``. While a receiver takes no words (on the partial-sum
link while it is unaligned, before the rejoin point, or on the return link in
the discard after it, see Reset of one chip), each ``START`` word that
arrives counts one record there, and the other words are discarded without a
count. A middle chip forwards every return-link word that it takes, also one
of a broken record, one clock after it arrives, when its partial-sum link is
aligned in the clock in which the word arrives, counting the clock of the
marker beat that aligns it. It adds the offset to the words in positions 1
and 2 of the record being received and leaves ``SEQ`` and ``START`` as they
came. While its partial-sum link is unaligned it still takes update records
and gives them to its own engine. A record that straddles a change of
alignment therefore goes up in part, and the next chip discards it as
broken. An update record that it takes whole but could not forward whole
counts once, in the clock of its last word. A broken record
counts only as broken. Discards that fall in one clock (for example on both links) count one a
clock in the clocks that follow, so ``CAS_REC_DROP_CNT`` can trail them by a
few clocks.

**Merge.** A middle or last chip keeps two record FIFOs of 16 records each,
one for its own records and one for the records taken from ``cas_in``. A
record that arrives at a full FIFO is discarded and counted in
``CAS_REC_DROP_CNT``. An upstream head whose key is not after the key of the
last pop is stale, because its partner has already left by a time-out. An
own head can be stale too, when an upstream record timed out while the own
FIFO was empty and the own record of an earlier key came later, and it is
treated the same way. The merge decides in two clocks: in the first it
compares the heads, and in the second, if the heads are still those it
compared, it handles one stale head, or else pops at most once, by the first
of the rules below that applies.

A stale head is counted in ``CAS_STALE_CNT`` and discarded, unless it is a
trip request. A stale trip request is popped alone as a trip request
(``FAULT`` and ``VOID`` set, sums zero) once the merged record can leave, and
``CAS_DISAGREE_CNT`` does not count it. We keep it because an extra trip is
always safe, as the common thaw restarts the beam on every chip, while a lost
one lets a chip that missed a trip run on unseen. Its key can be at or before
the key of the last pop, so it is the one pop that breaks key order, and it
leaves the key of the last pop as it was. The rules for the other pops are:

#. When both heads have the same key, both are popped and merged.
#. When both heads have different keys, the head with the earlier key is
   popped alone as a trip request and ``CAS_DISAGREE_CNT`` counts. Records
   arrive in key order, so its partner was lost or the chips sample different
   snapshots.
#. When only one FIFO holds a record, its head is popped alone once it has
   been in the FIFO for ``CAS_TIMEOUT.MERGE`` clocks. It becomes a time-out
   void, unless it is a trip request, which stays one.
   ``CAS_MERGE_TIMEOUT_CNT`` counts.

A record that arrives in clock ``t`` (its last word on ``cas_in_rec``, or
the engine's handing over of an own record) has been in the FIFO for ``k``
clocks in clock ``t + k``. A head alone is popped in the first clock in which
it has waited ``CAS_TIMEOUT.MERGE`` clocks, provided the other FIFO was
already empty in the clock before and the merged record can leave. So a merge
pops at most every other clock, and each stale head discarded first delays a
pop by two clocks. Popped records wait in one output register for the link
or, on a last chip, for the engine, and the merge holds its pops while that
register is full.

A merged record goes out on ``cas_out_rec`` of a middle chip 4 clocks after
both parts are complete, when the merge and the link are idle: the first word
is on ``cas_out_rec`` in clock ``t + 4`` when the later part arrived in clock
``t``. A first chip sends its own records through the same FIFO and output
register, so its first word also leaves 4 clocks after the engine hands the
record over. Two records with the same key merge as follows,
the first row that applies deciding:

.. list-table::
   :header-rows: 1

   * - Parts
     - Merged record
   * - Either is a trip request
     - Trip request
   * - Either is a time-out void
     - Time-out void
   * - Kinds differ (pass, frozen or dropped)
     - Trip request, ``CAS_DISAGREE_CNT`` counts
   * - Both pass records, ``APPLIED`` differs
     - Trip request, ``CAS_DISAGREE_CNT`` counts
   * - Both of one kind
     - That kind. Two pass records give the sums of Distributed adaptation
       arithmetic

So every disagreement found anywhere in the chain reaches the last chip as a
trip request. A time-out can hide a disagreement for one snapshot, and the
records of the next snapshot show it again, as long as
``CAS_TIMEOUT.MERGE`` covers fault-free operation (see Timing). A record
waits at most ``CAS_TIMEOUT.MERGE`` clocks, so with that setting at most
``2·SNAP_INTERVAL`` the own FIFO holds the records of at most three snapshots,
12 with four beams.

**Decision.** For each merged record the last chip sends one update record on
``ret_out_rec`` with the record's beam and snapshot index and ``A = I +
2·CAS_APPLY_LEAD``, where ``I`` is the index at its ingest output in the
clock of the decision:

.. list-table::
   :header-rows: 1

   * - Merged record
     - Update record
   * - Pass, summed norm within ``AD_GUARD``
     - ``COMMIT`` from the commit countdown, ``g``, ``H`` and ``LEAK`` as in
       Distributed adaptation arithmetic
   * - Pass, summed norm above ``AD_GUARD``
     - ``TRIP``
   * - Trip request
     - ``TRIP``. ``CAS_FAULT_CNT`` counts and ``IRQ_STATUS.CAS_FAULT`` is
       raised
   * - Frozen, dropped or time-out void
     - ``VOID``

Update records leave in the order of the decisions. The commit countdowns,
``p`` and the acquisition counts are kept by the last chip alone and move
only on pass decisions.

The engine of the last chip takes merged records one at a time with a
valid/ready handshake and returns one decision for each, in the same order.
The decision clock is the clock in which it presents the decision, and the
record unit stamps ``A`` in that clock, hands the update record back to the
own engine in the next clock and puts it into a queue of ``NumBeam`` records
for ``ret_out_rec``. A decision that finds the queue full is not sent and is
counted in ``CAS_REC_DROP_CNT``. A queued record that would start while the
chip has not rejoined or its partial-sum link is unaligned is discarded and
counted the same way. Records in the queue go out back to back.

**Apply.** A chip that holds a pass of beam ``b`` on snapshot ``s`` waits for
the update record with that key. The record is on time when its last word is
taken in a clock before the one in which the chip's ingest output has index
``A``. The record unit gives a first or middle chip's engine each update
record in the clock after its last word, with ``A`` as the full 64-bit index
nearest to the index of the clock of its ``APPLY`` word and with a late flag
when the index in the clock of its last word is ``A`` or above. Then, in the
clock of ``A``:

* an update that is neither ``VOID`` nor ``TRIP`` starts the write-back of
  ``wa_c`` with the chip's own ``u_c`` and the record's ``g``, ``H`` and
  ``LEAK``, and writes the held commit if ``COMMIT`` is set, which swaps in
  the next clock. ``APPLIED`` counts;
* a ``VOID`` update releases the held pass and changes nothing;
* a ``TRIP`` update clears ``wa_c`` and ``APPLIED``, discards any held pass of
  the beam, and runs the commit-only pass of ``w = wd_c`` at the first free
  pass slot at or after ``A``, with the swap in the next clock, the freeze,
  ``AD_STATUS.TRIPPED``, ``AD_TRIP_CNT`` and ``IRQ_STATUS.GUARD_TRIP[b]`` as
  for a standalone trip.

A ``TRIP`` record acts on every chip that takes it, whether or not that chip
holds a pass with its key. A pass of the beam that is still running in the
clock of ``A`` is abandoned, and its snapshot gets a frozen record, because
the chips that held the tripped pass start no pass of the beam before ``A``
and are frozen from ``A`` on. A ``TRIP`` counts one update in
``AD_UPDATE_CNT`` only when it discards a held pass of the beam, whatever that
pass's key. On a frozen beam, on a beam that holds no pass, and for a running
pass that it abandons, it counts none.

On a chip where the beam is already frozen in the clock of ``A`` (firmware
froze it, or it has been frozen since ``rst_n``), the shadow bank belongs to
firmware. The ``TRIP`` then clears ``wa_c`` and ``APPLIED``, sets
``AD_STATUS.TRIPPED`` and counts ``AD_TRIP_CNT`` with the interrupt, but runs
no commit-only pass, so nothing is written to the shadow and nothing swaps.
For example, a chip that comes out of ``rst_n`` with every beam frozen while
the others adapt makes every adapting beam trip, and only the chips that were
adapting put ``w = wd_c`` live.

A ``TRIP`` record that is not on time acts at once, at the first free pass
slot, and counts in ``CAS_LATE_UPDATE_CNT``. Any other update record that is
not on time leaves the pass unapplied and counts in ``CAS_LATE_UPDATE_CNT``.
A chip gives a held pass up in clock ``e +
CAS_TIMEOUT.HOLD + 1``, where ``e`` is the clock in which the pass ended,
unless it has taken an update record with its key by then, that clock
included. ``CAS_HOLD_TIMEOUT_CNT`` counts. An update record whose key matches
no held pass is ignored. The next pass of a beam starts only once the
write-back of its previous pass is done, or that pass was released or given
up, as in standalone. ``APPLIED`` counts in the clock of ``A``, so a record
always reports the updates that the ``wa_c`` of its pass contains.

A chip that missed an update or a trip now differs from the others in
``APPLIED`` or in ``FROZEN``, so its next contribution record disagrees at a
merge and the beam trips on every chip. A trip clears ``APPLIED`` on every
chip, so the counts agree again once the trip is applied everywhere. A beam
that firmware freezes shows ``AD_STATUS.FROZEN`` only once every update of
its earlier passes has been written back, released or given up, so a commit
and its swap never meet a firmware write to the shadow.

**Common thaw.** Firmware restarts a tripped beam with one engine-control
thaw at the same instant on every chip (each chip's index of that instant
follows from ``CAS_OFFSET``). It pushes the thaw once ``AD_STATUS`` shows the
beam frozen on every chip. A thaw on only some chips makes the next records
disagree on ``FROZEN``, and the beam trips again.

**Reset of one chip.** ``rst_n`` or a soft reset of one chip during
adaptation clears on that chip the held passes and update records, both
record FIFOs, the key of the last pop and the sequence state, and clears
``wa_c`` and ``APPLIED`` of every beam. It also marks every beam. A marked beam
runs no pass. It sends a trip request instead of each of its records (pass,
frozen or dropped), until a trip applied to the beam clears the mark. The
``TRIP`` that answers it discards no held pass and counts no update. The reset chip
therefore trips its beams on every chip, even when the others' ``APPLIED``
happens to be a multiple of 256, and even when its trip request reaches a
merge long before its partner, because a trip request that times out stays
one. A clear-wa event applied at one instant on every chip also clears the
mark, which firmware uses at bring-up after a common ``rst_n`` by sending
the clear-wa with the thaw at or before the first snapshot.

An update whose ``A`` is the clock ``S`` in which a soft reset begins is
still applied, with its commit and swap. Whether records that a soft reset
cuts count in ``CAS_REC_DROP_CNT`` is not specified.

The reset chip takes part in records again from its rejoin point, the first
frame-marked beat at its ingest output after the reset ends. Before that
clock it sends no record words and discards every word that it receives. From
it on the hop rules above apply, and a first or middle chip also discards
return-link words for 256 clocks more, so that update records that the next
chip translated with the offset from before an ``rst_n`` have passed.
Meanwhile the other chips keep running: their merges pop their own records as
time-out voids, their held passes receive ``VOID`` updates and nothing changes
on them.

**Pacing.** The engine hands its contribution records over at most once
every 8 clocks, the time a record takes on the link. The records of
snapshots dropped while a pass waits for its update leave together once the
pass record has left, and at this pace they enter a merge's own FIFO no
faster than their partners arrive from the link, so a burst costs no wait at
the merge. Lockstep chips pace the same records in the same clocks.

**Dropped snapshots.** A dropped snapshot reaches the engine as a descriptor
without data, so that it gets its dropped records in key order. The events
that it leaves go with it, where a standalone chip sends them alone. Dropped
snapshots that the engine cannot take yet wait in the snapshot former, up to
24 of them. While any of them waits, the next snapshot is dropped too, even
with a buffer free, and lone events wait behind them, so the engine still
takes everything in sample order. A dropped snapshot that finds 24 waiting
gets no descriptor and no records, and counts in ``CAS_REC_DROP_CNT`` as well
as ``SNAP_DROP_CNT``. Its events stay for the next snapshot. The chips after
it then miss a partner, so their merges time out or the beam trips.

The depth covers fault-free operation with snapshots at least 64 clocks
apart, four beams at ``L = 63`` and ``CAS_TIMEOUT.HOLD`` at its reset value
``H = 224``. There are two buffers and no snapshot is taken while a drop
waits, so at most two snapshots with data, ``s1`` and ``s2``, are ahead of
the waiting drops. Let ``t`` be the clock in which the
engine starts on ``s1``. Every earlier pass has ended by then, and its update
is applied within ``H`` clocks of its end or the pass is given up at ``H +
1``, after which write-back and commit take at most 200 clocks. So every beam
is idle by ``t + H + 201``. The four passes of ``s1`` take 280 clocks, and
the engine's record queue can hold each back by 8 clocks, so ``s1`` is done
by ``t + 737``, and ``s2`` by ``t + 1,474`` on the same count. The first drop
comes at least 64 clocks after ``s2`` is taken, so at most 23 snapshots are
dropped by then. Two of them wait in the engine's queue and one on the
descriptor channel, which leaves at most 20 for the former. Once ``s2`` is
done the engine takes a dropped snapshot every 32 clocks at most (four
records at the record pace), faster than they arrive, and the queue drains.
A longer ``HOLD`` or a fault in the chain can exceed the depth, and the count
shows it.

**Timing.** The three settings must cover fault-free operation, because a
time-out or a late update there costs a void or a trip. Let ``N`` be the
number of chips, ``d`` the largest hop latency, ``m = 4`` the clocks from a
record's hand-over by the engine, or from a complete pair at a middle chip,
to the first word on ``cas_out_rec``, and ``f = 1`` the forward delay of a
middle chip on the return link.

.. list-table::
   :header-rows: 1

   * - Setting
     - Rule
     - Four chips, four beams, ``d = 16``
   * - ``CAS_APPLY_LEAD`` (last chip)
     - Above ``5·NumBeam + 1 + (N − 1)·d + (N − 2)·f``, the clocks from a
       decision to the last word of its update record at the first chip
       with ``NumBeam − 1`` records queued before it
     - Above 71, reset value 96
   * - ``CAS_TIMEOUT.MERGE`` on chip ``c`` (``c = 1`` to ``N − 1``)
     - Above ``c·(7 + d + m) + 8·(NumBeam − 1)``, the longest wait of an
       own record for its partner, and at most ``2·SNAP_INTERVAL``
     - Above 105 on the last chip, reset value 112
   * - ``CAS_TIMEOUT.HOLD`` (every chip)
     - At least ``CAS_TIMEOUT.MERGE`` of the last chip plus
       ``CAS_APPLY_LEAD``
     - At least 208, reset value 224

A ``CAS_TIMEOUT.MERGE`` shorter than the wait in fault-free operation is worse
than a lost void. The model shows a hard reset after which one beam is frozen
on one chip and adapting on the other, and every merge of that beam times out
before the frozen record arrives, so the disagreement is never seen and no
trip follows. The opposite order, in which a chip frozen by its reset sends
its record at the snapshot while the others pass first, needs no term of its
own, because the reset chip's records are trip requests (see Reset of one
chip), and a trip request that waits out ``CAS_TIMEOUT.MERGE`` stays one. A
beam that firmware freezes on one chip only sends frozen records that time
out alone in that order, so the beam takes only voids on every chip, which
counts merge time-outs and stale records with their interrupt but changes no
weights. When the partner that arrives stale is a trip request, for example
one formed upstream from a chip that missed a trip, it is popped as a trip
request and the beam trips on every chip, as Apply says it must.

**Registers.** The record protocol has these registers.
Their counters behave as every counter, and each count raises
``IRQ_STATUS.CAS_LINK_ERR``, except ``CAS_FAULT_CNT``. ``CAS_APPLY_LEAD`` and
``CAS_TIMEOUT`` can be changed only in soft reset, with the PSLVERR rule of
``CAS_CTRL`` and ``CAS_LAG`` (see Roles), so no record is timed against two
settings.

.. list-table::
   :header-rows: 1

   * - Register
     - Fields
     - Reset value
   * - ``CAS_APPLY_LEAD``
     - ``LEAD`` [15:0], clocks from a decision of the last chip to ``A``
     - 96
   * - ``CAS_TIMEOUT``
     - ``MERGE`` [15:0], clocks a record waits at a merge for its partner.
       ``HOLD`` [31:16], clocks a pass waits for its update record
     - ``MERGE`` 112, ``HOLD`` 224
   * - ``CAS_REC_DROP_CNT``
     - Records and words discarded by a receiver or at a hop, and dropped
       snapshots that found the drop queue full
     - 0
   * - ``CAS_STALE_CNT``
     - Stale records at the merge, discarded or popped as trip requests
     - 0
   * - ``CAS_DISAGREE_CNT``
     - Trip requests formed at this chip's merge
     - 0
   * - ``CAS_MERGE_TIMEOUT_CNT``
     - Records popped alone by the merge time-out
     - 0
   * - ``CAS_LATE_UPDATE_CNT``
     - Update records taken at or after their ``A``
     - 0
   * - ``CAS_HOLD_TIMEOUT_CNT``
     - Passes given up for want of an update record
     - 0
   * - ``CAS_FAULT_CNT``
     - Trips decided on a trip request (last chip)
     - 0
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - ``CAS_FAULT`` [17], a cascade fault tripped a beam (last chip)
     - 0

Reset and soft reset
~~~~~~~~~~~~~~~~~~~~

``rst_n`` of one chip returns ``CAS_CTRL`` to standalone and clears
``CAS_LAG``, ``CAS_OFFSET``, ``CAS_STATUS``, the cascade counters, the
alignment RAM pointers, the elastic buffer and the record path (sequence
state, records being received or sent, both record FIFOs with the key of the
last pop, and the update queue). The cascade unit takes the assertion of
``rst_n`` through two flops. Its link outputs are zero from the third rising
edge of ``clk`` after the assertion (the fourth when the assertion falls
inside the setup window of the first edge) until firmware sets a role in a
soft reset and the soft reset ends. Before that edge they still change only
on clock edges. While ``rst_n`` is low and in
the synchronizer's two clocks after its release, the chip takes nothing from
``cas_in`` or ``ret_in``.

A soft reset of one chip empties its elastic buffer, alignment RAM and record
path and leaves its link unaligned. From clock ``S`` (see Timed events
at a soft reset) until the soft reset ends, its link outputs are zero and it
takes nothing from ``cas_in`` or ``ret_in``. ``CAS_CTRL``, ``CAS_LAG``,
``CAS_OFFSET``, ``CAS_STATUS.LAG`` and ``LAG_VALID`` and the counters are
kept, so firmware can read the last measured lag in the soft reset and set
``CAS_LAG`` from it. The first clock after the soft reset ends takes link
inputs again.

The other chips keep running through a reset of one chip. Its partials are
missing on the hop after it, which counts missing and incomplete beats and
raises the interrupt. After a soft reset its sample index has run on, so the
hops on both sides keep their offsets. Its own ingest realigns at the next
frame pulse, its first valid beat carries the frame marker, and both hops
take it back at that marker. After ``rst_n`` its index starts again from 0.
Once firmware has set its role, its first beat fails the index check on the
next chip, which realigns on that beat because it carries the marker and
learns the new offset there, and its own receive hop learns its new offset
when it aligns. No chip's index ever moves.

Bring-up
~~~~~~~~

In each chip, with ``CTRL.SOFT_RESET`` set, firmware writes ``CAS_CTRL`` and a
first guess of ``CAS_LAG``, then
clears the soft reset. Once the chip before is sending, ``CAS_STATUS`` shows
the lag at the next frame marker, whatever ``CAS_LAG`` held. Firmware then sets the soft reset again,
writes the measured lag to ``CAS_LAG`` and clears it. Chips are brought up
from the first to the last, because a middle chip's lag depends on its own
``CAS_LAG``. For example, a three-chip chain on 16-clock hops measures 16 on
the middle chip, and once that chip's ``CAS_LAG`` is 16 the last one
measures ``32 + M``. A bank swap meant
for one instant is scheduled on each chip at that instant's own index, which
``CAS_OFFSET`` gives, and it then changes the last chip's output from exactly
that sample on.

When cascade requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests in one clock
     - Outcome
   * - ``CAS_OFFSET`` update at an alignment and a ``CAS_OFFSET_LO`` read
     - Order free, the two words read belong to one offset
   * - A link error and an APB clear of its counter
     - The counter reads zero afterwards, as for every counter
   * - A write of ``CAS_CTRL`` or ``CAS_LAG`` and the end of the soft reset
     - Cannot meet, the soft reset ends with a ``CTRL`` write and APB carries
       one access at a time

Distributed adaptation arithmetic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a first, middle or last role every chip runs the Pass arithmetic on its
own page and its own snapshot, but the update of ``wa`` waits for the update
record. What a chip holds for each beam is listed below. ``L_c`` is the
chip's own ``AD_CFG.NUM_AUX``, and every sum over ``l`` runs to it.

.. list-table::
   :header-rows: 1

   * - State
     - Kept by
     - Use
   * - Page, ``wa_c``, frozen and tripped state
     - Every chip
     - As standalone
   * - Applied count: updates applied since ``wa_c`` was last cleared (by
       ``rst_n``, soft reset, clear-wa or a trip)
     - Every chip
     - Sent as ``APPLIED`` (modulo 256). The last chip's count also picks
       the acquisition or tracking setting
   * - ``u_l`` of the pass and the commit ``w`` formed from the ``wa_c`` the
       pass started with (Commits)
     - Every chip, from the pass until its update record is applied
     - Write-back and commit at ``A``
   * - ``p`` with its reload mark, the commit countdown
     - Last chip
     - Decision

The last chip decides with its own ``AD_STEP``, ``AD_ACQ_LEN``,
``AD_DELTA``, ``AD_GUARD`` and ``AD_CFG.COMMIT_PERIOD``. These registers of
the other chips are not used in a cascade role, and ``AD_CFG.AUTO_SWAP`` is
ignored on every chip, because every commit swaps on the clock after its
write. Engine-control events act on each chip as in Engine control and
freeze, and a clear-wa also sets the applied count to zero.

**Contribution.** A pass gives the record of Record words with ``d`` and
``u_l`` of Pass arithmetic step 1, ``E = sat28(d − rnd(Σ_l conj(wa_l)·u_l,
20))``, ``Q = Σ_l (Re(u_l)² + Im(u_l)²)`` and ``NORM = Σ_l (Re(wa_l)² +
Im(wa_l)²)`` of the weights the pass started with. A frozen beam sends
``VOID`` and ``FROZEN``, and a dropped snapshot sends ``VOID``. A void record
has ``E``, ``Q`` and ``NORM`` zero. ``APPLIED`` and ``FROZEN`` are the chip's
own, except in a dropped record, which carries both as zero (Record kinds).

**Merge.** A middle or last chip merges the arriving record with its own.
Sums are formed in chain order, the arriving sum plus the chip's own:

.. list-table::
   :header-rows: 1

   * - Field
     - Merged value
   * - ``E_RE``, ``E_IM``
     - ``sat28(E_arriving + E_own)``
   * - ``Q``, ``NORM``
     - Exact sum, which fits its 56 bits (see Record words)
   * - ``BEAM``, ``SNAP_INDEX``, ``FROZEN``, ``APPLIED``
     - The merging chip's own
   * - ``TIMEOUT``
     - Set when either record has it
   * - ``FAULT``
     - Set when either record has it, or when the merge table of Record
       protocol makes the pair a trip request
   * - ``VOID``
     - Set when either record is void or ``FAULT`` is set. ``E``, ``Q`` and
       ``NORM`` are then zero

Which pairs disagree is given once, by the merge table of Record protocol.
A merge that times out sends the waiting record alone with ``VOID`` and
``TIMEOUT`` set and the sums zero, and a waiting trip request keeps
``FAULT``. ``FAULT`` carries a disagreement found at a middle chip on to the
last chip, where it decides.

Because each merge saturates, a partial sum beyond ``2^27`` is not restored
by later chips. With ``E_RE`` of 100,000,000 on each of the first two chips
and −130,000,000 on the third, the second chip sends 134,217,727, the third
4,217,727, and ``e`` is 4,217,727, where the exact sum 70,000,000 would have
saturated ``e`` to 8,388,607. A merge saturates only when a partial sum
exceeds 16 times the range of ``e``, and as long as none does, ``e`` equals
``sat24`` of the exact sum.

**Decision.** The last chip takes its merged record through these steps in
order:

#. ``FAULT`` set: the update record trips the beam (``TRIP``), and the last
   chip raises the cascade-fault interrupt.
#. ``VOID`` set: the update record is void.
#. ``e = sat24(E)`` and ``q = Q``, then Pass arithmetic steps 3 to 7 with
   the last chip's ``p``, settings and applied count give ``p``, ``g``, the
   setting ``(k, ℓ)`` and ``h``.
#. ``floor(NORM / 2^24) > AD_GUARD``: ``TRIP``. ``NORM`` is the summed norm
   of the weights the pass started with, so a cascade trips one update later
   than a standalone engine, on the norm that the standalone engine tested.
#. Otherwise ``COMMIT`` is set when the commit countdown is zero, and the
   countdown steps as in Commits.

A real update record carries ``G = g``, ``H = h`` and ``LEAK = ℓ``. A void
or trip record carries ``COMMIT``, ``G``, ``H`` and ``LEAK`` as zero. A
guard trip has updated ``p``, and a cascade-fault trip leaves it as it was.
The thaw that follows reloads it in either case.

**Write-back.** At ``A`` every chip applies the record to its held pass:

.. list-table::
   :header-rows: 1

   * - Update record
     - Effect on each chip
   * - Real
     - ``wa_l ← sat24(wa_l − rnd(wa_l, LEAK) + rnd(u_l·G, H))`` with the
       chip's own ``u_l`` (the leakage term left out for ``LEAK = 0``).
       The applied count counts at ``A``, and ``AD_UPDATE_CNT`` when the
       write-back ends, so an update that a soft reset cuts is not counted.
       With ``COMMIT`` the held ``w`` is written and swaps on the next clock,
       and ``AD_COMMIT_CNT`` counts
   * - Void
     - The held pass is dropped. Nothing else changes: no ``wa``, ``p``,
       countdown, applied count, counter or commit
   * - Trip
     - The held pass and its commit are dropped, ``wa_c`` and the applied
       count are cleared, and the guard pass commits ``w = wd_c`` as in
       Divergence guard, with the swap, freeze, ``TRIPPED``, ``AD_COMMIT_CNT``
       and ``AD_TRIP_CNT`` given there. ``AD_UPDATE_CNT`` counts one only
       when a held pass is discarded (Record protocol, Apply). On a chip
       where the beam is already frozen there is no guard pass and no commit
       (Record protocol, Apply). The last chip's countdown is then zero, as
       after a standalone guard commit, so the first pass after the common
       thaw commits
   * - Real or void, arriving after ``A``
     - Not applied and counted. The chip's applied count falls behind, so
       its next record disagrees and trips the beam. A late trip acts at
       once (Record protocol, Apply)

An engine in the last role whose own contribution records come back to it
unchanged as its merged records (a chain of one, which the engine testbench
builds by looping the engine's record ports) gives bit for bit the ``wa``,
``e``, ``p``, ``g``, ``h`` and commits of a standalone engine on the same
snapshots, a snapshot dropped on every chip acting as one that never came. It
differs in three ways only: the guard tests the norm one update later, every
commit swaps, and a trip writes only the guard commit. A real chain has at
least two chips, because the merge of a last chip pops a record that has no
upstream partner only by the time-out, as a void.

For example, take two chips at ``APPLIED = 17`` and reset settings, with
``p`` marked for reload. The first chip sends ``E = (1200, −340)``, ``Q =
5,000,000,000`` and ``NORM = 30,000,000,000``, and the last chip's own
record has ``E = (−800, 90)``, ``Q = 4,000,000,000`` and ``NORM =
20,000,000,000``. The merge gives ``e = (400, −250)``, ``q = p =
9,000,000,000`` and a norm of ``5·10^10``, which is 2,980 after the shift by
24 and far below ``AD_GUARD``. Then ``D = 9,001,048,576``, ``n_z = 30``,
``M = 8,790,086``, ``R = 16,010,934`` and ``g = (382, 239)``. The beam is in
acquisition, so ``k = 3`` and ``ℓ = 6`` give ``H = 16`` and ``LEAK = 6``,
and each chip updates ``wa_l ← sat24(wa_l − rnd(wa_l, 6) + rnd(u_l·(382 +
239j), 16))`` with its own ``u_l``.
