// Top-level testbench classes and the reference model imports
package ndb_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  import ndb_regmap_pkg::*;

  localparam int unsigned MaxElem = 16;
  localparam int unsigned MaxBeam = 4;
  localparam int unsigned NumWeights = 64;
  localparam int unsigned EqTaps = 8;
  localparam int unsigned LatencyLimit = 48;
  localparam int unsigned ApbWaitLimit = 4;

  // Opcodes in the CMD_OP format
  localparam int unsigned OpBankSwap = 1;
  localparam int unsigned OpEqSwap = 2;
  localparam int unsigned OpMaskSet = 3;
  localparam int unsigned OpEngineCtl = 4;
  localparam int unsigned OpCaptureStart = 5;

  // Model counters
  localparam int CntOvr = 0;
  localparam int CntBeamSat = 1;
  localparam int CntEqSat = 2;
  localparam int CntEvent = 3;
  localparam int CntDrop = 4;
  localparam int CntDelivered = 5;
  localparam int CntBeats = 6;

  // Reference model
  import "DPI-C" function void ndb_dpi_init(
    int elems,
    int beams,
    int seed
  );
  import "DPI-C" function void ndb_dpi_model_reset();
  import "DPI-C" function void ndb_dpi_clear_pipeline();
  import "DPI-C" function void ndb_dpi_clear_counts();
  import "DPI-C" function void ndb_dpi_set_shift(
    int beam,
    int shift
  );
  import "DPI-C" function void ndb_dpi_set_mask(int mask);
  import "DPI-C" function int ndb_dpi_mask();
  import "DPI-C" function void ndb_dpi_set_lanes(int lanes);
  import "DPI-C" function void ndb_dpi_write_weight(
    int beam,
    int k,
    int word
  );
  import "DPI-C" function void ndb_dpi_write_coef(
    int elem,
    int tap,
    int word
  );
  import "DPI-C" function int ndb_dpi_weight(
    int beam,
    int k,
    int active
  );
  import "DPI-C" function int ndb_dpi_coef(
    int elem,
    int tap,
    int active
  );
  import "DPI-C" function int ndb_dpi_event(
    longint index,
    int op
  );
  import "DPI-C" function void ndb_dpi_soft_reset(longint start_index);
  import "DPI-C" function void ndb_dpi_feed(
    longint index,
    longint u
  );
  import "DPI-C" function int ndb_dpi_out_step(
    int beam,
    int has_offer,
    int tready
  );
  import "DPI-C" function int ndb_dpi_out_full(int beam);
  import "DPI-C" function longint ndb_dpi_out_data(int beam);
  import "DPI-C" function int ndb_dpi_out_user(int beam);
  import "DPI-C" function longint ndb_dpi_out_u(int beam);
  import "DPI-C" function longint ndb_dpi_out_index(int beam);
  import "DPI-C" function longint ndb_dpi_count(
    int which,
    int n
  );
  import "DPI-C" function int ndb_dpi_lane_ovr();
  import "DPI-C" function string ndb_dpi_error();

  // Lane stimulus
  import "DPI-C" function void ndb_dpi_stim_amplitude(int amplitude);
  import "DPI-C" function void ndb_dpi_stim_zero(
    int lanes,
    longint u0,
    longint u1
  );
  import "DPI-C" function void ndb_dpi_stim_saturate(
    int lane,
    longint u0,
    longint u1
  );
  import "DPI-C" function void ndb_dpi_stim_tone(
    longint u0,
    longint u1,
    real angle_deg,
    real freq_hz,
    real amplitude
  );
  import "DPI-C" function int ndb_dpi_stim_scene(
    longint u0,
    longint u1,
    real angle_deg,
    real backoff_db,
    int seed
  );
  import "DPI-C" function void ndb_dpi_stim_gap(
    int lane,
    longint u0,
    longint u1
  );
  import "DPI-C" function int ndb_dpi_stim_valid(
    int lane,
    longint u
  );
  import "DPI-C" function longint ndb_dpi_stim_word(
    int lane,
    longint u
  );

  // Optimum weights
  import "DPI-C" function int ndb_dpi_optimum(
    real look_deg,
    real int1_deg,
    real int2_deg,
    real int_db,
    real snr_db,
    real half_band_hz
  );
  import "DPI-C" function int ndb_dpi_optimum_word(int k);
  import "DPI-C" function real ndb_dpi_optimum_depth(int which);

  // Adaptation: engine model, snapshot former, scenes and pages
  import "DPI-C" function int ndb_adapt_init(
    int elems,
    int beams
  );
  import "DPI-C" function void ndb_adapt_cfg(
    int beam,
    int num_aux,
    int commit_period,
    int swap,
    int acq_mu,
    int acq_leak,
    int trk_mu,
    int trk_leak,
    int smooth,
    int acq_len,
    int delta,
    int guard
  );
  import "DPI-C" function int ndb_adapt_scene(
    int  seed,
    real snr_db,
    real backoff_db
  );
  import "DPI-C" function int ndb_adapt_source(
    int  noise,
    real angle_deg,
    real power_db,
    int  user
  );
  import "DPI-C" function int ndb_adapt_drive(
    longint u0,
    longint u1
  );
  import "DPI-C" function int ndb_adapt_page(
    int  slot,
    real look_deg,
    int  num_look,
    int  num_deriv,
    int  masked,
    int  num_aux
  );
  import "DPI-C" function int ndb_adapt_page_word(
    int slot,
    int word,
    int k
  );
  import "DPI-C" function int ndb_adapt_model_word(
    int beam,
    int page,
    int slot,
    int word
  );
  import "DPI-C" function void ndb_adapt_stage(
    int k,
    int word
  );
  import "DPI-C" function int ndb_adapt_model_staged(
    int beam,
    int page,
    int word
  );
  import "DPI-C" function int ndb_adapt_model_page_word(
    int beam,
    int page,
    int word,
    int k
  );
  import "DPI-C" function void ndb_adapt_snap(
    longint from,
    int enable,
    longint next,
    int interval,
    int margin
  );
  import "DPI-C" function void ndb_adapt_event(
    longint index,
    int op
  );
  import "DPI-C" function void ndb_adapt_sched_swap(
    longint index,
    int beam
  );
  import "DPI-C" function void ndb_adapt_flush(int beam);
  import "DPI-C" function int ndb_adapt_lookahead(longint index);
  import "DPI-C" function void ndb_adapt_observe(
    int ahead,
    int beam,
    int valid,
    longint data,
    int tuser
  );
  import "DPI-C" function void ndb_adapt_before(
    longint index,
    longint u
  );
  import "DPI-C" function void ndb_adapt_after(longint index);
  import "DPI-C" function void ndb_adapt_swap_index(
    int beam,
    longint index
  );
  import "DPI-C" function longint ndb_adapt_last_swap(int beam);
  import "DPI-C" function string ndb_adapt_error();
  import "DPI-C" function void ndb_adapt_status(
    int beam,
    output int frozen,
    output int page,
    output int tripped,
    output int acquiring,
    output int updates,
    output int commits,
    output int trips
  );
  import "DPI-C" function int ndb_adapt_commits(int beam);
  import "DPI-C" function int ndb_adapt_pending(int beam);
  import "DPI-C" function int ndb_adapt_commit_word(
    int beam,
    int n,
    int k
  );
  import "DPI-C" function longint ndb_adapt_commit_snap(
    int beam,
    int n
  );
  import "DPI-C" function longint ndb_adapt_commit_live(
    int beam,
    int n
  );
  import "DPI-C" function int ndb_adapt_live_delay(int beam);
  import "DPI-C" function void ndb_adapt_live_range(
    int beam,
    output int shortest,
    output int longest
  );
  import "DPI-C" function int ndb_adapt_auto_swaps();
  import "DPI-C" function longint ndb_adapt_snapshots();
  import "DPI-C" function longint ndb_adapt_snap_drops();
  import "DPI-C" function int ndb_adapt_trials();
  import "DPI-C" function void ndb_adapt_trial(
    int i,
    output int beam,
    output longint swap,
    output longint snap,
    output int choice,
    output int old_misses,
    output int new_misses
  );
  import "DPI-C" function void ndb_adapt_check_word(
    int k,
    int word
  );
  import "DPI-C" function void ndb_adapt_check_commit(
    int beam,
    int n
  );
  import "DPI-C" function real ndb_adapt_constraint_check(
    int slot,
    int beam,
    int n,
    output real worst_db,
    output real bound_db,
    output int saturated
  );
  import "DPI-C" function real ndb_adapt_sinr_db();
  import "DPI-C" function real ndb_adapt_optimum_db(
    int slot,
    int total
  );

  // Error log shared by every component
  class ndb_log;
    static int errors = 0;
    static int printed = 0;
    static longint cycle = 0;
    static int max_printed = 40;

    static function void error(string text);
      errors++;
      if (printed < max_printed) begin
        $display("ERROR @%0d: %s", cycle, text);
        printed++;
      end else if (printed == max_printed) begin
        $display("ERROR @%0d: further errors not printed", cycle);
        printed++;
      end
    endfunction

    static function void info(string text);
      $display("INFO  @%0d: %s", cycle, text);
    endfunction

    // Cover points, printed at the end of the test
    static int covers[string];

    static function void hit(string name, int count = 1);
      if (covers.exists(name)) covers[name] += count;
      else covers[name] = count;
    endfunction

    static function void report_covers();
      foreach (covers[name]) $display("COVER %s %0d", name, covers[name]);
    endfunction
  endclass

  // Digests of the DUT outputs the testbench sees and of what it drives, on
  // with +DIGEST. Runs that differ only in their X-initialization seed must
  // print the same DIGEST lines, except for the power-up line, which samples
  // the outputs before the first reset and so must differ.
  class ndb_digest;
    static bit enabled = 0;
    static longint unsigned outputs = 64'hCBF2_9CE4_8422_2325;
    static longint unsigned stimulus = 64'hCBF2_9CE4_8422_2325;
    static longint unsigned power_up = 64'hCBF2_9CE4_8422_2325;
    static longint output_lines = 0;
    static longint stimulus_lines = 0;
    static longint beats = 0;
    static longint reads = 0;
    static longint axi_writes = 0;
    static int output_file = 0;
    static int stimulus_file = 0;
    static int last_irq = -1;

    // +DIGEST_TRACE=<prefix> also writes every line to <prefix>.out and .stim
    static function void start();
      string prefix;
      enabled = 1;
      if ($value$plusargs("DIGEST_TRACE=%s", prefix)) begin
        output_file = $fopen({prefix, ".out"}, "w");
        stimulus_file = $fopen({prefix, ".stim"}, "w");
        if (output_file == 0 || stimulus_file == 0)
          ndb_log::error($sformatf("cannot open the trace files %s.out and %s.stim", prefix, prefix));
      end
    endfunction

    // 64-bit FNV-1a over the characters of a line
    static function longint unsigned fold(longint unsigned hash, string text);
      for (int i = 0; i < text.len(); i++) begin
        hash ^= longint'(text[i]);
        hash *= 64'h0000_0100_0000_01B3;
      end
      return hash;
    endfunction

    static function void observe(string text);
      string line;
      if (!enabled) return;
      line = $sformatf("%0d %s", ndb_log::cycle, text);
      outputs = fold(outputs, line);
      output_lines++;
      if (output_file != 0) $fdisplay(output_file, "%s", line);
    endfunction

    static function void drive(string text);
      string line;
      if (!enabled) return;
      line = $sformatf("%0d %s", ndb_log::cycle, text);
      stimulus = fold(stimulus, line);
      stimulus_lines++;
      if (stimulus_file != 0) $fdisplay(stimulus_file, "%s", line);
    endfunction

    static function void sample_power_up(string text);
      if (enabled) power_up = fold(power_up, text);
    endfunction

    static function void report();
      if (!enabled) return;
      $display("DIGEST outputs %016h lines %0d beats %0d reads %0d axi_writes %0d", outputs,
               output_lines, beats, reads, axi_writes);
      $display("DIGEST stimulus %016h lines %0d", stimulus, stimulus_lines);
      $display("DIGEST power_up %016h", power_up);
      if (output_file != 0) $fclose(output_file);
      if (stimulus_file != 0) $fclose(stimulus_file);
    endfunction
  endclass

  `include "ndb_rng.sv"
  `include "ndb_lane_driver.sv"
  `include "ndb_stream_sink.sv"
  `include "ndb_apb_master.sv"
  `include "ndb_axi_memory.sv"
  `include "ndb_scoreboard.sv"
  `include "ndb_env.sv"
  `include "ndb_tests_cal.sv"
  `include "ndb_tests_capture.sv"
  `include "ndb_tests_limits.sv"
  `include "ndb_tests.sv"
  `include "ndb_tests_adapt.sv"
  `include "ndb_tests_extra.sv"
  `include "ndb_tests_cov.sv"
  `include "ndb_tests_soft.sv"
  `include "ndb_tests_rows.sv"
  `include "ndb_tests_guard.sv"
  `include "ndb_tests_small.sv"
  `include "ndb_tests_repairs.sv"
  `include "ndb_tests_cov_kept.sv"
  `include "ndb_tests_cov_restart.sv"
  `include "ndb_tests_reset_phase.sv"
  `include "ndb_tests_page_random.sv"

endpackage
