// Lane driver: per-lane skew, frame markers, frame pulses and valid gaps
class ndb_lane_driver;
  virtual ndb_lane_tb_if vif;
  int num_elem;
  int skew[MaxElem];
  int period;
  longint origin;
  bit enable;
  // a frame pulse at every frame start, besides the scheduled ones
  bit pulse_every_frame;
  longint pulses[$];
  bit marker_override[longint];

  function new(virtual ndb_lane_tb_if vif, int num_elem);
    this.vif = vif;
    this.num_elem = num_elem;
    period = 1024;
    origin = 0;
    enable = 0;
    pulse_every_frame = 0;
    foreach (skew[l]) skew[l] = 0;
  endfunction

  static function longint key(int lane, longint u);
    return (longint'(lane) << 56) ^ u;
  endfunction

  function bit frame_start(longint u);
    longint phase;
    phase = (u - origin) % period;
    return phase == 0;
  endfunction

  function bit marker(int lane, longint u);
    longint k;
    k = key(lane, u);
    if (marker_override.exists(k)) return marker_override[k];
    return frame_start(u);
  endfunction

  function longint next_frame_start(longint after);
    longint phase;
    phase = (after - origin) % period;
    if (phase < 0) phase += period;
    return phase == 0 ? after : after + period - phase;
  endfunction

  // Frame pulse at the first frame start at or after the given clock
  function longint schedule_pulse(longint after);
    longint pulse;
    pulse = next_frame_start(after);
    pulses.push_back(pulse);
    return pulse;
  endfunction

  function void schedule_pulse_at(longint clock);
    pulses.push_back(clock);
  endfunction

  // Moves the lane's marker of frame u by delta clocks
  function void move_marker(int lane, longint u, int delta);
    marker_override[key(lane, u)] = 0;
    marker_override[key(lane, u+delta)] = 1;
  endfunction

  function int max_skew(int lanes);
    int worst;
    worst = 0;
    for (int l = 0; l < num_elem; l++) begin
      if (lanes[l] && skew[l] > worst) worst = skew[l];
    end
    return worst;
  endfunction

  // A word at clock t carries stream position u = t - skew, so the marked
  // words of all lanes share one u. Data and valid come from the stimulus.
  function void tick(longint cycle);
    logic [767:0] data;
    logic [ 15:0] valid;
    logic [ 15:0] markers;
    data = '0;
    valid = '0;
    markers = '0;
    for (int l = 0; l < num_elem; l++) begin
      longint u;
      u = cycle - skew[l];
      data[48*l+:48] = 48'(ndb_dpi_stim_word(l, u));
      valid[l] = enable && ndb_dpi_stim_valid(l, u) != 0;
      markers[l] = enable && marker(l, u);
    end
    while (pulses.size() > 0 && pulses[0] < cycle) void'(pulses.pop_front());
    vif.frame_pulse = (pulses.size() > 0 && pulses[0] == cycle) ||
                      (enable && pulse_every_frame && frame_start(cycle));
    vif.lane_data   = data;
    vif.lane_valid  = valid;
    vif.lane_marker = markers;
  endfunction
endclass
