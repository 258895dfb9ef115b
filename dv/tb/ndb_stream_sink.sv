// AXI4-Stream sinks, one tready pattern per beam
typedef enum int {
  SinkReady,
  SinkLow,
  SinkRandom,
  SinkSingles,
  SinkBursts
} ndb_sink_mode_e;

class ndb_stream_sink;
  virtual ndb_axis_tb_if vif;
  int num_beam;
  ndb_sink_mode_e mode[MaxBeam];
  int percent[MaxBeam];
  int run_left[MaxBeam];
  bit level[MaxBeam];
  ndb_rng rng;

  function new(virtual ndb_axis_tb_if vif, int num_beam, int seed);
    this.vif = vif;
    this.num_beam = num_beam;
    rng = new(longint'(seed) * 7 + 3);
    foreach (mode[b]) begin
      mode[b] = SinkReady;
      percent[b] = 50;
      run_left[b] = 0;
      level[b] = 1;
    end
  endfunction

  function void set(int beam, ndb_sink_mode_e new_mode, int new_percent = 50);
    mode[beam] = new_mode;
    percent[beam] = new_percent;
    run_left[beam] = 0;
    level[beam] = 1;
  endfunction

  function void set_all(ndb_sink_mode_e new_mode, int new_percent = 50);
    for (int b = 0; b < MaxBeam; b++) set(b, new_mode, new_percent);
  endfunction

  function void tick();
    logic [3:0] ready;
    ready = '0;
    for (int b = 0; b < MaxBeam; b++) begin
      case (mode[b])
        SinkReady: ready[b] = 1'b1;
        SinkLow: ready[b] = 1'b0;
        SinkRandom: ready[b] = rng.chance(percent[b]);

        // lone low clocks, never two in a row
        SinkSingles: begin
          ready[b] = !(level[b] && rng.chance(percent[b]));
          level[b] = ready[b];
        end

        // long runs of each level
        SinkBursts: begin
          if (run_left[b] == 0) begin
            level[b] = !level[b];
            run_left[b] = level[b] ? rng.range(20, 120) : rng.range(1, 300);
          end
          run_left[b]--;
          ready[b] = level[b];
        end
        default: ready[b] = 1'b1;
      endcase
    end
    vif.tready = ready;
  endfunction
endclass
