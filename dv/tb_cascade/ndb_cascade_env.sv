// Multi-chip environment: chips, links, bring-up and the beam scoreboard
class ndb_cas_env;
  int num_chips;
  int num_elem;
  int num_beam;
  int seed;
  ndb_rng rng;
  ndb_cas_chip chips[MaxChips];
  ndb_cas_link links[MaxChips];
  longint cycle;
  longint max_cycles;
  bit finished;
  bit scoring;
  bit model_failed;
  int hop_latency[MaxChips];

  // CAS_LAG above the measured lag, inside the on-time window
  int lag_extra[MaxChips];

  // CAS_TIMEOUT written with the role when not zero
  logic [31:0] cas_timeout[MaxChips];
  int shift[MaxBeam];
  logic [31:0] ret_inject[longint];

  // record words on the first chip's cas_in_rec, which nothing else drives
  logic [31:0] first_rec_at[longint];

  // measurement window of the last chip's beam output
  longint measure_u0;
  longint measure_u1;

  function new(int num_chips, int num_elem, int num_beam, int seed);
    this.num_chips = num_chips;
    this.num_elem = num_elem;
    this.num_beam = num_beam;
    this.seed = seed;
    rng = new(longint'(seed) * 64'd7919 + 64'd17);
    ndb_cas_init(num_chips, num_elem, num_beam, seed);
    for (int c = 0; c < num_chips; c++) begin
      chips[c] = new(c, num_elem, num_beam);
      chips[c].lane_vif.rst_n = 1'b1;
      hop_latency[c] = 0;
      lag_extra[c] = 0;
      cas_timeout[c] = '0;
    end
    for (int k = 1; k < num_chips; k++) links[k] = new(k, 0);
    chips[0].link_vif.in_valid = 1'b0;
    chips[0].link_vif.in_marker = 1'b0;
    chips[0].link_vif.in_index = '0;
    chips[0].link_vif.in_data = '0;
    chips[0].link_vif.in_rec_valid = 1'b0;
    chips[0].link_vif.in_rec = '0;
    for (int b = 0; b < MaxBeam; b++) shift[b] = 15;
    cycle = 0;
    max_cycles = 200000;
    finished = 0;
    scoring = 0;
    model_failed = 0;
    measure_u0 = -1;
    measure_u1 = -1;
  endfunction

  function ndb_cas_chip last();
    return chips[num_chips-1];
  endfunction

  function int role_of(int c);
    if (num_chips == 1) return RoleStandalone;
    if (c == 0) return RoleFirst;
    return c == num_chips - 1 ? RoleLast : RoleMiddle;
  endfunction

  function void tick();
    cycle++;
    ndb_log::cycle = cycle;
    for (int c = 0; c < num_chips; c++) chips[c].drive(cycle);
    for (int k = 1; k < num_chips; k++) links[k].tick(cycle);
    last().link_vif.ret_in_valid = ret_inject.exists(cycle);
    last().link_vif.ret_in_rec = ret_inject.exists(cycle) ? ret_inject[cycle] : '0;
    chips[0].link_vif.in_rec_valid = first_rec_at.exists(cycle);
    chips[0].link_vif.in_rec = first_rec_at.exists(cycle) ? first_rec_at[cycle] : '0;
    for (int c = 0; c < num_chips; c++) begin
      chips[c].monitor(cycle);
      score(c);
      score_held(c);
    end
    if (!model_failed && ndb_cas_error() != "") begin
      ndb_log::error($sformatf("model: %s", ndb_cas_error()));
      model_failed = 1;
    end
    begin
      string text;
      text = ndb_casad_error();
      while (text != "") begin
        ndb_log::error(text);
        text = ndb_casad_error();
      end
    end
    if (cycle > max_cycles && !finished) begin
      ndb_log::error($sformatf("watchdog: test still running after %0d clocks", max_cycles));
      finish("watchdog");
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(negedge ndb_cas_vifs::lane[0].clk);
    #1;
  endtask

  // Scoreboard: every beam output beat of chip c against the chain model

  function void score(int c);
    ndb_cas_chip chip;
    chip = chips[c];
    while (1) begin
      ndb_cas_beat_t beat[MaxBeam];
      longint u;
      bit complete;
      bit ready;
      ready = 1;
      for (int b = 0; b < num_beam; b++) if (chip.outs[b].size() == 0) ready = 0;
      // beats wait for the index of every chip up to this one
      for (int k = 0; k <= c; k++) if (scoring && !chips[k].index_known) ready = 0;
      if (!ready) return;
      for (int b = 0; b < num_beam; b++) beat[b] = chip.outs[b].pop_front();
      if (!scoring || chip.ranges.size() == 0) continue;
      for (int b = 1; b < num_beam; b++) begin
        if (beat[b].cycle != beat[0].cycle)
          ndb_log::error($sformatf("chip %0d: beams out of step", c));
      end

      if (chip.latency < 0) chip.latency = beat[0].cycle - chip.ranges[$].start;
      u = beat[0].cycle - chip.latency;
      if (!chip.valid_at(u)) begin
        ndb_log::error($sformatf("chip %0d: beat at stream position %0d, where the chip has no valid beat",
                                 c, u));
        continue;
      end
      if (chip.last_u >= 0 && u <= chip.last_u)
        ndb_log::error($sformatf("chip %0d: stream position %0d repeated", c, u));
      else if (chip.last_u >= 0 && u != chip.last_u + 1 && chip.valid_at(chip.last_u + 1))
        ndb_log::error($sformatf("chip %0d: beats lost between %0d and %0d", c, chip.last_u, u));
      chip.last_u = u;

      complete = !beat[0].user[TuserIncomplete];
      for (int b = 1; b < num_beam; b++) begin
        if (beat[b].user[TuserIncomplete] != beat[0].user[TuserIncomplete])
          ndb_log::error($sformatf("chip %0d: incomplete bit differs between beams at %0d", c, u));
      end
      if (!complete) chip.incomplete_u.push_back(u);
      if (beat[0].user[2] || beat[0].user[3]) chip.new_bank_u.push_back(u);
      for (int k = 0; k <= c; k++) chips[k].feed_to(u);
      if (ndb_cas_expect(c, u, int'(complete)) == 0) begin
        ndb_log::error($sformatf(
                       "chip %0d: complete beat at stream position %0d, but a chip before had none", c, u));
        continue;
      end
      chip.checked++;
      if (beat[0].data != '0) chip.nonzero++;
      if (beat[0].user[1:0] != 2'b00) chip.saturated++;
      for (int b = 0; b < num_beam; b++) begin
        logic [63:0] data;
        logic [7:0] user;
        data = 64'(ndb_cas_expect_data(b));
        user = 8'(ndb_cas_expect_user(b));
        if (beat[b].data != data || beat[b].user != user)
          ndb_log::error($sformatf(
                         "chip %0d beam %0d at %0d: data %h user %h, model %h user %h",
                         c, b, u, beat[b].data, beat[b].user, data, user));
        if (c == num_chips - 1 && u >= measure_u0 && u < measure_u1)
          ndb_cas_measure(b, u, longint'(beat[b].data));
      end
    end
  endfunction

  // Beats accepted under random tready, each beam on its own, at the stream
  // position that the holding register model gives
  function void score_held(int c);
    ndb_cas_chip chip;
    chip = chips[c];
    for (int k = 0; k <= c; k++) if (!chips[k].index_known) return;
    for (int b = 0; b < num_beam; b++) begin
      while (chip.accepted[b].size() > 0) begin
        ndb_cas_beat_t beat;
        logic [63:0] data;
        logic [7:0] user;
        bit complete;
        beat = chip.accepted[b].pop_front();
        complete = !beat.user[TuserIncomplete];
        if (b == 0 && !complete) chip.incomplete_u.push_back(beat.u);
        for (int k = 0; k <= c; k++) chips[k].feed_to(beat.u);
        if (ndb_cas_expect(c, beat.u, int'(complete)) == 0) begin
          ndb_log::error($sformatf("chip %0d beam %0d: beat at %0d has no model beat", c, b, beat.u));
          continue;
        end
        data = 64'(ndb_cas_expect_data(b));
        user = 8'(ndb_cas_expect_user(b));
        if (beat.data != data || beat.user != user)
          ndb_log::error($sformatf("chip %0d beam %0d at %0d: data %h user %h, model %h user %h", c, b,
                                   beat.u, beat.data, beat.user, data, user));
        if (b == 0) begin
          chip.checked++;
          if (beat.data != '0) chip.nonzero++;
          if (beat.user[1:0] != 2'b00) chip.saturated++;
          chip.last_u = beat.u;
        end
      end
    end
  endfunction

  // Reset and bring-up

  // rst_n of every chip, the chip c released release_delay[c] clocks after chip 0
  task automatic power_on(int release_delay[MaxChips]);
    int longest;
    longest = 0;
    for (int c = 0; c < num_chips; c++) chips[c].lane_vif.rst_n = 1'b1;
    #100;
    for (int c = 0; c < num_chips; c++) begin
      chips[c].lane_vif.rst_n = 1'b0;
      chips[c].lanes_on = 1;
      if (release_delay[c] > longest) longest = release_delay[c];
    end
    clocks(10);
    for (int t = 0; t <= longest; t++) begin
      for (int c = 0; c < num_chips; c++) begin
        if (t == release_delay[c]) begin
          chips[c].lane_vif.rst_n = 1'b1;
          chips[c].release_cycle = cycle;
        end
      end
      if (t < longest) clocks(1);
    end
    clocks(4);
  endtask

  // Waits for a clock well away from the next frame start, so that the next
  // alignment is known
  task automatic away_from_frame();
    while (cycle % FramePeriod < 64 || cycle % FramePeriod > FramePeriod - 128) clocks(1);
  endtask

  function longint next_frame(longint after);
    return (after / FramePeriod + 1) * FramePeriod;
  endfunction

  // Role, lag and shifts of chip c, written in a soft reset that the caller ends
  task automatic configure(int c, int lag);
    ndb_cas_chip chip;
    chip = chips[c];
    chip.soft_reset(1);
    chip.apb.wr(AddrCasCtrl, 32'(role_of(c)));
    chip.apb.wr(AddrCasLag, 32'(lag));
    if (cas_timeout[c] != '0) chip.apb.wr(AddrCasTimeout, cas_timeout[c]);
    for (int b = 0; b < num_beam; b++) begin
      chip.apb.wr(AddrBeamCfg + 18'(4 * b), 32'(shift[b]));
      ndb_cas_set_shift(c, b, shift[b]);
    end
    chip.role = role_of(c);
    chip.lag = lag;
  endtask

  // Ends the soft reset of every chip in the mask at once, and expects them
  // to align at the next frame start
  task automatic release_all(int mask, bit restart_scoring);
    longint start;
    away_from_frame();
    start = next_frame(cycle + 64);
    fork
      begin
        for (int c = 0; c < num_chips; c++) begin
          automatic int chip_id = c;
          if (mask[c])
            fork
              chips[chip_id].soft_reset(0);
            join_none
        end
        wait fork;
      end
    join
    if (next_frame(cycle + 20) != start) ndb_log::error("soft reset release too close to a frame start");
    for (int c = 0; c < num_chips; c++) begin
      if (!mask[c]) continue;
      chips[c].start_range(start);
      chips[c].last_u = -1;
      if (restart_scoring) chips[c].latency = -1;
    end
  endtask

  // Sets the soft reset of the chips in the mask, closing their streams
  task automatic soft_reset_all(int mask);
    fork
      begin
        for (int c = 0; c < num_chips; c++) begin
          automatic int chip_id = c;
          if (mask[c])
            fork
              chips[chip_id].soft_reset(1);
            join_none
        end
        wait fork;
      end
    join
    for (int c = 0; c < num_chips; c++) begin
      if (!mask[c]) continue;
      chips[c].stop_range(cycle);
      if (scoring && chips[c].index_known) begin
        chips[c].feed_to(cycle);
        ndb_cas_soft_reset(c, chips[c].index_of(cycle));
      end
    end
  endtask

  // Index of stream position u on every chip, from FRAME_INDEX after the alignment at start
  task automatic learn_indices(longint start);
    while (cycle < start + 64) clocks(1);
    for (int c = 0; c < num_chips; c++) begin
      longint frame_index;
      chips[c].apb.rd64(AddrFrameIndexLo, frame_index);
      chips[c].index_offset = frame_index - 2 * start;
      chips[c].index_known = 1;
    end
  endtask

  // The testbench's view of chip c from its rst_n on
  function void stop_chip(int c);
    chips[c].feed_to(cycle);
    chips[c].stop_range(cycle);
    chips[c].index_known = 0;
    ndb_cas_reset_chip(c);
  endfunction

  // Releases rst_n of chip c and brings it back with its role and CAS_LAG.
  // It rejoins at the next frame start, and its new index base is read from
  // FRAME_INDEX there.
  task automatic rejoin(int c, output longint start);
    ndb_cas_chip chip;
    longint frame_index;
    chip = chips[c];
    chip.lane_vif.rst_n = 1'b1;
    chip.release_cycle = cycle;
    clocks(4);
    configure(c, chip.lag);
    release_all(1 << c, 0);
    start = chip.ranges[$].start;
    while (cycle < start + 64) clocks(1);
    chip.apb.rd64(AddrFrameIndexLo, frame_index);
    chip.index_offset = frame_index - 2 * start;
    chip.fed_u = start - 1;
    chip.index_known = 1;
  endtask

  // Firmware bring-up: roles with a guessed lag, then each hop's measured lag
  // in chain order. Scoring starts at the alignment after the last step.
  task automatic bring_up(int guess = 0);
    int mask;
    mask = (1 << num_chips) - 1;
    for (int k = 1; k < num_chips; k++) links[k].latency = hop_latency[k];
    for (int c = 0; c < num_chips; c++) configure(c, c == 0 ? 0 : guess);
    release_all(mask, 0);
    for (int k = 1; k < num_chips; k++) begin
      bit aligned;
      bit lag_valid;
      int measured;
      longint waited;
      waited = 0;
      clocks(2 * FramePeriod + 200);
      chips[k].read_status(aligned, lag_valid, measured);
      if (!lag_valid) begin
        ndb_log::error($sformatf("chip %0d measured no lag during bring-up", k));
        measured = 0;
      end
      ndb_log::info($sformatf("hop %0d: link latency %0d, measured lag %0d", k, hop_latency[k], measured));
      if (measured > 127) begin
        ndb_log::error($sformatf("hop %0d: lag %0d beyond CAS_LAG", k, measured));
        measured = 127;
      end
      configure(k, measured + lag_extra[k]);
      release_all(1 << k, 0);
    end

    // a clean start of every chip together
    clocks(2 * FramePeriod);
    soft_reset_all(mask);
    for (int c = 0; c < num_chips; c++) chips[c].ranges.delete();
    scoring = 1;
    release_all(mask, 1);
    learn_indices(chips[0].ranges[$].start);
  endtask

  // Random weights in every chip's shadow, written on all chips at once and
  // swapped in at stream position u on every chip, or soon when u has passed
  task automatic load_weights(inout longint u, input int amplitude = 32767);
    int words[MaxChips][MaxBeam][NumWeights];
    for (int c = 0; c < num_chips; c++)
      for (int b = 0; b < num_beam; b++)
        for (int k = 0; k < 4 * num_elem; k++) words[c][b][k] = int'(rng.word(amplitude));
    fork
      begin
        for (int c = 0; c < num_chips; c++) begin
          automatic int chip_id = c;
          fork
            for (int b = 0; b < num_beam; b++)
              for (int k = 0; k < 4 * num_elem; k++)
                chips[chip_id].apb.wr(WinWeightShadowBase + 18'(4 * (64 * b + k)),
                                      32'(words[chip_id][b][k]));
          join_none
        end
        wait fork;
      end
    join
    for (int c = 0; c < num_chips; c++)
      for (int b = 0; b < num_beam; b++)
        for (int k = 0; k < 4 * num_elem; k++) ndb_cas_write_weight(c, b, k, words[c][b][k]);
    if (u < cycle + 300) u = cycle + 300;
    swap_all(u, (1 << num_beam) - 1);
  endtask

  // Bank swap of the beams in the mask at stream position u on every chip
  task automatic swap_all(longint u, int beams);
    for (int c = 0; c < num_chips; c++) begin
      int op;
      bit err;
      longint index;
      index = chips[c].index_of(u);
      op = int'(OpBankSwap) | (beams << 16);
      chips[c].apb.wr(AddrCmdIndexLo, index[31:0]);
      chips[c].apb.wr(AddrCmdIndexHi, index[63:32]);
      chips[c].apb.write(AddrCmdOp, 32'(op), err);
      if (err) ndb_log::error($sformatf("chip %0d: bank swap push at %0d rejected", c, index));
      else if (ndb_cas_event(c, index, op) != 0)
        ndb_log::error($sformatf("chip %0d: model refused the swap at %0d", c, index));
    end
  endtask

  // Runs until every chip has put out the beat at stream position u
  task automatic wait_u(longint u, int limit = 100000);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit done;
      done = 1;
      for (int c = 0; c < num_chips; c++) if (chips[c].last_u < u) done = 0;
      if (done) return;
      clocks(1);
      waited++;
    end
    ndb_log::error($sformatf("stream never reached position %0d", u));
  endtask

  function void check(bit condition, string text);
    if (!condition) ndb_log::error(text);
  endfunction

  task automatic expect_counter(int c, logic [17:0] addr, longint expected, string name);
    longint value;
    chips[c].read_counter(addr, value);
    if (value != expected)
      ndb_log::error($sformatf("chip %0d %s = %0d, expected %0d", c, name, value, expected));
  endtask

  // Clears the cascade counters and the cascade interrupt of every chip
  task automatic clear_cascade(int c);
    chips[c].apb.wr(AddrCasMissingCnt, 0);
    chips[c].apb.wr(AddrCasLateCnt, 0);
    chips[c].apb.wr(AddrCasIndexErrCnt, 0);
    chips[c].apb.wr(AddrCasMarkerLostCnt, 0);
    chips[c].apb.wr(AddrCasAlignCnt, 0);
    chips[c].apb.wr(AddrCasSeqErrCnt, 0);
    chips[c].apb.wr(AddrCasRetSeqErrCnt, 0);
    for (int b = 0; b < num_beam; b++) chips[c].apb.wr(AddrCasIncompleteCnt + 18'(4 * b), 0);
    chips[c].apb.wr(AddrIrqStatus, 32'(1) << IrqStatusCasLinkErrLsb);
    chips[c].incomplete_u.delete();
  endtask

  function void finish(string name);
    if (finished) return;
    finished = 1;
    for (int c = 0; c < num_chips; c++)
      ndb_log::info($sformatf("chip %0d: %0d beats checked, %0d of them not zero, latency %0d", c,
                              chips[c].checked, chips[c].nonzero, chips[c].latency));
    if (ndb_log::errors == 0) $display("TEST %s PASSED", name);
    else $display("TEST %s FAILED with %0d errors", name, ndb_log::errors);
    $finish;
  endfunction
endclass
