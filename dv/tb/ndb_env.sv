// Testbench environment: components, the per-clock tick and firmware helpers
class ndb_env;
  virtual ndb_lane_tb_if lane_vif;
  virtual ndb_axis_tb_if axis_vif;
  virtual ndb_apb_tb_if apb_vif;
  virtual ndb_axi_tb_if axi_vif;
  int num_elem;
  int num_beam;
  int cap_rows;
  int seed;
  string test_name;
  longint cycle;
  longint max_cycles;
  bit finished;

  ndb_rng rng;
  ndb_lane_driver drv;
  ndb_stream_sink sink;
  ndb_apb_master apb;
  ndb_axi_memory axi;
  ndb_scoreboard sb;

  // Firmware's view of the configuration
  int release_delay;
  int elem_mask;
  longint reset_release;

  function new(virtual ndb_lane_tb_if lane_vif, virtual ndb_axis_tb_if axis_vif,
               virtual ndb_apb_tb_if apb_vif, virtual ndb_axi_tb_if axi_vif, int num_elem,
               int num_beam);
    this.lane_vif = lane_vif;
    this.axis_vif = axis_vif;
    this.apb_vif = apb_vif;
    this.axi_vif = axi_vif;
    this.num_elem = num_elem;
    this.num_beam = num_beam;
    cycle = 0;
    max_cycles = 200000;
    finished = 0;
  endfunction

  function void build(int new_seed);
    seed = new_seed;
    ndb_dpi_init(num_elem, num_beam, seed);
    rng  = new(longint'(seed));
    drv  = new(lane_vif, num_elem);
    sink = new(axis_vif, num_beam, seed);
    apb  = new(apb_vif);
    axi  = new(axi_vif, seed);
    sb   = new(num_beam);
    apb.idle();
    axi.reset();
    lane_vif.rst_n = 1'b0;
  endfunction

  function int all_lanes();
    return (1 << num_elem) - 1;
  endfunction

  function int all_beams();
    return (1 << num_beam) - 1;
  endfunction

  bit powered;

  // Runs at every falling edge, before any test code of that clock
  function void tick();
    ndb_out_rec_t rec;
    cycle++;
    ndb_log::cycle = cycle;
    sink.tick();
    drv.tick(cycle);
    // the bus is sampled only once the first reset has been applied, since
    // outputs before the first clock edge hold no reset value yet
    if (powered) axi.tick();
    rec.cycle  = cycle;
    rec.tvalid = axis_vif.tvalid;
    rec.tready = axis_vif.tready;
    rec.tdata  = axis_vif.tdata;
    rec.tuser  = axis_vif.tuser;
    sb.push(rec);
    sb.process();
    if (ndb_digest::enabled) digest_clock();
    if (cycle > max_cycles && !finished) begin
      ndb_log::error($sformatf("watchdog: test still running after %0d clocks", max_cycles));
      finish();
    end
  endfunction

  // Inputs as driven for the coming rising edge, and once the first reset
  // has been applied, every beat offered and every change of irq
  function void digest_clock();
    logic [767:0] lanes;
    lanes = lane_vif.lane_data & ((768'(1) << (48 * num_elem)) - 768'(1));
    ndb_digest::drive($sformatf(
                      "%b %b %h %h %h apb %b%b%b %h %h %h axi %b%b %b %h %h %b %b %h %h %b %h lanes %0h",
                      lane_vif.rst_n,
                      lane_vif.frame_pulse,
                      lane_vif.lane_valid,
                      lane_vif.lane_marker,
                      axis_vif.tready,
                      apb_vif.psel,
                      apb_vif.penable,
                      apb_vif.pwrite,
                      apb_vif.paddr,
                      apb_vif.pwdata,
                      apb_vif.pstrb,
                      axi_vif.awready,
                      axi_vif.wready,
                      axi_vif.bvalid,
                      axi_vif.bid,
                      axi_vif.bresp,
                      axi_vif.arready,
                      axi_vif.rvalid,
                      axi_vif.rid,
                      axi_vif.rresp,
                      axi_vif.rlast,
                      axi_vif.rdata,
                      lanes
                      ));
    if (!powered) return;

    for (int b = 0; b < num_beam; b++) begin
      if (!axis_vif.tvalid[b]) continue;
      ndb_digest::observe($sformatf(
                          "beat %0d ready %b data %h user %h",
                          b,
                          axis_vif.tready[b],
                          axis_vif.tdata[64*b+:64],
                          axis_vif.tuser[8*b+:8]
                          ));
      if (axis_vif.tready[b]) ndb_digest::beats++;
    end

    if (int'(apb_vif.irq) != ndb_digest::last_irq) begin
      ndb_digest::observe($sformatf("irq %b", apb_vif.irq));
      ndb_digest::last_irq = int'(apb_vif.irq);
    end
  endfunction

  function void finish();
    finished = 1;
    ndb_digest::report();
    if (sb.records.size() > 2)
      ndb_log::error($sformatf("scoreboard stalled with %0d clocks unchecked", sb.records.size()));
    if (sb.state == SbPending || sb.epochs.size() > 0)
      ndb_log::error("an expected alignment never gave beam output");
    ndb_log::report_covers();
    if (ndb_log::errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, ndb_log::errors);
    $finish;
  endfunction

  task automatic clocks(int count);
    repeat (count) begin
      @(negedge lane_vif.clk);
      #1;
    end
  endtask

  function void check(bit condition, string text);
    if (!condition) ndb_log::error(text);
  endfunction

  // Reset and alignment

  // rst_n from the start of simulation, with the model and scoreboard reset
  task automatic power_on(int low_clocks = 10);
    // a falling edge before the first clock edge, so that the asynchronous
    // reset acts from the start as a low level would on silicon
    lane_vif.rst_n = 1'b1;
    #100;
    lane_vif.rst_n = 1'b0;
    ndb_dpi_model_reset();
    sb.hard_reset(cycle + longint'(low_clocks));
    drv.enable = 1;
    clocks(low_clocks);
    lane_vif.rst_n = 1'b1;
    powered = 1'b1;
    reset_release = cycle;
    release_delay = 0;
    elem_mask = 0;
    clocks(4);
  endtask

  // rst_n in mid traffic, released at the falling edge this task returns on
  task automatic pulse_reset(int low_clocks);
    lane_vif.rst_n = 1'b0;
    ndb_dpi_model_reset();
    sb.hard_reset(cycle + longint'(low_clocks));
    clocks(low_clocks);
    lane_vif.rst_n = 1'b1;
    powered = 1'b1;
    reset_release = cycle;
    release_delay = 0;
    elem_mask = 0;
  endtask

  // Schedules the next frame pulse at least margin clocks ahead and expects
  // the lanes unmasked now to align on it
  task automatic align(output longint pulse, input int margin = 8);
    int lanes;
    lanes = all_lanes() & ~elem_mask;
    pulse = drv.schedule_pulse(cycle + longint'(margin));
    sb.expect_alignment(pulse, release_delay, lanes, pulse + longint'(drv.max_skew(lanes)));
  endtask

  // Waits for the first beat of the alignment, then reads FRAME_INDEX. The
  // first alignment after rst_n learns the index offset, later ones check it.
  task automatic wait_aligned(input longint pulse, input int limit = 2000);
    longint frame_index;
    int waited;
    waited = 0;
    while (!(sb.state == SbActive && sb.cur.pulse == pulse) && waited < limit) begin
      clocks(1);
      waited++;
    end
    if (waited >= limit) begin
      ndb_log::error($sformatf("alignment at pulse %0d gave no beam output", pulse));
      return;
    end
    apb.rd64(AddrFrameIndexLo, frame_index);
    if (!sb.offset_known) begin
      sb.learn_offset(frame_index);
      ndb_log::info($sformatf("frame start at index %0d", frame_index));
    end else if (frame_index != sb.first_index()) begin
      ndb_log::error(
          $sformatf(
          "FRAME_INDEX %0d, expected %0d from the release clock", frame_index, sb.first_index()));
    end
  endtask

  // Waits until the scoreboard has settled the beat at stream position u
  task automatic wait_u(longint u, int limit = 100000);
    int waited;
    waited = 0;
    while (sb.last_u < u && waited < limit) begin
      clocks(1);
      waited++;
    end
    if (waited >= limit) ndb_log::error($sformatf("stream never reached position %0d", u));
  endtask

  // Lane input of zeros from the next clocks on, then waits until the
  // counters can no longer move
  task automatic quiesce(output longint u_end, input int length = 200);
    longint u0;
    u0 = cycle + 2;
    ndb_dpi_stim_zero(all_lanes(), u0, u0 + longint'(length));
    u_end = u0 + longint'(length);
    wait_u(u0 + 40);
    clocks(8);
  endtask

  // Register helpers

  task automatic set_release_delay(int delay);
    apb.wr(AddrIngCfg, 32'(delay));
    release_delay = delay;
  endtask

  task automatic set_elem_mask(int mask);
    apb.wr(AddrElemMask, 32'(mask));
    elem_mask = mask;
    ndb_dpi_set_mask(mask);
  endtask

  task automatic set_shift(int beam, int shift);
    apb.wr(AddrBeamCfg + 18'(4 * beam), 32'(shift));
    ndb_dpi_set_shift(beam, shift);
  endtask

  task automatic write_weight(int beam, int k, int word);
    apb.wr(WinWeightShadowBase + 18'(4 * (64 * beam + k)), 32'(word));
    ndb_dpi_write_weight(beam, k, word);
  endtask

  task automatic write_coef(int elem, int tap, int word);
    apb.wr(WinEqShadowBase + 18'(4 * (8 * elem + tap)), 32'(word));
    ndb_dpi_write_coef(elem, tap, word);
  endtask

  task automatic load_random_weights(int beams, int amplitude = 32767);
    for (int b = 0; b < num_beam; b++) begin
      if (!beams[b]) continue;
      for (int k = 0; k < 4 * num_elem; k++) write_weight(b, k, int'(rng.word(amplitude)));
    end
  endtask

  // Tap 0 near unity gain, the other taps small, so few samples saturate
  task automatic load_random_coefs(int elems);
    for (int e = 0; e < num_elem; e++) begin
      if (!elems[e]) continue;
      for (int t = 0; t < EqTaps; t++) begin
        int word;
        if (t == 0) word = {16'(rng.range(-4000, 4000)), 16'(rng.range(6000, 14000))};
        else word = int'(rng.word(1500));
        write_coef(e, t, word);
      end
    end
  endtask

  task automatic random_shifts(int low, int high);
    for (int b = 0; b < num_beam; b++) set_shift(b, rng.range(low, high));
  endtask

  // Immediate event, registered with the model at the index the block chose
  task automatic imm_event(input int op, output longint index, output bit err);
    apb.write(AddrImmEvent, 32'(op), err);
    index = -1;
    if (err) return;
    apb.rd64(AddrImmIndexLo, index);
    ndb_log::hit(index[0] ? "event_odd_index" : "event_even_index");
    if (ndb_dpi_event(index, op) != 0)
      ndb_log::error($sformatf("model refused the event 0x%08h at index %0d", op, index));
  endtask

  task automatic imm_event_ok(input int op, output longint index);
    bit err;
    imm_event(op, index, err);
    if (err) ndb_log::error($sformatf("IMM_EVENT 0x%08h got PSLVERR", op));
  endtask

  task automatic swap_banks(input int beams, output longint index);
    index = -1;
    if (beams != 0) imm_event_ok(OpBankSwap | (beams << 16), index);
  endtask

  task automatic swap_eq(output longint index);
    imm_event_ok(OpEqSwap, index);
  endtask

  // Active banks against the model
  task automatic check_active_weights(int beams);
    for (int b = 0; b < num_beam; b++) begin
      if (!beams[b]) continue;
      for (int k = 0; k < 4 * num_elem; k++) begin
        apb.expect_read(WinWeightActiveBase + 18'(4 * (64 * b + k)), 32'(ndb_dpi_weight(b, k, 1)),
                        $sformatf("WIN_WEIGHT_ACTIVE beam %0d entry %0d", b, k));
      end
    end
  endtask

  task automatic check_eq_banks(bit active);
    for (int e = 0; e < num_elem; e++) begin
      for (int t = 0; t < EqTaps; t++) begin
        apb.expect_read((active ? WinEqActiveBase : WinEqShadowBase) + 18'(4 * (8 * e + t)),
                        32'(ndb_dpi_coef(e, t, int'(active))), $sformatf(
                        "%s element %0d tap %0d", active ? "WIN_EQ_ACTIVE" : "WIN_EQ_SHADOW", e, t
                        ));
      end
    end
  endtask

  // Counters against the model, after quiesce()
  task automatic check_datapath_counters();
    for (int l = 0; l < num_elem; l++) begin
      apb.expect_read(AddrOvrCnt + 18'(4 * l), 32'(ndb_dpi_count(CntOvr, l)), $sformatf(
                      "OVR_CNT[%0d]", l));
    end
    for (int b = 0; b < num_beam; b++) begin
      apb.expect_read(AddrBeamSatCnt + 18'(4 * b), 32'(ndb_dpi_count(CntBeamSat, b)), $sformatf(
                      "BEAM_SAT_CNT[%0d]", b));
      apb.expect_read(AddrBeamDropCnt + 18'(4 * b), 32'(ndb_dpi_count(CntDrop, b)), $sformatf(
                      "BEAM_DROP_CNT[%0d]", b));
    end
    apb.expect_read(AddrEqSatCnt, 32'(ndb_dpi_count(CntEqSat, 0)), "EQ_SAT_CNT");
    apb.expect_read(AddrLaneOvr, 32'(ndb_dpi_lane_ovr()), "LANE_OVR");
  endtask

  // Every beat offered reached the port, none dropped
  function void check_no_loss();
    for (int b = 0; b < num_beam; b++) begin
      longint delivered;
      delivered = sb.delivered(b);
      if (sb.drops(b) != 0)
        ndb_log::error($sformatf("beam %0d: %0d beats dropped with tready high", b, sb.drops(b)));
      if (delivered + longint'(ndb_dpi_out_full(b)) != sb.offers)
        ndb_log::error($sformatf(
                       "beam %0d: %0d beats delivered of %0d offered", b, delivered, sb.offers));
    end
  endfunction

  function void report_latency();
    foreach (sb.latencies[i])
    ndb_log::info($sformatf(
                  "alignment %0d: latency from the latest marked lane word to the beam beat %0d clocks",
                  i + 1,
                  sb.latencies[i]
                  ));
  endfunction
endclass
