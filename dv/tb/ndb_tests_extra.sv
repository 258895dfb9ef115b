// Top-level tests of lone engine events and shadow bank reads
class ndb_tests_extra extends ndb_tests;
  localparam int RunFreeze = 1;
  localparam int RunThaw = 2;
  localparam int StatusLimit = 200;
  localparam int StatusMask = 32'h3;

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
    check_stream_progress(1000);
  endtask
endclass
