// Beam output scoreboard
typedef struct {
  longint cycle;
  logic [3:0] tvalid;
  logic [3:0] tready;
  logic [255:0] tdata;
  logic [31:0] tuser;
} ndb_out_rec_t;

typedef struct {
  longint pulse;
  int delay;
  longint release_clock;
  longint latest_marker;
  int lanes;
  longint end_k;
} ndb_epoch_t;

typedef enum int {
  SbIdle,
  SbPending,
  SbActive
} ndb_sb_state_e;

typedef struct {
  int beam;
  longint u0;
  longint u1;
  real power;
  longint samples;
} ndb_window_t;

class ndb_scoreboard;
  int num_beam;
  ndb_out_rec_t records[$];
  ndb_out_rec_t prev;
  bit have_prev;
  longint ignore_until;

  ndb_epoch_t epochs[$];
  ndb_epoch_t cur;
  ndb_sb_state_e state;
  longint base;
  bit end_window;

  longint index_offset;
  bit offset_known;
  longint release_latency;
  int latencies[$];
  int alignments;
  int ended;

  longint offers;
  longint checked_beats;
  longint last_u;
  longint mismatches;
  bit model_failed;
  ndb_window_t windows[$];

  // Adaptation tests: the engine model runs beside the full-rate model
  bit adapt;

  function new(int num_beam);
    this.num_beam   = num_beam;
    release_latency = -1;
    hard_reset(0);
  endfunction

  // rst_n: the model and every expectation start again
  function void hard_reset(longint cycle);
    records.delete();
    epochs.delete();
    have_prev = 0;
    ignore_until = cycle + 3;
    state = SbIdle;
    end_window = 0;
    offset_known = 0;
    last_u = -1;
    offers = 0;
  endfunction

  function void push(ndb_out_rec_t rec);
    records.push_back(rec);
  endfunction

  // The test has scheduled a frame pulse that must align the lanes
  function void expect_alignment(longint pulse, int delay, int lanes, longint latest_marker);
    ndb_epoch_t epoch;
    epoch.pulse = pulse;
    epoch.delay = delay;
    epoch.release_clock = pulse + delay;
    epoch.latest_marker = latest_marker;
    epoch.lanes = lanes;
    epoch.end_k = -1;
    epochs.push_back(epoch);
  endfunction

  // The current alignment ends after beat k (a loss the test predicts)
  function void expect_end(longint pulse, longint k);
    if ((state != SbIdle) && cur.pulse == pulse) cur.end_k = k;
    foreach (epochs[i]) if (epochs[i].pulse == pulse) epochs[i].end_k = k;
  endfunction

  function bit active();
    return state == SbActive;
  endfunction

  function bit idle();
    return state == SbIdle && epochs.size() == 0;
  endfunction

  function void learn_offset(longint frame_index);
    index_offset = frame_index - 2 * cur.release_clock;
    offset_known = 1;
  endfunction

  function longint first_index();
    return 2 * cur.release_clock + index_offset;
  endfunction

  // Index of stream position u in the current alignment
  function longint index_of(longint u);
    return 2 * (cur.release_clock + u - cur.pulse) + index_offset;
  endfunction

  // Sample index at the ingest output in a testbench clock, and the clock of
  // an index. The first valid beat of an alignment leaves the ingest four
  // clocks after the release clock, which ties the index to the clock through
  // FRAME_INDEX.
  function longint index_at(longint clock);
    return 2 * (clock - 4) + index_offset;
  endfunction

  function longint clock_of(longint index);
    return (index - index_offset) / 2 + 4;
  endfunction

  // Stream position of an index in the current alignment
  function longint u_of(longint index);
    return cur.pulse + (index - index_offset) / 2 - cur.release_clock;
  endfunction

  function void add_window(int beam, longint u0, longint u1);
    ndb_window_t window;
    window.beam = beam;
    window.u0 = u0;
    window.u1 = u1;
    window.power = 0.0;
    window.samples = 0;
    windows.push_back(window);
  endfunction

  function void measure(int beam, longint u, logic [63:0] data);
    foreach (windows[i]) begin
      if (windows[i].beam == beam && u >= windows[i].u0 && u < windows[i].u1) begin
        for (int s = 0; s < 2; s++) begin
          real re;
          real im;
          re = real'($signed(data[32*s+:16]));
          im = real'($signed(data[32*s+16+:16]));
          windows[i].power += re * re + im * im;
          windows[i].samples++;
        end
      end
    end
  endfunction

  function void process();
    while (records.size() > 0) begin
      ndb_out_rec_t rec;
      rec = records[0];
      if (rec.cycle <= ignore_until || !have_prev) begin
        prev = rec;
        have_prev = 1;
        void'(records.pop_front());
        continue;
      end
      if (!step(rec)) break;
      prev = rec;
      void'(records.pop_front());
    end
  endfunction

  // Settles clock t = prev.cycle with the ports seen in rec.cycle. In clock t
  // the combiner offers beat k = t - base, each beam's model register takes
  // it or drops it, and the port must show that register in clock t + 1. The
  // base is the first beat seen on a beam whose register could take it.
  // Returns 0 to wait for the index offset.
  function bit step(ndb_out_rec_t rec);
    longint t;
    longint k;
    int open;
    bit offer;
    t = prev.cycle;
    offer = 0;
    k = 0;

    open = -1;
    for (int b = num_beam - 1; b >= 0; b--) begin
      if (ndb_dpi_out_full(b) == 0 || prev.tready[b]) open = b;
    end

    if (state == SbIdle && epochs.size() > 0) begin
      cur   = epochs.pop_front();
      state = SbPending;
    end

    if (state == SbPending) begin
      if (open >= 0 && rec.tvalid[open]) begin
        base  = t;
        state = SbActive;
        alignments++;
        if (release_latency < 0) release_latency = base - cur.release_clock;
        else if (base - cur.release_clock != release_latency)
          ndb_log::error($sformatf(
                         "alignment %0d: first beat %0d clocks after release, earlier %0d",
                         alignments,
                         base - cur.release_clock,
                         release_latency
                         ));
        latencies.push_back(int'(base + 1 - cur.latest_marker));
        ndb_dpi_set_lanes(cur.lanes);
      end else if (t > cur.release_clock + 400) begin
        ndb_log::error($sformatf("no beam output for the alignment at pulse %0d", cur.pulse));
        state = SbIdle;
      end
    end

    if (state == SbActive) begin
      k = t - base;
      if (cur.end_k >= 0) offer = k <= cur.end_k;
      else if (end_window && open >= 0) begin
        offer = rec.tvalid[open];
        if (!offer) cur.end_k = k - 1;
      end else offer = 1;
      if (!offer) begin
        state = SbIdle;
        ended++;
        ndb_log::hit("alignment_ended");
        for (int b = 0; b < num_beam; b++) begin
          if (ndb_dpi_out_full(b) != 0 && !prev.tready[b]) ndb_log::hit("beat_held_at_stream_end");
        end
      end
    end

    if (offer) begin
      longint u;
      if (!offset_known) return 0;
      u = cur.pulse + k;
      if (adapt && !adapt_before(u)) return 0;
      ndb_dpi_feed(index_of(u), u);
      if (adapt) adapt_after(u);
      offers++;
      last_u = u;
    end

    for (int b = 0; b < num_beam; b++) begin
      bit full;
      if (ndb_dpi_out_full(b) != 0 && prev.tready[b]) begin
        measure(b, ndb_dpi_out_u(b), prev.tdata[64*b+:64]);
        cover_beat(prev.tuser[8*b+:8]);
      end
      if (offer && ndb_dpi_out_full(b) != 0 && !prev.tready[b]) ndb_log::hit("beat_dropped");
      full = ndb_dpi_out_step(b, int'(offer), int'(prev.tready[b])) != 0;
      if (rec.tvalid[b] != full) begin
        mismatches++;
        ndb_log::error($sformatf(
                       "beam %0d clock %0d: tvalid %0d, model %0d (beat offered %0d, k %0d)",
                       b,
                       rec.cycle,
                       rec.tvalid[b],
                       full,
                       offer,
                       k
                       ));
      end else if (full) begin
        logic [63:0] expected_data;
        logic [ 7:0] expected_user;
        expected_data = 64'(ndb_dpi_out_data(b));
        expected_user = 8'(ndb_dpi_out_user(b));
        checked_beats++;
        if (rec.tdata[64*b+:64] != expected_data || rec.tuser[8*b+:8] != expected_user) begin
          mismatches++;
          ndb_log::error($sformatf(
                         "beam %0d clock %0d index %0d: tdata %016h tuser %02h, model %016h %02h",
                         b,
                         rec.cycle,
                         ndb_dpi_out_index(
                             b
                         ),
                         rec.tdata[64*b+:64],
                         rec.tuser[8*b+:8],
                         expected_data,
                         expected_user
                         ));
        end
      end
    end

    if (!model_failed && ndb_dpi_error() != "") begin
      ndb_log::error($sformatf("model: %s", ndb_dpi_error()));
      model_failed = 1;
    end
    return 1;
  endfunction

  // A scheduled swap near a commit write is tried both ways against the
  // beats that follow, so the engine model may need records ahead of this
  // one. Beat k + j shows in records[j] while tready stays high.
  function bit adapt_before(longint u);
    int ahead;
    ahead = ndb_adapt_lookahead(index_of(u));
    if (records.size() < ahead + 1) return 0;
    for (int j = 0; j <= ahead; j++) begin
      for (int b = 0; b < num_beam; b++) begin
        bit taken;
        taken = j == 0 ? (ndb_dpi_out_full(b) == 0 || prev.tready[b]) : records[j-1].tready[b];
        ndb_adapt_observe(j, b, int'(records[j].tvalid[b] && taken), records[j].tdata[64*b+:64],
                          int'(records[j].tuser[8*b+:8]));
      end
    end
    ndb_adapt_before(index_of(u), u);
    return 1;
  endfunction

  function void adapt_after(longint u);
    string text;
    ndb_adapt_after(index_of(u));
    for (text = ndb_adapt_error(); text != ""; text = ndb_adapt_error()) ndb_log::error(text);
  endfunction

  function void cover_beat(logic [7:0] tuser);
    if (tuser[0]) ndb_log::hit("tuser_saturated_sample0");
    if (tuser[1]) ndb_log::hit("tuser_saturated_sample1");
    if (tuser[2]) ndb_log::hit("tuser_new_bank_sample0");
    if (tuser[3]) ndb_log::hit("tuser_new_bank_sample1");
    if (tuser[4]) ndb_log::hit("tuser_overrange_sample0");
    if (tuser[5]) ndb_log::hit("tuser_overrange_sample1");
  endfunction

  function longint drops(int beam);
    return ndb_dpi_count(CntDrop, beam);
  endfunction

  function longint delivered(int beam);
    return ndb_dpi_count(CntDelivered, beam);
  endfunction
endclass
