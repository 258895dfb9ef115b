// One chip of the chain: lanes, firmware port, beam output monitor
class ndb_cas_chip;
  int id;
  int num_elem;
  int num_beam;
  int role;
  int lag;
  virtual ndb_lane_tb_if lane_vif;
  virtual ndb_axis_tb_if axis_vif;
  virtual ndb_apb_tb_if apb_vif;
  virtual ndb_link_tb_if link_vif;
  ndb_apb_master apb;

  bit lanes_on;
  longint release_cycle;
  bit index_known;
  longint index_offset;
  ndb_cas_range_t ranges[$];
  longint fed_u;
  longint latency;
  longint last_u;
  longint checked;
  longint nonzero;
  longint saturated;
  longint incomplete_u[$];
  longint new_bank_u[$];
  ndb_cas_beat_t outs[MaxBeam][$];

  // holding register of each beam, modelled once random tready starts
  bit holding;
  int ready_percent;
  ndb_rng ready_rng;
  bit held[MaxBeam];
  longint held_u[MaxBeam];
  longint drops[MaxBeam];
  ndb_cas_beat_t accepted[MaxBeam][$];

  function new(int id, int num_elem, int num_beam);
    this.id = id;
    this.num_elem = num_elem;
    this.num_beam = num_beam;
    lane_vif = ndb_cas_vifs::lane[id];
    axis_vif = ndb_cas_vifs::axis[id];
    apb_vif = ndb_cas_vifs::apb[id];
    link_vif = ndb_cas_vifs::link[id];
    apb = new(apb_vif);
    apb.idle();
    role = RoleStandalone;
    lag = 0;
    lanes_on = 0;
    release_cycle = -1;
    index_known = 0;
    fed_u = -1;
    latency = -1;
    last_u = -1;
    checked = 0;
    nonzero = 0;
    saturated = 0;
    holding = 0;
    ready_percent = 100;
    ready_rng = new(64'(id) * 64'd104729 + 64'd3);
    foreach (drops[b]) drops[b] = 0;
    axis_vif.tready = '1;
    link_vif.ret_in_valid = 1'b0;
    link_vif.ret_in_rec = '0;
  endfunction

  function longint index_of(longint u);
    return 2 * u + index_offset;
  endfunction

  function bit valid_at(longint u);
    foreach (ranges[i]) if (u >= ranges[i].start && u < ranges[i].stop) return 1;
    return 0;
  endfunction

  function bit open_range();
    return ranges.size() > 0 && ranges[$].stop == 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  function void start_range(longint start);
    ndb_cas_range_t range;
    range.start = start;
    range.stop = 64'h7FFF_FFFF_FFFF_FFFF;
    ranges.push_back(range);
  endfunction

  function void stop_range(longint stop);
    if (open_range()) ranges[$].stop = stop;
  endfunction

  // Lane words of stream position u = cycle, markers and the shared frame pulse at frame starts
  function void drive(longint cycle);
    logic [767:0] data;
    logic [ 15:0] valid;
    bit frame;
    data = '0;
    frame = lanes_on && cycle % FramePeriod == 0;
    for (int l = 0; l < num_elem; l++) data[48*l+:48] = 48'(ndb_cas_stim_word(id, l, cycle));
    valid = lanes_on ? 16'((1 << num_elem) - 1) : '0;
    lane_vif.lane_data = data;
    lane_vif.lane_valid = valid;
    lane_vif.lane_marker = frame ? valid : '0;
    lane_vif.frame_pulse = frame;
    for (int b = 0; b < MaxBeam; b++)
      axis_vif.tready[b] = ready_percent >= 100 || ready_rng.chance(ready_percent);
  endfunction

  // From here on each beam's holding register is modelled. Called between
  // clocks, once the latency is known and while tready is still high, so
  // the beat offered in this clock is the one held next.
  function void start_holding(int percent, longint seed, longint cycle);
    ready_rng = new(seed);
    ready_percent = percent;
    for (int b = 0; b < num_beam; b++) begin
      held[b] = valid_at(cycle - latency + 1);
      held_u[b] = cycle - latency + 1;
      drops[b] = 0;
    end
    holding = 1;
  endfunction

  function void monitor(longint cycle);
    if (holding) begin
      monitor_held(cycle);
      return;
    end
    for (int b = 0; b < num_beam; b++) begin
      if (axis_vif.tvalid[b] && axis_vif.tready[b]) begin
        ndb_cas_beat_t beat;
        beat.cycle = cycle;
        beat.u = -1;
        beat.data = axis_vif.tdata[64*b+:64];
        beat.user = axis_vif.tuser[8*b+:8];
        outs[b].push_back(beat);
      end
    end
  endfunction

  // The beat offered in clock t is loaded when the register is empty or its
  // beat is accepted in t, and dropped otherwise
  function void monitor_held(longint cycle);
    for (int b = 0; b < num_beam; b++) begin
      bit taken;
      longint offered;
      taken = axis_vif.tvalid[b] && axis_vif.tready[b];
      if (axis_vif.tvalid[b] !== held[b])
        ndb_log::error($sformatf("chip %0d beam %0d: tvalid %b, the holding register model %0b", id, b,
                                 axis_vif.tvalid[b], held[b]));
      if (taken && held[b]) begin
        ndb_cas_beat_t beat;
        beat.cycle = cycle;
        beat.u = held_u[b];
        beat.data = axis_vif.tdata[64*b+:64];
        beat.user = axis_vif.tuser[8*b+:8];
        accepted[b].push_back(beat);
      end
      offered = cycle - latency + 1;
      if (valid_at(offered)) begin
        if (!held[b] || taken) begin
          held[b] = 1;
          held_u[b] = offered;
        end else begin
          drops[b]++;
        end
      end else if (taken) begin
        held[b] = 0;
      end
    end
  endfunction

  // Model beats of this chip up to stream position u
  function void feed_to(longint u);
    if (!index_known) return;
    for (longint v = fed_u + 1; v <= u; v++) begin
      if (valid_at(v)) ndb_cas_feed(id, v, index_of(v), int'(v % FramePeriod == 0));
    end
    if (u > fed_u) fed_u = u;
  endfunction

  // Firmware

  task automatic soft_reset(bit on);
    apb.wr(AddrCtrl, on ? 32'h3 : 32'h2);
  endtask

  task automatic read_status(output bit aligned, output bit lag_valid, output int measured);
    logic [31:0] data;
    apb.rd(AddrCasStatus, data);
    aligned = data[CasStatusAlignedLsb];
    lag_valid = data[CasStatusLagValidLsb];
    measured = int'(data[CasStatusLagLsb+:CasStatusLagWidth]);
  endtask

  task automatic read_offset(output longint offset);
    apb.rd64(AddrCasOffsetLo, offset);
  endtask

  task automatic read_counter(input logic [17:0] addr, output longint value);
    logic [31:0] data;
    apb.rd(addr, data);
    value = longint'(data);
  endtask
endclass
