// Multi-chip testbench classes and the cascade model imports
package ndb_cascade_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  import ndb_regmap_pkg::*;
  import ndb_tb_pkg::*;

  localparam int MaxChips = 4;
  localparam int CasLatencyLimit = 128;
  localparam int FramePeriod = 512;
  localparam int MaxHop = 16;
  localparam int ElasticDepth = 8;
  localparam int MaxMiddleDelay = 4;
  localparam int TuserIncomplete = 6;

  // A first chip counts a return-link word out of sequence in
  // CAS_RET_SEQ_ERR_CNT and no other link error. Cleared, it counts none.
  localparam bit FirstCountsRetSeqErr = 1'b1;

  localparam int RoleStandalone = 0;
  localparam int RoleFirst = 1;
  localparam int RoleMiddle = 2;
  localparam int RoleLast = 3;

  // Chip models, chain and stimulus
  import "DPI-C" function void ndb_cas_init(
    int chips,
    int elems,
    int beams,
    int seed
  );
  import "DPI-C" function void ndb_cas_amplitude(int amplitude);
  import "DPI-C" function void ndb_cas_tone(
    longint u0,
    real angle_deg,
    real freq_hz,
    real amplitude
  );
  import "DPI-C" function longint ndb_cas_stim_word(
    int chip,
    int lane,
    longint u
  );
  import "DPI-C" function void ndb_cas_write_weight(
    int chip,
    int beam,
    int k,
    int word
  );
  import "DPI-C" function void ndb_cas_set_shift(
    int chip,
    int beam,
    int shift
  );
  import "DPI-C" function int ndb_cas_event(
    int chip,
    longint index,
    int op
  );
  import "DPI-C" function void ndb_cas_soft_reset(
    int chip,
    longint start_index
  );
  import "DPI-C" function void ndb_cas_reset_chip(int chip);
  import "DPI-C" function void ndb_cas_feed(
    int chip,
    longint u,
    longint index,
    int marker
  );
  import "DPI-C" function int ndb_cas_expect(
    int chip,
    longint u,
    int complete
  );
  import "DPI-C" function longint ndb_cas_expect_data(int beam);
  import "DPI-C" function int ndb_cas_expect_user(int beam);
  import "DPI-C" function void ndb_cas_optimum(int elems);
  import "DPI-C" function int ndb_cas_optimum_word(int k);
  import "DPI-C" function void ndb_cas_measure_clear(
    longint u0,
    real freq_hz
  );
  import "DPI-C" function void ndb_cas_measure(
    int beam,
    longint u,
    longint data
  );
  import "DPI-C" function real ndb_cas_measured(int beam);
  import "DPI-C" function string ndb_cas_error();

  // Distributed adaptation model
  import "DPI-C" function int ndb_casad_init(
    int chips,
    int elems,
    int beams
  );
  import "DPI-C" function void ndb_casad_cfg(
    int chip,
    int beam,
    int num_aux,
    int commit_period,
    int acq_mu,
    int acq_leak,
    int trk_mu,
    int trk_leak,
    int smooth,
    int acq_len,
    int delta,
    int guard
  );
  import "DPI-C" function void ndb_casad_base(
    int chip,
    longint index_base
  );
  import "DPI-C" function void ndb_casad_offset(
    int chip,
    longint cas_offset
  );
  import "DPI-C" function int ndb_casad_page(
    real look_deg,
    int num_aux
  );
  import "DPI-C" function int ndb_casad_page_word(
    int chip,
    int word,
    int k
  );
  import "DPI-C" function int ndb_casad_model_page(
    int chip,
    int beam,
    int page,
    int word
  );
  import "DPI-C" function void ndb_casad_snap(
    longint first,
    int interval_clocks
  );
  import "DPI-C" function void ndb_casad_snap_stop(longint first);
  import "DPI-C" function void ndb_casad_event(
    longint first,
    int chips,
    int beam,
    int run,
    int clear,
    int page
  );
  import "DPI-C" function void ndb_casad_void(
    longint from,
    longint to
  );
  import "DPI-C" function void ndb_casad_void_end(longint to);
  import "DPI-C" function void ndb_casad_reset_counts(int chip);
  import "DPI-C" function void ndb_casad_trip(
    longint from,
    longint to,
    int chip
  );
  import "DPI-C" function void ndb_casad_late(
    longint first,
    int chips
  );
  import "DPI-C" function void ndb_casad_run(longint first);
  import "DPI-C" function void ndb_casad_snapshot(
    longint first,
    int dropped
  );
  import "DPI-C" function int ndb_casad_own_word(
    int chip,
    int beam,
    int word
  );
  import "DPI-C" function int ndb_casad_update_word(
    int beam,
    int apply,
    int word
  );
  import "DPI-C" function void ndb_casad_swap(
    int chip,
    int beam,
    longint index
  );
  import "DPI-C" function int ndb_casad_pending(
    int chip,
    int beam
  );
  import "DPI-C" function int ndb_casad_live(
    int chip,
    int beam
  );
  import "DPI-C" function int ndb_casad_guard_live(
    int chip,
    int beam
  );
  import "DPI-C" function longint ndb_casad_last_swap(
    int chip,
    int beam
  );
  import "DPI-C" function int ndb_casad_live_word(
    int chip,
    int beam,
    int k
  );
  import "DPI-C" function longint ndb_casad_snapshots();
  import "DPI-C" function longint ndb_casad_voids();
  import "DPI-C" function longint ndb_casad_trip_snapshots();
  import "DPI-C" function longint ndb_casad_lead(int longest);
  import "DPI-C" function void ndb_casad_status(
    int chip,
    int beam,
    output int status,
    output int updates,
    output int commits,
    output int trips,
    output int faults,
    output int applied
  );
  import "DPI-C" function string ndb_casad_error();

  class ndb_cas_vifs;
    static virtual ndb_lane_tb_if lane[MaxChips];
    static virtual ndb_axis_tb_if axis[MaxChips];
    static virtual ndb_apb_tb_if apb[MaxChips];
    static virtual ndb_link_tb_if link[MaxChips];
    static virtual ndb_probe_tb_if probe;
  endclass

  typedef struct {
    longint cycle;
    longint u;
    logic [63:0] data;
    logic [7:0] user;
  } ndb_cas_beat_t;

  typedef struct {
    longint start;
    longint stop;
  } ndb_cas_range_t;

  `include "ndb_cascade_chip.sv"
  `include "ndb_cascade_link.sv"
  `include "ndb_cascade_env.sv"
  `include "ndb_cascade_tests_adapt.sv"
  `include "ndb_cascade_tests.sv"
  `include "ndb_cascade_tests_hops.sv"
  `include "ndb_cascade_tests_reset.sv"
  `include "ndb_cascade_tests_pages.sv"
  `include "ndb_cascade_tests_reset_pair.sv"
  `include "ndb_cascade_tests_page_random.sv"

endpackage
