// Top-level tests of lone engine events, shadow bank reads and events at a soft reset
class ndb_tests_extra extends ndb_tests;
  localparam int RunFreeze = 1;
  localparam int RunThaw = 2;
  localparam int StatusLimit = 200;
  localparam int StatusMask = 32'h3;

  // Events around a soft reset
  localparam int KindBank = 0;
  localparam int KindEq = 1;
  localparam int KindMask = 2;
  localparam int KindCapture = 3;
  localparam int KindEngine = 4;
  localparam int NumKinds = 5;
  localparam int SweepClocks = 8;
  localparam int LeadClocks = 120;
  localparam int SoftClocks = 40;
  localparam int ModeCapture = 1;
  localparam int SourceBeams = 2;

  // Clock, from the one in which the tagged sample is at the ingest output,
  // in which each event kind acts (interface specification, Reset)
  localparam int ActMask = -1;
  localparam int ActEq = 1;
  localparam int ActBank = 6;
  // An engine-control event reaches the engine after the calibrated stream
  localparam int EngineEarliest = 7;

  longint worst_clocks;

  function new(ndb_env env);
    super.new(env);
  endfunction

  task automatic run_extra(input string name, output bit found);
    found = 1;
    case (name)
      "engine_event_alone": engine_event_alone();
      "shadow_readback": shadow_readback();
      default: found = 0;
    endcase
  endtask

  // Common pieces

  function int engine_op(int beam, int page, int run);
    return OpEngineCtl | (beam << CmdOpBeamLsb) | (page << CmdOpPageLsb) | (run << CmdOpRunLsb);
  endfunction

  function logic [17:0] status_addr(int beam);
    return AddrAdStatus + 18'(BeamStride * beam);
  endfunction

  // Polls AD_STATUS until FROZEN and PAGE match, counting clocks from the event write
  task automatic wait_status(int beam, int page, bit frozen, longint sent, string when);
    logic [31:0] status;
    logic [31:0] expected;
    expected = {30'd0, 1'(page), frozen};
    status   = '1;
    while (ndb_log::cycle - sent <= StatusLimit) begin
      env.apb.rd(status_addr(beam), status);
      if ((status & StatusMask) == expected) break;
    end
    if (ndb_log::cycle - sent > worst_clocks) worst_clocks = ndb_log::cycle - sent;
    if ((status & StatusMask) != expected)
      ndb_log::error($sformatf(
                     "%s: AD_STATUS[%0d] read 0x%08h, expected FROZEN %0d PAGE %0d within %0d clocks",
                     when,
                     beam,
                     status,
                     frozen,
                     page,
                     StatusLimit
                     ));
  endtask

  task automatic send_engine(input int beam, input int page, input int run, output longint sent);
    longint index;
    bit err;
    sent = ndb_log::cycle;
    env.imm_event(engine_op(beam, page, run), index, err);
    if (err)
      ndb_log::error(
          $sformatf(
          "IMM_EVENT engine control beam %0d page %0d run %0d got PSLVERR", beam, page, run));
  endtask

  // Every beam other than the one under test stays frozen on its page
  task automatic check_others(int beam, int pages[MaxBeam], string when);
    for (int b = 0; b < env.num_beam; b++) begin
      if (b == beam) continue;
      expect_reg(status_addr(b), 32'({pages[b][0], 1'b1}), $sformatf(
                 "%s: AD_STATUS[%0d] of an untouched beam", when, b), StatusMask);
    end
  endtask

  // Engine control without snapshots

  task automatic engine_event_alone();
    longint pulse;
    longint sent;
    int pages[MaxBeam];
    string when;
    env.max_cycles = 40000;
    worst_clocks   = 0;
    start();
    env.apb.wr(AddrEngCtrl, 32'h0);
    expect_reg(AddrEngCtrl, 32'h0, "ENG_CTRL.SNAP_EN", 32'(1 << EngCtrlSnapEnLsb));
    for (int b = 0; b < env.num_beam; b++) begin
      pages[b] = 0;
      expect_reg(status_addr(b), 32'h1, $sformatf("AD_STATUS[%0d] after rst_n", b), StatusMask);
    end
    env.align(pulse);
    env.wait_aligned(pulse);

    for (int page = 0; page < 2; page++) begin
      for (int b = 0; b < env.num_beam; b++) begin
        when = $sformatf("beam %0d page %0d thaw", b, page);
        send_engine(b, page, RunThaw, sent);
        wait_status(b, page, 1'b0, sent, when);
        pages[b] = page;
        check_others(b, pages, when);

        when = $sformatf("beam %0d page %0d freeze", b, page);
        send_engine(b, page, RunFreeze, sent);
        wait_status(b, page, 1'b1, sent, when);
        check_others(b, pages, when);
        ndb_log::hit($sformatf("lone_event_page%0d", page));
      end
    end
    ndb_log::info($sformatf(
                  "AD_STATUS matched at most %0d clocks after the IMM_EVENT write", worst_clocks));

    // the sixteen events take only a few hundred clocks, so the stream runs on
    env.clocks(1200);
    check_stream_progress(1000);
  endtask

  // Shadow weight reads

  task automatic shadow_readback();
    longint pulse;
    longint index;
    logic [31:0] written[WinWeightShadowWords];
    logic [31:0] active_seen[WinWeightShadowWords];
    bit active_known[WinWeightShadowWords];
    logic [31:0] value;
    int words;
    int other;
    env.max_cycles = 80000;
    start();
    words = 64 * env.num_beam;
    for (int b = 0; b < env.num_beam; b++)
      expect_reg(status_addr(b), 32'h1, $sformatf("AD_STATUS[%0d] after rst_n", b), 32'h1);

    for (int i = 0; i < words; i++) begin
      written[i] = env.rng.next();
      active_known[i] = 0;
      env.write_weight(i / 64, i % 64, int'(written[i]));
    end

    // Active words before the swap are unknown, so two reads of one word only have to agree
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < words; i++) begin
        expect_reg(WinWeightShadowBase + 18'(4 * i), written[i], $sformatf(
                   "WIN_WEIGHT_SHADOW word %0d read %0d", i, pass));

        other = env.rng.range(0, words - 1);
        env.apb.rd(WinWeightActiveBase + 18'(4 * other), value);
        if (active_known[other] && value != active_seen[other])
          ndb_log::error($sformatf(
                         "WIN_WEIGHT_ACTIVE word %0d read 0x%08h, earlier 0x%08h",
                         other,
                         value,
                         active_seen[other]
                         ));
        active_seen[other] = value;
        active_known[other] = 1;

        other = env.rng.range(0, words - 1);
        expect_reg(WinWeightShadowBase + 18'(4 * other), written[other], $sformatf(
                   "WIN_WEIGHT_SHADOW word %0d between reads of word %0d", other, i));
      end
    end

    env.align(pulse);
    env.wait_aligned(pulse);
    env.swap_banks(env.all_beams(), index);
    env.clocks(200);

    for (int i = 0; i < words; i++) begin
      expect_reg(WinWeightActiveBase + 18'(4 * i), written[i], $sformatf(
                 "WIN_WEIGHT_ACTIVE word %0d after the swap", i));
      if (32'(ndb_dpi_weight(i / 64, i % 64, 1)) != written[i])
        ndb_log::error($sformatf("model active word %0d differs from the written value", i));
    end
    for (int i = 0; i < words; i++)
      expect_reg(WinWeightShadowBase + 18'(4 * i), written[i], $sformatf(
                 "WIN_WEIGHT_SHADOW word %0d after the swap", i));

    // A shadow the engine owns refuses writes and keeps every word
    env.apb.wr(AddrEngCtrl, 32'h0);
    for (int b = 0; b < env.num_beam; b++) begin
      longint sent;
      bit err;
      send_engine(b, 0, RunThaw, sent);
      wait_status(b, 0, 1'b0, sent, $sformatf("beam %0d thawed", b));
      for (int k = b; k < 4 * env.num_elem; k += 5) begin
        env.apb.write(WinWeightShadowBase + 18'(4 * (64 * b + k)), ~written[64*b+k], err);
        if (!err)
          ndb_log::error($sformatf(
                         "shadow write of beam %0d entry %0d completed while the engine owns it",
                         b,
                         k
                         ));
        expect_reg(WinWeightShadowBase + 18'(4 * (64 * b + k)), 32'(ndb_dpi_weight(b, k, 0)),
                   $sformatf("WIN_WEIGHT_SHADOW beam %0d entry %0d after a refused write", b, k));
      end
      send_engine(b, 0, RunFreeze, sent);
      wait_status(b, 0, 1'b1, sent, $sformatf("beam %0d frozen again", b));
    end
    ndb_log::hit("shadow_write_refused");
    for (int i = 0; i < words; i++)
      expect_reg(WinWeightShadowBase + 18'(4 * i), written[i], $sformatf(
                 "WIN_WEIGHT_SHADOW word %0d after the refused writes", i));
    check_stream_progress(1000);
  endtask

  // Timed events around a soft reset. Each case pushes one event on sample 0
  // or 1 of the beat that is at the ingest output some clocks before or
  // after the soft reset starts, and compares the outcome with the model
  // and with the per-kind rule of the specification.

  int ctrl_base;
  int ctrl_waits;
  int outcomes[NumKinds][2];

  function string kind_name(int kind);
    case (kind)
      KindBank: return "bank swap";
      KindEq: return "equalizer swap";
      KindMask: return "mask set";
      KindCapture: return "capture start";
      default: return "engine control";
    endcase
  endfunction

  task automatic soft_reset_events();
    logic [31:0] value;
    int serial;
    env.max_cycles += 60000;
    ndb_log::info("timed events around a soft reset");

    if (!env.sb.offset_known) ndb_log::error("index offset not learned before the sweep");

    env.sb.end_window = 1;
    env.apb.rd(AddrCtrl, value);
    ctrl_base = int'(value) & ~(1 << CtrlSoftResetLsb);
    env.apb.wr(AddrCtrl, 32'(ctrl_base));
    ctrl_waits = env.apb.last_waits;
    env.apb.wr(AddrEngCtrl, 32'h0);
    for (int b = 0; b < env.num_beam; b++)
      expect_reg(status_addr(b), 32'h1, $sformatf("AD_STATUS[%0d] before the sweep", b), StatusMask);
    foreach (outcomes[k, a]) outcomes[k][a] = 0;

    serial = 0;
    for (int kind = 0; kind < NumKinds; kind++) begin
      for (int offset = -SweepClocks; offset <= SweepClocks; offset++) begin
        soft_reset_event(kind, offset, serial);
        serial++;
      end
    end

    // both outcomes seen for every kind the sweep can decide
    for (int kind = 0; kind < NumKinds; kind++) begin
      if (kind == KindCapture) begin
        ndb_log::info("capture start: whether it acted is not visible once the soft reset ends");
        continue;
      end
      ndb_log::info($sformatf(
                    "%s: %0d cases acted, %0d cancelled",
                    kind_name(kind),
                    outcomes[kind][1],
                    outcomes[kind][0]
                    ));
      if (outcomes[kind][0] == 0 || (kind != KindEngine && outcomes[kind][1] == 0))
        ndb_log::error($sformatf(
                       "%s: %0d cases acted and %0d were cancelled",
                       kind_name(kind),
                       outcomes[kind][1],
                       outcomes[kind][0]
                       ));
    end

    // every beam frozen on page 0, no mask, then a new alignment against the model
    for (int b = 0; b < env.num_beam; b++) begin
      longint sent;
      send_engine(b, 0, RunFreeze, sent);
      wait_status(b, 0, 1'b1, sent, "freeze after the sweep");
    end
    env.set_elem_mask(0);
    env.sb.end_window = 0;
    begin
      longint pulse;
      env.align(pulse);
      env.wait_aligned(pulse);
    end
    env.clocks(1500);
    if (env.sb.alignments != 3) ndb_log::error("expected three alignments");
  endtask

  task automatic soft_reset_event(input int kind, input int offset, input int serial);
    int op;
    int beam;
    int page;
    bit frozen;
    int mask;
    int word;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] events_before;
    logic [31:0] events_after;
    longint model_before;
    longint start_plan;
    longint index;
    longint write_clock;
    longint start_clock;
    longint start_index;
    int placed;
    bit acted;
    string when;

    // shadows and the command
    word = int'({8'(serial), 8'(kind), 16'h1234 + 16'(serial)});
    beam = serial % env.num_beam;
    case (kind)
      KindBank: begin
        for (int b = 0; b < env.num_beam; b++) env.write_weight(b, 0, word + b);
        op = OpBankSwap | (env.all_beams() << CmdOpMaskLsb);
      end
      KindEq: begin
        env.write_coef(0, 1, word);
        env.write_coef(env.num_elem - 1, 1, ~word);
        op = OpEqSwap;
      end
      KindMask: begin
        mask = (ndb_dpi_mask() ^ (1 + serial % env.all_lanes())) & env.all_lanes();
        op   = OpMaskSet | (mask << CmdOpMaskLsb);
      end
      KindCapture: begin
        env.apb.wr(AddrCapLength, 32'd1);
        env.apb.wr(AddrCapCtrl, 32'(ModeCapture | (SourceBeams << 4) | (1 << 8)));
        env.apb.wr(AddrCapStart, 32'h1);
        expect_reg(AddrCapStatus, 32'h1, "CAP_STATUS armed before the soft reset", 32'h3);
        op = OpCaptureStart;
      end
      default: begin
        env.apb.rd(status_addr(beam), status);
        page = int'(!status[1]);
        frozen = status[0];
        op = engine_op(beam, page, frozen ? RunThaw : RunFreeze);
      end
    endcase
    env.apb.rd(AddrEventCnt, events_before);
    model_before = ndb_dpi_count(CntEvent, 0);

    // the event, and the CTRL write that completes in the planned clock
    start_plan = ndb_log::cycle + LeadClocks;
    index = env.sb.index_at(start_plan) + 2 * offset + (serial % 2);
    env.apb.wr(AddrCmdIndexLo, index[31:0]);
    env.apb.wr(AddrCmdIndexHi, index[63:32]);
    env.apb.wr(AddrCmdOp, 32'(op));
    if (ndb_dpi_event(index, op) != 0)
      ndb_log::error($sformatf("model refused the event 0x%08h at index %0d", op, index));
    write_clock = start_plan - 1 - ctrl_waits;
    if (ndb_log::cycle >= write_clock) ndb_log::error("soft reset case set up too late");
    else env.clocks(int'(write_clock - ndb_log::cycle));
    env.apb.wr(AddrCtrl, 32'(ctrl_base | (1 << CtrlSoftResetLsb)));
    start_clock = env.apb.last_done;
    ctrl_waits  = env.apb.last_waits;
    start_index = env.sb.index_at(start_clock);
    placed = int'((index >>> 1) - (start_index >>> 1));
    when = $sformatf("%s at clock %0d of the soft reset, index %0d", kind_name(kind), placed, index);
    if (placed != offset)
      ndb_log::error($sformatf("%s: the soft reset started %0d clocks off the plan", when,
                               offset - placed));
    env.clocks(SoftClocks);
    env.apb.wr(AddrCtrl, 32'(ctrl_base));
    ndb_dpi_soft_reset(start_index);
    ndb_log::hit($sformatf("soft_event_%0d_at_%0d", kind, placed));

    // outcome against the model, and the model against the rule
    case (kind)
      KindBank: begin
        acted = placed + ActBank < 0;
        for (int b = 0; b < env.num_beam; b++)
          expect_reg(WinWeightActiveBase + 18'(4 * 64 * b), 32'(ndb_dpi_weight(b, 0, 1)),
                     $sformatf("%s: active weight of beam %0d", when, b));
        if ((ndb_dpi_weight(0, 0, 1) == word) != acted)
          ndb_log::error($sformatf("%s: model and rule disagree", when));
      end
      KindEq: begin
        acted = placed + ActEq < 0;
        expect_reg(WinEqActiveBase + 18'(4 * 1), 32'(ndb_dpi_coef(0, 1, 1)), $sformatf(
                   "%s: active coefficient of element 0", when));
        expect_reg(WinEqActiveBase + 18'(4 * (8 * (env.num_elem - 1) + 1)), 32'(ndb_dpi_coef(
                   env.num_elem - 1, 1, 1)), $sformatf("%s: active coefficient of the last element",
                                                       when));
        if ((ndb_dpi_coef(0, 1, 1) == word) != acted)
          ndb_log::error($sformatf("%s: model and rule disagree", when));
      end
      KindMask: begin
        acted = placed + ActMask < 0;
        expect_reg(AddrElemMask, 32'(ndb_dpi_mask()), $sformatf("%s: ELEM_MASK", when));
        if ((ndb_dpi_mask() == mask) != acted)
          ndb_log::error($sformatf("%s: model and rule disagree", when));
      end
      KindCapture: begin
        // the soft reset ends the capture either way, without DONE
        acted = 0;
        expect_reg(AddrCapStatus, 32'h0, $sformatf("%s: CAP_STATUS", when), 32'h3);
      end
      default: begin
        env.apb.rd(status_addr(beam), value);
        acted = (value & StatusMask) == 32'({page[0], !frozen});
        if (!acted && (value & StatusMask) != (status & StatusMask))
          ndb_log::error($sformatf(
                         "%s: AD_STATUS[%0d] 0x%08h is neither the old 0x%08h nor the new state",
                         when,
                         beam,
                         value,
                         status
                         ));
        if (acted && placed + EngineEarliest >= 0)
          ndb_log::error($sformatf("%s: applied although it met the soft reset", when));
      end
    endcase
    outcomes[kind][acted]++;

    // fired targets count whether or not the event acted
    env.apb.rd(AddrEventCnt, events_after);
    if (longint'(events_after - events_before) != ndb_dpi_count(CntEvent, 0) - model_before)
      ndb_log::error($sformatf(
                     "%s: EVENT_CNT moved by %0d, the model by %0d",
                     when,
                     events_after - events_before,
                     ndb_dpi_count(CntEvent, 0) - model_before
                     ));
  endtask
endclass
